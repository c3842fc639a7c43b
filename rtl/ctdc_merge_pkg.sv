// Types, constants and states of the merge and its stream FIFO.
package ctdc_merge_pkg;
  import ctdc_pkg::*;

  // STREAM FIFO
  localparam int unsigned MaxMarks = 3;  // gap, rebase, gap
  localparam int unsigned LostW = 32;

  typedef logic [StreamW-1:0] record_t;
  typedef logic [LostW-1:0] lost_t;

  // REBASE CONTROL
  typedef enum logic [2:0] {
    RebaseIdle  = 3'd0,
    RebaseHigh  = 3'd1,  // high halves of the shadow base
    RebaseArmed = 3'd2,  // waiting for a cycle with no event
    RebaseApply = 3'd3,  // cycle T - 1
    RebaseMark  = 3'd4,  // cycle T, marker offered to the FIFO
    RebaseWait  = 3'd5   // marker pending behind a gap
  } rebase_state_e;

endpackage
