+incdir+rtl/include
rtl/af_uop_queue_align.v
rtl/af_uop_queue_lanes.v
rtl/af_uop_queue_store.v
rtl/af_uop_queue.v
rtl/checkers/af_uop_queue_chk.sv
dv/tb/uop_queue/tb.sv
formal/af_uop_queue_formal_sva.sv
