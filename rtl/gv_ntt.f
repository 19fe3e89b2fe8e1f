+incdir+include
gv_pkg.sv
lib/gv_secded_pkg.sv
ntt/gv_ntt_field_pkg.sv
ntt/gv_ntt_pkg.sv
ntt/gv_ntt_setup_pkg.sv
lib/gv_rst_sync.sv
lib/gv_fifo.sv
lib/gv_ram_1r1w.sv
lib/gv_secded_enc.sv
lib/gv_secded_dec.sv
lib/gv_ecc_ram.sv
lib/gv_table_req.sv
lib/gv_modadd.sv
lib/gv_fmul_step.sv
lib/gv_fmul_fold.sv
lib/gv_fmul_core.sv
lib/gv_mont_mul.sv
lib/gv_axi_rd.sv
lib/gv_axi_wr.sv
ntt/gv_ntt_regs.sv
ntt/gv_ntt_desc.sv
ntt/gv_ntt_job_plan.sv
ntt/gv_ntt_job_timer.sv
ntt/gv_ntt_job_ring.sv
ntt/gv_ntt_job.sv
ntt/gv_ntt_host.sv
ntt/gv_ntt_fetch_req.sv
ntt/gv_ntt_fetch_range.sv
ntt/gv_ntt_fetch_land.sv
ntt/gv_ntt_fetch.sv
ntt/gv_ntt_xpose.sv
ntt/gv_ntt_scale_copy.sv
ntt/gv_ntt_scale.sv
ntt/gv_ntt_core_stage.sv
ntt/gv_ntt_core_reorder.sv
ntt/gv_ntt_core.sv
ntt/gv_ntt_check_weight.sv
ntt/gv_ntt_check.sv
ntt/gv_ntt_store_plan.sv
ntt/gv_ntt_store.sv
ntt/gv_ntt_setup_equal.sv
ntt/gv_ntt_setup_prod.sv
ntt/gv_ntt_setup_stream.sv
ntt/gv_ntt_setup_access.sv
ntt/gv_ntt_setup_build.sv
ntt/gv_ntt_setup_scrub.sv
ntt/gv_ntt_setup.sv
ntt/gv_ntt.sv
