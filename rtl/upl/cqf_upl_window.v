// Byte window that presents message bytes at its head from any byte offset.
module cqf_upl_window (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        window_in_valid,
    output wire        window_in_ready,
    input  wire [63:0] window_in_data,
    input  wire [ 7:0] window_in_keep,
    input  wire        window_in_last,
    input  wire        window_in_ok,
    input  wire [ 3:0] window_take,      // at most window_count
    input  wire        window_done,      // only with the message used up
    output wire [63:0] window_head,
    output wire [ 4:0] window_count,
    output wire        window_ended,     // the last beat is in
    output wire        window_ok
);

  // Shared constant files hold more than this module uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "cqf_upl.vh"
  /* verilator lint_on UNUSEDPARAM */

  reg     [7:0] bytes_q                                   [0:UPL_WIN_BYTES-1];
  reg     [4:0] count_q;
  reg           ended_q;
  reg           ok_q;

  reg     [3:0] in_count;
  reg     [7:0] bytes_d                                   [0:UPL_WIN_BYTES-1];
  /* verilator lint_off UNUSEDSIGNAL */
  reg     [4:0] src;  // top bit only widens the sum
  /* verilator lint_on UNUSEDSIGNAL */
  integer       i;

  wire    [4:0] remain = count_q - {1'b0, window_take};
  wire          push = window_in_valid && window_in_ready;

  assign window_in_ready = !ended_q && (remain <= UPL_BEAT_COUNT);
  assign window_head = {
    bytes_q[0], bytes_q[1], bytes_q[2], bytes_q[3], bytes_q[4], bytes_q[5], bytes_q[6], bytes_q[7]
  };
  assign window_count = count_q;
  assign window_ended = ended_q;
  assign window_ok = ok_q;

  // BYTES IN THE BEAT
  always @(*) begin
    in_count = 4'd0;
    for (i = 0; i < UPL_BEAT_BYTES; i = i + 1) begin
      in_count = in_count + {3'd0, window_in_keep[i]};
    end
  end

  // SHIFT AND FILL
  always @(*) begin
    for (i = 0; i < UPL_WIN_BYTES; i = i + 1) begin
      src = i[4:0] + {1'b0, window_take};
      bytes_d[i] = bytes_q[i];
      if (i[4:0] < remain) begin
        // Only bytes below the count are read, so src stays inside the window.
        bytes_d[i] = bytes_q[src[3:0]];
      end else if (push && (i[4:0] - remain) < UPL_BEAT_COUNT) begin
        src = i[4:0] - remain;
        bytes_d[i] = window_in_data[63-8*src[2:0]-:8];
      end
    end
  end

  always @(posedge clk) begin
    for (i = 0; i < UPL_WIN_BYTES; i = i + 1) begin
      bytes_q[i] <= bytes_d[i];
    end
  end

  // COUNT AND MESSAGE END
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= 5'd0;
      ended_q <= 1'b0;
      ok_q    <= 1'b0;
    end else begin
      count_q <= remain + (push ? {1'b0, in_count} : 5'd0);
      if (push && window_in_last) begin
        ended_q <= 1'b1;
        ok_q    <= window_in_ok;
      end else if (window_done) begin
        ended_q <= 1'b0;
      end
    end
  end

endmodule
