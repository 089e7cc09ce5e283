// Buffer command intake: one request a cycle in priority order, queued for the context engine.
module cqf_buf_cmd (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        cmd_accept,       // context records cleared
    input  wire        cmd_end_allowed,  // every open answered and every fragment's data in
    input  wire        rd_seal_valid,
    output wire        rd_seal_ready,
    input  wire [ 9:0] rd_seal_ctx,
    input  wire [15:0] rd_seal_tag,
    input  wire [31:0] rd_seal_release,
    input  wire        rd_seal_again,    // walk a sealed context again, change nothing
    input  wire        rd_free_valid,
    output wire        rd_free_ready,
    input  wire [ 9:0] rd_free_ctx,
    input  wire        wr_end_valid,
    output wire        wr_end_ready,
    input  wire        wr_end_commit,
    input  wire [31:0] wr_end_due,
    input  wire [ 9:0] wr_end_ctx,       // context of the waiting fragments
    input  wire        wr_open_valid,
    output wire        wr_open_ready,
    input  wire [ 9:0] wr_open_ctx,
    input  wire [15:0] wr_open_tag,
    input  wire [52:0] wr_open_desc,
    input  wire [13:0] wr_open_bytes,
    input  wire [31:0] wr_open_sof,
    input  wire [31:0] wr_open_release,
    input  wire        fl_req_valid,
    output wire        fl_req_ready,
    input  wire [ 9:0] fl_req_ctx,
    output wire        take_open,
    output wire        cmd_valid,
    input  wire        cmd_pop,
    output wire [ 1:0] cmd_kind,
    output wire [ 9:0] cmd_ctx,
    output wire [15:0] cmd_tag,
    output wire [31:0] cmd_time,
    output wire [31:0] cmd_release,
    output wire [13:0] cmd_bytes,
    output wire [52:0] cmd_desc,
    output wire        cmd_commit
);

  // Shared constant files hold more than this module uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "cqf_defs.vh"
  `include "cqf_buf.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer CTX_W = CQF_CTX_W;

  // PRIORITY
  // One request is taken per cycle, seal before free before end before open before a
  // flush pass operation, and the engine applies them in that order. An end is taken
  // only when every fragment before it has all its data, so it can never hold up a
  // seal or free queued behind it.
  wire                 cmdq_in_ready;
  wire                 cmdq_out_valid;
  wire                 cmdq_out_ready;
  wire [BUF_CMD_W-1:0] cmdq_out_data;
  wire [BUF_CMD_W-1:0] cmd_data;
  /* verilator lint_off UNUSEDSIGNAL */  // occupancy is not needed, the queue stalls the intake
  wire [BUF_CMDQ_AW:0] cmdq_count;
  /* verilator lint_on UNUSEDSIGNAL */

  wire                 accept_base = cmd_accept && cmdq_in_ready;
  assign rd_seal_ready = accept_base;
  assign rd_free_ready = accept_base && !rd_seal_valid;
  assign wr_end_ready  = accept_base && !rd_seal_valid && !rd_free_valid && cmd_end_allowed;
  assign wr_open_ready = accept_base && !rd_seal_valid && !rd_free_valid && !wr_end_valid;

  wire take_seal = rd_seal_valid && rd_seal_ready;
  wire take_free = rd_free_valid && rd_free_ready;
  wire take_end = wr_end_valid && wr_end_ready;
  assign take_open = wr_open_valid && wr_open_ready;
  assign fl_req_ready = accept_base && !rd_seal_valid && !rd_free_valid && !take_end && !take_open;
  wire take_flush = fl_req_valid && fl_req_ready;

  reg [BUF_CMD_W-1:0] cmd_in;
  always @(*) begin
    cmd_in = {BUF_CMD_W{1'b0}};
    if (take_seal) begin
      cmd_in[BUF_CM_KIND_LO+:2] = BUF_CMD_SEAL;
      cmd_in[BUF_CM_COMMIT] = rd_seal_again;
      cmd_in[BUF_CM_CTX_LO+:CTX_W] = rd_seal_ctx;
      cmd_in[BUF_CM_TAG_LO+:BUF_TAG_W] = rd_seal_tag;
      cmd_in[BUF_CM_TIME_LO+:32] = rd_seal_release;
    end else if (take_free) begin
      cmd_in[BUF_CM_KIND_LO+:2] = BUF_CMD_FREE;
      cmd_in[BUF_CM_CTX_LO+:CTX_W] = rd_free_ctx;
    end else if (take_flush) begin
      cmd_in[BUF_CM_KIND_LO+:2] = BUF_CMD_FREE;
      cmd_in[BUF_CM_COMMIT] = 1'b1;
      cmd_in[BUF_CM_CTX_LO+:CTX_W] = fl_req_ctx;
    end else if (take_end) begin
      cmd_in[BUF_CM_KIND_LO+:2] = BUF_CMD_END;
      cmd_in[BUF_CM_COMMIT] = wr_end_commit;
      cmd_in[BUF_CM_CTX_LO+:CTX_W] = wr_end_ctx;
      cmd_in[BUF_CM_TIME_LO+:32] = wr_end_due;
    end else begin
      cmd_in[BUF_CM_KIND_LO+:2] = BUF_CMD_OPEN;
      cmd_in[BUF_CM_CTX_LO+:CTX_W] = wr_open_ctx;
      cmd_in[BUF_CM_TAG_LO+:BUF_TAG_W] = wr_open_tag;
      cmd_in[BUF_CM_TIME_LO+:32] = wr_open_sof;
      cmd_in[BUF_CM_REL_LO+:32] = wr_open_release;
      cmd_in[BUF_CM_BYTES_LO+:BUF_BYTES_W] = wr_open_bytes;
      cmd_in[BUF_CM_DESC_LO+:BUF_FDESC_W] = wr_open_desc;
    end
  end

  cqf_fifo #(
      .WIDTH (BUF_CMD_W),
      .DEPTH (BUF_CMDQ_DEPTH),
      .ADDR_W(BUF_CMDQ_AW)
  ) u_cmdq (
      .clk           (clk),
      .rst_n         (rst_n),
      .fifo_in_valid (take_seal || take_free || take_flush || take_end || take_open),
      .fifo_in_ready (cmdq_in_ready),
      .fifo_in_data  (cmd_in),
      .fifo_out_valid(cmdq_out_valid),
      .fifo_out_ready(cmdq_out_ready),
      .fifo_out_data (cmdq_out_data),
      .fifo_count    (cmdq_count)
  );

  // The head command is held in a skid register, so the engine decodes it from flops
  // and not through the queue's read mux.
  cqf_skid #(
      .WIDTH(BUF_CMD_W)
  ) u_cmd_skid (
      .clk           (clk),
      .rst_n         (rst_n),
      .skid_in_valid (cmdq_out_valid),
      .skid_in_ready (cmdq_out_ready),
      .skid_in_data  (cmdq_out_data),
      .skid_out_valid(cmd_valid),
      .skid_out_ready(cmd_pop),
      .skid_out_data (cmd_data)
  );

  // COMMAND FIELDS
  assign cmd_kind    = cmd_data[BUF_CM_KIND_LO+:2];
  assign cmd_ctx     = cmd_data[BUF_CM_CTX_LO+:CTX_W];
  assign cmd_tag     = cmd_data[BUF_CM_TAG_LO+:BUF_TAG_W];
  assign cmd_time    = cmd_data[BUF_CM_TIME_LO+:32];
  assign cmd_release = cmd_data[BUF_CM_REL_LO+:32];
  assign cmd_bytes   = cmd_data[BUF_CM_BYTES_LO+:BUF_BYTES_W];
  assign cmd_desc    = cmd_data[BUF_CM_DESC_LO+:BUF_FDESC_W];
  assign cmd_commit  = cmd_data[BUF_CM_COMMIT];

endmodule

