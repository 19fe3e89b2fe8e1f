[options]
mode prove
depth 4
multiclock off

[engines]
smtbmc bitwuzla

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
