[tasks]
bmc single
bmc_flush flush
cover flush

[options]
bmc: mode bmc
bmc_flush: mode bmc
cover: mode cover
depth 25
multiclock off

[engines]
bmc: abc bmc3
bmc_flush: abc bmc3
cover: smtbmc yices

[script]
single: read_slang -D FORMAL -D SYNTHESIS -I. gv_pkg.sv gv_secded_pkg.sv gv_ntt_pkg.sv gv_secded_enc.sv gv_secded_dec.sv gv_ram_1r1w.sv gv_ecc_ram.sv gv_ntt_core_reorder.sv gv_ntt_reorder_formal.sv --top gv_ntt_reorder_formal
flush: read_slang -D FORMAL -D SYNTHESIS -I. -G FLUSH=1 gv_pkg.sv gv_secded_pkg.sv gv_ntt_pkg.sv gv_secded_enc.sv gv_secded_dec.sv gv_ram_1r1w.sv gv_ecc_ram.sv gv_ntt_core_reorder.sv gv_ntt_reorder_formal.sv --top gv_ntt_reorder_formal
prep -top gv_ntt_reorder_formal

[files]
../../rtl/include/gv_assert.svh
../../rtl/gv_pkg.sv
../../rtl/lib/gv_secded_pkg.sv
../../rtl/ntt/gv_ntt_pkg.sv
../../rtl/lib/gv_secded_enc.sv
../../rtl/lib/gv_secded_dec.sv
../../rtl/lib/gv_ram_1r1w.sv
../../rtl/lib/gv_ecc_ram.sv
../../rtl/ntt/gv_ntt_core_reorder.sv
ntt/gv_ntt_reorder_formal.sv
