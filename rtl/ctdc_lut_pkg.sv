// Types and constants of the table unit.
package ctdc_lut_pkg;
  import ctdc_pkg::*;

  // CHECK OF A LOADED TABLE
  typedef enum logic [1:0] {
    CheckIdle  = 2'd0,
    CheckRead  = 2'd1,
    CheckDrain = 2'd2
  } check_state_e;

  // Word in flight from the shadow RAM to the compare.
  typedef struct packed {
    logic valid;
    logic first;  // L[k_lo]
    logic last;   // L[k_hi]
  } check_tag_t;

  // A bank that was never loaded gets an empty span, so its check fails whatever the RAM holds.
  localparam lut_edge_t EmptyEdge = '{k_lo: '1, k_hi: '0, l_lo: '0, l_hi: '0, step: '0};

endpackage
