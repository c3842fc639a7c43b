// Trigger-position bus model: timestamped TDC events presented in chosen cycles.
module ctdc_acq_tdc_bfm
  import ctdc_pkg::*;
#(
    parameter int unsigned NumTdc = 8
) (
    input  logic                  clk_i,
    input  longint                cycle_i,  // cycle ending at the next edge
    output tp_lane_t [NumTdc-1:0] tp_o
);

  timeunit 1fs; timeprecision 1fs;

  typedef struct {
    longint   cycle;
    tp_lane_t lane;
  } event_t;

  event_t          events[$];
  bit              junk = 1'b1;  // lanes without an event carry random contents
  int unsigned     errors = 0;
  longint unsigned sent = 0;

  initial tp_o = '0;

  function automatic void fail(string msg);
    errors++;
    if (errors <= 10) $display("ERROR %m cycle %0d: %s", cycle_i, msg);
  endfunction

  // Timestamp of an absolute sample index, with the fraction below the sample chosen freely
  function automatic ts_t sample_ts(longint unsigned sample, logic [18:0] below);
    ts_t ts;
    ts[71:24] = CycW'(sample >> 5);
    ts[23:19] = sample[4:0];
    ts[18:0]  = below;
    return ts;
  endfunction

  // Events of one cycle take the lanes from 0 up in the order they are added.
  function automatic void add(longint cycle, int unsigned ch, ts_t ts, logic [7:0] ver = '0,
                              bit ovf = 1'b0);
    event_t entry;
    entry.cycle = cycle;
    entry.lane.valid = 1'b1;
    entry.lane.ovf = ovf;
    entry.lane.ch = ch_t'(ch);
    entry.lane.ver = ver;
    entry.lane.ts = ts;
    events.push_back(entry);
  endfunction

  // Places an event on a sample, presented lag cycles after the cycle that presents the
  // sample's word (before it for a negative lag).
  function automatic void place(longint word_cycle, int lag, longint unsigned sample,
                                int unsigned ch, logic [7:0] ver = '0, bit ovf = 1'b0);
    add(word_cycle + lag, ch, sample_ts(sample, 19'($urandom)), ver, ovf);
  endfunction

  function automatic void flush();
    events.delete();
  endfunction

  function automatic int unsigned pending();
    return events.size();
  endfunction

  always @(negedge clk_i) begin
    tp_lane_t [NumTdc-1:0] lanes;
    int                    used;
    used = 0;
    for (int lane = 0; lane < int'(NumTdc); lane++) begin
      lanes[lane] = junk ? tp_lane_t'({$urandom, $urandom, $urandom}) : '0;
      lanes[lane].valid = 1'b0;
    end
    for (int i = events.size() - 1; i >= 0; i--) begin
      if (events[i].cycle < cycle_i) begin
        fail($sformatf("event for cycle %0d dropped", events[i].cycle));
        events.delete(i);
      end
    end
    if (cycle_i >= 0) begin
      for (int i = 0; i < events.size(); i++) begin
        if (events[i].cycle != cycle_i) continue;
        if (used == int'(NumTdc)) begin
          fail("more events than lanes in one cycle");
          break;
        end
        lanes[used] = events[i].lane;
        used++;
        sent++;
      end
      for (int i = events.size() - 1; i >= 0; i--) if (events[i].cycle == cycle_i) events.delete(i);
    end
    tp_o <= lanes;
  end

endmodule
