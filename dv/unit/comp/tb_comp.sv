module tb_comp;

  import "DPI-C" function int cqf_bfp_compress_prb(
    input shortint values[24],
    input int unsigned comp_hdr,
    input int unsigned remask,
    output byte unsigned out[49]
  );

  // CONSTANTS
  localparam int OUT_BYTES = 49;
  localparam int OUT_W = 8 * OUT_BYTES;
  localparam int HEADER_COUNT = 10;
  localparam logic [7:0] HEADERS[HEADER_COUNT] = '{
      8'h00, 8'h81, 8'h91, 8'hA1, 8'hB1, 8'hC1, 8'hD1, 8'hE1, 8'hF1, 8'h01
  };
  localparam int MAX_REPORTS = 30;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  // DUT PORTS
  logic             comp_in_valid = 1'b0;
  logic             comp_in_ready;
  logic [    127:0] comp_in_data = '0;
  logic             comp_in_last = 1'b0;
  logic [      7:0] comp_in_comp = '0;
  logic [     11:0] comp_in_remask = '0;
  logic             comp_out_valid;
  logic             comp_out_ready = 1'b0;
  logic [OUT_W-1:0] comp_out_data;
  logic [      5:0] comp_out_bytes;

  cqf_ulp_comp dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .comp_in_valid (comp_in_valid),
      .comp_in_ready (comp_in_ready),
      .comp_in_data  (comp_in_data),
      .comp_in_last  (comp_in_last),
      .comp_in_comp  (comp_in_comp),
      .comp_in_remask(comp_in_remask),
      .comp_out_valid(comp_out_valid),
      .comp_out_ready(comp_out_ready),
      .comp_out_data (comp_out_data),
      .comp_out_bytes(comp_out_bytes)
  );

  // ERRORS
  int errors = 0;
  int reports = 0;

  function automatic void fail(string message);
    errors++;
    $error("%0t: %s", $time, message);
    if (errors > 50) $fatal(1, "too many errors");
  endfunction

  // PRB TYPES
  typedef struct {
    shortint     values[24];
    logic [7:0]  comp;
    logic [11:0] remask;
  } prb_t;

  typedef struct {
    prb_t             prb;
    int               index;
    logic [OUT_W-1:0] data;
    int               bytes;
    longint           cycle;  // cycle of the PRB's last beat
  } expect_t;

  prb_t    stimulus[$];
  expect_t expected[$];

  // TEST KNOBS
  int      gap_pct = 0;
  int      ready_pct = 100;
  int      stall_permille = 0;
  bit      full_rate = 1'b0;

  // DRIVER STATE
  prb_t    current;
  bit      have_prb = 1'b0;
  int      beat = 0;
  int      stall_left = 0;
  bit      phase_started = 1'b0;

  // STATISTICS
  longint  cycle = 0;
  int      prbs_in = 0;
  int      prbs_out = 0;
  int      input_stalls = 0;
  longint  latency_min = 0;
  longint  latency_max = 0;
  int      exponent_seen[17][16];
  int      saturated_seen[17];
  int      uncompressed_seen = 0;
  int      masked_seen = 0;
  int      resets = 0;
  int      resets_with_output = 0;
  int      resets_mid_prb = 0;
  int      resets_stalled = 0;

  // HELPERS
  function automatic int width_of(logic [7:0] comp);
    if (comp == 8'h00) return 0;
    return comp[7:4] == 4'd0 ? 16 : int'(comp[7:4]);
  endfunction

  function automatic logic [127:0] beat_data(prb_t prb, int index);
    logic [127:0] data;
    for (int k = 0; k < 4; k++) begin
      data[32*k+:16]    = prb.values[2*(4*index+k)];
      data[32*k+16+:16] = prb.values[2*(4*index+k)+1];
    end
    return data;
  endfunction

  function automatic string bytes_text(logic [OUT_W-1:0] data, int count);
    string text = "";
    for (int b = 0; b < count; b++) text = {text, $sformatf("%02x", data[OUT_W-1-8*b-:8])};
    return text;
  endfunction

  function automatic string prb_text(prb_t prb);
    string text = $sformatf("comp 0x%02x remask 0x%03x values", prb.comp, prb.remask);
    for (int v = 0; v < 24; v++) text = {text, $sformatf(" %0d", prb.values[v])};
    return text;
  endfunction

  // REFERENCE
  function automatic expect_t reference(prb_t prb);
    expect_t     result;
    byte unsigned out[OUT_BYTES];
    int          width = width_of(prb.comp);

    result.prb   = prb;
    result.index = prbs_in;
    result.cycle = cycle;
    result.bytes = cqf_bfp_compress_prb(prb.values, prb.comp, prb.remask, out);
    if (result.bytes != (width == 0 ? 48 : 3 * width + 1))
      fail($sformatf("model gave %0d bytes for comp 0x%02x", result.bytes, prb.comp));
    for (int b = 0; b < OUT_BYTES; b++) result.data[OUT_W-1-8*b-:8] = out[b];

    // stimulus coverage
    if (prb.remask != 12'hFFF) masked_seen++;
    if (width == 0) begin
      uncompressed_seen++;
    end else begin
      int exponent = out[0] & 8'h0F;
      exponent_seen[width][exponent]++;
      for (int v = 0; v < 24; v++) begin
        int value = prb.remask[11-v/2] ? int'(prb.values[v]) : 0;
        if (exponent > 0 && ((value + (1 << (exponent - 1))) >>> exponent) > (1 << (width - 1)) - 1)
          saturated_seen[width]++;
      end
    end
    return result;
  endfunction

  // STIMULUS
  // Returns a value whose magnitude m(v) has at most length bits.
  function automatic shortint value_within(int length);
    int magnitude;
    if (length == 0) return $urandom_range(1) ? shortint'(0) : shortint'(-1);
    magnitude = int'($urandom % (1 << length));
    return $urandom_range(1) ? shortint'(magnitude) : shortint'(-magnitude - 1);
  endfunction

  // Returns a value whose magnitude m(v) has exactly length bits.
  function automatic shortint value_of_length(int length, bit negative);
    int magnitude = 0;
    if (length > 0) magnitude = (1 << (length - 1)) + int'($urandom % (1 << (length - 1)));
    return negative ? shortint'(-magnitude - 1) : shortint'(magnitude);
  endfunction

  function automatic prb_t filled(logic [7:0] comp, logic [11:0] remask, shortint value);
    prb_t prb;
    prb.comp   = comp;
    prb.remask = remask;
    foreach (prb.values[v]) prb.values[v] = value;
    return prb;
  endfunction

  function automatic prb_t scaled(logic [7:0] comp, logic [11:0] remask, int length);
    prb_t prb = filled(comp, remask, 0);
    foreach (prb.values[v]) prb.values[v] = value_within(length);
    return prb;
  endfunction

  function automatic prb_t random_prb();
    prb_t prb;
    logic [11:0] remask;
    int choice = int'($urandom % 10);

    if (choice == 0) remask = 12'h000;
    else if (choice < 4) remask = 12'($urandom);
    else remask = 12'hFFF;
    prb = scaled(HEADERS[$urandom%HEADER_COUNT], remask, int'($urandom % 16));

    // a lone peak, sometimes the rounding carry 2^n - 1
    if ($urandom % 4 == 0) begin
      int length = 1 + int'($urandom % 15);
      int position = int'($urandom % 24);
      if ($urandom % 3 == 0) prb.values[position] = shortint'((1 << length) - 1);
      else prb.values[position] = value_of_length(length, 1'($urandom));
    end
    return prb;
  endfunction

  task automatic add_directed();
    foreach (HEADERS[h]) begin
      logic [7:0] comp = HEADERS[h];
      int width = width_of(comp);
      prb_t prb;

      // extremes
      stimulus.push_back(filled(comp, 12'hFFF, 0));
      stimulus.push_back(filled(comp, 12'hFFF, 16'sh7FFF));
      stimulus.push_back(filled(comp, 12'hFFF, -16'sh8000));
      stimulus.push_back(filled(comp, 12'hFFF, -1));
      stimulus.push_back(filled(comp, 12'hFFF, 1));
      prb = filled(comp, 12'hFFF, 16'sh7FFF);
      for (int v = 1; v < 24; v += 2) prb.values[v] = -16'sh8000;
      stimulus.push_back(prb);
      prb = filled(comp, 12'hFFF, 0);
      prb.values[$urandom%24] = 16'sh4000;
      stimulus.push_back(prb);

      // every exponent, each with a random peak, a saturating peak and both negative edges
      if (width != 0) begin
        for (int exponent = 0; exponent <= 16 - width; exponent++) begin
          int length = exponent == 0 ? int'($urandom % width) : exponent + width - 1;
          for (int kind = 0; kind < 4; kind++) begin
            int position = int'($urandom % 24);
            prb = scaled(comp, 12'hFFF, length);
            case (kind)
              0: prb.values[position] = value_of_length(length, 1'($urandom));
              1: prb.values[position] = shortint'((1 << length) - 1);
              2: prb.values[position] = shortint'(-(1 << length));
              default: if (length < 15) prb.values[position] = shortint'(-(1 << length) - 1);
            endcase
            stimulus.push_back(prb);
          end
        end
      end

      // a masked peak must not set the exponent
      prb = scaled(comp, 12'hFFF, 3);
      prb.values[0] = 16'sh7FFF;
      prb.remask = 12'h7FF;
      stimulus.push_back(prb);
      prb = scaled(comp, 12'hFFF, 15);
      prb.remask = 12'h000;
      stimulus.push_back(prb);
      prb = scaled(comp, 12'hFFF, 12);
      prb.values[23] = -16'sh8000;
      prb.remask = 12'hFFE;
      stimulus.push_back(prb);
    end
  endtask

  // DRIVER AND MONITOR
  // Every signal is sampled on the rising edge and driven just after it.
  task automatic drive_idle();
    comp_in_valid  <= 1'b0;
    comp_in_data   <= {$urandom, $urandom, $urandom, $urandom};
    comp_in_last   <= 1'($urandom);
    comp_in_comp   <= 8'($urandom);
    comp_in_remask <= 12'($urandom);
  endtask

  task automatic drive_beat();
    comp_in_valid  <= 1'b1;
    comp_in_data   <= beat_data(current, beat);
    comp_in_last   <= beat == 2;
    comp_in_comp   <= current.comp;
    comp_in_remask <= current.remask;
  endtask

  task automatic check_output();
    expect_t want = expected.pop_front();
    longint latency = cycle - want.cycle;

    prbs_out++;
    if (comp_out_bytes !== 6'(want.bytes) || comp_out_data !== want.data) begin
      fail($sformatf("PRB %0d differs", want.index));
      if (reports < MAX_REPORTS) begin
        reports++;
        $display("MISMATCH prb %0d %s", want.index, prb_text(want.prb));
        $display("MISMATCH prb %0d expected %0d bytes %s", want.index, want.bytes,
                 bytes_text(want.data, OUT_BYTES));
        $display("MISMATCH prb %0d got      %0d bytes %s", want.index, comp_out_bytes,
                 bytes_text(comp_out_data, OUT_BYTES));
      end
    end
    if (latency_max == 0 || latency < latency_min) latency_min = latency;
    if (latency > latency_max) latency_max = latency;
  endtask

  always @(posedge clk) begin
    if (rst_n) begin
      cycle++;

      // input handshake
      if (comp_in_valid && comp_in_ready) begin
        phase_started = 1'b1;
        if (beat == 2) begin
          expected.push_back(reference(current));
          prbs_in++;
          have_prb = 1'b0;
          beat = 0;
        end else begin
          beat++;
        end
      end else if (comp_in_valid && full_rate && phase_started) begin
        input_stalls++;
      end

      // output handshake
      if (comp_out_valid && expected.size() == 0) fail("comp_out_valid with no PRB outstanding");
      else if (comp_out_valid && comp_out_ready) check_output();

      // next input beat
      if (!(comp_in_valid && !comp_in_ready)) begin
        if (!have_prb && stimulus.size() != 0 && $urandom % 100 >= gap_pct) begin
          current  = stimulus.pop_front();
          have_prb = 1'b1;
          beat     = 0;
        end
        if (have_prb && (beat == 0 || $urandom % 100 >= gap_pct)) drive_beat();
        else drive_idle();
      end

      // next output ready
      if (stall_left > 0) begin
        stall_left--;
        comp_out_ready <= 1'b0;
      end else if (stall_permille != 0 && $urandom % 1000 < stall_permille) begin
        stall_left = 10 + int'($urandom % 90);
        comp_out_ready <= 1'b0;
      end else begin
        comp_out_ready <= $urandom % 100 < ready_pct;
      end
    end
  end

  // HANDSHAKE RULES
  // rst_n is also in each antecedent and consequent because some simulators apply disable iff
  // only when an attempt begins.
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && comp_out_valid && !comp_out_ready |=>
      !rst_n || (comp_out_valid && $stable(comp_out_data) && $stable(comp_out_bytes)))
  else fail("comp_out dropped valid or changed while stalled");

  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && comp_in_valid && !comp_in_ready |=>
      !rst_n || (comp_in_valid && $stable({comp_in_data, comp_in_last, comp_in_comp, comp_in_remask})))
  else fail("bench input dropped valid or changed while stalled");

  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({comp_in_ready, comp_out_valid}))
  else fail("comp_in_ready or comp_out_valid unknown");

  assert property (@(posedge clk) disable iff (!rst_n)
      comp_out_valid |-> !$isunknown({comp_out_data, comp_out_bytes}))
  else fail("comp_out data unknown while valid");

  // RESET CHECKS
  // The first reset is checked from its second edge, because the unit may start without an event
  // on rst_n. Only the first fault of each kind is an error, so the rest of the run still checks
  // data, and the end gives the number of resets that showed it.
  logic reset_held = 1'b0;
  bit   reset_seen = 1'b0;
  bit   ready_counted = 1'b0;
  bit   valid_counted = 1'b0;
  int   resets_ready_high = 0;
  int   resets_valid_high = 0;
  always @(posedge clk) begin
    reset_held <= !rst_n;
    if (rst_n) begin
      reset_seen    = reset_seen || reset_held;
      ready_counted = 1'b0;
      valid_counted = 1'b0;
    end else if (reset_held || reset_seen) begin
      if (comp_in_ready !== 1'b0 && !ready_counted) begin
        ready_counted = 1'b1;
        if (resets_ready_high++ == 0) fail("comp_in_ready not low in reset");
      end
      if (comp_out_valid !== 1'b0 && !valid_counted) begin
        valid_counted = 1'b1;
        if (resets_valid_high++ == 0) fail("comp_out_valid not low in reset");
      end
    end
  end

  // Asserts reset in mid-cycle under traffic and offers a new PRB in the first cycle after it.
  // The bench offers a beat throughout reset, which must not be taken.
  task automatic pulse_reset();
    @(posedge clk);
    #3;
    resets++;
    if (expected.size() != 0) resets_with_output++;
    if (have_prb && beat != 0) resets_mid_prb++;
    if (comp_out_valid && !comp_out_ready) resets_stalled++;
    rst_n          = 1'b0;
    expected.delete();
    have_prb       = 1'b0;
    beat           = 0;
    stall_left     = 0;
    comp_in_valid  = 1'b1;
    comp_in_data   = {$urandom, $urandom, $urandom, $urandom};
    comp_in_last   = 1'($urandom);
    comp_in_comp   = 8'h91;
    comp_in_remask = 12'hFFF;
    comp_out_ready = 1'($urandom);

    repeat (2 + $urandom % 4) @(negedge clk);
    rst_n = 1'b1;
    comp_out_ready = 1'($urandom);
    if (stimulus.size() != 0) begin
      current  = stimulus.pop_front();
      have_prb = 1'b1;
      comp_in_valid  = 1'b1;
      comp_in_data   = beat_data(current, 0);
      comp_in_last   = 1'b0;
      comp_in_comp   = current.comp;
      comp_in_remask = current.remask;
    end else begin
      comp_in_valid = 1'b0;
    end
  endtask

  // PHASES
  task automatic run_phase(string name, int count, int gaps, int ready, int stalls, bit directed,
                           bit with_resets);
    int     errors_before = errors;
    int     in_before = prbs_in;
    int     out_before = prbs_out;
    longint start = cycle;
    longint limit;

    gap_pct        = gaps;
    ready_pct      = ready;
    stall_permille = stalls;
    full_rate      = gaps == 0 && ready == 100 && stalls == 0 && !with_resets;
    phase_started  = 1'b0;
    input_stalls   = 0;
    latency_min    = 0;
    latency_max    = 0;
    if (directed) add_directed();
    for (int k = 0; k < count; k++) stimulus.push_back(random_prb());
    limit = cycle + 60 * (stimulus.size() + 100);

    if (with_resets) begin
      while (stimulus.size() > 20 && cycle < limit) begin
        repeat (20 + $urandom % 300) @(posedge clk);
        pulse_reset();
      end
    end

    while ((stimulus.size() != 0 || have_prb || expected.size() != 0) && cycle < limit) @(posedge clk);
    if (cycle >= limit)
      fail($sformatf("%s stalled with %0d PRBs waiting and %0d outstanding", name, stimulus.size(),
                     expected.size()));

    // quiet tail: nothing more may come out
    stall_permille = 0;
    ready_pct      = 100;
    repeat (50) @(posedge clk);
    if (full_rate && input_stalls != 0)
      fail($sformatf("%s: comp_in_ready low for %0d cycles at full rate", name, input_stalls));
    $display("RESULT phase=%s prbs_in=%0d prbs_out=%0d cycles=%0d latency=%0d..%0d input_stalls=%0d errors=%0d",
             name, prbs_in - in_before, prbs_out - out_before, cycle - start, latency_min, latency_max,
             input_stalls, errors - errors_before);
  endtask

  task automatic check_coverage();
    for (int width = 8; width <= 16; width++) begin
      for (int exponent = 0; exponent <= 16 - width; exponent++)
        if (exponent_seen[width][exponent] == 0)
          fail($sformatf("exponent %0d at width %0d never compressed", exponent, width));
      if (width < 16 && saturated_seen[width] == 0)
        fail($sformatf("no saturated mantissa at width %0d", width));
    end
    if (uncompressed_seen == 0) fail("no uncompressed PRB");
    if (masked_seen == 0) fail("no masked RE");
  endtask

  // MAIN
  initial begin
    string only;
    int count;

    if (!$value$plusargs("prbs=%d", count)) count = 3000;
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (3) @(posedge clk);

    if (!$value$plusargs("test=%s", only)) only = "all";
    if (only == "all" || only == "directed") run_phase("directed", 0, 0, 100, 0, 1'b1, 1'b0);
    if (only == "all" || only == "full_rate") run_phase("full_rate", count, 0, 100, 0, 1'b0, 1'b0);
    if (only == "all" || only == "gaps") run_phase("gaps", count, 30, 100, 0, 1'b0, 1'b0);
    if (only == "all" || only == "backpressure") run_phase("backpressure", count, 0, 60, 0, 1'b0, 1'b0);
    if (only == "all" || only == "mixed") run_phase("mixed", count, 20, 75, 8, 1'b1, 1'b0);
    if (only == "all" || only == "resets") begin
      run_phase("resets", count, 10, 80, 5, 1'b0, 1'b1);
      if (resets_with_output == 0 || resets_mid_prb == 0 || resets_stalled == 0)
        fail($sformatf("resets missed traffic: %0d with output due, %0d inside a PRB, %0d on a stalled output",
                       resets_with_output, resets_mid_prb, resets_stalled));
      $display("RESULT resets=%0d with_output=%0d mid_prb=%0d stalled=%0d ready_high=%0d valid_high=%0d",
               resets, resets_with_output, resets_mid_prb, resets_stalled, resets_ready_high,
               resets_valid_high);
    end
    if (only == "all") check_coverage();

    if (errors != 0) $fatal(1, "test tb_comp failed with %0d errors", errors);
    $display("test tb_comp passed");
    $finish;
  end

endmodule
