// Pipelined odd-even merge sort of one lane group, one comparator level per register stage.
module ctdc_sort
  import ctdc_pkg::*;
#(
    parameter int unsigned NumLanes = 8
) (
    input  logic                      clk_i,
    // The assertion macros use rst_ni in disable iff, which lint takes for a synchronous use.
    // verilator lint_off SYNCASYNCNET
    input  logic                      rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  frac_lane_t [NumLanes-1:0] lane_i,
    output frac_lane_t [NumLanes-1:0] lane_o
);
  `include "ctdc_assert.svh"

  localparam int unsigned Levels = sort_stages(NumLanes);

  if (NumLanes < 2 || NumLanes != (1 << $clog2(NumLanes))) begin : gen_bad_lanes
    $error("NumLanes must be a power of two from 2");
  end

  // COMPARATOR PAIRS
  // Lane that meets the given lane at a comparator level, or the lane itself when it has none.
  // Merges of width 2, 4, ... follow each other, and a merge of two sorted runs of length
  // span compares at distances span, span / 2, ... 1.
  function automatic int unsigned partner(int unsigned level, int unsigned lane);
    int unsigned count;
    int unsigned block;
    int unsigned offset;
    count = 0;
    for (int unsigned span = 1; span < NumLanes; span = span * 2) begin
      for (int unsigned stride = span; stride >= 1; stride = stride / 2) begin
        if (count == level) begin
          block  = 2 * span;
          offset = lane % block;
          if (stride == span) begin
            return (offset < span) ? lane + stride : lane - stride;
          end
          if (offset < stride || offset >= block - stride) begin
            return lane;
          end
          return ((offset - stride) % (2 * stride) < stride) ? lane + stride : lane - stride;
        end
        count++;
      end
    end
    return lane;
  endfunction

  // Ordering key {not valid, frac, ch}. An invalid lane never goes first, whatever its payload.
  // The key leaves ovf and ver out.
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic goes_first(frac_lane_t lane, frac_lane_t other);
    return lane.valid & (~other.valid | ({lane.frac, lane.ch} < {other.frac, other.ch}));
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // LEVELS
  frac_lane_t [NumLanes-1:0] level_in[Levels+1];
  frac_lane_t [NumLanes-1:0] level_d [  Levels];

  assign level_in[0] = lane_i;

  for (genvar l = 0; l < Levels; l++) begin : gen_level
    for (genvar x = 0; x < NumLanes; x++) begin : gen_lane
      localparam int unsigned Other = partner(l, x);

      if (Other == x) begin : gen_pass
        assign level_d[l][x] = level_in[l][x];
      end else begin : gen_compare
        localparam int unsigned Low = (Other > x) ? x : Other;
        localparam int unsigned High = (Other > x) ? Other : x;
        logic swap;

        assign swap = goes_first(level_in[l][High], level_in[l][Low]);
        if (x == Low) begin : gen_min
          assign level_d[l][x] = swap ? level_in[l][High] : level_in[l][Low];
        end else begin : gen_max
          assign level_d[l][x] = swap ? level_in[l][Low] : level_in[l][High];
        end
      end
    end

    ctdc_lane_stage #(
        .NumLanes(NumLanes)
    ) u_stage (
        .clk_i (clk_i),
        .rst_ni(rst_ni),
        .lane_i(level_d[l]),
        .lane_o(level_in[l+1])
    );
  end

  assign lane_o = level_in[Levels];

  // ASSERTIONS
  function automatic int unsigned group_size(frac_lane_t [NumLanes-1:0] lanes);
    int unsigned size;
    size = 0;
    for (int unsigned x = 0; x < NumLanes; x++) begin
      if (lanes[x].valid) begin
        size++;
      end
    end
    return size;
  endfunction

  for (genvar x = 0; x < NumLanes; x++) begin : gen_check
    localparam int unsigned Lane = x;

    `CTDC_ASSERT_KNOWN(ValidKnown_A, lane_o[x].valid)
    if (Lane + 1 < NumLanes) begin : gen_pair
      `CTDC_ASSERT(Packed_A, lane_o[x+1].valid |-> lane_o[x].valid)
      `CTDC_ASSERT(Ordered_A, lane_o[x+1].valid |-> goes_first(lane_o[x], lane_o[x+1]))
    end
  end

`ifdef CTDC_ASSERTIONS_ON
  // Levels loaded since reset, so the size check never looks back past the reset.
  localparam int unsigned FilledW = $clog2(Levels + 1);

  typedef logic [FilledW-1:0] filled_t;

  filled_t filled_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      filled_q <= '0;
    end else if (filled_q != filled_t'(Levels)) begin
      filled_q <= filled_q + filled_t'(1);
    end
  end

  `CTDC_ASSERT(SizeKept_A, filled_q == filled_t'(Levels) |-> group_size(lane_o) == $past
                           (group_size(lane_i), Levels))
`endif

endmodule
