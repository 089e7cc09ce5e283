// Ingress unit: MAC crossing, frame checks and the message bus to win.
module cqf_rx (
    input  wire         clk_mac,
    input  wire         clk_radio,
    input  wire         rst_mac_n,
    input  wire         rst_radio_n,
    input  wire         rst_mac_raw_n,
    input  wire         rst_radio_raw_n,
    // MAC RX
    input  wire         mac_rx_tvalid,
    output wire         mac_rx_tready,
    input  wire [ 63:0] mac_rx_tdata,
    input  wire [  7:0] mac_rx_tkeep,
    input  wire         mac_rx_tlast,
    input  wire         mac_rx_tuser,
    input  wire [ 79:0] mac_rx_sof_ts,
    // configuration
    input  wire         cfg_promisc,
    input  wire         cfg_bcast,
    input  wire [ 47:0] cfg_mac_da,
    input  wire [ 15:0] cfg_ethertype,
    input  wire         cfg_vlan_untagged,
    input  wire         cfg_vlan_tagged,
    input  wire [  3:0] cfg_vlan_vid_en,
    input  wire [ 47:0] cfg_vlan_vid,
    input  wire [ 15:0] cfg_eaxc_fields,
    input  wire [511:0] cfg_eaxc_dl,
    input  wire [511:0] cfg_eaxc_ul,
    // message bus
    output wire         rx_msg_valid,
    input  wire         rx_msg_ready,
    output wire [ 63:0] rx_msg_data,
    output wire [  7:0] rx_msg_keep,
    output wire         rx_msg_first,
    output wire         rx_msg_last,
    output wire         rx_msg_ok,
    output wire [249:0] rx_msg_hdr,
    // counter events and interrupts
    output wire         rx_ev_valid,
    input  wire         rx_ev_ready,
    output wire [ 10:0] rx_ev_id,
    output wire [  7:0] rx_ev_inc,
    output wire         rx_irq_overflow,
    output wire         rx_irq_abort
);

  `include "cqf_defs.vh"
  `include "cqf_rx.vh"

  localparam integer LevelW = CQF_RX_AFIFO_ADDR_W + 1;
  localparam integer DqW = CQF_MH_W + 1;
  localparam integer PqRoomCount = CQF_RX_PQ_DEPTH - CQF_RX_PQ_MARGIN;
  localparam integer DqRoomCount = CQF_RX_DQ_DEPTH - 2;
  localparam integer EvRoomCount = CQF_RX_EV_DEPTH - 4;  // two frames of two events each
  localparam [CQF_RX_PQ_ADDR_W:0] PqRoom = PqRoomCount[CQF_RX_PQ_ADDR_W:0];
  localparam [CQF_RX_DQ_ADDR_W:0] DqRoom = DqRoomCount[CQF_RX_DQ_ADDR_W:0];
  localparam [CQF_RX_EV_ADDR_W:0] EvRoom = EvRoomCount[CQF_RX_EV_ADDR_W:0];
  localparam integer EvOvfRoomCount = CQF_RX_EV_DEPTH - 6;  // frames in flight and one count
  localparam [CQF_RX_EV_ADDR_W:0] EvOvfRoom = EvOvfRoomCount[CQF_RX_EV_ADDR_W:0];

  // CROSSING RESETS
  // Either reset clears both sides of the crossing. The other domain's reset
  // reaches each side only through a synchronizer on that side's clock.
  wire xrst_mac_n;
  wire xrst_radio_n;
  wire mac_req_n;
  wire mac_state_n;
  wire radio_req_n;
  wire radio_state_n;

  cqf_xrst u_xrst_mac (
      .clk         (clk_mac),
      .rst_pin_n   (rst_mac_raw_n),
      .peer_req_n  (radio_req_n),
      .peer_state_n(radio_state_n),
      .xrst_req_n  (mac_req_n),
      .xrst_state_n(mac_state_n),
      .xrst_n      (xrst_mac_n)
  );

  cqf_xrst u_xrst_radio (
      .clk         (clk_radio),
      .rst_pin_n   (rst_radio_raw_n),
      .peer_req_n  (mac_req_n),
      .peer_state_n(mac_state_n),
      .xrst_req_n  (radio_req_n),
      .xrst_state_n(radio_state_n),
      .xrst_n      (xrst_radio_n)
  );

  // MAC SIDE
  wire                    wr_valid;
  wire [CQF_RX_ENT_W-1:0] wr_data;
  wire                    wr_open;
  wire [      LevelW-1:0] wr_level;
  wire                    wr_ready;
  wire [             7:0] wr_ovf_gray;

  cqf_rx_wr u_wr (
      .clk_mac      (clk_mac),
      .rst_mac_n    (rst_mac_n),
      .xrst_mac_n   (xrst_mac_n),
      .mac_rx_tvalid(mac_rx_tvalid),
      .mac_rx_tready(mac_rx_tready),
      .mac_rx_tdata (mac_rx_tdata),
      .mac_rx_tkeep (mac_rx_tkeep),
      .mac_rx_tlast (mac_rx_tlast),
      .mac_rx_tuser (mac_rx_tuser),
      .mac_rx_sof_ts(mac_rx_sof_ts),
      .wr_valid     (wr_valid),
      .wr_data      (wr_data),
      .wr_open      (wr_open),
      .wr_level     (wr_level),
      .wr_ovf_gray  (wr_ovf_gray)
  );

  // INGRESS FIFO
  wire                    rd_valid;
  wire                    rd_ready;
  wire [CQF_RX_ENT_W-1:0] rd_data;
  wire                    rd_open;

  cqf_afifo #(
      .WIDTH (CQF_RX_ENT_W),
      .DEPTH (CQF_RX_AFIFO_DEPTH),
      .ADDR_W(CQF_RX_AFIFO_ADDR_W)
  ) u_afifo (
      .wr_clk        (clk_mac),
      .wr_rst_n      (xrst_mac_n),
      .afifo_wr_valid(wr_valid),
      .afifo_wr_ready(wr_ready),
      .afifo_wr_data (wr_data),
      .afifo_wr_open (wr_open),
      .afifo_wr_level(wr_level),
      .rd_clk        (clk_radio),
      .rd_rst_n      (xrst_radio_n),
      .afifo_rd_valid(rd_valid),
      .afifo_rd_ready(rd_ready),
      .afifo_rd_data (rd_data),
      .afifo_rd_open (rd_open)
  );

  // FIFO HEAD
  // The head entry is registered on the radio side so that the parser's pop
  // decision starts from flops and not from the FIFO's read mux. It is reset
  // with the read side of the crossing and acts as one more FIFO entry.
  wire                    head_ready;
  reg                     head_valid_q;
  reg  [CQF_RX_ENT_W-1:0] head_data_q;
  wire                    head_load = !head_valid_q || head_ready;

  assign rd_ready = head_load;

  always @(posedge clk_radio or negedge xrst_radio_n) begin
    if (!xrst_radio_n) begin
      head_valid_q <= 1'b0;
      head_data_q  <= {CQF_RX_ENT_W{1'b0}};
    end else if (head_load) begin
      head_valid_q <= rd_valid;
      head_data_q  <= rd_data;
    end
  end

  // PARSER
  reg                           room_q;
  wire                          chk_start;
  wire                          chk_commit;
  wire                          conv_in_valid;
  wire [     CQF_PTP_SEC_W-1:0] conv_in_sec;
  wire [      CQF_PTP_NS_W-1:0] conv_in_ns;
  wire                          conv_out_valid;
  wire [        CQF_TIME_W-1:0] conv_out_cyc;
  wire                          hdr_valid;
  wire [8*CQF_RX_HDR_BYTES-1:0] hdr_bytes;
  wire [         CQF_PTP_W-1:0] hdr_sof;
  wire                          end_valid;
  wire                          end_abort;
  wire                          end_ovf;
  wire                          end_length_bad;
  wire                          pq_push;
  wire [       CQF_RX_PQ_W-1:0] pq_in;

  cqf_rx_parse u_parse (
      .clk           (clk_radio),
      .rst_n         (rst_radio_n),
      .afifo_rd_valid(head_valid_q),
      .afifo_rd_ready(head_ready),
      .afifo_rd_data (head_data_q),
      .afifo_rd_open (rd_open),
      .parse_room    (room_q),
      .chk_start     (chk_start),
      .chk_commit    (chk_commit),
      .conv_in_valid (conv_in_valid),
      .conv_in_sec   (conv_in_sec),
      .conv_in_ns    (conv_in_ns),
      .hdr_valid     (hdr_valid),
      .hdr_bytes     (hdr_bytes),
      .hdr_sof       (hdr_sof),
      .end_valid     (end_valid),
      .end_abort     (end_abort),
      .end_ovf       (end_ovf),
      .end_length_bad(end_length_bad),
      .pq_valid      (pq_push),
      .pq_data       (pq_in)
  );

  cqf_ns2cyc u_ns2cyc (
      .clk           (clk_radio),
      .rst_n         (rst_radio_n),
      .conv_in_valid (conv_in_valid),
      .conv_in_sec   (conv_in_sec),
      .conv_in_ns    (conv_in_ns),
      .conv_out_valid(conv_out_valid),
      .conv_out_cyc  (conv_out_cyc)
  );

  // CHECKS
  wire                   dq_push;
  wire [        DqW-1:0] dq_in;
  wire                   ev_push;
  wire [CQF_RX_EV_W-1:0] ev_in;
  wire                   chk_irq_abort;

  cqf_rx_check u_check (
      .clk              (clk_radio),
      .rst_n            (rst_radio_n),
      .cfg_promisc      (cfg_promisc),
      .cfg_bcast        (cfg_bcast),
      .cfg_mac_da       (cfg_mac_da),
      .cfg_ethertype    (cfg_ethertype),
      .cfg_vlan_untagged(cfg_vlan_untagged),
      .cfg_vlan_tagged  (cfg_vlan_tagged),
      .cfg_vlan_vid_en  (cfg_vlan_vid_en),
      .cfg_vlan_vid     (cfg_vlan_vid),
      .cfg_du_width     (cfg_eaxc_fields[3:0]),
      .cfg_eaxc_dl      (cfg_eaxc_dl),
      .cfg_eaxc_ul      (cfg_eaxc_ul),
      .hdr_valid        (hdr_valid),
      .hdr_bytes        (hdr_bytes),
      .hdr_sof          (hdr_sof),
      .end_valid        (end_valid),
      .end_abort        (end_abort),
      .end_ovf          (end_ovf),
      .end_length_bad   (end_length_bad),
      .conv_out_valid   (conv_out_valid),
      .conv_out_cyc     (conv_out_cyc),
      .dq_valid         (dq_push),
      .dq_data          (dq_in),
      .chk_start        (chk_start),
      .chk_commit       (chk_commit),
      .ev_push          (ev_push),
      .ev_data          (ev_in),
      .irq_abort        (chk_irq_abort)
  );

  // OVERFLOW COUNT
  wire                   ovf_push;
  wire [CQF_RX_EV_W-1:0] ovf_data;
  wire                   ovf_irq_abort;
  reg                    ovf_room_q;

  cqf_rx_ovf u_ovf (
      .clk             (clk_radio),
      .rst_n           (xrst_radio_n),
      .ovf_gray        (wr_ovf_gray),
      .ovf_room        (ovf_room_q),
      .ovf_slot        (!ev_push),
      .ovf_push        (ovf_push),
      .ovf_data        (ovf_data),
      .ovf_irq_overflow(rx_irq_overflow),
      .ovf_irq_abort   (ovf_irq_abort)
  );

  assign rx_irq_abort = chk_irq_abort || ovf_irq_abort;

  // QUEUES
  wire                      pq_valid;
  wire                      pq_ready;
  wire [   CQF_RX_PQ_W-1:0] pq_out;
  wire [CQF_RX_PQ_ADDR_W:0] pq_count;
  wire                      dq_valid;
  wire                      dq_ready;
  wire [           DqW-1:0] dq_out;
  wire [CQF_RX_DQ_ADDR_W:0] dq_count;
  wire [   CQF_RX_EV_W-1:0] ev_out;
  wire [CQF_RX_EV_ADDR_W:0] ev_count;
  // BandSector, CC and RU_port widths do not matter to the match.
  wire [              11:0] eaxc_fields_unused = cfg_eaxc_fields[15:4];
  /* verilator lint_off UNUSEDSIGNAL */
  wire                      pq_in_ready;  // room is reserved ahead, see room_q
  wire                      dq_in_ready;
  wire                      ev_in_ready;
  wire                      wr_ready_unused = wr_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  cqf_fifo #(
      .WIDTH (CQF_RX_PQ_W),
      .DEPTH (CQF_RX_PQ_DEPTH),
      .ADDR_W(CQF_RX_PQ_ADDR_W)
  ) u_pq (
      .clk           (clk_radio),
      .rst_n         (rst_radio_n),
      .fifo_in_valid (pq_push),
      .fifo_in_ready (pq_in_ready),
      .fifo_in_data  (pq_in),
      .fifo_out_valid(pq_valid),
      .fifo_out_ready(pq_ready),
      .fifo_out_data (pq_out),
      .fifo_count    (pq_count)
  );

  cqf_fifo #(
      .WIDTH (DqW),
      .DEPTH (CQF_RX_DQ_DEPTH),
      .ADDR_W(CQF_RX_DQ_ADDR_W)
  ) u_dq (
      .clk           (clk_radio),
      .rst_n         (rst_radio_n),
      .fifo_in_valid (dq_push),
      .fifo_in_ready (dq_in_ready),
      .fifo_in_data  (dq_in),
      .fifo_out_valid(dq_valid),
      .fifo_out_ready(dq_ready),
      .fifo_out_data (dq_out),
      .fifo_count    (dq_count)
  );

  cqf_fifo #(
      .WIDTH (CQF_RX_EV_W),
      .DEPTH (CQF_RX_EV_DEPTH),
      .ADDR_W(CQF_RX_EV_ADDR_W)
  ) u_ev (
      .clk           (clk_radio),
      .rst_n         (rst_radio_n),
      .fifo_in_valid (ev_push || ovf_push),
      .fifo_in_ready (ev_in_ready),
      .fifo_in_data  (ev_push ? ev_in : ovf_data),
      .fifo_out_valid(rx_ev_valid),
      .fifo_out_ready(rx_ev_ready),
      .fifo_out_data (ev_out),
      .fifo_count    (ev_count)
  );

  assign rx_ev_id  = ev_out[CQF_RX_EV_W-1-:CQF_CNT_IDX_W];
  assign rx_ev_inc = ev_out[7:0];

  // The parser takes a beat only while every queue can hold what is already
  // in flight behind it, so no queue needs backpressure of its own.
  always @(posedge clk_radio or negedge rst_radio_n) begin
    if (!rst_radio_n) begin
      room_q <= 1'b0;
    end else begin
      room_q <= (pq_count <= PqRoom) && (dq_count <= DqRoom) && (ev_count <= EvRoom);
    end
  end

  // The overflow count takes two entries only above the room kept for frames
  // already taken, so it never pushes into a full event queue.
  always @(posedge clk_radio or negedge rst_radio_n) begin
    if (!rst_radio_n) begin
      ovf_room_q <= 1'b0;
    end else begin
      ovf_room_q <= (ev_count <= EvOvfRoom);
    end
  end

  // MESSAGE BUS
  cqf_rx_out u_out (
      .clk         (clk_radio),
      .rst_n       (rst_radio_n),
      .dq_valid    (dq_valid),
      .dq_ready    (dq_ready),
      .dq_data     (dq_out),
      .pq_valid    (pq_valid),
      .pq_ready    (pq_ready),
      .pq_data     (pq_out),
      .rx_msg_valid(rx_msg_valid),
      .rx_msg_ready(rx_msg_ready),
      .rx_msg_data (rx_msg_data),
      .rx_msg_keep (rx_msg_keep),
      .rx_msg_first(rx_msg_first),
      .rx_msg_last (rx_msg_last),
      .rx_msg_ok   (rx_msg_ok),
      .rx_msg_hdr  (rx_msg_hdr)
  );

endmodule
