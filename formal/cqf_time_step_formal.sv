// Step compare of the time base, registered ahead of the pps, against the compare it replaced.
module cqf_time_step_formal (
    input logic        clk,
    input logic        rst_n,
    input logic        tod_valid,
    input logic [47:0] tod_sec,
    input logic [31:0] tod_ns,
    input logic        pps,
    input logic [63:0] cfg_epoch,
    input logic        cfg_epoch_stb,
    input logic        time_ev_ready
);

  // RESET AT START
  logic started_q = 1'b0;
  always_ff @(posedge clk) started_q <= 1'b1;
  always_comb assume (rst_n == started_q);

  cqf_time u_time (
      .clk              (clk),
      .rst_n            (rst_n),
      .tod_valid        (tod_valid),
      .tod_sec          (tod_sec),
      .tod_ns           (tod_ns),
      .pps              (pps),
      .cfg_epoch        (cfg_epoch),
      .cfg_epoch_stb    (cfg_epoch_stb),
      .time_next        (),
      .time_valid       (),
      .time_frame_stb   (),
      .time_frame_id    (),
      .time_frame_cnt   (),
      .time_frame_start (),
      .time_sym_stb     (),
      .time_sym_abs     (),
      .time_sym_aslot   (),
      .time_sym_air     (),
      .time_sym_pos     (),
      .time_sym_subframe(),
      .time_sym_slot    (),
      .time_sym_symbol  (),
      .time_sym_frame   (),
      .time_step_stb    (),
      .time_step_size   (),
      .time_ev_valid    (),
      .time_ev_ready    (time_ev_ready),
      .time_ev_id       (),
      .time_ev_inc      (),
      .time_irq_step    (),
      .time_hold_egress ()
  );

  // REFERENCE COMPARE
  // The direct 64-bit compare on the pps cycle. When these hold in every
  // cycle, the rest of the unit sees the same step and derivation starts.
  logic differs;
  logic step_hit_ref;
  logic derive_start_ref;

  assign differs = (u_time.tod_cyc_q != u_time.now_inc_q);
  assign step_hit_ref = pps && u_time.aligned_q && differs;
  assign derive_start_ref = (pps && (!u_time.aligned_q || step_hit_ref))
      || (cfg_epoch_stb && u_time.aligned_q);

  always @(posedge clk) begin
    if (rst_n) begin
      assert (u_time.tod_differs_q == differs);
      assert (u_time.step_hit == step_hit_ref);
      assert (u_time.derive_start == derive_start_ref);
    end
  end

endmodule
