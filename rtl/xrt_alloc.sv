// Free-entry allocator that offers the lowest free entry and takes one back each cycle.
module xrt_alloc #(
    parameter int ENTRIES = 256,
    parameter int INDEX_W = 8,
    // Free entries are found in groups of 16, padded to whole groups.
    localparam int GROUP_SIZE = (INDEX_W >= 4) ? 16 : (1 << INDEX_W),
    localparam int GROUP_W = (GROUP_SIZE > 1) ? $clog2(GROUP_SIZE) : 1,
    localparam int GROUPS = (ENTRIES + GROUP_SIZE - 1) / GROUP_SIZE,
    localparam int ENTRY_BITS = GROUPS * GROUP_SIZE
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               take,        // the offered entry is taken
    output logic [INDEX_W-1:0] take_index,  // lowest free entry
    input  logic               give,        // an entry comes back
    input  logic [INDEX_W-1:0] give_index,
    output logic [ENTRIES-1:0] free
);

  typedef logic [INDEX_W-1:0] index_t;

  // FREE VECTOR
  // The group summaries are computed from the next free vector, so they
  // always describe the vector as it is. A take removes the lowest free bit
  // of the lowest group that has one.
  logic [ENTRY_BITS-1:0] free_bits;
  logic [ENTRY_BITS-1:0] free_next;
  logic [ENTRY_BITS-1:0] returned;
  logic [GROUPS-1:0] group_any;
  logic [GROUPS-1:0][GROUP_W-1:0] group_low;
  logic [GROUPS-1:0] group_any_next;
  logic [GROUPS-1:0][GROUP_W-1:0] group_low_next;
  logic [GROUPS-1:0] group_pick;

  function automatic logic [GROUP_W-1:0] lowest_index(logic [GROUP_SIZE-1:0] bits);
    logic [GROUP_W-1:0] index;
    index = '0;
    for (int i = GROUP_SIZE - 1; i >= 0; i--) begin
      if (bits[i]) begin
        index = GROUP_W'(i);
      end
    end
    return index;
  endfunction

  // The next group summaries are prepared for the four cases of a take and
  // a return in the group, so the late take and give only select among them.
  always_comb begin
    returned   = ENTRY_BITS'(1) << give_index;

    group_pick = group_any & (~group_any + GROUPS'(1));
    take_index = '0;
    for (int g = 0; g < GROUPS; g++) begin
      if (group_pick[g]) begin
        take_index |= index_t'(g * GROUP_SIZE + 32'(group_low[g]));
      end
    end

    for (int g = 0; g < GROUPS; g++) begin
      logic [GROUP_SIZE-1:0] bits;
      logic [GROUP_SIZE-1:0] taken;
      logic [GROUP_SIZE-1:0] back;
      logic group_take;
      logic group_give;
      bits = free_bits[g*GROUP_SIZE+:GROUP_SIZE];
      taken = bits & (bits - GROUP_SIZE'(1));
      back = returned[g*GROUP_SIZE+:GROUP_SIZE];
      group_take = take && group_pick[g];
      group_give = give && (back != '0);
      case ({
        group_take, group_give
      })
        2'b10: begin
          free_next[g*GROUP_SIZE+:GROUP_SIZE] = taken;
          group_any_next[g] = taken != '0;
          group_low_next[g] = lowest_index(taken);
        end
        2'b11: begin
          free_next[g*GROUP_SIZE+:GROUP_SIZE] = taken | back;
          group_any_next[g] = 1'b1;
          group_low_next[g] = lowest_index(taken | back);
        end
        2'b01: begin
          free_next[g*GROUP_SIZE+:GROUP_SIZE] = bits | back;
          group_any_next[g] = 1'b1;
          group_low_next[g] = lowest_index(bits | back);
        end
        default: begin
          free_next[g*GROUP_SIZE+:GROUP_SIZE] = bits;
          group_any_next[g] = group_any[g];
          group_low_next[g] = group_low[g];
        end
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int e = 0; e < ENTRY_BITS; e++) begin
        free_bits[e] <= e < ENTRIES;
      end
      for (int g = 0; g < GROUPS; g++) begin
        group_any[g] <= g * GROUP_SIZE < ENTRIES;
      end
      group_low <= '0;
    end else begin
      free_bits <= free_next;
      group_any <= group_any_next;
      group_low <= group_low_next;
    end
  end

  assign free = free_bits[ENTRIES-1:0];

`ifndef SYNTHESIS
  // ASSERTIONS
  // The disable condition reads rst_n as data, which is harmless in checks.
  /* verilator lint_off SYNCASYNCNET */
  if (ENTRY_BITS > ENTRIES) begin : g_pad_check
    assert property (@(posedge clk) disable iff (!rst_n) free_bits[ENTRY_BITS-1:ENTRIES] == '0)
    else $error("free bit beyond the last entry");
  end

  // Summary checks of every group, gathered into one vector to keep the
  // simulation fast at full size
  logic [GROUPS-1:0] summary_ok;

  always_comb begin
    for (int g = 0; g < GROUPS; g++) begin
      logic [GROUP_SIZE-1:0] bits;
      bits = free_bits[g*GROUP_SIZE+:GROUP_SIZE];
      summary_ok[g] = group_any[g] == (bits != '0) && (!group_any[g] ||
          (bits[group_low[g]] && (bits & ((GROUP_SIZE'(1) << group_low[g]) - 1'b1)) == '0));
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) summary_ok == '1)
  else $error("free groups %h: summary is stale", ~summary_ok);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
