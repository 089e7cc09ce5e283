// Downlink section table: row insert and merge, lookups, retires and ticket resolution.
module cqf_cpl_table (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        item_valid,
    output wire        item_ready,
    input  wire        item_start,
    input  wire        item_sec,
    input  wire        item_end,
    input  wire [15:0] item_ticket,
    input  wire [15:0] item_uticket,
    input  wire [ 5:0] item_stream,
    input  wire [15:0] item_slot,
    input  wire        item_dir,
    input  wire        item_store,
    input  wire [89:0] item_entry,
    input  wire [ 8:0] item_prb_last,
    input  wire [ 3:0] item_sym_last,
    input  wire        item_ok,
    input  wire        item_commit,
    input  wire [ 2:0] item_kind,
    input  wire [15:0] item_ext,
    input  wire [ 7:0] item_ul_sec,
    input  wire [31:0] item_seal,
    input  wire [31:0] item_arrival,
    input  wire        upl_lk_valid,
    output wire        upl_lk_ready,
    input  wire [ 5:0] upl_lk_stream,
    input  wire [15:0] upl_lk_slot,
    input  wire [11:0] upl_lk_section_id,
    input  wire [ 3:0] upl_lk_symbol,
    input  wire [31:0] upl_lk_arrival,
    output wire        cpl_lk_rsp_valid,
    output wire        cpl_lk_rsp_hit,
    output wire [89:0] cpl_lk_rsp_entry,
    input  wire        rel_retire_valid,
    input  wire [ 5:0] rel_retire_stream,
    input  wire [15:0] rel_retire_slot,
    output wire [15:0] cpl_resolved_ticket,
    input  wire [15:0] upl_looked_up,
    output wire        sum_valid,
    input  wire        sum_ready,
    output wire [ 1:0] sum_plane,
    output wire [ 5:0] sum_stream,
    output wire [ 2:0] sum_kind,
    output wire [15:0] sum_ext,
    output wire [ 7:0] sum_stale,
    output wire [ 7:0] sum_full,
    output wire [ 7:0] sum_overlap,
    output wire [ 7:0] sum_ul_sec,
    input  wire [63:0] cfg_stream_dl_en,
    input  wire [ 7:0] time_top
);

  `include "cqf_defs.vh"
  `include "cqf_cpl.vh"

  localparam integer N = CQF_ROW_SECTIONS;
  localparam integer EW = CQF_ENTRY_W;

  integer i;

  // ROW FLAGS
  reg [CQF_ABS_W-1:0] row_tag_q[0:CQF_NUM_ROW-1];
  reg [CQF_NUM_ROW-1:0] row_live_q;
  reg [CPL_SEAL_TOP_W-1:0] row_seal_top_q[0:CQF_NUM_ROW-1];  // top bits of the row's seal
  reg [CQF_ROW_IDX_W-1:0] sweep_q;

  // MESSAGE CONTEXT
  reg [CPL_TS_W-1:0] state_q;
  reg [15:0] msg_ticket_q;
  reg [15:0] msg_uticket_q;
  reg [CQF_STREAM_W-1:0] msg_stream_q;
  reg [CQF_ABS_W-1:0] msg_slot_q;
  reg msg_dir_q;
  reg msg_store_q;
  reg msg_row_live_q;
  reg msg_dead_q;
  reg msg_stale_q;
  reg msg_retired_q;
  reg msg_stored_q;
  reg msg_ok_q;
  reg msg_commit_q;
  reg [2:0] msg_kind_q;
  reg [CPL_EXTCNT_W-1:0] msg_ext_q;
  reg [CPL_NSEC_W-1:0] msg_ul_sec_q;
  reg [CPL_TIME_W-1:0] msg_seal_q;
  reg [CPL_TIME_W-1:0] msg_arrival_q;
  reg [CPL_NSEC_W-1:0] cnt_stale_q;
  reg [CPL_NSEC_W-1:0] cnt_full_q;
  reg [CPL_NSEC_W-1:0] cnt_overlap_q;
  reg [15:0] resolved_q;
  reg run_q;

  wire [CQF_ROW_IDX_W-1:0] msg_row = {msg_stream_q, msg_slot_q[1:0]};
  wire [CQF_ROW_IDX_W-1:0] start_row;

  // WORKING ROW
  reg [EW-1:0] work_entry_q[0:N-1];
  reg [CQF_PRB_W-1:0] work_prb_last_q[0:N-1];
  reg [CQF_SYM_W-1:0] work_sym_last_q[0:N-1];
  reg [CPL_TIME_W-1:0] work_seal_q;
  reg held_valid_q;
  reg [CQF_ROW_IDX_W-1:0] held_row_q;

  // RAM PORT
  // A row word holds the 32 entries and the row's seal cycle on top.
  wire ram_en;
  wire ram_we;
  wire [CQF_ROW_IDX_W-1:0] ram_addr;
  reg [CPL_ROW_W-1:0] ram_wdata;
  wire [CPL_ROW_W-1:0] ram_rdata;
  wire [CPL_TIME_W-1:0] ram_rseal;

  cqf_ram_sp #(
      .DEPTH (CQF_NUM_ROW),
      .WIDTH (CPL_ROW_W + CPL_TIME_W),
      .ADDR_W(CQF_ROW_IDX_W)
  ) u_row_ram (
      .clk      (clk),
      .ram_en   (ram_en),
      .ram_we   (ram_we),
      .ram_addr (ram_addr),
      .ram_wdata({work_seal_q, ram_wdata}),
      .ram_rdata({ram_rseal, ram_rdata})
  );

  // U-PLANE LOOKUPS AHEAD
  // A row write waits until every U-plane message that came before the C-plane message
  // has made its lookups. The compare is registered, and is first read in the write
  // state, at least two cycles after the message's start has loaded its ticket.
  reg looked_up_q;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [15:0] looked_up_lead = upl_looked_up - msg_uticket_q;  // only the sign is used
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      looked_up_q <= 1'b0;
    end else begin
      looked_up_q <= !looked_up_lead[15];
    end
  end

  // ARBITRATION
  reg lk_prio_q;
  wire ins_req = (state_q == CPL_TS_READ)
      || ((state_q == CPL_TS_WRITE) && !msg_retired_q && looked_up_q);
  wire lk_grant = upl_lk_valid && upl_lk_ready;
  wire ins_grant = ins_req && !lk_grant;
  wire [CQF_ROW_IDX_W-1:0] lk_row = {upl_lk_stream, upl_lk_slot[1:0]};

  assign upl_lk_ready = run_q && (!ins_req || lk_prio_q);
  assign ram_en       = lk_grant || ins_grant;
  assign ram_we       = ins_grant && (state_q == CPL_TS_WRITE);
  assign ram_addr     = lk_grant ? lk_row : msg_row;

  always @(*) begin
    for (i = 0; i < N; i = i + 1) begin
      ram_wdata[i*EW+:EW] = work_entry_q[i];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lk_prio_q <= 1'b0;
      run_q     <= 1'b0;
    end else begin
      run_q <= 1'b1;
      if (lk_grant && ins_req) begin
        lk_prio_q <= 1'b0;
      end else if (ins_grant && upl_lk_valid) begin
        lk_prio_q <= 1'b1;
      end
    end
  end

  // ITEM REGISTER
  // Every item is registered ahead of the table, and a section then takes a
  // compare cycle and a reduce cycle. The compare of the next section runs
  // beside the reduce and takes the reduced section from a bypass, because
  // the working row only holds it from the following cycle.
  reg item1_valid_q;
  reg item1_start_q;
  reg item1_sec_q;
  reg item1_end_q;
  reg item1_store_q;
  reg item1_ok_q;
  reg item1_commit_q;
  reg [15:0] item1_ticket_q;
  reg [15:0] item1_uticket_q;
  reg [CQF_STREAM_W-1:0] item1_stream_q;
  reg [CQF_ABS_W-1:0] item1_slot_q;
  reg item1_dir_q;
  reg [EW-1:0] item1_entry_q;
  reg [CQF_PRB_W-1:0] item1_prb_last_q;
  reg [CQF_SYM_W-1:0] item1_sym_last_q;
  reg [2:0] item1_kind_q;
  reg [CPL_EXTCNT_W-1:0] item1_ext_q;
  reg [CPL_NSEC_W-1:0] item1_ul_sec_q;
  reg [CPL_TIME_W-1:0] item1_seal_q;
  reg [CPL_TIME_W-1:0] item1_arrival_q;

  reg ins2_valid_q;

  wire item1_run = item1_valid_q && (state_q == CPL_TS_RUN);
  wire sec_move = item1_run && item1_sec_q;
  wire item1_pop = item1_valid_q && ((state_q == CPL_TS_IDLE)
      || (item1_run && !(item1_sec_q && item1_end_q)));
  wire item_load = item_valid && item_ready;

  assign item_ready = run_q && (!item1_valid_q || item1_pop);
  assign start_row  = {item1_stream_q, item1_slot_q[1:0]};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      item1_valid_q  <= 1'b0;
      item1_start_q  <= 1'b0;
      item1_sec_q    <= 1'b0;
      item1_end_q    <= 1'b0;
      item1_store_q  <= 1'b0;
      item1_ok_q     <= 1'b0;
      item1_commit_q <= 1'b0;
    end else begin
      if (item_load) begin
        item1_valid_q  <= 1'b1;
        item1_start_q  <= item_start;
        item1_sec_q    <= item_sec;
        item1_end_q    <= item_end;
        item1_store_q  <= item_store;
        item1_ok_q     <= item_ok;
        item1_commit_q <= item_commit;
      end else if (item1_pop) begin
        item1_valid_q <= 1'b0;
      end else if (sec_move) begin
        // The end of a message that closes with a section pops with the
        // section's reduce.
        item1_sec_q <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (item_load) begin
      item1_ticket_q   <= item_ticket;
      item1_uticket_q  <= item_uticket;
      item1_stream_q   <= item_stream;
      item1_slot_q     <= item_slot;
      item1_dir_q      <= item_dir;
      item1_entry_q    <= item_entry;
      item1_prb_last_q <= item_prb_last;
      item1_sym_last_q <= item_sym_last;
      item1_kind_q     <= item_kind;
      item1_ext_q      <= item_ext;
      item1_ul_sec_q   <= item_ul_sec;
      item1_seal_q     <= item_seal;
      item1_arrival_q  <= item_arrival;
    end
  end

  // INSERT COMPARE
  wire [CQF_SECTION_ID_W-1:0] new_id = item1_entry_q[CQF_EN_SECID_LO+:CQF_SECTION_ID_W];
  wire [CQF_PRB_W-1:0] new_start = item1_entry_q[CQF_EN_START_LO+:CQF_PRB_W];
  wire [CQF_SYM_W-1:0] new_ssym = item1_entry_q[CQF_EN_SSYM_LO+:CQF_SYM_W];
  reg [N-1:0] work_valid;
  reg [N-1:0] clash;

  always @(*) begin
    for (i = 0; i < N; i = i + 1) begin
      work_valid[i] = work_entry_q[i][CQF_EN_VALID];
      clash[i] = work_valid[i]
          && (work_entry_q[i][CQF_EN_SSYM_LO+:CQF_SYM_W] <= item1_sym_last_q)
          && (new_ssym <= work_sym_last_q[i])
          && ((work_entry_q[i][CQF_EN_SECID_LO+:CQF_SECTION_ID_W] == new_id)
              || ((work_entry_q[i][CQF_EN_START_LO+:CQF_PRB_W] <= item1_prb_last_q)
                  && (new_start <= work_prb_last_q[i])));
    end
  end

  reg [N-1:0] ins2_clash_q;
  reg ins2_prev_clash_q;
  reg [N-1:0] ins2_free_q;
  reg [N-1:0] ins2_lowest_q;  // lowest set bit of ins2_free_q
  reg [EW-1:0] ins2_entry_q;
  reg [CQF_PRB_W-1:0] ins2_prb_last_q;
  reg [CQF_SYM_W-1:0] ins2_sym_last_q;

  // REDUCE BYPASS
  // The section in the reduce lands in the working row at the end of this
  // cycle. The compare takes its clash and its slot from the reduce instead.
  wire sec_store;
  wire [N-1:0] free_onehot;
  wire [CQF_SECTION_ID_W-1:0] prev_id = ins2_entry_q[CQF_EN_SECID_LO+:CQF_SECTION_ID_W];
  wire [CQF_PRB_W-1:0] prev_start = ins2_entry_q[CQF_EN_START_LO+:CQF_PRB_W];
  wire [CQF_SYM_W-1:0] prev_ssym = ins2_entry_q[CQF_EN_SSYM_LO+:CQF_SYM_W];
  wire prev_clash = sec_store
      && (prev_ssym <= item1_sym_last_q)
      && (new_ssym <= ins2_sym_last_q)
      && ((prev_id == new_id)
          || ((prev_start <= item1_prb_last_q) && (new_start <= ins2_prb_last_q)));
  wire [N-1:0] free_after = ~work_valid & ~({N{sec_store}} & free_onehot);

  // The lowest free slot is picked a stage early, from the working row alone,
  // because the pick is a 32-bit ripple and the slot enables fan out to every
  // entry bit. The store of the section in the reduce is taken out afterwards.
  wire [N-1:0] free_now = ~work_valid;
  wire [N-1:0] free_but_store = ~work_valid & ~free_onehot;
  wire [N-1:0] lowest_now = free_now & (~free_now + {{(N - 1) {1'b0}}, 1'b1});
  wire [N-1:0] lowest_but_store = free_but_store & (~free_but_store + {{(N - 1) {1'b0}}, 1'b1});
  wire [N-1:0] lowest_after = sec_store ? lowest_but_store : lowest_now;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ins2_valid_q <= 1'b0;
    end else begin
      ins2_valid_q <= sec_move;
    end
  end

  always @(posedge clk) begin
    if (sec_move) begin
      ins2_clash_q      <= clash;
      ins2_prev_clash_q <= prev_clash;
      ins2_free_q       <= free_after;
      ins2_lowest_q     <= lowest_after;
      ins2_entry_q      <= item1_entry_q;
      ins2_prb_last_q   <= item1_prb_last_q;
      ins2_sym_last_q   <= item1_sym_last_q;
    end
  end

  // INSERT REDUCE
  assign free_onehot = ins2_lowest_q;
  wire row_full = ~|ins2_free_q;

  reg [1:0] row_check;
  always @(*) begin
    if (msg_stale_q) begin
      row_check = CPL_RC_STALE;
    end else if (row_full) begin
      row_check = CPL_RC_FULL;
    end else if ((|ins2_clash_q) || ins2_prev_clash_q) begin
      row_check = CPL_RC_OVERLAP;
    end else begin
      row_check = CPL_RC_STORE;
    end
  end

  // CONTROL
  wire pop_start = item1_pop && (state_q == CPL_TS_IDLE) && item1_start_q;
  wire pop_run = item1_pop && (state_q == CPL_TS_RUN);
  assign sec_store = ins2_valid_q && (row_check == CPL_RC_STORE);
  wire bypass = held_valid_q && (held_row_q == start_row);
  // A disabled stream's rows are flushed, so a pending insert to one is dropped as for a seal.
  wire retire_hit = (rel_retire_valid && (state_q != CPL_TS_IDLE)
      && ({rel_retire_stream, rel_retire_slot[1:0]} == msg_row) && (rel_retire_slot == msg_slot_q))
      || (msg_dir_q && (state_q != CPL_TS_IDLE) && !cfg_stream_dl_en[msg_stream_q]);
  wire retire_at_start = (rel_retire_valid && ({rel_retire_stream, rel_retire_slot[1:0]} == start_row)
      && (rel_retire_slot == item1_slot_q)) || (item1_dir_q && !cfg_stream_dl_en[item1_stream_q]);
  wire finish = (state_q == CPL_TS_FIN) && (!msg_ok_q || sum_ready);

  // ROW SEAL
  // A row is dead for a message that arrived at or after its seal. The held row's
  // seal is compared at the start, a row read from the RAM in its load cycle.
  wire [CPL_TIME_W-1:0] held_lead = item1_arrival_q - work_seal_q;
  wire [CPL_TIME_W-1:0] read_lead = msg_arrival_q - ram_rseal;
  wire row_fresh = !msg_row_live_q || msg_dead_q;
  wire write_done = (state_q == CPL_TS_WRITE) && (msg_retired_q || ins_grant);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q        <= CPL_TS_IDLE;
      msg_ticket_q   <= 16'd0;
      msg_uticket_q  <= 16'd0;
      msg_stream_q   <= {CQF_STREAM_W{1'b0}};
      msg_slot_q     <= {CQF_ABS_W{1'b0}};
      msg_dir_q      <= 1'b0;
      msg_store_q    <= 1'b0;
      msg_row_live_q <= 1'b0;
      msg_dead_q     <= 1'b0;
      msg_stale_q    <= 1'b0;
      msg_retired_q  <= 1'b0;
      msg_stored_q   <= 1'b0;
      msg_ok_q       <= 1'b0;
      msg_commit_q   <= 1'b0;
      msg_kind_q     <= 3'd0;
      msg_ext_q      <= {CPL_EXTCNT_W{1'b0}};
      msg_ul_sec_q   <= {CPL_NSEC_W{1'b0}};
      msg_seal_q     <= {CPL_TIME_W{1'b0}};
      msg_arrival_q  <= {CPL_TIME_W{1'b0}};
      cnt_stale_q    <= {CPL_NSEC_W{1'b0}};
      cnt_full_q     <= {CPL_NSEC_W{1'b0}};
      cnt_overlap_q  <= {CPL_NSEC_W{1'b0}};
      resolved_q     <= 16'd0;
      held_valid_q   <= 1'b0;
      held_row_q     <= {CQF_ROW_IDX_W{1'b0}};
    end else begin
      if (retire_hit) begin
        msg_retired_q <= 1'b1;
      end

      case (state_q)
        CPL_TS_IDLE: begin
          if (pop_start) begin
            msg_ticket_q  <= item1_ticket_q;
            msg_uticket_q <= item1_uticket_q;
            msg_stream_q  <= item1_stream_q;
            msg_slot_q    <= item1_slot_q;
            msg_dir_q     <= item1_dir_q;
            msg_store_q   <= item1_store_q;
            msg_seal_q    <= item1_seal_q;
            msg_arrival_q <= item1_arrival_q;
            msg_row_live_q <= row_live_q[start_row];
            msg_dead_q    <= !held_lead[CPL_TIME_W-1];
            msg_retired_q <= retire_at_start;
            msg_stored_q  <= 1'b0;
            cnt_stale_q   <= {CPL_NSEC_W{1'b0}};
            cnt_full_q    <= {CPL_NSEC_W{1'b0}};
            cnt_overlap_q <= {CPL_NSEC_W{1'b0}};
            msg_stale_q   <= row_live_q[start_row] && (row_tag_q[start_row] != item1_slot_q);
            if (item1_end_q) begin
              msg_ok_q     <= item1_ok_q;
              msg_commit_q <= 1'b0;
              msg_kind_q   <= item1_kind_q;
              msg_ext_q    <= item1_ext_q;
              msg_ul_sec_q <= item1_ul_sec_q;
              state_q      <= CPL_TS_FIN;
            end else if (item1_store_q && !bypass) begin
              state_q <= CPL_TS_READ;
            end else if (item1_store_q) begin
              state_q <= CPL_TS_CHECK;
            end else begin
              state_q <= CPL_TS_RUN;
            end
          end
        end

        CPL_TS_READ: begin
          if (ins_grant) begin
            msg_row_live_q <= row_live_q[msg_row];
            msg_stale_q    <= row_live_q[msg_row] && (row_tag_q[msg_row] != msg_slot_q);
            state_q        <= CPL_TS_LOAD;
          end
        end

        CPL_TS_LOAD: begin
          msg_dead_q   <= !read_lead[CPL_TIME_W-1];
          held_valid_q <= 1'b1;
          held_row_q   <= msg_row;
          state_q      <= CPL_TS_CHECK;
        end

        CPL_TS_CHECK: begin
          msg_stale_q <= msg_stale_q && !msg_dead_q;
          state_q     <= CPL_TS_RUN;
        end

        CPL_TS_RUN: begin
          if (ins2_valid_q) begin
            case (row_check)
              CPL_RC_STALE:   cnt_stale_q <= cnt_stale_q + 1'b1;
              CPL_RC_FULL:    cnt_full_q <= cnt_full_q + 1'b1;
              CPL_RC_OVERLAP: cnt_overlap_q <= cnt_overlap_q + 1'b1;
              default:        msg_stored_q <= 1'b1;
            endcase
          end
          if (pop_run && item1_end_q) begin
            msg_ok_q     <= item1_ok_q;
            msg_commit_q <= item1_commit_q;
            msg_kind_q   <= item1_kind_q;
            msg_ext_q    <= item1_ext_q;
            msg_ul_sec_q <= item1_ul_sec_q;
            if (item1_commit_q && (msg_stored_q || sec_store)) begin
              state_q <= CPL_TS_WRITE;
            end else begin
              state_q <= CPL_TS_FIN;
            end
            // The working copy now holds sections that never reach the RAM.
            if (msg_store_q) begin
              held_valid_q <= 1'b0;
            end
          end
        end

        CPL_TS_WRITE: begin
          if (write_done) begin
            held_valid_q <= !msg_retired_q;
            state_q      <= CPL_TS_FIN;
          end
        end

        CPL_TS_FIN: begin
          if (finish) begin
            resolved_q <= msg_ticket_q + 16'd1;
            state_q    <= CPL_TS_IDLE;
          end
        end

        default: state_q <= CPL_TS_IDLE;
      endcase
    end
  end

  // WORKING ROW UPDATE
  always @(posedge clk) begin
    if (state_q == CPL_TS_LOAD) begin
      work_seal_q <= ram_rseal;
      for (i = 0; i < N; i = i + 1) begin
        work_entry_q[i] <= ram_rdata[i*EW+:EW];
        work_prb_last_q[i] <= ram_rdata[i*EW+CQF_EN_START_LO+:CQF_PRB_W]
            + ram_rdata[i*EW+CQF_EN_NUM_LO+:CQF_NUM_PRB_W] - 9'd1;
        work_sym_last_q[i] <= ram_rdata[i*EW+CQF_EN_SSYM_LO+:CQF_SYM_W]
            + ram_rdata[i*EW+CQF_EN_NSYM_LO+:CQF_SYM_W] - 4'd1;
      end
    end

    // A row that is not live starts afresh with the message's seal.
    if ((state_q == CPL_TS_CHECK) && row_fresh) begin
      work_seal_q <= msg_seal_q;
      for (i = 0; i < N; i = i + 1) begin
        work_entry_q[i][CQF_EN_VALID] <= 1'b0;
      end
    end

    if (sec_store) begin
      for (i = 0; i < N; i = i + 1) begin
        if (free_onehot[i]) begin
          work_entry_q[i]    <= ins2_entry_q;
          work_prb_last_q[i] <= ins2_prb_last_q;
          work_sym_last_q[i] <= ins2_sym_last_q;
        end
      end
    end
  end

  // ROW TAGS AND LIVE FLAGS
  wire [CQF_ROW_IDX_W-1:0] retire_row = {rel_retire_stream, rel_retire_slot[1:0]};
  wire row_write = ram_we;

  // A row that nothing retires keeps its flag, and 2^31 cycles after its seal
  // the signed compare would find it live again. The sweep clears the flag of
  // a row once its seal is between 2^30 and 2^31 cycles past, judged on the
  // top bits alone, and visits every row within 256 cycles.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [CPL_SEAL_TOP_W-1:0] sweep_age = time_top - row_seal_top_q[sweep_q];  // only the top two bits are read
  /* verilator lint_on UNUSEDSIGNAL */
  wire sweep_dead = (sweep_age[CPL_SEAL_TOP_W-1-:2] == 2'b01) && !(row_write && (msg_row == sweep_q));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_live_q <= {CQF_NUM_ROW{1'b0}};
      sweep_q    <= {CQF_ROW_IDX_W{1'b0}};
      for (i = 0; i < CQF_NUM_ROW; i = i + 1) begin
        row_tag_q[i]      <= {CQF_ABS_W{1'b0}};
        row_seal_top_q[i] <= {CPL_SEAL_TOP_W{1'b0}};
      end
    end else begin
      sweep_q <= sweep_q + 1'b1;
      if (sweep_dead) begin
        row_live_q[sweep_q] <= 1'b0;
      end
      if (row_write) begin
        row_live_q[msg_row]     <= 1'b1;
        row_tag_q[msg_row]      <= msg_slot_q;
        row_seal_top_q[msg_row] <= work_seal_q[CPL_TIME_W-1-:CPL_SEAL_TOP_W];
      end
      // A retire in the cycle of a write for the same slot wins, so a sealed slot never stays live.
      if (rel_retire_valid && (row_tag_q[retire_row] == rel_retire_slot)) begin
        row_live_q[retire_row] <= 1'b0;
      end
      if (rel_retire_valid && row_write && (retire_row == msg_row) && (rel_retire_slot == msg_slot_q)) begin
        row_live_q[retire_row] <= 1'b0;
      end

      // flush
      for (i = 0; i < CQF_NUM_ROW; i = i + 1) begin
        if (!cfg_stream_dl_en[i/4]) begin
          row_live_q[i] <= 1'b0;
        end
      end
    end
  end

  // LOOKUP
  reg lk1_valid_q;
  reg lk1_tag_ok_q;
  reg [CQF_SECTION_ID_W-1:0] lk1_id_q;
  reg [CQF_SYM_W-1:0] lk1_sym_q;
  reg [CPL_TIME_W-1:0] lk1_arrival_q;
  reg rsp_valid_q;
  reg rsp_hit_q;
  reg [EW-1:0] rsp_entry_q;

  reg [N-1:0] lk_match;
  reg [EW-1:0] lk_entry;
  reg [CQF_SYM_W:0] lk_sym_end;
  // The seal compare runs beside the entry match, so the answer keeps its two cycles.
  wire [CPL_TIME_W-1:0] lk_lead = lk1_arrival_q - ram_rseal;
  wire lk_live = lk1_tag_ok_q && lk_lead[CPL_TIME_W-1];

  always @(*) begin
    lk_entry = {EW{1'b0}};
    for (i = 0; i < N; i = i + 1) begin
      lk_sym_end = {1'b0, ram_rdata[i*EW+CQF_EN_SSYM_LO+:CQF_SYM_W]}
          + {1'b0, ram_rdata[i*EW+CQF_EN_NSYM_LO+:CQF_SYM_W]};
      lk_match[i] = ram_rdata[i*EW+CQF_EN_VALID]
          && (ram_rdata[i*EW+CQF_EN_SECID_LO+:CQF_SECTION_ID_W] == lk1_id_q)
          && (ram_rdata[i*EW+CQF_EN_SSYM_LO+:CQF_SYM_W] <= lk1_sym_q)
          && ({1'b0, lk1_sym_q} < lk_sym_end);
      lk_entry = lk_entry | ({EW{lk_match[i]}} & ram_rdata[i*EW+:EW]);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lk1_valid_q  <= 1'b0;
      lk1_tag_ok_q <= 1'b0;
      lk1_id_q     <= {CQF_SECTION_ID_W{1'b0}};
      lk1_sym_q    <= {CQF_SYM_W{1'b0}};
      lk1_arrival_q <= {CPL_TIME_W{1'b0}};
      rsp_valid_q  <= 1'b0;
      rsp_hit_q    <= 1'b0;
      rsp_entry_q  <= {EW{1'b0}};
    end else begin
      lk1_valid_q <= lk_grant;
      if (lk_grant) begin
        lk1_tag_ok_q <= row_live_q[lk_row] && (row_tag_q[lk_row] == upl_lk_slot);
        lk1_id_q     <= upl_lk_section_id;
        lk1_sym_q    <= upl_lk_symbol;
        lk1_arrival_q <= upl_lk_arrival;
      end
      rsp_valid_q <= lk1_valid_q;
      if (lk1_valid_q) begin
        rsp_hit_q   <= lk_live && (|lk_match);
        rsp_entry_q <= lk_live ? lk_entry : {EW{1'b0}};
      end
    end
  end

  assign cpl_lk_rsp_valid    = rsp_valid_q;
  assign cpl_lk_rsp_hit      = rsp_hit_q;
  assign cpl_lk_rsp_entry    = rsp_entry_q;
  assign cpl_resolved_ticket = resolved_q;

  // SUMMARY
  assign sum_valid           = (state_q == CPL_TS_FIN) && msg_ok_q;
  assign sum_plane           = msg_dir_q ? CQF_PLANE_DLC : CQF_PLANE_ULC;
  assign sum_stream          = msg_stream_q;
  assign sum_kind            = msg_kind_q;
  assign sum_ext             = msg_ext_q;
  assign sum_stale           = msg_commit_q ? cnt_stale_q : {CPL_NSEC_W{1'b0}};
  assign sum_full            = msg_commit_q ? cnt_full_q : {CPL_NSEC_W{1'b0}};
  assign sum_overlap         = msg_commit_q ? cnt_overlap_q : {CPL_NSEC_W{1'b0}};
  assign sum_ul_sec          = msg_ul_sec_q;

endmodule
