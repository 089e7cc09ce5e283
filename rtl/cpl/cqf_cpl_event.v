// Turns C-plane message summaries into counter events, one per cycle.
module cqf_cpl_event (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        sum_valid,
    output wire        sum_ready,
    input  wire [ 1:0] sum_plane,
    input  wire [ 5:0] sum_stream,
    input  wire [ 2:0] sum_kind,
    input  wire [15:0] sum_ext,
    input  wire [ 7:0] sum_stale,
    input  wire [ 7:0] sum_full,
    input  wire [ 7:0] sum_overlap,
    input  wire [ 7:0] sum_ul_sec,
    output wire        cpl_ev_valid,
    input  wire        cpl_ev_ready,
    output wire [10:0] cpl_ev_id,
    output wire [ 7:0] cpl_ev_inc
);

  `include "cqf_defs.vh"
  `include "cqf_cpl.vh"

  localparam integer SUM_W = 2 + CQF_STREAM_W + 3 + CPL_EXTCNT_W + 4 * CPL_NSEC_W;

  // SUMMARY QUEUE
  wire queue_valid;
  wire queue_ready;
  wire [SUM_W-1:0] queue_data;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [CPL_SUM_ADDR_W:0] queue_count;  // occupancy is not needed, the queue stalls the table when full
  /* verilator lint_on UNUSEDSIGNAL */

  cqf_fifo #(
      .WIDTH (SUM_W),
      .DEPTH (CPL_SUM_DEPTH),
      .ADDR_W(CPL_SUM_ADDR_W)
  ) u_sum_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .fifo_in_valid(sum_valid),
      .fifo_in_ready(sum_ready),
      .fifo_in_data({
        sum_plane, sum_stream, sum_kind, sum_ext, sum_stale, sum_full, sum_overlap, sum_ul_sec
      }),
      .fifo_out_valid(queue_valid),
      .fifo_out_ready(queue_ready),
      .fifo_out_data(queue_data),
      .fifo_count(queue_count)
  );

  // CURRENT SUMMARY
  reg cur_kind_pend_q;
  reg [1:0] cur_plane_q;
  reg [CQF_STREAM_W-1:0] cur_stream_q;
  reg [2:0] cur_kind_q;
  reg [CPL_EXTCNT_W-1:0] cur_ext_q;
  reg [CPL_NSEC_W-1:0] cur_stale_q;
  reg [CPL_NSEC_W-1:0] cur_full_q;
  reg [CPL_NSEC_W-1:0] cur_overlap_q;
  reg [CPL_NSEC_W-1:0] cur_ul_sec_q;

  wire ext_pend = (cur_ext_q != {CPL_EXTCNT_W{1'b0}});
  wire stale_pend = (cur_stale_q != {CPL_NSEC_W{1'b0}});
  wire full_pend = (cur_full_q != {CPL_NSEC_W{1'b0}});
  wire overlap_pend = (cur_overlap_q != {CPL_NSEC_W{1'b0}});
  wire ul_pend = (cur_ul_sec_q != {CPL_NSEC_W{1'b0}});
  wire cur_busy = cur_kind_pend_q || ext_pend || stale_pend || full_pend || overlap_pend || ul_pend;

  // OUTPUT REGISTER
  reg ev_valid_q;
  reg [CQF_CNT_IDX_W-1:0] ev_id_q;
  reg [7:0] ev_inc_q;

  wire out_free = !ev_valid_q || cpl_ev_ready;
  wire emit = out_free && cur_busy;
  wire ext_big = (cur_ext_q > CPL_EV_INC_MAX[CPL_EXTCNT_W-1:0]);
  wire [7:0] ext_chunk = ext_big ? CPL_EV_INC_MAX[7:0] : cur_ext_q[7:0];

  assign queue_ready = !cur_busy;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cur_kind_pend_q <= 1'b0;
      cur_plane_q     <= 2'd0;
      cur_stream_q    <= {CQF_STREAM_W{1'b0}};
      cur_kind_q      <= 3'd0;
      cur_ext_q       <= {CPL_EXTCNT_W{1'b0}};
      cur_stale_q     <= {CPL_NSEC_W{1'b0}};
      cur_full_q      <= {CPL_NSEC_W{1'b0}};
      cur_overlap_q   <= {CPL_NSEC_W{1'b0}};
      cur_ul_sec_q    <= {CPL_NSEC_W{1'b0}};
      ev_valid_q      <= 1'b0;
      ev_id_q         <= {CQF_CNT_IDX_W{1'b0}};
      ev_inc_q        <= 8'd0;
    end else begin
      if (queue_valid && queue_ready) begin
        {cur_plane_q, cur_stream_q, cur_kind_q, cur_ext_q, cur_stale_q, cur_full_q,
         cur_overlap_q, cur_ul_sec_q} <= queue_data;
        cur_kind_pend_q <= 1'b1;
      end

      if (out_free) begin
        ev_valid_q <= cur_busy;
      end

      if (emit) begin
        if (cur_kind_pend_q) begin
          ev_id_q         <= {cur_plane_q, cur_stream_q, cur_kind_q};
          ev_inc_q        <= 8'd1;
          cur_kind_pend_q <= 1'b0;
        end else if (ext_pend) begin
          ev_id_q   <= {cur_plane_q, cur_stream_q, CQF_CK_EXTENSION};
          ev_inc_q  <= ext_chunk;
          cur_ext_q <= cur_ext_q - {8'd0, ext_chunk};
        end else if (stale_pend) begin
          ev_id_q     <= {CQF_PLANE_GLOBAL, CQF_CG_ROW_STALE};
          ev_inc_q    <= cur_stale_q;
          cur_stale_q <= {CPL_NSEC_W{1'b0}};
        end else if (full_pend) begin
          ev_id_q    <= {CQF_PLANE_GLOBAL, CQF_CG_ROW_FULL};
          ev_inc_q   <= cur_full_q;
          cur_full_q <= {CPL_NSEC_W{1'b0}};
        end else if (overlap_pend) begin
          ev_id_q       <= {CQF_PLANE_GLOBAL, CQF_CG_ROW_OVERLAP};
          ev_inc_q      <= cur_overlap_q;
          cur_overlap_q <= {CPL_NSEC_W{1'b0}};
        end else begin
          ev_id_q      <= {CQF_PLANE_GLOBAL, CQF_CG_UL_SECTION};
          ev_inc_q     <= cur_ul_sec_q;
          cur_ul_sec_q <= {CPL_NSEC_W{1'b0}};
        end
      end
    end
  end

  assign cpl_ev_valid = ev_valid_q;
  assign cpl_ev_id    = ev_id_q;
  assign cpl_ev_inc   = ev_inc_q;

endmodule
