module tb_waits
  import xrt_pkg::*;
#(
    parameter int SLOTS = 256
) (
    input logic        clk,
    input logic        rst_n,
    // scheduler ports
    input logic        push_valid,
    input sched_push_t push,
    input logic        pick_valid,
    input logic        pick_ready,
    input fetch_req_t  pick
);

  typedef enum int {
    ALL     = 0,
    EXPRESS = 1,
    AGED    = 2
  } group_e;

  localparam int GROUPS = 3;

  typedef struct {
    int     slot;
    longint start;
    longint stop;
  } sample_t;

  longint cycle;

  // PER-SLOT STATE

  longint ready_at[SLOTS];
  bit ready_express[SLOTS];

  // TOTALS

  longint samples[GROUPS][$];
  sample_t worst;
  longint repushed;  // a second push before the pick of the first
  longint unmatched;  // a pick with no push seen
  longint dropped;  // ready at a reset

  function automatic string group_name(group_e group);
    case (group)
      EXPRESS: return "express";
      AGED: return "age classes";
      default: return "all";
    endcase
  endfunction

  function automatic void clear_state();
    foreach (ready_at[s]) begin
      if (ready_at[s] >= 0) dropped++;
      ready_at[s] = -1;
    end
  endfunction

  initial begin
    cycle = 0;
    repushed = 0;
    unmatched = 0;
    dropped = 0;
    worst = '{slot: -1, start: 0, stop: 0};
    foreach (ready_at[s]) ready_at[s] = -1;
  end

  // EVENTS
  // The push is taken ahead of the pick, so a ray picked in its own ready
  // cycle counts a wait of zero.

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_state();
    end else begin
      cycle++;

      if (push_valid) begin
        int slot;
        slot = int'(push.req.slot);
        if (ready_at[slot] >= 0) repushed++;
        else begin
          ready_at[slot] = cycle;
          ready_express[slot] = push.express;
        end
      end

      if (pick_valid && pick_ready) begin
        int slot;
        slot = int'(pick.slot);
        if (ready_at[slot] < 0) unmatched++;
        else begin
          longint wait_cycles;
          group_e group;
          wait_cycles = cycle - ready_at[slot];
          group = ready_express[slot] ? EXPRESS : AGED;
          samples[ALL].push_back(wait_cycles);
          samples[group].push_back(wait_cycles);
          if (worst.slot < 0 || wait_cycles > worst.stop - worst.start)
            worst = '{slot: slot, start: ready_at[slot], stop: cycle};
          ready_at[slot] = -1;
        end
      end
    end
  end

  // REPORT

  function automatic void report();
    int left;
    left = 0;
    foreach (ready_at[s]) left += int'(ready_at[s] >= 0);
    for (int g = 0; g < GROUPS; g++) begin
      int size;
      longint median, p99, maximum;
      size = samples[g].size();
      if (g == ALL) $display("FIGURE pick_wait_samples %0d", size);
      if (size == 0) begin
        $display("WAITS %s: no samples", group_name(group_e'(g)));
        continue;
      end
      samples[g].sort();
      median  = samples[g][(size-1)/2];
      p99     = samples[g][(99*size+99)/100-1];
      maximum = samples[g][size-1];
      if (g == ALL) begin
        $display("FIGURE pick_wait_median %0d", median);
        $display("FIGURE pick_wait_p99 %0d", p99);
        $display("FIGURE pick_wait_max %0d", maximum);
      end
      $display(
          "WAITS %s: ready to pick median %0d, 99th percentile %0d, max %0d cycles, %0d samples",
          group_name(group_e'(g)), median, p99, maximum, size);
    end
    if (worst.slot >= 0)
      $display(
          "WAITS longest: slot %0d ready at cycle %0d, picked at %0d",
          worst.slot,
          worst.start,
          worst.stop
      );
    $display(
        "WAITS %0d pushed again before their pick, %0d picks with no push, %0d dropped at reset, %0d left",
        repushed, unmatched, dropped, left);
  endfunction

endmodule
