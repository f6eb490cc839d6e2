+incdir+rtl/include
rtl/af_fuse.v
rtl/af_predecode.v
rtl/checkers/af_predecode_chk.sv
dv/tb/predecode/tb.sv
