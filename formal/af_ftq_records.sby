[options]
mode bmc
timeout 900
depth 6

[engines]
abc bmc3

[script]
read_slang -I. -DAF_FORMAL_RECORDS --top af_ftq_props af_defines.vh af_ftq_updq.v af_ftq.v af_ftq_props.sv
prep -top af_ftq_props
flatten
memory_map
opt -fast
techmap
opt -fast
setundef -anyseq

[files]
rtl/include/af_defines.vh
rtl/af_ftq_updq.v
rtl/af_ftq.v
formal/af_ftq_props.sv
