// Counter events and interrupts of a committed ingress frame.
module cqf_rx_event (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        ev_commit,
    input  wire        ev_abort,
    input  wire        ev_overflow,
    input  wire        ev_length_bad,
    input  wire [ 3:0] ev_why,
    input  wire [ 1:0] ev_plane,
    input  wire [ 3:0] ev_entry,
    input  wire [ 7:0] ev_missing,
    input  wire        ev_reorder,
    output reg         chk_commit,
    output reg         ev_push,
    output reg  [18:0] ev_data,
    output reg         irq_abort
);

  // Shared constant files hold more than this module uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "cqf_defs.vh"
  `include "cqf_rx.vh"
  /* verilator lint_on UNUSEDPARAM */

  // One event per frame.
  reg                     ev0_valid;
  reg [CQF_CNT_IDX_W-1:0] ev0_id;
  reg [              7:0] ev0_inc;
  reg [CQF_CNT_IDX_W-1:0] seq_ev_base;

  always @(*) begin
    seq_ev_base = {ev_plane, ev_entry, 2'b11, 3'b000};
    ev0_valid   = 1'b0;
    ev0_id      = {CQF_CNT_IDX_W{1'b0}};
    ev0_inc     = 8'd1;
    // A frame cut by the ingress FIFO was counted on the MAC side already.
    if (ev_abort) begin
      ev0_valid = !ev_overflow;
      ev0_id    = {CQF_PLANE_GLOBAL, CQF_CG_ABORT};
    end else begin
      case (ev_why)
        CQF_RX_WHY_DA: begin
          ev0_valid = 1'b1;
          ev0_id    = {CQF_PLANE_GLOBAL, CQF_CG_FILTER_DA};
        end
        CQF_RX_WHY_VLAN: begin
          ev0_valid = 1'b1;
          ev0_id    = {CQF_PLANE_GLOBAL, CQF_CG_FILTER_VLAN};
        end
        CQF_RX_WHY_ETYPE: begin
          ev0_valid = 1'b1;
          ev0_id    = {CQF_PLANE_GLOBAL, CQF_CG_FILTER_ETYPE};
        end
        CQF_RX_WHY_HDR: begin
          ev0_valid = 1'b1;
          ev0_id    = {CQF_PLANE_GLOBAL, CQF_CG_ECPRI_HDR};
        end
        CQF_RX_WHY_TYPE: begin
          ev0_valid = 1'b1;
          ev0_id    = {CQF_PLANE_GLOBAL, CQF_CG_ECPRI_TYPE};
        end
        CQF_RX_WHY_SUBSEQ: begin
          ev0_valid = 1'b1;
          ev0_id    = {CQF_PLANE_GLOBAL, CQF_CG_SEQ_SUBSEQ};
        end
        CQF_RX_WHY_EAXC: begin
          ev0_valid = 1'b1;
          ev0_id    = {CQF_PLANE_GLOBAL, CQF_CG_UNKNOWN_EAXC};
        end
        CQF_RX_WHY_UPDIR: begin
          ev0_valid = 1'b1;
          ev0_id    = {CQF_PLANE_GLOBAL, CQF_CG_UP_DIR};
        end
        // The length check comes before the duplicate check, and is only
        // known at the frame end.
        CQF_RX_WHY_DUP: begin
          ev0_valid = 1'b1;
          ev0_id    = ev_length_bad ? {CQF_PLANE_GLOBAL, CQF_CG_LENGTH}
                                       : seq_ev_base | {8'd0, CQF_CK_DUPLICATE};
        end
        default: begin
          if (ev_length_bad) begin
            ev0_valid = 1'b1;
            ev0_id    = {CQF_PLANE_GLOBAL, CQF_CG_LENGTH};
          end else if (ev_missing != 8'd0) begin
            ev0_valid = 1'b1;
            ev0_id    = seq_ev_base | {8'd0, CQF_CK_MISSING};
            ev0_inc   = ev_missing;
          end else if (ev_reorder) begin
            ev0_valid = 1'b1;
            ev0_id    = seq_ev_base | {8'd0, CQF_CK_REORDER};
          end
        end
      endcase
    end
  end


  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_commit <= 1'b0;
      ev_push    <= 1'b0;
      ev_data    <= {CQF_RX_EV_W{1'b0}};
      irq_abort  <= 1'b0;
    end else begin
      chk_commit <= ev_commit;
      irq_abort  <= ev_commit && ev_abort && !ev_overflow;
      ev_push    <= ev_commit && ev0_valid;
      ev_data    <= {ev0_id, ev0_inc};
    end
  end

endmodule
