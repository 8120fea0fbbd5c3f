`verilator_config


// The interface specification has the APB protection bits accepted and
// ignored, so the register unit reads none of them.
lint_off -rule UNUSEDSIGNAL -file "*/reg/*.v" -match "*'s_apb_pprot'*"

// Wires of kpu_top that feed units not yet in the build (loops and
// allocator). Each line goes when its reader lands.
lint_off -rule UNUSEDSIGNAL -file "*/kpu_top.v" -match "*'cfg_loop_*'*"
lint_off -rule UNUSEDSIGNAL -file "*/kpu_top.v" -match "*'cfg_alloc_en'*"
lint_off -rule UNUSEDSIGNAL -file "*/kpu_top.v" -match "*'cfg_pl_*'*"
lint_off -rule UNUSEDSIGNAL -file "*/kpu_top.v" -match "*'cfg_temp_target'*"
lint_off -rule UNUSEDSIGNAL -file "*/kpu_top.v" -match "*'cfg_kp'*"
lint_off -rule UNUSEDSIGNAL -file "*/kpu_top.v" -match "*'cfg_ki'*"
lint_off -rule UNUSEDSIGNAL -file "*/kpu_top.v" -match "*'cfg_core_*'*"
lint_off -rule UNUSEDSIGNAL -file "*/kpu_top.v" -match "*'interval'*"
lint_off -rule UNUSEDSIGNAL -file "*/kpu_top.v" -match "*'pwr_valid'*"
