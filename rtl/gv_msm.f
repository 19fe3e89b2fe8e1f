+incdir+include
gv_pkg.sv
lib/gv_secded_pkg.sv
gv_curve_pkg.sv
reduce/gv_reduce_pkg.sv
finv/gv_finv_pkg.sv
lib/gv_rst_sync.sv
lib/gv_fifo.sv
lib/gv_ram_1rw.sv
lib/gv_ram_1r1w.sv
lib/gv_modadd.sv
lib/gv_axi_rd.sv
lib/gv_axi_wr.sv
host/gv_host_regs.sv
host/gv_host_job.sv
host/gv_host.sv
ingest/gv_ingest_fetch.sv
ingest/gv_ingest_land.sv
ingest/gv_ingest_check.sv
ingest/gv_ingest_curve.sv
ingest/gv_ingest.sv
recode/gv_recode.sv
sched/gv_sched_queue.sv
sched/gv_sched_busy.sv
sched/gv_sched_store.sv
sched/gv_sched_context.sv
sched/gv_sched_table.sv
sched/gv_sched_classify.sv
sched/gv_sched_batch.sv
sched/gv_sched.sv
lib/gv_fmul_step.sv
lib/gv_fmul_fold.sv
lib/gv_fmul_core.sv
fmul/gv_fmul.sv
finv/gv_finv_fwd.sv
finv/gv_finv_up.sv
finv/gv_finv_down.sv
finv/gv_finv_inv.sv
finv/gv_finv.sv
padd/gv_padd_pkg.sv
padd/gv_padd_ctx_pool.sv
padd/gv_padd_batch.sv
padd/gv_padd.sv
lib/gv_secded_enc.sv
lib/gv_secded_dec.sv
reduce/gv_reduce_thread.sv
reduce/gv_reduce_engine.sv
reduce/gv_reduce.sv
gv_msm.sv
