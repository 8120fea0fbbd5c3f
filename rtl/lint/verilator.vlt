`verilator_config


// The interface specification has the APB protection bits accepted and
// ignored, so the register unit reads none of them.
lint_off -rule UNUSEDSIGNAL -file "*/reg/*.v" -match "*'s_apb_pprot'*"
// The limiter's run flag is for its checker and its unit testbench; the
// top has no use for it.
lint_off -rule PINCONNECTEMPTY -file "*/kpu_top.v" -match "*'run_busy'*"
