-F ../../../rtl/gv_ntt.f
-I../../../rtl/include
-I.
../tb_axi_mem.sv
tb_ntt_harness.sv
tb_ntt_invariants.sv
tb_gv_ntt.sv
tb_ntt_regs.c
