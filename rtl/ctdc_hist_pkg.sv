// States and pipeline records of the histogram engine.
package ctdc_hist_pkg;

  typedef logic [ctdc_pkg::HistW-1:0] hist_count_t;

  typedef enum logic [2:0] {
    HistClear   = 3'd0,
    HistIdle    = 3'd1,
    HistCollect = 3'd2,
    HistFinish  = 3'd3,
    HistDrain   = 3'd4,
    HistScan    = 3'd5,
    HistPurge   = 3'd6
  } hist_state_e;

  // Hit between its read and its data register.
  typedef struct packed {
    logic            valid;
    logic            bank;
    ctdc_pkg::code_t bin;
  } hist_read_t;

  // Hit with its bank count, before and after the increment.
  typedef struct packed {
    logic            valid;
    logic            bank;
    ctdc_pkg::code_t bin;
    hist_count_t     count;
  } hist_update_t;

  // Scan bin with the read data of both banks.
  typedef struct packed {
    logic            valid;
    logic            last;
    ctdc_pkg::code_t bin;
    hist_count_t     count0;
    hist_count_t     count1;
  } scan_data_t;

endpackage
