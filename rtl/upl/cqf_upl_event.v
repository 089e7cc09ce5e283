// Counter events of a finished downlink U-plane message.
module cqf_upl_event (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        load_valid,
    output wire        load_ready,
    input  wire [ 5:0] load_stream,
    input  wire [ 2:0] load_kind,
    input  wire        load_corrupt,
    input  wire [97:0] load_counts,
    output wire        upl_ev_valid,
    input  wire        upl_ev_ready,
    output wire [10:0] upl_ev_id,
    output wire [ 7:0] upl_ev_inc
);

  // Shared constant files hold more than this module uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "cqf_defs.vh"
  `include "cqf_upl.vh"
  /* verilator lint_on UNUSEDPARAM */

  reg                         verdict_q;  // verdict event still to send
  reg     [              5:0] stream_q;
  reg     [              2:0] kind_q;
  reg     [  UPL_EVCNT_W-1:0] count_q                                   [0:UPL_EV_KINDS-1];
  reg     [ UPL_EV_KINDS-1:0] nonzero;
  reg     [              2:0] pick;
  reg     [              8:0] global_id;
  reg     [              7:0] inc;
  reg     [  UPL_EVCNT_W-1:0] pick_count;
  reg                         push;
  reg     [UPL_EV_FIFO_W-1:0] push_data;
  wire                        fifo_in_ready;
  wire                        fifo_out_valid;
  wire    [UPL_EV_FIFO_W-1:0] fifo_out_data;
  /* verilator lint_off UNUSEDSIGNAL */
  wire    [              2:0] fifo_count;  // the ready flag is enough
  /* verilator lint_on UNUSEDSIGNAL */
  integer                     k;

  assign load_ready = !verdict_q && (nonzero == {UPL_EV_KINDS{1'b0}});

  // NEXT EVENT
  always @(*) begin
    for (k = 0; k < UPL_EV_KINDS; k = k + 1) begin
      nonzero[k] = (count_q[k] != {UPL_EVCNT_W{1'b0}});
    end
    pick = 3'd0;
    for (k = UPL_EV_KINDS - 1; k >= 0; k = k - 1) begin
      if (nonzero[k]) pick = k[2:0];
    end
    case (pick)
      UPL_EVK_NOMATCH[2:0]: global_id = CQF_CG_UP_NOMATCH;
      UPL_EVK_RANGE[2:0]: global_id = CQF_CG_UP_RANGE;
      UPL_EVK_DUP[2:0]: global_id = CQF_CG_UP_DUP_PRB;
      UPL_EVK_EXHAUST[2:0]: global_id = CQF_CG_DL_EXHAUST;
      UPL_EVK_DESC[2:0]: global_id = CQF_CG_DL_DESC;
      UPL_EVK_BUSY[2:0]: global_id = CQF_CG_CTX_BUSY;
      default: global_id = CQF_CG_CTX_SEALED;
    endcase
    pick_count = {UPL_EVCNT_W{1'b0}};
    for (k = 0; k < UPL_EV_KINDS; k = k + 1) begin
      if (pick == k[2:0]) pick_count = count_q[k];
    end
    inc  = (pick_count > {6'd0, UPL_EV_INC_MAX}) ? UPL_EV_INC_MAX : pick_count[7:0];
    push = fifo_in_ready && (verdict_q || (nonzero != {UPL_EV_KINDS{1'b0}}));
    if (verdict_q) begin
      push_data = {CQF_PLANE_DLU, stream_q, kind_q, 8'd1};
    end else begin
      push_data = {CQF_PLANE_GLOBAL, global_id, inc};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      verdict_q <= 1'b0;
      stream_q  <= 6'd0;
      kind_q    <= 3'd0;
      for (k = 0; k < UPL_EV_KINDS; k = k + 1) begin
        count_q[k] <= {UPL_EVCNT_W{1'b0}};
      end
    end else if (load_valid && load_ready) begin
      verdict_q <= 1'b1;
      stream_q  <= load_stream;
      kind_q    <= load_corrupt ? CQF_CK_CORRUPT : load_kind;
      // A corrupt message counts nothing else.
      for (k = 0; k < UPL_EV_KINDS; k = k + 1) begin
        count_q[k] <= load_corrupt ? {UPL_EVCNT_W{1'b0}} : load_counts[UPL_EVCNT_W*k+:UPL_EVCNT_W];
      end
    end else if (push) begin
      if (verdict_q) begin
        verdict_q <= 1'b0;
      end else begin
        for (k = 0; k < UPL_EV_KINDS; k = k + 1) begin
          if (pick == k[2:0]) count_q[k] <= pick_count - {6'd0, inc};
        end
      end
    end
  end

  cqf_fifo #(
      .WIDTH (UPL_EV_FIFO_W),
      .DEPTH (4),
      .ADDR_W(2)
  ) u_event_fifo (
      .clk           (clk),
      .rst_n         (rst_n),
      .fifo_in_valid (push),
      .fifo_in_ready (fifo_in_ready),
      .fifo_in_data  (push_data),
      .fifo_out_valid(fifo_out_valid),
      .fifo_out_ready(upl_ev_ready),
      .fifo_out_data (fifo_out_data),
      .fifo_count    (fifo_count)
  );

  assign upl_ev_valid = fifo_out_valid;
  assign upl_ev_id    = fifo_out_data[UPL_EV_FIFO_W-1:8];
  assign upl_ev_inc   = fifo_out_data[7:0];

endmodule
