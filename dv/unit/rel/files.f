-Irtl/include
rtl/common/cqf_fifo.v
rtl/common/cqf_ram_1r1w.v
rtl/rel/cqf_rel_edges.v
rtl/rel/cqf_rel_pub.v
rtl/rel/cqf_rel_prev.v
rtl/rel/cqf_rel_region.v
rtl/rel/cqf_rel_next.v
rtl/rel/cqf_rel_sched.v
rtl/rel/cqf_rel_tree.v
rtl/rel/cqf_rel_jobq.v
rtl/rel/cqf_rel_fetch.v
rtl/rel/cqf_rel_blocks.v
rtl/rel/cqf_rel_dec.v
rtl/rel/cqf_rel_unpack.v
rtl/rel/cqf_rel.v
dv/checkers/cqf_rel_chk.sv
dv/unit/rel/tb_rel.sv
