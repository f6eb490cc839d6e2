--timescale 1ns/1ps
+incdir+rtl/include
rtl/af_ram_sp_256x32.v
rtl/af_tage_bank.v
rtl/af_tage.v
rtl/checkers/af_tage_chk.sv
dv/tb/tage/tage_model.sv
dv/tb/tage/tb_af_tage.sv
