[options]
mode bmc
timeout 900
depth 6

[engines]
abc bmc3

[script]
read_slang -I. --top af_uop_queue_props af_defines.vh af_uop_queue_align.v af_uop_queue_lanes.v af_uop_queue_store.v af_uop_queue.v af_uop_queue_props.sv
prep -top af_uop_queue_props
flatten
memory_map
opt -fast
splitcells
opt_clean
techmap
opt -fast
setundef -anyseq

[files]
rtl/include/af_defines.vh
rtl/af_uop_queue_align.v
rtl/af_uop_queue_lanes.v
rtl/af_uop_queue_store.v
rtl/af_uop_queue.v
formal/af_uop_queue_props.sv
