[options]
insbuf off

[gold]
read_slang -D SYNTHESIS -Irtl/include -G FIELD_BITS=64 -G SUB_LOG_MAX=5 rtl/gv_pkg.sv rtl/lib/gv_secded_pkg.sv rtl/ntt/gv_ntt_field_pkg.sv rtl/ntt/gv_ntt_pkg.sv rtl/lib/gv_ram_1r1w.sv rtl/lib/gv_secded_enc.sv rtl/lib/gv_secded_dec.sv rtl/lib/gv_ecc_ram.sv rtl/lib/gv_table_req.sv rtl/lib/gv_modadd.sv rtl/lib/gv_fmul_step.sv rtl/lib/gv_fmul_fold.sv rtl/lib/gv_fmul_core.sv rtl/lib/gv_mont_mul.sv rtl/ntt/gv_ntt_check_weight.sv rtl/ntt/gv_ntt_check.sv --top gv_ntt_check
prep -top gv_ntt_check
memory_map
opt -full

[gate]
read_slang -D SYNTHESIS -Irtl/include -G FIELD_BITS=64 -G SUB_LOG_MAX=5 rtl/gv_pkg.sv rtl/lib/gv_secded_pkg.sv rtl/ntt/gv_ntt_field_pkg.sv rtl/ntt/gv_ntt_pkg.sv rtl/lib/gv_ram_1r1w.sv rtl/lib/gv_secded_enc.sv rtl/lib/gv_secded_dec.sv rtl/lib/gv_ecc_ram.sv rtl/lib/gv_table_req.sv rtl/lib/gv_modadd.sv rtl/lib/gv_fmul_step.sv rtl/lib/gv_fmul_fold.sv rtl/lib/gv_fmul_core.sv rtl/lib/gv_mont_mul.sv rtl/ntt/gv_ntt_check_weight.sv build/mutants/eqy/gate/gv_ntt_check.sv --top gv_ntt_check
prep -top gv_ntt_check
memory_map
opt -full

[strategy sby]
use sby
engine smtbmc yices
depth 10
