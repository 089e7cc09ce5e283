// Whether two uplink sections clash in a row: they share a symbol, and they
// have the same sectionId or share a PRB. Ranges are inclusive.
module cqf_ulc_overlap (
    input  wire [ 3:0] a_ssym,
    input  wire [ 3:0] a_slast,
    input  wire [11:0] a_id,
    input  wire [ 8:0] a_start,
    input  wire [ 8:0] a_plast,
    input  wire [ 3:0] b_ssym,
    input  wire [ 3:0] b_slast,
    input  wire [11:0] b_id,
    input  wire [ 8:0] b_start,
    input  wire [ 8:0] b_plast,
    output wire        clash
);

  wire sym_shared = (a_ssym <= b_slast) && (b_ssym <= a_slast);
  wire prb_shared = (a_start <= b_plast) && (b_start <= a_plast);

  assign clash = sym_shared && ((a_id == b_id) || prb_shared);

endmodule
