`verilator_config

// The micro-op cache that takes line invalidations and the coarse-grain
// disable bit is not built yet, so the top level leaves them open
lint_off -rule UNUSEDSIGNAL -file "*rtl/af_ifu.v" -match "*ctrl_coarse_dis*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/af_ifu.v" -match "*ic_uc_inv_*"
