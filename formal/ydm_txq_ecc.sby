[tasks]
hazard
reach
keep_bug
merge_bug
hold_bug
waw_bug
fill_refuse_bug
fill_issue_bug
left_bug

[options]
~reach: mode bmc
reach: mode cover
reach: depth 12
hazard: depth 12
keep_bug: depth 12
merge_bug: depth 12
hold_bug: depth 12
waw_bug: depth 12
fill_refuse_bug: depth 12
fill_issue_bug: depth 12
left_bug: depth 12

[engines]
~reach: abc bmc3
reach: smtbmc yices

[script]
read_slang -I include --top ydm_txq_ecc_fv ydm_pkg.sv ydm_age_matrix.sv ydm_txq_rowhit.sv ydm_txq_rd.sv ydm_txq_wr.sv ydm_txq_urg.sv ydm_ecc_cache_window.sv ydm_txq_ins.sv ydm_txq.sv ydm_txq_ecc_fv.sv
prep -top ydm_txq_ecc_fv

[files]
include/ydm_assert.svh ../rtl/include/ydm_assert.svh
../rtl/pkg/ydm_pkg.sv
../rtl/prim/ydm_age_matrix.sv
../rtl/chan/ydm_txq_rowhit.sv
~hold_bug: ../rtl/chan/ydm_txq_rd.sv
hold_bug: ydm_txq_rd.sv ../build/formal/ydm_txq_rd_hold_bug.sv
hazard: ../rtl/chan/ydm_txq_wr.sv
reach: ../rtl/chan/ydm_txq_wr.sv
merge_bug: ../rtl/chan/ydm_txq_wr.sv
hold_bug: ../rtl/chan/ydm_txq_wr.sv
fill_refuse_bug: ../rtl/chan/ydm_txq_wr.sv
left_bug: ../rtl/chan/ydm_txq_wr.sv
keep_bug: ydm_txq_wr.sv ../build/formal/ydm_txq_wr_keep_bug.sv
waw_bug: ydm_txq_wr.sv ../build/formal/ydm_txq_wr_waw_bug.sv
fill_issue_bug: ydm_txq_wr.sv ../build/formal/ydm_txq_wr_fill_issue_bug.sv
../rtl/chan/ydm_txq_urg.sv
../rtl/chan/ydm_ecc_cache_window.sv
hazard: ../rtl/chan/ydm_txq_ins.sv
reach: ../rtl/chan/ydm_txq_ins.sv
keep_bug: ../rtl/chan/ydm_txq_ins.sv
hold_bug: ../rtl/chan/ydm_txq_ins.sv
waw_bug: ../rtl/chan/ydm_txq_ins.sv
fill_refuse_bug: ../rtl/chan/ydm_txq_ins.sv
fill_issue_bug: ../rtl/chan/ydm_txq_ins.sv
merge_bug: ydm_txq_ins.sv ../build/formal/ydm_txq_ins_merge_bug.sv
left_bug: ydm_txq_ins.sv ../build/formal/ydm_txq_ins_left_bug.sv
~fill_refuse_bug: ../rtl/chan/ydm_txq.sv
fill_refuse_bug: ydm_txq.sv ../build/formal/ydm_txq_fill_refuse_bug.sv
ydm_txq_ecc_fv.sv
