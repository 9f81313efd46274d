// =============================================================================
// cpd_cover_netlist.sv : empty cover module for the netlist bench
// =============================================================================

// The top-level cover points probe nets inside cpd_top by name, and the
// netlist keeps none of them, so the netlist bench takes this empty module.
module cpd_cover ();
endmodule
