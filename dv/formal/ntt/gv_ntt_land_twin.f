+incdir+../../../rtl/include
../../../rtl/gv_pkg.sv
../../../rtl/lib/gv_secded_pkg.sv
../../../rtl/ntt/gv_ntt_pkg.sv
../../../rtl/ntt/gv_ntt_field_pkg.sv
../../../rtl/lib/gv_secded_enc.sv
../../../rtl/lib/gv_secded_dec.sv
../../../rtl/lib/gv_ram_1r1w.sv
../../../rtl/lib/gv_ecc_ram.sv
../../../rtl/lib/gv_fifo.sv
../../../rtl/ntt/gv_ntt_fetch_range.sv
../../../rtl/ntt/gv_ntt_fetch_land.sv
gv_ntt_land_formal.sv
tb_gv_ntt_land_twin.sv
