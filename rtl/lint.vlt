`verilator_config

// APB protection attributes
// The block has no secure or privileged registers, so PPROT is accepted and
// left unread.
lint_off -rule UNUSEDSIGNAL -file "*rtl/lk_*.v" -match "*'s_apb_pprot'*"

// Parity feature signals
// The parity unit is not in this build yet, so the parity register fields and
// the decoded parity feature messages have no reader. The waiver goes with it.
lint_off -rule UNUSEDSIGNAL -file "*rtl/lk_adapter.v" -match "*'par_en'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/lk_adapter.v" -match "*'par_n'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/lk_adapter.v" -match "*'par_tx_ready'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/lk_adapter.v" -match "*'rx_par_*'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/lk_adapter.v" -match "*'par_tx_n'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/lk_adapter.v" -match "*'par_rx_n'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/lk_adapter.v" -match "*'par_tx_req_n'*"
