`verilator_config

// APB protection attributes
// The block has no secure or privileged registers, so PPROT is accepted and
// left unread.
lint_off -rule UNUSEDSIGNAL -file "*rtl/lk_*.v" -match "*'s_apb_pprot'*"

