// Message bus driver: joins decisions with payload beats and holds the end.
module cqf_rx_out (
    input  wire         clk,
    input  wire         rst_n,
    // decision queue
    input  wire         dq_valid,
    output reg          dq_ready,
    input  wire [250:0] dq_data,
    // payload queue
    input  wire         pq_valid,
    output reg          pq_ready,
    input  wire [ 73:0] pq_data,
    // message bus
    output reg          rx_msg_valid,
    input  wire         rx_msg_ready,
    output reg  [ 63:0] rx_msg_data,
    output reg  [  7:0] rx_msg_keep,
    output reg          rx_msg_first,
    output reg          rx_msg_last,
    output reg          rx_msg_ok,
    output reg  [249:0] rx_msg_hdr
);

  `include "cqf_defs.vh"
  `include "cqf_rx.vh"

  localparam integer BeatW = 13;  // beats of a message, up to 8,192

  wire [        63:0] pq_beat = pq_data[63:0];
  wire [         7:0] pq_keep = pq_data[71:64];
  wire                pq_end = pq_data[72];
  wire                pq_ok = pq_data[73];

  // CURRENT FRAME
  reg                 loaded_q;
  reg                 fwd_q;
  reg  [CQF_MH_W-1:0] hdr_q;
  reg                 empty_q;  // message carries no payload byte
  reg  [   BeatW-1:0] last_idx_q;
  reg  [   BeatW-1:0] idx_q;
  reg  [         7:0] final_keep_q;
  reg                 first_pend_q;
  reg                 past_q;  // final beat held, padding follows
  reg  [        63:0] held_data_q;
  reg  [         7:0] held_keep_q;
  reg                 held_first_q;

  wire [        15:0] dq_len = dq_data[CQF_MH_LEN_LO+:16];
  wire [   BeatW-1:0] dq_beats = dq_len[15:3] + {12'd0, (dq_len[2:0] != 3'd0)};
  wire [         2:0] dq_len_rem = dq_len[2:0];
  wire [         7:0] dq_final_keep = (dq_len_rem == 3'd0) ? 8'hFF : ~(8'hFF >> dq_len_rem);

  wire                can_out = !rx_msg_valid || rx_msg_ready;
  wire                at_final = (idx_q == last_idx_q);

  // BEAT SELECTION
  reg                 emit;
  reg  [        63:0] emit_data;
  reg  [         7:0] emit_keep;
  reg                 emit_first;
  reg                 emit_last;
  reg                 emit_ok;
  reg                 hold;
  reg                 step;
  reg                 unload;

  always @(*) begin
    dq_ready   = !loaded_q;
    pq_ready   = 1'b0;
    emit       = 1'b0;
    emit_data  = pq_beat;
    emit_keep  = 8'hFF;
    emit_first = first_pend_q;
    emit_last  = 1'b0;
    emit_ok    = 1'b0;
    hold       = 1'b0;
    step       = 1'b0;
    unload     = 1'b0;
    if (loaded_q && pq_valid) begin
      if (!fwd_q) begin
        pq_ready = 1'b1;
        unload   = pq_end;
      end else if (past_q || empty_q) begin
        if (pq_end) begin
          pq_ready   = can_out;
          emit       = can_out;
          emit_data  = past_q ? held_data_q : 64'd0;
          emit_keep  = past_q ? held_keep_q : 8'd0;
          emit_first = past_q ? held_first_q : 1'b1;
          emit_last  = 1'b1;
          emit_ok    = pq_ok;
          unload     = can_out;
        end else begin
          pq_ready = 1'b1;
        end
      end else if (at_final) begin
        if (pq_end) begin
          pq_ready  = can_out;
          emit      = can_out;
          emit_keep = final_keep_q & pq_keep;
          emit_last = 1'b1;
          emit_ok   = pq_ok;
          unload    = can_out;
        end else begin
          pq_ready = 1'b1;
          hold     = 1'b1;
        end
      end else begin
        // A frame that ends here is shorter than its payload size.
        pq_ready  = can_out;
        emit      = can_out;
        emit_keep = pq_end ? pq_keep : 8'hFF;
        emit_last = pq_end;
        step      = can_out;
        unload    = can_out && pq_end;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loaded_q     <= 1'b0;
      fwd_q        <= 1'b0;
      hdr_q        <= {CQF_MH_W{1'b0}};
      empty_q      <= 1'b0;
      last_idx_q   <= {BeatW{1'b0}};
      idx_q        <= {BeatW{1'b0}};
      final_keep_q <= 8'd0;
      first_pend_q <= 1'b0;
      past_q       <= 1'b0;
      held_data_q  <= 64'd0;
      held_keep_q  <= 8'd0;
      held_first_q <= 1'b0;
    end else begin
      if (dq_valid && dq_ready) begin
        loaded_q     <= 1'b1;
        fwd_q        <= dq_data[CQF_MH_W];
        hdr_q        <= dq_data[CQF_MH_W-1:0];
        empty_q      <= (dq_len == 16'd0);
        last_idx_q   <= dq_beats - 1'b1;
        idx_q        <= {BeatW{1'b0}};
        final_keep_q <= dq_final_keep;
        first_pend_q <= 1'b1;
        past_q       <= 1'b0;
      end else if (unload) begin
        loaded_q <= 1'b0;
      end else begin
        if (emit) begin
          first_pend_q <= 1'b0;
        end
        if (step) begin
          idx_q <= idx_q + 1'b1;
        end
        if (hold) begin
          past_q       <= 1'b1;
          held_data_q  <= pq_beat;
          held_keep_q  <= final_keep_q & pq_keep;
          held_first_q <= first_pend_q;
          first_pend_q <= 1'b0;
        end
      end
    end
  end

  // OUTPUT REGISTER
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_msg_valid <= 1'b0;
      rx_msg_data  <= 64'd0;
      rx_msg_keep  <= 8'd0;
      rx_msg_first <= 1'b0;
      rx_msg_last  <= 1'b0;
      rx_msg_ok    <= 1'b0;
      rx_msg_hdr   <= {CQF_MH_W{1'b0}};
    end else if (can_out) begin
      rx_msg_valid <= emit;
      if (emit) begin
        rx_msg_data  <= emit_data;
        rx_msg_keep  <= emit_keep;
        rx_msg_first <= emit_first;
        rx_msg_last  <= emit_last;
        rx_msg_ok    <= emit_ok;
        rx_msg_hdr   <= hdr_q;
      end
    end
  end

endmodule
