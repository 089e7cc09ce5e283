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

endpackage
