[options]
mode prove
timeout 900
depth 3

[engines]
smtbmc yices

[script]
read_slang -I. --top af_icache_miss_props af_defines.vh af_icache_miss.v af_icache_miss_props.sv
prep -top af_icache_miss_props
flatten
memory_map
opt -fast
techmap
opt -fast
setundef -anyseq

[files]
rtl/include/af_defines.vh
rtl/af_icache_miss.v
formal/af_icache_miss_props.sv
