// Unit testbench of the sort network against a behavioural sort.
module tb_ctdc_sort;
  import ctdc_pkg::*;

  parameter int unsigned NumLanes = 8;
  parameter int unsigned Seed = 32'h5eed_0001;
  parameter int unsigned GroupsPerPhase = 4000;

  localparam int unsigned Levels = sort_stages(NumLanes);
  localparam int unsigned MaxCycles = 8 * GroupsPerPhase + 64;  // six phases and the latency probes
  localparam int unsigned NumChannels = 1 << ChW;

  typedef frac_lane_t [NumLanes-1:0] group_t;

  // CLOCK AND DUT
  logic   clk_i;
  logic   rst_ni;
  group_t lane_i;
  group_t lane_o;

  initial begin
    clk_i = 1'b0;
    forever #5 clk_i = ~clk_i;
  end

  ctdc_sort #(
      .NumLanes(NumLanes)
  ) u_dut (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .lane_i(lane_i),
      .lane_o(lane_o)
  );

  // REFERENCE SORT
  function automatic logic lane_before(frac_lane_t a, frac_lane_t b);
    if (a.frac != b.frac) begin
      return a.frac < b.frac;
    end
    return a.ch < b.ch;
  endfunction

  function automatic group_t reference_sort(group_t group);
    frac_lane_t events [$];
    frac_lane_t held;
    group_t     sorted;
    for (int unsigned x = 0; x < NumLanes; x++) begin
      if (group[x].valid) begin
        events.push_back(group[x]);
      end
    end
    for (int i = 1; i < events.size(); i++) begin
      held = events[i];
      for (int j = i - 1; j >= 0; j--) begin
        if (!lane_before(held, events[j])) begin
          break;
        end
        events[j+1] = events[j];
        events[j]   = held;
      end
    end
    sorted = '0;
    foreach (events[i]) begin
      sorted[i] = events[i];
    end
    return sorted;
  endfunction

  // STIMULUS
  typedef enum int unsigned {
    ShapeRandom,
    ShapeEqualFrac,
    ShapeInverted,
    ShapeAllValid,
    ShapeNarrowFrac,
    ShapeIdle
  } shape_e;

  function automatic logic [ChW-1:0] pick_channel(ref logic [NumChannels-1:0] used);
    int unsigned start;
    start = $urandom_range(NumChannels - 1);
    for (int unsigned k = 0; k < NumChannels; k++) begin
      if (!used[(start+k)%NumChannels]) begin
        used[(start+k)%NumChannels] = 1'b1;
        return ChW'((start + k) % NumChannels);
      end
    end
    $fatal(1, "no free channel");
    return '0;
  endfunction

  function automatic group_t make_group(shape_e shape);
    group_t                        group;
    logic        [NumChannels-1:0] used;
    int unsigned                   density;
    frac_t                         shared;
    used    = '0;
    density = $urandom_range(100);
    shared  = frac_t'($urandom);
    for (int unsigned x = 0; x < NumLanes; x++) begin
      group[x].ovf  = $urandom_range(7) == 0;
      group[x].ver  = ver_t'($urandom);
      group[x].frac = frac_t'($urandom);
      group[x].ch   = pick_channel(used);
      case (shape)
        ShapeRandom:   group[x].valid = $urandom_range(99) < density;
        ShapeEqualFrac: begin
          group[x].valid = $urandom_range(3) != 0;
          group[x].frac  = shared;
          group[x].ch    = ChW'(NumLanes - 1 - x);
        end
        ShapeInverted: begin
          group[x].valid = 1'b1;
          group[x].frac  = frac_t'((1 << FracW) - 1 - x * ($urandom_range(1000) + 1));
        end
        ShapeAllValid: group[x].valid = 1'b1;
        ShapeNarrowFrac: begin
          group[x].valid = $urandom_range(1) != 0;
          group[x].frac  = frac_t'($urandom_range(2));
        end
        default:       group[x].valid = 1'b0;
      endcase
      if (group[x].ovf && group[x].valid) begin
        group[x].frac = '0;
      end
    end
    return group;
  endfunction

  // CHECKER
  group_t      expected        [MaxCycles];
  int unsigned cycle = 0;
  int unsigned checked = 0;
  int unsigned events_seen = 0;

  task automatic check_output();
    group_t want;
    if (cycle < Levels) begin
      for (int unsigned x = 0; x < NumLanes; x++) begin
        if (lane_o[x].valid !== 1'b0) begin
          $fatal(1, "cycle %0d: lane %0d valid before any group could arrive", cycle, x);
        end
      end
      return;
    end
    want = expected[cycle-Levels];
    for (int unsigned x = 0; x < NumLanes; x++) begin
      if (lane_o[x].valid !== want[x].valid) begin
        $fatal(1, "cycle %0d: lane %0d valid %b, expected %b", cycle, x, lane_o[x].valid,
               want[x].valid);
      end
      if (want[x].valid && lane_o[x] !== want[x]) begin
        $fatal(1, "cycle %0d: lane %0d is %p, expected %p", cycle, x, lane_o[x], want[x]);
      end
      events_seen += int'(want[x].valid);
    end
    checked++;
  endtask

  // Drive at the falling edge, so the group is sampled at the next rising edge.
  task automatic step(group_t group);
    @(negedge clk_i);
    check_output();
    if (cycle == MaxCycles) begin
      $fatal(1, "run longer than the expected-value buffer");
    end
    lane_i          = group;
    expected[cycle] = reference_sort(group);
    cycle++;
  endtask

  task automatic run_phase(shape_e shape, int unsigned groups, int unsigned idle_pct);
    for (int unsigned g = 0; g < groups; g++) begin
      if ($urandom_range(99) < idle_pct) begin
        step(make_group(ShapeIdle));
      end else begin
        step(make_group(shape));
      end
    end
  endtask

  // Count the cycles from one lone group to its appearance at the output.
  task automatic measure_latency();
    int unsigned sent;
    int unsigned waited;
    for (int unsigned k = 0; k < Levels + 2; k++) begin
      step(make_group(ShapeIdle));
    end
    step(make_group(ShapeAllValid));
    sent   = cycle;
    waited = 0;
    do begin
      step(make_group(ShapeIdle));
      waited++;
    end while (!lane_o[0].valid && waited < 4 * Levels);
    if (cycle - sent != Levels) begin
      $fatal(1, "latency %0d cycles, expected %0d", cycle - sent, Levels);
    end
  endtask

  initial begin
    void'($urandom(Seed));
    rst_ni = 1'b0;
    lane_i = make_group(ShapeIdle);
    repeat (3) @(negedge clk_i);
    rst_ni = 1'b1;

    measure_latency();
    run_phase(ShapeRandom, GroupsPerPhase, 0);
    run_phase(ShapeRandom, GroupsPerPhase, 50);
    run_phase(ShapeEqualFrac, GroupsPerPhase, 10);
    run_phase(ShapeInverted, GroupsPerPhase, 10);
    run_phase(ShapeAllValid, GroupsPerPhase, 0);
    run_phase(ShapeNarrowFrac, GroupsPerPhase, 0);
    measure_latency();
    for (int unsigned k = 0; k < Levels + 1; k++) begin
      step(make_group(ShapeIdle));
    end

    if (events_seen == 0) begin
      $fatal(1, "no event reached the output");
    end
    $display("%0d lanes, %0d levels: %0d groups and %0d events checked", NumLanes, Levels, checked,
             events_seen);
    $display("TEST PASSED");
    $finish;
  end

endmodule
