+incdir+rtl/include
rtl/af_icache_miss.v
rtl/checkers/af_icache_miss_chk.sv
dv/tb/icache/tb_icache_pkg.sv
dv/tb/icache/tb_axi_l2.sv
dv/tb/icache/tb_af_icache_miss.sv
