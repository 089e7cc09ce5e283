// Byte window that presents message bytes from any offset of its head.
module cqf_upl_window (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        window_in_valid,
    output wire        window_in_ready,
    input  wire [63:0] window_in_data,
    input  wire [ 7:0] window_in_keep,
    input  wire        window_in_last,
    input  wire        window_in_ok,
    input  wire [ 5:0] window_take,      // at most window_count
    input  wire        window_done,      // only with the message used up
    input  wire [ 4:0] window_offset,    // first byte shown, counted from the head
    output wire [63:0] window_head,
    output wire [ 5:0] window_count,
    output wire        window_ended,     // the last beat is in
    output wire        window_ok
);

  // Shared constant files hold more than this module uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "cqf_upl.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer POS_W = 5;  // byte position in the ring

  // The bytes sit in a ring, so a take only moves the head position and the late take
  // never selects a byte.
  reg     [      7:0] bytes_q                                   [0:UPL_WIN_BYTES-1];
  reg     [POS_W-1:0] head_q;
  reg     [POS_W-1:0] tail_q;  // head plus count
  reg     [      5:0] count_q;
  reg                 ended_q;
  reg                 ok_q;

  reg     [      3:0] in_count;
  integer             i;

  wire    [      5:0] remain = count_q - window_take;
  wire                push = window_in_valid && window_in_ready;

  // The next message's first beat may come in the cycle the last one is done with.
  assign window_in_ready = (!ended_q || window_done) && (remain <= UPL_WIN_ROOM);
  assign window_count    = count_q;
  assign window_ended    = ended_q;
  assign window_ok       = ok_q;

  // BYTES IN THE BEAT
  always @(*) begin
    in_count = 4'd0;
    for (i = 0; i < UPL_BEAT_BYTES; i = i + 1) begin
      in_count = in_count + {3'd0, window_in_keep[i]};
    end
  end

  // HEAD
  wire [POS_W-1:0] first = head_q + window_offset;

  genvar g;
  generate
    for (g = 0; g < UPL_BEAT_BYTES; g = g + 1) begin : g_head
      localparam [POS_W-1:0] OFFSET = g;
      wire [POS_W-1:0] position = first + OFFSET;
      assign window_head[63-8*g-:8] = bytes_q[position];
    end
  endgenerate

  // BEAT WRITE
  // A beat is written whole at the tail. Its bytes past the keep land in free room,
  // because a beat is only taken with at most 24 bytes left after the take.
  always @(posedge clk) begin
    if (push) begin
      for (i = 0; i < UPL_BEAT_BYTES; i = i + 1) begin
        bytes_q[tail_q+i[POS_W-1:0]] <= window_in_data[63-8*i-:8];
      end
    end
  end

  // POSITIONS, COUNT AND MESSAGE END
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q  <= {POS_W{1'b0}};
      tail_q  <= {POS_W{1'b0}};
      count_q <= 6'd0;
      ended_q <= 1'b0;
      ok_q    <= 1'b0;
    end else begin
      head_q  <= head_q + window_take[POS_W-1:0];
      tail_q  <= tail_q + (push ? {1'b0, in_count} : {POS_W{1'b0}});
      count_q <= remain + (push ? {2'd0, in_count} : 6'd0);
      if (push && window_in_last) begin
        ended_q <= 1'b1;
        ok_q    <= window_in_ok;
      end else if (window_done) begin
        ended_q <= 1'b0;
      end
    end
  end

endmodule
