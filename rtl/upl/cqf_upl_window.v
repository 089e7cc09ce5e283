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
    input  wire        window_room,      // the take leaves at most UPL_WIN_ROOM bytes
    input  wire        window_done,      // only with the message used up
    input  wire [63:0] window_first,     // ring position of the first byte shown, one-hot
    output wire [ 5:0] window_position,  // ring position of the head
    output wire [63:0] window_head,
    output wire [ 5:0] window_count,
    output wire        window_ended,     // the last beat is in
    output wire        window_ok
);

  // Shared constant files hold more than this module uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "cqf_upl.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer POS_W = 6;  // byte position in the ring

  // The bytes sit in a ring, so a take only moves the head position and the late take
  // never selects a byte. The ring holds twice the window, so a beat can be written at the
  // tail before the take has decided whether it is pushed.
  reg     [      7:0] bytes_q                                   [0:UPL_RING_BYTES-1];
  reg     [POS_W-1:0] head_q;
  reg     [POS_W-1:0] tail_q;  // head plus count
  reg     [      5:0] count_q;
  reg                 ended_q;
  reg                 ok_q;

  reg     [      3:0] in_count;
  integer             i;

  wire    [      5:0] remain = count_q - window_take;
  wire                push = window_in_valid && window_in_ready;

  // The next message's first beat may come in the cycle the last one is done with. The
  // client works out the room from its own state, because the take is decided late.
  assign window_in_ready = (!ended_q || window_done) && window_room;
  assign window_position = head_q;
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
  // The read position comes one-hot, so each shown byte is an AND-OR over the ring and
  // no decoder or adder sits between the position's flops and the bytes.
  reg     [     63:0] head_bytes;
  reg     [POS_W-1:0] ring_index;
  integer             r;

  assign window_head = head_bytes;

  always @(*) begin
    head_bytes = 64'd0;
    ring_index = {POS_W{1'b0}};
    for (i = 0; i < UPL_BEAT_BYTES; i = i + 1) begin
      for (r = 0; r < UPL_RING_BYTES; r = r + 1) begin
        ring_index = r[POS_W-1:0] + i[POS_W-1:0];
        head_bytes[63-8*i-:8] = head_bytes[63-8*i-:8]
            | ({8{window_first[r]}} & bytes_q[ring_index]);
      end
    end
  end

  // BEAT WRITE
  // Every offered beat is written whole at the tail, pushed or not. The window never holds
  // more than 32 bytes, so the 8 bytes past the tail are free room in the 64-byte ring, and
  // only the positions and the count wait for the push.
  always @(posedge clk) begin
    if (window_in_valid) begin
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
      head_q  <= head_q + window_take;
      tail_q  <= tail_q + (push ? {2'd0, in_count} : {POS_W{1'b0}});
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
