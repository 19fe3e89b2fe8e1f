-F ../../rtl/gv_msm.f
-I../../rtl/include
tb_axi_mem.sv
tb_gv_harness.sv
tb_gv_msm.sv
tb_regs.c
