// =============================================================================
// lint_waivers.vlt : Verilator lint waivers, each with its reason
// =============================================================================

`verilator_config

// The calibrated sample stream and the loop error are unit outputs that only
// the testbench reads, through its bind at the unit boundaries.
lint_off -rule UNUSEDSIGNAL -file "*rtl/mrm_top.sv" -match "*'cal_valid'"
lint_off -rule UNUSEDSIGNAL -file "*rtl/mrm_top.sv" -match "*'cal_phase'"
lint_off -rule UNUSEDSIGNAL -file "*rtl/mrm_top.sv" -match "*'cal_data'"
lint_off -rule UNUSEDSIGNAL -file "*rtl/mrm_top.sv" -match "*'e_valid'"
lint_off -rule UNUSEDSIGNAL -file "*rtl/mrm_top.sv" -match "*'e_value'"
lint_off -rule UNUSEDSIGNAL -file "*rtl/mrm_top.sv" -match "*'droop'"

// These package constants name Q formats and sizes for the reader and the
// testbench, and no RTL expression needs them.
lint_off -rule UNUSEDPARAM -file "*rtl/mrm_pkg.sv" -match "*'GAIN_FRAC'"
lint_off -rule UNUSEDPARAM -file "*rtl/mrm_pkg.sv" -match "*'FF_FRAC'"
lint_off -rule UNUSEDPARAM -file "*rtl/mrm_pkg.sv" -match "*'NCOEF'"
lint_off -rule UNUSEDPARAM -file "*rtl/mrm_pkg.sv" -match "*'B_SHIFT'"
