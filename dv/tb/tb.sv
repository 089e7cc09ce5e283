`timescale 1ps / 1ps

module tb;
  import cqf_tb_pkg::*;

  localparam int RadioPeriod = 2034;
  localparam int MacPeriod = 2560;
  localparam int ResetCycles = 16;
  localparam int IdleSettle = 64;
  localparam int ApbTimeout = 64;

  // CLOCKS AND RESETS
  logic clk_radio;
  logic clk_mac;
  logic rst_radio_n = 1'b1;
  logic rst_mac_n = 1'b1;
  longint cycle;  // number of the current clk_radio cycle
  int errors = 0;
  int tod_lead;  // cycles from the ToD word to its 1PPS, exactly
  longint pulses_ahead[$];  // pulses handed over and not yet done
  int pulses_done = 0;

  // Both resets fall 1 ps after the start, before the first clock edge, so
  // every asynchronously reset register clears whatever state it starts in.
  initial begin
    clk_radio = 1'b0;
    clk_mac = 1'b0;
    cycle = -1;
    #1;
    rst_radio_n = 1'b0;
    rst_mac_n = 1'b0;
  end

  always #(RadioPeriod / 2) clk_radio = ~clk_radio;
  always #(MacPeriod / 2) clk_mac = ~clk_mac;
  always @(posedge clk_radio) cycle <= cycle + 1;

  // DUT PORTS
  logic         mac_rx_tvalid = 1'b0;
  wire          mac_rx_tready;
  logic [ 63:0] mac_rx_tdata = '0;
  logic [  7:0] mac_rx_tkeep = '0;
  logic         mac_rx_tlast = 1'b0;
  logic         mac_rx_tuser = 1'b0;
  logic [ 79:0] mac_rx_sof_ts = '0;
  wire          mac_tx_tvalid;
  logic         mac_tx_tready = 1'b0;
  wire  [ 63:0] mac_tx_tdata;
  wire  [  7:0] mac_tx_tkeep;
  wire          mac_tx_tlast;
  wire          mac_tx_tuser;
  wire  [  7:0] mac_tx_tag;
  logic         mac_txts_valid = 1'b0;
  logic [  7:0] mac_txts_tag = '0;
  logic [ 79:0] mac_txts_ts = '0;
  wire          bf_tvalid;
  logic         bf_tready;
  wire  [127:0] bf_tdata;
  wire          bf_first;
  wire          bf_tlast;
  wire  [  5:0] bf_stream;
  wire  [  1:0] bf_mu;
  wire  [  7:0] bf_frame;
  wire  [  3:0] bf_subframe;
  wire  [  3:0] bf_slot;
  wire  [  3:0] bf_symbol;
  wire  [  8:0] bf_prb;
  wire  [ 14:0] bf_beam;
  logic         cap_tvalid     [2];
  wire          cap_tready     [2];
  logic [127:0] cap_tdata      [2];
  logic         cap_tlast      [2];
  logic [  5:0] cap_stream     [2];
  logic [  7:0] cap_frame      [2];
  logic [  3:0] cap_subframe   [2];
  logic [  3:0] cap_slot       [2];
  logic [  3:0] cap_symbol     [2];
  logic [  8:0] cap_prb        [2];
  wire          ulcmd_tvalid;
  logic         ulcmd_tready = 1'b0;
  wire  [  5:0] ulcmd_stream;
  wire  [  7:0] ulcmd_section_type;
  wire  [  7:0] ulcmd_frame;
  wire  [  3:0] ulcmd_subframe;
  wire  [  3:0] ulcmd_slot;
  wire  [  3:0] ulcmd_start_symbol;
  wire  [  3:0] ulcmd_num_symbol;
  wire  [ 11:0] ulcmd_section_id;
  wire  [  8:0] ulcmd_start_prb;
  wire  [  8:0] ulcmd_num_prb;
  wire  [ 11:0] ulcmd_remask;
  wire  [ 14:0] ulcmd_beam;
  wire  [ 23:0] ulcmd_freq_offset;
  wire  [  7:0] ulcmd_frame_structure;
  wire  [ 15:0] ulcmd_time_offset;
  wire  [ 15:0] ulcmd_cp_length;
  logic         tod_valid = 1'b0;
  logic [ 47:0] tod_sec = '0;
  logic [ 31:0] tod_ns = '0;
  logic         pps = 1'b0;
  logic         psel = 1'b0;
  logic         penable = 1'b0;
  logic         pwrite = 1'b0;
  logic [ 15:0] paddr = '0;
  logic [ 31:0] pwdata = '0;
  logic [  3:0] pstrb = '0;
  logic [  2:0] pprot = '0;
  wire          pready;
  wire  [ 31:0] prdata;
  wire          pslverr;
  wire          irq;

  cqf_top dut (
      .clk_mac              (clk_mac),
      .rst_mac_n            (rst_mac_n),
      .clk_radio            (clk_radio),
      .rst_radio_n          (rst_radio_n),
      .mac_rx_tvalid        (mac_rx_tvalid),
      .mac_rx_tready        (mac_rx_tready),
      .mac_rx_tdata         (mac_rx_tdata),
      .mac_rx_tkeep         (mac_rx_tkeep),
      .mac_rx_tlast         (mac_rx_tlast),
      .mac_rx_tuser         (mac_rx_tuser),
      .mac_rx_sof_ts        (mac_rx_sof_ts),
      .mac_tx_tvalid        (mac_tx_tvalid),
      .mac_tx_tready        (mac_tx_tready),
      .mac_tx_tdata         (mac_tx_tdata),
      .mac_tx_tkeep         (mac_tx_tkeep),
      .mac_tx_tlast         (mac_tx_tlast),
      .mac_tx_tuser         (mac_tx_tuser),
      .mac_tx_tag           (mac_tx_tag),
      .mac_txts_valid       (mac_txts_valid),
      .mac_txts_tag         (mac_txts_tag),
      .mac_txts_ts          (mac_txts_ts),
      .bf_tvalid            (bf_tvalid),
      .bf_tready            (bf_tready),
      .bf_tdata             (bf_tdata),
      .bf_first             (bf_first),
      .bf_tlast             (bf_tlast),
      .bf_stream            (bf_stream),
      .bf_mu                (bf_mu),
      .bf_frame             (bf_frame),
      .bf_subframe          (bf_subframe),
      .bf_slot              (bf_slot),
      .bf_symbol            (bf_symbol),
      .bf_prb               (bf_prb),
      .bf_beam              (bf_beam),
      .fft_tvalid           (cap_tvalid[0]),
      .fft_tready           (cap_tready[0]),
      .fft_tdata            (cap_tdata[0]),
      .fft_tlast            (cap_tlast[0]),
      .fft_stream           (cap_stream[0]),
      .fft_frame            (cap_frame[0]),
      .fft_subframe         (cap_subframe[0]),
      .fft_slot             (cap_slot[0]),
      .fft_symbol           (cap_symbol[0]),
      .fft_prb              (cap_prb[0]),
      .prach_tvalid         (cap_tvalid[1]),
      .prach_tready         (cap_tready[1]),
      .prach_tdata          (cap_tdata[1]),
      .prach_tlast          (cap_tlast[1]),
      .prach_stream         (cap_stream[1]),
      .prach_frame          (cap_frame[1]),
      .prach_subframe       (cap_subframe[1]),
      .prach_slot           (cap_slot[1]),
      .prach_symbol         (cap_symbol[1]),
      .prach_prb            (cap_prb[1]),
      .ulcmd_tvalid         (ulcmd_tvalid),
      .ulcmd_tready         (ulcmd_tready),
      .ulcmd_stream         (ulcmd_stream),
      .ulcmd_section_type   (ulcmd_section_type),
      .ulcmd_frame          (ulcmd_frame),
      .ulcmd_subframe       (ulcmd_subframe),
      .ulcmd_slot           (ulcmd_slot),
      .ulcmd_start_symbol   (ulcmd_start_symbol),
      .ulcmd_num_symbol     (ulcmd_num_symbol),
      .ulcmd_section_id     (ulcmd_section_id),
      .ulcmd_start_prb      (ulcmd_start_prb),
      .ulcmd_num_prb        (ulcmd_num_prb),
      .ulcmd_remask         (ulcmd_remask),
      .ulcmd_beam           (ulcmd_beam),
      .ulcmd_freq_offset    (ulcmd_freq_offset),
      .ulcmd_frame_structure(ulcmd_frame_structure),
      .ulcmd_time_offset    (ulcmd_time_offset),
      .ulcmd_cp_length      (ulcmd_cp_length),
      .tod_valid            (tod_valid),
      .tod_sec              (tod_sec),
      .tod_ns               (tod_ns),
      .pps                  (pps),
      .psel                 (psel),
      .penable              (penable),
      .pwrite               (pwrite),
      .paddr                (paddr),
      .pwdata               (pwdata),
      .pstrb                (pstrb),
      .pprot                (pprot),
      .pready               (pready),
      .prdata               (prdata),
      .pslverr              (pslverr),
      .irq                  (irq)
  );

  // The command thread always stands at the edge that starts cycle + 1. This returns
  // at the edge that starts the target cycle, or at once if that edge has passed.
  task automatic at_cycle(input longint target);
    while (cycle + 1 < target) @(posedge clk_radio);
  endtask

  // APB MASTER
  task automatic apb_access(input longint start, input bit write, input logic [15:0] address,
                            input logic [31:0] data, input logic [3:0] strobe);
    int waits = 0;
    longint access_cycle;
    // A register write is judged in its wait cycle, so it is set up a cycle ahead of
    // its command. It is then judged in the command's cycle and takes effect in the
    // next, which is what the scenarios count from.
    bit register_write = write && (address[15:12] != 4'h4);
    at_cycle(register_write ? start - 1 : start);
    psel    <= 1'b1;
    penable <= 1'b0;
    pwrite  <= write;
    paddr   <= address;
    pwdata  <= write ? data : 32'h0;
    pstrb   <= write ? strobe : 4'h0;
    pprot   <= 3'b000;
    @(posedge clk_radio);
    penable <= 1'b1;
    access_cycle = cycle + 1;
    forever begin
      @(posedge clk_radio);
      if (pready === 1'b1) break;
      waits++;
      if (waits > ApbTimeout) begin
        $error("APB access 0x%04h got no pready", address);
        break;
      end
    end
    if (cqf_apb_done(
            access_cycle,
            int'(address),
            int'(write),
            int'(data),
            int'(prdata),
            int'(pslverr === 1'b1),
            waits
        ) != 0) begin
      errors++;
      $error("APB access 0x%04h differs from the model", address);
    end
    // One idle cycle after every access. Back-to-back accesses lost their setup
    // phase in one simulator, where the deassertion won over the next assertion.
    psel    <= 1'b0;
    penable <= 1'b0;
    @(posedge clk_radio);
  endtask

  // COUNTER READS AFTER THE FIRST INGRESS CUT
  // irq follows IRQ_STATUS by one cycle, so the cut was made at the latest in the cycle
  // before irq is first seen high, and the reads begin 1,024 cycles after that.
  task automatic cut_reads(input longint deadline, input logic [15:0] first, input logic [15:0] second);
    bit seen;
    while (irq !== 1'b1 && cycle < deadline) @(posedge clk_radio);
    seen = irq === 1'b1;
    cqf_cut_seen(cycle, int'(seen));
    if (seen) begin
      apb_access(cycle + 1023, 1'b0, first, 32'h0, 4'h0);
      apb_access(cycle + 1, 1'b0, second, 32'h0, 4'h0);
    end
  endtask

  // SERVO
  // Each pulse runs beside the command thread, which hands it over ahead of the ToD word
  task automatic pulse_pps(input longint pulse_cycle, input longint seconds, input int nanoseconds);
    if (cycle + 1 > pulse_cycle - longint'(tod_lead))
      $fatal(1, "1PPS for cycle %0d issued late", pulse_cycle);
    at_cycle(pulse_cycle - longint'(tod_lead));
    tod_valid <= 1'b1;
    tod_sec   <= seconds[47:0];
    tod_ns    <= nanoseconds;
    @(posedge clk_radio);
    tod_valid <= 1'b0;
    at_cycle(pulse_cycle);
    pps <= 1'b1;
    @(posedge clk_radio);
    pps <= 1'b0;
    cqf_pps_done(pulse_cycle);
    void'(pulses_ahead.pop_front());
    pulses_done++;
  endtask

  // MAC RX MODEL
  int     mac_handle[$];
  longint mac_start [$];

  initial begin : mac_rx
    forever begin
      int handle, beats, nanoseconds;
      longint start, data;
      /* verilator lint_off UNUSEDSIGNAL */
      int keep, last, user;  // the model returns ints, the bus takes their low bits
      longint seconds;
      /* verilator lint_on UNUSEDSIGNAL */
      wait (mac_handle.size() > 0);
      handle = mac_handle.pop_front();
      start  = mac_start.pop_front();
      while (cycle < start) @(posedge clk_radio);
      beats = cqf_frame_beats(handle, seconds, nanoseconds);
      @(posedge clk_mac);
      for (int beat = 0; beat < beats; beat++) begin
        cqf_frame_beat(handle, beat, data, keep, last, user);
        mac_rx_tvalid <= 1'b1;
        mac_rx_tdata  <= data;
        mac_rx_tkeep  <= keep[7:0];
        mac_rx_tlast  <= last[0];
        mac_rx_tuser  <= user[0];
        mac_rx_sof_ts <= beat == 0 ? {seconds[47:0], nanoseconds} : 80'h0;
        do @(posedge clk_mac); while (mac_rx_tready !== 1'b1 && rst_mac_n);
        // The MAC drops its frame when reset itself, and otherwise holds the beat
        // until the block takes it again after its own reset
        if (!rst_mac_n) break;
      end
      mac_rx_tvalid <= 1'b0;
      mac_rx_tlast  <= 1'b0;
      mac_rx_tuser  <= 1'b0;
    end
  end

  // BEAMFORMER MODEL
  int ready_percent = 100;
  int monitor_errors;
  bit holding;
  longint presented;

  initial begin
    bf_tready = 1'b0;
    holding = 1'b0;
    presented = 0;
    monitor_errors = 0;
  end

  always @(posedge clk_radio) begin : beamformer
    longint shown;
    int mismatch;
    shown = holding ? presented : cycle;
    if (!rst_radio_n) holding <= 1'b0;
    else if (bf_tvalid === 1'b1 && bf_tready) begin
      holding <= 1'b0;
      mismatch = cqf_bf_beat(
        shown,
        cycle,
        bf_tdata,
        int'(bf_first),
        int'(bf_tlast),
        int'(bf_stream),
        int'(bf_mu),
        int'(bf_frame),
        int'(bf_subframe),
        int'(bf_slot),
        int'(bf_symbol),
        int'(bf_prb),
        int'(bf_beam)
      );
      if (mismatch != 0) begin
        monitor_errors <= monitor_errors + 1;
        $error("beamformer beat at cycle %0d differs from the model", cycle);
      end
    end else if (bf_tvalid === 1'b1) begin
      holding   <= 1'b1;
      presented <= shown;
    end
    bf_tready <= $urandom_range(99) < ready_percent;
  end

  // FFT AND PRACH SOURCES
  initial begin
    for (int p = 0; p < 2; p++) begin
      cap_tvalid[p]   = 1'b0;
      cap_tdata[p]    = '0;
      cap_tlast[p]    = 1'b0;
      cap_stream[p]   = '0;
      cap_frame[p]    = '0;
      cap_subframe[p] = '0;
      cap_slot[p]     = '0;
      cap_symbol[p]   = '0;
      cap_prb[p]      = '0;
    end
  end

  int source_errors[2] = '{0, 0};

  for (genvar p = 0; p < 2; p++) begin : g_source
    always @(posedge clk_radio) begin
      int valid, last, stream, frame, subframe, slot, symbol, prb;
      bit [127:0] data;
      // From a random start state the first edge is the one that applies the reset
      if (!rst_radio_n && cycle >= 0 && cap_tready[p] === 1'b1) begin
        source_errors[p] <= source_errors[p] + 1;
        $error("capture port %0d ready in reset at cycle %0d", p, cycle);
      end
      cqf_cap_step(p, cycle, int'(cap_tvalid[p] && cap_tready[p] === 1'b1), valid, data, last, stream, frame,
                   subframe, slot, symbol, prb);
      cap_tvalid[p]   <= valid != 0;
      cap_tdata[p]    <= data;
      cap_tlast[p]    <= last != 0;
      cap_stream[p]   <= stream[5:0];
      cap_frame[p]    <= frame[7:0];
      cap_subframe[p] <= subframe[3:0];
      cap_slot[p]     <= slot[3:0];
      cap_symbol[p]   <= symbol[3:0];
      cap_prb[p]      <= prb[8:0];
    end
  end

  // SECTION COMMAND MONITOR
  int ulcmd_errors = 0;
  int ulcmd_ready_percent = 100;

  always @(posedge clk_radio) begin
    if (rst_radio_n && ulcmd_tvalid === 1'b1 && ulcmd_tready) begin
      if (cqf_ulcmd(
              cycle,
              int'(ulcmd_stream),
              int'(ulcmd_section_type),
              int'(ulcmd_frame),
              int'(ulcmd_subframe),
              int'(ulcmd_slot),
              int'(ulcmd_start_symbol),
              int'(ulcmd_num_symbol),
              int'(ulcmd_section_id),
              int'(ulcmd_start_prb),
              int'(ulcmd_num_prb),
              int'(ulcmd_remask),
              int'(ulcmd_beam),
              int'(ulcmd_freq_offset),
              int'(ulcmd_frame_structure),
              int'(ulcmd_time_offset),
              int'(ulcmd_cp_length)
          ) != 0)
        ulcmd_errors <= ulcmd_errors + 1;
    end
    ulcmd_tready <= $urandom_range(99) < ulcmd_ready_percent && cqf_ulcmd_held(cycle) == 0;
  end

  // MAC TX MODEL
  int     tx_errors = 0;
  bit     tx_in_frame = 1'b0;
  bit     tx_holding = 1'b0;
  bit     tx_may_cut = 1'b0;
  bit     tx_must_cut = 1'b0;
  int     tx_radio_edges = 0;  // clk_mac edges since rst_radio_n fell, the last one included
  bit     tx_mac_in_reset = 1'b0;
  longint tx_presented = 0;

  always @(posedge clk_mac) begin : mac_tx
    longint shown;
    int ts_valid, ts_tag, ts_nanoseconds;
    longint ts_seconds;
    int radio_edges;
    bit unfinished;
    bit may_cut;
    bit must_cut;
    shown = tx_holding ? tx_presented : cycle;
    radio_edges = rst_radio_n ? 0 : tx_radio_edges + 1;
    tx_radio_edges <= radio_edges;

    if (!rst_mac_n) begin
      if (!tx_mac_in_reset) begin
        if (tx_in_frame) cqf_mac_tx_cut(cycle);
        cqf_mac_reset(cycle);
      end
      tx_mac_in_reset <= 1'b1;
      tx_in_frame <= 1'b0;
      tx_holding <= 1'b0;
      tx_may_cut <= 1'b0;
      tx_must_cut <= 1'b0;
    end else begin
      tx_mac_in_reset <= 1'b0;
      // A radio reset reaches this side at the second or third edge after it falls. A frame whose
      // last beat is not presented by the second edge may be cut, and one whose last beat is not
      // presented by the third must be. A frame whose first beat is only presented is in flight too,
      // because it cannot be withdrawn.
      unfinished = (tx_in_frame || mac_tx_tvalid === 1'b1) && !(mac_tx_tvalid === 1'b1 && mac_tx_tlast);
      may_cut = tx_may_cut || (radio_edges >= 2 && unfinished);
      must_cut = tx_must_cut || (radio_edges >= 3 && unfinished);
      tx_may_cut <= may_cut;
      tx_must_cut <= must_cut;
      if (mac_tx_tvalid === 1'b1 && mac_tx_tready) begin
        tx_holding <= 1'b0;
        if (mac_tx_tlast && ((mac_tx_tuser === 1'b1 && !may_cut) || (mac_tx_tuser !== 1'b1 && must_cut))) begin
          tx_errors <= tx_errors + 1;
          $error("egress tuser %b at cycle %0d, frame cut by a radio reset may %b must %b", mac_tx_tuser,
                 cycle, may_cut, must_cut);
        end
        void'(cqf_mac_tx_beat(shown, cycle, mac_tx_tdata, int'(mac_tx_tkeep), int'(mac_tx_tlast),
                              int'(mac_tx_tuser === 1'b1), int'(mac_tx_tag), int'(!tx_in_frame)));
        tx_in_frame <= !mac_tx_tlast;
        if (mac_tx_tlast) begin
          tx_may_cut  <= 1'b0;
          tx_must_cut <= 1'b0;
        end
      end else begin
        if (mac_tx_tvalid === 1'b1) begin
          tx_holding   <= 1'b1;
          tx_presented <= shown;
        end
        if (tx_in_frame && mac_tx_tvalid !== 1'b1 && mac_tx_tready) begin
          tx_errors <= tx_errors + 1;
          $error("egress idle cycle inside a frame at cycle %0d", cycle);
        end
      end
    end
    mac_tx_tready <= cqf_mac_tx_ready(cycle) != 0;

    cqf_txts_poll(cycle, ts_valid, ts_tag, ts_seconds, ts_nanoseconds);
    mac_txts_valid <= ts_valid != 0 && rst_mac_n;
    mac_txts_tag   <= ts_tag[7:0];
    mac_txts_ts    <= {ts_seconds[47:0], ts_nanoseconds};
  end

  // WATCHDOG
  longint watchdog = 64'd10_000_000;

  always @(posedge clk_radio) begin
    if (cycle > watchdog) $fatal(1, "watchdog expired at cycle %0d", cycle);
  end

  // COMMANDS
  initial begin : run
    static string test = "end_to_end";
    static string pcap_path = "";
    static int seed = 1;
    int kind, address, data;
    /* verilator lint_off UNUSEDSIGNAL */
    int write, strobe;  // low bits only
    /* verilator lint_on UNUSEDSIGNAL */
    longint when;
    void'($value$plusargs("test=%s", test));
`ifdef VERILATOR
    if (test == "reset_between_edges")
      $fatal(1, "reset_between_edges needs the crossing edge checker, which is bound in the simulator only");
