+define+GV_FINV_FMUL_RTL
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
../../../rtl/lib/gv_modadd.sv
../../../rtl/lib/gv_fmul_step.sv
../../../rtl/lib/gv_fmul_core.sv
../../../rtl/lib/gv_fmul_fold.sv
../../../rtl/fmul/gv_fmul.sv
tb_gv_finv.sv
