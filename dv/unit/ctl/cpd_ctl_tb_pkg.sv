// =============================================================================
// cpd_ctl_tb_pkg.sv : control unit testbench types
// =============================================================================

package cpd_ctl_tb_pkg;

  typedef struct {
    logic [63:0] data;
    logic        last;
    logic        user;
  } axis_beat_t;

endpackage
