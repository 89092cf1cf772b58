[tasks]
order
data
wait

[options]
mode prove

[engines]
abc pdr

[script]
order: read_slang -I include -G TASK=0 --top ydm_txq_fv ydm_pkg.sv ydm_age_matrix.sv ydm_txq_rowhit.sv ydm_txq_rd.sv ydm_txq_wr.sv ydm_txq_urg.sv ydm_txq_ins.sv ydm_txq.sv ydm_txq_fv.sv
wait: read_slang -I include -G TASK=2 --top ydm_txq_fv ydm_pkg.sv ydm_age_matrix.sv ydm_txq_rowhit.sv ydm_txq_rd.sv ydm_txq_wr.sv ydm_txq_urg.sv ydm_txq_ins.sv ydm_txq.sv ydm_txq_fv.sv
data: read_slang -I include -G TASK=1 --top ydm_txq_fv ydm_pkg.sv ydm_age_matrix.sv ydm_txq_rowhit.sv ydm_txq_rd.sv ydm_txq_wr.sv ydm_txq_urg.sv ydm_txq_ins.sv ydm_txq.sv ydm_txq_fv.sv
prep -top ydm_txq_fv

[files]
include/ydm_assert.svh ../rtl/include/ydm_assert.svh
../rtl/pkg/ydm_pkg.sv
../rtl/prim/ydm_age_matrix.sv
../rtl/chan/ydm_txq_rowhit.sv
../rtl/chan/ydm_txq_rd.sv
../rtl/chan/ydm_txq_wr.sv
../rtl/chan/ydm_txq_urg.sv
../rtl/chan/ydm_txq_ins.sv
../rtl/chan/ydm_txq.sv
ydm_txq_fv.sv
