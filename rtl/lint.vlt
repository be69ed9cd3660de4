`verilator_config

// APB protection attributes
// The block has no secure or privileged registers, so PPROT is accepted and
// left unread.
lint_off -rule UNUSEDSIGNAL -file "*rtl/lk_*.v" -match "*'s_apb_pprot'*"

// Negotiated parity N codes
// The transmit and receive gearboxes read them once their parity insertion
// and removal are in this build. Until then the codes have no reader.
lint_off -rule UNUSEDSIGNAL -file "*rtl/lk_adapter.v" -match "*'par_tx_n'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/lk_adapter.v" -match "*'par_rx_n'*"
