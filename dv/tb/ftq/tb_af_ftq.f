--timescale 1ns/1ps
+incdir+rtl/include
rtl/af_ftq_updq.v
rtl/af_ftq.v
rtl/checkers/af_ftq_chk.sv
dv/tb/ftq/af_ftq_model.sv
dv/tb/ftq/tb_af_ftq.sv
formal/af_ftq_formal_sva.sv
