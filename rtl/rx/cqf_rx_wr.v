// MAC side of the ingress crossing: frame writer with overflow cut.
module cqf_rx_wr (
    input  wire         clk_mac,
    input  wire         rst_mac_n,
    input  wire         xrst_mac_n,
    input  wire         mac_rx_tvalid,
    output wire         mac_rx_tready,
    input  wire [ 63:0] mac_rx_tdata,
    input  wire [  7:0] mac_rx_tkeep,
    input  wire         mac_rx_tlast,
    input  wire         mac_rx_tuser,
    input  wire [ 79:0] mac_rx_sof_ts,
    output reg          wr_valid,
    output reg  [154:0] wr_data,
    input  wire         wr_open,
    input  wire [  6:0] wr_level,
    output reg  [  7:0] wr_ovf_gray
);

  `include "cqf_defs.vh"
  `include "cqf_rx.vh"

  localparam integer LevelW = CQF_RX_AFIFO_ADDR_W + 1;
  localparam integer RoomForBeatCount = CQF_RX_AFIFO_DEPTH - 2;  // one entry kept for the cut marker
  localparam integer RoomForMarkCount = CQF_RX_AFIFO_DEPTH - 1;
  localparam [LevelW-1:0] RoomForBeat = RoomForBeatCount[LevelW-1:0];
  localparam [LevelW-1:0] RoomForMark = RoomForMarkCount[LevelW-1:0];
  localparam integer LostW = 8;
  localparam integer OvfW = 8;

  reg              mid_frame_q;  // MAC stream is inside a frame
  reg              writing_q;  // current frame goes into the FIFO
  reg  [LostW-1:0] lost_q;  // frames lost whole, markers still owed

  wire             beat = mac_rx_tvalid && mac_rx_tready;
  wire             first = !mid_frame_q;
  wire             room_beat = (wr_level <= RoomForBeat);
  wire             room_mark = (wr_level <= RoomForMark);

  assign mac_rx_tready = wr_open;

  // WRITE DECISION
  reg write_beat;
  reg write_cut;
  reg write_lost;
  reg lose_frame;

  always @(*) begin
    write_beat = 1'b0;
    write_cut  = 1'b0;
    write_lost = 1'b0;
    lose_frame = 1'b0;
    if (beat && first) begin
      write_beat = room_beat;
      lose_frame = !room_beat;
    end else if (beat && writing_q) begin
      write_beat = room_beat;
      write_cut  = !room_beat;
    end else if (!beat && !writing_q && (lost_q != {LostW{1'b0}})) begin
      write_lost = room_mark;
    end
  end

  // ENTRY
  always @(*) begin
    wr_valid = write_beat || write_cut || write_lost;
    wr_data  = {CQF_RX_ENT_W{1'b0}};
    if (write_beat) begin
      wr_data[CQF_RX_ENT_DATA_LO+:64] = mac_rx_tdata;
      wr_data[CQF_RX_ENT_KEEP_LO+:8]  = mac_rx_tkeep;
      wr_data[CQF_RX_ENT_LAST]        = mac_rx_tlast;
      wr_data[CQF_RX_ENT_ABORT]       = mac_rx_tlast && mac_rx_tuser;
      if (first) begin
        wr_data[CQF_RX_ENT_SOF_LO+:CQF_PTP_W] = mac_rx_sof_ts;
      end
    end else begin
      wr_data[CQF_RX_ENT_LAST]  = 1'b1;
      wr_data[CQF_RX_ENT_ABORT] = 1'b1;
      wr_data[CQF_RX_ENT_OVF]   = 1'b1;
    end
  end

  // FRAME TRACKING
  // The MAC stream position survives a radio-side reset, so the tail of a
  // frame that was cut by it is dropped after the crossing reopens.
  always @(posedge clk_mac or negedge rst_mac_n) begin
    if (!rst_mac_n) begin
      mid_frame_q <= 1'b0;
    end else if (beat) begin
      mid_frame_q <= !mac_rx_tlast;
    end
  end

  always @(posedge clk_mac or negedge xrst_mac_n) begin
    if (!xrst_mac_n) begin
      writing_q <= 1'b0;
      lost_q    <= {LostW{1'b0}};
    end else begin
      if (beat) begin
        writing_q <= write_beat && !mac_rx_tlast;
      end
      if (lose_frame && !write_lost && (lost_q != {LostW{1'b1}})) begin
        lost_q <= lost_q + 1'b1;
      end else if (write_lost && !lose_frame) begin
        lost_q <= lost_q - 1'b1;
      end
    end
  end

  // OVERFLOW COUNT
  // A frame cut or lost by the FIFO filling is counted here, when it happens,
  // and the count crosses in Gray code. Its marker behind the stalled FIFO
  // counts nothing, so a long stall does not delay the counter.
  reg  [OvfW-1:0] ovf_count_q;
  wire [OvfW-1:0] ovf_count_next = ovf_count_q + {{(OvfW - 1) {1'b0}}, (lose_frame || write_cut)};

  always @(posedge clk_mac or negedge xrst_mac_n) begin
    if (!xrst_mac_n) begin
      ovf_count_q <= {OvfW{1'b0}};
      wr_ovf_gray <= {OvfW{1'b0}};
    end else begin
      ovf_count_q <= ovf_count_next;
      wr_ovf_gray <= ovf_count_next ^ (ovf_count_next >> 1);
    end
  end

endmodule
