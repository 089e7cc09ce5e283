current_design cqf_top

# CLOCKS
# Times are in picoseconds, the unit of the standard-cell library.
set radio_period 2034.5
set mac_period 2560

create_clock -name clk_radio -period $radio_period [get_ports clk_radio]
create_clock -name clk_mac -period $mac_period [get_ports clk_mac]

# PORT GROUPS
set mac_ports {rst_mac_n mac_*}
set radio_ports {rst_radio_n bf_* fft_* prach_* ulcmd_* tod_* pps psel penable pwrite paddr* pwdata* pstrb* pprot* pready prdata* pslverr irq}

set mac_inputs [get_ports -filter "direction == input" $mac_ports]
set mac_outputs [get_ports -filter "direction == output" $mac_ports]
set radio_inputs [get_ports -filter "direction == input" $radio_ports]
set radio_outputs [get_ports -filter "direction == output" $radio_ports]

# IO DELAYS
# The maximum is a fifth of the period, left to the logic outside the block.
# The minimum is the clock-to-output time of a launching register.
set io_share 0.2
set io_min 40

set_input_delay -max [expr {$radio_period * $io_share}] -clock clk_radio $radio_inputs
set_input_delay -min $io_min -clock clk_radio $radio_inputs
set_output_delay -max [expr {$radio_period * $io_share}] -clock clk_radio $radio_outputs
set_output_delay -min $io_min -clock clk_radio $radio_outputs

set_input_delay -max [expr {$mac_period * $io_share}] -clock clk_mac $mac_inputs
set_input_delay -min $io_min -clock clk_mac $mac_inputs
set_output_delay -max [expr {$mac_period * $io_share}] -clock clk_mac $mac_outputs
set_output_delay -min $io_min -clock clk_mac $mac_outputs

# RESETS
# Both resets reach their flops unbuffered until the reset trees are built in
# placement, so only data pins are timed here. Every reset is released
# through a synchronizer in its own domain.
set_false_path -from [get_ports {rst_mac_n rst_radio_n}]

# DESIGN RULES
set_max_fanout 24 [current_design]

# CROSSING FIFOS
# Every asynchronous FIFO instance has afifo in its name.
# The pointers cross in Gray code, so one bit moves per push or pop and only
# the skew between bits matters. It is held under one radio period. Hold is
# not checked between the unrelated clocks.
set wr_gray [get_cells -hierarchical *afifo*.wr_gray_q*]
set rd_gray [get_cells -hierarchical *afifo*.rd_gray_q*]
set wr_gray_sync [get_cells -hierarchical *afifo*.u_sync_wr_ptr.sync_q?0?*]
set rd_gray_sync [get_cells -hierarchical *afifo*.u_sync_rd_ptr.sync_q?0?*]

set_max_delay -ignore_clock_latency $radio_period -from $wr_gray -to $wr_gray_sync
set_max_delay -ignore_clock_latency $radio_period -from $rd_gray -to $rd_gray_sync
set_false_path -hold -from $wr_gray -to $wr_gray_sync
set_false_path -hold -from $rd_gray -to $rd_gray_sync

# The ingress overflow count crosses the same way, in Gray code.
set ovf_gray [get_cells -hierarchical *u_wr.wr_ovf_gray*]
set ovf_gray_sync [get_cells -hierarchical *u_ovf.u_sync.sync_q?0?*]

set_max_delay -ignore_clock_latency $radio_period -from $ovf_gray -to $ovf_gray_sync
set_false_path -hold -from $ovf_gray -to $ovf_gray_sync

# Each side of a crossing hands its reset request and its reset state to the
# other side as levels that hold until that side has answered, so one radio
# period into the first synchronizer flop is enough.
set xrst_levels [get_cells -hierarchical {*u_xrst_*.req_q* *u_xrst_*.state_q*}]
set xrst_sync [get_cells -hierarchical {*u_xrst_*.req_sync_q* *u_xrst_*.u_sync_state.sync_q?0?*}]

set_max_delay -ignore_clock_latency $radio_period -from $xrst_levels -to $xrst_sync
set_false_path -hold -from $xrst_levels -to $xrst_sync

# The egress quiet flag is a level that holds for the whole quiet time after a
# MAC reset, so one radio period into the first synchronizer flop is enough.
set quiet_flag [get_cells -hierarchical *u_mac.tx_quiet*]
set quiet_sync [get_cells -hierarchical *u_quiet_sync.sync_q?0?*]

set_max_delay -ignore_clock_latency $radio_period -from $quiet_flag -to $quiet_sync
set_false_path -hold -from $quiet_flag -to $quiet_sync

# A FIFO word is read on the other clock only after its write pointer has
# passed the synchronizer, three read cycles or more after the write. One radio
# period, the shorter of the two, from the storage flops is therefore enough.
set afifo_words [get_cells -hierarchical *afifo*.store_q*]

set_max_delay -ignore_clock_latency $radio_period -from $afifo_words
set_false_path -hold -from $afifo_words

# RESET TREES
# Each synchronized reset reaches thousands of flops with no buffer tree until
# placement builds one, so its recovery and removal checks are left out here.
# Set CQF_TIME_RESETS for a timing run after the reset trees are built.
if {![info exists ::env(CQF_TIME_RESETS)]} {
  set reset_syncs [get_cells -hierarchical *rst*.out_q*]
  set_false_path -from $reset_syncs -to [all_registers -async_pins]
}
