// Capture selector: groups beats into PRBs, checks their order and keeps those inside a section.
module cqf_ulp_cap_sel (
    input  wire          clk,
    input  wire          rst_n,
    // beats, packets and sections from the front end
    input  wire          beat_valid,
    output wire          beat_ready,
    input  wire [ 138:0] beat_data,
    input  wire          pkt_valid,
    output wire          pkt_ready,
    input  wire [ 115:0] pkt_data,
    input  wire          sec_valid,
    output wire          sec_ready,
    input  wire [1659:0] sec_data,
    // kept PRBs to the compressor
    output wire          comp_in_valid,
    input  wire          comp_in_ready,
    output wire [ 127:0] comp_in_data,
    output wire          comp_in_last,
    output wire [   7:0] comp_in_comp,
    output wire [  11:0] comp_in_remask,
    // PRB records beside the compressor
    output wire          side_valid,
    input  wire          side_ready,
    output wire [  46:0] side_data,
    // packet records to the writer
    output wire          ctx_valid,
    input  wire          ctx_ready,
    output wire [ 143:0] ctx_data
);

  `include "cqf_defs.vh"
  `include "cqf_ul.vh"
  `include "cqf_ulp.vh"

  localparam integer SECTIONS = CQF_ROW_SECTIONS;

  // STAGE 0: BEAT QUEUE HEAD
  wire [127:0] head_data = beat_data[ULP_BT_DATA_LO+:128];
  wire [8:0] head_prb = beat_data[ULP_BT_PRB_LO+:CQF_PRB_W];
  wire head_first = beat_data[ULP_BT_FIRST];
  wire head_last = beat_data[ULP_BT_LAST];
  wire pkt_drop = pkt_data[ULP_PK_DROP];
  wire [8:0] pkt_nprb = pkt_data[ULP_PK_NPRB_LO+:CQF_NUM_PRB_W];
  wire [31:0] sec_mask = sec_data[32*CQF_US_W+:32];

  reg pkt_busy_q;  // a packet is inside the selector
  reg [1:0] idx_q;  // beat of the next PRB
  reg prev_valid_q;
  reg [8:0] prev_prb_q;  // last PRB that passed the order check
  wire ctx_in_ready;
  wire adv;

  // A packet starts only once the previous one has left every stage, because
  // its packet record and sections stay at the queue heads until then.
  wire start_ok = !pkt_busy_q && pkt_valid && (pkt_drop || sec_valid) && ctx_in_ready;
  wire head_ok = head_first ? start_ok : pkt_busy_q;
  wire go_s0 = beat_valid && head_ok && adv;
  wire [1:0] head_idx = head_first ? 2'd0 : idx_q;
  wire prb_start = (head_idx == 2'd0);
  wire order_ok = (head_first || !prev_valid_q || (head_prb > prev_prb_q)) && (head_prb < pkt_nprb);

  assign beat_ready = beat_valid && head_ok && adv;

  reg [SECTIONS-1:0] hit;
  reg [CQF_PRB_W:0] sec_end;
  integer i;

  always @(*) begin
    for (i = 0; i < SECTIONS; i = i + 1) begin
      sec_end = {1'b0, sec_data[CQF_US_W*i+CQF_US_START_LO+:CQF_PRB_W]}
              + {1'b0, sec_data[CQF_US_W*i+CQF_US_NUM_LO+:CQF_NUM_PRB_W]};
      hit[i] = sec_mask[i] && (head_prb >= sec_data[CQF_US_W*i+CQF_US_START_LO+:CQF_PRB_W])
             && ({1'b0, head_prb} < sec_end);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idx_q        <= 2'd0;
      prev_valid_q <= 1'b0;
      prev_prb_q   <= 9'd0;
    end else if (go_s0) begin
      idx_q <= (head_idx == 2'd2) ? 2'd0 : head_idx + 2'd1;
      if (head_first) begin
        prev_valid_q <= 1'b0;
      end
      if (prb_start && order_ok) begin
        prev_valid_q <= 1'b1;
        prev_prb_q   <= head_prb;
      end
    end
  end

  // STAGE 1
  reg                valid_s1;
  reg [       127:0] data_s1;
  reg [         8:0] prb_s1;
  reg [         1:0] idx_s1;
  reg                first_s1;
  reg                last_s1;
  reg                order_ok_s1;
  reg                drop_s1;
  reg [SECTIONS-1:0] hit_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
    end else if (adv) begin
      valid_s1 <= go_s0;
    end
  end

  always @(posedge clk) begin
    if (adv) begin
      data_s1     <= head_data;
      prb_s1      <= head_prb;
      idx_s1      <= head_idx;
      first_s1    <= head_first;
      last_s1     <= head_last;
      order_ok_s1 <= order_ok;
      drop_s1     <= pkt_drop;
      hit_s1      <= hit;
    end
  end

  // SECTION PICK AND RUNS
  // Sections of a row never share a PRB, so the lowest hit is the only one.
  reg [CQF_COMP_W-1:0] pick_comp;
  reg [CQF_REMASK_W-1:0] pick_remask;
  reg [CQF_SECTION_ID_W-1:0] pick_secid;
  reg any_hit;

  always @(*) begin
    pick_comp   = {CQF_COMP_W{1'b0}};
    pick_remask = {CQF_REMASK_W{1'b0}};
    pick_secid  = {CQF_SECTION_ID_W{1'b0}};
    any_hit     = 1'b0;
    for (i = SECTIONS - 1; i >= 0; i = i - 1) begin
      if (hit_s1[i]) begin
        pick_comp   = sec_data[CQF_US_W*i+CQF_US_COMP_LO+:CQF_COMP_W];
        pick_remask = sec_data[CQF_US_W*i+CQF_US_REMASK_LO+:CQF_REMASK_W];
        pick_secid  = sec_data[CQF_US_W*i+CQF_US_SECID_LO+:CQF_SECTION_ID_W];
        any_hit     = 1'b1;
      end
    end
  end

  reg kept_q;  // PRB decision, held for its three beats
  reg run_first_q;
  reg [8:0] start_q;
  reg [7:0] comp_q;
  reg [11:0] remask_q;
  reg [11:0] secid_q;
  reg have_kept_q;
  reg [8:0] last_kept_q;
  reg [11:0] last_secid_q;
  reg order_q;  // the packet broke the PRB order
  wire step_s1 = valid_s1 && adv;
  wire start_s1 = (idx_s1 == 2'd0);
  wire kept_s1 = !drop_s1 && order_ok_s1 && any_hit;
  wire have_kept = have_kept_q && !first_s1;
  wire continues = have_kept && (prb_s1 == last_kept_q + 9'd1) && (pick_secid == last_secid_q);
  wire short_s1 = last_s1 && (idx_s1 != 2'd2);
  wire order_s1 = !drop_s1 && ((start_s1 && !order_ok_s1) || short_s1);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kept_q       <= 1'b0;
      run_first_q  <= 1'b0;
      have_kept_q  <= 1'b0;
      last_kept_q  <= 9'd0;
      last_secid_q <= 12'd0;
      order_q      <= 1'b0;
    end else if (step_s1) begin
      order_q <= (order_q && !first_s1) || order_s1;
      if (first_s1) begin
        have_kept_q <= 1'b0;
      end
      if (start_s1) begin
        kept_q      <= kept_s1;
        run_first_q <= !continues;
        if (kept_s1) begin
          have_kept_q  <= 1'b1;
          last_kept_q  <= prb_s1;
          last_secid_q <= pick_secid;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (step_s1 && start_s1) begin
      start_q  <= prb_s1;
      comp_q   <= pick_comp;
      remask_q <= pick_remask;
      secid_q  <= pick_secid;
    end
  end

  // STAGE 2
  reg         valid_s2;
  reg [127:0] data_s2;
  reg [  1:0] idx_s2;
  reg         last_s2;
  reg         drop_s2;
  reg         order_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2 <= 1'b0;
    end else if (adv) begin
      valid_s2 <= valid_s1;
    end
  end

  always @(posedge clk) begin
    if (adv) begin
      data_s2  <= data_s1;
      idx_s2   <= idx_s1;
      last_s2  <= last_s1;
      drop_s2  <= drop_s1;
      order_s2 <= (order_q && !first_s1) || order_s1;
    end
  end

  // COMPRESSOR FEED
  // A kept PRB cut short by tlast is filled up with zero beats, so the
  // compressor always sees three, and its record marks it for discard.
  reg pad_q;
  reg [1:0] pad_idx_q;
  wire short_s2 = last_s2 && (idx_s2 != 2'd2);
  wire [1:0] feed_idx = pad_q ? pad_idx_q : idx_s2;
  wire feed_final = (feed_idx == 2'd2);
  wire need_side = kept_q ? feed_final : last_s2;
  wire feed_valid = valid_s2 && kept_q && (!need_side || side_ready);
  wire feed_take = feed_valid && comp_in_ready;
  wire       consume = kept_q ? (feed_take && (feed_final || !short_s2))
                              : (valid_s2 && (!last_s2 || side_ready));
  wire side_push = kept_q ? (feed_take && feed_final) : (valid_s2 && last_s2 && side_ready);

  assign adv            = !valid_s2 || consume;
  assign comp_in_valid  = feed_valid;
  assign comp_in_data   = pad_q ? 128'd0 : data_s2;
  assign comp_in_last   = feed_final;
  assign comp_in_comp   = comp_q;
  assign comp_in_remask = remask_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pad_q     <= 1'b0;
      pad_idx_q <= 2'd0;
    end else if (feed_take) begin
      if (feed_final) begin
        pad_q <= 1'b0;
      end else if (short_s2) begin
        pad_q     <= 1'b1;
        pad_idx_q <= feed_idx + 2'd1;
      end
    end
  end

  // PRB RECORDS
  assign side_valid = side_push;
  assign side_data = {
    secid_q,
    remask_q,
    comp_q,
    start_q,
    order_s2,
    drop_s2,
    last_s2,
    run_first_q,
    kept_q && short_s2,
    kept_q
  };

  // PACKET END
  wire pkt_done = consume && last_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pkt_busy_q <= 1'b0;
    end else if (go_s0 && head_first) begin
      pkt_busy_q <= 1'b1;
    end else if (pkt_done) begin
      pkt_busy_q <= 1'b0;
    end
  end

  assign pkt_ready = pkt_done;
  assign sec_ready = pkt_done && !drop_s2;

  // PACKET RECORDS
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ULP_PKT_AW:0] ctx_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // The packet record goes on with its row's filterIndex and job offset, which a dropped
  // packet does not need.
  wire [3:0] sec_filter = sec_data[32*CQF_US_W+32+:4];
  wire [23:0] sec_offset = sec_data[32*CQF_US_W+36+:24];

  cqf_fifo_wide #(
      .WIDTH (ULP_CTX_W),
      .DEPTH (ULP_PKT_DEPTH),
      .ADDR_W(ULP_PKT_AW)
  ) u_ctxq (
      .clk           (clk),
      .rst_n         (rst_n),
      .fifo_in_valid (go_s0 && head_first),
      .fifo_in_ready (ctx_in_ready),
      .fifo_in_data  ({pkt_drop ? 28'd0 : {sec_offset, sec_filter}, pkt_data}),
      .fifo_out_valid(ctx_valid),
      .fifo_out_ready(ctx_ready),
      .fifo_out_data (ctx_data),
      .fifo_count    (ctx_count)
  );

endmodule
