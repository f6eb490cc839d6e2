[options]
mode bmc
timeout 900
depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang -I. --unroll-limit=100000 --top af_l0_btb_props af_defines.vh af_l0_btb.v af_l0_btb_props.sv
prep -top af_l0_btb_props
flatten
memory_map
opt -fast
setundef -anyseq

[files]
rtl/include/af_defines.vh
rtl/af_l0_btb.v
formal/af_l0_btb_props.sv
