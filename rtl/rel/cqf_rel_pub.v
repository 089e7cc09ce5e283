// Published symbol of one numerology, picked from the time base.
module cqf_rel_pub (
    input wire [1:0] pub_mu,  // code 3 is never enabled
    input wire [47:0] time_sym_abs,
    input wire [47:0] time_sym_aslot,
    input wire [95:0] time_sym_air,
    input wire [17:0] time_sym_pos,
    input wire [11:0] time_sym_subframe,
    input wire [11:0] time_sym_slot,
    input wire [11:0] time_sym_symbol,
    input wire [23:0] time_sym_frame,
    output wire [89:0] pub_position  // stream position fields, absolute symbol on top
);

  reg [15:0] pub_abs;
  reg [15:0] pub_aslot;
  reg [ 3:0] pub_symbol;
  reg [31:0] pub_air;
  reg [ 5:0] pub_pos;
  reg [ 3:0] pub_subframe;
  reg [ 3:0] pub_slot;
  reg [ 7:0] pub_frame;

  always @(*) begin
    case (pub_mu)
      2'd1: begin
        pub_abs      = time_sym_abs[16+:16];
        pub_aslot    = time_sym_aslot[16+:16];
        pub_symbol   = time_sym_symbol[4+:4];
        pub_air      = time_sym_air[32+:32];
        pub_pos      = time_sym_pos[6+:6];
        pub_subframe = time_sym_subframe[4+:4];
        pub_slot     = time_sym_slot[4+:4];
        pub_frame    = time_sym_frame[8+:8];
      end
      2'd2: begin
        pub_abs      = time_sym_abs[32+:16];
        pub_aslot    = time_sym_aslot[32+:16];
        pub_symbol   = time_sym_symbol[8+:4];
        pub_air      = time_sym_air[64+:32];
        pub_pos      = time_sym_pos[12+:6];
        pub_subframe = time_sym_subframe[8+:4];
        pub_slot     = time_sym_slot[8+:4];
        pub_frame    = time_sym_frame[16+:8];
      end
      default: begin
        pub_abs      = time_sym_abs[0+:16];
        pub_aslot    = time_sym_aslot[0+:16];
        pub_symbol   = time_sym_symbol[0+:4];
        pub_air      = time_sym_air[0+:32];
        pub_pos      = time_sym_pos[0+:6];
        pub_subframe = time_sym_subframe[0+:4];
        pub_slot     = time_sym_slot[0+:4];
        pub_frame    = time_sym_frame[0+:8];
      end
    endcase
  end

  assign pub_position = {
    pub_abs, pub_aslot, pub_air, pub_pos, pub_frame, pub_subframe, pub_slot, pub_symbol
  };

endmodule
