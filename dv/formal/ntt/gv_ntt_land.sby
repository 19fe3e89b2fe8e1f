[tasks]
bmc_order order
bmc_marker marker
bmc_rest rest
cover rest

[options]
bmc_order: mode bmc
bmc_order: depth 16
bmc_marker: mode bmc
bmc_marker: depth 12
bmc_rest: mode bmc
bmc_rest: depth 16
cover: mode cover
cover: depth 16
multiclock off

[engines]
smtbmc yices

[script]
order: read_slang -D FORMAL -D SYNTHESIS -I. -G FLUSH=1 -G CHECKS=1 gv_pkg.sv gv_secded_pkg.sv gv_ntt_pkg.sv gv_ntt_field_pkg.sv gv_secded_enc.sv gv_secded_dec.sv gv_ram_1r1w.sv gv_ecc_ram.sv gv_fifo.sv gv_ntt_fetch_range.sv gv_ntt_fetch_land.sv gv_ntt_land_formal.sv --top gv_ntt_land_formal
marker: read_slang -D FORMAL -D SYNTHESIS -I. -G FLUSH=1 -G CHECKS=2 gv_pkg.sv gv_secded_pkg.sv gv_ntt_pkg.sv gv_ntt_field_pkg.sv gv_secded_enc.sv gv_secded_dec.sv gv_ram_1r1w.sv gv_ecc_ram.sv gv_fifo.sv gv_ntt_fetch_range.sv gv_ntt_fetch_land.sv gv_ntt_land_formal.sv --top gv_ntt_land_formal
rest: read_slang -D FORMAL -D SYNTHESIS -I. -G FLUSH=1 -G CHECKS=4 gv_pkg.sv gv_secded_pkg.sv gv_ntt_pkg.sv gv_ntt_field_pkg.sv gv_secded_enc.sv gv_secded_dec.sv gv_ram_1r1w.sv gv_ecc_ram.sv gv_fifo.sv gv_ntt_fetch_range.sv gv_ntt_fetch_land.sv gv_ntt_land_formal.sv --top gv_ntt_land_formal
prep -top gv_ntt_land_formal

[files]
../../rtl/include/gv_assert.svh
../../rtl/gv_pkg.sv
../../rtl/lib/gv_secded_pkg.sv
../../rtl/ntt/gv_ntt_pkg.sv
../../rtl/ntt/gv_ntt_field_pkg.sv
../../rtl/lib/gv_secded_enc.sv
../../rtl/lib/gv_secded_dec.sv
../../rtl/lib/gv_ram_1r1w.sv
../../rtl/lib/gv_ecc_ram.sv
../../rtl/lib/gv_fifo.sv
../../rtl/ntt/gv_ntt_fetch_range.sv
../../rtl/ntt/gv_ntt_fetch_land.sv
ntt/gv_ntt_land_formal.sv
