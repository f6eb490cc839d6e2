+incdir+rtl/include
rtl/af_ram_rf_64x64.v
rtl/af_ram_sp_64x256.v
rtl/af_icache_miss.v
rtl/af_icache_pf.v
rtl/af_icache_fill.v
rtl/af_icache_array.v
rtl/af_icache_out.v
rtl/af_icache.v
rtl/checkers/af_icache_chk.sv
rtl/checkers/af_icache_miss_chk.sv
dv/tb/icache/tb_icache_pkg.sv
dv/tb/icache/tb_itlb.sv
dv/tb/icache/tb_axi_l2.sv
dv/tb/icache/tb_af_icache.sv
