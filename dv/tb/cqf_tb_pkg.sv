`timescale 1ps / 1ps

package cqf_tb_pkg;

  // COMMAND KINDS
  localparam int CmdEnd = 0;
  localparam int CmdWait = 1;
  localparam int CmdApb = 2;
  localparam int CmdFrame = 3;
  localparam int CmdPps = 4;
  localparam int CmdReset = 5;
  localparam int CmdIrq = 6;
  localparam int CmdBf = 7;
  localparam int CmdCut = 8;
  localparam int CmdResetAt = 9;

  // MODEL AND SCENARIO
  import "DPI-C" function int cqf_start(
    input string test,
    input int seed,
    input string pcap_path
  );
  import "DPI-C" function longint cqf_watchdog();
  import "DPI-C" function int cqf_bf_ready_percent();
  import "DPI-C" function void cqf_next(
    output int kind,
    output longint cycle,
    output int address,
    output int write,
    output int data,
    output int strobe
  );
  import "DPI-C" function void cqf_tod(
    output longint seconds,
    output int nanoseconds
  );
  import "DPI-C" function void cqf_pps_done(input longint cycle);
  import "DPI-C" function int cqf_tod_lead();
  import "DPI-C" function longint cqf_next_cycle();
  import "DPI-C" function int cqf_frame_beats(
    input int handle,
    output longint seconds,
    output int nanoseconds
  );
  import "DPI-C" function void cqf_frame_beat(
    input int handle,
    input int beat,
    output longint data,
    output int keep,
    output int last,
    output int user
  );
  import "DPI-C" function int cqf_apb_done(
    input longint cycle,
    input int address,
    input int write,
    input int data,
    input int rdata,
    input int slverr,
    input int waits
  );
  import "DPI-C" function int cqf_irq_seen(
    input longint cycle,
    input int level
  );
  import "DPI-C" function int cqf_bf_beat(
    input longint presented,
    input longint accepted,
    input bit [127:0] data,
    input int first,
    input int last,
    input int stream,
    input int mu,
    input int frame,
    input int subframe,
    input int slot,
    input int symbol,
    input int prb,
    input int beam
  );
  import "DPI-C" function void cqf_reset_done(
    input longint cycle,
    input int domains
  );
  import "DPI-C" function int cqf_finish(input longint cycle);
  import "DPI-C" function void cqf_cut_seen(
    input longint cycle,
    input int seen
  );

  // UPLINK MODELS
  localparam int ReadyUlcmd = 0;
  localparam int ReadyMac = 1;
  import "DPI-C" function int cqf_ul_ready(input int which);
  import "DPI-C" function int cqf_ulcmd_held(input longint cycle);
  import "DPI-C" function void cqf_cap_step(
    input int port,
    input longint cycle,
    input int taken,
    output int valid,
    output bit [127:0] data,
    output int last,
    output int stream,
    output int frame,
    output int subframe,
    output int slot,
    output int symbol,
    output int prb
  );
  import "DPI-C" function int cqf_ulcmd(
    input longint cycle,
    input int stream,
    input int section_type,
    input int frame,
    input int subframe,
    input int slot,
    input int start_symbol,
    input int num_symbol,
    input int section_id,
    input int start_prb,
    input int num_prb,
    input int remask,
    input int beam,
    input int freq_offset,
    input int frame_structure,
    input int time_offset,
    input int cp_length
  );
  import "DPI-C" function int cqf_mac_tx_ready(input longint cycle);
  import "DPI-C" function int cqf_mac_tx_beat(
    input longint presented,
    input longint accepted,
    input longint data,
    input int keep,
    input int last,
    input int user,
    input int tag,
    input int first
  );
  import "DPI-C" function void cqf_mac_tx_cut(input longint cycle);
  import "DPI-C" function void cqf_mac_reset(input longint cycle);
  import "DPI-C" function void cqf_txts_poll(
    input longint cycle,
    output int valid,
    output int tag,
    output longint seconds,
    output int nanoseconds
  );

endpackage
