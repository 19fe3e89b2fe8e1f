+incdir+../../rtl/include
../../rtl/gv_pkg.sv
../../rtl/gv_curve_pkg.sv
../../rtl/lib/gv_fifo.sv
../../rtl/lib/gv_modadd.sv
../../rtl/lib/gv_ram_1r1w.sv
../../rtl/sched/gv_sched_queue.sv
../../rtl/sched/gv_sched_busy.sv
../../rtl/sched/gv_sched_store.sv
../../rtl/sched/gv_sched_context.sv
../../rtl/sched/gv_sched_table.sv
../../rtl/sched/gv_sched_classify.sv
../../rtl/sched/gv_sched_batch.sv
../../rtl/sched/gv_sched.sv
gv_sched_formal.sv
tb_gv_sched_formal.sv
