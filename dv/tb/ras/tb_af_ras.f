--timescale 1ns/1ps
+incdir+rtl/include
rtl/af_ras.v
rtl/checkers/af_ras_chk.sv
dv/tb/ras/ras_model.sv
dv/tb/ras/tb_af_ras.sv
