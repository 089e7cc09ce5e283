// Uplink section table: row checks and writes of uplink C-plane sections, and their commands.
module cqf_ulc (
    input  wire          clk,
    input  wire          rst_n,
    input  wire          cpl_ul_valid,
    output wire          cpl_ul_ready,
    input  wire          cpl_ul_end,
    input  wire          cpl_ul_commit,
    input  wire [   5:0] cpl_ul_stream,
    input  wire [  15:0] cpl_ul_aslot,
    input  wire [   7:0] cpl_ul_frame,
    input  wire [   3:0] cpl_ul_subframe,
    input  wire [   3:0] cpl_ul_slot,
    input  wire [ 165:0] cpl_ul_sec,
    input  wire          time_valid,
    input  wire [  47:0] time_sym_aslot,
    input  wire [  63:0] cfg_stream_ul_en,
    input  wire          cfg_epoch_stb,
    input  wire          cap_lk_valid,
    output wire          cap_lk_ready,
    input  wire [   5:0] cap_lk_stream,
    input  wire [  15:0] cap_lk_aslot,
    input  wire [   3:0] cap_lk_symbol,
    output wire          ulc_lk_rsp_valid,
    output wire [  31:0] ulc_lk_rsp_mask,
    output wire [1599:0] ulc_lk_rsp_sec,
    output wire [   3:0] ulc_lk_rsp_filter,
    output wire [  23:0] ulc_lk_rsp_offset,
    output wire          ulcmd_tvalid,
    input  wire          ulcmd_tready,
    output wire [   5:0] ulcmd_stream,
    output wire [   7:0] ulcmd_section_type,
    output wire [   7:0] ulcmd_frame,
    output wire [   3:0] ulcmd_subframe,
    output wire [   3:0] ulcmd_slot,
    output wire [   3:0] ulcmd_start_symbol,
    output wire [   3:0] ulcmd_num_symbol,
    output wire [  11:0] ulcmd_section_id,
    output wire [   8:0] ulcmd_start_prb,
    output wire [   8:0] ulcmd_num_prb,
    output wire [  11:0] ulcmd_remask,
    output wire [  14:0] ulcmd_beam,
    output wire [  23:0] ulcmd_freq_offset,
    output wire [   7:0] ulcmd_frame_structure,
    output wire [  15:0] ulcmd_time_offset,
    output wire [  15:0] ulcmd_cp_length,
    output wire          ulc_irq_cmd_drop,
    output wire          ulc_ev_valid,
    input  wire          ulc_ev_ready,
    output wire [  10:0] ulc_ev_id,
    output wire [   7:0] ulc_ev_inc
);

  `include "cqf_defs.vh"
  `include "cqf_ul.vh"
  `include "cqf_ulc.vh"

  localparam integer N = CQF_ROW_SECTIONS;
  localparam integer EW = ULC_EN_W;
  localparam integer FW = ULC_EN_W - 1;  // entry fields without the valid bit

  integer i;
  genvar g;

  reg run_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q <= 1'b0;
    end else begin
      run_q <= 1'b1;
    end
  end

  // MESSAGE CONTEXT
  reg [ULC_TS_W-1:0] state_q;
  reg [CQF_STREAM_W-1:0] msg_stream_q;
  reg [CQF_ABS_W-1:0] msg_aslot_q;
  reg [7:0] msg_frame_q;
  reg [3:0] msg_subframe_q;
  reg [3:0] msg_slot_q;
  reg [7:0] msg_stype_q;
  reg [7:0] msg_fstr_q;
  reg [15:0] msg_toff_q;
  reg [15:0] msg_cplen_q;
  reg [3:0] msg_filter_q;
  reg [ULC_EXT_W-1:0] msg_ext_q;  // PRACH extension of the row, slots
  reg msg_occ_q;  // the row already holds a type 3 section
  reg msg_stale_q;
  reg [ULC_CNT_W-1:0] cnt_stale_q;
  reg [ULC_CNT_W-1:0] cnt_full_q;
  reg [ULC_CNT_W-1:0] cnt_overlap_q;
  reg [ULC_CNT_W-1:0] cnt_store_q;

  wire [CQF_ROW_IDX_W-1:0] msg_row = {msg_stream_q, msg_aslot_q[1:0]};

  // WORKING ROW
  reg [N-1:0] work_valid_q;
  reg [N-1:0] work_pend_q;  // stored by the open message, not yet sent
  reg [FW-1:0] work_entry_q[0:N-1];
  reg [CQF_PRB_W-1:0] work_plast_q[0:N-1];
  reg [CQF_SYM_W-1:0] work_slast_q[0:N-1];
  reg [CQF_BEAM_W-1:0] work_beam_q[0:N-1];
  reg [CQF_FREQ_OFF_W-1:0] work_foff_q[0:N-1];

  // RAM PORT
  wire ins_req = (state_q == ULC_TS_READ) || (state_q == ULC_TS_WRITE);
  wire lk_grant = cap_lk_valid && cap_lk_ready;
  wire ram_en = ins_req || lk_grant;
  wire ram_we = (state_q == ULC_TS_WRITE);
  wire [CQF_ROW_IDX_W-1:0] lk_row = {cap_lk_stream, cap_lk_aslot[1:0]};
  wire [CQF_ROW_IDX_W-1:0] ram_addr = ins_req ? msg_row : lk_row;
  reg [ULC_ROW_W-1:0] ram_wdata;
  wire [ULC_ROW_W-1:0] ram_rdata;

  // An insert takes the port in its cycle; a lookup waits for the next.
  assign cap_lk_ready = run_q && !ins_req;

  always @(*) begin
    for (i = 0; i < N; i = i + 1) begin
      ram_wdata[i*EW+:EW] = {work_valid_q[i], work_entry_q[i]};
    end
  end

  cqf_ram_sp #(
      .DEPTH (CQF_NUM_ROW),
      .WIDTH (ULC_ROW_W),
      .ADDR_W(CQF_ROW_IDX_W)
  ) u_row_ram (
      .clk      (clk),
      .ram_en   (ram_en),
      .ram_we   (ram_we),
      .ram_addr (ram_addr),
      .ram_wdata(ram_wdata),
      .ram_rdata(ram_rdata)
  );

  // INPUT STAGE
  wire [CQF_ENTRY_W-1:0] ui_entry = cpl_ul_sec[CQF_UI_ENTRY_LO+:CQF_ENTRY_W];
  wire [CQF_SECTION_ID_W-1:0] ui_id = ui_entry[CQF_EN_SECID_LO+:CQF_SECTION_ID_W];
  wire [CQF_PRB_W-1:0] ui_start = ui_entry[CQF_EN_START_LO+:CQF_PRB_W];
  wire [CQF_NUM_PRB_W-1:0] ui_num = ui_entry[CQF_EN_NUM_LO+:CQF_NUM_PRB_W];
  wire [CQF_REMASK_W-1:0] ui_remask = ui_entry[CQF_EN_REMASK_LO+:CQF_REMASK_W];
  wire [CQF_SYM_W-1:0] ui_ssym = ui_entry[CQF_EN_SSYM_LO+:CQF_SYM_W];
  wire [CQF_SYM_W-1:0] ui_nsym = ui_entry[CQF_EN_NSYM_LO+:CQF_SYM_W];
  wire [CQF_BEAM_W-1:0] ui_beam = ui_entry[CQF_EN_BEAM_LO+:CQF_BEAM_W];
  wire [CQF_COMP_W-1:0] ui_comp = ui_entry[CQF_EN_COMP_LO+:CQF_COMP_W];

  // OCCASION LENGTH
  // numSymbol times the symbol of the frameStructure numerology, in samples of
  // 1/30.72 MHz. Type 1 items carry zero timing fields and frameStructure 0, so
  // they are masked by their type.
  wire ui_type3 = (cpl_ul_sec[CQF_UI_STYPE_LO+:8] == 8'd3);
  wire [3:0] ui_fs_mu = cpl_ul_sec[CQF_UI_FSTR_LO+:4];
  wire [5:0] ui_nsym3 = {1'b0, ui_nsym, 1'b0} + {2'b00, ui_nsym};
  reg [ULC_OCC_W-1:0] ui_occ;

  always @(*) begin
    case (ui_fs_mu)
      4'd0:    ui_occ = {4'd0, ui_nsym, 11'd0};  // 2,048
      4'd1:    ui_occ = {5'd0, ui_nsym, 10'd0};
      4'd2:    ui_occ = {6'd0, ui_nsym, 9'd0};
      4'd12:   ui_occ = {ui_nsym3, 13'd0};  // 24,576, 1.25 kHz
      4'd13:   ui_occ = {2'd0, ui_nsym, 13'd0};  // 8,192, 3.75 kHz
      4'd14:   ui_occ = {2'd0, ui_nsym3, 11'd0};  // 6,144, 5 kHz
      4'd15:   ui_occ = {3'd0, ui_nsym, 12'd0};  // 4,096, 7.5 kHz
      default: ui_occ = {ULC_OCC_W{1'b0}};
    endcase
    if (!ui_type3) begin
      ui_occ = {ULC_OCC_W{1'b0}};
    end
  end

  // The eAxC ID and valid bit of the entry are not kept.
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_ui = &{1'b0, ui_entry[CQF_EN_VALID], ui_entry[CQF_EN_EAXC_LO+:CQF_EAXC_W]};
  /* verilator lint_on UNUSEDSIGNAL */

  reg in_valid_q;
  reg in_end_q;
  reg in_commit_q;
  reg [CQF_STREAM_W-1:0] in_stream_q;
  reg [CQF_ABS_W-1:0] in_aslot_q;
  reg [7:0] in_frame_q;
  reg [3:0] in_subframe_q;
  reg [3:0] in_slot_q;
  reg [7:0] in_stype_q;
  reg [7:0] in_fstr_q;
  reg [15:0] in_toff_q;
  reg [15:0] in_cplen_q;
  reg [3:0] in_filter_q;
  reg [ULC_TC_W-1:0] in_tc_q;  // timeOffset + cpLength, samples
  reg [ULC_OCC_W-1:0] in_occ_q;  // numSymbol * PRACH symbol, samples
  reg [FW-1:0] in_entry_q;
  reg [CQF_BEAM_W-1:0] in_beam_q;
  reg [CQF_FREQ_OFF_W-1:0] in_foff_q;
  reg [CQF_PRB_W-1:0] in_plast_q;
  reg [CQF_SYM_W-1:0] in_slast_q;

  wire in_pop;
  assign cpl_ul_ready = run_q && (!in_valid_q || in_pop);
  wire in_take = cpl_ul_valid && cpl_ul_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_valid_q <= 1'b0;
    end else if (cpl_ul_ready) begin
      in_valid_q <= cpl_ul_valid;
    end
  end

  // Payload fields are not reset.
  always @(posedge clk) begin
    if (in_take) begin
      in_end_q      <= cpl_ul_end;
      in_commit_q   <= cpl_ul_commit;
      in_stream_q   <= cpl_ul_stream;
      in_aslot_q    <= cpl_ul_aslot;
      in_frame_q    <= cpl_ul_frame;
      in_subframe_q <= cpl_ul_subframe;
      in_slot_q     <= cpl_ul_slot;
      in_stype_q    <= cpl_ul_sec[CQF_UI_STYPE_LO+:8];
      in_fstr_q     <= cpl_ul_sec[CQF_UI_FSTR_LO+:8];
      in_toff_q     <= cpl_ul_sec[CQF_UI_TOFF_LO+:16];
      in_cplen_q    <= cpl_ul_sec[CQF_UI_CPLEN_LO+:16];
      in_filter_q   <= cpl_ul_sec[CQF_UI_FILT_LO+:4];
      in_tc_q       <= {1'b0, cpl_ul_sec[CQF_UI_TOFF_LO+:16]} + {1'b0, cpl_ul_sec[CQF_UI_CPLEN_LO+:16]};
      in_occ_q      <= ui_occ;
      in_entry_q    <= {ui_nsym, ui_ssym, ui_id, ui_start, ui_num, ui_remask, ui_comp};
      in_beam_q     <= ui_beam;
      in_foff_q     <= cpl_ul_sec[CQF_UI_FOFF_LO+:CQF_FREQ_OFF_W];
      in_plast_q    <= ui_start + ui_num - 9'd1;
      in_slast_q    <= ui_ssym + ui_nsym - 4'd1;
    end
  end

  wire [CQF_SECTION_ID_W-1:0] in_id = in_entry_q[CQF_US_SECID_LO+:CQF_SECTION_ID_W];
  wire [CQF_PRB_W-1:0] in_start = in_entry_q[CQF_US_START_LO+:CQF_PRB_W];
  wire [CQF_SYM_W-1:0] in_ssym = in_entry_q[ULC_EN_SSYM_LO+:CQF_SYM_W];

  // REDUCE STAGE REGISTERS
  reg r_valid_q;
  reg [FW-1:0] r_entry_q;
  reg [CQF_BEAM_W-1:0] r_beam_q;
  reg [CQF_FREQ_OFF_W-1:0] r_foff_q;
  reg [CQF_PRB_W-1:0] r_plast_q;
  reg [CQF_SYM_W-1:0] r_slast_q;
  reg [N-1:0] r_clash_q;
  reg r_fwd_q;
  reg r_prev_store_q;
  reg [ULC_S_W-1:0] r_samples_q;  // occasion end after the slot start, samples

  // COMPARE STAGE
  // The section in the input stage is compared with every entry of the working
  // row, and with the section in the reduce stage, which the working row does
  // not hold yet; the reduce stage counts that clash only if it stored it.
  wire [N-1:0] cmp_clash;

  generate
    for (g = 0; g < N; g = g + 1) begin : g_cmp
      wire entry_clash;
      cqf_ulc_overlap u_overlap (
          .a_ssym (work_entry_q[g][ULC_EN_SSYM_LO+:CQF_SYM_W]),
          .a_slast(work_slast_q[g]),
          .a_id   (work_entry_q[g][CQF_US_SECID_LO+:CQF_SECTION_ID_W]),
          .a_start(work_entry_q[g][CQF_US_START_LO+:CQF_PRB_W]),
          .a_plast(work_plast_q[g]),
          .b_ssym (in_ssym),
          .b_slast(in_slast_q),
          .b_id   (in_id),
          .b_start(in_start),
          .b_plast(in_plast_q),
          .clash  (entry_clash)
      );
      assign cmp_clash[g] = work_valid_q[g] && entry_clash;
    end
  endgenerate

  wire fwd_clash;

  cqf_ulc_overlap u_fwd_overlap (
      .a_ssym (r_entry_q[ULC_EN_SSYM_LO+:CQF_SYM_W]),
      .a_slast(r_slast_q),
      .a_id   (r_entry_q[CQF_US_SECID_LO+:CQF_SECTION_ID_W]),
      .a_start(r_entry_q[CQF_US_START_LO+:CQF_PRB_W]),
      .a_plast(r_plast_q),
      .b_ssym (in_ssym),
      .b_slast(in_slast_q),
      .b_id   (in_id),
      .b_start(in_start),
      .b_plast(in_plast_q),
      .clash  (fwd_clash)
  );

  // REDUCE STAGE
  wire r_clash_any = (|r_clash_q) || (r_fwd_q && r_prev_store_q);
  wire row_full = &work_valid_q;
  wire [N-1:0] free_onehot = ~work_valid_q & (work_valid_q + {{(N - 1) {1'b0}}, 1'b1});

  reg [1:0] row_check;
  always @(*) begin
    if (msg_stale_q) begin
      row_check = ULC_RC_STALE;
    end else if (row_full) begin
      row_check = ULC_RC_FULL;
    end else if (r_clash_any) begin
      row_check = ULC_RC_OVERLAP;
    end else begin
      row_check = ULC_RC_STORE;
    end
  end

  wire r_store = r_valid_q && (row_check == ULC_RC_STORE);

  // EXTENSION STAGE
  // A stored section's occasion end is compared with every slot multiple at
  // once; the thermometer count is its extension.
  wire [ULC_EXT_MAX-1:0] ext_therm;
  reg x_valid_q;
  reg [ULC_EXT_MAX-1:0] x_therm_q;
  wire [CQF_MU_W-1:0] msg_mu = msg_stream_q[CQF_MU_W-1:0];

  generate
    for (g = 0; g < ULC_EXT_MAX; g = g + 1) begin : g_ext
      localparam integer Mu0Samples = (g + 1) * ULC_SLOT_SAMPLES;
      localparam [ULC_S_W-1:0] Mu0Limit = Mu0Samples[ULC_S_W-1:0];
      wire [ULC_S_W-1:0] limit = (msg_mu == 2'd0) ? Mu0Limit
          : (msg_mu == 2'd1) ? (Mu0Limit >> 1) : (Mu0Limit >> 2);
      assign ext_therm[g] = (r_samples_q > limit);
    end
  endgenerate

  reg [ULC_EXT_W-1:0] x_count;

  always @(*) begin
    x_count = {ULC_EXT_W{1'b0}};
    for (i = 0; i < ULC_EXT_MAX; i = i + 1) begin
      if (x_therm_q[i]) begin
        x_count = i[ULC_EXT_W-1:0] + 1'b1;
      end
    end
  end

  // SUMMARY BUSY, from the event unit
  wire sum_busy;
  wire drop_busy;

  // CONTROL
  wire in_sec = in_valid_q && !in_end_q;
  wire in_endi = in_valid_q && in_end_q;
  wire sec_go = (state_q == ULC_TS_RUN) && in_sec;
  // An end waits for its last section to be reduced and for the previous
  // summary and drop count, so neither count can overflow.
  wire end_go = (state_q == ULC_TS_RUN) && in_endi && !r_valid_q && !x_valid_q && !sum_busy
      && !drop_busy;
  // An end with no message open closes a message that passed no section.
  wire idle_end = (state_q == ULC_TS_IDLE) && in_endi;
  wire commit_store = end_go && in_commit_q && (cnt_store_q != {ULC_CNT_W{1'b0}});

  assign in_pop = sec_go || end_go || idle_end;

  // COMMAND MOVE
  wire pend_any = (work_pend_q != {N{1'b0}});
  wire cmd_load = (state_q == ULC_TS_CMD) && pend_any;
  wire [N-1:0] pend_pick = work_pend_q & (~work_pend_q + {{(N - 1) {1'b0}}, 1'b1});

  // ROWS AND LOOKUP
  wire load_live;
  wire load_stale;
  wire [ULC_EXT_W-1:0] load_ext;
  wire load_occ_q;

  cqf_ulc_rows u_rows (
      .clk             (clk),
      .rst_n           (rst_n),
      .time_valid      (time_valid),
      .time_sym_aslot  (time_sym_aslot),
      .cfg_stream_ul_en(cfg_stream_ul_en),
      .cfg_epoch_stb   (cfg_epoch_stb),
      .msg_row         (msg_row),
      .msg_stream      (msg_stream_q),
      .msg_aslot       (msg_aslot_q),
      .row_read        (state_q == ULC_TS_READ),
      .load_live       (load_live),
      .load_stale      (load_stale),
      .load_ext        (load_ext),
      .load_occ_q      (load_occ_q),
      .row_write       (ram_we),
      .msg_filter      (msg_filter_q),
      .msg_ext         (msg_ext_q),
      .msg_occ         (msg_occ_q || (msg_stype_q == 8'd3)),
      .lk_grant        (lk_grant),
      .cap_lk_stream   (cap_lk_stream),
      .cap_lk_aslot    (cap_lk_aslot),
      .cap_lk_symbol   (cap_lk_symbol),
      .ram_rdata       (ram_rdata),
      .rsp_valid       (ulc_lk_rsp_valid),
      .rsp_mask        (ulc_lk_rsp_mask),
      .rsp_sec         (ulc_lk_rsp_sec),
      .rsp_filter      (ulc_lk_rsp_filter),
      .rsp_offset      (ulc_lk_rsp_offset)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q        <= ULC_TS_IDLE;
      msg_stream_q   <= {CQF_STREAM_W{1'b0}};
      msg_aslot_q    <= {CQF_ABS_W{1'b0}};
      msg_frame_q    <= 8'd0;
      msg_subframe_q <= 4'd0;
      msg_slot_q     <= 4'd0;
      msg_stype_q    <= 8'd0;
      msg_fstr_q     <= 8'd0;
      msg_toff_q     <= 16'd0;
      msg_cplen_q    <= 16'd0;
      msg_filter_q   <= 4'd0;
      msg_ext_q      <= {ULC_EXT_W{1'b0}};
      msg_occ_q      <= 1'b0;
      msg_stale_q    <= 1'b0;
      cnt_stale_q    <= {ULC_CNT_W{1'b0}};
      cnt_full_q     <= {ULC_CNT_W{1'b0}};
      cnt_overlap_q  <= {ULC_CNT_W{1'b0}};
      cnt_store_q    <= {ULC_CNT_W{1'b0}};
      r_valid_q      <= 1'b0;
      x_valid_q      <= 1'b0;
      x_therm_q      <= {ULC_EXT_MAX{1'b0}};
      r_fwd_q        <= 1'b0;
      r_prev_store_q <= 1'b0;
      r_clash_q      <= {N{1'b0}};
    end else begin
      r_valid_q      <= sec_go;
      r_prev_store_q <= r_store;
      x_valid_q      <= r_store;
      if (r_store) begin
        x_therm_q <= ext_therm;
      end
      if (x_valid_q && (x_count > msg_ext_q)) begin
        msg_ext_q <= x_count;
      end
      if (sec_go) begin
        r_clash_q <= cmp_clash;
        r_fwd_q   <= r_valid_q && fwd_clash;
      end

      if (r_valid_q) begin
        case (row_check)
          ULC_RC_STALE:   cnt_stale_q <= cnt_stale_q + 1'b1;
          ULC_RC_FULL:    cnt_full_q <= cnt_full_q + 1'b1;
          ULC_RC_OVERLAP: cnt_overlap_q <= cnt_overlap_q + 1'b1;
          default:        cnt_store_q <= cnt_store_q + 1'b1;
        endcase
      end

      case (state_q)
        ULC_TS_IDLE: begin
          if (in_sec) begin
            msg_stream_q   <= in_stream_q;
            msg_aslot_q    <= in_aslot_q;
            msg_frame_q    <= in_frame_q;
            msg_subframe_q <= in_subframe_q;
            msg_slot_q     <= in_slot_q;
            msg_stype_q    <= in_stype_q;
            msg_fstr_q     <= in_fstr_q;
            msg_toff_q     <= in_toff_q;
            msg_cplen_q    <= in_cplen_q;
            msg_filter_q   <= in_filter_q;
            cnt_stale_q    <= {ULC_CNT_W{1'b0}};
            cnt_full_q     <= {ULC_CNT_W{1'b0}};
            cnt_overlap_q  <= {ULC_CNT_W{1'b0}};
            cnt_store_q    <= {ULC_CNT_W{1'b0}};
            state_q        <= ULC_TS_READ;
          end
        end

        // The insert always has the port, so the read takes one cycle.
        ULC_TS_READ: state_q <= ULC_TS_LOAD;

        // A message adds to the extension of a row live for its own slot.
        ULC_TS_LOAD: begin
          msg_stale_q <= load_stale;
          msg_ext_q   <= (load_live && !load_stale) ? load_ext : {ULC_EXT_W{1'b0}};
          msg_occ_q   <= load_live && !load_stale && load_occ_q;
          state_q     <= ULC_TS_RUN;
        end

        ULC_TS_RUN: begin
          if (end_go) begin
            state_q <= commit_store ? ULC_TS_WRITE : ULC_TS_IDLE;
          end
        end

        ULC_TS_WRITE: state_q <= ULC_TS_CMD;

        ULC_TS_CMD: begin
          if (!pend_any) begin
            state_q <= ULC_TS_IDLE;
          end
        end

        default: state_q <= ULC_TS_IDLE;
      endcase
    end
  end

  // REDUCE STAGE DATA
  always @(posedge clk) begin
    if (sec_go) begin
      r_entry_q <= in_entry_q;
      r_beam_q  <= in_beam_q;
      r_foff_q  <= in_foff_q;
      r_plast_q <= in_plast_q;
      r_slast_q <= in_slast_q;
      r_samples_q <= {{(ULC_S_W - ULC_TC_W) {1'b0}}, in_tc_q}
          + {{(ULC_S_W - ULC_OCC_W) {1'b0}}, in_occ_q};
    end
  end

  // WORKING ROW UPDATE
  // A message that does not commit leaves its sections in the copy, which the
  // next message reads again from the RAM; only its pending marks are dropped.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      work_valid_q <= {N{1'b0}};
      work_pend_q  <= {N{1'b0}};
    end else begin
      if (state_q == ULC_TS_LOAD) begin
        for (i = 0; i < N; i = i + 1) begin
          work_valid_q[i] <= ram_rdata[i*EW+ULC_EN_VALID] && load_live;
        end
        work_pend_q <= {N{1'b0}};
      end
      if (r_store) begin
        work_valid_q <= work_valid_q | free_onehot;
        work_pend_q  <= work_pend_q | free_onehot;
      end
      if (end_go && !in_commit_q) begin
        work_pend_q <= {N{1'b0}};
      end
      if (cmd_load) begin
        work_pend_q <= work_pend_q & ~pend_pick;
      end
    end
  end

  always @(posedge clk) begin
    for (i = 0; i < N; i = i + 1) begin
      if (state_q == ULC_TS_LOAD) begin
        work_entry_q[i] <= ram_rdata[i*EW+:FW];
        work_plast_q[i] <= ram_rdata[i*EW+CQF_US_START_LO+:CQF_PRB_W]
            + ram_rdata[i*EW+CQF_US_NUM_LO+:CQF_NUM_PRB_W] - 9'd1;
        work_slast_q[i] <= ram_rdata[i*EW+ULC_EN_SSYM_LO+:CQF_SYM_W]
            + ram_rdata[i*EW+ULC_EN_NSYM_LO+:CQF_SYM_W] - 4'd1;
      end else if (r_store && free_onehot[i]) begin
        work_entry_q[i] <= r_entry_q;
        work_plast_q[i] <= r_plast_q;
        work_slast_q[i] <= r_slast_q;
        work_beam_q[i]  <= r_beam_q;
        work_foff_q[i]  <= r_foff_q;
      end
    end
  end

  // COMMAND SELECTION
  reg [FW-1:0] pick_entry;
  reg [CQF_BEAM_W-1:0] pick_beam;
  reg [CQF_FREQ_OFF_W-1:0] pick_foff;

  always @(*) begin
    pick_entry = {FW{1'b0}};
    pick_beam  = {CQF_BEAM_W{1'b0}};
    pick_foff  = {CQF_FREQ_OFF_W{1'b0}};
    for (i = 0; i < N; i = i + 1) begin
      pick_entry = pick_entry | ({FW{pend_pick[i]}} & work_entry_q[i]);
      pick_beam  = pick_beam | ({CQF_BEAM_W{pend_pick[i]}} & work_beam_q[i]);
      pick_foff  = pick_foff | ({CQF_FREQ_OFF_W{pend_pick[i]}} & work_foff_q[i]);
    end
  end

  wire [ULC_CMD_W-1:0] cmd_data;
  wire cmd_drop;

  assign cmd_data[ULC_CMD_REMASK_LO+:CQF_REMASK_W]   = pick_entry[CQF_US_REMASK_LO+:CQF_REMASK_W];
  assign cmd_data[ULC_CMD_NUM_LO+:CQF_NUM_PRB_W]     = pick_entry[CQF_US_NUM_LO+:CQF_NUM_PRB_W];
  assign cmd_data[ULC_CMD_START_LO+:CQF_PRB_W]       = pick_entry[CQF_US_START_LO+:CQF_PRB_W];
  assign cmd_data[ULC_CMD_SECID_LO+:CQF_SECTION_ID_W] =
      pick_entry[CQF_US_SECID_LO+:CQF_SECTION_ID_W];
  assign cmd_data[ULC_CMD_SSYM_LO+:CQF_SYM_W]        = pick_entry[ULC_EN_SSYM_LO+:CQF_SYM_W];
  assign cmd_data[ULC_CMD_NSYM_LO+:CQF_SYM_W]        = pick_entry[ULC_EN_NSYM_LO+:CQF_SYM_W];
  assign cmd_data[ULC_CMD_BEAM_LO+:CQF_BEAM_W]       = pick_beam;
  assign cmd_data[ULC_CMD_FOFF_LO+:CQF_FREQ_OFF_W]   = pick_foff;
  assign cmd_data[ULC_CMD_CPLEN_LO+:16]              = msg_cplen_q;
  assign cmd_data[ULC_CMD_TOFF_LO+:16]               = msg_toff_q;
  assign cmd_data[ULC_CMD_FSTR_LO+:8]                = msg_fstr_q;
  assign cmd_data[ULC_CMD_SLOT_LO+:4]                = msg_slot_q;
  assign cmd_data[ULC_CMD_SUBF_LO+:4]                = msg_subframe_q;
  assign cmd_data[ULC_CMD_FRAME_LO+:8]               = msg_frame_q;
  assign cmd_data[ULC_CMD_STREAM_LO+:CQF_STREAM_W]   = msg_stream_q;
  assign cmd_data[ULC_CMD_TYPE3]                     = (msg_stype_q == 8'd3);

  cqf_ulc_cmd u_cmd (
      .clk                  (clk),
      .rst_n                (rst_n),
      .cmd_push             (cmd_load),
      .cmd_data             (cmd_data),
      .cmd_drop             (cmd_drop),
      .ulcmd_tvalid         (ulcmd_tvalid),
      .ulcmd_tready         (ulcmd_tready),
      .ulcmd_stream         (ulcmd_stream),
      .ulcmd_section_type   (ulcmd_section_type),
      .ulcmd_frame          (ulcmd_frame),
      .ulcmd_subframe       (ulcmd_subframe),
      .ulcmd_slot           (ulcmd_slot),
      .ulcmd_start_symbol   (ulcmd_start_symbol),
      .ulcmd_num_symbol     (ulcmd_num_symbol),
      .ulcmd_section_id     (ulcmd_section_id),
      .ulcmd_start_prb      (ulcmd_start_prb),
      .ulcmd_num_prb        (ulcmd_num_prb),
      .ulcmd_remask         (ulcmd_remask),
      .ulcmd_beam           (ulcmd_beam),
      .ulcmd_freq_offset    (ulcmd_freq_offset),
      .ulcmd_frame_structure(ulcmd_frame_structure),
      .ulcmd_time_offset    (ulcmd_time_offset),
      .ulcmd_cp_length      (ulcmd_cp_length)
  );

  reg irq_drop_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_drop_q <= 1'b0;
    end else begin
      irq_drop_q <= cmd_drop;
    end
  end

  assign ulc_irq_cmd_drop = irq_drop_q;

  // The udCompHdr of an entry is for the capture, not the command.
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_cmd = &{1'b0, pick_entry[CQF_US_COMP_LO+:CQF_COMP_W]};
  /* verilator lint_on UNUSEDSIGNAL */

  // EVENTS
  cqf_ulc_event u_event (
      .clk        (clk),
      .rst_n      (rst_n),
      .end_commit (end_go && in_commit_q),
      .cnt_stale  (cnt_stale_q),
      .cnt_full   (cnt_full_q),
      .cnt_overlap(cnt_overlap_q),
      .cnt_store  (cnt_store_q),
      .cmd_drop   (cmd_drop),
      .sum_busy   (sum_busy),
      .drop_busy  (drop_busy),
      .ev_valid   (ulc_ev_valid),
      .ev_ready   (ulc_ev_ready),
      .ev_id      (ulc_ev_id),
      .ev_inc     (ulc_ev_inc)
  );

endmodule
