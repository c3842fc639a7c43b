// States and lane tags of the drift unit.
package ctdc_drift_pkg;

  // Channel sequence of the shared divider.
  typedef enum logic [2:0] {
    DrIdle      = 3'd0,
    DrCheck     = 3'd1,
    DrStartLoad = 3'd2,
    DrStartDiv  = 3'd3,
    DrStopDiv   = 3'd4,
    DrVHigh     = 3'd5,
    DrGainDiv   = 3'd6,
    DrPendDiv   = 3'd7
  } drift_state_e;

  // Collection context of a hit-weighted reference.
  typedef enum logic [1:0] {
    CtxIdle    = 2'd0,
    CtxCollect = 2'd1,
    CtxLast    = 2'd2,  // last hit counted, its window still open
    CtxFinal   = 2'd3   // last window closed, waiting for its V
  } ctx_state_e;

  // Lane fields carried beside the gain multiply.
  typedef struct packed {
    logic           ovf;
    ctdc_pkg::ch_t  ch;
    ctdc_pkg::ver_t ver;
  } lane_tag_t;

endpackage
