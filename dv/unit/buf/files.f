-Irtl/include
rtl/common/cqf_fifo.v
rtl/common/cqf_skid.v
rtl/common/cqf_ram_1r1w.v
rtl/common/cqf_ram_sp.v
rtl/buf/cqf_buf_list.v
rtl/buf/cqf_buf_credq.v
rtl/buf/cqf_buf_wdata.v
rtl/buf/cqf_buf_rd.v
rtl/buf/cqf_buf_store.v
rtl/buf/cqf_buf_flush.v
rtl/buf/cqf_buf_admit.v
rtl/buf/cqf_buf_cmd.v
rtl/buf/cqf_buf_pend.v
rtl/buf/cqf_buf_stale.v
rtl/buf/cqf_buf.v
dv/checkers/cqf_buf_chk.sv
dv/checkers/cqf_buf_flush_chk.sv
dv/unit/buf/tb_buf.sv
