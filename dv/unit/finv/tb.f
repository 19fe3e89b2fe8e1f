+incdir+../../../rtl/include
../../../rtl/gv_pkg.sv
../../../rtl/gv_curve_pkg.sv
../../../rtl/lib/gv_fifo.sv
../../../rtl/lib/gv_ram_1r1w.sv
../../../rtl/finv/gv_finv_pkg.sv
../../../rtl/finv/gv_finv_inv.sv
../../../rtl/finv/gv_finv_fwd.sv
../../../rtl/finv/gv_finv_up.sv
../../../rtl/finv/gv_finv_down.sv
../../../rtl/finv/gv_finv.sv
tb_fmul_model.sv
tb_gv_finv.sv
