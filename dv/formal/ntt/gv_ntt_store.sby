[tasks]
bmc_beats beats
bmc_address address
bmc_rest rest
cover rest

[options]
bmc_beats: mode bmc
bmc_beats: depth 20
bmc_address: mode bmc
bmc_address: depth 16
bmc_rest: mode bmc
bmc_rest: depth 22
cover: mode cover
cover: depth 21
multiclock off

[engines]
smtbmc yices

[script]
beats: read_slang -D FORMAL -D SYNTHESIS -I. -G FLUSH=1 -G CHECKS=1 gv_pkg.sv gv_secded_pkg.sv gv_ntt_pkg.sv gv_secded_enc.sv gv_secded_dec.sv gv_ram_1r1w.sv gv_ecc_ram.sv gv_fifo.sv gv_ntt_store_plan.sv gv_ntt_store.sv gv_ntt_store_formal.sv --top gv_ntt_store_formal
address: read_slang -D FORMAL -D SYNTHESIS -I. -G FLUSH=1 -G CHECKS=2 gv_pkg.sv gv_secded_pkg.sv gv_ntt_pkg.sv gv_secded_enc.sv gv_secded_dec.sv gv_ram_1r1w.sv gv_ecc_ram.sv gv_fifo.sv gv_ntt_store_plan.sv gv_ntt_store.sv gv_ntt_store_formal.sv --top gv_ntt_store_formal
rest: read_slang -D FORMAL -D SYNTHESIS -I. -G FLUSH=1 -G CHECKS=4 gv_pkg.sv gv_secded_pkg.sv gv_ntt_pkg.sv gv_secded_enc.sv gv_secded_dec.sv gv_ram_1r1w.sv gv_ecc_ram.sv gv_fifo.sv gv_ntt_store_plan.sv gv_ntt_store.sv gv_ntt_store_formal.sv --top gv_ntt_store_formal
prep -top gv_ntt_store_formal

[files]
../../rtl/include/gv_assert.svh
../../rtl/gv_pkg.sv
../../rtl/lib/gv_secded_pkg.sv
../../rtl/ntt/gv_ntt_pkg.sv
../../rtl/lib/gv_secded_enc.sv
../../rtl/lib/gv_secded_dec.sv
../../rtl/lib/gv_ram_1r1w.sv
../../rtl/lib/gv_ecc_ram.sv
../../rtl/lib/gv_fifo.sv
../../rtl/ntt/gv_ntt_store_plan.sv
../../rtl/ntt/gv_ntt_store.sv
ntt/gv_ntt_store_formal.sv
