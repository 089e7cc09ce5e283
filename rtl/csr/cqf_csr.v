// APB4 register file, counters, window sets and interrupts of the block.
module cqf_csr (
    input  wire          clk,
    input  wire          rst_n,
    input  wire          psel,
    input  wire          penable,
    input  wire          pwrite,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [  15:0] paddr,               // byte lanes ignored, accesses are whole words
    input  wire [  31:0] pwdata,
    input  wire [   3:0] pstrb,
    input  wire [   2:0] pprot,               // every access is allowed
    /* verilator lint_on UNUSEDSIGNAL */
    output wire          pready,
    output wire [  31:0] prdata,
    output wire          pslverr,
    output wire          cfg_promisc,
    output wire          cfg_bcast,
    output wire [  47:0] cfg_mac_da,
    output wire [  15:0] cfg_ethertype,
    output wire          cfg_vlan_untagged,
    output wire          cfg_vlan_tagged,
    output wire [   3:0] cfg_vlan_vid_en,
    output wire [  47:0] cfg_vlan_vid,
    output wire [  15:0] cfg_eaxc_fields,
    output wire [ 511:0] cfg_eaxc_dl,
    output wire [ 511:0] cfg_eaxc_ul,
    output wire [  63:0] cfg_stream_dl_en,
    output wire [ 575:0] cfg_stream_dl_nprb,
    output wire [1279:0] cfg_latency_dl,
    output wire [  63:0] cfg_epoch,
    output wire          cfg_epoch_stb,
    output wire [ 223:0] cfg_wset_active,
    output wire [ 223:0] cfg_wset_prev,
    output wire [  63:0] cfg_wset_switch,
    output wire [  63:0] cfg_stream_ul_en,
    output wire [ 575:0] cfg_stream_ul_nprb,
    output wire [  47:0] cfg_mac_sa,
    output wire [  47:0] cfg_ul_da,
    output wire          cfg_ul_vlan_en,
    output wire [  15:0] cfg_ul_vlan_tci,
    output wire [  13:0] cfg_ul_mtu,
    output wire [  31:0] cfg_dm_rx_delay,
    output wire [  63:0] cfg_dm_resp_comp,
    output wire [  63:0] cfg_dm_req_comp,
    output wire          csr_dm_start_valid,
    output wire [   8:0] csr_dm_start,
    input  wire          owd_dm_start_room,
    output reg           csr_dm_req_valid,
    output reg           csr_dm_req_clear,
    output reg  [   9:0] csr_dm_req_index,
    input  wire          owd_dm_rsp_valid,
    input  wire [  31:0] owd_dm_rsp_data,
    input  wire [  63:0] time_next,
    input  wire          time_valid,
    input  wire          time_frame_stb,
    input  wire [  63:0] time_frame_start,
    input  wire          time_step_stb,
    input  wire [  63:0] time_step_size,
    input  wire [  12:0] buf_used_blocks,
    input  wire [  12:0] buf_peak_blocks,
    input  wire [  12:0] ulbuf_used_blocks,
    input  wire [  12:0] ulbuf_peak_blocks,
    input  wire          rx_ev_valid,
    output wire          rx_ev_ready,
    input  wire [  10:0] rx_ev_id,
    input  wire [   7:0] rx_ev_inc,
    input  wire          time_ev_valid,
    output wire          time_ev_ready,
    input  wire [  10:0] time_ev_id,
    input  wire [   7:0] time_ev_inc,
    input  wire          cpl_ev_valid,
    output wire          cpl_ev_ready,
    input  wire [  10:0] cpl_ev_id,
    input  wire [   7:0] cpl_ev_inc,
    input  wire          upl_ev_valid,
    output wire          upl_ev_ready,
    input  wire [  10:0] upl_ev_id,
    input  wire [   7:0] upl_ev_inc,
    input  wire          rel_ev_valid,
    output wire          rel_ev_ready,
    input  wire [  10:0] rel_ev_id,
    input  wire [   7:0] rel_ev_inc,
    input  wire          owd_ev_valid,
    output wire          owd_ev_ready,
    input  wire [  10:0] owd_ev_id,
    input  wire [   7:0] owd_ev_inc,
    input  wire          ulc_ev_valid,
    output wire          ulc_ev_ready,
    input  wire [  10:0] ulc_ev_id,
    input  wire [   7:0] ulc_ev_inc,
    input  wire          cap_ev_valid,
    output wire          cap_ev_ready,
    input  wire [  10:0] cap_ev_id,
    input  wire [   7:0] cap_ev_inc,
    input  wire          tx_ev_valid,
    output wire          tx_ev_ready,
    input  wire [  10:0] tx_ev_id,
    input  wire [   7:0] tx_ev_inc,
    input  wire          time_irq_step,
    input  wire          buf_irq_exhaust,
    input  wire          rx_irq_overflow,
    input  wire          rel_irq_missed,
    input  wire          rx_irq_abort,
    input  wire          ulc_irq_cmd_drop,
    output reg           irq,
    input  wire          buf_flush_busy,
    input  wire          upl_flush_busy
);

  `include "cqf_defs.vh"
  `include "cqf_regs.vh"
  `include "cqf_csr.vh"
  `include "cqf_ul.vh"

  // LOCAL TIME
  // The time base presents local time a cycle early, so this copy is local time.
  reg  [63:0] time_now_q;
  wire [63:0] time_now = time_now_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      time_now_q <= 64'd0;
    end else begin
      time_now_q <= time_next;
    end
  end

  localparam integer WORD_W = 32;

  // REGISTERS
  reg [CSR_NUM_IRQ-1:0] irq_status_q;
  reg [WORD_W-1:0] time_hi_q;
  reg [CQF_TIME_W-1:0] time_step_q;

  wire wset_pending;
  wire wset_refused;
  wire wset_irq_refused;
  wire wset_irq_switch;
  wire tab_guard_bad;
  wire [WORD_W-1:0] tab_value;
  wire [WORD_W-1:0] reg_value;
  wire [CSR_NUM_IRQ-1:0] irq_enable;
  wire [CQF_WSET_W-1:0] wset_shadow_ns;

  // ADDRESS DECODE
  wire [15:0] word_addr = {paddr[15:2], 2'b00};
  wire stream_mu_reserved = (paddr[3:2] == CSR_MU_RESERVED[1:0]);

  wire in_eaxc_dl = (paddr[15:6] == CQF_REG_EAXC_DL0[15:6]);
  wire in_eaxc_ul = (paddr[15:6] == CQF_REG_EAXC_UL0[15:6]);
  wire in_stream = (paddr[15:8] == CQF_REG_STREAM_DL0[15:8]);
  wire in_stream_ul = (paddr[15:8] == CQF_REG_STREAM_UL0[15:8]);
  wire in_latency = (paddr[15:8] == CQF_REG_LATENCY_DL0[15:8]);
  wire in_counter = (paddr[15:13] == CQF_REG_COUNTER0[15:13]);
  wire in_result = (paddr[15:12] == CQF_REG_DM_RESULT0[15:12]);
  wire result_count = (paddr[3:2] == 2'd3);
  wire in_vid = (paddr[15:4] == CQF_REG_VLAN_VID0[15:4]);
  wire in_wshadow = (paddr[15:5] == CQF_REG_T2A_MIN_UP[15:5]) && (word_addr != CQF_REG_WIN_CTRL);

  // VALUE CHECKS
  wire [CQF_NUM_PRB_W-1:0] wr_nprb = pwdata[CQF_NUM_PRB_W-1:0];
  wire nprb_bad = (wr_nprb == {CQF_NUM_PRB_W{1'b0}}) || (wr_nprb > CQF_MAX_PRB[CQF_NUM_PRB_W-1:0]);
  wire nprb_short = (wr_nprb < CQF_DL_MIN_PRB[CQF_NUM_PRB_W-1:0]);
  wire [2:0] wr_mu_mask = pwdata[CQF_EAXC_F_MUMASK_LO+:3];
  wire [1:0] wr_def_mu = pwdata[CQF_EAXC_F_DEFMU_LO+:2];
  wire [3:0] wr_mu_padded = {1'b0, wr_mu_mask};
  wire def_mu_bad = (wr_def_mu == CSR_MU_RESERVED[1:0]) || !wr_mu_padded[wr_def_mu];
  wire mtu_bad = (pwdata < {18'd0, CQF_UL_MTU_MIN}) || (pwdata > {18'd0, CQF_UL_MTU_MAX});


  // eAxC ID split: widths add up to 16, DU_port at most 2 bits
  wire [5:0] fields_sum = {2'b00, pwdata[3:0]} + {2'b00, pwdata[7:4]} + {2'b00, pwdata[11:8]} +
      {2'b00, pwdata[15:12]};
  wire fields_bad = (fields_sum != 6'd16) || (pwdata[3:0] > CQF_DU_PORT_MAX_W[3:0]);

  // DOWNLINK FLUSH
  // A disabling write shows on the stream enables in the next cycle, and the fall is
  // taken as busy at once so that a write judged in that cycle already sees it.
  reg [CQF_NUM_STREAM-1:0] dl_en_q;
  reg flush_busy_q;
  reg [1:0] flush_settle_q;
  wire dl_en_fall = |(dl_en_q & ~cfg_stream_dl_en);
  wire flush_busy = flush_busy_q || dl_en_fall;
  wire flush_done = flush_busy_q && !dl_en_fall && (flush_settle_q == 2'd0) &&
      !buf_flush_busy && !upl_flush_busy;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dl_en_q        <= {CQF_NUM_STREAM{1'b0}};
      flush_busy_q   <= 1'b0;
      flush_settle_q <= 2'd0;
    end else begin
      dl_en_q <= cfg_stream_dl_en;
      if (dl_en_fall) begin
        flush_busy_q   <= 1'b1;
        flush_settle_q <= CSR_FLUSH_SETTLE;
      end else begin
        if (flush_settle_q != 2'd0) begin
          flush_settle_q <= flush_settle_q - 2'd1;
        end
        if (flush_done) begin
          flush_busy_q <= 1'b0;
        end
      end
    end
  end

  // WINDOW SET LIMITS
  wire [CQF_LATENCY_W-1:0] enable_room;
  wire [2:0] enable_mu_ok;
  wire [2:0] enable_ul_mu_ok;

  // SETUP PHASE: LIVE VALUES AND ERRORS
  // A request is captured once, normally in its setup phase. One whose setup
  // phase fell in reset is captured in its access phase and waits a cycle more.
  // Registers that change on their own are sampled here, while those that only
  // an APB write changes are read a cycle later from the captured address.
  reg held_q;
  wire apb_setup = psel && !held_q;
  wire apb_access = psel && penable && held_q;

  reg [WORD_W-1:0] live_value;
  reg addr_hit;
  reg addr_ro;
  reg value_bad;

  always @(*) begin
    live_value = {WORD_W{1'b0}};
    addr_hit   = 1'b1;
    addr_ro    = 1'b0;
    value_bad  = 1'b0;
    if (in_counter) begin
      addr_ro = 1'b1;
    end else if (in_result) begin
      addr_ro = !result_count;
    end else if (in_eaxc_dl) begin
      value_bad = def_mu_bad;
    end else if (in_eaxc_ul) begin
      value_bad = def_mu_bad;
    end else if (in_stream) begin
      value_bad = nprb_bad || nprb_short || stream_mu_reserved;
    end else if (in_stream_ul) begin
      value_bad = nprb_bad || stream_mu_reserved;
    end else if (in_latency) begin
      value_bad = stream_mu_reserved;
    end else if (in_vid || in_wshadow) begin
      value_bad = 1'b0;  // every value is taken
    end else begin
      case (word_addr)
        CQF_REG_ID: addr_ro = 1'b1;
        CQF_REG_STATUS: begin
          live_value[CSR_STATUS_VALID]   = time_valid;
          live_value[CSR_STATUS_PENDING] = wset_pending;
          addr_ro                        = 1'b1;
        end
        CQF_REG_IRQ_STATUS: live_value[CSR_NUM_IRQ-1:0] = irq_status_q;
        CQF_REG_EAXC_FIELDS: value_bad = fields_bad;
        CQF_REG_WIN_CTRL: begin
          live_value[CSR_WIN_CTRL_PENDING] = wset_pending;
          live_value[CSR_WIN_CTRL_REFUSED] = wset_refused;
        end
        CQF_REG_TIME_LO: begin
          live_value = time_now[31:0];
          addr_ro    = 1'b1;
        end
        CQF_REG_TIME_HI: begin
          live_value = time_hi_q;
          addr_ro    = 1'b1;
        end
        CQF_REG_TIME_STEP_LO: begin
          live_value = time_step_q[31:0];
          addr_ro    = 1'b1;
        end
        CQF_REG_TIME_STEP_HI: begin
          live_value = time_step_q[63:32];
          addr_ro    = 1'b1;
        end
        CQF_REG_BUF_STATUS: begin
          live_value[CQF_BLK_IDX_W-1:0] = buf_used_blocks;
          live_value[CSR_BUF_PEAK_LO+:CQF_BLK_IDX_W] = buf_peak_blocks;
          addr_ro = 1'b1;
        end
        CQF_REG_UL_BUF_STATUS: begin
          live_value[CQF_BLK_IDX_W-1:0] = ulbuf_used_blocks;
          live_value[CSR_BUF_PEAK_LO+:CQF_BLK_IDX_W] = ulbuf_peak_blocks;
          addr_ro = 1'b1;
        end
        CQF_REG_DL_FLUSH: begin
          live_value[0] = flush_busy;
          addr_ro       = 1'b1;
        end
        CQF_REG_UL_MTU: value_bad = mtu_bad;
        // stored registers, read in the access phase
        CQF_REG_CTRL, CQF_REG_IRQ_ENABLE, CQF_REG_MAC_DA_LO, CQF_REG_MAC_DA_HI, CQF_REG_ETHERTYPE,
        CQF_REG_VLAN_CTRL, CQF_REG_EPOCH_LO, CQF_REG_EPOCH_HI, CQF_REG_MAC_SA_LO,
        CQF_REG_MAC_SA_HI, CQF_REG_UL_DA_LO, CQF_REG_UL_DA_HI, CQF_REG_UL_VLAN,
        CQF_REG_DM_START, CQF_REG_DM_RX_DELAY, CQF_REG_DM_RESP_COMP_LO, CQF_REG_DM_RESP_COMP_HI,
        CQF_REG_DM_REQ_COMP_LO, CQF_REG_DM_REQ_COMP_HI:
        ;
        default: addr_hit = 1'b0;
      endcase
    end
  end

  wire setup_err = pwrite ? (!addr_hit || addr_ro || value_bad || (pstrb != 4'hF)) : !addr_hit;
  wire setup_cnt_read = apb_setup && !pwrite && in_counter;
  // A result access fails only as a write to a read-only word or with a partial
  // strobe, which is written out here to keep the value checks off this path.
  wire setup_result = apb_setup && in_result && !(pwrite && (!result_count || (pstrb != 4'hF)));
  wire setup_plain_read = apb_setup && !pwrite && !in_counter && !in_result;

  // CAPTURED ADDRESS
  // Writes and the stored half of a read decode the address captured with the
  // request, which APB holds stable until the access ends.
  reg [15:2] acc_addr_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_addr_q <= 14'd0;
    end else if (apb_setup) begin
      acc_addr_q <= paddr[15:2];
    end
  end

  wire [15:0] acc_word = {acc_addr_q, 2'b00};
  wire acc_in_eaxc_dl = (acc_word[15:6] == CQF_REG_EAXC_DL0[15:6]);
  wire acc_in_eaxc_ul = (acc_word[15:6] == CQF_REG_EAXC_UL0[15:6]);
  wire acc_in_stream = (acc_word[15:8] == CQF_REG_STREAM_DL0[15:8]);
  wire acc_in_stream_ul = (acc_word[15:8] == CQF_REG_STREAM_UL0[15:8]);
  wire acc_in_latency = (acc_word[15:8] == CQF_REG_LATENCY_DL0[15:8]);
  wire acc_in_result = (acc_word[15:12] == CQF_REG_DM_RESULT0[15:12]);
  wire acc_in_vid = (acc_word[15:4] == CQF_REG_VLAN_VID0[15:4]);
  wire acc_in_wshadow = (acc_word[15:5] == CQF_REG_T2A_MIN_UP[15:5]) &&
      (acc_word != CQF_REG_WIN_CTRL);

  // WRITE GUARDS
  // A DM_START write is refused when the start queue has no room in its wait cycle.
  reg guard_start_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      guard_start_q <= 1'b0;
    end else if (apb_setup) begin
      guard_start_q <= pwrite && (word_addr == CQF_REG_DM_START);
    end
  end

  wire guard_bad = tab_guard_bad || (guard_start_q && !owd_dm_start_room);

  // APB RESPONSE
  // Every write waits one cycle, in which its guards are judged. The write
  // strobes are registered there, one per register group, because the access
  // must complete in the next cycle and the strobes reach over a thousand flops.
  reg [WORD_W-1:0] prdata_q;
  reg [WORD_W-1:0] live_q;
  reg fill_q;  // a plain read forms its data from the captured address
  reg judge_q;  // a write is in its wait cycle
  reg err_q;
  reg cnt_wait_q;
  reg cnt_req_q;
  reg dm_wait_q;
  reg [CQF_CNT_IDX_W-1:0] cnt_index_q;
  reg wr_eaxc_dl_q;
  reg wr_eaxc_ul_q;
  reg wr_stream_q;
  reg wr_stream_ul_q;
  reg wr_latency_q;
  reg wr_vid_q;
  reg wr_wshadow_q;
  reg wr_single_q;
  wire cnt_rsp_valid;
  wire [WORD_W-1:0] cnt_rsp_data;
  wire setup_plain_write = apb_setup && pwrite && !setup_result;
  wire judged_err = err_q || guard_bad;
  wire judged_ok = judge_q && !judged_err;
  wire acc_single = !acc_in_eaxc_dl && !acc_in_eaxc_ul && !acc_in_stream && !acc_in_stream_ul &&
      !acc_in_latency && !acc_in_vid && !acc_in_wshadow && !acc_in_result;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prdata_q       <= {WORD_W{1'b0}};
      live_q         <= {WORD_W{1'b0}};
      fill_q         <= 1'b0;
      judge_q        <= 1'b0;
      err_q          <= 1'b0;
      cnt_wait_q     <= 1'b0;
      cnt_req_q      <= 1'b0;
      dm_wait_q      <= 1'b0;
      cnt_index_q    <= {CQF_CNT_IDX_W{1'b0}};
      time_hi_q      <= {WORD_W{1'b0}};
      held_q         <= 1'b0;
      wr_eaxc_dl_q   <= 1'b0;
      wr_eaxc_ul_q   <= 1'b0;
      wr_stream_q    <= 1'b0;
      wr_stream_ul_q <= 1'b0;
      wr_latency_q   <= 1'b0;
      wr_vid_q       <= 1'b0;
      wr_wshadow_q   <= 1'b0;
      wr_single_q    <= 1'b0;
    end else begin
      cnt_req_q      <= setup_cnt_read;
      fill_q         <= setup_plain_read;
      judge_q        <= setup_plain_write;
      wr_eaxc_dl_q   <= judged_ok && acc_in_eaxc_dl;
      wr_eaxc_ul_q   <= judged_ok && acc_in_eaxc_ul;
      wr_stream_q    <= judged_ok && acc_in_stream;
      wr_stream_ul_q <= judged_ok && acc_in_stream_ul;
      wr_latency_q   <= judged_ok && acc_in_latency;
      wr_vid_q       <= judged_ok && acc_in_vid;
      wr_wshadow_q   <= judged_ok && acc_in_wshadow;
      wr_single_q    <= judged_ok && acc_single;
      if (apb_setup) begin
        held_q <= 1'b1;
      end else if (apb_access && pready) begin
        held_q <= 1'b0;
      end
      if (apb_setup) begin
        live_q <= pwrite ? {WORD_W{1'b0}} : live_value;
        err_q  <= setup_err;
      end else if (judge_q) begin
        err_q <= judged_err;
      end
      if (setup_cnt_read) begin
        cnt_wait_q  <= 1'b1;
        cnt_index_q <= paddr[CQF_CNT_IDX_W+1:2];
      end else if (cnt_rsp_valid) begin
        cnt_wait_q <= 1'b0;
      end
      if (setup_result) begin
        dm_wait_q <= 1'b1;
      end else if (owd_dm_rsp_valid) begin
        dm_wait_q <= 1'b0;
      end
      // A response only comes while its access waits, never beside a setup
      // phase, so the read data is picked without the address decode.
      if (apb_setup) begin
        prdata_q <= {WORD_W{1'b0}};
      end else if (fill_q) begin
        prdata_q <= live_q | reg_value | tab_value;
      end else if (cnt_rsp_valid) begin
        prdata_q <= cnt_rsp_data;
      end else if (owd_dm_rsp_valid && !pwrite) begin
        prdata_q <= owd_dm_rsp_data;
      end
      if (apb_setup && !pwrite && (word_addr == CQF_REG_TIME_LO)) begin
        time_hi_q <= time_now[63:32];
      end
    end
  end

  assign pready  = held_q && !fill_q && !judge_q && !cnt_wait_q && !dm_wait_q;
  assign prdata  = prdata_q;
  assign pslverr = apb_access && pready && err_q;

  // ACCESS PHASE: WRITES
  wire wset_commit = wr_single_q && (acc_word == CQF_REG_WIN_CTRL) && pwdata[CSR_WIN_CTRL_COMMIT];

  // EPOCH HOLD
  // An EPOCH_HI write disables the downlink streams while the registers keep their
  // values, entry e in the cycle after W + 3e, so that the buffer sees the streams of
  // one entry fall at a time, as after separate APB writes. They are enabled again together in the first cycle at
  // least 12,336 after the write in which BUSY reads clear. A write before the timeline
  // is first valid, or one that finds no stream on and no hold running, has nothing to
  // flush and starts no hold.
  wire [CQF_NUM_STREAM-1:0] tab_stream_dl_en;
  wire epoch_write = wr_single_q && (acc_word == CQF_REG_EPOCH_HI);
  reg time_seen_q;
  reg epoch_hold_q;
  reg dl_any_on_q;
  reg [CSR_EPOCH_HOLD_W-1:0] hold_left_q;
  reg [CQF_NUM_EAXC-1:0] hold_off_q;  // entries disabled so far
  reg [1:0] stagger_q;  // cycles since the last entry was disabled
  wire hold_start = epoch_write && time_seen_q && (epoch_hold_q || dl_any_on_q);
  wire busy_clears = !flush_busy || flush_done;  // BUSY reads clear in the next cycle

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      time_seen_q  <= 1'b0;
      dl_any_on_q  <= 1'b0;
      epoch_hold_q <= 1'b0;
      hold_left_q  <= {CSR_EPOCH_HOLD_W{1'b0}};
      hold_off_q   <= {CQF_NUM_EAXC{1'b0}};
      stagger_q    <= 2'd0;
    end else begin
      time_seen_q <= time_seen_q || time_valid;
      dl_any_on_q <= |tab_stream_dl_en;
      if (hold_start && !epoch_hold_q) begin
        hold_off_q <= {{(CQF_NUM_EAXC - 1) {1'b0}}, 1'b1};
        stagger_q  <= 2'd0;
      end else if (epoch_hold_q) begin
        stagger_q <= (stagger_q == 2'd2) ? 2'd0 : stagger_q + 2'd1;
        if (stagger_q == 2'd2) begin
          hold_off_q <= {hold_off_q[CQF_NUM_EAXC-2:0], 1'b1};
        end
      end
      if (hold_start) begin
        epoch_hold_q <= 1'b1;
        hold_left_q  <= CSR_EPOCH_HOLD;
      end else begin
        if (hold_left_q != {CSR_EPOCH_HOLD_W{1'b0}}) begin
          hold_left_q <= hold_left_q - 1'b1;
        end else if (busy_clears) begin
          epoch_hold_q <= 1'b0;
          hold_off_q   <= {CQF_NUM_EAXC{1'b0}};
        end
      end
    end
  end

  // An entry not yet reached keeps the enables that the units saw in the cycle before,
  // so a register write to it can neither enable a stream nor make it fall in the
  // same cycle as another entry.
  genvar g;
  generate
    for (g = 0; g < CQF_NUM_STREAM; g = g + 1) begin : g_dl_en
      assign cfg_stream_dl_en[g] = epoch_hold_q ? (dl_en_q[g] && !hold_off_q[g/4]) :
          tab_stream_dl_en[g];
    end
  endgenerate

  // DELAY MEASUREMENT
  // A result access is passed to owd in the cycle after its setup phase and
  // completes when owd answers. A write to the count word clears the id.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_dm_req_valid <= 1'b0;
      csr_dm_req_clear <= 1'b0;
      csr_dm_req_index <= 10'd0;
    end else begin
      csr_dm_req_valid <= setup_result;
      if (setup_result) begin
        csr_dm_req_clear <= pwrite;
        csr_dm_req_index <= paddr[11:2];
      end
    end
  end

  // TIME STEP
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      time_step_q <= {CQF_TIME_W{1'b0}};
    end else if (time_step_stb) begin
      time_step_q <= time_step_size;
    end
  end

  // INTERRUPTS
  wire [CSR_NUM_IRQ-1:0] irq_cause;
  assign irq_cause[CQF_IRQ_TIME_STEP]   = time_irq_step;
  assign irq_cause[CQF_IRQ_EXHAUST]     = buf_irq_exhaust;
  assign irq_cause[CQF_IRQ_OVERFLOW]    = rx_irq_overflow;
  assign irq_cause[CQF_IRQ_REL_MISS]    = rel_irq_missed;
  assign irq_cause[CQF_IRQ_WIN_REFUSED] = wset_irq_refused;
  assign irq_cause[CQF_IRQ_WIN_SWITCH]  = wset_irq_switch;
  assign irq_cause[CQF_IRQ_ABORT]       = rx_irq_abort;
  assign irq_cause[CQF_IRQ_FLUSH_DONE]  = flush_done;
  assign irq_cause[CQF_IRQ_UL_CMD_DROP] = ulc_irq_cmd_drop;

  wire wr_irq_clear = wr_single_q && (acc_word == CQF_REG_IRQ_STATUS);
  wire [CSR_NUM_IRQ-1:0] irq_clear = wr_irq_clear ? pwdata[CSR_NUM_IRQ-1:0] : {CSR_NUM_IRQ{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status_q <= {CSR_NUM_IRQ{1'b0}};
      irq          <= 1'b0;
    end else begin
      irq_status_q <= (irq_status_q & ~irq_clear) | irq_cause;
      irq          <= |(irq_status_q & irq_enable);
    end
  end

  // CONFIGURATION REGISTERS
  cqf_csr_regs u_regs (
      .clk               (clk),
      .rst_n             (rst_n),
      .acc_addr          (acc_addr_q),
      .pwdata            (pwdata),
      .wr_single         (wr_single_q),
      .wr_vid            (wr_vid_q),
      .wr_wshadow        (wr_wshadow_q),
      .reg_value         (reg_value),
      .irq_enable        (irq_enable),
      .cfg_promisc       (cfg_promisc),
      .cfg_bcast         (cfg_bcast),
      .cfg_mac_da        (cfg_mac_da),
      .cfg_ethertype     (cfg_ethertype),
      .cfg_vlan_untagged (cfg_vlan_untagged),
      .cfg_vlan_tagged   (cfg_vlan_tagged),
      .cfg_vlan_vid_en   (cfg_vlan_vid_en),
      .cfg_vlan_vid      (cfg_vlan_vid),
      .cfg_eaxc_fields   (cfg_eaxc_fields),
      .cfg_epoch         (cfg_epoch),
      .cfg_epoch_stb     (cfg_epoch_stb),
      .wset_shadow_ns    (wset_shadow_ns),
      .cfg_mac_sa        (cfg_mac_sa),
      .cfg_ul_da         (cfg_ul_da),
      .cfg_ul_vlan_en    (cfg_ul_vlan_en),
      .cfg_ul_vlan_tci   (cfg_ul_vlan_tci),
      .cfg_ul_mtu        (cfg_ul_mtu),
      .cfg_dm_rx_delay   (cfg_dm_rx_delay),
      .cfg_dm_resp_comp  (cfg_dm_resp_comp),
      .cfg_dm_req_comp   (cfg_dm_req_comp),
      .csr_dm_start_valid(csr_dm_start_valid),
      .csr_dm_start      (csr_dm_start)
  );

  // EAXC ENTRIES AND STREAMS
  cqf_csr_tables u_tables (
      .clk               (clk),
      .rst_n             (rst_n),
      .tab_setup         (apb_setup),
      .pwrite            (pwrite),
      .paddr             (paddr[7:2]),
      .pwdata            (pwdata),
      .tab_in_eaxc_dl    (in_eaxc_dl),
      .tab_in_eaxc_ul    (in_eaxc_ul),
      .tab_in_stream     (in_stream),
      .tab_in_stream_ul  (in_stream_ul),
      .tab_in_latency    (in_latency),
      .flush_busy        (flush_busy),
      .wset_room         (enable_room),
      .wset_mu_ok        (enable_mu_ok),
      .wset_ul_mu_ok     (enable_ul_mu_ok),
      .tab_guard_bad     (tab_guard_bad),
      .acc_addr          (acc_addr_q[7:2]),
      .acc_in_eaxc_dl    (acc_in_eaxc_dl),
      .acc_in_eaxc_ul    (acc_in_eaxc_ul),
      .acc_in_stream     (acc_in_stream),
      .acc_in_stream_ul  (acc_in_stream_ul),
      .acc_in_latency    (acc_in_latency),
      .wr_eaxc_dl        (wr_eaxc_dl_q),
      .wr_eaxc_ul        (wr_eaxc_ul_q),
      .wr_stream         (wr_stream_q),
      .wr_stream_ul      (wr_stream_ul_q),
      .wr_latency        (wr_latency_q),
      .tab_value         (tab_value),
      .cfg_eaxc_dl       (cfg_eaxc_dl),
      .cfg_eaxc_ul       (cfg_eaxc_ul),
      .tab_stream_dl_en  (tab_stream_dl_en),
      .cfg_stream_dl_nprb(cfg_stream_dl_nprb),
      .cfg_latency_dl    (cfg_latency_dl),
      .cfg_stream_ul_en  (cfg_stream_ul_en),
      .cfg_stream_ul_nprb(cfg_stream_ul_nprb)
  );

  // WINDOW SETS
  cqf_csr_wset u_wset (
      .clk              (clk),
      .rst_n            (rst_n),
      .wset_commit      (wset_commit),
      .wset_shadow_ns   (wset_shadow_ns),
      .wset_stream_en   (tab_stream_dl_en),
      .wset_stream_ul_en(cfg_stream_ul_en),
      .wset_latency     (cfg_latency_dl),
      .time_frame_stb   (time_frame_stb),
      .time_frame_start (time_frame_start),
      .cfg_wset_active  (cfg_wset_active),
      .cfg_wset_prev    (cfg_wset_prev),
      .cfg_wset_switch  (cfg_wset_switch),
      .wset_pending     (wset_pending),
      .wset_refused     (wset_refused),
      .wset_irq_refused (wset_irq_refused),
      .wset_irq_switch  (wset_irq_switch),
      .wset_room        (enable_room),
      .wset_mu_ok       (enable_mu_ok),
      .wset_ul_mu_ok    (enable_ul_mu_ok)
  );

  // COUNTERS
  cqf_csr_cnt u_cnt (
      .clk(clk),
      .rst_n(rst_n),
      .cnt_ev_valid({
        tx_ev_valid,
        cap_ev_valid,
        ulc_ev_valid,
        owd_ev_valid,
        rel_ev_valid,
        upl_ev_valid,
        cpl_ev_valid,
        time_ev_valid,
        rx_ev_valid
      }),
      .cnt_ev_ready({
        tx_ev_ready,
        cap_ev_ready,
        ulc_ev_ready,
        owd_ev_ready,
        rel_ev_ready,
        upl_ev_ready,
        cpl_ev_ready,
        time_ev_ready,
        rx_ev_ready
      }),
      .cnt_ev_id({
        tx_ev_id,
        cap_ev_id,
        ulc_ev_id,
        owd_ev_id,
        rel_ev_id,
        upl_ev_id,
        cpl_ev_id,
        time_ev_id,
        rx_ev_id
      }),
      .cnt_ev_inc({
        tx_ev_inc,
        cap_ev_inc,
        ulc_ev_inc,
        owd_ev_inc,
        rel_ev_inc,
        upl_ev_inc,
        cpl_ev_inc,
        time_ev_inc,
        rx_ev_inc
      }),
      .cnt_rd_valid(cnt_req_q),
      .cnt_rd_index(cnt_index_q),
      .cnt_rsp_valid(cnt_rsp_valid),
      .cnt_rsp_data(cnt_rsp_data)
  );

endmodule
