[tasks]
order
stage
depend
data
drain
wait
bug

[options]
mode prove
stage: depth 3
depend: depth 2
data: depth 3
wait: mode bmc
wait: depth 40
bug: mode bmc
bug: depth 12

[engines]
order: abc pdr
stage: smtbmc yices
depend: smtbmc bitwuzla
data: smtbmc yices
drain: abc pdr
wait: smtbmc yices
bug: smtbmc yices

[script]
order: read_slang -I include -G TASK=0 --top ydm_txq_fv ydm_pkg.sv ydm_age_matrix.sv ydm_txq_rowhit.sv ydm_txq_rd.sv ydm_txq_wr.sv ydm_txq_urg.sv ydm_ecc_cache_window.sv ydm_txq_ins.sv ydm_txq.sv ydm_txq_fv.sv
stage: read_slang -I include -G TASK=3 --top ydm_txq_fv ydm_pkg.sv ydm_age_matrix.sv ydm_txq_rowhit.sv ydm_txq_rd.sv ydm_txq_wr.sv ydm_txq_urg.sv ydm_ecc_cache_window.sv ydm_txq_ins.sv ydm_txq.sv ydm_txq_fv.sv
depend: read_slang -I include -G TASK=5 --top ydm_txq_fv ydm_pkg.sv ydm_age_matrix.sv ydm_txq_rowhit.sv ydm_txq_rd.sv ydm_txq_wr.sv ydm_txq_urg.sv ydm_ecc_cache_window.sv ydm_txq_ins.sv ydm_txq.sv ydm_txq_fv.sv
data: read_slang -I include -G TASK=1 --top ydm_txq_fv ydm_pkg.sv ydm_age_matrix.sv ydm_txq_rowhit.sv ydm_txq_rd.sv ydm_txq_wr.sv ydm_txq_urg.sv ydm_ecc_cache_window.sv ydm_txq_ins.sv ydm_txq.sv ydm_txq_fv.sv
drain: read_slang -I include -G TASK=4 --top ydm_txq_fv ydm_pkg.sv ydm_age_matrix.sv ydm_txq_rowhit.sv ydm_txq_rd.sv ydm_txq_wr.sv ydm_txq_urg.sv ydm_ecc_cache_window.sv ydm_txq_ins.sv ydm_txq.sv ydm_txq_fv.sv
wait: read_slang -I include -G TASK=2 --top ydm_txq_fv ydm_pkg.sv ydm_age_matrix.sv ydm_txq_rowhit.sv ydm_txq_rd.sv ydm_txq_wr.sv ydm_txq_urg.sv ydm_ecc_cache_window.sv ydm_txq_ins.sv ydm_txq.sv ydm_txq_fv.sv
bug: read_slang -I include -G TASK=6 --top ydm_txq_fv ydm_pkg.sv ydm_age_matrix.sv ydm_txq_rowhit.sv ydm_txq_rd.sv ydm_txq_wr.sv ydm_txq_urg.sv ydm_ecc_cache_window.sv ydm_txq_ins_bug.sv ydm_txq.sv ydm_txq_fv.sv
prep -top ydm_txq_fv

[files]
include/ydm_assert.svh ../rtl/include/ydm_assert.svh
../rtl/pkg/ydm_pkg.sv
../rtl/prim/ydm_age_matrix.sv
../rtl/chan/ydm_txq_rowhit.sv
../rtl/chan/ydm_txq_rd.sv
../rtl/chan/ydm_txq_wr.sv
../rtl/chan/ydm_txq_urg.sv
../rtl/chan/ydm_ecc_cache_window.sv
~bug: ../rtl/chan/ydm_txq_ins.sv
bug: ../build/formal/ydm_txq_ins_bug.sv
../rtl/chan/ydm_txq.sv
ydm_txq_fv.sv
