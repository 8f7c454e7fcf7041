module tb_latency
  import xrt_pkg::*;
#(
    parameter int SLOTS = 256,
    parameter int REGS = 128,
    parameter int INSTANCE_LIMIT = 40,
    parameter int EXIT_LIMIT = 4,
    parameter int BINS = 128,
    parameter int REPLAY_SPAN = 8  // cycles before a record's arrival that another replay can hold it
) (
    input logic                     clk,
    input logic                     rst_n,
    // fetch S1
    input logic                     lookup_valid,
    input fetch_req_t               lookup,
    input logic                     lookup_to_s2,
    input logic                     lookup_hit,
    // miss registers
    input logic                     alloc_valid,
    input logic        [MSHR_W-1:0] alloc_index,
    input logic                     append_valid,
    input fetch_req_t               append_req,
    input logic                     append_overflow,
    input logic        [MSHR_W-1:0] append_index,
    input logic                     r_valid,
    input logic        [MSHR_W-1:0] r_id,
    input logic                     r_last,
    // traversal control decide stage
    input logic                     decide_valid,
    input logic                     decide_push_en,
    input sched_push_t              decide_push,
    input logic                     transform_valid,
    // scheduler
    input logic                     starve_pick
);

  // An uncontended sample is one that no other express ray was ahead of and
  // whose S1 cycle no other lookup took, except one starvation pick. For a
  // BLAS entry, no other waiter may share its record read, and no other
  // line may complete from REPLAY_SPAN cycles before its arrival to its
  // decision, because replays of other lines hold the record's delivery.
  typedef enum int {
    INSTANCE = 0,
    EXIT = 1,
    AFTER_HIT = 2,  // instance entries split by how the record arrived
    AFTER_BEAT = 3,
    STATIC = 4,  // uncontended entries split by record kind
    MOTION = 5,
    STARVED = 6,  // uncontended entries with a starvation pick in their wait
    EXIT_CLEAR = 7,  // uncontended exits
    ARRIVAL_STATIC = 8,  // record arrival to the entry decision
    ARRIVAL_MOTION = 9
  } kind_e;

  localparam int KINDS = 10;

  typedef enum logic [2:0] {
    IDLE,
    MISSED,   // looked up, register known next cycle
    WAITING,  // on a miss register, last beat not in
    ARRIVED,  // record line is in, transform pending
    ENTERED   // BLAS entry decided, root lookup pending
  } entry_state_e;

  typedef struct {
    kind_e  kind;
    int     slot;
    longint start;
    longint stop;
  } sample_t;

  longint cycle;

  // PER-SLOT STATE

  entry_state_e entry_state[SLOTS];
  int entry_register[SLOTS];
  longint entry_start[SLOTS];
  bit entry_by_beat[SLOTS];
  bit entry_motion[SLOTS];
  int entry_read[SLOTS];  // miss register of the record, or -1
  bit entry_shared[SLOTS];  // other waiters on the same record read

  // wait from the express decision to the S1 lookup
  bit decide_behind[SLOTS];  // another express ray was waiting
  bit decide_starved[SLOTS];  // a starvation pick in the wait
  int decide_others[SLOTS];  // lookups of other slots in the wait
  bit decide_crowded[SLOTS];  // other replays near the record's arrival

  longint line_done_at[$];  // recent last beats, oldest first
  int line_done_read[$];

  bit exit_pending[SLOTS];
  longint exit_start[SLOTS];
  line_t exit_line[SLOTS];

  bit line_done[REGS];  // last beat in since allocation

  // STATISTICS

  longint count[KINDS];
  longint total[KINDS];
  longint minimum[KINDS];
  longint maximum[KINDS];
  longint histogram[KINDS][BINS+1];
  longint samples[KINDS][$];
  sample_t worst[KINDS];
  sample_t over_limit[$];
  longint entries_decided;
  longint exits_decided;
  longint transforms;
  longint dropped;
  longint roots_cached;
  longint roots_uncached;
  int faults;

  function automatic string kind_name(kind_e kind);
    case (kind)
      INSTANCE: return "instance";
      EXIT: return "exit";
      AFTER_HIT: return "instance from S2 hit";
      AFTER_BEAT: return "instance from R beat";
      STATIC: return "static record uncontended";
      MOTION: return "motion record uncontended";
      STARVED: return "record uncontended with a starvation pick";
      EXIT_CLEAR: return "exit uncontended";
      ARRIVAL_STATIC: return "static record to entry decision";
      default: return "motion record to entry decision";
    endcase
  endfunction

  function automatic int limit_of(kind_e kind);
    return kind inside {EXIT, EXIT_CLEAR} ? EXIT_LIMIT : INSTANCE_LIMIT;
  endfunction

  function automatic bit uncontended(int slot);
    return !decide_behind[slot] && !decide_crowded[slot] &&
        decide_others[slot] <= int'(decide_starved[slot]);
  endfunction

  function automatic bit crowded(int slot);
    if (entry_shared[slot]) return 1;
    foreach (line_done_at[i])
    if (line_done_at[i] >= entry_start[slot] - REPLAY_SPAN && line_done_read[i] != entry_read[slot])
      return 1;
    return 0;
  endfunction

  function automatic void fault(string message);
    $display("ERROR: cycle %0d: latency monitor: %s", cycle, message);
    faults++;
  endfunction

  function automatic void record(kind_e kind, int slot, longint start);
    longint  latency;
    sample_t sample;
    if (kind == INSTANCE) begin
      tally(entry_by_beat[slot] ? AFTER_BEAT : AFTER_HIT, slot, start);
      if (uncontended(slot)) begin
        tally(entry_motion[slot] ? MOTION : STATIC, slot, start);
        if (decide_starved[slot]) tally(STARVED, slot, start);
      end
    end
    if (kind == EXIT && uncontended(slot)) tally(EXIT_CLEAR, slot, start);
    tally(kind, slot, start);
    latency = cycle - start;
    sample  = '{kind: kind, slot: slot, start: start, stop: cycle};
    if (latency > longint'(limit_of(kind)) && over_limit.size() < 16) over_limit.push_back(sample);
  endfunction

  function automatic void tally(kind_e kind, int slot, longint start);
    longint  latency;
    sample_t sample;
    latency = cycle - start;
    sample  = '{kind: kind, slot: slot, start: start, stop: cycle};
    if (count[kind] == 0 || latency < minimum[kind]) minimum[kind] = latency;
    if (count[kind] == 0 || latency > maximum[kind]) begin
      maximum[kind] = latency;
      worst[kind]   = sample;
    end
    count[kind]++;
    total[kind] += latency;
    samples[kind].push_back(latency);
    histogram[kind][latency<longint'(BINS)?int'(latency) : BINS]++;
  endfunction

  function automatic void clear_state();
    foreach (entry_state[s]) begin
      if (entry_state[s] == ENTERED || exit_pending[s]) dropped++;
      entry_state[s]  = IDLE;
      exit_pending[s] = 0;
    end
    foreach (line_done[r]) line_done[r] = 0;
  endfunction

  initial begin
    cycle = 0;
    foreach (count[k]) begin
      count[k]   = 0;
      total[k]   = 0;
      minimum[k] = 0;
      maximum[k] = 0;
      foreach (histogram[k][b]) histogram[k][b] = 0;
    end
    entries_decided = 0;
    exits_decided = 0;
    transforms = 0;
    dropped = 0;
    roots_cached = 0;
    roots_uncached = 0;
    faults = 0;
    foreach (entry_state[s]) begin
      entry_state[s]  = IDLE;
      exit_pending[s] = 0;
    end
    foreach (line_done[r]) line_done[r] = 0;
  end

  // EVENTS

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_state();
    end else begin
      cycle++;
      if (transform_valid) transforms++;

      // waits of express rays decided in earlier cycles, up to their lookup
      foreach (entry_state[s]) begin
        if ((entry_state[s] == ENTERED || exit_pending[s]) &&
            !(lookup_valid && int'(lookup.slot) == s)) begin
          if (starve_pick) decide_starved[s] = 1;
          if (lookup_valid) decide_others[s]++;
        end
      end

      // last R beat of a miss register
      if (r_valid && r_last) begin
        int index;
        int waiters;
        index = int'(r_id);
        line_done[index] = 1;
        line_done_at.push_back(cycle);
        line_done_read.push_back(index);
        while (line_done_at[0] < cycle - 512) begin
          void'(line_done_at.pop_front());
          void'(line_done_read.pop_front());
        end
        waiters = 0;
        foreach (entry_state[s])
        waiters += int'(entry_state[s] == WAITING && entry_register[s] == index);
        foreach (entry_state[s]) begin
          if (entry_state[s] == WAITING && entry_register[s] == index) begin
            entry_state[s]   = ARRIVED;
            entry_start[s]   = cycle;
            entry_by_beat[s] = 1;
            entry_read[s]    = index;
            entry_shared[s]  = waiters > 1;
          end
        end
      end

      // waiter append, one cycle after the missed lookup
      if (append_valid && append_req.kind == FETCH_INST) begin
        int slot;
        slot = int'(append_req.slot);
        if (entry_state[slot] != MISSED) begin
          fault($sformatf("append of slot %0d without its missed lookup", slot));
        end else if (append_overflow) begin
          entry_state[slot] = IDLE;
        end else if (line_done[int'(append_index)]) begin
          // The burst completed before this waiter joined, so its line
          // counts as present from the append, as for an S2 hit.
          entry_state[slot]   = ARRIVED;
          entry_start[slot]   = cycle;
          entry_by_beat[slot] = 0;
          entry_read[slot]    = int'(append_index);
          entry_shared[slot]  = 1;
        end else begin
          entry_state[slot] = WAITING;
          entry_register[slot] = int'(append_index);
        end
      end
      if (alloc_valid) line_done[int'(alloc_index)] = 0;

      // decisions of traversal control
      if (decide_valid && decide_push_en && decide_push.express) begin
        int slot;
        slot = int'(decide_push.req.slot);
        decide_behind[slot] = pending() > 0;
        decide_starved[slot] = starve_pick;
        decide_others[slot] = 0;
        decide_crowded[slot] = decide_push.req.mode == MODE_BLAS && crowded(slot);
        if (decide_push.req.mode == MODE_BLAS) begin
          entries_decided++;
          if (entry_state[slot] != ARRIVED)
            fault($sformatf("BLAS entry of slot %0d with no record arrival seen", slot));
          else
            tally(entry_motion[slot] ? ARRIVAL_MOTION : ARRIVAL_STATIC, slot, entry_start[slot]);
          entry_state[slot] = ENTERED;
        end else begin
          exits_decided++;
          if (exit_pending[slot]) fault($sformatf("second BLAS exit of slot %0d", slot));
          exit_pending[slot] = 1;
          exit_start[slot] = cycle;
          exit_line[slot] = decide_push.req.line;
        end
      end

      // S1 lookups
      if (lookup_valid) begin
        int slot;
        slot = int'(lookup.slot);
        if (exit_pending[slot]) begin
          exit_pending[slot] = 0;
          if (lookup.mode != MODE_TLAS || lookup.line != exit_line[slot])
            fault($sformatf(
                  "slot %0d looked up line %0d mode %0d after its BLAS exit to line %0d",
                  slot,
                  lookup.line,
                  lookup.mode,
                  exit_line[slot]
                  ));
          else record(EXIT, slot, exit_start[slot]);
        end
        if (entry_state[slot] == ENTERED) begin
          if (lookup.mode != MODE_BLAS)
            fault($sformatf("slot %0d looked up a TLAS line after its BLAS entry", slot));
          else record(INSTANCE, slot, entry_start[slot]);
          if (lookup_hit) roots_cached++;
          else roots_uncached++;
        end
        entry_state[slot] = IDLE;
        if (lookup.kind == FETCH_INST) begin
          entry_motion[slot] = lookup.motion;
          if (lookup_hit) begin
            entry_state[slot]   = ARRIVED;
            entry_start[slot]   = cycle + 1;
            entry_by_beat[slot] = 0;
            entry_read[slot]    = -1;
            entry_shared[slot]  = 0;
          end else if (!lookup_to_s2) begin
            entry_state[slot] = MISSED;
          end
        end
      end
    end
  end

  // REPORT

  function automatic string histogram_text(kind_e kind);
    string text;
    text = "";
    for (int b = 0; b < BINS; b++) begin
      if (histogram[kind][b] != 0) text = {text, $sformatf(" %0d:%0d", b, histogram[kind][b])};
    end
    if (histogram[kind][BINS] != 0)
      text = {text, $sformatf(" >=%0d:%0d", BINS, histogram[kind][BINS])};
    return text;
  endfunction

  // The figures of the uncontended kinds, and their limits with targets set
  function automatic string figure_label(kind_e kind);
    case (kind)
      STATIC: return "static";
      MOTION: return "motion";
      STARVED: return "starved";
      EXIT_CLEAR: return "exit_uncontended";
      default: return "";
    endcase
  endfunction

  function automatic int report(bit enforce, bit targets = 0);
    int failures;
    failures = faults;
    for (int k = 0; k < KINDS; k++) begin
      kind_e kind;
      bit needed;
      kind = kind_e'(k);
      // Instance records are not cached, so a record hits only in a line
      // that a scene also reaches as a node or triangle line.
      needed = enforce && kind inside {INSTANCE, EXIT, AFTER_BEAT} ||
          targets && figure_label(kind) != "";
      if (count[k] == 0) begin
        $display("LATENCY %s no samples (limit %0d)", kind_name(kind), limit_of(kind));
        if (needed) begin
          $display("ERROR: latency monitor took no %s sample", kind_name(kind));
          failures++;
        end
        continue;
      end
      if (figure_label(kind) != "") begin
        $display("FIGURE %s_latency_max %0d", figure_label(kind), maximum[k]);
        if (targets && maximum[k] > longint'(limit_of(kind))) begin
          $display("ERROR: %s latency %0d cycles, limit %0d (slot %0d from cycle %0d to %0d)",
                   kind_name(kind), maximum[k], limit_of(kind), worst[k].slot, worst[k].start,
                   worst[k].stop);
          failures++;
        end
      end
      $display(
          "LATENCY %s min %0d mean %0.2f max %0d samples %0d (limit %0d, worst slot %0d from %0d to %0d)",
          kind_name(kind), minimum[k], real'(total[k]) / real'(count[k]), maximum[k], count[k],
          limit_of(kind), worst[k].slot, worst[k].start, worst[k].stop);
      if (kind == INSTANCE || kind == EXIT) begin
        string label;
        int size;
        $display("LATENCY %s histogram%s", kind_name(kind), histogram_text(kind));

        // the runner compares these with the targets
        if (kind == INSTANCE) label = "instance";
        else label = "exit";
        samples[k].sort();
        size = samples[k].size();
        $display("FIGURE %s_latency_median %0d", label, samples[k][(size-1)/2]);
        $display("FIGURE %s_latency_p99 %0d", label, samples[k][(99*size+99)/100-1]);
        $display("FIGURE %s_latency_max %0d", label, maximum[k]);
      end
    end
    begin
      foreach (over_limit[i])
      $display(
          "LATENCY over limit: %s slot %0d from cycle %0d to %0d",
          kind_name(
              over_limit[i].kind
          ),
          over_limit[i].slot,
          over_limit[i].start,
          over_limit[i].stop
      );
    end
    $display(
        "LATENCY decided %0d BLAS entries and %0d exits, %0d transform hand-offs, %0d dropped at reset",
        entries_decided, exits_decided, transforms, dropped);
    $display("LATENCY BLAS root lookups %0d cached and %0d uncached", roots_cached, roots_uncached);
    if (enforce && (roots_cached == 0 || roots_uncached == 0)) begin
      $display("ERROR: the case needs both cached and uncached BLAS roots");
      failures++;
    end

    // consistency
    if (count[INSTANCE] > transforms) begin
      $display("ERROR: %0d instance samples from %0d transform hand-offs", count[INSTANCE],
               transforms);
      failures++;
    end
    if (count[INSTANCE] + count[EXIT] + dropped + longint'(pending()) != entries_decided + exits_decided)
    begin
      $display("ERROR: latency samples %0d and %0d, %0d dropped, %0d pending, for %0d decisions",
               count[INSTANCE], count[EXIT], dropped, pending(), entries_decided + exits_decided);
      failures++;
    end
    if (pending() != 0) begin
      $display("ERROR: %0d BLAS entries or exits never reached S1", pending());
      failures++;
    end
    return failures;
  endfunction

  function automatic int pending();
    int left;
    left = 0;
    foreach (entry_state[s]) left += int'(entry_state[s] == ENTERED) + int'(exit_pending[s]);
    return left;
  endfunction

endmodule
