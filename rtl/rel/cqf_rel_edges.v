// Enable and timeline edges that restart the stream timelines, and the class of the last step.
module cqf_rel_edges (
    input  wire        clk,
    input  wire        rst_n,
    input  wire [63:0] cfg_stream_dl_en,
    input  wire [31:0] sched_now,
    input  wire        time_valid,
    input  wire        time_step_stb,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [63:0] step_size,         // only its sign and size class are used
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [ 5:0] scan_stream,
    output wire        valid_held,        // the timeline was valid in the cycle before as well
    output wire [63:0] edge_en,
    output wire [63:0] edge_pend,
    output wire [63:0] edge_fresh,
    output wire [ 7:0] scan_stamp,
    output wire        after_step,
    output wire        step_far,
    output wire        step_huge,
    output wire        step_back,
    output wire        step_neg,
    output wire        step_drop,
    output wire        step_drop_now,     // as step_drop, with a step reported this cycle
    output wire [31:0] step_low,
    output wire [31:0] step_low_next,     // step_low of the next cycle
    output wire [31:0] drop_release
);

  // Shared constant files hold more than this module uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "cqf_defs.vh"
  `include "cqf_rel.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer NS = CQF_NUM_STREAM;

  reg [NS-1:0] en_q;
  reg time_valid_q;
  reg [NS-1:0] pend_q;
  reg [REL_STAMP_W-1:0] stamp_q[0:NS-1];
  reg [NS-1:0] pend_fresh_q;  // the restart follows an enable
  reg step_seen_q;  // a step while the timeline was invalid
  reg after_step_q;  // the last restart follows a step
  reg step_far_q;  // the last step was far forward
  reg step_huge_q;  // the last step was very far forward
  reg step_back_q;  // the last step was far backward
  reg step_neg_q;  // the last step was backward
  reg step_drop_q;  // the last step was backward by 2^29 cycles or more
  reg [31:0] drop_release_q;  // release of a symbol dropped at that step
  reg [31:0] valid_last_q;  // local time of the last valid cycle
  reg [31:0] step_low_q;  // symbols up to here count as released at a step

  // Step classes: forward by 2^30 cycles or more, forward by 3 * 2^30 or more, and
  // backward by 2^30 or more, and by 2^29 or more. A step of exactly -2^29 has ones
  // from bit 29 up and zeros below, and drops.
  wire step_fwd_far = !step_size[63] && (|step_size[62:REL_FAR_STEP_BIT]);
  wire step_fwd_huge = !step_size[63] && ((|step_size[62:32]) || (&step_size[31:30]));
  wire step_back_far = step_size[63] && !(&step_size[62:REL_FAR_STEP_BIT]);
  wire step_back_drop = step_size[63]
      && !((&step_size[62:REL_DROP_STEP_BIT]) && (|step_size[REL_DROP_STEP_BIT-1:0]));

  // The 1PPS cycle counts on the new timeline as the last valid time plus the step, one
  // before the local time loaded at it. The credit of a dropped symbol is due 16,384
  // cycles after it, so its release is 8,192 cycles earlier. The last valid time holds
  // from the fall of the timeline on, so the release is summed from registers in the
  // cycle after the step is reported, long before the timeline is valid again.
  reg [31:0] drop_base_q;
  reg [31:0] drop_step_q;  // the step, low word
  reg drop_sum_q;

  wire [NS-1:0] en_rise = cfg_stream_dl_en & ~en_q;
  wire valid_rise = time_valid && !time_valid_q;
  integer s;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      en_q         <= {NS{1'b0}};
      time_valid_q <= 1'b0;
      pend_q       <= {NS{1'b0}};
      pend_fresh_q <= {NS{1'b0}};
      step_seen_q  <= 1'b0;
      after_step_q <= 1'b0;
      step_far_q   <= 1'b0;
      step_huge_q  <= 1'b0;
      step_back_q  <= 1'b0;
      step_neg_q   <= 1'b0;
      step_drop_q  <= 1'b0;
      valid_last_q <= 32'd0;
      step_low_q   <= 32'd0;
      for (s = 0; s < NS; s = s + 1) begin
        stamp_q[s] <= {REL_STAMP_W{1'b0}};
      end
    end else begin
      en_q         <= cfg_stream_dl_en;
      time_valid_q <= time_valid;
      if (valid_rise) begin
        after_step_q <= step_seen_q || time_step_stb;
        step_seen_q  <= 1'b0;
      end else if (time_step_stb) begin
        step_seen_q <= 1'b1;
      end
      if (time_step_stb) begin
        step_far_q  <= step_fwd_far;
        step_huge_q <= step_fwd_huge;
        step_back_q <= step_back_far;
        step_neg_q  <= step_size[63];
        step_drop_q <= step_back_drop;
      end
      if (time_valid) begin
        valid_last_q <= sched_now;
      end
      if (time_valid_q && !time_valid) begin
        step_low_q <= valid_last_q;
      end
      pend_q[scan_stream] <= 1'b0;
      pend_fresh_q[scan_stream] <= 1'b0;
      for (s = 0; s < NS; s = s + 1) begin
        if (en_rise[s] || valid_rise) begin
          pend_q[s]  <= 1'b1;
          stamp_q[s] <= sched_now[REL_STAMP_W-1:0];
        end
        if (en_rise[s]) begin
          pend_fresh_q[s] <= 1'b1;
        end
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drop_sum_q <= 1'b0;
    end else begin
      drop_sum_q <= time_step_stb;
    end
  end

  always @(posedge clk) begin
    drop_base_q <= valid_last_q + (REL_DROP_DUE_CYC - CQF_CREDIT_CYC);
    if (time_step_stb) begin
      drop_step_q <= step_size[31:0];
    end
    if (drop_sum_q) begin
      drop_release_q <= rel_add_split(drop_base_q, drop_step_q, 1'b0);
    end
  end

  // The restarts of a valid edge are pending from the cycle after it, so the stream
  // scanned in the edge's own cycle is taken as invalid and restarts at its next visit.
  assign valid_held = time_valid && time_valid_q;
  assign edge_en    = en_q;
  assign edge_pend  = pend_q;
  assign edge_fresh = pend_fresh_q;
  assign scan_stamp = stamp_q[scan_stream];
  assign after_step = after_step_q;
  assign step_far   = step_far_q;
  assign step_huge  = step_huge_q;
  assign step_back  = step_back_q;
  assign step_neg   = step_neg_q;
  assign step_low   = step_low_q;
  assign step_low_next = (time_valid_q && !time_valid) ? valid_last_q : step_low_q;
  assign step_drop  = step_drop_q;
  assign step_drop_now = time_step_stb ? step_back_drop : step_drop_q;
  assign drop_release = drop_release_q;

endmodule
