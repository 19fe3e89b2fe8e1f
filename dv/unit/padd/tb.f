+incdir+../../../rtl/include
../../../rtl/gv_pkg.sv
../../../rtl/padd/gv_padd_pkg.sv
tb_gv_padd_code.sv
