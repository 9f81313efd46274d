// =============================================================================
// cpd_fpc_cover_netlist.sv : empty controller cover module for netlists
// =============================================================================

// The controller's cover points probe nets inside cpd_fpc_top by name, which
// a flattened netlist does not keep, so the netlist bench takes this module.
module cpd_fpc_cover ();
endmodule
