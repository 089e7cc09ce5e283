[tasks]
step
step_reach

[options]
step: mode prove
step: depth 4
step_reach: mode cover
step_reach: depth 40

[engines]
smtbmc yices

[script]
step: read_slang -I rtl/include --top cqf_tx_step_formal rtl/common/cqf_ram_1r1w.v rtl/common/cqf_fifo.v rtl/common/cqf_add_cs.v rtl/time/cqf_time_hold.v rtl/tx/cqf_tx_dly.v rtl/tx/cqf_tx_store.v formal/cqf_tx_step_formal.sv
step_reach: read_slang -I rtl/include --top cqf_tx_step_formal -G LEAD=16 -G GRACE=4 rtl/common/cqf_ram_1r1w.v rtl/common/cqf_fifo.v rtl/common/cqf_add_cs.v rtl/time/cqf_time_hold.v rtl/tx/cqf_tx_dly.v rtl/tx/cqf_tx_store.v formal/cqf_tx_step_formal.sv
prep -top cqf_tx_step_formal
memory_map
opt -fast

[files]
rtl/include/cqf_defs.vh rtl/include/cqf_defs.vh
rtl/include/cqf_tx.vh rtl/include/cqf_tx.vh
rtl/common/cqf_ram_1r1w.v rtl/common/cqf_ram_1r1w.v
rtl/common/cqf_fifo.v rtl/common/cqf_fifo.v
rtl/common/cqf_add_cs.v rtl/common/cqf_add_cs.v
rtl/time/cqf_time_hold.v rtl/time/cqf_time_hold.v
rtl/tx/cqf_tx_dly.v rtl/tx/cqf_tx_dly.v
rtl/tx/cqf_tx_store.v rtl/tx/cqf_tx_store.v
formal/cqf_tx_step_formal.sv formal/cqf_tx_step_formal.sv
