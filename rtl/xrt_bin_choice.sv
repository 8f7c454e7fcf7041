// Next bin turn of the bin buffer: the skip override or the fullest bin.
module xrt_bin_choice
  import xrt_pkg::*;
#(
    parameter  int BINS    = BIN_COUNT,
    parameter  int COUNT_W = 9,
    parameter  int INDEX_W = 8,
    localparam int BIN_W   = $clog2(BINS)
) (
    input logic [BINS-1:0] filled,  // bins that hold a ray
    input logic [BINS-1:0][COUNT_W-1:0] count,
    input logic [BINS-1:0][INDEX_W-1:0] head,
    input logic [BINS-1:0][BIN_SKIP_W-1:0] skip,
    input logic [BIN_W-1:0] current,  // bin of the last turn
    input logic [BIN_SKIP_W-1:0] skip_limit,
    output logic valid,
    output logic [BIN_W-1:0] bin,
    output logic [INDEX_W-1:0] bin_head,
    output logic by_override  // the override named another bin than the fullest
);

  typedef logic [BIN_W-1:0] bin_t;
  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [INDEX_W-1:0] index_t;

  // SKIP OVERRIDE
  // The search runs over the bins above the current one and then over all
  // bins, so the current bin comes last. It takes the lowest set bit of each
  // group of eight and, beside it, the lowest group that has one, and picks
  // bin and head by the one-hot bits.
  localparam int SPAN = 2 * BINS;
  localparam int GROUP = (SPAN >= 16) ? 8 : SPAN;
  localparam int GROUPS = SPAN / GROUP;
  localparam int LOWEST_W = (GROUP > GROUPS) ? GROUP : GROUPS;

  // Lowest set bit, the earlier bits ORed over in log steps. A narrower
  // vector is passed zero-extended, and the steps past its width shift only
  // zeros into it.
  function automatic logic [LOWEST_W-1:0] lowest_set(logic [LOWEST_W-1:0] bits);
    logic [LOWEST_W:0] seen;
    seen = {bits, 1'b0};
    for (int span = 1; span < LOWEST_W; span = span * 2) begin
      seen = seen | (seen << span);
    end
    return bits & ~seen[LOWEST_W-1:0];
  endfunction

  logic [BINS-1:0] overdue;
  logic [BINS-1:0] after_current;
  logic [SPAN-1:0] search;
  logic [GROUPS-1:0] group_hit;
  logic [GROUPS-1:0] group_first;
  bin_t [GROUPS-1:0] group_bin;
  index_t [GROUPS-1:0] group_head;
  bin_t overdue_bin;
  index_t overdue_head;

  always_comb begin
    for (int b = 0; b < BINS; b++) begin
      overdue[b] = filled[b] && (skip[b] >= skip_limit);
      after_current[b] = bin_t'(b) > current;
    end
    search = {overdue, overdue & after_current};
    for (int g = 0; g < GROUPS; g++) begin
      logic [GROUP-1:0] pick;
      group_hit[g] = search[g*GROUP+:GROUP] != '0;
      pick = GROUP'(lowest_set(LOWEST_W'(search[g*GROUP+:GROUP])));
      group_bin[g] = '0;
      group_head[g] = '0;
      for (int m = 0; m < GROUP; m++) begin
        if (pick[m]) begin
          group_bin[g] |= bin_t'(g * GROUP + m);
          group_head[g] |= head[(g*GROUP+m)%BINS];
        end
      end
    end
    group_first  = GROUPS'(lowest_set(LOWEST_W'(group_hit)));
    overdue_bin  = '0;
    overdue_head = '0;
    for (int g = 0; g < GROUPS; g++) begin
      if (group_first[g]) begin
        overdue_bin |= group_bin[g];
        overdue_head |= group_head[g];
      end
    end
  end

  // FULLEST BIN
  // Tree of groups of four in place, lower bins first in each group, and a
  // last pair when BINS is an odd power of two. Every pair in a group is
  // compared at once, and a later member wins only with a larger count than
  // every earlier one, so ties go to the lower bin.
  localparam int QUAD_LEVELS = BIN_W / 2;
  localparam int QUAD_ROOTS = BINS >> (2 * QUAD_LEVELS);  // 1, or 2 for a last pair

  typedef struct packed {
    count_t count;
    bin_t   bin;
    index_t head;
  } best_t;

  best_t  best      [BINS];
  bin_t   full_bin;
  index_t full_head;

  always_comb begin
    for (int b = 0; b < BINS; b++) begin
      best[b].count = count[b];
      best[b].bin   = bin_t'(b);
      best[b].head  = head[b];
    end
    for (int level = 0; level < QUAD_LEVELS; level++) begin
      for (int n = 0; n < (BINS >> (2 * level + 2)); n++) begin
        logic [3:0] wins;
        for (int m = 0; m < 4; m++) begin
          wins[m] = 1'b1;
          for (int k = 0; k < 4; k++) begin
            if (k < m) begin
              wins[m] &= best[4*n+m].count > best[4*n+k].count;
            end else if (k > m) begin
              wins[m] &= !(best[4*n+k].count > best[4*n+m].count);
            end
          end
        end
        best[n] = (wins[0] ? best[4*n] : '0) | (wins[1] ? best[4*n+1] : '0) |
            (wins[2] ? best[4*n+2] : '0) | (wins[3] ? best[4*n+3] : '0);
      end
    end
  end

  if (QUAD_ROOTS == 2) begin : g_last_pair
    logic upper;

    assign upper = best[1].count > best[0].count;
    assign full_bin = upper ? best[1].bin : best[0].bin;
    assign full_head = upper ? best[1].head : best[0].head;
  end else begin : g_last_quad
    assign full_bin  = best[0].bin;
    assign full_head = best[0].head;
  end

  // CHOICE
  assign valid = filled != '0;
  assign bin = (overdue != '0) ? overdue_bin : full_bin;
  assign bin_head = (overdue != '0) ? overdue_head : full_head;
  assign by_override = (overdue != '0) && (overdue_bin != full_bin);

`ifndef SYNTHESIS
  // ASSERTIONS
  initial begin
    assert (BINS >= 2 && BINS <= BIN_COUNT && (BINS & (BINS - 1)) == 0)
    else $error("bin count must be a power of two from 2 to %0d", BIN_COUNT);
  end
`endif

endmodule
