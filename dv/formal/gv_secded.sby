# The code path is a pipeline of three stages with no feedback, so the check
# at depth 4 from an unconstrained register state covers every word at every
# cycle. The induction task proves the same by k-induction and takes minutes.
[tasks]
check
induction

[options]
check: mode bmc
induction: mode prove
depth 4
multiclock off

[engines]
check: abc bmc3
induction: smtbmc bitwuzla

[script]
read_slang -D FORMAL -D SYNTHESIS gv_pkg.sv gv_secded_pkg.sv gv_reduce_pkg.sv gv_secded_enc.sv gv_secded_dec.sv gv_secded_formal.sv --top gv_secded_formal
prep -top gv_secded_formal

[files]
../../rtl/include/gv_assert.svh
../../rtl/gv_pkg.sv
../../rtl/lib/gv_secded_pkg.sv
../../rtl/reduce/gv_reduce_pkg.sv
../../rtl/lib/gv_secded_enc.sv
../../rtl/lib/gv_secded_dec.sv
gv_secded_formal.sv
