`verilator_config

// Every module includes the shared header, and each uses only part of it.
lint_off -rule UNUSEDPARAM -file "*/include/kpu_defs.vh"

// The interface specification has the APB protection bits accepted and
// ignored, so the register unit reads none of them.
lint_off -rule UNUSEDSIGNAL -file "*/reg/*.v" -match "*'s_apb_pprot'*"
