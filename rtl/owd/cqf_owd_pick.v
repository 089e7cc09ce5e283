// Picks the delay unit's next job in an idle cycle: a loss event, a launch, a start, a timestamp or a message.
module cqf_owd_pick (
    input  wire       clk,
    input  wire       rst_n,
    input  wire       pick_idle,
    // parsed messages
    input  wire       rec_valid,
    input  wire       rec_drop,
    input  wire [7:0] rec_action,
    input  wire       rec_lost,
    // queues
    input  wire       start_valid,
    input  wire       start_two,
    input  wire [3:0] start_count,
    input  wire       starts_full,
    input  wire       remote_push,
    input  wire       ts_valid,
    input  wire       ts_launch,
    input  wire       ts_lost,
    input  wire       head_req,
    input  wire       head_two,
    input  wire       out_room,
    input  wire       lout_room,
    input  wire       ev_room,
    // builder and launch schedule
    input  wire       frame_busy,
    input  wire       launch_idle,
    input  wire       launch_pending,
    input  wire       launch_req_valid,
    input  wire       launch_drop_valid,
    // one-hot pick
    output wire       pick_lost,
    output wire [7:0] pick_lost_inc,
    output wire       pick_launch_drop,
    output wire       pick_launch,
    output wire       pick_start,
    output wire       pick_ts,
    output wire       pick_rec,
    // message kind and its start place
    output wire       pick_rec_request,
    output wire       pick_rec_remote,
    output wire       pick_remote_room,
    output reg        pick_remote_held
);

  // Shared constant files hold more than this module uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "cqf_defs.vh"
  `include "cqf_owd.vh"
  /* verilator lint_on UNUSEDPARAM */

  // JOB CONDITIONS
  wire answer_room = !frame_busy && out_room;

  // No answer build starts while a one-step Request is prepared, so the
  // builder is free for it before its hold begins.
  wire build_room = answer_room && !launch_pending;

  wire ts_answer = !ts_launch && head_req && head_two && !ts_lost;  // a Follow_Up follows
  wire rec_request = !rec_drop && ((rec_action == CQF_DM_REQ) || (rec_action == CQF_DM_REQ_FUP));
  wire rec_remote = !rec_drop && ((rec_action == CQF_DM_REMOTE) || (rec_action == CQF_DM_REMOTE_FUP));
  wire rec_take = rec_valid && ev_room && (!rec_request || build_room);
  wire launch_take = launch_req_valid && answer_room && lout_room;
  wire launch_drop = launch_drop_valid && ev_room;

  // MESSAGE AND START ORDER
  // A waiting message goes ahead of starts that joined the queue after it
  // took the waiting place, unless it is a Request waiting for room. A
  // Remote Request takes its place in the start queue on arrival.
  localparam [CQF_DM_START_ADDR_W:0] NoStart = {(CQF_DM_START_ADDR_W + 1) {1'b0}};

  reg rec_placed_q;
  reg [CQF_DM_START_ADDR_W:0] rec_ahead_q;  // starts queued before the waiting message
  wire rec_new = rec_valid && !rec_placed_q;
  wire [CQF_DM_START_ADDR_W:0] rec_ahead = rec_new ? start_count : rec_ahead_q;
  wire rec_first = rec_valid && (rec_ahead == NoStart) && !(rec_request && !build_room);
  wire remote_room = rec_new ? !starts_full : pick_remote_held;

  // A one-step Remote Request goes ahead of timestamps and starts, so its
  // own start is taken early enough to announce the hold in time.
  wire rec_urgent = rec_take && !rec_drop && (rec_action == CQF_DM_REMOTE);
  wire ts_take = ts_valid && ev_room && !rec_urgent && (!ts_answer || (!frame_busy && !launch_pending));
  wire start_take = start_valid && ev_room && !rec_first && !rec_urgent &&
      (start_two ? build_room : launch_idle);

  // MESSAGES LOST WHILE BUSY
  // Drops are summed here and leave as one event in an idle cycle, ahead of
  // any job, because the parser cannot wait for room in the event queue.
  // The count is lost_q less the last drain plus the last drop, so the
  // drain decision and rec_lost, which both depend on this cycle's pick,
  // only enter registers and never an adder. lost_any_q tells a nonzero
  // count without the sum.
  reg  [15:0] lost_q;
  reg  [ 7:0] lost_take_q;  // drained in the last cycle
  reg         lost_new_q;  // dropped in the last cycle
  reg         lost_any_q;
  wire [15:0] lost_count = lost_q - {8'd0, lost_take_q} + {15'd0, lost_new_q};
  wire        lost_ready = ev_room && lost_any_q;
  wire        lost_drain = pick_idle && lost_ready;
  wire        lost_high = (lost_count[15:8] != 8'd0);
  wire [ 7:0] lost_inc = lost_high ? 8'hFF : lost_count[7:0];

  // A drop that meets a full count is not kept. A drain takes the whole
  // count unless it is above 255.
  wire        lost_kept = rec_lost && (lost_drain || (lost_count != 16'hFFFF));
  wire        lost_left = lost_drain ? lost_high : (lost_count != 16'd0);

  // PRIORITY
  // The idle state enters each pick last, so its decode stays off the
  // priority chain.
  wire free_drop = !lost_ready;
  wire free_launch = free_drop && !launch_drop;
  wire free_start = free_launch && !launch_take;
  wire free_ts = free_start && !start_take;
  wire free_rec = free_ts && !ts_take;

  assign pick_lost        = lost_drain;
  assign pick_lost_inc    = lost_inc;
  assign pick_launch_drop = pick_idle && free_drop && launch_drop;
  assign pick_launch      = pick_idle && free_launch && launch_take;
  assign pick_start       = pick_idle && free_start && start_take;
  assign pick_ts          = pick_idle && free_ts && ts_take;
  assign pick_rec         = pick_idle && free_rec && rec_take;
  assign pick_rec_request = rec_request;
  assign pick_rec_remote  = rec_remote;
  assign pick_remote_room = remote_room;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_placed_q     <= 1'b0;
      rec_ahead_q      <= NoStart;
      pick_remote_held <= 1'b0;
      lost_q           <= 16'd0;
      lost_take_q      <= 8'd0;
      lost_new_q       <= 1'b0;
      lost_any_q       <= 1'b0;
    end else begin
      rec_placed_q <= rec_valid && !pick_rec;
      rec_ahead_q <= rec_ahead - {{CQF_DM_START_ADDR_W{1'b0}}, pick_start && (rec_ahead != NoStart)};
      if (rec_new && rec_remote && !starts_full) begin
        pick_remote_held <= 1'b1;
      end
      if (remote_push || (pick_rec && !remote_room)) begin
        pick_remote_held <= 1'b0;
      end
      lost_q <= lost_count;
      lost_take_q <= lost_drain ? lost_inc : 8'd0;
      lost_new_q <= lost_kept;
      lost_any_q <= lost_left || rec_lost;
    end
  end

endmodule
