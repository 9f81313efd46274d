// =============================================================================
// cpd_fpc_lint.vlt : Verilator lint waivers of the fine-pointing controller
// =============================================================================

`verilator_config

// Each unit reads only its own fields of the shared package.
lint_off -rule UNUSEDPARAM -file "*rtl/fpc/cpd_fpc_pkg.sv"

// The law reads only the ratios of the centroid.
lint_off -rule UNUSEDSIGNAL -file "*rtl/fpc/cpd_fpc_law.sv" -match "*'i_cent'*"

// The latency check looks back over the whole law schedule in simulation.
lint_off -rule TICKCOUNT -file "*rtl/fpc/cpd_fpc_law.sv"

// The low bit of the accumulator sum only carries the subtract's carry in.
lint_off -rule UNUSEDSIGNAL -file "*rtl/fpc/cpd_fpc_mac.sv" -match "*'acc_sum'*"

// The slewed value lies between the target and the last word, so its top
// bits are never needed.
lint_off -rule UNUSEDSIGNAL -file "*rtl/fpc/cpd_fpc_drive.sv" -match "*'slewed'*"
