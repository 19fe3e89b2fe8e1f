[tasks]
bmc_progress free_progress
bmc_conserve free_conserve
bmc_batch free_batch
bmc_narrow_progress narrow_progress
bmc_narrow_conserve narrow_conserve
bmc_narrow_batch narrow_batch
bmc_fair fair
prove free
cover narrow

[options]
bmc_progress: mode bmc
bmc_progress: depth 20
bmc_conserve: mode bmc
bmc_conserve: depth 20
bmc_batch: mode bmc
bmc_batch: depth 20
bmc_narrow_progress: mode bmc
bmc_narrow_progress: depth 24
bmc_narrow_conserve: mode bmc
bmc_narrow_conserve: depth 24
bmc_narrow_batch: mode bmc
bmc_narrow_batch: depth 24
bmc_fair: mode bmc
bmc_fair: depth 20
prove: mode prove
cover: mode cover
cover: depth 28
multiclock off

[engines]
bmc_progress: abc bmc3
bmc_conserve: abc bmc3
bmc_batch: abc bmc3
bmc_narrow_progress: abc bmc3
bmc_narrow_conserve: abc bmc3
bmc_narrow_batch: abc bmc3
bmc_fair: abc bmc3
prove: abc pdr
cover: smtbmc boolector

[script]
narrow: read_slang -D FORMAL -D SYNTHESIS -G NARROW=1 gv_pkg.sv gv_curve_pkg.sv gv_fifo.sv gv_modadd.sv gv_ram_1r1w.sv gv_sched_queue.sv gv_sched_busy.sv gv_sched_store.sv gv_sched_context.sv gv_sched_table.sv gv_sched_classify.sv gv_sched_batch.sv gv_sched.sv gv_sched_formal.sv --top gv_sched_formal
narrow_progress: read_slang -D FORMAL -D SYNTHESIS -G NARROW=1 -G CHECKS=1 gv_pkg.sv gv_curve_pkg.sv gv_fifo.sv gv_modadd.sv gv_ram_1r1w.sv gv_sched_queue.sv gv_sched_busy.sv gv_sched_store.sv gv_sched_context.sv gv_sched_table.sv gv_sched_classify.sv gv_sched_batch.sv gv_sched.sv gv_sched_formal.sv --top gv_sched_formal
narrow_conserve: read_slang -D FORMAL -D SYNTHESIS -G NARROW=1 -G CHECKS=2 gv_pkg.sv gv_curve_pkg.sv gv_fifo.sv gv_modadd.sv gv_ram_1r1w.sv gv_sched_queue.sv gv_sched_busy.sv gv_sched_store.sv gv_sched_context.sv gv_sched_table.sv gv_sched_classify.sv gv_sched_batch.sv gv_sched.sv gv_sched_formal.sv --top gv_sched_formal
narrow_batch: read_slang -D FORMAL -D SYNTHESIS -G NARROW=1 -G CHECKS=4 gv_pkg.sv gv_curve_pkg.sv gv_fifo.sv gv_modadd.sv gv_ram_1r1w.sv gv_sched_queue.sv gv_sched_busy.sv gv_sched_store.sv gv_sched_context.sv gv_sched_table.sv gv_sched_classify.sv gv_sched_batch.sv gv_sched.sv gv_sched_formal.sv --top gv_sched_formal
fair: read_slang -D FORMAL -D SYNTHESIS -G NARROW=1 -G FAIR=1 gv_pkg.sv gv_curve_pkg.sv gv_fifo.sv gv_modadd.sv gv_ram_1r1w.sv gv_sched_queue.sv gv_sched_busy.sv gv_sched_store.sv gv_sched_context.sv gv_sched_table.sv gv_sched_classify.sv gv_sched_batch.sv gv_sched.sv gv_sched_formal.sv --top gv_sched_formal
free: read_slang -D FORMAL -D SYNTHESIS gv_pkg.sv gv_curve_pkg.sv gv_fifo.sv gv_modadd.sv gv_ram_1r1w.sv gv_sched_queue.sv gv_sched_busy.sv gv_sched_store.sv gv_sched_context.sv gv_sched_table.sv gv_sched_classify.sv gv_sched_batch.sv gv_sched.sv gv_sched_formal.sv --top gv_sched_formal
free_progress: read_slang -D FORMAL -D SYNTHESIS -G CHECKS=1 gv_pkg.sv gv_curve_pkg.sv gv_fifo.sv gv_modadd.sv gv_ram_1r1w.sv gv_sched_queue.sv gv_sched_busy.sv gv_sched_store.sv gv_sched_context.sv gv_sched_table.sv gv_sched_classify.sv gv_sched_batch.sv gv_sched.sv gv_sched_formal.sv --top gv_sched_formal
free_conserve: read_slang -D FORMAL -D SYNTHESIS -G CHECKS=2 gv_pkg.sv gv_curve_pkg.sv gv_fifo.sv gv_modadd.sv gv_ram_1r1w.sv gv_sched_queue.sv gv_sched_busy.sv gv_sched_store.sv gv_sched_context.sv gv_sched_table.sv gv_sched_classify.sv gv_sched_batch.sv gv_sched.sv gv_sched_formal.sv --top gv_sched_formal
free_batch: read_slang -D FORMAL -D SYNTHESIS -G CHECKS=4 gv_pkg.sv gv_curve_pkg.sv gv_fifo.sv gv_modadd.sv gv_ram_1r1w.sv gv_sched_queue.sv gv_sched_busy.sv gv_sched_store.sv gv_sched_context.sv gv_sched_table.sv gv_sched_classify.sv gv_sched_batch.sv gv_sched.sv gv_sched_formal.sv --top gv_sched_formal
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
