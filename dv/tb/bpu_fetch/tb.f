+incdir+rtl/include
rtl/af_l0_btb.v
rtl/af_bpu.v
rtl/af_fetch.v
rtl/checkers/af_bpu_chk.sv
rtl/checkers/af_fetch_chk.sv
dv/tb/bpu_fetch/tb.sv
