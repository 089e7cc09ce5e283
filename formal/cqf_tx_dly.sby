[tasks]
launch
reach

[options]
launch: mode prove
launch: depth 12
reach: mode cover
reach: depth 24

[engines]
launch: smtbmc yices
reach: smtbmc yices

[script]
read_slang -I rtl/include --top cqf_tx_dly_formal rtl/common/cqf_fifo.v rtl/common/cqf_add_cs.v rtl/tx/cqf_tx_dly.v formal/cqf_tx_dly_formal.sv
prep -top cqf_tx_dly_formal
memory_map
opt -fast

[files]
rtl/include/cqf_defs.vh rtl/include/cqf_defs.vh
rtl/include/cqf_tx.vh rtl/include/cqf_tx.vh
rtl/common/cqf_fifo.v rtl/common/cqf_fifo.v
rtl/common/cqf_add_cs.v rtl/common/cqf_add_cs.v
rtl/tx/cqf_tx_dly.v rtl/tx/cqf_tx_dly.v
formal/cqf_tx_dly_formal.sv formal/cqf_tx_dly_formal.sv
