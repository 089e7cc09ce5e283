module cqf_flush_chk (
    input logic         clk,
    input logic         rst_n,
    input logic [ 63:0] time_now,
    input logic [ 63:0] cfg_stream_dl_en,
    input logic         csr_busy_q,
    input logic         buf_flush_busy,
    input logic         upl_flush_busy,
    input logic         irq_flush_done,
    input logic         rd_seal_valid,
    input logic         rd_seal_ready,
    input logic [  9:0] rd_seal_ctx,
    input logic [ 31:0] rd_seal_release,
    input logic [255:0] row_live_q
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  localparam int LEAD = 512;

  // DONE AND ITS INTERRUPT
  a_busy_fall :
  assert property ($fell(csr_busy_q) |-> $past(!buf_flush_busy && !upl_flush_busy));
  a_irq_on_fall :
  assert property (irq_flush_done |=> !csr_busy_q);

  // RELEASE
  // A disabled stream seals only symbols released at most LEAD + 2 cycles after the write,
  // and the write is the cycle before its enable falls. A seal in the cycle of the fall
  // takes that cycle as the fall, because fall_time is only written at its end.
  logic [63:0] en_q;
  logic [63:0] fallen;
  logic [31:0] fall_time[64];
  logic [ 5:0] seal_stream;
  logic        seal_falls;
  logic        seal_fallen;
  logic [31:0] seal_fall_time;

  assign seal_stream    = rd_seal_ctx[9:4];
  assign seal_falls     = en_q[seal_stream] && !cfg_stream_dl_en[seal_stream];
  assign seal_fallen    = seal_falls || fallen[seal_stream];
  assign seal_fall_time = seal_falls ? time_now[31:0] : fall_time[seal_stream];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      en_q   <= '0;
      fallen <= '0;
      for (int s = 0; s < 64; s++) fall_time[s] <= '0;
    end else begin
      en_q <= cfg_stream_dl_en;
      for (int s = 0; s < 64; s++) begin
        if (en_q[s] && !cfg_stream_dl_en[s]) begin
          fallen[s]    <= 1'b1;
          fall_time[s] <= time_now[31:0];
          if ($test$plusargs("trace_flush"))
            $display("flush: stream %0d falls at %0d", s, time_now);
        end
      end
      if ($test$plusargs("trace_flush") && rd_seal_valid && rd_seal_ready)
        $display(
            "flush: seal of stream %0d release %0d at %0d",
            seal_stream,
            rd_seal_release,
            time_now
        );
      // A disabled stream whose enable never fell since reset has no symbol to seal
      if (rd_seal_valid && rd_seal_ready && !cfg_stream_dl_en[seal_stream]) begin
        a_seal_kept :
        assert (seal_fallen && $signed(rd_seal_release - seal_fall_time) <= LEAD + 1)
        else if (!seal_fallen)
          $error(
              "stream %0d seals a symbol released at %0d and was never enabled",
              seal_stream,
              rd_seal_release
          );
        else
          $error(
              "stream %0d seals a symbol released at %0d after its disable at %0d",
              seal_stream,
              rd_seal_release,
              seal_fall_time - 1
          );
      end
    end
  end

  // ROWS
  // No row of a disabled stream is live from the cycle after the disable shows. From a
  // random start state the reset itself may not yet be seen at the first edge, so the
  // check waits for one.
  bit reset_seen = 1'b0;

  always_ff @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
    if (rst_n && reset_seen) begin
      for (int r = 0; r < 256; r++) begin
        a_row_off :
        assert (!(row_live_q[r] && !en_q[r/4]))
        else $error("row %0d of disabled stream %0d is live", r, r / 4);
      end
    end
  end

endmodule

bind cqf_top cqf_flush_chk u_cqf_flush_chk (
    .clk             (clk_radio),
    .rst_n           (rst_radio_sync_n),
    .time_now        (u_time.now_q),
    .cfg_stream_dl_en(cfg_stream_dl_en),
    .csr_busy_q      (u_csr.flush_busy_q),
    .buf_flush_busy  (buf_flush_busy),
    .upl_flush_busy  (upl_flush_busy),
    .irq_flush_done  (u_csr.flush_done),
    .rd_seal_valid   (rd_seal_valid),
    .rd_seal_ready   (rd_seal_ready),
    .rd_seal_ctx     (rd_seal_ctx),
    .rd_seal_release (rd_seal_release),
    .row_live_q      (u_cpl.u_table.row_live_q)
);
