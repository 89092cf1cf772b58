+incdir+include
pkg/ydm_pkg.sv
pkg/ydm_ecc_pkg.sv
prim/ydm_reset_sync.sv
prim/ydm_fifo.sv
prim/ydm_fifo_head.sv
prim/ydm_skid.sv
prim/ydm_age_matrix.sv
prim/ydm_rr_arb.sv
prim/ydm_ram_1r1w.sv
port/ydm_port_pkg.sv
port/ydm_addr_map.sv
port/ydm_port_split.sv
port/ydm_port_tags.sv
port/ydm_port_rseq.sv
port/ydm_port_wstage.sv
port/ydm_port_bresp.sv
port/ydm_port.sv
chan/ydm_port_arb.sv
chan/ydm_txq_rowhit.sv
chan/ydm_txq_rd.sv
chan/ydm_txq_wr.sv
chan/ydm_txq_urg.sv
chan/ydm_txq_ins.sv
chan/ydm_txq.sv
chan/ydm_ecc_cache_window.sv
chan/ydm_ecc_cache.sv
chan/ydm_ecc_read.sv
chan/ydm_sched_pick.sv
chan/ydm_sched_ready.sv
chan/ydm_sched_mode.sv
chan/ydm_sched_page.sv
chan/ydm_sched_select.sv
chan/ydm_sched_issue.sv
chan/ydm_sched_progress.sv
chan/ydm_sched.sv
chan/ydm_timing_pkg.sv
chan/ydm_timing_cnt.sv
chan/ydm_timing_bank.sv
chan/ydm_timing.sv
chan/ydm_refresh_credit.sv
chan/ydm_refresh.sv
chan/ydm_seq.sv
chan/ydm_phy_if.sv
chan/ydm_rdret.sv
chan/ydm_wrdata.sv
chan/ydm_counters.sv
chan/ydm_ecc_enc.sv
chan/ydm_ecc_dec.sv
chan/ydm_ecc_read_check.sv
chan/ydm_ecc_counters.sv
chan/ydm_ecc_merge.sv
chan/ydm_ecc_wcheck.sv
chan/ydm_ecc_zero.sv
chan/ydm_channel.sv
regs/ydm_regs_pkg.sv
regs/ydm_regs.sv
regs/ydm_opctl.sv
top/ydm_top.sv
