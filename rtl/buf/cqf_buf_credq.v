// Queue of reservation credits in due order, held in a RAM with the head shown.
module cqf_buf_credq #(
    parameter integer DEPTH   = 2048,
    parameter integer ADDR_W  = 11,
    parameter integer WIDTH   = 52,
    parameter integer VOIDS   = 0,     // credits can be voided in place
    parameter integer KEEP_W  = 32,    // low field that a void leaves, the due time
    parameter integer LEFT_LO = 45     // a void leaves 1 in the field from this bit
) (
    input  wire                    clk,
    input  wire                    rst_n,
    input  wire                    credq_push,
    input  wire [       WIDTH-1:0] credq_push_data,
    output wire [      ADDR_W-1:0] credq_wr_addr,
    output wire                    credq_head_valid,
    output wire [       WIDTH-1:0] credq_head_data,
    input  wire                    credq_pop,
    output wire                    credq_empty,
    output wire [        ADDR_W:0] credq_count,
    // voids
    input  wire                    credq_void_start,
    input  wire [      ADDR_W-1:0] credq_void_slot,
    output wire                    credq_void_busy,
    output wire                    credq_void_done,
    output wire                    credq_void_hit,
    output wire [WIDTH-KEEP_W-1:0] credq_void_take,
    // adds to a queued credit
    input  wire                    credq_add_start,
    input  wire [      ADDR_W-1:0] credq_add_slot,
    input  wire [WIDTH-KEEP_W-1:0] credq_add_counts,
    output wire                    credq_add_done,
    output wire                    credq_add_hit
);

  reg [ADDR_W-1:0] wr_ptr_q;
  reg [ADDR_W-1:0] rd_ptr_q;
  reg [ADDR_W:0] stored_q;  // entries in the RAM not yet read
  reg fetch_q;  // a read is on its way to the head register
  reg head_valid_q;
  reg [WIDTH-1:0] head_q;
  wire [WIDTH-1:0] ram_rd_data;

  localparam [WIDTH-KEEP_W-1:0] LEFT = {{(WIDTH - KEEP_W - 1) {1'b0}}, 1'b1} << (LEFT_LO - KEEP_W);

  wire void_hold;  // the void owns the read port
  wire void_read;
  wire void_write;
  wire void_head;
  wire [ADDR_W-1:0] void_slot;
  wire [WIDTH-1:0] void_data;
  wire add_head;
  wire [WIDTH-KEEP_W-1:0] add_counts;

  // The head is a register loaded from the RAM a cycle after the read, so the bank
  // select of a macro RAM never reaches the due compares behind the head.
  wire fetch = (!head_valid_q || credq_pop) && !fetch_q && !void_hold &&
      (stored_q != {(ADDR_W + 1) {1'b0}});

  // The pop is late, so both counts are formed ahead and the fetch only picks one.
  wire [ADDR_W:0] stored_kept = stored_q + {{ADDR_W{1'b0}}, credq_push};
  wire [ADDR_W:0] stored_taken = stored_q - {{ADDR_W{1'b0}}, !credq_push};

  cqf_ram_1r1w #(
      .DEPTH (DEPTH),
      .WIDTH (WIDTH),
      .ADDR_W(ADDR_W)
  ) u_ram (
      .clk        (clk),
      .ram_wr_en  (credq_push || void_write),
      .ram_wr_addr(credq_push ? wr_ptr_q : void_slot),
      .ram_wr_data(credq_push ? credq_push_data : void_data),
      .ram_rd_en  (fetch || void_read),
      .ram_rd_addr(void_read ? void_slot : rd_ptr_q),
      .ram_rd_data(ram_rd_data)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q     <= {ADDR_W{1'b0}};
      rd_ptr_q     <= {ADDR_W{1'b0}};
      stored_q     <= {(ADDR_W + 1) {1'b0}};
      fetch_q      <= 1'b0;
      head_valid_q <= 1'b0;
    end else begin
      if (credq_push) begin
        wr_ptr_q <= wr_ptr_q + 1'b1;
      end
      if (fetch) begin
        rd_ptr_q <= rd_ptr_q + 1'b1;
      end
      stored_q <= fetch ? stored_taken : stored_kept;
      fetch_q  <= fetch;
      if (fetch_q) begin
        head_valid_q <= 1'b1;
      end else if (credq_pop) begin
        head_valid_q <= 1'b0;
      end
    end
  end

  // A void writes the head whether or not it is popped in the same cycle, which
  // keeps the pop off the register's enable. A popped head is never shown.
  always @(posedge clk) begin
    if (fetch_q) begin
      head_q <= ram_rd_data;
    end else if (add_head) begin
      head_q[WIDTH-1:KEEP_W] <= head_q[WIDTH-1:KEEP_W] + add_counts;
    end else if (void_head) begin
      head_q[WIDTH-1:KEEP_W] <= LEFT;
    end
  end

  assign credq_wr_addr    = wr_ptr_q;
  assign credq_head_valid = head_valid_q;
  assign credq_head_data  = head_q;
  assign credq_empty      = !head_valid_q && !fetch_q && (stored_q == {(ADDR_W + 1) {1'b0}});
  assign credq_count      = stored_q + {{ADDR_W{1'b0}}, head_valid_q || fetch_q};

  // VOIDS AND ADDS
  // A void reads its slot while fetches wait, then leaves the credit one descriptor and
  // nothing else where it is. The read, the place and the write are each a stage of their
  // own, and the fetch only sees the hold flop. The descriptor left keeps every queued
  // credit holding a reserved one, which is what bounds the queue to the descriptor pool.
  // An add takes the same steps and adds its counts to the credit where it is. A credit
  // in the head register is changed there, because the RAM copy of the head is not read
  // again. The two never start in the same cycle.
  generate
    if (VOIDS != 0) begin : g_void
      localparam [2:0] V_IDLE = 3'd0;
      localparam [2:0] V_READ = 3'd1;
      localparam [2:0] V_LOAD = 3'd2;
      localparam [2:0] V_APPLY = 3'd3;
      localparam [2:0] V_REPORT = 3'd4;

      reg [2:0] state_q;
      reg hold_q;
      reg add_q;  // the operation under way is an add
      reg [WIDTH-KEEP_W-1:0] counts_q;
      reg [ADDR_W-1:0] slot_q;
      reg in_ram_q;  // the credit is in the RAM, not yet fetched
      reg at_head_q;  // the credit is in the head register or on its way there
      reg [WIDTH-1:0] entry_q;
      reg head_live_q;
      reg head_popped_q;
      reg [WIDTH-KEEP_W-1:0] take_q;

      // No fetch runs from the read on, so the read pointer holds still.
      wire [ADDR_W-1:0] offset = slot_q - rd_ptr_q;
      wire written = (state_q == V_APPLY) && in_ram_q && !credq_push;
      wire applied = (state_q == V_APPLY) && (!in_ram_q || !credq_push);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          state_q <= V_IDLE;
          hold_q  <= 1'b0;
        end else begin
          case (state_q)
            V_IDLE: begin
              if (credq_void_start || credq_add_start) begin
                state_q <= V_READ;
                hold_q  <= 1'b1;
              end
            end
            V_READ:  state_q <= V_LOAD;
            V_LOAD:  state_q <= V_APPLY;
            V_APPLY: begin
              if (applied) begin
                state_q <= V_REPORT;
                hold_q  <= 1'b0;
              end
            end
            default: state_q <= V_IDLE;
          endcase
        end
      end

      always @(posedge clk) begin
        if (state_q == V_IDLE) begin
          slot_q   <= credq_add_start ? credq_add_slot : credq_void_slot;
          add_q    <= credq_add_start;
          counts_q <= credq_add_counts;
        end
        if (state_q == V_READ) begin
          in_ram_q  <= ({1'b0, offset} < stored_q);
          at_head_q <= (offset == {ADDR_W{1'b1}}) && (head_valid_q || fetch_q);
        end
        if (state_q == V_LOAD) begin
          entry_q <= ram_rd_data;
        end
        if (applied) begin
          head_live_q   <= head_valid_q;
          head_popped_q <= credq_pop;
          take_q        <= entry_q[WIDTH-1:KEEP_W] - LEFT;
        end
      end

      assign void_hold = hold_q;
      assign void_read = (state_q == V_READ);
      assign void_write = written;
      assign void_head = applied && at_head_q && !add_q;
      assign add_head = applied && at_head_q && add_q;
      assign add_counts = counts_q;
      assign void_slot = slot_q;
      assign void_data = add_q ? {entry_q[WIDTH-1:KEEP_W] + counts_q, entry_q[KEEP_W-1:0]} :
          {LEFT, entry_q[KEEP_W-1:0]};

      assign credq_void_busy = (state_q != V_IDLE);
      assign credq_void_done = (state_q == V_REPORT) && !add_q;
      assign credq_add_done = (state_q == V_REPORT) && add_q;
      assign credq_add_hit = credq_void_hit;
      assign credq_void_hit = in_ram_q || (at_head_q && head_live_q && !head_popped_q);
      assign credq_void_take = take_q;
    end else begin : g_no_void
      /* verilator lint_off UNUSEDSIGNAL */  // this queue takes no voids
      wire [ADDR_W:0] void_unused = {credq_void_start, credq_void_slot};
      wire [WIDTH-KEEP_W+ADDR_W:0] add_unused = {credq_add_start, credq_add_slot, credq_add_counts};
      /* verilator lint_on UNUSEDSIGNAL */
      assign void_hold       = 1'b0;
      assign void_read       = 1'b0;
      assign void_write      = 1'b0;
      assign void_head       = 1'b0;
      assign void_slot       = {ADDR_W{1'b0}};
      assign void_data       = {WIDTH{1'b0}};
      assign credq_void_busy = 1'b0;
      assign credq_void_done = 1'b0;
      assign credq_void_hit  = 1'b0;
      assign credq_void_take = {(WIDTH - KEEP_W) {1'b0}};
      assign add_head        = 1'b0;
      assign add_counts      = {(WIDTH - KEEP_W) {1'b0}};
      assign credq_add_done  = 1'b0;
      assign credq_add_hit   = 1'b0;
    end
  endgenerate

endmodule
