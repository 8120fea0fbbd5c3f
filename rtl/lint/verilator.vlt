`verilator_config


// The interface specification has the APB protection bits accepted and
// ignored, so the register unit reads none of them.
lint_off -rule UNUSEDSIGNAL -file "*/reg/*.v" -match "*'s_apb_pprot'*"
// The current limiter that takes the resolver's plane flags and highest
// applied ratio is not yet instantiated at the top.
lint_off -rule PINCONNECTEMPTY -file "*/kpu_top.v" -match "*'plane_held'*"
lint_off -rule PINCONNECTEMPTY -file "*/kpu_top.v" -match "*'plane_ratio_max'*"
lint_off -rule PINCONNECTEMPTY -file "*/kpu_top.v" -match "*'plane_raising'*"
// Telemetry counts the nine causes before the current limiter's, so cause
// bits 9 and 10 of every core are not read yet.
lint_off -rule UNUSEDSIGNAL -file "*/kpu_top.v" -match "*'core_cause'*"
