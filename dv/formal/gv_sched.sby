[tasks]
bmc free
bmc_narrow narrow
bmc_fair fair
prove free
cover narrow

[options]
bmc: mode bmc
bmc: depth 20
bmc_narrow: mode bmc
bmc_narrow: depth 24
bmc_fair: mode bmc
bmc_fair: depth 20
prove: mode prove
cover: mode cover
cover: depth 28
multiclock off

[engines]
bmc: abc bmc3
bmc_narrow: abc bmc3
bmc_fair: abc bmc3
prove: abc pdr
cover: smtbmc boolector

[script]
narrow: read_slang -D FORMAL -D SYNTHESIS -G NARROW=1 gv_pkg.sv gv_curve_pkg.sv gv_fifo.sv gv_modadd.sv gv_ram_1r1w.sv gv_sched_queue.sv gv_sched_busy.sv gv_sched_store.sv gv_sched_context.sv gv_sched_table.sv gv_sched_classify.sv gv_sched_batch.sv gv_sched.sv gv_sched_formal.sv --top gv_sched_formal
fair: read_slang -D FORMAL -D SYNTHESIS -G NARROW=1 -G FAIR=1 gv_pkg.sv gv_curve_pkg.sv gv_fifo.sv gv_modadd.sv gv_ram_1r1w.sv gv_sched_queue.sv gv_sched_busy.sv gv_sched_store.sv gv_sched_context.sv gv_sched_table.sv gv_sched_classify.sv gv_sched_batch.sv gv_sched.sv gv_sched_formal.sv --top gv_sched_formal
free: read_slang -D FORMAL -D SYNTHESIS gv_pkg.sv gv_curve_pkg.sv gv_fifo.sv gv_modadd.sv gv_ram_1r1w.sv gv_sched_queue.sv gv_sched_busy.sv gv_sched_store.sv gv_sched_context.sv gv_sched_table.sv gv_sched_classify.sv gv_sched_batch.sv gv_sched.sv gv_sched_formal.sv --top gv_sched_formal
prep -top gv_sched_formal

[files]
../../rtl/include/gv_assert.svh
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
