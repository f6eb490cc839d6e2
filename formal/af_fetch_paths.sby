[options]
mode bmc
timeout 900
depth 9

[engines]
abc bmc3

[script]
read_slang -I. --top af_fetch_props af_defines.vh af_fetch.v af_fetch_props.sv
prep -top af_fetch_props
flatten
memory_map
opt -fast
techmap
opt -fast
setundef -anyseq

[files]
rtl/include/af_defines.vh
rtl/af_fetch.v
formal/af_fetch_props.sv
