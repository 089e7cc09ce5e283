// Advances the C-plane parse state by one 32-bit payload word.
module cqf_cpl_word (
    input  wire [31:0] word,
    input  wire        word_present,
    input  wire        type0,
    input  wire        type3,
    input  wire [ 5:0] start_symbol_id,
    input  wire [ 3:0] state_in,
    input  wire [ 7:0] sec_left_in,
    input  wire [15:0] skip_left_in,
    input  wire [31:0] sec_w0_in,
    input  wire [31:0] sec_w1_in,
    input  wire [ 4:0] sym_in,
    input  wire        first_sec_in,
    input  wire [ 7:0] comp_in,
    input  wire [ 7:0] sec_cnt_in,
    input  wire        bad_in,
    input  wire        ext_more_in,
    output reg  [ 3:0] state_out,
    output reg  [ 7:0] sec_left_out,
    output reg  [15:0] skip_left_out,
    output reg  [31:0] sec_w0_out,
    output reg  [31:0] sec_w1_out,
    output reg  [ 4:0] sym_out,
    output reg         first_sec_out,
    output reg  [ 7:0] comp_out,
    output reg  [ 7:0] sec_cnt_out,
    output reg         bad_out,
    output reg         ext_more_out,
    output reg         sec_done,
    output reg         ext_seen
);

  `include "cqf_defs.vh"
  `include "cqf_cpl.vh"

  wire sec_ef = (state_in == CPL_PS_SEC1) ? word[CPL_W1_EF] : sec_w1_in[CPL_W1_EF];
  wire [3:0] after_section = sec_ef ? CPL_PS_EXT : (sec_left_in == 8'd1) ? CPL_PS_DONE : CPL_PS_SEC0;
  wire [3:0] after_header = (sec_left_in == 8'd0) ? CPL_PS_DONE : CPL_PS_SEC0;
  wire [3:0] after_ext_hdr = word[31] ? CPL_PS_EXT : after_header;
  wire [3:0] after_ext_skip = ext_more_in ? CPL_PS_EXT : after_header;

  // EXTENSION LENGTH
  wire [6:0] ext_type = word[30:24];
  wire wide_len = (ext_type == CPL_EXT_BFW_FLEX) || (ext_type == CPL_EXT_19) || (ext_type == CPL_EXT_20);
  wire [15:0] ext_len = wide_len ? word[23:8] : {8'd0, word[23:16]};

  // RUNNING START SYMBOL
  wire [4:0] sym_inc = (sym_in == 5'd31) ? sym_in : sym_in + 5'd1;
  wire [4:0] sym_first = (start_symbol_id[5]) ? 5'd31 : start_symbol_id[4:0];
  wire [4:0] sym_next = first_sec_in ? sym_first : word[CPL_W0_SYMINC] ? sym_inc : sym_in;

  always @(*) begin
    state_out     = state_in;
    sec_left_out  = sec_left_in;
    skip_left_out = skip_left_in;
    sec_w0_out    = sec_w0_in;
    sec_w1_out    = sec_w1_in;
    sym_out       = sym_in;
    first_sec_out = first_sec_in;
    comp_out      = comp_in;
    sec_cnt_out   = sec_cnt_in;
    bad_out       = bad_in;
    ext_more_out  = ext_more_in;
    sec_done      = 1'b0;
    ext_seen      = 1'b0;

    if (word_present) begin
      case (state_in)
        CPL_PS_HDR0: state_out = CPL_PS_HDR1;

        CPL_PS_HDR1: begin
          if (type0 || type3) begin
            state_out = CPL_PS_HDR2;
          end else begin
            comp_out  = word[15:8];
            state_out = after_header;
          end
        end

        CPL_PS_HDR2: begin
          if (type3) begin
            comp_out = word[7:0];
          end
          state_out = after_header;
        end

        CPL_PS_SEC0: begin
          sec_w0_out    = word;
          sym_out       = sym_next;
          first_sec_out = 1'b0;
          state_out     = CPL_PS_SEC1;
        end

        CPL_PS_SEC1: begin
          sec_w1_out = word;
          if (type3) begin
            state_out = CPL_PS_SEC2;
          end else begin
            sec_done     = 1'b1;
            sec_left_out = sec_left_in - 8'd1;
            sec_cnt_out  = sec_cnt_in + 8'd1;
            state_out    = after_section;
          end
        end

        CPL_PS_SEC2: begin
          sec_done     = 1'b1;
          sec_left_out = sec_left_in - 8'd1;
          sec_cnt_out  = sec_cnt_in + 8'd1;
          state_out    = after_section;
        end

        CPL_PS_EXT: begin
          ext_seen     = 1'b1;
          ext_more_out = word[31];
          if (ext_len == 16'd0) begin
            bad_out   = 1'b1;
            state_out = CPL_PS_DONE;
          end else if (ext_len == 16'd1) begin
            state_out = after_ext_hdr;
          end else begin
            skip_left_out = ext_len - 16'd1;
            state_out     = CPL_PS_SKIP;
          end
        end

        CPL_PS_SKIP: begin
          skip_left_out = skip_left_in - 16'd1;
          if (skip_left_in == 16'd1) begin
            state_out = after_ext_skip;
          end
        end

        default: state_out = state_in;
      endcase
    end
  end

endmodule
