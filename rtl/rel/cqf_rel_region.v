// Symbols a restart may still have to seal: the slot ends after a stream's floor.
module cqf_rel_region (
    input  wire        clk,
    input  wire [ 1:0] read_mu,            // stage 0: the stream read from the state RAM
    input  wire [ 3:0] read_symbol,
    input  wire        read_odd_slot,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [89:0] position,           // stage 1, whose symbol becomes 13
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [15:0] floor_slot,         // absolute slot of the floor
    input  wire        floor_end,          // the floor is symbol 13 of its slot
    input  wire [31:0] pub_air,
    input  wire [15:0] dest_slot,          // slot of the leap end
    input  wire [31:0] place_air,
    input  wire [15:0] place_slot,
    output reg         region_tail,        // in one of the three slots after the floor's
    output reg         region_drop_tail,   // in the three slots after that of the 16th symbol
    output reg  [89:0] region_end,         // symbol 13 of the position's slot
    output reg  [ 3:0] region_jumped,      // symbols from the position up to that one
    output reg         region_dest_later,  // the leap ends in a later slot
    output reg         region_pub_past,    // the published symbol is at or after the place
    output reg         region_place_slot   // the place lies in the position's slot
);

  // Shared constant files hold more than this module uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "cqf_defs.vh"
  `include "cqf_rel.vh"
  /* verilator lint_on UNUSEDPARAM */

  // FIELDS
  wire [ 3:0] slot = position[REL_ST_SLOT_LO+:4];
  wire [ 5:0] pos = position[REL_ST_POS_LO+:6];
  wire [31:0] air = position[REL_ST_AIR_LO+:32];
  wire [15:0] slot_abs = position[REL_ST_SLOTABS_LO+:16];
  wire [15:0] sym_abs = position[REL_ST_ABS_LO+:16];

  // CYCLES TO THE SLOT END
  // Symbol 0 of every slot is long at 30 kHz, of every even slot at 60 kHz, and at
  // 15 kHz the slot holds both long symbols, 0 and 7. The span has seven inputs, so
  // synthesis reduces it to a table. It is taken in stage 0 from the state RAM's
  // output, ahead of the add. A restart may put the place in stage 1 instead, but the
  // span is used only by a slot-end jump, which a restart never is.
  wire [ 3:0] read_left = 4'd13 - read_symbol;
  reg  [19:0] nominal;
  reg  [ 1:0] longs;

  always @(*) begin
    case (read_mu)
      2'd1: begin
        nominal = {16'd0, read_left} * 20'd17536;
        longs   = {1'b0, read_symbol == 4'd0};
      end
      2'd2: begin
        nominal = {16'd0, read_left} * 20'd8768;
        longs   = {1'b0, (read_symbol == 4'd0) && !read_odd_slot};
      end
      default: begin
        nominal = {16'd0, read_left} * 20'd35072;
        longs   = {1'b0, read_symbol == 4'd0} + {1'b0, read_symbol <= 4'd7};
      end
    endcase
  end

  reg [19:0] span_q;
  reg [ 3:0] left_q;

  always @(posedge clk) begin
    span_q <= nominal + {10'd0, longs, 8'd0};
    left_q <= read_left;
  end

  wire [15:0] dest_ahead = dest_slot - slot_abs;

  // The 16 symbols from the floor end in the next slot, or in the one after it when the
  // floor is symbol 13.
  wire [15:0] floor_ahead = slot_abs - floor_slot;

  // STAGE 1
  always @(posedge clk) begin
    region_tail <= (floor_ahead & 16'hFFFC) == 16'd0;
    region_drop_tail <= (floor_ahead < (floor_end ? 16'd6 : 16'd5));
    region_end <= {
      sym_abs + {12'd0, left_q},
      slot_abs,
      rel_add_split(air, {12'd0, span_q}, 1'b0),
      pos + {2'd0, left_q},
      position[REL_ST_SUBF_LO+:12],
      slot,
      4'd13
    };
    region_jumped <= left_q;
    region_dest_later <= !dest_ahead[15] && (dest_ahead != 16'd0);
    region_pub_past <= !rel_diff_neg(pub_air, place_air);
    region_place_slot <= (place_slot == slot_abs);
  end

endmodule
