`verilator_config


// The interface specification has the APB protection bits accepted and
// ignored, so the register unit reads none of them.
lint_off -rule UNUSEDSIGNAL -file "*/reg/*.v" -match "*'s_apb_pprot'*"

// Wires of kpu_top that feed units not yet in the build (droop, power
// estimator, loops, allocator, DVFS sequencer, telemetry). Each line goes
// when its reader lands.
lint_off -rule UNUSEDSIGNAL -file "*/kpu_top.v" -match "*'droop_margin'*"
lint_off -rule UNUSEDSIGNAL -file "*/kpu_top.v" -match "*'cfg_droop_*'*"
lint_off -rule UNUSEDSIGNAL -file "*/kpu_top.v" -match "*'activity'*"
lint_off -rule UNUSEDSIGNAL -file "*/kpu_top.v" -match "*'cfg_pwr_weight'*"
lint_off -rule UNUSEDSIGNAL -file "*/kpu_top.v" -match "*'cfg_short_shift'*"
lint_off -rule UNUSEDSIGNAL -file "*/kpu_top.v" -match "*'cfg_long_shift'*"
lint_off -rule UNUSEDSIGNAL -file "*/kpu_top.v" -match "*'cfg_loop_*'*"
lint_off -rule UNUSEDSIGNAL -file "*/kpu_top.v" -match "*'cfg_alloc_en'*"
lint_off -rule UNUSEDSIGNAL -file "*/kpu_top.v" -match "*'cfg_leak_*'*"
lint_off -rule UNUSEDSIGNAL -file "*/kpu_top.v" -match "*'cfg_pl_*'*"
lint_off -rule UNUSEDSIGNAL -file "*/kpu_top.v" -match "*'cfg_temp_target'*"
lint_off -rule UNUSEDSIGNAL -file "*/kpu_top.v" -match "*'cfg_kp'*"
lint_off -rule UNUSEDSIGNAL -file "*/kpu_top.v" -match "*'cfg_ki'*"
lint_off -rule UNUSEDSIGNAL -file "*/kpu_top.v" -match "*'cfg_core_*'*"
lint_off -rule UNUSEDSIGNAL -file "*/kpu_top.v" -match "*'interval'*"
lint_off -rule UNUSEDSIGNAL -file "*/kpu_top.v" -match "*'m_vr_ack'*"
lint_off -rule UNUSEDSIGNAL -file "*/kpu_top.v" -match "*'cfg_vf_vid'*"
lint_off -rule UNUSEDSIGNAL -file "*/kpu_top.v" -match "*'cfg_vf_ratio*'*"
lint_off -rule UNUSEDSIGNAL -file "*/kpu_top.v" -match "*'cfg_dvfs_*'*"
lint_off -rule UNUSEDSIGNAL -file "*/kpu_top.v" -match "*'plane_need_ratio'*"
lint_off -rule UNUSEDSIGNAL -file "*/kpu_top.v" -match "*'core_settled'*"
lint_off -rule UNUSEDSIGNAL -file "*/kpu_top.v" -match "*'usec'*"
lint_off -rule UNUSEDSIGNAL -file "*/kpu_top.v" -match "*'commit'*"
lint_off -rule UNUSEDSIGNAL -file "*/kpu_top.v" -match "*'cfg_residency_en'*"
lint_off -rule UNUSEDSIGNAL -file "*/kpu_top.v" -match "*'cfg_log_en'*"
lint_off -rule UNUSEDSIGNAL -file "*/kpu_top.v" -match "*'evt_*'*"
lint_off -rule UNUSEDSIGNAL -file "*/kpu_top.v" -match "*'core_cause'*"
lint_off -rule UNUSEDSIGNAL -file "*/kpu_top.v" -match "*'win_addr'*"
