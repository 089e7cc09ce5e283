+incdir+rtl/include
rtl/common/cqf_afifo.v
rtl/common/cqf_fifo.v
rtl/common/cqf_fifo_wide.v
rtl/common/cqf_ram_1r1w.v
rtl/common/cqf_ram_sp.v
rtl/common/cqf_rst_sync.v
rtl/common/cqf_skid.v
rtl/common/cqf_sync.v
rtl/common/cqf_xrst.v
rtl/common/cqf_add_cs.v
rtl/time/cqf_ns2cyc.v
rtl/time/cqf_time_hold.v
rtl/time/cqf_time_derive.v
rtl/time/cqf_time.v
rtl/rx/cqf_rx.v
rtl/rx/cqf_rx_seq.v
rtl/rx/cqf_rx_event.v
rtl/rx/cqf_rx_ovf.v
rtl/rx/cqf_rx_check.v
rtl/rx/cqf_rx_out.v
rtl/rx/cqf_rx_parse.v
rtl/rx/cqf_rx_wr.v
rtl/win/cqf_win.v
rtl/win/cqf_win_resolve.v
rtl/cpl/cqf_cpl.v
rtl/cpl/cqf_cpl_event.v
rtl/cpl/cqf_cpl_start.v
rtl/cpl/cqf_cpl_parse.v
rtl/cpl/cqf_cpl_table.v
rtl/cpl/cqf_cpl_word.v
rtl/ulc/cqf_ulc_rows.v
rtl/ulc/cqf_ulc_event.v
rtl/ulc/cqf_ulc.v
rtl/ulc/cqf_ulc_cmd.v
rtl/ulc/cqf_ulc_overlap.v
rtl/upl/cqf_upl.v
rtl/upl/cqf_upl_event.v
rtl/upl/cqf_upl_move.v
rtl/upl/cqf_upl_opq.v
rtl/upl/cqf_upl_parse.v
rtl/upl/cqf_upl_resolve.v
rtl/upl/cqf_upl_window.v
rtl/buf/cqf_buf_admit.v
rtl/buf/cqf_buf_cmd.v
rtl/buf/cqf_buf_pend.v
rtl/buf/cqf_buf_stale.v
rtl/buf/cqf_buf.v
rtl/buf/cqf_buf_credq.v
rtl/buf/cqf_buf_flush.v
rtl/buf/cqf_buf_list.v
rtl/buf/cqf_buf_rd.v
rtl/buf/cqf_buf_store.v
rtl/buf/cqf_buf_wdata.v
rtl/rel/cqf_rel.v
rtl/rel/cqf_rel_dec.v
rtl/rel/cqf_rel_unpack.v
rtl/rel/cqf_rel_fetch.v
rtl/rel/cqf_rel_blocks.v
rtl/rel/cqf_rel_edges.v
rtl/rel/cqf_rel_pub.v
rtl/rel/cqf_rel_prev.v
rtl/rel/cqf_rel_region.v
rtl/rel/cqf_rel_next.v
rtl/rel/cqf_rel_sched.v
rtl/rel/cqf_rel_tree.v
rtl/rel/cqf_rel_jobq.v
rtl/ulp/cqf_ulp_bld_ring.v
rtl/ulp/cqf_ulp_bld_plan.v
rtl/ulp/cqf_ulp_bld_read.v
rtl/ulp/cqf_ulp_bld_emit.v
rtl/ulp/cqf_ulp_bld.v
rtl/tx/cqf_tx_jobq.v
rtl/tx/cqf_tx_edf.v
rtl/tx/cqf_tx_store.v
rtl/tx/cqf_tx_mac.v
rtl/tx/cqf_tx_ts.v
rtl/tx/cqf_tx_dly.v
rtl/tx/cqf_tx_dts.v
rtl/tx/cqf_tx.v
rtl/owd/cqf_owd_parse.v
rtl/owd/cqf_owd_div.v
rtl/owd/cqf_owd_launch.v
rtl/owd/cqf_owd_queues.v
rtl/owd/cqf_owd_frame.v
rtl/owd/cqf_owd_res.v
rtl/owd/cqf_owd_calc.v
rtl/owd/cqf_owd_pick.v
rtl/owd/cqf_owd_seq.v
rtl/owd/cqf_owd.v
rtl/ulp/cqf_ulp_comp.v
rtl/ulp/cqf_ulp_cap_in.v
rtl/ulp/cqf_ulp_cap_sel.v
rtl/ulp/cqf_ulp_cap_pack.v
rtl/ulp/cqf_ulp_cap_wr.v
rtl/ulp/cqf_ulp_cap.v
rtl/csr/cqf_csr_regs.v
rtl/csr/cqf_csr_tables.v
rtl/csr/cqf_csr.v
rtl/csr/cqf_csr_cnt.v
rtl/csr/cqf_csr_wset.v
rtl/top/cqf_top.v
