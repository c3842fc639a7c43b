// States and bin records of the cumulative scan.
package ctdc_cdf_pkg;

  typedef enum logic [1:0] {
    CdfIdle   = 2'd0,
    CdfSpan   = 2'd1,
    CdfDivide = 2'd2,
    CdfCheck  = 2'd3
  } cdf_state_e;

  // Bin on its way to the table write.
  typedef struct packed {
    logic            valid;
    logic            occupied;  // h > 0
    logic            lead;      // first occupied bin
    ctdc_pkg::code_t bin;
  } cdf_bin_t;

endpackage
