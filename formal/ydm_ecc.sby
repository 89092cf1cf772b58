[tasks]
clean_w0
clean_w1
clean_w2
clean_w3
clean_w4
clean_w5
clean_w6
clean_w7
poison_w0
poison_w1
poison_w2
poison_w3
poison_w4
poison_w5
poison_w6
poison_w7
poison_single
single_w0
single_w1
single_w2
single_w3
single_w4
single_w5
single_w6
single_w7
double_w0 double
double_w1 double
double_w2 double
double_w3 double
double_w4 double
double_w5 double
double_w6 double
double_w7 double
stage
bug

[options]
mode bmc
depth 1
stage: mode prove
stage: depth 2

[engines]
# bitwuzla proves two flipped bits several times faster than yices
~double: smtbmc yices
double: smtbmc bitwuzla

[script]
clean_w0: read_slang -I include -G TASK=0 -G ERRORS=0 -G WORD=0 -G POISON=8'hA5 --top ydm_ecc_fv ydm_pkg.sv ydm_ecc_pkg.sv ydm_ecc_enc.sv ydm_ecc_dec.sv ydm_ecc_fv.sv
clean_w1: read_slang -I include -G TASK=0 -G ERRORS=0 -G WORD=1 -G POISON=8'hA5 --top ydm_ecc_fv ydm_pkg.sv ydm_ecc_pkg.sv ydm_ecc_enc.sv ydm_ecc_dec.sv ydm_ecc_fv.sv
clean_w2: read_slang -I include -G TASK=0 -G ERRORS=0 -G WORD=2 -G POISON=8'hA5 --top ydm_ecc_fv ydm_pkg.sv ydm_ecc_pkg.sv ydm_ecc_enc.sv ydm_ecc_dec.sv ydm_ecc_fv.sv
clean_w3: read_slang -I include -G TASK=0 -G ERRORS=0 -G WORD=3 -G POISON=8'hA5 --top ydm_ecc_fv ydm_pkg.sv ydm_ecc_pkg.sv ydm_ecc_enc.sv ydm_ecc_dec.sv ydm_ecc_fv.sv
clean_w4: read_slang -I include -G TASK=0 -G ERRORS=0 -G WORD=4 -G POISON=8'hA5 --top ydm_ecc_fv ydm_pkg.sv ydm_ecc_pkg.sv ydm_ecc_enc.sv ydm_ecc_dec.sv ydm_ecc_fv.sv
clean_w5: read_slang -I include -G TASK=0 -G ERRORS=0 -G WORD=5 -G POISON=8'hA5 --top ydm_ecc_fv ydm_pkg.sv ydm_ecc_pkg.sv ydm_ecc_enc.sv ydm_ecc_dec.sv ydm_ecc_fv.sv
clean_w6: read_slang -I include -G TASK=0 -G ERRORS=0 -G WORD=6 -G POISON=8'hA5 --top ydm_ecc_fv ydm_pkg.sv ydm_ecc_pkg.sv ydm_ecc_enc.sv ydm_ecc_dec.sv ydm_ecc_fv.sv
clean_w7: read_slang -I include -G TASK=0 -G ERRORS=0 -G WORD=7 -G POISON=8'hA5 --top ydm_ecc_fv ydm_pkg.sv ydm_ecc_pkg.sv ydm_ecc_enc.sv ydm_ecc_dec.sv ydm_ecc_fv.sv
poison_w0: read_slang -I include -G TASK=0 -G ERRORS=0 -G WORD=0 -G POISON=8'h5A --top ydm_ecc_fv ydm_pkg.sv ydm_ecc_pkg.sv ydm_ecc_enc.sv ydm_ecc_dec.sv ydm_ecc_fv.sv
poison_w1: read_slang -I include -G TASK=0 -G ERRORS=0 -G WORD=1 -G POISON=8'h5A --top ydm_ecc_fv ydm_pkg.sv ydm_ecc_pkg.sv ydm_ecc_enc.sv ydm_ecc_dec.sv ydm_ecc_fv.sv
poison_w2: read_slang -I include -G TASK=0 -G ERRORS=0 -G WORD=2 -G POISON=8'h5A --top ydm_ecc_fv ydm_pkg.sv ydm_ecc_pkg.sv ydm_ecc_enc.sv ydm_ecc_dec.sv ydm_ecc_fv.sv
poison_w3: read_slang -I include -G TASK=0 -G ERRORS=0 -G WORD=3 -G POISON=8'h5A --top ydm_ecc_fv ydm_pkg.sv ydm_ecc_pkg.sv ydm_ecc_enc.sv ydm_ecc_dec.sv ydm_ecc_fv.sv
poison_w4: read_slang -I include -G TASK=0 -G ERRORS=0 -G WORD=4 -G POISON=8'h5A --top ydm_ecc_fv ydm_pkg.sv ydm_ecc_pkg.sv ydm_ecc_enc.sv ydm_ecc_dec.sv ydm_ecc_fv.sv
poison_w5: read_slang -I include -G TASK=0 -G ERRORS=0 -G WORD=5 -G POISON=8'h5A --top ydm_ecc_fv ydm_pkg.sv ydm_ecc_pkg.sv ydm_ecc_enc.sv ydm_ecc_dec.sv ydm_ecc_fv.sv
poison_w6: read_slang -I include -G TASK=0 -G ERRORS=0 -G WORD=6 -G POISON=8'h5A --top ydm_ecc_fv ydm_pkg.sv ydm_ecc_pkg.sv ydm_ecc_enc.sv ydm_ecc_dec.sv ydm_ecc_fv.sv
poison_w7: read_slang -I include -G TASK=0 -G ERRORS=0 -G WORD=7 -G POISON=8'h5A --top ydm_ecc_fv ydm_pkg.sv ydm_ecc_pkg.sv ydm_ecc_enc.sv ydm_ecc_dec.sv ydm_ecc_fv.sv
single_w0: read_slang -I include -G TASK=0 -G ERRORS=1 -G WORD=0 -G POISON=8'h00 --top ydm_ecc_fv ydm_pkg.sv ydm_ecc_pkg.sv ydm_ecc_enc.sv ydm_ecc_dec.sv ydm_ecc_fv.sv
single_w1: read_slang -I include -G TASK=0 -G ERRORS=1 -G WORD=1 -G POISON=8'h00 --top ydm_ecc_fv ydm_pkg.sv ydm_ecc_pkg.sv ydm_ecc_enc.sv ydm_ecc_dec.sv ydm_ecc_fv.sv
single_w2: read_slang -I include -G TASK=0 -G ERRORS=1 -G WORD=2 -G POISON=8'h00 --top ydm_ecc_fv ydm_pkg.sv ydm_ecc_pkg.sv ydm_ecc_enc.sv ydm_ecc_dec.sv ydm_ecc_fv.sv
single_w3: read_slang -I include -G TASK=0 -G ERRORS=1 -G WORD=3 -G POISON=8'h00 --top ydm_ecc_fv ydm_pkg.sv ydm_ecc_pkg.sv ydm_ecc_enc.sv ydm_ecc_dec.sv ydm_ecc_fv.sv
single_w4: read_slang -I include -G TASK=0 -G ERRORS=1 -G WORD=4 -G POISON=8'h00 --top ydm_ecc_fv ydm_pkg.sv ydm_ecc_pkg.sv ydm_ecc_enc.sv ydm_ecc_dec.sv ydm_ecc_fv.sv
single_w5: read_slang -I include -G TASK=0 -G ERRORS=1 -G WORD=5 -G POISON=8'h00 --top ydm_ecc_fv ydm_pkg.sv ydm_ecc_pkg.sv ydm_ecc_enc.sv ydm_ecc_dec.sv ydm_ecc_fv.sv
single_w6: read_slang -I include -G TASK=0 -G ERRORS=1 -G WORD=6 -G POISON=8'h00 --top ydm_ecc_fv ydm_pkg.sv ydm_ecc_pkg.sv ydm_ecc_enc.sv ydm_ecc_dec.sv ydm_ecc_fv.sv
single_w7: read_slang -I include -G TASK=0 -G ERRORS=1 -G WORD=7 -G POISON=8'h00 --top ydm_ecc_fv ydm_pkg.sv ydm_ecc_pkg.sv ydm_ecc_enc.sv ydm_ecc_dec.sv ydm_ecc_fv.sv
double_w0: read_slang -I include -G TASK=0 -G ERRORS=2 -G WORD=0 -G POISON=8'h00 --top ydm_ecc_fv ydm_pkg.sv ydm_ecc_pkg.sv ydm_ecc_enc.sv ydm_ecc_dec.sv ydm_ecc_fv.sv
double_w1: read_slang -I include -G TASK=0 -G ERRORS=2 -G WORD=1 -G POISON=8'h00 --top ydm_ecc_fv ydm_pkg.sv ydm_ecc_pkg.sv ydm_ecc_enc.sv ydm_ecc_dec.sv ydm_ecc_fv.sv
double_w2: read_slang -I include -G TASK=0 -G ERRORS=2 -G WORD=2 -G POISON=8'h00 --top ydm_ecc_fv ydm_pkg.sv ydm_ecc_pkg.sv ydm_ecc_enc.sv ydm_ecc_dec.sv ydm_ecc_fv.sv
double_w3: read_slang -I include -G TASK=0 -G ERRORS=2 -G WORD=3 -G POISON=8'h00 --top ydm_ecc_fv ydm_pkg.sv ydm_ecc_pkg.sv ydm_ecc_enc.sv ydm_ecc_dec.sv ydm_ecc_fv.sv
double_w4: read_slang -I include -G TASK=0 -G ERRORS=2 -G WORD=4 -G POISON=8'h00 --top ydm_ecc_fv ydm_pkg.sv ydm_ecc_pkg.sv ydm_ecc_enc.sv ydm_ecc_dec.sv ydm_ecc_fv.sv
double_w5: read_slang -I include -G TASK=0 -G ERRORS=2 -G WORD=5 -G POISON=8'h00 --top ydm_ecc_fv ydm_pkg.sv ydm_ecc_pkg.sv ydm_ecc_enc.sv ydm_ecc_dec.sv ydm_ecc_fv.sv
double_w6: read_slang -I include -G TASK=0 -G ERRORS=2 -G WORD=6 -G POISON=8'h00 --top ydm_ecc_fv ydm_pkg.sv ydm_ecc_pkg.sv ydm_ecc_enc.sv ydm_ecc_dec.sv ydm_ecc_fv.sv
double_w7: read_slang -I include -G TASK=0 -G ERRORS=2 -G WORD=7 -G POISON=8'h00 --top ydm_ecc_fv ydm_pkg.sv ydm_ecc_pkg.sv ydm_ecc_enc.sv ydm_ecc_dec.sv ydm_ecc_fv.sv
poison_single: read_slang -I include -G TASK=0 -G ERRORS=1 -G WORD=3 -G POISON=8'h08 --top ydm_ecc_fv ydm_pkg.sv ydm_ecc_pkg.sv ydm_ecc_enc.sv ydm_ecc_dec.sv ydm_ecc_fv.sv
stage: read_slang -I include -G TASK=1 -G ERRORS=0 -G WORD=0 -G POISON=8'h00 --top ydm_ecc_fv ydm_pkg.sv ydm_ecc_pkg.sv ydm_ecc_enc.sv ydm_ecc_dec.sv ydm_ecc_fv.sv
bug: read_slang -I include -G TASK=0 -G ERRORS=1 -G WORD=6 -G POISON=8'h00 --top ydm_ecc_fv ydm_pkg.sv ydm_ecc_pkg.sv ydm_ecc_enc.sv ydm_ecc_dec_bug.sv ydm_ecc_fv.sv
prep -top ydm_ecc_fv

[files]
include/ydm_assert.svh ../rtl/include/ydm_assert.svh
../rtl/pkg/ydm_pkg.sv
../rtl/pkg/ydm_ecc_pkg.sv
../rtl/chan/ydm_ecc_enc.sv
~bug: ../rtl/chan/ydm_ecc_dec.sv
bug: ../build/formal/ydm_ecc_dec_bug.sv
ydm_ecc_fv.sv
