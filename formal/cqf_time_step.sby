[tasks]
step

[options]
step: mode prove
step: depth 2

[engines]
smtbmc yices

[script]
read_slang -I rtl/include --top cqf_time_step_formal rtl/common/cqf_add_cs.v rtl/time/cqf_ns2cyc.v rtl/time/cqf_time_hold.v rtl/time/cqf_time_derive.v rtl/time/cqf_time.v formal/cqf_time_step_formal.sv
prep -top cqf_time_step_formal

[files]
rtl/include/cqf_defs.vh rtl/include/cqf_defs.vh
rtl/include/cqf_time.vh rtl/include/cqf_time.vh
rtl/common/cqf_add_cs.v rtl/common/cqf_add_cs.v
rtl/time/cqf_ns2cyc.v rtl/time/cqf_ns2cyc.v
rtl/time/cqf_time_hold.v rtl/time/cqf_time_hold.v
rtl/time/cqf_time_derive.v rtl/time/cqf_time_derive.v
rtl/time/cqf_time.v rtl/time/cqf_time.v
formal/cqf_time_step_formal.sv formal/cqf_time_step_formal.sv
