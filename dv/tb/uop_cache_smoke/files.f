+incdir+rtl/include
rtl/af_ram_rf_32x46.v
rtl/af_ram_sp_64x256.v
rtl/af_uc_array.v
rtl/af_uc_fill.v
rtl/af_uc_lookup.v
rtl/af_uc_out.v
rtl/af_uc_replace.v
rtl/af_uc_escape.v
rtl/af_uop_cache.v
rtl/checkers/af_uop_cache_chk.sv
rtl/checkers/af_uc_replace_chk.sv
dv/tb/uop_cache_smoke/tb.sv
