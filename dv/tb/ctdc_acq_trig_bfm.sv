// Trigger record model: engine records on trig_i in chosen cycles.
module ctdc_acq_trig_bfm
  import ctdc_pkg::ts_t;
  import ctdc_trig_pkg::trig_rec_t;
(
    input  logic      clk_i,
    input  longint    cycle_i,  // cycle ending at the next edge
    output trig_rec_t trig_o
);

  timeunit 1fs; timeprecision 1fs;

  typedef struct {
    longint    cycle;
    trig_rec_t rec;
  } event_t;

  event_t          events[$];
  bit              junk = 1'b0;  // fields other than valid random between records
  logic [15:0]     seq = '0;
  int unsigned     errors = 0;
  longint unsigned sent = 0;

  initial trig_o = '0;

  function automatic void fail(string msg);
    errors++;
    if (errors <= 10) $display("ERROR %m cycle %0d: %s", cycle_i, msg);
  endfunction

  function automatic ts_t sample_ts(longint unsigned sample, logic [18:0] below);
    ts_t ts;
    ts[71:24] = ctdc_pkg::CycW'(sample >> 5);
    ts[23:19] = sample[4:0];
    ts[18:0]  = below;
    return ts;
  endfunction

  // One record a cycle; the sequence number counts on by itself.
  function automatic void add(longint cycle, ts_t ts, logic [1:0] mode = '0, bit negative = 1'b0,
                              bit forced = 1'b0, logic [23:0] width = '0);
    event_t entry;
    foreach (events[i]) begin
      if (events[i].cycle == cycle) begin
        fail($sformatf("second record for cycle %0d", cycle));
        return;
      end
    end
    entry.cycle = cycle;
    entry.rec.valid = 1'b1;
    entry.rec.ts = ts;
    entry.rec.mode = ctdc_trig_pkg::mode_e'(mode);
    entry.rec.negative = negative;
    entry.rec.forced = forced;
    entry.rec.width = width;
    entry.rec.seq = seq;
    seq++;
    events.push_back(entry);
  endfunction

  // Places a record on a sample, presented lag cycles after the cycle that presents the
  // sample's word (before it for a negative lag), with random mode and flags.
  function automatic void place(longint word_cycle, int lag, longint unsigned sample);
    add(word_cycle + lag, sample_ts(sample, 19'($urandom)), 2'($urandom), 1'($urandom),
        1'($urandom), 24'($urandom));
  endfunction

  function automatic bit busy_at(longint cycle);
    foreach (events[i]) if (events[i].cycle == cycle) return 1'b1;
    return 1'b0;
  endfunction

  function automatic void flush();
    events.delete();
  endfunction

  function automatic int unsigned pending();
    return events.size();
  endfunction

  always @(negedge clk_i) begin
    trig_rec_t value;
    value = junk ? trig_rec_t'({$urandom, $urandom, $urandom, $urandom}) : '0;
    value.valid = 1'b0;
    for (int i = events.size() - 1; i >= 0; i--) begin
      if (events[i].cycle < cycle_i) begin
        fail($sformatf("record for cycle %0d dropped", events[i].cycle));
        events.delete(i);
      end else if (cycle_i >= 0 && events[i].cycle == cycle_i) begin
        value = events[i].rec;
        sent++;
        events.delete(i);
      end
    end
    trig_o <= value;
  end

endmodule
