// Ethernet frame builder for outgoing delay measurement messages.
module cqf_owd_frame (
    input  wire        clk,
    input  wire        rst_n,
    // configuration
    input  wire [47:0] cfg_mac_sa,
    input  wire [47:0] cfg_ul_da,
    input  wire        cfg_ul_vlan_en,
    input  wire [15:0] cfg_ul_vlan_tci,
    input  wire [15:0] cfg_ethertype,
    // message to send
    input  wire        frame_start,
    input  wire [ 7:0] frame_id,
    input  wire [ 7:0] frame_action,
    input  wire [79:0] frame_ts,
    input  wire [63:0] frame_cv,
    input  wire        frame_launch,
    input  wire [31:0] frame_at,
    output wire        frame_busy,
    // frame to tx
    output wire        owd_eg_valid,
    input  wire        owd_eg_ready,
    output wire [63:0] owd_eg_data,
    output wire [ 7:0] owd_eg_keep,
    output wire        owd_eg_last,
    output wire        owd_eg_launch,
    output wire [31:0] owd_eg_at
);

  `include "cqf_owd.vh"

  localparam integer FrameW = CQF_DM_BEATS * 64;
  localparam [15:0] VlanTpid = 16'h8100;
  localparam [31:0] EcpriHdr = {8'h10, 8'h05, 16'd20};

  reg [FrameW-1:0] frame_q;
  reg [3:0] left_q;  // beats still to send
  reg busy_q;  // left_q is not zero
  reg [2:0] beat_q;  // beat being sent, from the top of the frame
  reg launch_q;
  reg [31:0] at_q;

  wire beat_take = owd_eg_valid && owd_eg_ready;

  // CONTENT
  // Bytes run from the top of the vector. The padding to 60 bytes and the
  // unused half of the last beat are zero.
  wire [24*8-1:0] body = {EcpriHdr, frame_id, frame_action, frame_ts, frame_cv};
  wire [FrameW-1:0] frame_plain = {
    cfg_ul_da, cfg_mac_sa, cfg_ethertype, body, {(FrameW - 38 * 8) {1'b0}}
  };
  wire [FrameW-1:0] frame_vlan = {
    cfg_ul_da,
    cfg_mac_sa,
    VlanTpid,
    cfg_ul_vlan_tci,
    cfg_ethertype,
    body,
    {(FrameW - 42 * 8) {1'b0}}
  };

  // The busy flag is kept in a flop of its own, because it fans out to every
  // job condition of the pick and the event queue behind it.
  assign frame_busy = busy_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      left_q <= 4'd0;
      busy_q <= 1'b0;
      beat_q <= 3'd0;
    end else if (frame_start) begin
      left_q <= CQF_DM_BEATS[3:0];
      busy_q <= 1'b1;
      beat_q <= 3'd0;
    end else if (beat_take) begin
      left_q <= left_q - 4'd1;
      busy_q <= (left_q != 4'd1);
      beat_q <= beat_q + 3'd1;
    end
  end

  // The frame register takes the content in every cycle that no frame is
  // out, and is read a beat at a time by index, so neither the start nor
  // the egress handshake reaches the enables of its flops. A start comes
  // only while no frame is out.
  always @(posedge clk) begin
    if (!frame_busy) begin
      frame_q  <= cfg_ul_vlan_en ? frame_vlan : frame_plain;
      launch_q <= frame_launch;
      at_q     <= frame_at;
    end
  end

  // BEATS
  assign owd_eg_valid  = frame_busy;
  assign owd_eg_data   = frame_q[(FrameW-64)-64*beat_q+:64];
  assign owd_eg_last   = (left_q == 4'd1);
  assign owd_eg_keep   = owd_eg_last ? 8'hF0 : 8'hFF;
  assign owd_eg_launch = launch_q && (left_q == CQF_DM_BEATS[3:0]);
  assign owd_eg_at     = at_q;

endmodule
