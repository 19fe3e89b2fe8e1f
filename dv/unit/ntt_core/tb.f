+incdir+../../../rtl/include
../../../rtl/gv_pkg.sv
../../../rtl/lib/gv_secded_pkg.sv
../../../rtl/ntt/gv_ntt_field_pkg.sv
../../../rtl/ntt/gv_ntt_pkg.sv
../../../rtl/lib/gv_ram_1r1w.sv
../../../rtl/lib/gv_secded_enc.sv
../../../rtl/lib/gv_secded_dec.sv
../../../rtl/lib/gv_ecc_ram.sv
../../../rtl/lib/gv_table_req.sv
../../../rtl/lib/gv_modadd.sv
../../../rtl/lib/gv_fmul_step.sv
../../../rtl/lib/gv_fmul_fold.sv
../../../rtl/lib/gv_fmul_core.sv
../../../rtl/lib/gv_mont_mul.sv
../../../rtl/ntt/gv_ntt_core_stage.sv
../../../rtl/ntt/gv_ntt_core_reorder.sv
../../../rtl/ntt/gv_ntt_core.sv
tb_gv_ntt_core.sv
