[options]
mode prove
timeout 900
depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang -I. --top af_ftq_props af_defines.vh af_ftq_updq.v af_ftq.v af_ftq_props.sv
prep -top af_ftq_props
flatten
opt_clean

[files]
rtl/include/af_defines.vh
rtl/af_ftq_updq.v
rtl/af_ftq.v
formal/af_ftq_props.sv
