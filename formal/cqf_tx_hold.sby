[tasks]
hold
reach

[options]
hold: mode prove
hold: depth 12
reach: mode cover
reach: depth 40

[engines]
hold: smtbmc yices
reach: smtbmc yices

[script]
read_slang -I rtl/include --top cqf_tx_hold_formal rtl/common/cqf_ram_1r1w.v rtl/tx/cqf_tx_edf.v rtl/tx/cqf_tx_jobq.v formal/cqf_tx_hold_formal.sv
prep -top cqf_tx_hold_formal
memory_map
opt -fast

[files]
rtl/include/cqf_ul.vh rtl/include/cqf_ul.vh
rtl/include/cqf_tx.vh rtl/include/cqf_tx.vh
rtl/common/cqf_ram_1r1w.v rtl/common/cqf_ram_1r1w.v
rtl/tx/cqf_tx_edf.v rtl/tx/cqf_tx_edf.v
rtl/tx/cqf_tx_jobq.v rtl/tx/cqf_tx_jobq.v
formal/cqf_tx_hold_formal.sv formal/cqf_tx_hold_formal.sv
