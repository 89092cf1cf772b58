[tasks]
hazard
keep_bug
merge_bug

[options]
mode prove
hazard: depth 16
keep_bug: depth 12
merge_bug: depth 12

[engines]
abc pdr

[script]
read_slang -I include --top ydm_txq_ecc_fv ydm_pkg.sv ydm_age_matrix.sv ydm_txq_rowhit.sv ydm_txq_rd.sv ydm_txq_wr.sv ydm_txq_urg.sv ydm_ecc_cache_window.sv ydm_txq_ins.sv ydm_txq.sv ydm_txq_ecc_fv.sv
prep -top ydm_txq_ecc_fv

[files]
include/ydm_assert.svh ../rtl/include/ydm_assert.svh
../rtl/pkg/ydm_pkg.sv
../rtl/prim/ydm_age_matrix.sv
../rtl/chan/ydm_txq_rowhit.sv
../rtl/chan/ydm_txq_rd.sv
~keep_bug: ../rtl/chan/ydm_txq_wr.sv
keep_bug: ydm_txq_wr.sv ../build/formal/ydm_txq_wr_bug.sv
../rtl/chan/ydm_txq_urg.sv
../rtl/chan/ydm_ecc_cache_window.sv
~merge_bug: ../rtl/chan/ydm_txq_ins.sv
merge_bug: ydm_txq_ins.sv ../build/formal/ydm_txq_ins_merge_bug.sv
../rtl/chan/ydm_txq.sv
ydm_txq_ecc_fv.sv
