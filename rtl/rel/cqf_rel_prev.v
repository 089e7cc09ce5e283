// Position of the symbol before a stream position, one numerology at a time.
module cqf_rel_prev (
    input wire [5:0] prev_last_pos,  // last symbol position in a subframe
    input wire [3:0] prev_last_slot,
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [89:0] position,  // its air time comes in as prev_air, already stepped
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [31:0] prev_air,
    output wire [89:0] prev_position
);

  // Shared constant files hold more than this module uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "cqf_defs.vh"
  `include "cqf_rel.vh"
  /* verilator lint_on UNUSEDPARAM */

  // FIELDS
  wire [3:0] symbol = position[REL_ST_SYMBOL_LO+:4];
  wire [3:0] slot = position[REL_ST_SLOT_LO+:4];
  wire [3:0] subframe = position[REL_ST_SUBF_LO+:4];
  wire [7:0] frame = position[REL_ST_FRAME_LO+:8];
  wire [5:0] pos = position[REL_ST_POS_LO+:6];
  wire [15:0] slot_abs = position[REL_ST_SLOTABS_LO+:16];
  wire [15:0] sym_abs = position[REL_ST_ABS_LO+:16];

  // BORROWS
  wire first_symbol = (symbol == 4'd0);
  wire first_pos = (pos == 6'd0);
  wire first_subframe = (subframe == 4'd0);

  wire [3:0] prev_symbol = first_symbol ? 4'd13 : symbol - 4'd1;
  wire [3:0] prev_slot = !first_symbol ? slot : (first_pos ? prev_last_slot : slot - 4'd1);
  wire [15:0] prev_slot_abs = first_symbol ? slot_abs - 16'd1 : slot_abs;
  wire [3:0] prev_subframe = !first_pos ? subframe : (first_subframe ? 4'd9 : subframe - 4'd1);
  wire [7:0] prev_frame = (first_pos && first_subframe) ? frame - 8'd1 : frame;
  wire [5:0] prev_pos = first_pos ? prev_last_pos : pos - 6'd1;

  assign prev_position = {
    sym_abs - 16'd1,
    prev_slot_abs,
    prev_air,
    prev_pos,
    prev_frame,
    prev_subframe,
    prev_slot,
    prev_symbol
  };

endmodule
