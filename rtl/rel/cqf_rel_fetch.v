// Seals each due symbol, loads its descriptors into a match array and fetches its blocks in PRB order.
module cqf_rel_fetch (
    input  wire         clk,
    input  wire         rst_n,
    input  wire [ 31:0] fetch_now,
    input  wire [575:0] cfg_stream_dl_nprb,
    input  wire         job_valid,
    output wire         job_ready,
    input  wire [ 91:0] job_data,
    input  wire [ 91:0] job_fresh,           // job_data when job_again is low
    input  wire         job_again,           // a parked release, loaded again with its ticket
    input  wire         job_new,             // the job RAM was read at the last edge
    input  wire [  5:0] job_ticket,
    input  wire         job_hold,            // a stream's enable falls
    input  wire         job_void,            // the waiting job was dropped at a disable
    output wire         rd_seal_valid,
    input  wire         rd_seal_ready,
    output wire         rd_seal_again,
    output wire [  9:0] rd_seal_ctx,
    output wire [ 15:0] rd_seal_tag,
    output wire [ 31:0] rd_seal_release,
    input  wire         rd_desc_valid,
    output wire         rd_desc_ready,
    input  wire [ 79:0] rd_desc_data,
    input  wire         rd_desc_last,
    input  wire         rd_desc_empty,
    input  wire         ticket_ready,        // a ticket is free
    input  wire [  5:0] ticket_id,
    output wire         ticket_take,
    output wire         ticket_tag_valid,
    output wire [  5:0] ticket_tag_id,
    output wire         ticket_skip_valid,
    output wire [  5:0] ticket_skip_id,
    output wire         rd_blk_req_valid,
    input  wire         rd_blk_req_ready,
    output wire [ 12:0] rd_blk_req_addr,
    input  wire         rd_blk_valid,
    output wire         rd_blk_ready,
    input  wire [ 12:0] rd_blk_next,
    output wire         rd_free_valid,
    input  wire         rd_free_ready,
    output wire [  9:0] rd_free_ctx,
    output reg          rel_retire_valid,
    output reg  [  5:0] rel_retire_stream,
    output reg  [ 15:0] rel_retire_slot,
    output wire [  1:0] seg_valid,
    input  wire [  1:0] seg_ready,
    output wire [185:0] seg_data,
    output wire         sym_valid,
    input  wire         sym_ready,
    output wire [112:0] sym_data,
    input  wire [  3:0] blk_release,         // block words each lane dropped this cycle
    output wire [  5:0] blk_seq,
    input  wire         dec_drop_valid,
    input  wire [  5:0] dec_drop_seq,
    input  wire [ 63:0] dec_drop_set,        // the same drop, one-hot by walk tag
    input  wire         dec_drop_park,
    input  wire         sym_start_valid,
    input  wire [  5:0] sym_start_seq,
    input  wire         park_free_valid,
    output wire         park_free_ready,
    input  wire [  9:0] park_free_ctx,
    output wire         walk_tag_valid,
    output wire [  5:0] walk_tag,
    output reg          load_missed,
    output wire         walk_missed
);

  // Shared constant files hold more than this module uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "cqf_defs.vh"
  `include "cqf_rel.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer SLOTS = REL_BANKS * REL_MATCH_N;
  localparam integer SLOT_W = REL_MATCH_IDX_W + 1;
  localparam integer REC_W = REL_TICKET_W + 32 + 1 + REL_JOB_W;  // {ticket, drop time, bank, job}

  genvar g;

  // LOADER
  localparam [2:0] LD_IDLE = 3'd0;
  localparam [2:0] LD_SEAL = 3'd2;
  localparam [2:0] LD_DESC = 3'd3;
  localparam [2:0] LD_HAND = 3'd4;

  reg [2:0] ld_state_q;
  reg [REL_JOB_W-1:0] ld_job_q;
  reg [REL_TICKET_W-1:0] ld_ticket_q;
  reg ld_bank_q;
  reg ld_skip_q;
  reg ld_banked_q;
  reg ld_again_q;  // a parked release, whose context is still sealed and held
  reg [REL_MATCH_IDX_W:0] ld_count_q;
  reg [REL_BANKS-1:0] bank_busy_q;
  wire bank_done;
  wire bank_done_id;
  wire bank_skip;
  wire bank_skip_id;

  wire [5:0] ld_stream = ld_job_q[REL_JOB_STREAM_LO+:6];
  wire [15:0] ld_abs = ld_job_q[REL_JOB_ABS_LO+:16];
  wire [31:0] ld_release = ld_job_q[REL_JOB_REL_LO+:32];

  // The decoder drops a symbol from this time on. It is formed here from registers,
  // because the walker takes it straight off the record queue. A segment decoded two
  // cycles after this time puts its first beat on the port past the window at best.
  wire [31:0] ld_len = rel_window(ld_stream[1:0]);
  wire [31:0] ld_late_at = rel_add_split(ld_release, ld_len - 32'd3, 1'b0);

  // A job whose window has already passed, or that a restart passed over, needs no
  // bank, so a backlog after a long beamformer stall is cleared while the banks are
  // still held.
  // The end of the window of a fresh job is summed into a register, because the job
  // RAM's read is too late to reach the ticket flags through an adder. The RAM's output
  // holds between pops, so the sum is valid from the second cycle of a job on, and the
  // loader never takes a job in the cycle of its read.
  wire [31:0] job_release = job_data[REL_JOB_REL_LO+:32];
  wire [31:0] fresh_release = job_fresh[REL_JOB_REL_LO+:32];
  wire [31:0] fresh_len = rel_window(job_fresh[REL_JOB_STREAM_LO+:2]);
  reg [31:0] fresh_end_q;

  always @(posedge clk) begin
    fresh_end_q <= rel_add_split(fresh_release, fresh_len, 1'b0);
  end

  wire fresh_overdue = !rel_diff_neg(fetch_now, fresh_end_q);  // now - release - len >= 0

  // A parked release is never dropped here, because its context is held. The walker or
  // the decoder drops it if its window has passed, and its walk then frees the context.
  wire fresh_hopeless = fresh_overdue || job_fresh[REL_JOB_SKIP] || job_void;
  wire job_hopeless = fresh_hopeless && !job_again;
  wire skip_free_ready;

  // SEAL ORDER
  // After a step, a symbol can reach the loader behind a seal with a later release. It
  // is a passed-over symbol, or a release of a stream enabled just after a step back of
  // 2^29 cycles or more, which comes behind the seals of the drop. Its seal carries the
  // later release instead, because the buffer returns seal credits in queue order, so
  // its credit leaves no later than it would anyway.
  // A symbol dropped at a step back of 2^29 cycles or more keeps the release that the
  // step gives it, 2^28 cycles or more behind the seals of the old timeline, and the
  // seals after it are ordered from there. A seal of an empty context has no credit,
  // so only a seal that finds a descriptor sets the release the next ones keep to.
  reg [31:0] seal_last_q;  // release of the last seal that found data
  reg [31:0] seal_taken_q;  // release of the seal whose descriptors are being read
  reg seal_seen_q;
  reg [31:0] ld_seal_release_q;
  reg ld_behind_q;  // the seal carries the release of the seal before it
  reg ld_held_q;  // a skipped symbol whose context a release still reads
  reg ld_void_q;  // dropped at a disable, so neither sealed, freed nor counted
  wire job_ctx_held;
  wire job_behind = seal_seen_q && rel_diff_neg(job_release, seal_last_q);
  wire job_far_behind = rel_sum3_neg(job_release, ~seal_last_q, REL_SEAL_BACK_CYC, 1'b1, 1'b0);

  // A parked release is walked again, not sealed, so it stays out of the seal order.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seal_seen_q <= 1'b0;
      seal_last_q <= 32'd0;
    end else if ((ld_state_q == LD_DESC) && rd_desc_valid && !rd_desc_empty && !ld_again_q) begin
      seal_seen_q <= 1'b1;
      seal_last_q <= seal_taken_q;
    end
  end

  always @(posedge clk) begin
    if (rd_seal_valid && rd_seal_ready && !ld_again_q) begin
      seal_taken_q <= rd_seal_release;
    end
  end

  // The job registers load in every idle cycle, so their enables wait for no
  // compare. The last seal cannot change before this job's own seal is taken.
  always @(posedge clk) begin
    if (ld_state_q == LD_IDLE) begin
      ld_seal_release_q <= job_release;
      ld_behind_q       <= job_behind && !job_far_behind && !job_again;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ld_held_q <= 1'b0;
      ld_void_q <= 1'b0;
    end else if (ld_state_q == LD_IDLE) begin
      ld_held_q <= (job_hopeless && job_ctx_held) || job_void;
      ld_void_q <= job_void;
    end
  end

  wire bank_free = !bank_busy_q[ld_bank_q] && (ticket_ready || job_again);
  wire ld_open = (ld_state_q == LD_IDLE) && !job_hold && !job_new;
  assign job_ready       = ld_open && (bank_free || job_hopeless);
  assign rd_seal_valid   = (ld_state_q == LD_SEAL) && !ld_held_q;
  assign rd_seal_again   = ld_again_q;
  assign rd_seal_ctx     = {ld_stream, ld_abs[3:0]};
  assign rd_seal_tag     = ld_abs;
  assign rd_seal_release = ld_behind_q ? seal_last_q : ld_seal_release_q;
  assign rd_desc_ready   = (ld_state_q == LD_DESC);

  wire desc_take = rd_desc_valid && rd_desc_ready;
  wire desc_end = desc_take && (rd_desc_last || rd_desc_empty);
  wire desc_store = desc_take && !rd_desc_empty && !ld_skip_q && !ld_count_q[REL_MATCH_IDX_W];
  wire [SLOT_W-1:0] desc_slot = {ld_bank_q, ld_count_q[REL_MATCH_IDX_W-1:0]};
  wire [8:0] desc_start = rd_desc_data[REL_RD_START_LO+:9];
  wire [8:0] desc_num = rd_desc_data[REL_RD_NUM_LO+:9];

  // TICKETS
  // A release takes a ticket with its bank and keeps it up to the port. The seal's
  // credit tag is stored under it when the descriptors end. A parked release brings
  // its own ticket, whose tag is already in.
  // The take is formed from the job RAM's side, because a parked release takes no
  // ticket, so the select of the parked record stays off the ticket flags.
  assign ticket_take = job_valid && !job_again && ld_open && bank_free && !fresh_hopeless;
  assign ticket_tag_valid = desc_end && !ld_skip_q && !ld_again_q;
  assign ticket_tag_id    = ld_ticket_q;

  wire rec_push;
  wire rec_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ld_state_q        <= LD_IDLE;
      ld_bank_q         <= 1'b0;
      ld_skip_q         <= 1'b0;
      ld_banked_q       <= 1'b0;
      ld_again_q        <= 1'b0;
      ld_count_q        <= {(REL_MATCH_IDX_W + 1) {1'b0}};
      bank_busy_q       <= {REL_BANKS{1'b0}};
      rel_retire_valid  <= 1'b0;
      rel_retire_stream <= 6'd0;
      rel_retire_slot   <= 16'd0;
      load_missed       <= 1'b0;
    end else begin
      rel_retire_valid <= 1'b0;
      load_missed      <= 1'b0;
      if (bank_done) begin
        bank_busy_q[bank_done_id] <= 1'b0;
      end
      if (bank_skip) begin
        bank_busy_q[bank_skip_id] <= 1'b0;
      end
      case (ld_state_q)
        LD_IDLE: begin
          ld_count_q <= {(REL_MATCH_IDX_W + 1) {1'b0}};
          if (job_valid && job_ready) begin
            if (!job_hopeless) begin
              bank_busy_q[ld_bank_q] <= 1'b1;
            end
            ld_banked_q <= !job_hopeless;
            ld_skip_q   <= job_hopeless;
            ld_again_q  <= job_again;
            ld_state_q  <= LD_SEAL;
          end
        end
        LD_SEAL: begin
          if (ld_held_q) begin
            ld_state_q <= LD_HAND;
          end else if (rd_seal_ready) begin
            // The slot's section row retires when its last symbol is sealed.
            if ((ld_job_q[REL_JOB_SYMBOL_LO+:4] == 4'd13) && !ld_again_q) begin
              rel_retire_valid  <= 1'b1;
              rel_retire_stream <= ld_stream;
              rel_retire_slot   <= ld_job_q[REL_JOB_SLOTABS_LO+:16];
            end
            ld_state_q <= LD_DESC;
          end
        end
        LD_DESC: begin
          if (desc_store) begin
            ld_count_q <= ld_count_q + 1'b1;
          end
          if (desc_end) begin
            ld_state_q <= LD_HAND;
          end
        end
        default: begin
          if (ld_skip_q) begin
            if (skip_free_ready || ld_held_q) begin
              load_missed <= !ld_job_q[REL_JOB_QUIET] && !ld_void_q;
              if (ld_banked_q) begin
                bank_busy_q[ld_bank_q] <= 1'b0;
              end
              ld_state_q <= LD_IDLE;
            end
          end else if (rec_ready) begin
            ld_bank_q  <= !ld_bank_q;
            ld_state_q <= LD_IDLE;
          end
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if (ld_state_q == LD_IDLE) begin
      ld_job_q    <= job_data;
      ld_ticket_q <= job_again ? job_ticket : ticket_id;
    end
  end

  assign rec_push = (ld_state_q == LD_HAND) && !ld_skip_q;
  wire skip_free_push = (ld_state_q == LD_HAND) && ld_skip_q && !ld_held_q;

  // MATCH ARRAY
  reg [8:0] cam_start_q[0:SLOTS-1];
  reg [REL_END_W-1:0] cam_end_q[0:SLOTS-1];
  reg [SLOTS-1:0] cam_valid_q;
  reg cam_clear_q;  // the bank just taken is cleared before its first write
  integer k;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cam_valid_q <= {SLOTS{1'b0}};
      cam_clear_q <= 1'b0;
    end else begin
      cam_clear_q <= job_valid && job_ready && !job_hopeless;
      if (cam_clear_q) begin
        for (k = 0; k < REL_MATCH_N; k = k + 1) begin
          cam_valid_q[{ld_bank_q, k[REL_MATCH_IDX_W-1:0]}] <= 1'b0;
        end
      end
      if (desc_store) begin
        cam_valid_q[desc_slot] <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (desc_store) begin
      cam_start_q[desc_slot] <= desc_start;
      cam_end_q[desc_slot]   <= {1'b0, desc_start} + {1'b0, desc_num};
    end
  end

  wire [REL_PAY_W-1:0] pay_wr_data = {
    rd_desc_data[REL_RD_BYTES_LO+:14],
    rd_desc_data[REL_RD_BLOCK_LO+:13],
    rd_desc_data[REL_RD_BEAM_LO+:15],
    rd_desc_data[REL_RD_REMASK_LO+:12],
    rd_desc_data[REL_RD_COMP_LO+:8],
    desc_num
  };
  wire [REL_PAY_W-1:0] pay_rd_data;
  wire walk_fire;
  reg [SLOT_W-1:0] walk_slot;

  cqf_ram_1r1w #(
      .DEPTH (SLOTS),
      .WIDTH (REL_PAY_W),
      .ADDR_W(SLOT_W)
  ) u_payload (
      .clk        (clk),
      .ram_wr_en  (desc_store),
      .ram_wr_addr(desc_slot),
      .ram_wr_data(pay_wr_data),
      .ram_rd_en  (walk_fire),
      .ram_rd_addr(walk_slot),
      .ram_rd_data(pay_rd_data)
  );

  // SYMBOL RECORDS, loader to walker
  // Two records, one per bank, stay where they are written. Each has its own late
  // compare, so no read multiplexer sits ahead of the compare.
  reg  [    REC_W-1:0] rec_mem_q                              [0:REL_BANKS-1];
  reg  [REL_BANKS-1:0] rec_late_each_q;
  reg                  rec_wr_q;
  reg                  rec_rd_q;
  reg  [          1:0] rec_count_q;
  wire                 rec_pop;
  wire                 rec_valid = (rec_count_q != 2'd0);
  wire [    REC_W-1:0] rec_data = rec_mem_q[rec_rd_q];
  wire                 rec_late_q = rec_late_each_q[rec_rd_q];
  wire                 rec_take = rec_push && rec_ready;
  assign rec_ready = (rec_count_q != 2'd2);
  integer r;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_wr_q        <= 1'b0;
      rec_rd_q        <= 1'b0;
      rec_count_q     <= 2'd0;
      rec_late_each_q <= {REL_BANKS{1'b0}};
    end else begin
      rec_wr_q    <= rec_wr_q ^ rec_take;
      rec_rd_q    <= rec_rd_q ^ rec_pop;
      rec_count_q <= rec_count_q + {1'b0, rec_take} - {1'b0, rec_pop};
      for (r = 0; r < REL_BANKS; r = r + 1) begin
        rec_late_each_q[r] <= !rel_sum3_neg(
            fetch_now,
            ~rec_mem_q[r][REL_JOB_REL_LO+:32],
            ~(rel_window(
                rec_mem_q[r][REL_JOB_STREAM_LO+:2]
            ) - 32'd1),
            1'b1,
            1'b1
        );
      end
    end
  end

  always @(posedge clk) begin
    if (rec_take) begin
      rec_mem_q[rec_wr_q] <= {ld_ticket_q, ld_late_at, ld_bank_q, ld_job_q};
    end
  end

  // WALKER
  // Each lane keeps its own walk, and the lanes take turns at the one walk stage.
  localparam integer SEG_DEPTH = 8;
  localparam integer REQ_DEPTH = 8;
  localparam integer COUNT_W = REL_SEQ_W - 1;

  wire [3:0] seg_count[0:REL_LANES-1];
  wire [3:0] req_count[0:REL_LANES-1];
  wire sym_in_ready;
  reg [REL_LANES-1:0] walking_q;
  reg [REL_LANES-1:0] walk_bank_q;
  reg [8:0] walk_p_q[0:REL_LANES-1];
  reg [8:0] walk_nprb_q[0:REL_LANES-1];
  reg [9:0] walk_ctx_q[0:REL_LANES-1];
  reg [COUNT_W-1:0] walk_count_q[0:REL_LANES-1];
  reg [31:0] walk_late_at_q[0:REL_LANES-1];  // local time from which the decoder drops the symbol
  reg [REL_LANES-1:0] walk_abort_q;
  reg start_lane_q;  // lane of the next walk
  reg fire_turn_q;  // lane that fires first when both can
  reg w1_valid_q;
  reg w1_lane_q;
  reg w1_hit_q;
  reg w1_last_q;
  reg [8:0] w1_p_q;
  reg [9:0] w1_ctx_q;
  reg [REL_SEQ_W-1:0] w1_seq_q;
  reg [31:0] w1_late_at_q;

  wire rec_bank = rec_data[REL_JOB_W];
  wire [31:0] rec_late_at = rec_data[REL_JOB_W+1+:32];
  wire [5:0] rec_stream = rec_data[REL_JOB_STREAM_LO+:6];
  wire [3:0] rec_ctx_sym = rec_data[REL_JOB_ABS_LO+:4];
  wire [REL_TICKET_W-1:0] rec_ticket = rec_data[REL_JOB_W+33+:REL_TICKET_W];
  wire [8:0] rec_nprb = cfg_stream_dl_nprb[rec_stream*CQF_NUM_PRB_W+:CQF_NUM_PRB_W];
  wire [REL_LANES-1:0] room;
  generate
    for (g = 0; g < REL_LANES; g = g + 1) begin : g_room
      assign room[g] = ({1'b0, seg_count[g]} + {4'd0, w1_valid_q && (w1_lane_q == g)} < SEG_DEPTH[4:0])
                    && ({1'b0, req_count[g]} + {4'd0, w1_valid_q && (w1_lane_q == g)} < REQ_DEPTH[4:0]);
    end
  endgenerate

  // A symbol still waiting for the walker when its window has passed is dropped here,
  // before any of its beats can hold up the port. It takes no lane, and its free
  // goes behind the reads of the lane the next walk takes.
  reg rec_seen_q;
  wire skip_pending = rec_valid && rec_seen_q && rec_late_q;
  wire skip_start = skip_pending && !w1_valid_q && room[start_lane_q];
  wire walk_start = !walking_q[start_lane_q] && rec_valid && rec_seen_q && !rec_late_q
                 && sym_in_ready;
  wire [REL_SEQ_W-1:0] start_seq = {walk_count_q[start_lane_q] + 1'b1, start_lane_q};
  assign walk_missed = skip_start;
  assign walk_tag_valid = walk_start;
  assign walk_tag = start_seq;
  assign rec_pop = skip_start || walk_start;
  assign ticket_skip_valid = skip_start;
  assign ticket_skip_id = rec_ticket;

  wire [REL_LANES-1:0] can_fire = walking_q & room & {REL_LANES{!skip_pending}};
  wire fire_lane = can_fire[fire_turn_q] ? fire_turn_q : !fire_turn_q;
  assign walk_fire = can_fire[fire_lane];

  // MATCH
  // Fragments are disjoint, so at most one entry hits and an OR tree selects it.
  // Each lane matches its own bank, and the stage picks the lane's result.
  // Every entry also compares its end with the lane's PRB count beside the
  // match, so the last fragment of a walk is known without adding or comparing
  // after the OR tree.
  reg     [      REL_LANES-1:0] hit_any;
  reg     [      REL_LANES-1:0] hit_last;
  reg     [      REL_END_W-1:0] hit_end  [0:REL_LANES-1];
  reg     [REL_MATCH_IDX_W-1:0] hit_idx  [0:REL_LANES-1];
  integer                       j;
  integer                       n;

  always @(*) begin
    for (n = 0; n < REL_LANES; n = n + 1) begin
      hit_any[n]  = 1'b0;
      hit_last[n] = 1'b0;
      hit_end[n]  = {REL_END_W{1'b0}};
      hit_idx[n]  = {REL_MATCH_IDX_W{1'b0}};
      for (j = 0; j < REL_MATCH_N; j = j + 1) begin
        if (cam_valid_q[{walk_bank_q[n], j[REL_MATCH_IDX_W-1:0]}]
            && (cam_start_q[{walk_bank_q[n], j[REL_MATCH_IDX_W-1:0]}] == walk_p_q[n])) begin
          hit_any[n] = 1'b1;
          hit_last[n] = hit_last[n]
              || (cam_end_q[{walk_bank_q[n], j[REL_MATCH_IDX_W-1:0]}] >= {1'b0, walk_nprb_q[n]});
          hit_end[n] = hit_end[n] | cam_end_q[{walk_bank_q[n], j[REL_MATCH_IDX_W-1:0]}];
          hit_idx[n] = hit_idx[n] | j[REL_MATCH_IDX_W-1:0];
        end
      end
    end
    walk_slot = {walk_bank_q[fire_lane], hit_idx[fire_lane]};
  end

  // A walk whose symbol the decoder has dropped ends at once, to free its bank.
  wire [REL_LANES-1:0] walk_hit = hit_any & ~walk_abort_q;
  wire [REL_END_W-1:0] walk_next[0:REL_LANES-1];
  wire [REL_LANES-1:0] walk_last;
  generate
    for (g = 0; g < REL_LANES; g = g + 1) begin : g_next
      assign walk_next[g] = walk_hit[g] ? hit_end[g] : {1'b0, walk_p_q[g]} + 1'b1;
      wire step_last = ({1'b0, walk_p_q[g]} + 1'b1) >= {1'b0, walk_nprb_q[g]};
      assign walk_last[g] = walk_abort_q[g] || (hit_any[g] ? hit_last[g] : step_last);
    end
  endgenerate

  assign bank_done    = walk_fire && walk_last[fire_lane];
  assign bank_done_id = walk_bank_q[fire_lane];
  assign bank_skip    = skip_start;
  assign bank_skip_id = rec_bank;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walking_q    <= {REL_LANES{1'b0}};
      walk_abort_q <= {REL_LANES{1'b0}};
      w1_valid_q   <= 1'b0;
      start_lane_q <= 1'b0;
      fire_turn_q  <= 1'b0;
      rec_seen_q   <= 1'b0;
      for (n = 0; n < REL_LANES; n = n + 1) begin
        walk_count_q[n] <= {COUNT_W{1'b0}};
      end
    end else begin
      for (n = 0; n < REL_LANES; n = n + 1) begin
        if ((walk_start && (start_lane_q == n[0])) || (bank_done && (fire_lane == n[0]))) begin
          walk_abort_q[n] <= 1'b0;
        end else if (walking_q[n] && dec_drop_valid
                     && (dec_drop_seq == {walk_count_q[n], n[0]})) begin
          walk_abort_q[n] <= 1'b1;
        end
        if (walk_start && (start_lane_q == n[0])) begin
          walking_q[n]    <= 1'b1;
          walk_count_q[n] <= walk_count_q[n] + 1'b1;
        end else if (bank_done && (fire_lane == n[0])) begin
          walking_q[n] <= 1'b0;
        end
      end
      if (walk_start) begin
        start_lane_q <= !start_lane_q;
      end
      if (walk_fire) begin
        fire_turn_q <= !fire_lane;
      end
      rec_seen_q <= rec_valid && !rec_pop;
      w1_valid_q <= walk_fire;
    end
  end

  always @(posedge clk) begin
    for (n = 0; n < REL_LANES; n = n + 1) begin
      if (walk_start && (start_lane_q == n[0])) begin
        walk_bank_q[n]    <= rec_bank;
        walk_p_q[n]       <= 9'd0;
        walk_nprb_q[n]    <= rec_nprb;
        walk_ctx_q[n]     <= {rec_stream, rec_ctx_sym};
        walk_late_at_q[n] <= rec_late_at;
      end else if (walk_fire && (fire_lane == n[0])) begin
        walk_p_q[n] <= walk_next[n][8:0];
      end
    end
    if (walk_fire) begin
      w1_lane_q    <= fire_lane;
      w1_hit_q     <= walk_hit[fire_lane];
      w1_last_q    <= walk_last[fire_lane];
      w1_p_q       <= walk_p_q[fire_lane];
      w1_ctx_q     <= walk_ctx_q[fire_lane];
      w1_seq_q     <= {walk_count_q[fire_lane], fire_lane};
      w1_late_at_q <= walk_late_at_q[fire_lane];
    end
  end

  // SEGMENTS AND BLOCK LISTS
  wire [13:0] pay_bytes = pay_rd_data[REL_PAY_BYTES_LO+:14];
  wire [REL_BLK_COUNT_W-1:0] pay_blocks = {1'b0, pay_bytes[13:6]} + {8'd0, |pay_bytes[5:0]};
  wire [REL_SEG_W-1:0] seg_in = {
    w1_late_at_q,
    w1_seq_q,
    w1_last_q,
    pay_rd_data[REL_PAY_BEAM_LO+:15],
    pay_rd_data[REL_PAY_REMASK_LO+:12],
    pay_rd_data[REL_PAY_COMP_LO+:8],
    w1_hit_q ? pay_rd_data[REL_PAY_NUM_LO+:9] : 9'd1,
    w1_p_q,
    !w1_hit_q
  };
  wire w1_req = w1_valid_q && (w1_hit_q || w1_last_q);
  wire [REL_REQ_W-1:0] req_in = skip_start
      ? {1'b1, {REL_SEQ_W{1'b0}}, rec_stream, rec_ctx_sym, 1'b1, {REL_BLK_COUNT_W{1'b0}}, 13'd0, 1'b0}
      : {1'b0, w1_seq_q, w1_ctx_q, w1_last_q, pay_blocks, pay_rd_data[REL_PAY_BLOCK_LO+:13], w1_hit_q};
  wire req_lane = skip_start ? start_lane_q : w1_lane_q;
  wire [REL_LANES-1:0] req_valid;
  wire [REL_LANES-1:0] req_pop;
  wire [REL_LANES*REL_REQ_W-1:0] req_data;

  generate
    for (g = 0; g < REL_LANES; g = g + 1) begin : g_lane
      /* verilator lint_off UNUSEDSIGNAL */
      wire seg_in_ready;  // room is checked before the walker fires
      wire req_in_ready;
      /* verilator lint_on UNUSEDSIGNAL */

      cqf_fifo #(
          .WIDTH (REL_SEG_W),
          .DEPTH (SEG_DEPTH),
          .ADDR_W(3)
      ) u_segments (
          .clk           (clk),
          .rst_n         (rst_n),
          .fifo_in_valid (w1_valid_q && (w1_lane_q == g)),
          .fifo_in_ready (seg_in_ready),
          .fifo_in_data  (seg_in),
          .fifo_out_valid(seg_valid[g]),
          .fifo_out_ready(seg_ready[g]),
          .fifo_out_data (seg_data[g*REL_SEG_W+:REL_SEG_W]),
          .fifo_count    (seg_count[g])
      );

      cqf_fifo #(
          .WIDTH (REL_REQ_W),
          .DEPTH (REQ_DEPTH),
          .ADDR_W(3)
      ) u_requests (
          .clk           (clk),
          .rst_n         (rst_n),
          .fifo_in_valid ((w1_req || skip_start) && (req_lane == g)),
          .fifo_in_ready (req_in_ready),
          .fifo_in_data  (req_in),
          .fifo_out_valid(req_valid[g]),
          .fifo_out_ready(req_pop[g]),
          .fifo_out_data (req_data[g*REL_REQ_W+:REL_REQ_W]),
          .fifo_count    (req_count[g])
      );
    end
  endgenerate

  /* verilator lint_off UNUSEDSIGNAL */
  wire [4:0] sym_count;  // walk_start waits for room
  /* verilator lint_on UNUSEDSIGNAL */
  wire queued_sym_valid;
  wire [REL_SYM_W-1:0] queued_sym;
  wire head_load;
  reg head_valid_q;
  reg [REL_SYM_W-1:0] head_sym_q;

  cqf_fifo #(
      .WIDTH (REL_SYM_W),
      .DEPTH (REL_SYM_DEPTH),
      .ADDR_W(4)
  ) u_symbols (
      .clk           (clk),
      .rst_n         (rst_n),
      .fifo_in_valid (walk_start),
      .fifo_in_ready (sym_in_ready),
      .fifo_in_data  ({rec_ticket, rec_nprb, start_seq, rec_data[REL_JOB_W-1:0]}),
      .fifo_out_valid(queued_sym_valid),
      .fifo_out_ready(head_load),
      .fifo_out_data (queued_sym),
      .fifo_count    (sym_count)
  );

  // The decoder forms its release flags straight from the head record, so the
  // head is taken out of the FIFO into a register of its own.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_valid_q <= 1'b0;
    end else if (head_load) begin
      head_valid_q <= queued_sym_valid;
    end
  end

  always @(posedge clk) begin
    if (head_load && queued_sym_valid) begin
      head_sym_q <= queued_sym;
    end
  end

  assign head_load = !head_valid_q || sym_ready;
  assign sym_valid = head_valid_q;
  assign sym_data  = head_sym_q;

  // BLOCK READS AND FREES
  cqf_rel_blocks u_blocks (
      .clk             (clk),
      .rst_n           (rst_n),
      .req_valid       (req_valid),
      .req_pop         (req_pop),
      .req_data        (req_data),
      .walk_tag_valid  (walk_tag_valid),
      .walk_tag        (walk_tag),
      .dec_drop_valid  (dec_drop_valid),
      .dec_drop_seq    (dec_drop_seq),
      .dec_drop_set    (dec_drop_set),
      .dec_drop_park   (dec_drop_park),
      .sym_start_valid (sym_start_valid),
      .sym_start_seq   (sym_start_seq),
      .blk_release     (blk_release),
      .rd_blk_req_valid(rd_blk_req_valid),
      .rd_blk_req_ready(rd_blk_req_ready),
      .rd_blk_req_addr (rd_blk_req_addr),
      .rd_blk_valid    (rd_blk_valid),
      .rd_blk_ready    (rd_blk_ready),
      .rd_blk_next     (rd_blk_next),
      .blk_seq         (blk_seq),
      .rd_free_valid   (rd_free_valid),
      .rd_free_ready   (rd_free_ready),
      .rd_free_ctx     (rd_free_ctx),
      .skip_free_push  (skip_free_push),
      .skip_free_ready (skip_free_ready),
      .skip_free_ctx   ({ld_stream, ld_abs[3:0]}),
      .park_free_valid (park_free_valid),
      .park_free_ready (park_free_ready),
      .park_free_ctx   (park_free_ctx),
      .read_open       (rd_seal_valid && rd_seal_ready && !ld_skip_q && !ld_again_q),
      .read_open_ctx   ({ld_stream, ld_abs[3:0]}),
      .read_probe_ctx  ({job_data[REL_JOB_STREAM_LO+:6], job_data[REL_JOB_ABS_LO+:4]}),
      .read_probe_held (job_ctx_held)
  );

endmodule
