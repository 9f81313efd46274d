// =============================================================================
// cpd_fpc_lint.vlt : Verilator lint waivers of the controller
// =============================================================================

`verilator_config

// The shared AXI4-Lite slave brings the decoder's packages, of which the
// controller uses only the bus widths and response codes.
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/cpd_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/ctl/cpd_ctl_pkg.sv"

// The package holds the widths and the register map of every unit, so some
// are unused by any one of them.
lint_off -rule UNUSEDPARAM -file "*rtl/fpc/cpd_fpc_pkg.sv"

// Every unit takes the whole active set and the whole tick, and reads only
// its own fields of them.
lint_off -rule UNUSEDSIGNAL -file "*rtl/fpc/cpd_fpc_*.sv" -match "*'i_cfg'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/fpc/cpd_fpc_cent.sv" -match "*'i_tick'*"

// The law reads only the ratios of the centroid.
lint_off -rule UNUSEDSIGNAL -file "*rtl/fpc/cpd_fpc_law.sv" -match "*'i_cent'*"

// The latency check looks back over the whole law schedule in simulation.
lint_off -rule TICKCOUNT -file "*rtl/fpc/cpd_fpc_law.sv"

// The low bit of the accumulator sum only carries the subtract's carry in.
lint_off -rule UNUSEDSIGNAL -file "*rtl/fpc/cpd_fpc_mac.sv" -match "*'acc_sum'*"

// The slewed value lies between the target and the last word, so its top
// bits are never needed.
lint_off -rule UNUSEDSIGNAL -file "*rtl/fpc/cpd_fpc_drive.sv" -match "*'slewed'*"
