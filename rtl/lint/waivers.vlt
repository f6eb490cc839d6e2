`verilator_config

// A build without the micro-op cache has nothing to take the instruction
// cache's line invalidations or the coarse-grain disable bit
lint_off -rule UNUSEDSIGNAL -file "*rtl/af_ifu.v" -match "*ctrl_coarse_dis*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/af_ifu.v" -match "*ic_uc_inv_*"

// The micro-op cache keys a fill by its first micro-op's pc_off, so the
// offset bits of the group's start PC and the access end flags are not
// needed. Alignment ports 1 and 2 serve the queue alone.
lint_off -rule UNUSEDSIGNAL -file "*rtl/af_uop_cache.v" -match "*dec_uq_pc*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/af_uop_cache.v" -match "*dec_uq_done*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/af_uop_cache.v" -match "*ftq_align_end_off*"

// Trace points of the micro-op cache are read by the bound monitor, which
// lint does not read
lint_off -rule UNUSEDSIGNAL -file "*rtl/af_uop_cache.v" -match "*'uc_lk_*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/af_uop_cache.v" -match "*'uc_fill_*"
