// Node-read monitor: memory reads by kind and cause, read bus use and loop times.
module tb_reads
  import xrt_pkg::*;
#(
    parameter int REGS  = 128,
    parameter int SETS  = 64,
    parameter int WAYS  = 4,
    parameter int SLOTS = 256
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic                           invalidate,
    // scheduler
    input logic                           push_valid,
    input sched_push_t                    push,
    input logic                           pick_valid,
    input logic                           pick_ready,
    input fetch_req_t                     pick,
    input logic                           advance,
    input logic                           urgent,
    input logic                           s1_valid,
    input logic                           overflow_valid,
    input logic                           free_any,
    // fetch S1 and allocation
    input logic                           lookup_valid,
    input fetch_req_t                     lookup,
    input logic                           lookup_to_s2,
    input logic                           lookup_hit,
    input logic                           overflow_take,
    input logic                           alloc_valid,
    input logic        [      MSHR_W-1:0] alloc_index,
    input logic                           append_valid,
    input logic                           append_overflow,
    input logic        [        MSHR_W:0] free_count,
    input logic                           start_take,
    input logic        [      MSHR_W-1:0] start_index,
    input logic                           release_valid,
    input logic        [      MSHR_W-1:0] release_index,
    // install
    input logic                           install_valid,
    input line_t                          install_line,
    input logic        [$clog2(WAYS)-1:0] install_way,
    // replay hand-off
    input logic                           deliver_take,
    input fetch_req_t                     deliver,
    // AXI4 master
    input axi_req_t                       axi_req,
    input axi_rsp_t                       axi_rsp
);

  typedef enum int {
    K_TLAS = 0,
    K_INST = 1,
    K_BLAS = 2,
    K_TRI  = 3
  } kind_e;

  typedef enum int {
    C_FIRST   = 0,
    C_EVICTED = 1,
    C_RESUME  = 2,
    C_OTHER   = 3
  } cause_e;

  typedef enum byte {
    L_CACHED  = 1,
    L_EVICTED = 2,
    L_READ    = 3   // read, not installed yet
  } line_state_e;

  localparam int KINDS = 4;
  localparam int CAUSES = 4;
  localparam int SET_W = $clog2(SETS);

  // STATE

  longint cycle = 0;
  line_state_e line_state[int unsigned];
  logic [LINE_W-1:0] cached_line[SETS][WAYS];
  logic cached_valid[SETS][WAYS] = '{default: '{default: 1'b0}};
  logic reg_live[REGS];
  logic [LINE_W-1:0] reg_line[REGS];
  kind_e reg_kind[REGS];
  longint reg_alloc[REGS];
  longint reg_issue[REGS];
  longint reg_last[REGS];
  longint reg_start[REGS];

  longint lookups[KINDS] = '{default: 0};
  longint tag_hits[KINDS] = '{default: 0};
  longint reads[KINDS][CAUSES] = '{default: '{default: 0}};
  longint beats[KINDS] = '{default: 0};
  longint other_in_register = 0;  // same line still in a register whose walk has started
  longint other_cached = 0;  // the monitor's copy of the tags holds the line
  longint other_uncached = 0;  // read before and never installed
  longint relookups = 0;
  longint overflow_appends = 0;
  longint full_cycles = 0;
  longint fill_reads = 0;
  longint fill_beats = 0;
  longint spill_writes = 0;
  longint busy_waiting = 0;
  longint idle_waiting = 0;
  longint busy_total = 0;
  longint read_latency_sum = 0;
  longint read_latency_count = 0;
  longint hit_loop_sum = 0;
  longint hit_loop_count = 0;
  longint hit_loop_min = -1;
  longint miss_loop_sum = 0;
  longint miss_loop_count = 0;
  longint hold_sum[4] = '{default: 0};  // AR queue, memory, replay queue, walk
  longint hold_count = 0;
  longint push_time[SLOTS];
  longint wait_sum = 0;
  longint wait_count = 0;
  longint queued = 0;  // rays pushed and not yet picked
  longint queued_sum = 0;
  longint pick_cycles = 0;
  longint stall_held = 0;  // S2 held, so nothing advances
  longint stall_replay = 0;  // a replay delivery keeps S1 full
  longint stall_replay_miss = 0;  // of those, S1 holds a miss that needs no S2 slot
  longint stall_overflow = 0;  // a released ray goes first
  longint stall_other = 0;
  longint no_pick = 0;
  longint no_pick_queued = 0;  // while a ray pushed 8 or more cycles before waits
  longint hit_time[SLOTS];
  longint deliver_time[SLOTS];
  int node_open = 0;

  function automatic kind_e kind_of(fetch_req_t request);
    if (request.kind == FETCH_INST) return K_INST;
    if (request.kind == FETCH_TRI) return K_TRI;
    return (request.mode == MODE_BLAS) ? K_BLAS : K_TLAS;
  endfunction

  function automatic cause_e cause_of(fetch_req_t request);
    int unsigned line;
    line = int'(request.line);
    // a resumed triangle line has only its second triangle left
    if (request.kind == FETCH_TRI && request.tri_mask == 2'b10) return C_RESUME;
    if (!line_state.exists(line)) return C_FIRST;
    if (line_state[line] == L_EVICTED) return C_EVICTED;
    return C_OTHER;
  endfunction

  // COUNTING

  logic [SET_W-1:0] install_set;
  logic node_ar;
  logic fill_ar;
  logic r_beat;
  logic node_beat;

  assign install_set = install_line[SET_W-1:0];
  assign node_ar = axi_req.ar_valid && axi_rsp.ar_ready && axi_req.ar.id != AXI_ID_FILL;
  assign fill_ar = axi_req.ar_valid && axi_rsp.ar_ready && axi_req.ar.id == AXI_ID_FILL;
  assign r_beat = axi_rsp.r_valid && axi_req.r_ready;
  assign node_beat = r_beat && axi_rsp.r.id != AXI_ID_FILL;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int s = 0; s < SETS; s++) begin
        for (int w = 0; w < WAYS; w++) begin
          if (cached_valid[s][w]) line_state[int'(cached_line[s][w])] = L_EVICTED;
          cached_valid[s][w] = 1'b0;
        end
      end
      for (int m = 0; m < REGS; m++) reg_live[m] = 1'b0;
      for (int s = 0; s < SLOTS; s++) begin
        hit_time[s] = -1;
        deliver_time[s] = -1;
        push_time[s] = -1;
      end
      queued = 0;
      node_open = 0;
    end else begin
      cycle++;

      // scheduler wait and pick stalls
      queued_sum += queued;
      if (push_valid) begin
        push_time[int'(push.req.slot)] = cycle;
        queued++;
      end
      if (pick_valid && pick_ready) begin
        if (push_time[int'(pick.slot)] >= 0) begin
          wait_sum += cycle - push_time[int'(pick.slot)];
          wait_count++;
          push_time[int'(pick.slot)] = -1;
          queued--;
        end
        pick_cycles++;
      end else if (pick_valid) begin
        if (!advance) stall_held++;
        else if (urgent && s1_valid) begin
          stall_replay++;
          if (!lookup_to_s2) stall_replay_miss++;
        end else if (overflow_valid && free_any) stall_overflow++;
        else stall_other++;
      end else begin
        bit waiting;
        waiting = 0;
        for (int r = 0; r < SLOTS; r++)
        if (push_time[r] >= 0 && cycle - push_time[r] >= 8) waiting = 1;
        no_pick++;
        if (waiting) no_pick_queued++;
      end

      // lookups and loop times
      if (lookup_valid) begin
        int slot;
        slot = int'(lookup.slot);
        lookups[kind_of(lookup)]++;
        if (lookup_hit) tag_hits[kind_of(lookup)]++;
        if (hit_time[slot] >= 0) begin
          hit_loop_sum += cycle - hit_time[slot];
          hit_loop_count++;
          if (hit_loop_min < 0 || cycle - hit_time[slot] < hit_loop_min)
            hit_loop_min = cycle - hit_time[slot];
        end
        if (deliver_time[slot] >= 0) begin
          miss_loop_sum += cycle - deliver_time[slot];
          miss_loop_count++;
        end
        hit_time[slot] = lookup_to_s2 && lookup_hit ? cycle : -1;
        deliver_time[slot] = -1;
      end
      if (deliver_take) deliver_time[int'(deliver.slot)] = cycle;

      // installs and evictions, ahead of a miss on the line replaced this cycle
      if (invalidate) begin
        for (int s = 0; s < SETS; s++) begin
          for (int w = 0; w < WAYS; w++) begin
            if (cached_valid[s][w]) line_state[int'(cached_line[s][w])] = L_EVICTED;
            cached_valid[s][w] = 1'b0;
          end
        end
      end else if (install_valid) begin
        if (cached_valid[install_set][install_way])
          line_state[int'(cached_line[install_set][install_way])] = L_EVICTED;
        cached_valid[install_set][install_way] = 1'b1;
        cached_line[install_set][install_way] = install_line;
        line_state[int'(install_line)] = L_CACHED;
      end

      // allocation and its cause
      if (alloc_valid) begin
        kind_e  kind;
        cause_e cause;
        kind  = kind_of(lookup);
        cause = cause_of(lookup);
        reads[kind][cause]++;
        if (cause == C_OTHER) begin
          bit in_register;
          bit in_cache;
          in_register = 0;
          in_cache = 0;
          for (int m = 0; m < REGS; m++)
          if (reg_live[m] && reg_line[m] == lookup.line) in_register = 1;
          for (int w = 0; w < WAYS; w++)
          if (cached_valid[lookup.line[SET_W-1:0]][w] && cached_line[lookup.line[SET_W-1:0]][w]
              == lookup.line)
            in_cache = 1;
          if (in_register) other_in_register++;
          if (in_cache) other_cached++;
          if (!in_register && !in_cache) other_uncached++;
        end
        line_state[int'(lookup.line)] = L_READ;
        reg_live[alloc_index] = 1'b1;
        reg_line[alloc_index] = lookup.line;
        reg_kind[alloc_index] = kind;
        reg_alloc[alloc_index] = cycle;
      end
      if (overflow_take) relookups++;
      if (append_valid && append_overflow) overflow_appends++;
      if (free_count == '0) full_cycles++;
      if (start_take) reg_start[start_index] = cycle;
      if (release_valid) begin
        reg_live[release_index] = 1'b0;
        hold_sum[0] += reg_issue[release_index] - reg_alloc[release_index];
        hold_sum[1] += reg_last[release_index] - reg_issue[release_index];
        hold_sum[2] += reg_start[release_index] - reg_last[release_index];
        hold_sum[3] += cycle - reg_start[release_index];
        hold_count++;
      end

      // AXI reads and the read bus
      if (node_ar) reg_issue[int'(axi_req.ar.id[MSHR_W-1:0])] = cycle;
      if (fill_ar) fill_reads++;
      if (axi_req.aw_valid && axi_rsp.aw_ready) spill_writes++;
      if (r_beat) busy_total++;
      if (node_open > 0) begin
        if (r_beat) busy_waiting++;
        else idle_waiting++;
      end
      if (node_beat) begin
        int id;
        id = int'(axi_rsp.r.id[MSHR_W-1:0]);
        beats[reg_kind[id]]++;
        if (axi_rsp.r.last) begin
          reg_last[id] = cycle;
          read_latency_sum += cycle - reg_issue[id];
          read_latency_count++;
        end
      end
      if (r_beat && !node_beat) fill_beats++;
      node_open += int'(node_ar) - int'(node_beat && axi_rsp.r.last);
    end
  end

  // REPORT

  function automatic string kind_name(int kind);
    case (kind)
      K_TLAS:  return "TLAS node";
      K_INST:  return "instance record";
      K_BLAS:  return "BLAS node";
      default: return "triangle line";
    endcase
  endfunction

  final begin
    longint total_reads;
    longint total_lookups;
    total_reads   = 0;
    total_lookups = 0;
    $display("READS %-16s %8s %8s %8s %16s %16s %16s %16s %10s", "RTL", "lookups", "hits", "reads",
             "first reference", "after eviction", "after resume", "other", "bytes");
    for (int k = 0; k < KINDS; k++) begin
      longint total;
      total = 0;
      for (int c = 0; c < CAUSES; c++) total += reads[k][c];
      total_reads += total;
      total_lookups += lookups[k];
      $display("READS %-16s %8d %8d %8d %16d %16d %16d %16d %10d", kind_name(k), lookups[k],
               tag_hits[k], total, reads[k][C_FIRST], reads[k][C_EVICTED], reads[k][C_RESUME],
               reads[k][C_OTHER], beats[k] * BEAT_BITS / 8);
    end
    $display("READS %-16s %8s %8s %8d %16s %16s %16s %16s %10d", "stack fill", "", "", fill_reads,
             "", "", "", "", fill_beats * BEAT_BITS / 8);
    $display(
        "READS total %0d line reads for %0d lookups (%0d of them again after a full register), %0d stack fills, %0d spill writes",
        total_reads, total_lookups, relookups, fill_reads, spill_writes);
    $display(
        "READS other: %0d with the line still in a register whose walk has started, %0d with the line in the cache, %0d read before and never installed",
        other_in_register, other_cached, other_uncached);
    $display("READS no free miss register in %0d cycles, %0d lookups sent to the overflow list",
             full_cycles, overflow_appends);
    $display(
        "READS read bus while a node read waits: %0d cycles busy, %0d idle; busy in %0d of %0d cycles",
        busy_waiting, idle_waiting, busy_total, cycle);
    if (read_latency_count > 0 && hit_loop_count > 0 && miss_loop_count > 0)
      $display(
          "READS mean node read %0.1f cycles from AR to RLAST, hit loop %0.1f cycles (at least %0d), replay to next lookup %0.1f cycles",
          real'(read_latency_sum) / real'(read_latency_count),
          real'(hit_loop_sum) / real'(hit_loop_count),
          hit_loop_min,
          real'(miss_loop_sum) / real'(miss_loop_count)
      );
    if (wait_count > 0)
      $display(
          "READS scheduler: mean wait %0.1f cycles from push to pick, %0.1f rays waiting, picks in %0d cycles, none offered in %0d (%0d of them with a ray pushed 8 or more cycles before)",
          real'(wait_sum) / real'(wait_count),
          real'(queued_sum) / real'(cycle),
          pick_cycles,
          no_pick,
          no_pick_queued
      );
    $display(
        "READS pick refused in %0d cycles: %0d with S2 held, %0d for a replay delivery (%0d with a miss in S1), %0d for a released ray, %0d other",
        stall_held + stall_replay + stall_overflow + stall_other, stall_held, stall_replay,
        stall_replay_miss, stall_overflow, stall_other);
    if (hold_count > 0)
      $display(
          "READS miss register held %0.1f cycles: %0.1f in the AR queue, %0.1f in memory, %0.1f waiting for replay, %0.1f in the walk",
          real'(hold_sum[0] + hold_sum[1] + hold_sum[2] + hold_sum[3]) / real'(hold_count),
          real'(hold_sum[0]) / real'(hold_count),
          real'(hold_sum[1]) / real'(hold_count),
          real'(hold_sum[2]) / real'(hold_count),
          real'(hold_sum[3]) / real'(hold_count)
      );
  end

endmodule

bind xrt_top tb_reads #(
    .REGS (CFG.num_mshr),
    .SETS (CFG.cache_sets),
    .WAYS (CFG.cache_ways),
    .SLOTS(CFG.num_slots)
) u_reads (
    .clk            (clk),
    .rst_n          (rst_n),
    .invalidate     (invalidate),
    .push_valid     (sched_push_valid),
    .push           (sched_push),
    .pick_valid     (pick_valid),
    .pick_ready     (pick_ready),
    .pick           (pick),
    .advance        (u_fetch.advance),
    .urgent         (u_fetch.urgent),
    .s1_valid       (u_fetch.s1_valid),
    .overflow_valid (u_fetch.overflow_valid),
    .free_any       (u_fetch.free_any),
    .lookup_valid   (u_fetch.s1_fire),
    .lookup         (u_fetch.s1),
    .lookup_to_s2   (u_fetch.s1_to_s2),
    .lookup_hit     (u_fetch.s1_hit),
    .overflow_take  (u_fetch.overflow_take),
    .alloc_valid    (u_fetch.alloc_valid),
    .alloc_index    (u_fetch.free_index),
    .append_valid   (u_fetch.append_valid),
    .append_overflow(u_fetch.append_overflow),
    .free_count     (u_fetch.free_count),
    .start_take     (u_fetch.start_take),
    .start_index    (u_fetch.start_index),
    .release_valid  (u_fetch.release_valid),
    .release_index  (u_fetch.release_index),
    .install_valid  (u_fetch.install_valid),
    .install_line   (u_fetch.s2.line),
    .install_way    (u_fetch.victim_way),
    .deliver_take   (u_fetch.deliver_take),
    .deliver        (u_fetch.deliver),
    .axi_req        (axi_req),
    .axi_rsp        (axi_rsp)
);
