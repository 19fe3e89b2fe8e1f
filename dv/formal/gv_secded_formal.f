+incdir+../../rtl/include
../../rtl/gv_pkg.sv
../../rtl/lib/gv_secded_pkg.sv
../../rtl/reduce/gv_reduce_pkg.sv
../../rtl/lib/gv_secded_enc.sv
../../rtl/lib/gv_secded_dec.sv
tb_gv_secded_formal.sv
