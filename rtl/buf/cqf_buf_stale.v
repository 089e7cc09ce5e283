// Drops of downlink contexts held for a symbol past its release, judged at an open or by a sweep.
module cqf_buf_stale #(
    parameter integer ENTRY_W = 210
) (
    input wire clk,
    input wire rst_n,
    input wire [31:0] time_next_lo,
    // record read in stage 1
    input wire stl_conflict,  // an open found its context open for another symbol
    input wire [ENTRY_W-1:0] stl_open_entry,  // that open, marked as judged
    input wire [ENTRY_W-1:0] stl_behind_entry,  // the command issued behind it
    input wire [31:0] stl_arrival,
    input wire [9:0] stl_ctx,
    input wire [31:0] stl_cx_release,
    input wire [10:0] stl_cx_gen,
    input wire stl_cx_held,  // open, and its stream enabled
    // engine issue
    input wire stl_go_cmd,
    input wire stl_go_drop,
    input wire stl_go_sweep,
    input wire stl_swept,  // a sweep read is in stage 1
    input wire stl_swept_id,
    // to stage 0
    output wire stl_replaying,
    output wire stl_hold,
    output wire [ENTRY_W-1:0] stl_entry,
    output reg stl_drop,
    output reg [9:0] stl_drop_ctx,
    output reg [10:0] stl_drop_gen,
    output reg [31:0] stl_drop_release,
    output reg stl_sweep_force,
    output reg stl_sweep_id,
    output reg [9:0] stl_sweep_ctx
);

  // Shared constant files hold more than this module uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "cqf_defs.vh"
  `include "cqf_buf.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer CTX_W = CQF_CTX_W;

  // REPLAY STATES
  localparam [2:0] RP_IDLE = 3'd0;
  localparam [2:0] RP_JUDGE = 3'd1;
  localparam [2:0] RP_DECIDE = 3'd2;
  localparam [2:0] RP_DROP = 3'd3;
  localparam [2:0] RP_REPLAY = 3'd4;

  reg [        2:0] rp_state_q;
  reg [ENTRY_W-1:0] rp0_q;
  reg               rp1_valid_q;
  reg [ENTRY_W-1:0] rp1_q;

  reg               rp_second_q;  // the command behind the open is replayed

  assign stl_replaying = (rp_state_q == RP_REPLAY);
  assign stl_hold      = (rp_state_q != RP_IDLE);
  assign stl_entry     = rp_second_q ? rp1_q : rp0_q;

  // JUDGED OPENS
  // The symbol held is judged a cycle after the open that met it, because the record
  // arrives in stage 1 and the 32-bit compare needs a stage of its own. The open is then
  // replayed, after the drop if the symbol is stale, and the command behind it follows.
  reg  [         31:0] judge_arrival_q;
  reg  [         31:0] judge_release_q;
  reg  [    CTX_W-1:0] judge_ctx_q;
  reg  [BUF_GEN_W-1:0] judge_gen_q;
  reg                  judge_stale_q;
  /* verilator lint_off UNUSEDSIGNAL */  // only the sign of the modular difference is used
  wire [         31:0] judge_age = judge_arrival_q - judge_release_q;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                 rp_take = stl_replaying && stl_go_cmd;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rp_state_q    <= RP_IDLE;
      rp1_valid_q   <= 1'b0;
      rp_second_q   <= 1'b0;
      judge_stale_q <= 1'b0;
    end else begin
      judge_stale_q <= !judge_age[31];
      if (rp_state_q == RP_IDLE) begin
        rp_second_q <= 1'b0;
      end else if (rp_take) begin
        rp_second_q <= 1'b1;
      end
      if (stl_conflict) begin
        rp_state_q  <= RP_JUDGE;
        rp1_valid_q <= stl_go_cmd;
      end else begin
        case (rp_state_q)
          RP_JUDGE: begin
            rp_state_q <= RP_DECIDE;
          end
          RP_DECIDE: begin
            if (!judge_stale_q) begin
              rp_state_q <= RP_REPLAY;
            end else if (!stl_drop) begin
              rp_state_q <= RP_DROP;
            end
          end
          RP_DROP: begin
            if (stl_go_drop) begin
              rp_state_q <= RP_REPLAY;
            end
          end
          RP_REPLAY: begin
            if (stl_go_cmd) begin
              rp1_valid_q <= 1'b0;
              if (!rp1_valid_q) begin
                rp_state_q <= RP_IDLE;
              end
            end
          end
          default: begin
            rp_state_q <= RP_IDLE;
          end
        endcase
      end
    end
  end

  // A conflict is found only while the state is idle, so the records are taken in every
  // idle cycle and the conflict itself stays off their enables. The replay then moves on
  // to the second record by a flag, and no record is copied behind the issue.
  always @(posedge clk) begin
    if (rp_state_q == RP_IDLE) begin
      rp0_q           <= stl_open_entry;
      rp1_q           <= stl_behind_entry;
      judge_arrival_q <= stl_arrival;
      judge_release_q <= stl_cx_release;
      judge_ctx_q     <= stl_ctx;
      judge_gen_q     <= stl_cx_gen;
    end
  end

  // SWEEP
  // Every context of the 48 stream codes in use is read in turn. An open context of an
  // enabled stream whose release cycle is BUF_STALE_CYC or more behind local time is
  // dropped. A stale context found while a drop waits sends the sweep back to it, and
  // the reads already issued behind it are cancelled by the changed id.
  localparam integer SWEEP_WAIT_MAX = BUF_SWEEP_SHARE - 2;
  localparam [5:0] LAST_CODE_CTX = 6'b10_1111;  // numerology 2, symbol 15

  reg [1:0] sweep_wait_q;
  reg [31:0] stale_time_q;  // local time less BUF_STALE_CYC
  reg sw2_q;
  reg sw2_id_q;
  reg sw2_held_q;
  reg [CTX_W-1:0] sw2_ctx_q;
  reg [BUF_GEN_W-1:0] sw2_gen_q;
  reg [31:0] sw2_release_q;
  /* verilator lint_off UNUSEDSIGNAL */  // only the sign of the modular difference is used
  wire [31:0] sw2_age = stale_time_q - sw2_release_q;
  /* verilator lint_on UNUSEDSIGNAL */
  wire sweep_hit = sw2_q && (sw2_id_q == stl_sweep_id) && sw2_held_q && !sw2_age[31];
  wire judge_claim = (rp_state_q == RP_DECIDE) && judge_stale_q && !stl_drop;
  wire sweep_claim = sweep_hit && !stl_drop && !judge_claim;
  wire [CTX_W-1:0] sweep_next = (stl_sweep_ctx[5:0] == LAST_CODE_CTX) ?
      {stl_sweep_ctx[CTX_W-1:6] + 1'b1, 6'd0} : stl_sweep_ctx + 1'b1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stl_sweep_ctx   <= {CTX_W{1'b0}};
      stl_sweep_id    <= 1'b0;
      stl_sweep_force <= 1'b0;
      sweep_wait_q    <= 2'd0;
      sw2_q           <= 1'b0;
      stl_drop        <= 1'b0;
      stale_time_q    <= 32'd0;
    end else begin
      stale_time_q <= time_next_lo - BUF_STALE_CYC;
      sw2_q        <= stl_swept;
      if (sweep_hit && !sweep_claim) begin
        stl_sweep_ctx <= sw2_ctx_q;
        stl_sweep_id  <= !stl_sweep_id;
      end else if (stl_go_sweep) begin
        stl_sweep_ctx <= sweep_next;
      end
      if (stl_go_sweep) begin
        sweep_wait_q    <= 2'd0;
        stl_sweep_force <= 1'b0;
      end else if (!stl_sweep_force) begin
        sweep_wait_q    <= sweep_wait_q + 1'b1;
        stl_sweep_force <= (sweep_wait_q == SWEEP_WAIT_MAX[1:0]);
      end
      if (stl_go_drop) begin
        stl_drop <= 1'b0;
      end else if (judge_claim || sweep_claim) begin
        stl_drop <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    sw2_id_q      <= stl_swept_id;
    sw2_ctx_q     <= stl_ctx;
    sw2_held_q    <= stl_cx_held;
    sw2_gen_q     <= stl_cx_gen;
    sw2_release_q <= stl_cx_release;
    if (judge_claim) begin
      stl_drop_ctx     <= judge_ctx_q;
      stl_drop_gen     <= judge_gen_q;
      stl_drop_release <= judge_release_q;
    end else if (sweep_claim) begin
      stl_drop_ctx     <= sw2_ctx_q;
      stl_drop_gen     <= sw2_gen_q;
      stl_drop_release <= sw2_release_q;
    end
  end

endmodule
