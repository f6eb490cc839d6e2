+incdir+rtl/include
rtl/af_ram_sp_256x256.v
rtl/af_ram_sp_256x32.v
rtl/af_ram_sp_128x64.v
rtl/af_btb.v
rtl/af_itt.v
rtl/af_tage_bank.v
rtl/af_tage.v
rtl/af_ras.v
rtl/af_l0_btb.v
rtl/af_bpu_p2.v
rtl/af_bpu_train.v
rtl/af_bpu.v
rtl/af_fetch.v
rtl/checkers/af_bpu_chk.sv
rtl/checkers/af_fetch_chk.sv
dv/tb/bpu_fetch/tb.sv
