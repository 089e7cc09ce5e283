// eAxC entries, stream registers and downstream latencies, with their write guards.
module cqf_csr_tables (
    input  wire          clk,
    input  wire          rst_n,
    // setup phase
    input  wire          tab_setup,
    input  wire          pwrite,
    input  wire [   7:2] paddr,
    input  wire [  31:0] pwdata,
    input  wire          tab_in_eaxc_dl,
    input  wire          tab_in_eaxc_ul,
    input  wire          tab_in_stream,
    input  wire          tab_in_stream_ul,
    input  wire          tab_in_latency,
    // wait cycle
    input  wire          flush_busy,
    input  wire [  19:0] wset_room,
    input  wire [   2:0] wset_mu_ok,
    input  wire [   2:0] wset_ul_mu_ok,
    output wire          tab_guard_bad,
    // access phase
    input  wire [   7:2] acc_addr,
    input  wire          acc_in_eaxc_dl,
    input  wire          acc_in_eaxc_ul,
    input  wire          acc_in_stream,
    input  wire          acc_in_stream_ul,
    input  wire          acc_in_latency,
    input  wire          wr_eaxc_dl,
    input  wire          wr_eaxc_ul,
    input  wire          wr_stream,
    input  wire          wr_stream_ul,
    input  wire          wr_latency,
    output reg  [  31:0] tab_value,
    // configuration
    output wire [ 511:0] cfg_eaxc_dl,
    output wire [ 511:0] cfg_eaxc_ul,
    output wire [  63:0] tab_stream_dl_en,    // as the registers enable them
    output wire [ 575:0] cfg_stream_dl_nprb,
    output wire [1279:0] cfg_latency_dl,
    output wire [  63:0] cfg_stream_ul_en,
    output wire [ 575:0] cfg_stream_ul_nprb
);

  `include "cqf_defs.vh"
  `include "cqf_regs.vh"
  `include "cqf_csr.vh"

  localparam integer WORD_W = 32;

  // TABLES
  reg [WORD_W-1:0] eaxc_dl_q[0:CQF_NUM_EAXC-1];
  reg [WORD_W-1:0] eaxc_ul_q[0:CQF_NUM_EAXC-1];
  reg [CQF_NUM_PRB_W-1:0] stream_nprb_q[0:CQF_NUM_STREAM-1];
  reg [CQF_NUM_STREAM-1:0] stream_en_q;
  reg [CQF_LATENCY_W-1:0] latency_q[0:CQF_NUM_STREAM-1];
  reg [CQF_NUM_PRB_W-1:0] stream_ul_nprb_q[0:CQF_NUM_STREAM-1];
  reg [CQF_NUM_STREAM-1:0] stream_ul_en_q;

  wire [CQF_NUM_PRB_W-1:0] wr_nprb = pwdata[CQF_NUM_PRB_W-1:0];

  // GUARD OPERANDS
  // The guards of a write are judged in its wait cycle. The table entries they
  // read are picked by the address and registered in the setup phase, because
  // only APB writes change them. The flush and the window set limits change on
  // their own and are taken as they stand in the wait cycle.
  wire [CQF_EAXC_IDX_W-1:0] entry_index = paddr[5:2];
  wire [CQF_STREAM_W-1:0] stream_index = paddr[7:2];
  wire [CQF_EAXC_IDX_W-1:0] stream_entry = stream_index[CQF_STREAM_W-1:2];
  wire [1:0] stream_mu = stream_index[1:0];
  wire [CQF_EAXC_IDX_W-1:0] guard_entry = tab_in_stream ? stream_entry : entry_index;
  wire [WORD_W-1:0] stream_eaxc = eaxc_dl_q[stream_entry];
  wire [WORD_W-1:0] stream_eaxc_ul = eaxc_ul_q[stream_entry];
  wire [3:0] stream_eaxc_mask = {1'b0, stream_eaxc[CQF_EAXC_F_MUMASK_LO+:3]};
  wire [3:0] stream_eaxc_ul_mask = {1'b0, stream_eaxc_ul[CQF_EAXC_F_MUMASK_LO+:3]};
  wire [2:0] stream_mu_onehot = 3'b001 << stream_mu;
  wire stream_turns_on = pwdata[CQF_STREAM_F_EN] && stream_eaxc[CQF_EAXC_F_EN] &&
      stream_eaxc_mask[stream_mu] && !tab_stream_dl_en[stream_index];
  wire ul_stream_turns_on = pwdata[CQF_STREAM_F_EN] && stream_eaxc_ul[CQF_EAXC_F_EN] &&
      stream_eaxc_ul_mask[stream_mu] && !cfg_stream_ul_en[stream_index];

  reg [2:0] eaxc_turns_on;
  reg [2:0] ul_eaxc_turns_on;
  integer m;

  always @(*) begin
    for (m = 0; m < 3; m = m + 1) begin
      eaxc_turns_on[m] = pwdata[CQF_EAXC_F_EN] && pwdata[CQF_EAXC_F_MUMASK_LO+m] &&
          stream_en_q[{entry_index, m[1:0]}] && !tab_stream_dl_en[{entry_index, m[1:0]}];
      ul_eaxc_turns_on[m] = pwdata[CQF_EAXC_F_EN] && pwdata[CQF_EAXC_F_MUMASK_LO+m] &&
          stream_ul_en_q[{entry_index, m[1:0]}] && !cfg_stream_ul_en[{entry_index, m[1:0]}];
    end
  end

  wire [2:0] dl_turns_on = tab_in_stream ? (stream_mu_onehot & {3{stream_turns_on}}) :
      tab_in_eaxc_dl ? eaxc_turns_on : 3'b000;
  wire [2:0] ul_turns_on = tab_in_stream_ul ? (stream_mu_onehot & {3{ul_stream_turns_on}}) :
      tab_in_eaxc_ul ? ul_eaxc_turns_on : 3'b000;
  wire nprb_change = tab_in_stream && (wr_nprb != stream_nprb_q[stream_index]);

  reg [2:0] guard_dl_on_q;  // streams of the entry that the write enables
  reg [2:0] guard_ul_on_q;
  reg [CQF_LATENCY_W-1:0] guard_latency_q[0:2];
  reg guard_nprb_q;  // the write changes NUM_PRB
  reg guard_enabled_q;  // the addressed stream is enabled
  reg guard_locked_q;  // latency write to a stream whose enable is set

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      guard_dl_on_q   <= 3'b000;
      guard_ul_on_q   <= 3'b000;
      guard_nprb_q    <= 1'b0;
      guard_enabled_q <= 1'b0;
      guard_locked_q  <= 1'b0;
    end else if (tab_setup) begin
      guard_dl_on_q   <= pwrite ? dl_turns_on : 3'b000;
      guard_ul_on_q   <= pwrite ? ul_turns_on : 3'b000;
      guard_nprb_q    <= pwrite && nprb_change;
      guard_enabled_q <= tab_stream_dl_en[stream_index];
      guard_locked_q  <= pwrite && tab_in_latency && stream_en_q[stream_index];
    end
  end

  always @(posedge clk) begin
    if (tab_setup) begin
      for (m = 0; m < 3; m = m + 1) begin
        guard_latency_q[m] <= latency_q[{guard_entry, m[1:0]}];
      end
    end
  end

  // WRITE GUARDS
  wire [2:0] guard_fits;

  genvar g;
  generate
    for (g = 0; g < 3; g = g + 1) begin : g_fits
      assign guard_fits[g] = wset_mu_ok[g] && (guard_latency_q[g] <= wset_room);
    end
  endgenerate

  assign tab_guard_bad = |(guard_dl_on_q & ({3{flush_busy}} | ~guard_fits)) ||
      (guard_nprb_q && (guard_enabled_q || flush_busy)) || guard_locked_q ||
      |(guard_ul_on_q & ~wset_ul_mu_ok);

  // READ
  // The table reads are ORed, because their address ranges exclude each other
  // and a priority chain puts every table behind the others.
  wire [CQF_EAXC_IDX_W-1:0] acc_entry = acc_addr[5:2];
  wire [  CQF_STREAM_W-1:0] acc_stream = acc_addr[7:2];

  always @(*) begin
    tab_value = {WORD_W{1'b0}};
    if (acc_in_eaxc_dl) begin
      tab_value = tab_value | eaxc_dl_q[acc_entry];
    end
    if (acc_in_eaxc_ul) begin
      tab_value = tab_value | eaxc_ul_q[acc_entry];
    end
    if (acc_in_stream) begin
      tab_value[CQF_NUM_PRB_W-1:0] = tab_value[CQF_NUM_PRB_W-1:0] | stream_nprb_q[acc_stream];
      tab_value[CQF_STREAM_F_EN]   = tab_value[CQF_STREAM_F_EN] | stream_en_q[acc_stream];
    end
    if (acc_in_stream_ul) begin
      tab_value[CQF_NUM_PRB_W-1:0] = tab_value[CQF_NUM_PRB_W-1:0] | stream_ul_nprb_q[acc_stream];
      tab_value[CQF_STREAM_F_EN]   = tab_value[CQF_STREAM_F_EN] | stream_ul_en_q[acc_stream];
    end
    if (acc_in_latency) begin
      tab_value[CQF_LATENCY_W-1:0] = tab_value[CQF_LATENCY_W-1:0] | latency_q[acc_stream];
    end
  end

  // EAXC TABLES
  integer i;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (i = 0; i < CQF_NUM_EAXC; i = i + 1) begin
        eaxc_dl_q[i] <= {WORD_W{1'b0}};
        eaxc_ul_q[i] <= {WORD_W{1'b0}};
      end
    end else begin
      if (wr_eaxc_dl) begin
        eaxc_dl_q[acc_entry] <= pwdata & CSR_EAXC_MASK;
      end
      if (wr_eaxc_ul) begin
        eaxc_ul_q[acc_entry] <= pwdata & CSR_EAXC_MASK;
      end
    end
  end

  // STREAMS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stream_en_q <= {CQF_NUM_STREAM{1'b0}};
      for (i = 0; i < CQF_NUM_STREAM; i = i + 1) begin
        stream_nprb_q[i] <= {CQF_NUM_PRB_W{1'b0}};
        latency_q[i]     <= {CQF_LATENCY_W{1'b0}};
      end
    end else begin
      if (wr_stream) begin
        stream_nprb_q[acc_stream] <= wr_nprb;
        stream_en_q[acc_stream]   <= pwdata[CQF_STREAM_F_EN];
      end
      if (wr_latency) begin
        latency_q[acc_stream] <= pwdata[CQF_LATENCY_W-1:0];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stream_ul_en_q <= {CQF_NUM_STREAM{1'b0}};
      for (i = 0; i < CQF_NUM_STREAM; i = i + 1) begin
        stream_ul_nprb_q[i] <= {CQF_NUM_PRB_W{1'b0}};
      end
    end else if (wr_stream_ul) begin
      stream_ul_nprb_q[acc_stream] <= wr_nprb;
      stream_ul_en_q[acc_stream]   <= pwdata[CQF_STREAM_F_EN];
    end
  end

  // CONFIGURATION OUTPUTS
  generate
    for (g = 0; g < CQF_NUM_EAXC; g = g + 1) begin : g_eaxc
      assign cfg_eaxc_dl[g*WORD_W+:WORD_W] = eaxc_dl_q[g];
      assign cfg_eaxc_ul[g*WORD_W+:WORD_W] = eaxc_ul_q[g];
    end
    for (g = 0; g < CQF_NUM_STREAM; g = g + 1) begin : g_stream
      if ((g % 4) == 3) begin : g_reserved
        assign tab_stream_dl_en[g] = 1'b0;
        assign cfg_stream_ul_en[g] = 1'b0;
      end else begin : g_used
        assign tab_stream_dl_en[g] = stream_en_q[g] && eaxc_dl_q[g/4][CQF_EAXC_F_EN] &&
            eaxc_dl_q[g/4][CQF_EAXC_F_MUMASK_LO+(g%4)];
        assign cfg_stream_ul_en[g] = stream_ul_en_q[g] && eaxc_ul_q[g/4][CQF_EAXC_F_EN] &&
            eaxc_ul_q[g/4][CQF_EAXC_F_MUMASK_LO+(g%4)];
      end
      assign cfg_stream_dl_nprb[g*CQF_NUM_PRB_W+:CQF_NUM_PRB_W] = stream_nprb_q[g];
      assign cfg_stream_ul_nprb[g*CQF_NUM_PRB_W+:CQF_NUM_PRB_W] = stream_ul_nprb_q[g];
      assign cfg_latency_dl[g*CQF_LATENCY_W+:CQF_LATENCY_W]     = latency_q[g];
    end
  endgenerate

endmodule