`endif
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("pcap=%s", pcap_path));
    $display("test %s started", test);
    void'($urandom(seed));
    if (cqf_start(test, seed, pcap_path) != 0) $fatal(1, "model could not start test %s", test);
    watchdog = cqf_watchdog();
    ready_percent = cqf_bf_ready_percent();
    tod_lead = cqf_tod_lead();
    ulcmd_ready_percent = cqf_ul_ready(ReadyUlcmd);

    repeat (ResetCycles) @(posedge clk_radio);
    rst_radio_n <= 1'b1;
    rst_mac_n   <= 1'b1;
    cqf_reset_done(cycle + 1, 3);

    forever begin
      // The model applies a step when its pulse is done, and reads a frame when its command is
      // taken, so a command from the pulse on waits for it.
      while (pulses_ahead.size() > 0 && cqf_next_cycle() >= pulses_ahead[0]) begin
        automatic int done_before = pulses_done;
        wait (pulses_done != done_before);
      end
      cqf_next(kind, when, address, write, data, strobe);
      if (kind == CmdEnd) begin
        at_cycle(when);
        break;
      end
      case (kind)
        CmdWait: at_cycle(when);
        CmdApb:  apb_access(when, write[0], address[15:0], data, strobe[3:0]);
        CmdFrame: begin
          mac_handle.push_back(data);
          mac_start.push_back(when);
        end
        CmdPps: begin
          automatic longint pulse_cycle = when;
          /* verilator lint_off UNUSEDSIGNAL */
          automatic longint seconds;  // the ToD bus carries 48 bits of it
          /* verilator lint_on UNUSEDSIGNAL */
          automatic int nanoseconds;
          cqf_tod(seconds, nanoseconds);
          pulses_ahead.push_back(pulse_cycle);
          fork
            pulse_pps(pulse_cycle, seconds, nanoseconds);
          join_none
        end
        CmdReset: begin
          at_cycle(when);
          if (address[0]) rst_radio_n <= 1'b0;
          if (address[1]) rst_mac_n <= 1'b0;
          repeat (data) @(posedge clk_radio);
          rst_radio_n <= 1'b1;
          rst_mac_n   <= 1'b1;
          cqf_reset_done(cycle + 1, address);
        end
        CmdResetAt: begin
          // A reset of rst_radio_n alone falls strobe ps after the next clk_mac edge, any other
          // strobe ps after the clk_radio edge that starts the cycle. Release is as for CmdReset.
          automatic bit radio_alone = address[1:0] == 2'b01;
          at_cycle(when);
          if (strobe < 0 || strobe >= (radio_alone ? MacPeriod : RadioPeriod))
            $fatal(1, "reset offset %0d ps is outside the cycle", strobe);
          if (radio_alone) @(posedge clk_mac);
          #(strobe);
          if (address[0]) rst_radio_n <= 1'b0;
          if (address[1]) rst_mac_n <= 1'b0;
          if (cycle >= when + longint'(data)) $fatal(1, "reset at cycle %0d ends before it starts", when);
          do @(posedge clk_radio); while (cycle + 1 < when + longint'(data));
          rst_radio_n <= 1'b1;
          rst_mac_n   <= 1'b1;
          cqf_reset_done(cycle + 1, address);
        end
        CmdIrq: begin
          at_cycle(when + 1);
          if (cqf_irq_seen(when, int'(irq === 1'b1)) != 0) begin
            errors++;
            $error("irq differs from the model at cycle %0d", when);
          end
        end
        CmdBf: begin
          at_cycle(when);
          ready_percent = data;
        end
        CmdCut: begin
          // The reads run beside the command thread, so they take copies of its arguments
          automatic longint deadline = when + longint'(strobe);
          automatic logic [15:0] first = address[15:0];
          automatic logic [15:0] second = data[15:0];
          at_cycle(when);
          fork
            cut_reads(deadline, first, second);
          join_none
        end
        default: $fatal(1, "unknown command %0d", kind);
      endcase
    end

    if (cqf_finish(cycle) != 0) errors++;
    errors += monitor_errors + ulcmd_errors + tx_errors + source_errors[0] + source_errors[1];
    if (errors != 0) $error("test %s failed with %0d errors", test, errors);
    else $display("test %s passed at cycle %0d", test, cycle);
    $finish;
  end

endmodule
