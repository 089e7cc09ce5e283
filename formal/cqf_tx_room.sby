[tasks]
room
room_reach

[options]
room: mode prove
room: depth 4
room_reach: mode cover
room_reach: depth 40

[engines]
smtbmc yices

[script]
read_slang -I rtl/include --top cqf_tx_room_formal rtl/common/cqf_fifo.v rtl/tx/cqf_tx_ts.v formal/cqf_tx_room_formal.sv
prep -top cqf_tx_room_formal
memory_map
opt -fast

[files]
rtl/include/cqf_defs.vh rtl/include/cqf_defs.vh
rtl/include/cqf_tx.vh rtl/include/cqf_tx.vh
rtl/common/cqf_fifo.v rtl/common/cqf_fifo.v
rtl/tx/cqf_tx_ts.v rtl/tx/cqf_tx_ts.v
formal/cqf_tx_room_formal.sv formal/cqf_tx_room_formal.sv
