[tasks]
bmc any
bmc_flush flush
bmc_square square
cover flush

[options]
bmc: mode bmc
bmc: depth 20
bmc_flush: mode bmc
bmc_flush: depth 20
bmc_square: mode bmc
bmc_square: depth 28
cover: mode cover
cover: depth 30
multiclock off

[engines]
bmc: abc bmc3
bmc_flush: abc bmc3
bmc_square: abc bmc3
cover: smtbmc yices

[script]
any: read_slang -D FORMAL -D SYNTHESIS -I. -G FIELD_BITS=8 gv_pkg.sv gv_secded_pkg.sv gv_ntt_pkg.sv gv_secded_enc.sv gv_secded_dec.sv gv_ram_1r1w.sv gv_ecc_ram.sv gv_ntt_xpose.sv gv_ntt_xpose_formal.sv --top gv_ntt_xpose_formal
flush: read_slang -D FORMAL -D SYNTHESIS -I. -G FIELD_BITS=8 -G FLUSH=1 gv_pkg.sv gv_secded_pkg.sv gv_ntt_pkg.sv gv_secded_enc.sv gv_secded_dec.sv gv_ram_1r1w.sv gv_ecc_ram.sv gv_ntt_xpose.sv gv_ntt_xpose_formal.sv --top gv_ntt_xpose_formal
square: read_slang -D FORMAL -D SYNTHESIS -I. -G FIELD_BITS=8 -G LOG_X=2 -G LOG_Y=2 -G COUNT=48 gv_pkg.sv gv_secded_pkg.sv gv_ntt_pkg.sv gv_secded_enc.sv gv_secded_dec.sv gv_ram_1r1w.sv gv_ecc_ram.sv gv_ntt_xpose.sv gv_ntt_xpose_formal.sv --top gv_ntt_xpose_formal
prep -top gv_ntt_xpose_formal

[files]
../../rtl/include/gv_assert.svh
../../rtl/gv_pkg.sv
../../rtl/lib/gv_secded_pkg.sv
../../rtl/ntt/gv_ntt_pkg.sv
../../rtl/lib/gv_secded_enc.sv
../../rtl/lib/gv_secded_dec.sv
../../rtl/lib/gv_ram_1r1w.sv
../../rtl/lib/gv_ecc_ram.sv
../../rtl/ntt/gv_ntt_xpose.sv
ntt/gv_ntt_xpose_formal.sv
