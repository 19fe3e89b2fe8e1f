+incdir+../../../rtl/include
+incdir+.
../../../rtl/gv_pkg.sv
../../../rtl/gv_curve_pkg.sv
../../../rtl/lib/gv_ram_1r1w.sv
../../../rtl/lib/gv_modadd.sv
../../../rtl/lib/gv_fmul_fold.sv
../../../rtl/lib/gv_fmul_step.sv
../../../rtl/lib/gv_fmul_core.sv
../../../rtl/fmul/gv_fmul.sv
tb_gv_fmul.sv
tb_gv_modadd.sv
