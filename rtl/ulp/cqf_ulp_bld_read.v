// Block reader of the packet builder: follows each section's blocks and frees finished jobs.
module cqf_ulp_bld_read (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         ring_valid,
    output wire         ring_ready,
    input  wire [ 87:0] ring_data,
    output wire         rd_blk_req_valid,
    input  wire         rd_blk_req_ready,
    output wire [ 12:0] rd_blk_req_addr,
    input  wire         rd_blk_valid,
    output wire         rd_blk_ready,
    input  wire [511:0] rd_blk_data,
    input  wire [ 12:0] rd_blk_next,
    output wire         rd_free_valid,
    input  wire         rd_free_ready,
    output wire [  9:0] rd_free_ctx,
    output wire         release_valid,
    output wire [  1:0] release_slot,
    output wire         sec_valid,
    input  wire         sec_ready,
    output wire [ 59:0] sec_data,
    output wire         word_valid,
    input  wire         word_ready,
    output wire [511:0] word_data,
    output wire [  2:0] word_count
);

  `include "cqf_defs.vh"
  `include "cqf_ul.vh"
  `include "cqf_ulp_bld.vh"

  localparam integer SLOTS = CQF_TX_INPROG;
  localparam integer WORD_DEPTH = 4;

  localparam [1:0] RD_IDLE = 2'd0;
  localparam [1:0] RD_READ = 2'd1;
  localparam [1:0] RD_WAIT = 2'd2;
  localparam [1:0] RD_DONE = 2'd3;

  reg [1:0] rd_state_q;
  reg [CQF_BLK_IDX_W-1:0] next_addr_q;  // block holding the run's next unread byte
  reg [CQF_BLK_IDX_W-1:0] last_addr_q;  // block read last
  reg [5:0] offset_q;  // byte after the section, in its block
  reg have_word_q;  // the block at offset_q was read already
  reg [8:0] words_left_q;
  reg run_end_q;
  reg keep_q;
  reg [ULP_BLD_SLOT_W-1:0] slot_q;
  reg [CQF_BLK_IDX_W-1:0] resume_q[0:SLOTS-1];  // where each slot's open fragment goes on

  wire sec_in_ready;
  wire free_in_ready;

  // RECORD FIELDS
  wire rec_free = ring_data[ULP_BLD_SR_FREE];
  wire rec_new_run = ring_data[ULP_BLD_SR_NEWRUN];
  wire rec_head = ring_data[ULP_BLD_SR_HEAD];
  wire [ULP_BLD_SLOT_W-1:0] rec_slot = ring_data[ULP_BLD_SR_SLOT_LO+:ULP_BLD_SLOT_W];
  wire [CQF_BLK_IDX_W-1:0] rec_block = ring_data[ULP_BLD_SR_BLOCK_LO+:CQF_BLK_IDX_W];
  wire [5:0] rec_off = ring_data[ULP_BLD_SR_OFF_LO+:6];
  wire [CQF_MTU_W-1:0] rec_bytes = ring_data[ULP_BLD_SR_BYTES_LO+:CQF_MTU_W];

  // WORDS OF A SECTION
  // A run that goes on from the previous section shares its current block,
  // which was read already when the section ended inside it.
  wire [5:0] start_off = rec_new_run ? rec_off : offset_q;
  wire start_have = !rec_new_run && have_word_q;
  wire [CQF_BLK_IDX_W-1:0] start_addr = !rec_new_run ? next_addr_q : rec_head ? rec_block : resume_q[rec_slot];
  wire [CQF_MTU_W:0] end_byte = {9'd0, start_off} + {1'b0, rec_bytes};
  wire [8:0] words_span = end_byte[CQF_MTU_W:6] + {8'd0, (end_byte[5:0] != 6'd0)};
  wire [8:0] words = words_span - {8'd0, start_have};

  wire take_free = (rd_state_q == RD_IDLE) && ring_valid && rec_free && free_in_ready;
  wire take_sec = (rd_state_q == RD_IDLE) && ring_valid && !rec_free && sec_in_ready;

  assign ring_ready = take_free || take_sec;
  assign release_valid = take_free;
  assign release_slot = rec_slot;

  // BLOCK READS
  // One block is in flight at a time because each link arrives with its block.
  // A request waits for room in the word queue, so a returned block is always taken.
  assign rd_blk_req_valid = (rd_state_q == RD_READ) && (word_count < WORD_DEPTH[2:0]);
  assign rd_blk_req_addr = next_addr_q;
  assign rd_blk_ready = (rd_state_q == RD_WAIT);
  wire blk_take = rd_blk_valid && rd_blk_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_state_q   <= RD_IDLE;
      next_addr_q  <= {CQF_BLK_IDX_W{1'b0}};
      last_addr_q  <= {CQF_BLK_IDX_W{1'b0}};
      offset_q     <= 6'd0;
      have_word_q  <= 1'b0;
      words_left_q <= 9'd0;
      run_end_q    <= 1'b0;
      keep_q       <= 1'b0;
      slot_q       <= {ULP_BLD_SLOT_W{1'b0}};
    end else begin
      case (rd_state_q)
        RD_IDLE: begin
          if (take_sec) begin
            next_addr_q  <= start_addr;
            offset_q     <= end_byte[5:0];
            words_left_q <= words;
            run_end_q    <= ring_data[ULP_BLD_SR_RUNEND];
            keep_q       <= ring_data[ULP_BLD_SR_KEEP];
            slot_q       <= rec_slot;
            rd_state_q   <= (words == 9'd0) ? RD_DONE : RD_READ;
          end
        end
        RD_READ: begin
          if (rd_blk_req_valid && rd_blk_req_ready) begin
            rd_state_q <= RD_WAIT;
          end
        end
        RD_WAIT: begin
          if (blk_take) begin
            last_addr_q  <= next_addr_q;
            next_addr_q  <= rd_blk_next;
            words_left_q <= words_left_q - 1'b1;
            rd_state_q   <= (words_left_q == 9'd1) ? RD_DONE : RD_READ;
          end
        end
        default: begin
          have_word_q <= !run_end_q && (offset_q != 6'd0);
          rd_state_q  <= RD_IDLE;
        end
      endcase
    end
  end

  // A fragment cut by the end of a packet resumes in the block of its next byte.
  always @(posedge clk) begin
    if ((rd_state_q == RD_DONE) && keep_q) begin
      resume_q[slot_q] <= (offset_q != 6'd0) ? last_addr_q : next_addr_q;
    end
  end

  // SECTIONS TO THE EMITTER
  /* verilator lint_off UNUSEDSIGNAL */
  wire [2:0] sec_count;
  wire [1:0] free_count;
  /* verilator lint_on UNUSEDSIGNAL */

  cqf_fifo #(
      .WIDTH (ULP_BLD_SR_W),
      .DEPTH (4),
      .ADDR_W(2)
  ) u_sections (
      .clk           (clk),
      .rst_n         (rst_n),
      .fifo_in_valid (take_sec),
      .fifo_in_ready (sec_in_ready),
      .fifo_in_data  (ring_data[ULP_BLD_SR_W-1:0]),
      .fifo_out_valid(sec_valid),
      .fifo_out_ready(sec_ready),
      .fifo_out_data (sec_data),
      .fifo_count    (sec_count)
  );

  // BLOCK WORDS TO THE EMITTER
  /* verilator lint_off UNUSEDSIGNAL */
  wire word_push_ready;  // room is checked before each request
  /* verilator lint_on UNUSEDSIGNAL */

  cqf_fifo #(
      .WIDTH (CQF_BLOCK_W),
      .DEPTH (WORD_DEPTH),
      .ADDR_W(2)
  ) u_words (
      .clk           (clk),
      .rst_n         (rst_n),
      .fifo_in_valid (blk_take),
      .fifo_in_ready (word_push_ready),
      .fifo_in_data  (rd_blk_data),
      .fifo_out_valid(word_valid),
      .fifo_out_ready(word_ready),
      .fifo_out_data (word_data),
      .fifo_count    (word_count)
  );

  // FREES
  cqf_fifo #(
      .WIDTH (CQF_CTX_W),
      .DEPTH (2),
      .ADDR_W(1)
  ) u_free (
      .clk           (clk),
      .rst_n         (rst_n),
      .fifo_in_valid (take_free),
      .fifo_in_ready (free_in_ready),
      .fifo_in_data  (ring_data[ULP_BLD_SR_CTX_LO+:CQF_CTX_W]),
      .fifo_out_valid(rd_free_valid),
      .fifo_out_ready(rd_free_ready),
      .fifo_out_data (rd_free_ctx),
      .fifo_count    (free_count)
  );

endmodule
