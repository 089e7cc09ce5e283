// Section header walk, stream binding and lookup issue for downlink U-plane messages.
module cqf_upl_parse (
    input  wire         clk,
    input  wire         rst_n,
    // messages from win
    input  wire         win_up_valid,
    output wire         win_up_ready,
    input  wire [ 63:0] win_up_data,
    input  wire [  7:0] win_up_keep,
    input  wire         win_up_first,
    input  wire         win_up_last,
    input  wire         win_up_ok,
    input  wire [447:0] win_up_hdr,
    // configuration
    input  wire [ 63:0] cfg_stream_dl_en,
    input  wire [575:0] cfg_stream_dl_nprb,
    input  wire [511:0] cfg_eaxc_dl,
    input  wire [1279:0] cfg_latency_dl,
    input  wire [ 15:0] cpl_resolved_ticket,
    output reg  [ 15:0] upl_looked_up,
    // raw beats to the mover
    output wire         beat_valid,
    input  wire         beat_ready,
    output wire [ 73:0] beat_data,
    // lookup port
    output wire         upl_lk_valid,
    input  wire         upl_lk_ready,
    output wire [  5:0] upl_lk_stream,
    output wire [ 15:0] upl_lk_slot,
    output wire [ 11:0] upl_lk_section_id,
    output wire [  3:0] upl_lk_symbol,
    output wire [ 31:0] upl_lk_arrival,
    input  wire         cpl_lk_rsp_valid,
    input  wire         cpl_lk_rsp_hit,
    input  wire [ 89:0] cpl_lk_rsp_entry,
    // records and lookup responses to the resolver
    output reg          rec_valid,
    input  wire         rec_ready,
    output reg  [ 95:0] rec_data,
    output wire         rsp_valid,
    input  wire         rsp_ready,
    output wire [ 90:0] rsp_data,
    input  wire [  3:0] rsp_count
);

  // Shared constant files hold more than this module uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "cqf_defs.vh"
  `include "cqf_regs.vh"
  `include "cqf_upl.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam [3:0] S_APP = 4'd0;
  localparam [3:0] S_FIRST = 4'd1;
  localparam [3:0] S_TICKET = 4'd2;
  localparam [3:0] S_LOOKUP = 4'd3;
  localparam [3:0] S_COLLECT = 4'd4;
  localparam [3:0] S_MSG = 4'd5;
  localparam [3:0] S_SEC = 4'd7;
  localparam [3:0] S_SIZE = 4'd9;
  localparam [3:0] S_DRAIN = 4'd12;
  localparam [3:0] S_END = 4'd13;

  reg  [ 3:0] state_q;

  // BYTE WINDOW
  reg  [ 5:0] take;
  reg         window_done;
  wire        window_in_ready;
  wire [ 5:0] count;
  wire        ended;
  reg         room;
  wire [ 5:0] position;
  reg  [ 5:0] read_pos_q;  // ring position of the head plus remain_q
  reg  [63:0] read_hot_q;  // the same, one-hot
  reg  [ 5:0] read_pos_next;
  // rb, symInc and the bytes after the header are not used here, and the mover takes the end status.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [63:0] head;
  wire        window_ok;
  /* verilator lint_on UNUSEDSIGNAL */

  cqf_upl_window u_window (
      .clk            (clk),
      .rst_n          (rst_n),
      .window_in_valid(win_up_valid && beat_ready),
      .window_in_ready(window_in_ready),
      .window_in_data (win_up_data),
      .window_in_keep (win_up_keep),
      .window_in_last (win_up_last),
      .window_in_ok   (win_up_ok),
      .window_take    (take),
      .window_room    (room),
      .window_done    (window_done),
      .window_first   (read_hot_q),
      .window_position(position),
      .window_head    (head),
      .window_count   (count),
      .window_ended   (ended),
      .window_ok      (window_ok)
  );

  assign win_up_ready = window_in_ready && beat_ready;
  assign beat_valid = win_up_valid && window_in_ready;
  assign beat_data = {win_up_data, win_up_keep, win_up_last, win_up_ok};

  // MESSAGE HEADER
  // A first beat is only offered once the message before it has fully entered the window,
  // so it goes in exactly when the beat queue has room and the window is empty or drains
  // in this cycle. The header registers load on that, not on the late window ready.
  wire header_load = win_up_valid && win_up_first && beat_ready
      && (!ended || (state_q == S_DRAIN));

  reg     [ 3:0] entry_q;
  reg     [ 2:0] mu_mask_q;
  reg     [15:0] ticket_q;
  reg     [31:0] sof_q;
  reg     [ 3:0] symbol_q;
  reg     [ 5:0] verdict_q;
  reg     [47:0] abs_sym_q;
  reg     [47:0] abs_slot_q;
  reg     [95:0] air_q;
  // mu 3 is never used and reads as no verdict
  wire    [ 7:0] verdict_all = {CQF_VERDICT_NONE, verdict_q};
  wire    [63:0] abs_sym_all = {16'd0, abs_sym_q};
  wire    [63:0] abs_slot_all = {16'd0, abs_slot_q};
  integer        mu;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_q    <= 4'd0;
      mu_mask_q  <= 3'd0;
      ticket_q   <= 16'd0;
      sof_q      <= 32'd0;
      symbol_q   <= 4'd0;
      verdict_q  <= 6'd0;
      abs_sym_q  <= 48'd0;
      abs_slot_q <= 48'd0;
      air_q      <= 96'd0;
    end else if (header_load) begin
      entry_q   <= win_up_hdr[CQF_MH_EIDX_LO+:CQF_EAXC_IDX_W];
      mu_mask_q <= win_up_hdr[CQF_MH_MUMASK_LO+:CQF_NUM_MU];
      ticket_q  <= win_up_hdr[CQF_MH_TICKET_LO+:16];
      sof_q     <= win_up_hdr[CQF_MH_ARRIVAL_LO+:32];
      symbol_q  <= win_up_hdr[CQF_MH_SYM_LO+:CQF_SYM_W];
      for (mu = 0; mu < CQF_NUM_MU; mu = mu + 1) begin
        verdict_q[2*mu+:2] <= win_up_hdr[CQF_MH_W+CQF_WR_W*mu+CQF_WR_VERDICT_LO+:2];
        abs_sym_q[16*mu+:16] <= win_up_hdr[CQF_MH_W+CQF_WR_W*mu+CQF_WR_ABS_SYM_LO+:16];
        abs_slot_q[16*mu+:16] <= win_up_hdr[CQF_MH_W+CQF_WR_W*mu+CQF_WR_ABS_SLOT_LO+:16];
        air_q[32*mu+:32] <= win_up_hdr[CQF_MH_W+CQF_WR_W*mu+CQF_WR_AIR_LO+:32];
      end
    end
  end

  // ENTRY CONFIGURATION
  wire [31:0] eaxc = cfg_eaxc_dl[32*entry_q+:32];
  wire [ 1:0] def_mu = eaxc[CQF_EAXC_F_DEFMU_LO+:2];
  wire        up_comp = eaxc[CQF_EAXC_F_UPCOMP];
  wire [ 7:0] static_comp = eaxc[CQF_EAXC_F_STATIC_LO+:8];
  wire [ 2:0] stream_en = cfg_stream_dl_en[4*entry_q+:3];
  reg  [ 2:0] hdr_len;  // follows the entry a cycle later, before the first header

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hdr_len <= UPL_SEC_HDR_BYTES;
    end else begin
      hdr_len <= up_comp ? UPL_SEC_COMP_HDR_BYTES : UPL_SEC_HDR_BYTES;
    end
  end

  // RELEASE CYCLE PER NUMEROLOGY
  // The latency is picked from the registered entry and subtracted a cycle later, so the
  // release is ready two cycles after the first beat. The earliest message record that
  // carries sections is pushed in the third, from S_COLLECT after S_APP and S_FIRST.
  reg  [ 59:0] latency_q;
  reg  [ 95:0] release_q;
  wire [127:0] release_all = {32'd0, release_q};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      latency_q <= 60'd0;
      release_q <= 96'd0;
    end else begin
      for (mu = 0; mu < CQF_NUM_MU; mu = mu + 1) begin
        latency_q[20*mu+:20] <= cfg_latency_dl[20*(4*entry_q+mu)+:20];
        release_q[32*mu+:32] <= air_q[32*mu+:32] - {12'd0, latency_q[20*mu+:20]};
      end
    end
  end

  // PENDING SECTION RECORD
  // The record waits here for its push while the next header is read, and the next size
  // cycle waits for the push.
  reg                  sec_pending_q;
  reg  [UPL_REC_W-1:0] pend_rec_q;
  reg  [         11:0] pend_id_q;

  // LOOKUP REQUEST
  reg                  lk_valid_q;
  reg  [          5:0] lk_stream_q;
  reg  [         15:0] lk_slot_q;
  reg  [         11:0] lk_section_q;
  reg  [         31:0] lk_arrival_q;
  reg  [          3:0] sec_outstanding_q;  // section lookups not yet answered
  wire                 lk_free = !lk_valid_q || upl_lk_ready;
  wire                 rsp_is_binding = cpl_lk_rsp_valid && (sec_outstanding_q == 4'd0);
  wire [          4:0] rsp_committed = {1'b0, rsp_count} + {1'b0, sec_outstanding_q};
  wire                 sec_credit = rsp_committed < UPL_RSP_DEPTH[4:0];
  reg                  lk_load;
  reg                  lk_load_sec;
  reg  [          1:0] lk_load_mu;

  assign upl_lk_valid = lk_valid_q;
  assign upl_lk_stream = lk_stream_q;
  assign upl_lk_slot = lk_slot_q;
  assign upl_lk_section_id = lk_section_q;
  assign upl_lk_symbol = symbol_q;
  assign upl_lk_arrival = lk_arrival_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lk_valid_q   <= 1'b0;
      lk_stream_q  <= 6'd0;
      lk_slot_q    <= 16'd0;
      lk_section_q <= 12'd0;
      lk_arrival_q <= 32'd0;
    end else if (lk_load) begin
      lk_valid_q   <= 1'b1;
      lk_stream_q  <= {entry_q, lk_load_mu};
      lk_slot_q    <= abs_slot_all[16*lk_load_mu+:16];
      lk_section_q <= lk_load_sec ? pend_id_q : head[63:52];
      lk_arrival_q <= sof_q;
    end else if (upl_lk_ready) begin
      lk_valid_q <= 1'b0;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sec_outstanding_q <= 4'd0;
    end else begin
      sec_outstanding_q <= sec_outstanding_q + {3'd0, lk_load && lk_load_sec}
          - {3'd0, cpl_lk_rsp_valid && !rsp_is_binding};
    end
  end

  // BINDING
  reg  [ 2:0] cand_q;  // candidates not yet looked up
  reg  [ 1:0] issued_q;
  reg  [ 1:0] answered_q;
  reg  [ 5:0] issued_mu_q;
  wire [ 7:0] issued_mu_all = {2'd0, issued_mu_q};
  reg         found_q;
  reg  [ 1:0] found_mu_q;
  reg  [89:0] found_entry_q;
  reg  [ 1:0] bound_mu_q;
  reg         has_first_q;
  reg         first_sec_q;
  reg         corrupt_q;
  wire [ 1:0] next_mu = cand_q[0] ? 2'd0 : (cand_q[1] ? 2'd1 : 2'd2);
  wire [ 1:0] answer_mu = issued_mu_all[2*answered_q+:2];
  wire [ 1:0] bound_verdict = verdict_all[2*bound_mu_q+:2];
  wire        ontime = (bound_verdict == CQF_VERDICT_ONTIME);

  // The message is bound in the cycle of its last binding answer.
  wire        last_answer = rsp_is_binding && (answered_q + 2'd1 == issued_q);
  wire        collect_done = (!cpl_lk_rsp_valid && (answered_q == issued_q)) || last_answer;
  wire        found_now = found_q || (rsp_is_binding && cpl_lk_rsp_hit);
  wire [ 1:0] found_mu_now = found_q ? found_mu_q : answer_mu;
  wire [ 1:0] bind_mu = found_now ? found_mu_now : def_mu;
  wire [ 1:0] rec_mu = (state_q == S_COLLECT) ? bind_mu : bound_mu_q;
  wire [ 1:0] rec_verdict = verdict_all[2*rec_mu+:2];
  /* verilator lint_off UNUSEDSIGNAL */
  wire [15:0] ticket_lead = cpl_resolved_ticket - ticket_q;  // only the sign is used
  /* verilator lint_on UNUSEDSIGNAL */
  wire        ticket_ok = !ticket_lead[15];
  reg  [ 2:0] kind;

  always @(*) begin
    case (rec_verdict)
      CQF_VERDICT_ONTIME: kind = CQF_CK_ONTIME;
      CQF_VERDICT_EARLY:  kind = CQF_CK_EARLY;
      CQF_VERDICT_LATE:   kind = CQF_CK_LATE;
      default:            kind = CQF_CK_CORRUPT;
    endcase
  end

  // SECTION FIELDS
  reg [UPL_NPRB_W-1:0] start_q;
  reg [7:0] comp_q;
  reg [UPL_NPRB_W-1:0] num_prb_q;
  reg [UPL_SIZE_W-1:0] size_q;
  reg [11:0] section_id_q;
  reg [8:0] nprb_q;  // carrier of the bound stream
  reg [UPL_BYTES_W-1:0] remain_q;  // bytes of the section still ahead of the head
  wire [7:0] sec_comp = up_comp ? head[31:24] : static_comp;
  wire [UPL_NPRB_W-1:0] sec_start = {head[49:48], head[47:40]};
  wire [UPL_SEC_NUM_W-1:0] sec_num_field = head[39:32];
  reg [UPL_NPRB_W-1:0] sec_num_prb;
  wire [3:0] comp_width = sec_comp[7:4];
  wire        comp_bfp = (sec_comp[3:0] == CQF_COMP_METH_BFP)
      && ((comp_width >= 4'd8) || (comp_width == 4'd0));
  wire comp_ok = (sec_comp == CQF_COMP_HDR_U16) || comp_bfp;
  wire [4:0] bfp_width = (comp_width == 4'd0) ? 5'd16 : {1'b0, comp_width};
  wire [ 5:0] prb_size = comp_bfp ? ({bfp_width, 1'b0} + {1'b0, bfp_width} + 6'd1)
      : UPL_PRB_BYTES_U16[5:0];
  wire [UPL_BYTES_W-1:0] section_bytes = num_prb_q * size_q;  // at most 273 x 49

  always @(*) begin
    if (sec_num_field != {UPL_SEC_NUM_W{1'b0}}) begin
      sec_num_prb = {2'd0, sec_num_field};
    end else if (sec_start < {1'b0, nprb_q}) begin
      sec_num_prb = {1'b0, nprb_q} - sec_start;
    end else begin
      sec_num_prb = {UPL_NPRB_W{1'b0}};
    end
  end

  // SECTION BOUNDARY
  // The header is read at the section's end offset, so one cycle takes the end of one
  // section and the whole header of the next. A section with a PRB holds at least 25
  // bytes, so its size cycle skips up to 24 of them before the count is known.
  wire remain_small = (remain_q[UPL_BYTES_W-1:5] == {(UPL_BYTES_W - 5) {1'b0}});
  wire [5:0] remain_low = {1'b0, remain_q[4:0]};
  wire end_in_window = remain_small && (remain_low < count);
  wire [6:0] header_end = {1'b0, remain_low} + {4'd0, hdr_len};
  wire header_whole = remain_small && (header_end <= {1'b0, count});
  wire [UPL_BYTES_W-1:0] remain_left = remain_q - {8'd0, count};
  wire size_nonempty = (num_prb_q != {UPL_NPRB_W{1'b0}});
  wire [5:0] size_take = !size_nonempty ? 6'd0 : ((count < UPL_SIZE_SKIP) ? count : UPL_SIZE_SKIP);

  // READ POSITION
  // A skip moves the head and remain_q by the same amount, so the read position only
  // changes where remain_q is set anew.
  always @(*) begin
    read_pos_next = read_pos_q;
    case (state_q)
      S_APP: read_pos_next = position + take;
      S_SEC: begin
        if (end_in_window && header_whole) begin
          read_pos_next = read_pos_q + {3'd0, hdr_len};
        end
      end
      S_SIZE: begin
        if (!sec_pending_q) begin
          read_pos_next = read_pos_q + section_bytes[5:0];
        end
      end
      default: ;
    endcase
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_pos_q <= 6'd0;
      read_hot_q <= 64'd1;
    end else begin
      read_pos_q <= read_pos_next;
      read_hot_q <= 64'd1 << read_pos_next;
    end
  end

  // WINDOW ROOM
  // The room after the take is worked out per state from registers. A size cycle that
  // skips takes all but 24 bytes at most, and the header cycle compares the count with
  // the take's own terms.
  wire [5:0] remain_room = remain_low + UPL_WIN_ROOM;
  wire [6:0] header_room = header_end + {1'b0, UPL_WIN_ROOM};
  wire count_room = (count <= UPL_WIN_ROOM);

  always @(*) begin
    case (state_q)
      S_APP: room = (count <= UPL_WIN_ROOM + UPL_APP_HDR_BYTES);
      S_SEC:
      room = !end_in_window || (count <= remain_room)
          || (header_whole && ({1'b0, count} <= header_room));
      S_SIZE: room = count_room || (!sec_pending_q && size_nonempty);
      S_END, S_DRAIN: room = 1'b1;
      default: room = count_room;
    endcase
  end

  // RECORD PUSH AND STATE
  reg rec_push;
  reg [UPL_REC_W-1:0] rec_next;
  reg bind_rsp_push;
  wire rec_free = !rec_valid || rec_ready;
  // The end record also waits until the last lookup has been granted, so the count never runs
  // ahead of the table's reads.
  wire end_free = rec_free && !sec_pending_q && lk_free;

  // BINDING LOOKUPS
  // Candidates are looked up one per cycle from the cycle the ticket allows it, and the
  // state moves on with the last one.
  wire header_first = (count >= {3'd0, hdr_len});
  wire cand_last = ((cand_q & (cand_q - 3'd1)) == 3'd0);
  wire lookups_done = (cand_q == 3'd0) || (lk_load && cand_last);

  // LOOKUPS DONE
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      upl_looked_up <= 16'd0;
    end else if ((state_q == S_END) && end_free) begin
      upl_looked_up <= upl_looked_up + 16'd1;
    end
  end

  assign rsp_valid = (cpl_lk_rsp_valid && !rsp_is_binding) || bind_rsp_push;
  assign rsp_data  = bind_rsp_push ? {found_q, found_entry_q} : {cpl_lk_rsp_hit, cpl_lk_rsp_entry};

  always @(*) begin
    take          = 6'd0;
    window_done   = 1'b0;
    lk_load       = 1'b0;
    lk_load_sec   = 1'b0;
    lk_load_mu    = next_mu;
    rec_push      = 1'b0;
    rec_next      = {UPL_REC_W{1'b0}};
    bind_rsp_push = 1'b0;
    case (state_q)
      S_APP: begin
        if (count >= UPL_APP_HDR_BYTES) begin
          take = UPL_APP_HDR_BYTES;
        end
      end
      S_FIRST: begin
        lk_load = header_first && ticket_ok && lk_free && (cand_q != 3'd0);
      end
      S_TICKET: begin
        lk_load = ticket_ok && lk_free && (cand_q != 3'd0);
      end
      S_LOOKUP: begin
        lk_load = lk_free && (cand_q != 3'd0);
      end
      S_COLLECT, S_MSG: begin
        rec_push = rec_free && ((state_q == S_MSG) || collect_done);
        rec_next[UPL_REC_TYPE_LO+:2] = UPL_REC_MSG;
        rec_next[UPL_RM_CTX_LO+:CQF_CTX_W] = {entry_q, rec_mu, abs_sym_all[16*rec_mu+:4]};
        rec_next[UPL_RM_TAG_LO+:16] = abs_sym_all[16*rec_mu+:16];
        rec_next[UPL_RM_SOF_LO+:32] = sof_q;
        rec_next[UPL_RM_RELEASE_LO+:32] = release_all[32*rec_mu+:32];
        rec_next[UPL_RM_KIND_LO+:3] = kind;
        rec_next[UPL_RM_ONTIME] = (rec_verdict == CQF_VERDICT_ONTIME);
      end
      S_SEC: begin
        if (!end_in_window) begin
          take = count;
        end else if (header_whole) begin
          take = header_end[5:0];
        end else begin
          take = remain_low;
        end
      end
      S_SIZE: begin
        take = sec_pending_q ? 6'd0 : size_take;
      end
      S_DRAIN: begin
        take = count;
        window_done = ended;
      end
      S_END: begin
        take = count;
        rec_push = end_free;
        rec_next[UPL_REC_TYPE_LO+:2] = UPL_REC_END;
        rec_next[UPL_RE_CORRUPT] = corrupt_q;
      end
      default: ;
    endcase

    // The first section takes the binding answer instead of a lookup of its own.
    if (sec_pending_q) begin
      rec_push = rec_free && (!ontime || (first_sec_q ? (rsp_ready && !cpl_lk_rsp_valid)
          : (lk_free && sec_credit)));
      bind_rsp_push = rec_push && ontime && first_sec_q;
      lk_load = rec_push && ontime && !first_sec_q;
      lk_load_sec = 1'b1;
      lk_load_mu = bound_mu_q;
      rec_next = pend_rec_q;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_valid <= 1'b0;
      rec_data  <= {UPL_REC_W{1'b0}};
    end else if (rec_push) begin
      rec_valid <= 1'b1;
      rec_data  <= rec_next;
    end else if (rec_ready) begin
      rec_valid <= 1'b0;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q       <= S_APP;
      cand_q        <= 3'd0;
      issued_q      <= 2'd0;
      answered_q    <= 2'd0;
      issued_mu_q   <= 6'd0;
      found_q       <= 1'b0;
      found_mu_q    <= 2'd0;
      found_entry_q <= 90'd0;
      bound_mu_q    <= 2'd0;
      has_first_q   <= 1'b0;
      first_sec_q   <= 1'b0;
      corrupt_q     <= 1'b0;
      section_id_q  <= 12'd0;
      start_q       <= {UPL_NPRB_W{1'b0}};
      comp_q        <= 8'd0;
      num_prb_q     <= {UPL_NPRB_W{1'b0}};
      size_q        <= {UPL_SIZE_W{1'b0}};
      nprb_q        <= 9'd0;
      remain_q      <= {UPL_BYTES_W{1'b0}};
      sec_pending_q <= 1'b0;
      pend_rec_q    <= {UPL_REC_W{1'b0}};
      pend_id_q     <= 12'd0;
    end else begin
      if (sec_pending_q && rec_push) begin
        sec_pending_q <= 1'b0;
        first_sec_q   <= 1'b0;
      end

      // binding answers, in request order
      if (rsp_is_binding) begin
        answered_q <= answered_q + 2'd1;
        if (cpl_lk_rsp_hit && !found_q) begin
          found_q       <= 1'b1;
          found_mu_q    <= answer_mu;
          found_entry_q <= cpl_lk_rsp_entry;
        end
      end
      if (lk_load && !lk_load_sec) begin
        cand_q                     <= cand_q & ~(3'd1 << next_mu);
        issued_q                   <= issued_q + 2'd1;
        issued_mu_q[2*issued_q+:2] <= next_mu;
      end

      case (state_q)
        S_APP: begin
          corrupt_q   <= 1'b0;
          found_q     <= 1'b0;
          issued_q    <= 2'd0;
          answered_q  <= 2'd0;
          has_first_q <= 1'b0;
          remain_q    <= {UPL_BYTES_W{1'b0}};
          cand_q      <= mu_mask_q & stream_en;
          if (count >= UPL_APP_HDR_BYTES) begin
            state_q <= S_FIRST;
          end else if (ended) begin
            corrupt_q <= 1'b1;
            state_q   <= S_COLLECT;
          end
        end
        S_FIRST: begin
          if (header_first) begin
            has_first_q <= 1'b1;
            state_q     <= !ticket_ok ? S_TICKET : (lookups_done ? S_COLLECT : S_LOOKUP);
          end else if (ended) begin
            corrupt_q <= (count != 6'd0);
            state_q   <= S_COLLECT;
          end
        end
        S_TICKET: begin
          if (ticket_ok) begin
            state_q <= lookups_done ? S_COLLECT : S_LOOKUP;
          end
        end
        S_LOOKUP: begin
          if (lookups_done) begin
            state_q <= S_COLLECT;
          end
        end
        S_COLLECT: begin
          if (collect_done) begin
            bound_mu_q <= bind_mu;
            nprb_q     <= cfg_stream_dl_nprb[9*{entry_q, bind_mu}+:9];
            if (rec_free) begin
              first_sec_q <= has_first_q;
              state_q     <= has_first_q ? S_SEC : S_END;
            end else begin
              state_q <= S_MSG;
            end
          end
        end
        S_MSG: begin
          if (rec_free) begin
            first_sec_q <= has_first_q;
            state_q     <= has_first_q ? S_SEC : S_END;
          end
        end
        S_SEC: begin
          if (!end_in_window) begin
            // A payload that ends inside a section is corrupt, one that ends with it is not.
            remain_q <= remain_left;
            if (ended) begin
              corrupt_q <= (remain_left != {UPL_BYTES_W{1'b0}});
              state_q   <= S_END;
            end
          end else if (header_whole) begin
            remain_q     <= {UPL_BYTES_W{1'b0}};
            section_id_q <= head[63:52];
            start_q      <= sec_start;
            num_prb_q    <= sec_num_prb;
            comp_q       <= sec_comp;
            size_q       <= prb_size;
            if (comp_ok) begin
              state_q <= S_SIZE;
            end else begin
              corrupt_q <= 1'b1;
              state_q   <= S_END;
            end
          end else begin
            remain_q <= {UPL_BYTES_W{1'b0}};
            if (ended) begin
              corrupt_q <= 1'b1;
              state_q   <= S_END;
            end
          end
        end
        S_SIZE: begin
          if (!sec_pending_q) begin
            remain_q <= section_bytes - {8'd0, size_take};
            sec_pending_q <= 1'b1;
            pend_id_q <= section_id_q;
            pend_rec_q <= {UPL_REC_W{1'b0}};
            pend_rec_q[UPL_REC_TYPE_LO+:2] <= UPL_REC_SEC;
            pend_rec_q[UPL_RS_START_LO+:UPL_NPRB_W] <= start_q;
            pend_rec_q[UPL_RS_NUM_LO+:UPL_NPRB_W] <= num_prb_q;
            pend_rec_q[UPL_RS_COMP_LO+:8] <= comp_q;
            pend_rec_q[UPL_RS_SIZE_LO+:UPL_SIZE_W] <= size_q;
            pend_rec_q[UPL_RS_HDR_LO+:UPL_HDR_LEN_W] <= hdr_len;
            pend_rec_q[UPL_RS_BYTES_LO+:UPL_BYTES_W] <= section_bytes;
            pend_rec_q[UPL_RS_LOOKUP] <= ontime;
            state_q <= S_SEC;
          end
        end
        S_END: begin
          if (end_free) begin
            state_q <= S_DRAIN;
          end
        end
        S_DRAIN: begin
          if (window_done) begin
            state_q <= S_APP;
          end
        end
        default: state_q <= S_APP;
      endcase
    end
  end

endmodule
