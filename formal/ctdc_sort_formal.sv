// Sort network output order and lane conservation for any input group.
module ctdc_sort_formal
  import ctdc_pkg::*;
#(
    parameter int unsigned NumLanes = 4
) (
    input logic                      clk_i,
    input logic                      rst_ni,
    input frac_lane_t [NumLanes-1:0] lane_i,
    input frac_lane_t                probe_i
);
  localparam int unsigned Levels = sort_stages(NumLanes);
  localparam int unsigned CountW = $clog2(NumLanes + 1);

  typedef logic [CountW-1:0] count_t;

  frac_lane_t [NumLanes-1:0] lane_o;

  ctdc_sort #(
      .NumLanes(NumLanes)
  ) u_dut (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .lane_i(lane_i),
      .lane_o(lane_o)
  );

  // RESET
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    assume (rst_ni == started_q);
  end

  // Lanes are fed by one channel each, so valid lanes never share a channel.
  always_comb begin
    for (int unsigned x = 0; x < NumLanes; x++) begin
      for (int unsigned y = x + 1; y < NumLanes; y++) begin
        assume (!(lane_i[x].valid && lane_i[y].valid && lane_i[x].ch == lane_i[y].ch));
      end
    end
  end

  // LANE COUNTS
  // Any one lane payload, held for the whole trace, is followed through the network.
  frac_lane_t probe_q;

  always_ff @(posedge clk_i) begin
    probe_q <= probe_i;
  end

  always_comb begin
    if (started_q) begin
      assume (probe_i == probe_q);
    end
  end

  function automatic count_t count_valid(frac_lane_t [NumLanes-1:0] lanes);
    count_t size;
    size = '0;
    for (int unsigned x = 0; x < NumLanes; x++) begin
      size += count_t'(lanes[x].valid);
    end
    return size;
  endfunction

  function automatic count_t count_probe(frac_lane_t [NumLanes-1:0] lanes, frac_lane_t match);
    count_t size;
    size = '0;
    for (int unsigned x = 0; x < NumLanes; x++) begin
      size += count_t'(lanes[x].valid && lanes[x].ovf == match.ovf && lanes[x].ch == match.ch
                       && lanes[x].ver == match.ver && lanes[x].frac == match.frac);
    end
    return size;
  endfunction

  count_t size_q [Levels];
  count_t match_q[Levels];
  count_t filled_q;  // levels loaded since reset

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      filled_q <= '0;
    end else if (filled_q != count_t'(Levels)) begin
      filled_q <= filled_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    size_q[0]  <= count_valid(lane_i);
    match_q[0] <= count_probe(lane_i, probe_i);
    for (int unsigned l = 1; l < Levels; l++) begin
      size_q[l]  <= size_q[l-1];
      match_q[l] <= match_q[l-1];
    end
  end

  // PROPERTIES
  always_comb begin
    if (rst_ni) begin
      for (int unsigned x = 0; x + 1 < NumLanes; x++) begin
        assert (!lane_o[x+1].valid || lane_o[x].valid);
        assert (!lane_o[x+1].valid
                || {lane_o[x].frac, lane_o[x].ch} < {lane_o[x+1].frac, lane_o[x+1].ch});
      end
      if (filled_q == count_t'(Levels)) begin
        SizeKept_A: assert (count_valid(lane_o) == size_q[Levels-1]);
        LanesKept_A: assert (count_probe(lane_o, probe_i) == match_q[Levels-1]);
      end
    end
  end

endmodule
