module cqf_rel_chk (
    input logic         clk,
    input logic         rst_n,
    input logic [ 63:0] time_now,
    input logic         time_valid,
    input logic         time_step_stb,
    input logic [ 63:0] time_step_size,
    input logic [ 63:0] stream_en,
    input logic [ 47:0] time_sym_abs,
    input logic [ 47:0] time_sym_aslot,
    input logic [ 11:0] time_sym_symbol,
    input logic         bf_tvalid,
    input logic         bf_tready,
    input logic [127:0] bf_tdata,
    input logic         bf_first,
    input logic         bf_tlast,
    input logic [  5:0] bf_stream,
    input logic [  7:0] bf_frame,
    input logic [  3:0] bf_subframe,
    input logic [  3:0] bf_slot,
    input logic [  3:0] bf_symbol,
    input logic [  8:0] bf_prb,
    input logic [ 14:0] bf_beam,
    input logic [ 31:0] head_release,
    input logic         rd_seal_valid,
    input logic         rd_seal_ready,
    input logic         rd_seal_again,
    input logic [  9:0] rd_seal_ctx,
    input logic [ 15:0] rd_seal_tag,
    input logic [ 31:0] rd_seal_release,
    input logic         rd_desc_valid,
    input logic         rd_desc_ready,
    input logic         rd_desc_empty,
    input logic         rd_blk_req_valid,
    input logic         rd_blk_req_ready,
    input logic [ 12:0] rd_blk_req_addr,
    input logic         rd_free_valid,
    input logic         rd_free_ready,
    input logic [  9:0] rd_free_ctx,
    input logic         rel_ev_valid,
    input logic         rel_ev_ready,
    input logic [ 10:0] rel_ev_id,
    input logic [  7:0] rel_ev_inc,
    input logic [  2:0] reserved0,
    input logic [  2:0] reserved1,
    input logic         head_is_current,
    input logic         head_dropped,
    input logic         out_valid,
    input logic         lane_jump0,
    input logic         lane_jump1,
    input logic         port_drop,
    input logic         drop_entry,     // the port drop's tag is the entry the lanes pick
    input logic         rd_void_valid,
    input logic         rd_void_ready,
    input logic [ 10:0] rd_void_slot,
    input logic [  5:0] rd_void_stream,
    input logic [ 63:0] rel_stream_busy,
    input logic [ 63:0] ticket_busy,
    input logic         ticket_take,
    input logic [  5:0] ticket_id,
    input logic         void_start,
    input logic [ 63:0] ticket_parked,
    input logic         park_set,
    input logic [  5:0] park_id,
    input logic [  9:0] park_ctx,
    input logic         again_take,
    input logic [  5:0] again_id,
    input logic [  9:0] again_ctx,
    input logic         give_up_valid,
    input logic         give_up_take,
    input logic [  5:0] give_up_id,
    input logic [  9:0] give_up_ctx,
    input logic         offer_valid,
    input logic [  5:0] offer_id,
    input logic [  5:0] loader_ticket
);

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // HANDSHAKE STABILITY
  a_bf_stable :
  assert property (bf_tvalid && !bf_tready |=> bf_tvalid && $stable(
      {bf_tdata, bf_first, bf_tlast, bf_stream, bf_frame, bf_subframe,
                            bf_slot, bf_symbol, bf_prb, bf_beam}
  ));
  a_seal_stable :
  assert property (rd_seal_valid && !rd_seal_ready |=> rd_seal_valid && $stable(
      {rd_seal_ctx, rd_seal_tag, rd_seal_release}
  ));
  a_req_stable :
  assert property (rd_blk_req_valid && !rd_blk_req_ready |=> rd_blk_req_valid && $stable(
      rd_blk_req_addr
  ));
  a_free_stable :
  assert property (rd_free_valid && !rd_free_ready |=> rd_free_valid && $stable(rd_free_ctx));
  a_ev_stable :
  assert property (rel_ev_valid && !rel_ev_ready |=> rel_ev_valid && $stable(
      {rel_ev_id, rel_ev_inc}
  ));
  a_void_stable :
  assert property (rd_void_valid && !rd_void_ready |=> rd_void_valid && $stable(
      {rd_void_slot, rd_void_stream}
  ));

  // SEALED RELEASES
  // Two in the loader and the records, 16 in the symbol FIFO, the head register and two
  // decoder entries. Parked releases are not in flight.
  a_ticket_bound :
  assert property ($countones(ticket_busy & ~ticket_parked) <= 21);
  a_ticket_free :
  assert property (ticket_take |-> !ticket_busy[ticket_id]);
  a_void_never_starts :
  assert property (!void_start);
  a_void_busy :
  assert property (rd_void_valid |-> rel_stream_busy[rd_void_stream]);
  cover property (rd_void_valid && rd_void_ready);

  // PARKED RELEASES
  // A parked release is loaded again at most once for each park, never while its context
  // is being given up, and its context is never freed while it is parked. A seal-again
  // names a context that is sealed and comes only from a ticket loaded from its park.
  logic [1023:0] parked_ctx_q;
  logic [  63:0] again_q;  // loaded again from a park and not yet taken for a new job
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      parked_ctx_q <= '0;
      again_q      <= '0;
    end else begin
      if (again_take) parked_ctx_q[again_ctx] <= 1'b0;
      if (give_up_take) parked_ctx_q[give_up_ctx] <= 1'b0;
      if (park_set) parked_ctx_q[park_ctx] <= 1'b1;
      if (ticket_take) again_q[ticket_id] <= 1'b0;
      if (again_take) again_q[again_id] <= 1'b1;
    end
  end
  a_park_busy :
  assert property (park_set |-> ticket_busy[park_id] && !ticket_parked[park_id]);
  a_again_parked :
  assert property (again_take |-> ticket_parked[again_id] && ticket_busy[again_id]);
  a_again_once :
  assert property (again_take |=> !ticket_parked[$past(again_id)]);
  a_give_up_apart :
  assert property (give_up_valid |-> ticket_parked[give_up_id]
      && !(offer_valid && offer_id == give_up_id));
  a_again_not_given_up :
  assert property (again_take |-> !(give_up_valid && give_up_id == again_id));
  a_parked_kept :
  assert property (rd_free_valid && rd_free_ready |-> !parked_ctx_q[rd_free_ctx]);
  a_again_from_park :
  assert property (rd_seal_valid && rd_seal_again |-> again_q[loader_ticket]);
  c_park :
  cover property (park_set);
  c_again :
  cover property (rd_seal_valid && rd_seal_ready && rd_seal_again);
  c_give_up :
  cover property (give_up_take);

  // ABSOLUTE SLOT AGAINST ABSOLUTE SYMBOL
  for (genvar m = 0; m < 3; m++) begin : g_aslot
    a_aslot :
    assert property (time_valid |-> time_sym_abs[m*16+:16] ==
        16'(time_sym_aslot[m*16+:16] * 14 + time_sym_symbol[m*4+:4]));
  end

  // NOTHING BEFORE ITS RELEASE
  a_not_early :
  assert property (bf_tvalid && bf_first |-> $signed(time_now[31:0] - head_release) >= 0);

  // NOTHING FROM A STEP WINDOW
  // After a step, a symbol due after the last valid cycle of the old timeline and
  // before the restart point is never started. A step before the first valid cycle
  // since reset has no old timeline, and window_low_q has not been written then.
  logic        was_valid_q;
  logic        valid_seen_q;
  logic        step_pending_q;
  logic        window_q;
  logic [31:0] last_now_q;
  logic [31:0] window_low_q;
  logic [31:0] window_cut_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      was_valid_q    <= 1'b0;
      valid_seen_q   <= 1'b0;
      step_pending_q <= 1'b0;
      window_q       <= 1'b0;
    end else begin
      was_valid_q <= time_valid;
      if (time_valid) valid_seen_q <= 1'b1;
      if (time_valid) last_now_q <= time_now[31:0];
      if (was_valid_q && !time_valid) begin
        window_low_q <= last_now_q;
        window_q     <= 1'b0;
      end
      if (time_step_stb) step_pending_q <= 1'b1;
      if (time_valid && !was_valid_q) begin
        step_pending_q <= 1'b0;
        if ((step_pending_q || time_step_stb) && valid_seen_q) begin
          window_q     <= 1'b1;
          window_cut_q <= time_now[31:0] + 32'd4096;
        end
      end
    end
  end
  a_step_window :
  assert property (bf_tvalid && bf_first && window_q |->
      !($signed(head_release - window_low_q) > 0 && $signed(head_release - window_cut_q) < 0));

  // NOTHING SEALED BEFORE A FAR BACKWARD STEP
  // A step back of 2^29 cycles or more drops the data of a symbol sealed before it, so
  // no symbol due in the start gap after the old timeline starts before local time has
  // passed the old timeline again.
  logic drop_step_q;
  logic drop_window_q;
  wire  drop_step_now = $signed(time_step_size) <= -64'sd536870912;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drop_step_q   <= 1'b0;
      drop_window_q <= 1'b0;
    end else begin
      if (time_step_stb) drop_step_q <= drop_step_now;
      if (was_valid_q && !time_valid) begin
        drop_window_q <= 1'b0;
      end else if (time_valid && !was_valid_q) begin
        drop_window_q <= (step_pending_q || time_step_stb) && valid_seen_q
            && (time_step_stb ? drop_step_now : drop_step_q);
      end else if (time_valid && $signed(time_now[31:0] - window_low_q) >= 0) begin
        drop_window_q <= 1'b0;
      end
    end
  end
  a_far_drop :
  assert property (bf_tvalid && bf_first && drop_window_q |->
      !($signed(head_release - window_low_q) > 0
        && $signed(head_release - window_low_q) <= 32'sd4096));
  c_far_drop :
  cover property (drop_window_q && time_valid);

  // PRB ORDER WITHIN A SYMBOL
  logic [8:0] next_prb_q;
  logic [1:0] beat_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_prb_q <= '0;
      beat_q     <= '0;
    end else if (bf_tvalid && bf_tready) begin
      beat_q     <= (beat_q == 2'd2) ? 2'd0 : beat_q + 2'd1;
      next_prb_q <= bf_tlast ? 9'd0 : (beat_q == 2'd2) ? bf_prb + 9'd1 : bf_prb;
    end
  end
  a_prb_order :
  assert property (bf_tvalid |-> (bf_prb == next_prb_q) && (bf_first == (bf_prb == 9'd0 && beat_q == 2'd0)));
  a_last_on_boundary :
  assert property (bf_tvalid && bf_tlast |-> beat_q == 2'd2);

  // NO SYMBOL RELEASED TWICE
  // A stream enabled again starts afresh, and after an epoch write its ids can repeat.
  logic [19:0] last_id_q[64];
  logic [63:0] seen_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen_q <= '0;
    end else begin
      if (bf_tvalid && bf_tready && bf_first) begin
        seen_q[bf_stream]    <= 1'b1;
        last_id_q[bf_stream] <= {bf_frame, bf_subframe, bf_slot, bf_symbol};
      end
      for (int s = 0; s < 64; s++) begin
        if (!stream_en[s] && !(bf_tvalid && bf_first && bf_stream == s[5:0])) seen_q[s] <= 1'b0;
      end
    end
  end
  a_no_repeat :
  assert property (bf_tvalid && bf_first && seen_q[bf_stream] |->
      last_id_q[bf_stream] != {bf_frame, bf_subframe, bf_slot, bf_symbol});

  // SEALS IN RELEASE ORDER
  // The buffer returns seal credits in queue order, so a seal never goes back behind
  // the last seal that found data, except by 2^28 cycles or more: a symbol dropped at a
  // step back of 2^29 cycles or more carries the release that the step gives it. A seal
  // of an empty context has no credit and holds back none.
  logic [31:0] seal_last;
  logic [31:0] seal_taken;
  logic        seal_seen;
  logic        seal_open;  // the descriptors answer a seal, not a seal-again
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seal_seen  <= 1'b0;
      seal_last  <= '0;
      seal_taken <= '0;
      seal_open  <= 1'b0;
    end else begin
      if (rd_seal_valid && rd_seal_ready && !rd_seal_again) begin
        seal_taken <= rd_seal_release;
        seal_open  <= 1'b1;
      end else if (rd_seal_valid && rd_seal_ready) begin
        seal_open <= 1'b0;
      end
      if (rd_desc_valid && rd_desc_ready && !rd_desc_empty && seal_open) begin
        seal_seen <= 1'b1;
        seal_last <= seal_taken;
      end
    end
  end
  a_seal_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_seal_valid && !rd_seal_again && seal_seen |-> $signed(rd_seal_release - seal_last) >= 0
      || $signed(rd_seal_release - seal_last) < -32'sh1000_0000);

  // CONTEXTS SEALED ONCE, FREED ONCE
  logic [1023:0] sealed_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sealed_q <= '0;
    end else begin
      if (rd_free_valid && rd_free_ready) sealed_q[rd_free_ctx] <= 1'b0;
      if (rd_seal_valid && rd_seal_ready && !rd_seal_again) sealed_q[rd_seal_ctx] <= 1'b1;
    end
  end
  a_seal_once :
  assert property (rd_seal_valid && rd_seal_ready && !rd_seal_again |-> !sealed_q[rd_seal_ctx]);
  a_free_sealed :
  assert property (rd_free_valid && rd_free_ready |-> sealed_q[rd_free_ctx]);
  a_seal_tag :
  assert property (rd_seal_valid |-> rd_seal_ctx[3:0] == rd_seal_tag[3:0]);
  // A seal-again walks a context that a seal of the unit left sealed.
  a_again_sealed :
  assert property (rd_seal_valid && rd_seal_again |-> sealed_q[rd_seal_ctx]);

  // QUEUES
  a_reserved_bound :
  assert property (reserved0 <= 3'd4 && reserved1 <= 3'd4);
  a_desc_after_seal :
  assert property (rd_desc_ready |-> !rd_seal_valid);
  a_head_symbol :
  assert property (bf_tvalid |-> head_is_current);
  a_no_dropped_beat :
  assert property (bf_tvalid |-> !head_dropped);
  a_valid_with_data :
  assert property (bf_tvalid |-> out_valid);
  a_one_drop :
  assert property (!(lane_jump0 && lane_jump1));
  a_drop_entry :
  assert property (port_drop |-> drop_entry);

endmodule

bind cqf_rel cqf_rel_chk u_rel_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .time_now        (time_now),
    .time_valid      (time_valid),
    .time_step_stb   (time_step_stb),
    .time_step_size  (time_step_size),
    .stream_en       (cfg_stream_dl_en),
    .time_sym_abs    (time_sym_abs),
    .time_sym_aslot  (time_sym_aslot),
    .time_sym_symbol (time_sym_symbol),
    .bf_tvalid       (bf_tvalid),
    .bf_tready       (bf_tready),
    .bf_tdata        (bf_tdata),
    .bf_first        (bf_first),
    .bf_tlast        (bf_tlast),
    .bf_stream       (bf_stream),
    .bf_frame        (bf_frame),
    .bf_subframe     (bf_subframe),
    .bf_slot         (bf_slot),
    .bf_symbol       (bf_symbol),
    .bf_prb          (bf_prb),
    .bf_beam         (bf_beam),
    .head_release    (u_dec.cur[69:38]),
    .rd_seal_valid   (rd_seal_valid),
    .rd_seal_ready   (rd_seal_ready),
    .rd_seal_again   (rd_seal_again),
    .rd_seal_ctx     (rd_seal_ctx),
    .rd_seal_tag     (rd_seal_tag),
    .rd_seal_release (rd_seal_release),
    .rd_desc_valid   (rd_desc_valid),
    .rd_desc_ready   (rd_desc_ready),
    .rd_desc_empty   (rd_desc_empty),
    .rd_blk_req_valid(rd_blk_req_valid),
    .rd_blk_req_ready(rd_blk_req_ready),
    .rd_blk_req_addr (rd_blk_req_addr),
    .rd_free_valid   (rd_free_valid),
    .rd_free_ready   (rd_free_ready),
    .rd_free_ctx     (rd_free_ctx),
    .rel_ev_valid    (rel_ev_valid),
    .rel_ev_ready    (rel_ev_ready),
    .rel_ev_id       (rel_ev_id),
    .rel_ev_inc      (rel_ev_inc),
    .reserved0       (u_fetch.u_blocks.reserved_q[0]),
    .reserved1       (u_fetch.u_blocks.reserved_q[1]),
    .head_is_current (u_dec.out_data[159:154] == u_dec.ent0_seq && u_dec.ent_valid_q[0]),
    .head_dropped    (u_dec.dropped_q[u_dec.out_data[159:154]]),
    .out_valid       (u_dec.out_valid),
    .lane_jump0      (u_dec.lane_jump[0]),
    .lane_jump1      (u_dec.lane_jump[1]),
    .port_drop       (u_dec.port_drop),
    .drop_entry      (u_dec.port_drop_seq == (u_dec.jump_is_head ? u_dec.ent0_seq : u_dec.ent1_seq)),
    .rd_void_valid   (rd_void_valid),
    .rd_void_ready   (rd_void_ready),
    .rd_void_slot    (rd_void_slot),
    .rd_void_stream  (rd_void_stream),
    .rel_stream_busy (rel_stream_busy),
    .ticket_busy     (ticket_busy_q),
    .ticket_take     (ticket_take),
    .ticket_id       (ticket_id_q),
    .void_start      (u_dec.first_ok && ticket_void_q[u_dec.head_end_ticket]),
    .ticket_parked   (ticket_parked_q),
    .park_set        (park_set),
    .park_id         (park_id),
    .park_ctx        ({ticket_stream_q[park_id], ticket_symbol_q[park_id]}),
    .again_take      (again_take),
    .again_id        (offer_id_q),
    .again_ctx       ({ticket_stream_q[offer_id_q], ticket_symbol_q[offer_id_q]}),
    .give_up_valid   (park_free_valid_q),
    .give_up_take    (park_free_take),
    .give_up_id      (park_free_id_q),
    .give_up_ctx     (park_free_ctx_q),
    .offer_valid     (offer_valid_q),
    .offer_id        (offer_id_q),
    .loader_ticket   (u_fetch.ld_ticket_q)
);

// One lane: its block window, its output queue and the symbol it drops.
module cqf_rel_lane_chk (
    input logic         clk,
    input logic         rst_n,
    input logic [  2:0] blkq_count,
    input logic         out_push,
    input logic [  6:0] out_count,
    input logic         head_valid,
    input logic [  6:0] rd_ptr,
    input logic [  6:0] wr_ptr,
    input logic [159:0] push_data,
    input logic [159:0] head_data,
    input logic         jump,
    input logic [  5:0] jump_seq,
    input logic         head_masked,
    input logic         drop_newest,
    input logic         drop_middle
);

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  a_blkq_bound :
  assert property (blkq_count <= 3'd4);
  a_out_bound :
  assert property (out_count <= 7'd64);
  a_push_place :
  assert property (out_push |-> 7'(wr_ptr - rd_ptr) < 7'd64);

  // A copy of every beat written is kept here, and the registered head must
  // always show the beat at the read pointer.
  logic [159:0] shadow_q[64];
  always_ff @(posedge clk) begin
    if (out_push) shadow_q[wr_ptr[5:0]] <= push_data;
  end
  a_head_data :
  assert property (head_valid |-> head_data == shadow_q[rd_ptr[5:0]]);

  // No beat of a dropped symbol reaches the head, whether the read pointer moved
  // past it, the write pointer moved back over it, or it waits to be skipped.
  a_head_kept :
  assert property (head_valid |-> !head_masked);
  a_jump_clean :
  assert property (jump |=> !head_valid || head_data[159:154] != $past(jump_seq));
  c_drop_newest :
  cover property (drop_newest);
  c_drop_middle :
  cover property (drop_middle);

endmodule

bind cqf_rel_unpack cqf_rel_lane_chk u_rel_lane_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .blkq_count   (blkq_count_q),
    .out_push     (out_push),
    .out_count    (out_count),
    .head_valid   (head_valid),
    .rd_ptr       (rd_ptr_q),
    .wr_ptr       (wr_ptr_q),
    .push_data    (out_in),
    .head_data    (head_beat),
    .jump         (lane_jump),
    .jump_seq     (jump_is_head ? jump_head_seq : jump_next_seq),
    .head_masked  (drop_mask_q[head_seq]),
    .drop_newest  (jump_head ? g_case[0].drop_newest : jump_next && g_case[1].drop_newest),
    .drop_middle  (drop_middle)
);

// A leap of the restart seek only moves a stream forward, a step counts at most
// 65,535 symbols of a stream, and a walk drain seals the walk's symbols before the
// stream goes on.
module cqf_rel_sched_chk (
    input logic        clk,
    input logic        rst_n,
    input logic [ 3:0] action,
    input logic        dest_ahead,
    input logic        dest_early,
    input logic        step_far,
    input logic        pass,
    input logic        active,
    input logic        pass_drop,
    input logic [15:0] count,
    input logic [15:0] found_count,
    input logic        last_symbol,
    input logic        region_tail,
    input logic        region_drop_tail,
    input logic        near_floor,
    input logic        replay,
    input logic        drain,
    input logic        drop,
    input logic        pub_ahead,
    input logic        pub_past,
    input logic        key_now,
    input logic        drop_parked,
    input logic        place_back
);

  localparam logic [3:0] ActNone = 4'd0;
  localparam logic [3:0] ActOff = 4'd1;
  localparam logic [3:0] ActStart = 4'd2;
  localparam logic [3:0] ActFound = 4'd3;
  localparam logic [3:0] ActRelease = 4'd6;
  localparam logic [3:0] ActSkip = 4'd7;
  localparam logic [3:0] ActLeap = 4'd8;
  localparam logic [3:0] ActResume = 4'd9;
  localparam logic [3:0] ActTail = 4'd10;
  localparam logic [3:0] ActRejoin = 4'd11;

  a_leap_forward :
  assert property (@(posedge clk) disable iff (!rst_n)
      action == ActLeap |-> (dest_ahead || step_far) && dest_early);

  a_step_count_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
      action == ActFound && pass |-> {1'b0, count} + {1'b0, found_count} <= 17'd65535);
  a_off_count_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
      action == ActOff && active && pass |-> {1'b0, count} + {1'b0, found_count} <= 17'd65535);

  // A slot-end jump stays in its slot, past the symbols that can hold data.
  a_tail_in_region :
  assert property (@(posedge clk) disable iff (!rst_n)
      action == ActTail |-> !last_symbol && !near_floor
      && (region_tail || (drop && drain && region_drop_tail)));

  // A drain belongs to a replay walk cut by a forward step. It releases nothing, and
  // goes on from the published symbol only if that lies between the walk and its place.
  a_drain_in_walk :
  assert property (@(posedge clk) disable iff (!rst_n)
      drain && !(action inside {ActNone, ActOff, ActStart}) |-> replay);
  a_drain_no_release :
  assert property (@(posedge clk) disable iff (!rst_n)
      drain |-> !(action inside {ActRelease, ActLeap, ActFound}));
  a_rejoin_between :
  assert property (@(posedge clk) disable iff (!rst_n)
      action == ActRejoin && !drop |-> replay && drain && pub_ahead && !pub_past);

  // A drop drain seals the 16 symbols from the place and the slot ends after them, keyed
  // to leave at once, and then walks.
  a_drop_now :
  assert property (@(posedge clk) disable iff (!rst_n)
      action == ActSkip && (drop && drain || pass_drop) |-> key_now);
  a_drop_set :
  assert property (@(posedge clk) disable iff (!rst_n)
      action == ActSkip && drop && drain |-> near_floor || (region_drop_tail && last_symbol));
  a_pass_drop_no_release :
  assert property (@(posedge clk) disable iff (!rst_n)
      pass_drop |-> !(action inside {ActRelease, ActResume, ActRejoin}));
  a_drop_in_walk :
  assert property (@(posedge clk) disable iff (!rst_n)
      drop && !(action inside {ActNone, ActOff, ActStart}) |-> replay);

  c_leap :
  cover property (@(posedge clk) disable iff (!rst_n) action == ActLeap);
  c_tail_pass :
  cover property (@(posedge clk) disable iff (!rst_n) action == ActTail && pass && !drain);
  c_tail_drain :
  cover property (@(posedge clk) disable iff (!rst_n) action == ActTail && drain);
  c_rejoin :
  cover property (@(posedge clk) disable iff (!rst_n) action == ActRejoin);
  c_drain_resume :
  cover property (@(posedge clk) disable iff (!rst_n) action == ActResume && drain);
  c_drop :
  cover property (@(posedge clk) disable iff (!rst_n) action == ActSkip && drop && drain);
  c_drop_tail :
  cover property (@(posedge clk) disable iff (!rst_n) action == ActTail && drop && drain);
  c_pass_drop :
  cover property (@(posedge clk) disable iff (!rst_n) action == ActSkip && pass_drop);
  c_drop_parked_walk :
  cover property (@(posedge clk) disable iff (!rst_n) action == ActStart && place_back);
  c_drop_parked_loaded :
  cover property (@(posedge clk) disable iff (!rst_n) action == ActStart && drop_parked && !replay);
  c_off_count :
  cover property (@(posedge clk) disable iff (!rst_n)
      action == ActOff && active && pass && found_count != 16'd0);

  c_step_count_limit :
  cover property (@(posedge clk) disable iff (!rst_n)
      action == ActFound && pass && {1'b0, count} + {1'b0, found_count} == 17'd65535);

endmodule

bind cqf_rel_sched cqf_rel_sched_chk u_rel_sched_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .action     (action),
    .dest_ahead (v2_dest_ahead_q),
    .dest_early (v2_dest_early_q),
    .step_far   (st_far),
    .pass       (st_pass),
    .active     (v2_active_q),
    .pass_drop  (pass_drop),
    .count      (v2_st_q[REL_ST_COUNT_LO+:16]),
    .found_count(v2_found_count_q),
    .last_symbol(last_symbol),
    .region_tail(region_tail),
    .region_drop_tail(region_drop_tail),
    .near_floor (near_floor),
    .replay     (st_replay),
    .drain      (st_drain),
    .drop       (st_drop),
    .pub_ahead  (pub_ahead),
    .pub_past   (region_pub_past),
    .key_now    (key_now),
    .drop_parked(drop_parked),
    .place_back (place_back)
);
