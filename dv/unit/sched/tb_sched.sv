// Checks xrt_sched for pick order, express order, starvation bound and age epochs.
module tb_sched;
  import xrt_pkg::*;

`ifdef SCHED_TB_DEFAULT
  localparam xrt_cfg_t CFG = XRT_CFG_DEFAULT;
`elsif SCHED_TB_TINY
  localparam xrt_cfg_t CFG = '{
      num_slots: 4,
      num_mshr: 4,
      cache_sets: 4,
      cache_ways: 4,
      ring_depth: 16,
      stack_limit: 256,
      express_depth: 2,
      starve_period: 4,
      epoch_rays: 2,
      errlog_depth: 8,
      box_fifo_depth: 32,
      tri_fifo_depth: 64,
      xform_fifo_depth: 48,

      bin_depth: 4
  };
`else
  localparam xrt_cfg_t CFG = XRT_CFG_SMALL;
`endif
  localparam int SLOTS = CFG.num_slots;
  localparam int PERIOD = CFG.starve_period;
  localparam int EPOCH_RAYS = CFG.epoch_rays;
  localparam int EXPRESS_DEPTH = CFG.express_depth;
  localparam int CLASSES = 8;
  // Picks from a push to its own pick. An age request waits for one turn per
  // slot, a partial period and the front requests that pass a read parked in
  // the spare register. An express request at place N of the express order
  // waits for N - 1 older ones, ceil(N / (PERIOD - 1)) turns and the three
  // requests already in the output pipeline.
  localparam longint BOUND = PERIOD * SLOTS + PERIOD + EXPRESS_DEPTH;
  localparam int RANDOM_CYCLES = SLOTS > 64 ? 8000 : 20000;
  localparam int BURST_PUSHES = 256;

  // DUT

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic push_valid;
  sched_push_t push;
  logic new_ray_valid;
  logic free_valid;
  slot_t free_slot;
  logic pick_valid;
  logic pick_ready;
  fetch_req_t pick;

  always #5 clk = !clk;

  xrt_sched #(
      .CFG(CFG)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .push_valid   (push_valid),
      .push         (push),
      .new_ray_valid(new_ray_valid),
      .free_valid   (free_valid),
      .free_slot    (free_slot),
      .pick_valid   (pick_valid),
      .pick_ready   (pick_ready),
      .pick         (pick)
  );

  // CHECK BOOKKEEPING

  int errors = 0;
  longint total_picks = 0;
  longint age_checked = 0;
  longint turn_picks = 0;
  longint bypass_seen = 0;
  longint max_wait = 0;
  longint unpushed_frees = 0;
  longint unpushed_rays = 0;  // rays counted without a push
  longint unpushed_advances = 0;  // epochs opened by such a ray
  longint unpushed_merges = 0;  // merges in those cycles

  function automatic void check(input bit ok, input string what);
    if (!ok) begin
      errors++;
      $display("%0t ERROR %s", $time, what);
      if (errors > 20) $fatal(1, "too many errors");
    end
  endfunction

  // SLOT MODEL

  typedef enum {
    IDLE,
    QUEUED,
    FLIGHT
  } state_e;

  state_e state[SLOTS];
  fetch_req_t request[SLOTS];
  longint push_cycle[SLOTS];
  longint push_pick_count[SLOTS];
  bit is_express[SLOTS];
  bit direct_path[SLOTS];  // front FIFO or bypass, straight to the output register
  bit express_found_empty[SLOTS];
  longint express_limit[SLOTS];  // picks bound from its place in the express order
  longint express_cycle_limit[SLOTS];  // the same in cycles, with pick_ready high
  longint epoch_of[SLOTS];
  bit frozen[SLOTS];  // left alone by the random driver

  // Age epochs, numbered without wrapping
  int live[longint];
  longint current_epoch;
  int epoch_rays;
  longint merges;
  longint merged_at[int];  // slot to cycle of the merge that moved it

  // Round-robin bookkeeping of a queued age ray
  longint rivals[SLOTS];  // slots that can take its class's age picks before it
  longint overtakes[SLOTS];  // age picks of its own class since it became visible
  longint passed_before[SLOTS];  // the same before the merges it went through
  longint express_passed[SLOTS];
  bit outranked[SLOTS];  // an older class took an age pick meanwhile
  longint lap_checks = 0;
  longint longest_lap = 0;

  // Class changes of the last HISTORY cycles, newest last, so that each age
  // pick is checked against the classes of the cycle it was issued in
  localparam int HISTORY = 64;
  longint change_cycle[$];
  int change_slot[$];
  longint change_epoch[$];  // epoch of the slot before the change
  longint history_floor;  // classes are known from this cycle on

  // Merges of the last HISTORY cycles
  longint merge_cycle[$];
  longint merge_reused[$];
  bit merge_fresh[$];  // a ray of the reused class became ready the cycle before
  bit merge_idle[$];  // no ray of the reused class was queued

  // Merge coincidences
  longint last_merge_cycle = -10;
  longint last_merge_epoch = -1;
  longint merge_age_picks = 0;
  longint merge_turn_picks = 0;
  longint merge_frees = 0;

  // Waits of the long-ray phase, in picks and cycles
  bit long_phase = 1'b0;
  int long_rays = 0;  // slots below this hold long rays
  longint long_settled;  // first cycle with every long ray in one class
  longint long_waits[$];
  longint long_wait_cycles[$];
  longint short_waits[$];
  longint short_wait_cycles[$];

  int express_queue[$];
  int direct_outstanding;
  int order_outstanding;
  longint cycle;
  longint picks;
  longint last_stall;  // last cycle with pick_ready low
  longint max_express_wait = 0;
  longint express_cycle_checks = 0;

  // Issue times are known only while pick_ready has been high since reset.
  bit strict;
  bit issued_at[longint];
  bit direct_seen[longint];
  bit turn_read_at[longint];
  longint express_issue[int];  // slot to issue time, for the FIFO priority check
  longint delayed_express[$];

  function automatic void model_reset();
    foreach (state[s]) begin
      state[s] = IDLE;
      is_express[s] = 1'b0;
      direct_path[s] = 1'b0;
    end
    live.delete();
    current_epoch = 0;
    epoch_rays = 0;
    merged_at.delete();
    change_cycle.delete();
    change_slot.delete();
    change_epoch.delete();
    history_floor = -1;
    merge_cycle.delete();
    merge_reused.delete();
    merge_fresh.delete();
    merge_idle.delete();
    express_queue.delete();
    direct_outstanding = 0;
    order_outstanding = 0;
    cycle = 0;
    picks = 0;
    last_stall = 0;
    issued_at.delete();
    issue_total = 0;
    direct_seen.delete();
    turn_read_at.delete();
    express_issue.delete();
    delayed_express.delete();
  endfunction

  longint issue_total;

  // Issues land almost in time order, so count back from the newest.
  function automatic longint issues_before(longint time_limit);
    longint count = issue_total;
    longint t;
    if (issued_at.last(t)) begin
      do begin
        if (t < time_limit) break;
        count--;
      end while (issued_at.prev(
          t
      ));
    end
    return count;
  endfunction

  function automatic void note_change(int slot, longint epoch);
    change_cycle.push_back(cycle);
    change_slot.push_back(slot);
    change_epoch.push_back(epoch);
  endfunction

  function automatic void trim_history();
    while (change_cycle.size() != 0 && change_cycle[0] < cycle - HISTORY) begin
      history_floor = change_cycle[0];
      void'(change_cycle.pop_front());
      void'(change_slot.pop_front());
      void'(change_epoch.pop_front());
    end
    while (merge_cycle.size() != 0 && merge_cycle[0] < cycle - HISTORY) begin
      void'(merge_cycle.pop_front());
      void'(merge_reused.pop_front());
      void'(merge_fresh.pop_front());
      void'(merge_idle.pop_front());
    end
  endfunction

  // Epochs as the DUT holds them during cycle AT, which has seen the class
  // changes of the cycles before it only
  function automatic void epochs_in(input longint at, output longint epochs[SLOTS]);
    foreach (epochs[x]) epochs[x] = epoch_of[x];
    check(at > history_floor, $sformatf("class history does not reach back to cycle %0d", at));
    for (int i = change_cycle.size() - 1; i >= 0 && change_cycle[i] >= at; i--) begin
      epochs[change_slot[i]] = change_epoch[i];
    end
  endfunction

  // Epoch rule: a new ray opens the next epoch once the current one holds
  // EPOCH_RAYS rays. The class the new epoch reuses joins the second-oldest
  // class in the same cycle, so the oldest live epoch is never more than
  // CLASSES - 1 behind.
  function automatic void merge_reused_class();
    longint reused = current_epoch - CLASSES;
    longint target = reused + 1;
    int reused_count;
    int target_count;
    if (!live.exists(reused)) return;
    reused_count = live[reused];
    live.delete(reused);
    if (reused_count == 0) return;
    merges++;
    last_merge_cycle = cycle;
    last_merge_epoch = target;
    target_count = live.exists(target) ? live[target] : 0;
    merge_cycle.push_back(cycle);
    merge_reused.push_back(reused);
    merge_fresh.push_back(1'b0);
    merge_idle.push_back(1'b1);
    foreach (state[x]) begin
      if (state[x] == QUEUED && !is_express[x] && epoch_of[x] == reused) begin
        merge_idle[$] = 1'b0;
        if (push_cycle[x] == cycle - 1) merge_fresh[$] = 1'b1;
      end
    end
    foreach (state[x]) begin
      if (state[x] == IDLE) continue;
      if (epoch_of[x] == reused) begin
        note_change(x, epoch_of[x]);
        epoch_of[x] = target;
        merged_at[x] = cycle;
        passed_before[x] += overtakes[x];
        overtakes[x] = 0;
        rivals[x] = target_count + reused_count;
      end else if (epoch_of[x] == target) begin
        rivals[x] += reused_count;
      end
    end
    live[target] = target_count + reused_count;
  endfunction

  // Every ray that takes a slot counts, whether or not it ever pushes.
  function automatic void count_ray(bit pushed);
    if (epoch_rays == EPOCH_RAYS) begin
      longint merges_before = merges;
      current_epoch++;
      epoch_rays = 0;
      merge_reused_class();
      if (!pushed) begin
        unpushed_advances++;
        unpushed_merges += merges - merges_before;
      end
    end
    epoch_rays++;
  endfunction

  function automatic void assign_epoch(int slot);
    count_ray(1'b1);
    foreach (state[x]) if (state[x] != IDLE && epoch_of[x] == current_epoch) rivals[x]++;
    note_change(slot, -1);
    epoch_of[slot] = current_epoch;
    if (!live.exists(current_epoch)) live[current_epoch] = 0;
    live[current_epoch]++;
  endfunction

  // Age picks issued in the cycle of a merge, by the class they take
  longint pick_oldest = 0;
  longint pick_second_fresh = 0;  // while a ray of the oldest class has just become ready
  longint pick_second_idle = 0;  // while the oldest class has no queued ray
  longint pick_current = 0;
  longint pick_other = 0;

  function automatic void merge_pick(int slot, longint issue, longint epoch);
    foreach (merge_cycle[i]) begin
      if (merge_cycle[i] != issue) continue;
      if (epoch == merge_reused[i]) pick_oldest++;
      else if (epoch == merge_reused[i] + 1 && merge_fresh[i]) pick_second_fresh++;
      else if (epoch == merge_reused[i] + 1 && merge_idle[i]) pick_second_idle++;
      else if (epoch == merge_reused[i] + CLASSES - 1) pick_current++;
      else pick_other++;
    end
  endfunction

  // The classes are those of the issue cycle, so a merge between the issue
  // and the pick hides no violation. A pick of its own class that a ray saw
  // before a merge moved it counts towards its old class.
  function automatic void check_age(int slot, longint issue);
    longint epochs[SLOTS];
    age_checked++;
    epochs_in(issue, epochs);
    foreach (state[x]) begin
      if (x != slot && state[x] == QUEUED && !is_express[x] && push_cycle[x] <= issue - 2) begin
        if (epochs[x] < epochs[slot]) check(0, $sformatf(
              "slot %0d (epoch %0d) issued at %0d before slot %0d (epoch %0d)",
              slot,
              epochs[slot],
              issue,
              x,
              epochs[x]
              ));
        if (epochs[x] != epochs[slot]) outranked[x] = 1'b1;
        else if (epochs[x] == epoch_of[x]) overtakes[x]++;
        else passed_before[x]++;
      end
    end
    merge_pick(slot, issue, epochs[slot]);
    // An express push in the cycle of the issue already holds the age pick back.
    foreach (state[x]) begin
      if (is_express[x] && state[x] == QUEUED && push_cycle[x] <= issue) begin
        check(0, $sformatf("age pick at %0d while express slot %0d waits", issue, x));
      end
    end
    foreach (express_issue[x]) begin
      if (express_issue[x] < issue - 1000) express_issue.delete(x);
      else if (express_issue[x] >= issue && push_cycle[x] <= issue && is_express[x]) begin
        check(0, $sformatf("age pick at %0d ahead of express slot %0d", issue, x));
      end
    end
  endfunction

  // A ray whose class took every age pick while it waited is passed by each
  // other ray of the class at most once, give or take the candidate register.
  // A merge starts that count again for the rays of the reused class, which
  // take the rotation of the class they join. The wait adds the express
  // picks and a starvation turn for every PERIOD - 1 other picks.
  localparam int LAP_SLACK = 2;
  localparam int PIPE_PICKS = 4;

  function automatic void check_lap(int slot, longint wait_picks, longint issue, bit turn);
    longint age_allowed;
    longint bound;
    if (issue - last_merge_cycle <= 1 && last_merge_cycle - issue <= 1 &&
        epoch_of[slot] == last_merge_epoch) begin
      if (turn) merge_turn_picks++;
      else merge_age_picks++;
    end
    if (outranked[slot]) return;
    lap_checks++;
    if (overtakes[slot] > longest_lap) longest_lap = overtakes[slot];
    if (overtakes[slot] > rivals[slot] - 1 + LAP_SLACK) check(0, $sformatf(
          "slot %0d (epoch %0d) passed by %0d age picks of its class, %0d rays in it",
          slot,
          epoch_of[slot],
          overtakes[slot],
          rivals[slot]
          ));
    age_allowed = passed_before[slot] + rivals[slot] - 1 + LAP_SLACK + PIPE_PICKS;
    bound = age_allowed + express_passed[slot] +
        (age_allowed + express_passed[slot] + PERIOD + PERIOD - 2) / (PERIOD - 1);
    if (wait_picks > bound) check(0, $sformatf(
          "slot %0d (epoch %0d) waited %0d picks with its class first, bound %0d",
          slot,
          epoch_of[slot],
          wait_picks,
          bound
          ));
  endfunction

  // BURST BOOKKEEPING
  // During an express burst every age pick but the two already in the output
  // registers must be a starvation turn: the first queued age slot after the
  // previous turn, with PERIOD - 1 express picks between two turns.

  bit burst_on = 1'b0;
  int burst_pushes;
  int burst_age_picks;
  int burst_express_picks;
  int burst_gap;
  int burst_turns;
  int burst_pointer;
  longint burst_pointer_cycle;
  longint burst_gap_checks = 0;
  longint burst_chain_checks = 0;

  function automatic void burst_pick(int slot);
    if (!burst_on) return;
    if (is_express[slot]) begin
      burst_gap++;
      burst_express_picks++;
      if (burst_pushes == BURST_PUSHES && express_queue.size() == 0) burst_on = 1'b0;
      return;
    end
    burst_age_picks++;
    if (burst_age_picks <= 2) return;
    // Slots pushed before the previous turn was picked were in the ready set
    // when this turn was read. Later pushes are rays that turns took and that
    // came back, so they sit behind the pointer.
    if (burst_pointer >= 0) begin
      for (int step = 1; step < SLOTS; step++) begin
        automatic int x = (burst_pointer + step) % SLOTS;
        if (x == slot) break;
        if (state[x] == QUEUED && !is_express[x] && push_cycle[x] < burst_pointer_cycle) begin
          check(0, $sformatf(
                "burst turn took slot %0d, slot %0d comes first after slot %0d",
                slot,
                x,
                burst_pointer
                ));
          break;
        end
      end
      burst_chain_checks++;
    end
    if (burst_turns >= 2) begin
      check(burst_gap == PERIOD - 1, $sformatf(
            "burst: %0d express picks between two turns, expected %0d", burst_gap, PERIOD - 1));
      burst_gap_checks++;
    end
    burst_turns++;
    burst_pointer = slot;
    burst_pointer_cycle = cycle;
    burst_gap = 0;
  endfunction

  // MONITOR

  always @(posedge clk) begin
    if (rst_n) begin
      cycle++;
      trim_history();

      if (!pick_ready) last_stall = cycle;

      // picks first, so a push sees the express order as the DUT does
      if (pick_valid && pick_ready) begin
        automatic int s = int'(pick.slot);
        longint issue;
        longint wait_picks;
        picks++;
        total_picks++;
        check(s < SLOTS && state[s] == QUEUED, $sformatf("pick of slot %0d, not queued", s));
        check(pick == request[s], $sformatf("pick payload of slot %0d", s));
        wait_picks = picks - push_pick_count[s];
        if (wait_picks > max_wait) max_wait = wait_picks;

        if (is_express[s]) begin
          foreach (state[x]) if (state[x] == QUEUED && !is_express[x]) express_passed[x]++;
          if (wait_picks > max_express_wait) max_express_wait = wait_picks;
          check(wait_picks <= express_limit[s], $sformatf(
                "express slot %0d waited %0d picks, bound %0d", s, wait_picks, express_limit[s]));
          check(express_queue.size() != 0 && express_queue[0] == s, $sformatf(
                "express slot %0d out of order", s));
          if (express_queue.size() != 0) void'(express_queue.pop_front());
          if (direct_path[s]) direct_outstanding--;
          else order_outstanding--;
          if (strict) begin
            automatic int held = 0;
            if (direct_path[s]) begin
              issue = cycle - 1;
              direct_seen[cycle] = 1'b1;
            end else begin
              while (direct_seen.exists(cycle - 1 - held)) held++;
              issue = cycle - 2 - held;
            end
            check(!issued_at.exists(issue), "two issues in one cycle");
            issued_at[issue] = 1'b1;
            issue_total++;
            express_issue[s] = issue;
            if (express_found_empty[s]) begin
              if (cycle - push_cycle[s] == 1) bypass_seen++;
              else delayed_express.push_back(push_cycle[s]);
              check(cycle - push_cycle[s] <= 2, $sformatf(
                    "express slot %0d took %0d cycles from an empty order", s, cycle - push_cycle[s]
                    ));
            end
          end
          // with pick_ready high since the push, the bound holds in cycles too
          if (push_cycle[s] > last_stall) begin
            express_cycle_checks++;
            check(cycle - push_cycle[s] <= express_cycle_limit[s], $sformatf(
                  "express slot %0d took %0d cycles, bound %0d",
                  s,
                  cycle - push_cycle[s],
                  express_cycle_limit[s]
                  ));
          end
        end else begin
          check(wait_picks <= BOUND, $sformatf("slot %0d waited %0d picks", s, wait_picks));
          if (strict) begin
            automatic int held = 0;
            longint number;
            while (direct_seen.exists(cycle - 1 - held)) held++;
            issue = cycle - 2 - held;
            check(!issued_at.exists(issue), "two issues in one cycle");
            check(push_cycle[s] <= issue - 2, $sformatf("slot %0d issued too early", s));
            number = issues_before(issue) + 1;
            issued_at[issue] = 1'b1;
            issue_total++;
            if (number % PERIOD == 0) begin
              turn_read_at[issue] = 1'b1;
              turn_picks++;
            end else begin
              check_age(s, issue);
            end
            check_lap(s, wait_picks, issue, number % PERIOD == 0);
          end
          if (long_phase && long_settled >= 0 && push_cycle[s] >= long_settled) begin
            if (s < long_rays) begin
              long_waits.push_back(wait_picks);
              long_wait_cycles.push_back(cycle - push_cycle[s]);
            end else begin
              short_waits.push_back(wait_picks);
              short_wait_cycles.push_back(cycle - push_cycle[s]);
            end
          end
        end
        burst_pick(s);
        state[s] = FLIGHT;
      end

      // A ray that makes no push at its first step is counted alone.
      if (new_ray_valid && !push_valid) begin
        unpushed_rays++;
        count_ray(1'b0);
      end

      if (push_valid) begin
        automatic int s = int'(push.req.slot);
        check(s < SLOTS && state[s] != QUEUED, "push of a queued slot");
        check(push.first == new_ray_valid, "first push and new ray apart");
        if (push.first) begin
          check(state[s] == IDLE, "first push of a live slot");
          assign_epoch(s);
        end else begin
          check(state[s] == FLIGHT, "push of a slot that is not in flight");
        end
        state[s] = QUEUED;
        rivals[s] = live[epoch_of[s]];
        overtakes[s] = 0;
        passed_before[s] = 0;
        express_passed[s] = 0;
        outranked[s] = 1'b0;
        request[s] = push.req;
        push_cycle[s] = cycle;
        push_pick_count[s] = picks;
        // Express rule: the front FIFO or the bypass while no request waits
        // in the order FIFO or is read for it, else the order FIFO.
        is_express[s] = push.express;
        direct_path[s] = 1'b0;
        express_found_empty[s] = 1'b0;
        if (push.express) begin
          automatic longint place = express_queue.size() + 1;
          direct_path[s] = order_outstanding == 0 && direct_outstanding < EXPRESS_DEPTH;
          express_found_empty[s] = order_outstanding == 0 && direct_outstanding == 0;
          if (direct_path[s]) direct_outstanding++;
          else order_outstanding++;
          express_queue.push_back(s);
          express_limit[s] = place + (place + PERIOD - 2) / (PERIOD - 1) + 3;
          express_cycle_limit[s] = place + 2 * ((place + PERIOD - 2) / (PERIOD - 1)) + 2;
        end
      end

      // A ray that ends before its first push frees a slot that took no class.
      if (free_valid) begin
        automatic int s = int'(free_slot);
        check(state[s] != QUEUED, "free of a queued slot");
        if (state[s] == FLIGHT) live[epoch_of[s]]--;
        else unpushed_frees++;
        if (merged_at.exists(s)) begin
          if (merged_at[s] == cycle) merge_frees++;
          merged_at.delete(s);
        end
        state[s] = IDLE;
      end
    end
  end

  // PROOF INVARIANTS
  // The invariants of the scheduler's merge proofs, with the slot model and
  // the reference epochs in place of the proof's shadow. They are formed a
  // little after the falling edge, once the driver and the monitor are done,
  // and checked at the next rising edge.

  bit ready_before[SLOTS];
  bit proof_classes_ok = 1'b1;
  bit proof_places_ok = 1'b1;
  bit proof_fifos_ok = 1'b1;
  bit proof_candidates_ok = 1'b1;

  always @(posedge clk) begin
    foreach (ready_before[x]) ready_before[x] <= dut.ready_q[x];
  end

  always @(negedge clk) begin
    automatic int places[SLOTS];
    automatic int members[CLASSES];
    automatic int front_count;
    automatic int front_read;
    automatic int order_count;
    automatic int order_read;
    #1;
    front_count = int'(dut.u_express_fifo.count);
    front_read = int'(dut.u_express_fifo.read_pointer);
    order_count = int'(dut.u_express_order.count);
    order_read = int'(dut.u_express_order.read_pointer);

    // classes and live counts
    proof_classes_ok = int'(dut.epoch_q) == current_epoch % CLASSES &&
        int'(dut.epoch_rays_q) == epoch_rays;
    foreach (members[k]) members[k] = 0;
    foreach (state[x]) begin
      if (state[x] == IDLE) begin
        proof_classes_ok &= !dut.aged_q[x];
      end else begin
        proof_classes_ok &= dut.aged_q[x] && int'(dut.class_q[x]) == epoch_of[x] % CLASSES;
        members[epoch_of[x]%CLASSES]++;
      end
    end
    foreach (members[k]) proof_classes_ok &= int'(dut.live_q[k]) == members[k];

    // each queued slot in one place at most
    foreach (places[x]) places[x] = int'(dut.ready_q[x]);
    if (dut.read_pending_q) places[dut.read_slot_q]++;
    if (dut.spare_valid_q && int'(dut.spare_q.slot) < SLOTS) places[dut.spare_q.slot]++;
    if (dut.out_valid_q && int'(dut.out_q.slot) < SLOTS) places[dut.out_q.slot]++;
    for (int i = 0; i < front_count && i < EXPRESS_DEPTH; i++) begin
      automatic int slot = int'(dut.u_express_fifo.storage[(front_read+i)%EXPRESS_DEPTH].slot);
      if (slot < SLOTS) places[slot]++;
    end
    for (int i = 0; i < order_count && i < SLOTS; i++) begin
      places[dut.u_express_order.storage[(order_read+i)%SLOTS]]++;
    end
    proof_places_ok = !(dut.spare_valid_q && dut.read_pending_q) &&
        (!dut.spare_valid_q || dut.out_valid_q) &&
        (!dut.spare_valid_q || int'(dut.spare_q.slot) < SLOTS) &&
        (!dut.out_valid_q || int'(dut.out_q.slot) < SLOTS);
    foreach (places[x]) proof_places_ok &= places[x] <= 1 && (places[x] == 0 || state[x] == QUEUED);

    // FIFO pointers
    proof_fifos_ok = front_count <= EXPRESS_DEPTH && dut.u_express_fifo.out_valid == (front_count != 0) &&
        int'(dut.u_express_fifo.write_pointer) == (front_read + front_count) % EXPRESS_DEPTH &&
        order_count <= SLOTS && dut.u_express_order.out_valid == (order_count != 0) &&
        int'(dut.u_express_order.write_pointer) == (order_read + order_count) % SLOTS;

    // a class candidate for every slot ready two cycles, unless a turn claims it
    proof_candidates_ok = !dut.starve_fresh || dut.ready_q[dut.starve_slot_q];
    foreach (state[x]) begin
      if (dut.ready_q[x] && ready_before[x] && !(dut.starve_claim && int'(dut.starve_slot_q) == x))
        proof_candidates_ok &= dut.cand_valid_q[dut.class_q[x]];
    end
  end

  a_proof_classes :
  assert property (@(posedge clk) disable iff (!rst_n) proof_classes_ok)
  else $error("age classes or live counts differ from the reference epochs");

  a_proof_places :
  assert property (@(posedge clk) disable iff (!rst_n) proof_places_ok)
  else $error("a queued slot is held in two places, or a slot that is not queued in one");

  a_proof_fifos :
  assert property (@(posedge clk) disable iff (!rst_n) proof_fifos_ok)
  else $error("express FIFO pointers disagree with the count");

  a_proof_candidates :
  assert property (@(posedge clk) disable iff (!rst_n) proof_candidates_ok)
  else $error("a slot ready for two cycles has no candidate in its class");

  // DRIVER

  int push_percent = 0;
  int express_percent = 0;
  int first_percent = 50;
  int free_percent = 0;
  int unpushed_percent = 0;
  int count_percent = 0;  // rays counted without a push, in cycles without one
  int ready_percent = 100;

  function automatic int random_slot(state_e wanted, int avoid);
    int choices[$];
    foreach (state[s]) if (state[s] == wanted && !frozen[s] && s != avoid) choices.push_back(s);
    if (choices.size() == 0) return -1;
    return choices[$urandom%choices.size()];
  endfunction

  task automatic drive_push(int slot, bit first, bit express);
    push_valid = 1'b1;
    push.req.slot = slot_t'(slot);
    push.req.mode = mode_e'($urandom % 2);
    push.req.kind = fetch_kind_e'($urandom % 3);
    push.req.wide = 1'($urandom);
    push.req.line = line_t'($urandom);
    push.req.half = 1'($urandom);
    push.req.tri_mask = 2'($urandom);
    push.express = express;
    push.first = first;
    new_ray_valid = first;
  endtask

  // a new ray that ends or answers with a candidate at its first step
  task automatic drive_unpushed_ray();
    push_valid = 1'b0;
    new_ray_valid = 1'b1;
  endtask

  bit random_traffic = 1'b0;

  always @(negedge clk) begin
    if (random_traffic) begin
      automatic int pushed = -1;
      push_valid = 1'b0;
      new_ray_valid = 1'b0;
      free_valid = 1'b0;
      if ($urandom % 100 < push_percent) begin
        automatic bit first = $urandom % 100 < first_percent;
        automatic int slot = random_slot(first ? IDLE : FLIGHT, -1);
        if (slot < 0) begin
          first = !first;
          slot  = random_slot(first ? IDLE : FLIGHT, -1);
        end
        if (slot >= 0) begin
          drive_push(slot, first, $urandom % 100 < express_percent);
          pushed = slot;
        end
      end
      if (pushed < 0 && $urandom % 100 < count_percent) drive_unpushed_ray();
      if ($urandom % 100 < free_percent) begin
        automatic int slot = random_slot(FLIGHT, pushed);
        if (slot >= 0) begin
          free_valid = 1'b1;
          free_slot  = slot_t'(slot);
        end
      end
      if (!free_valid && $urandom % 100 < unpushed_percent) begin
        automatic int slot = random_slot(IDLE, pushed);
        if (slot >= 0) begin
          free_valid = 1'b1;
          free_slot  = slot_t'(slot);
        end
      end
      pick_ready = $urandom % 100 < ready_percent;
    end
  end

  task automatic cycles(input int count);
    repeat (count) @(negedge clk);
  endtask

  task automatic idle_inputs();
    push_valid = 1'b0;
    new_ray_valid = 1'b0;
    free_valid = 1'b0;
  endtask

  // Reset the DUT and the model, with pick_ready held high afterwards so
  // that every issue time is known.
  task automatic restart(input bit strict_mode);
    random_traffic = 1'b0;
    idle_inputs();
    @(negedge clk);
    rst_n = 1'b0;
    cycles(2);
    model_reset();
    foreach (frozen[s]) frozen[s] = 1'b0;
    strict = strict_mode;
    pick_ready = 1'b1;
    ready_percent = 100;
    unpushed_percent = 0;
    count_percent = 0;
    rst_n = 1'b1;
  endtask

  // Stop pushing and wait until every queued slot has been picked.
  task automatic drain(input string phase);
    int waited = 0;
    bit busy = 1'b1;
    random_traffic = 1'b0;
    idle_inputs();
    pick_ready = 1'b1;
    while (busy && waited < 100000) begin
      busy = 1'b0;
      foreach (state[s]) if (state[s] == QUEUED) busy = 1'b1;
      cycles(1);
      waited++;
    end
    check(!busy, $sformatf("%s: queued slots never picked", phase));
    // A bypass waits for a starvation turn, or for a read that a direct
    // request pushed into the spare register the cycle before.
    foreach (delayed_express[i]) begin
      check(turn_read_at.exists(delayed_express[i]) || direct_seen.exists(delayed_express[i]),
            $sformatf("%s: express push at %0d delayed without a cause", phase, delayed_express[i]
            ));
    end
    delayed_express.delete();
  endtask

  // TEST PHASES

  task automatic phase_random(input bit strict_mode, input int length);
    $display("random traffic, %s", strict_mode ? "pick_ready high" : "backpressure");
    restart(strict_mode);
    push_percent = 80;
    express_percent = 10;
    first_percent = 40;
    free_percent = 25;
    unpushed_percent = 10;
    count_percent = 20;
    ready_percent = strict_mode ? 100 : 60;
    random_traffic = 1'b1;
    cycles(length);
    drain("random");
  endtask

  task automatic phase_express();
    longint bypass_start = bypass_seen;
    $display("express lane");
    restart(1'b1);
    push_percent = 50;
    express_percent = 100;
    first_percent = 30;
    free_percent = 20;
    random_traffic = 1'b1;
    cycles(2000);
    drain("express");
    check(bypass_seen - bypass_start > 200, "express bypass seldom taken");
    // mixed with a full ready set
    push_percent = 90;
    express_percent = 15;
    random_traffic = 1'b1;
    cycles(4000);
    drain("express mixed");
  endtask

  // A young ray among older rays that are always ready is only issued by
  // starvation turns.
  task automatic phase_starvation();
    int old_slots = SLOTS * 3 / 4;
    int young = SLOTS - 1;
    longint young_waits[$];
    longint young_push;
    longint longest = 0;
    $display("starvation bound");
    // Fill the ready set with the fetch unit stalled, so that older rays are
    // always ready once picks start.
    restart(1'b0);
    pick_ready = 1'b0;
    for (int s = 0; s < SLOTS; s++) begin
      @(negedge clk);
      idle_inputs();
      drive_push(s, 1'b1, 1'b0);
    end
    @(negedge clk);
    idle_inputs();
    cycles(4);
    pick_ready = 1'b1;
    young_push = -1;
    repeat (PERIOD * SLOTS * (SLOTS > 64 ? 4 : 12)) begin
      int slot = -1;
      @(negedge clk);
      idle_inputs();
      // re-push the oldest in-flight old slot, else the young slot
      for (int s = 0; s < old_slots; s++) begin
        if (state[s] == FLIGHT && (slot < 0 || push_cycle[s] < push_cycle[slot])) slot = s;
      end
      if (slot < 0 && state[young] == FLIGHT) begin
        if (young_push >= 0) young_waits.push_back(picks - young_push);
        slot = young;
        young_push = picks;
      end
      if (slot >= 0) drive_push(slot, 1'b0, 1'b0);
    end
    drain("starvation");
    foreach (young_waits[i]) if (young_waits[i] > longest) longest = young_waits[i];
    $display("young slot picked %0d times, longest wait %0d picks (bound %0d)", young_waits.size(),
             longest, BOUND);
    check(young_waits.size() >= 3, "young slot starved outright");
    check(longest > 2 * PERIOD, "young slot never had to wait for a starvation turn");
  endtask

  // Express pushes at nearly the pick rate, so that the express order grows
  // past the front FIFO, then at half the rate, so that it drains while new
  // express pushes and age rays meet its last reads.
  task automatic phase_express_tail(input bit strict_mode);
    $display("express order filling and draining, %s",
             strict_mode ? "pick_ready high" : "backpressure");
    restart(strict_mode);
    first_percent = 30;
    free_percent = 10;
    unpushed_percent = 0;
    ready_percent = strict_mode ? 100 : 60;
    repeat (3) begin
      push_percent = 100;
      express_percent = 95;
      random_traffic = 1'b1;
      cycles(1500);
      push_percent = 60;
      express_percent = 50;
      cycles(1500);
    end
    drain("express tail");
  endtask

  // A lone age ray whose read lands in the spare register under a bypass,
  // followed by one express push a cycle for longer than the starvation
  // bound. No turn is claimed because no other age ray is ready, so the age
  // ray must still leave the spare. The stream starts at several offsets to
  // meet the read's landing.
  task automatic phase_spare_pass();
    $display("age read in the spare under a stream of express pushes");
    for (int offset = 0; offset < 6; offset++) begin
      restart(1'b1);
      @(negedge clk);
      drive_push(0, 1'b1, 1'b0);
      @(negedge clk);
      idle_inputs();
      cycles(offset);
      repeat (int'(BOUND) + 100) begin
        automatic int slot = -1;
        @(negedge clk);
        idle_inputs();
        for (int s = 1; s < SLOTS; s++) begin
          if (slot < 0 && state[s] == IDLE) begin
            drive_push(s, 1'b1, 1'b1);
            slot = s;
          end
        end
        if (slot < 0) begin
          slot = random_slot(FLIGHT, 0);
          if (slot > 0) drive_push(slot, 1'b0, 1'b1);
        end
      end
      drain("spare pass");
    end
  endtask

  // A burst of 256 express pushes among age rays. The express rays are pushed
  // first, so that they are the oldest, and leave in age order. With the
  // fetch unit stalled the output registers then take two age rays and the
  // express rays come back at once. After that every ray that leaves comes
  // back, express ones as express until 256 express pushes are made.
  task automatic phase_burst(input int ready_percent_burst);
    int express_rays = SLOTS - SLOTS * 3 / 8;
    int waited = 0;
    $display("express burst among age rays, pick_ready %0d%%", ready_percent_burst);
    restart(1'b0);
    pick_ready = 1'b0;
    for (int s = 0; s < SLOTS; s++) begin
      @(negedge clk);
      idle_inputs();
      drive_push(s, 1'b1, 1'b0);
    end
    @(negedge clk);
    idle_inputs();
    pick_ready = 1'b1;
    while (waited < 100000) begin
      automatic bit express_left = 1'b0;
      automatic int age_back = -1;
      for (int s = 0; s < express_rays; s++) if (state[s] == QUEUED) express_left = 1'b1;
      if (!express_left) break;
      @(negedge clk);
      idle_inputs();
      for (int s = express_rays; s < SLOTS; s++) if (state[s] == FLIGHT) age_back = s;
      if (age_back >= 0) drive_push(age_back, 1'b0, 1'b0);
      waited++;
    end
    pick_ready = 1'b0;
    repeat (8) begin
      automatic int age_back = -1;
      @(negedge clk);
      idle_inputs();
      for (int s = express_rays; s < SLOTS; s++) if (state[s] == FLIGHT) age_back = s;
      if (age_back >= 0) drive_push(age_back, 1'b0, 1'b0);
    end

    burst_on = 1'b1;
    burst_pushes = 0;
    burst_age_picks = 0;
    burst_express_picks = 0;
    burst_gap = 0;
    burst_turns = 0;
    burst_pointer = -1;
    for (int s = 0; s < express_rays; s++) begin
      @(negedge clk);
      idle_inputs();
      drive_push(s, 1'b0, 1'b1);
      burst_pushes++;
    end
    @(negedge clk);
    idle_inputs();
    cycles(4);

    waited = 0;
    while (burst_on && waited < 100000) begin
      automatic int back = -1;
      @(negedge clk);
      idle_inputs();
      pick_ready = $urandom % 100 < ready_percent_burst;
      if (burst_pushes < BURST_PUSHES) begin
        for (int s = 0; s < express_rays; s++) if (state[s] == FLIGHT) back = s;
        if (back >= 0) begin
          drive_push(back, 1'b0, 1'b1);
          burst_pushes++;
        end
      end
      if (back < 0) begin
        for (int s = express_rays; s < SLOTS; s++) if (state[s] == FLIGHT) back = s;
        if (back >= 0) drive_push(back, 1'b0, 1'b0);
      end
      waited++;
    end
    check(!burst_on, "burst: express order never drained");
    burst_on = 1'b0;
    drain("burst");
    $display("burst: %0d express pushes, %0d express picks, %0d turns, %0d age picks",
             burst_pushes, burst_express_picks, burst_turns, burst_age_picks);
    check(burst_pushes == BURST_PUSHES, "burst: not every express push made");
    check(burst_turns >= burst_express_picks / PERIOD - 1, "burst: too few starvation turns");
    check(burst_turns >= 3, "burst: fewer than three starvation turns");
  endtask

  // An old ray stays live while thousands of new rays pass, so the wheel
  // reaches the class the old ray holds again and again. Each time the old
  // ray joins the second-oldest class, and its picks must still come first.
  task automatic phase_epoch();
    longint merges_before;
    longint start_epoch;
    $display("epoch rule with a long-lived ray");
    restart(1'b1);
    merges_before = merges;
    @(negedge clk);
    drive_push(0, 1'b1, 1'b0);
    @(negedge clk);
    idle_inputs();
    cycles(4);
    start_epoch = current_epoch;
    frozen[0] = 1'b1;
    push_percent = 90;
    express_percent = 5;
    first_percent = 60;
    free_percent = 50;
    count_percent = 30;
    random_traffic = 1'b1;
    repeat (40) begin
      cycles(200);
      // the old ray asks for its next line now and then
      @(posedge clk);
      if (state[0] == FLIGHT) begin
        random_traffic = 1'b0;
        @(negedge clk);
        drive_push(0, 1'b0, 1'b0);
        free_valid = 1'b0;
        @(negedge clk);
        idle_inputs();
        random_traffic = 1'b1;
      end
    end
    check(current_epoch > start_epoch + 2 * CLASSES, "epochs did not turn the wheel twice");
    drain("epoch held");

    // release the old ray
    while (state[0] != FLIGHT) cycles(1);
    @(negedge clk);
    free_valid = 1'b1;
    free_slot  = '0;
    @(negedge clk);
    idle_inputs();
    random_traffic = 1'b1;
    cycles(3000);
    drain("epoch released");
    $display("old ray joined the second-oldest class %0d times over %0d epochs",
             merges - merges_before, current_epoch - start_epoch);
  endtask

  task automatic push_one(int slot, bit first, bit express);
    @(negedge clk);
    idle_inputs();
    drive_push(slot, first, express);
    @(negedge clk);
    idle_inputs();
  endtask

  task automatic free_one(int slot);
    @(negedge clk);
    idle_inputs();
    free_valid = 1'b1;
    free_slot  = slot_t'(slot);
    @(negedge clk);
    idle_inputs();
  endtask

  // Slots freed with no push in between must leave the age classes alone. An
  // old ray on the highest slot keeps the oldest class live while a
  // neighbour of the same epoch ends twice, the second time as a ray that
  // never reached its first push. The epochs then go once round the classes,
  // and the old ray must still be picked ahead of a new ray on a lower slot.
  task automatic phase_unpushed();
    int old_ray = SLOTS - 1;
    int new_ray = 1;
    int others[4] = '{0, 3, 4, 5};
    longint frees_before = unpushed_frees;
    longint checks_before;
    $display("frees of slots that were never pushed");
    restart(1'b1);
    push_one(old_ray, 1'b1, 1'b0);
    push_one(0, 1'b1, 1'b0);
    push_one(1, 1'b1, 1'b0);
    push_one(2, 1'b1, 1'b0);
    cycles(8);
    free_one(0);
    @(negedge clk);
    drive_unpushed_ray();
    @(negedge clk);
    idle_inputs();
    free_one(0);
    free_one(1);
    free_one(2);

    // once round the classes, reusing slot 0 with first pushes
    for (int i = 0; i < CLASSES * EPOCH_RAYS - 4; i++) begin
      push_one(others[i%4], 1'b1, 1'b0);
      cycles(6);
      free_one(others[i%4]);
    end

    // An express push holds the age pick back for a cycle, so both rays
    // are ready when it is made.
    checks_before = age_checked;
    @(negedge clk);
    drive_push(old_ray, 1'b0, 1'b0);
    @(negedge clk);
    drive_push(new_ray, 1'b1, 1'b0);
    @(negedge clk);
    drive_push(6, 1'b1, 1'b1);
    @(negedge clk);
    idle_inputs();
    drain("unpushed");
    check(age_checked - checks_before >= 2, "unpushed: no age pick between the old and new ray");
    free_one(old_ray);
    free_one(new_ray);
    free_one(new_ray);
    free_one(6);
    check(unpushed_frees - frees_before == 2, "unpushed: frees of idle slots miscounted");

    // idle frees among random traffic
    push_percent = 70;
    express_percent = 10;
    first_percent = 50;
    free_percent = 20;
    unpushed_percent = 30;
    count_percent = 40;
    ready_percent = 100;
    random_traffic = 1'b1;
    cycles(RANDOM_CYCLES / 4);
    drain("unpushed random");
  endtask

  function automatic string wait_summary(input longint waits[$]);
    longint sorted[$];
    sorted = waits;
    if (sorted.size() == 0) return "no picks";
    sorted.sort();
    return $sformatf("median %0d, 99th percentile %0d, maximum %0d over %0d picks",
                     sorted[sorted.size()/2], sorted[(sorted.size()*99)/100],
                     sorted[sorted.size()-1], sorted.size());
  endfunction

  function automatic bit long_rays_share_class();
    for (int s = 1; s < long_rays; s++) if (epoch_of[s] != epoch_of[0]) return 1'b0;
    return 1'b1;
  endfunction

  // Long rays hold most slots across several turns of the wheel while short
  // rays cycle through the rest. The long rays are pushed with the fetch
  // unit stalled and come back within a few cycles of each pick, and a push
  // is made every cycle, so their class keeps far more ready rays than the
  // picks can serve. A quarter of the pushes start short rays, mostly on the
  // express lane, so new rays keep turning the wheel.
  task automatic phase_long_rays();
    int order[$];
    longint due[SLOTS];
    bit due_set[SLOTS];
    int visits_left[SLOTS];
    int length = SLOTS > 64 ? 16384 : 8000;
    longint epoch_start;
    longint checks_before;
    longint merges_before;
    $display("long rays across turns of the wheel");
    restart(1'b0);
    pick_ready = 1'b0;
    long_rays = SLOTS * 25 / 32;
    long_settled = -1;
    long_waits.delete();
    long_wait_cycles.delete();
    short_waits.delete();
    short_wait_cycles.delete();
    foreach (due_set[s]) due_set[s] = 1'b0;

    // long rays first, in random slot order
    for (int s = 0; s < long_rays; s++) order.push_back(s);
    order.shuffle();
    foreach (order[i]) begin
      @(negedge clk);
      idle_inputs();
      drive_push(order[i], 1'b1, 1'b0);
    end
    @(negedge clk);
    idle_inputs();
    epoch_start = current_epoch;
    merges_before = merges;

    // Issue times are known again once the output registers have drained,
    // and a ray that waited through the stall is left out of the lap check.
    pick_ready = 1'b1;
    cycles(8);
    issue_total = picks;
    foreach (state[s]) if (state[s] == QUEUED) outranked[s] = 1'b1;
    strict = 1'b1;
    long_phase = 1'b1;
    checks_before = lap_checks;

    for (int step = 0; step < length; step++) begin
      automatic int returning = -1;
      automatic int ending = -1;
      automatic int ties = 0;
      @(negedge clk);
      idle_inputs();
      if (long_settled < 0 && long_rays_share_class()) long_settled = cycle;

      // return times
      foreach (state[s]) begin
        if (state[s] == QUEUED) due_set[s] = 1'b0;
        else if (state[s] == FLIGHT && !due_set[s]) begin
          due_set[s] = 1'b1;
          due[s] = cycle + 1 + $urandom % 4;
        end
      end

      // a new short ray on a quarter of the cycles
      if ($urandom % 4 == 0) begin
        for (int s = long_rays; s < SLOTS; s++) begin
          if (state[s] == IDLE) begin
            ties++;
            if ($urandom % ties == 0) returning = s;
          end
        end
      end

      // else the earliest return
      if (returning < 0) begin
        foreach (state[s]) begin
          if (state[s] != FLIGHT || due[s] > cycle || (s >= long_rays && visits_left[s] == 0))
            continue;
          if (returning < 0 || due[s] < due[returning]) returning = s;
        end
      end
      if (returning >= 0) begin
        if (state[returning] == IDLE) begin
          visits_left[returning] = $urandom % 3;
          drive_push(returning, 1'b1, $urandom % 8 != 0);
        end else if (returning < long_rays) begin
          drive_push(returning, 1'b0, 1'b0);
        end else begin
          visits_left[returning]--;
          drive_push(returning, 1'b0, $urandom % 4 != 0);
        end
        due_set[returning] = 1'b0;
      end

      // a finished short ray ends
      for (int s = long_rays; s < SLOTS; s++) begin
        if (ending < 0 && s != returning && state[s] == FLIGHT && visits_left[s] == 0 &&
            due[s] <= cycle)
          ending = s;
      end
      if (ending >= 0) begin
        free_valid = 1'b1;
        free_slot  = slot_t'(ending);
      end
    end
    long_phase = 1'b0;
    drain("long rays");

    check(long_settled >= 0, "long rays: never gathered in one class");
    check(current_epoch - epoch_start >= 3 * CLASSES, $sformatf(
          "long rays: the wheel turned %0d epochs, fewer than three turns",
          current_epoch - epoch_start));
    check(long_waits.size() > length / 8, "long rays: too few long-ray picks");
    check(lap_checks - checks_before > length / 8, "long rays: too few waits checked in their class");
    $display("long rays: %0d epochs, %0d merges, one class from cycle %0d, %0d waits checked in their class",
             current_epoch - epoch_start, merges - merges_before, long_settled,
             lap_checks - checks_before);
    $display("long rays, wait in picks: %s", wait_summary(long_waits));
    $display("long rays, wait in cycles: %s", wait_summary(long_wait_cycles));
    $display("short rays, wait in picks: %s", wait_summary(short_waits));
    $display("short rays, wait in cycles: %s", wait_summary(short_wait_cycles));
  endtask

  // MERGE MEETS
  // Slots 0 to EPOCH_RAYS - 1 hold the oldest class and slot EPOCH_RAYS the
  // second-oldest. New rays cycle through the slots above.

  int first_cycler = EPOCH_RAYS + 1;

  function automatic longint rays_taken();
    return current_epoch * EPOCH_RAYS + epoch_rays;
  endfunction

  function automatic int idle_cycler();
    int choices[$];
    for (int s = first_cycler; s < SLOTS; s++) if (state[s] == IDLE) choices.push_back(s);
    if (choices.size() == 0) return -1;
    return choices[$urandom%choices.size()];
  endfunction

  // New rays through the cycler slots until the count is reached, each
  // freed once picked. The old rays stay in flight.
  task automatic new_rays_until(input longint total);
    bit busy = 1'b1;
    while (busy) begin
      automatic int slot = -1;
      @(negedge clk);
      idle_inputs();
      busy = rays_taken() < total;
      for (int s = first_cycler; s < SLOTS; s++) begin
        if (state[s] == QUEUED) busy = 1'b1;
        if (state[s] == FLIGHT && !free_valid) begin
          free_valid = 1'b1;
          free_slot  = slot_t'(s);
          busy = 1'b1;
        end
      end
      if (rays_taken() < total) begin
        slot = idle_cycler();
        if (slot >= 0) drive_push(slot, 1'b1, 1'b0);
      end
    end
  endtask

  // Old rays come back the cycle after their pick, except slot 0, which is
  // kept in flight. Every few cycles a new ray is pushed among them.
  task automatic old_rays_ready(input int count, input int new_every);
    repeat (count) begin
      automatic int slot = -1;
      @(negedge clk);
      idle_inputs();
      if (new_every > 0 && $urandom % new_every == 0) slot = idle_cycler();
      if (slot >= 0) begin
        drive_push(slot, 1'b1, 1'b0);
      end else begin
        for (int s = 1; s <= EPOCH_RAYS; s++) if (slot < 0 && state[s] == FLIGHT) slot = s;
        if (slot >= 0) drive_push(slot, 1'b0, 1'b0);
      end
    end
  endtask

  // The merge meets the new ray that causes it and the free of a merged ray,
  // while the merged class holds every ready ray, so that an age pick or a
  // starvation turn of that class falls in the same cycle. The offset moves
  // the merge across the pick pipeline and the starvation period. The new
  // ray makes its first push in the first round and ends at once in the
  // second. A further turn of the wheel then checks that the merged rays
  // still come ahead of new rays.
  task automatic phase_merge_meets();
    longint age_before = merge_age_picks;
    longint turn_before = merge_turn_picks;
    longint free_before = merge_frees;
    longint unpushed_before = unpushed_merges;
    $display("merge with an age pick, a turn, a free and a new ray");
    first_cycler = EPOCH_RAYS + 1;
    for (int round = 0; round < 2; round++)
    for (int offset = 0; offset < PERIOD + 6; offset++) begin
      automatic longint merges_before;
      automatic int slot;
      restart(1'b1);
      for (int s = 0; s <= EPOCH_RAYS; s++) begin
        @(negedge clk);
        idle_inputs();
        drive_push(s, 1'b1, 1'b0);
      end
      new_rays_until(CLASSES * EPOCH_RAYS);
      while (state[0] != FLIGHT) cycles(1);
      old_rays_ready(EPOCH_RAYS + offset, 0);

      // the new ray turns the wheel onto the oldest class, slot 0 ends
      @(negedge clk);
      idle_inputs();
      merges_before = merges;
      slot = idle_cycler();
      if (round == 0) drive_push(slot, 1'b1, 1'b0);
      else drive_unpushed_ray();
      free_valid = 1'b1;
      free_slot  = '0;
      @(negedge clk);
      idle_inputs();
      check(merges == merges_before + 1, $sformatf("offset %0d: the new ray merged no class", offset));
      old_rays_ready(8, 0);

      // next turn of the wheel, then the merged rays against new ones
      new_rays_until((CLASSES + 1) * EPOCH_RAYS + 2);
      old_rays_ready(2 * EPOCH_RAYS + 8, 3);
      drain("merge meets");
    end
    $display("merge meets: %0d age picks, %0d turns and %0d frees of the merged class at a merge",
             merge_age_picks - age_before, merge_turn_picks - turn_before, merge_frees - free_before);
    check(merge_age_picks > age_before, "merge meets: no age pick of the merged class at a merge");
    check(merge_turn_picks > turn_before, "merge meets: no turn for the merged class at a merge");
    check(merge_frees - free_before == 2 * (PERIOD + 6),
          "merge meets: a merged slot was not freed at its merge");
    check(unpushed_merges - unpushed_before == PERIOD + 6,
          "merge meets: a ray without a push merged no class");
  endtask

  // MERGE PICKS
  // Slot 0 holds the oldest class, slot 1 the second-oldest and slot 2 the
  // current one when a new ray on a cycler slot turns the wheel. Each run lets
  // some of the three come back the cycle after their pick, and the offset
  // moves the merge across their picks and the starvation period, so that an
  // age pick issued in the merge cycle takes the class the run aims at.

  task automatic rays_return(input bit returning[3], input int count);
    repeat (count) begin
      automatic int slot = -1;
      @(negedge clk);
      idle_inputs();
      for (int s = 0; s < 3; s++) begin
        if (returning[s] && state[s] == FLIGHT && (slot < 0 || push_cycle[s] < push_cycle[slot]))
          slot = s;
      end
      if (slot >= 0) drive_push(slot, 1'b0, 1'b0);
    end
  endtask

  function automatic longint merge_picks_of(int run);
    case (run)
      0: return pick_oldest;
      1: return pick_second_fresh;
      2: return pick_current;
      default: return pick_second_idle;
    endcase
  endfunction

  task automatic phase_merge_picks();
    // Runs: the oldest class while the second-oldest has a candidate too, the
    // second-oldest while the oldest ray becomes ready in the cycle before the
    // merge, the current class, and the second-oldest while the oldest ray
    // stays in flight
    bit returning[4][3] = '{'{1, 1, 1}, '{0, 1, 1}, '{0, 0, 1}, '{0, 1, 1}};
    string aim[4] = '{"the oldest class", "the second-oldest class beside a fresh oldest ray",
                      "the current class", "the second-oldest class beside an idle oldest class"};
    $display("merge in the cycle of an age pick of each class");
    first_cycler = 3;
    for (int run = 0; run < 4; run++) begin
      automatic longint picks_before = merge_picks_of(run);
      for (int offset = 0; offset < PERIOD + 10; offset++) begin
        automatic longint merges_before;
        automatic int slot;
        restart(1'b1);
        push_one(0, 1'b1, 1'b0);
        new_rays_until(EPOCH_RAYS);
        push_one(1, 1'b1, 1'b0);
        new_rays_until((CLASSES - 1) * EPOCH_RAYS);
        push_one(2, 1'b1, 1'b0);
        new_rays_until(CLASSES * EPOCH_RAYS);
        check(epoch_of[0] == 0 && epoch_of[1] == 1 && epoch_of[2] == CLASSES - 1,
              "merge picks: slots 0 to 2 not in the oldest, second-oldest and current classes");
        while (state[0] != FLIGHT || state[1] != FLIGHT || state[2] != FLIGHT) cycles(1);
        rays_return(returning[run], 2 * PERIOD + offset);

        // An express push in the cycle before the merge holds the age pick
        // back, so that both old rays have a candidate at the merge.
        if (run == 0) begin
          @(negedge clk);
          idle_inputs();
          while (state[0] != FLIGHT || state[1] != FLIGHT || state[2] != FLIGHT) cycles(1);
          for (int s = 0; s < 3; s++) begin
            @(negedge clk);
            idle_inputs();
            drive_push(s, 1'b0, s == 2);
          end
        end
        if (run == 1) begin
          @(negedge clk);
          idle_inputs();
          drive_push(0, 1'b0, 1'b0);
        end

        // the new ray turns the wheel onto the oldest class
        @(negedge clk);
        idle_inputs();
        merges_before = merges;
        slot = idle_cycler();
        if (slot >= 0) drive_push(slot, 1'b1, 1'b0);
        @(negedge clk);
        idle_inputs();
        check(merges == merges_before + 1, $sformatf("merge picks: run %0d offset %0d merged no class",
                                                     run, offset));
        rays_return(returning[run], 8);
        drain("merge picks");
      end
      $display("merge picks: %0d age picks of %s at a merge", merge_picks_of(run) - picks_before,
               aim[run]);
      check(merge_picks_of(run) > picks_before, $sformatf(
            "merge picks: no age pick of %s at a merge", aim[run]));
    end
    $display("merge picks: %0d age picks at a merge of other classes", pick_other);
  endtask

  // Reset in the middle of traffic, then pushes from the first cycle.
  task automatic phase_reset();
    $display("reset under traffic");
    restart(1'b0);
    push_percent = 80;
    express_percent = 20;
    free_percent = 20;
    unpushed_percent = 10;
    count_percent = 20;
    ready_percent = 50;
    random_traffic = 1'b1;
    repeat (5) begin
      cycles(300 + $urandom % 200);
      #2;
      rst_n = 1'b0;
      random_traffic = 1'b0;
      #1;
      check(!pick_valid, "pick_valid in reset");
      cycles(2);
      idle_inputs();
      model_reset();
      rst_n = 1'b1;
      drive_push(3, 1'b1, 1'b1);
      @(negedge clk);
      random_traffic = 1'b1;
    end
    cycles(500);
    drain("reset");
  endtask

  initial begin
    push = '0;
    free_slot = '0;
    idle_inputs();
    pick_ready = 1'b0;
    foreach (frozen[s]) frozen[s] = 1'b0;
    merges = 0;
    model_reset();
    cycles(3);
    if (SLOTS < 8) begin
      phase_random(1'b1, RANDOM_CYCLES);
      phase_random(1'b0, RANDOM_CYCLES);
      phase_long_rays();
      phase_merge_meets();
      phase_merge_picks();
    end else begin
      phase_unpushed();
      phase_random(1'b1, RANDOM_CYCLES);
      phase_express();
      phase_spare_pass();
      phase_express_tail(1'b1);
      phase_express_tail(1'b0);
      phase_burst(100);
      phase_burst(70);
      phase_starvation();
      phase_epoch();
      phase_random(1'b0, RANDOM_CYCLES);
      phase_long_rays();
      phase_merge_meets();
      phase_merge_picks();
      phase_reset();
    end
    // The 4-slot build skips the directed phases that name slots up to 7, so
    // it sees no bursts and fewer idle frees.
    if (errors != 0 || total_picks < 10000 || age_checked < 5000 || turn_picks == 0 ||
        lap_checks < 5000 || merges < 100 ||
        unpushed_frees < (SLOTS < 8 ? 100 : 1000) ||
        (SLOTS >= 8 && (burst_gap_checks < 4 || burst_chain_checks < 4)) ||
        express_cycle_checks < 1000 || unpushed_advances < 50 || unpushed_merges < 20) begin
      $fatal(1, "FAIL: %0d errors, %0d picks, %0d age checks, %0d turns, %0d unpushed frees",
             errors, total_picks, age_checked, turn_picks, unpushed_frees,
             ", %0d merges, %0d class waits checked", merges, lap_checks,
             ", %0d burst gap checks, %0d burst chain checks, %0d express cycle checks",
             burst_gap_checks, burst_chain_checks, express_cycle_checks,
             ", %0d epochs and %0d merges on rays without a push", unpushed_advances, unpushed_merges);
    end
    $display(
        "PASS: %0d picks, %0d age checks, %0d turn picks, %0d bypasses, longest wait %0d, %0d unpushed frees",
        total_picks, age_checked, turn_picks, bypass_seen, max_wait, unpushed_frees);
    $display("PASS: longest express wait %0d picks, %0d express cycle checks, %0d burst gap checks",
             max_express_wait, express_cycle_checks, burst_gap_checks);
    $display("PASS: %0d merges, %0d waits checked in their class, at most %0d passed by their class",
             merges, lap_checks, longest_lap);
    $display("PASS: %0d rays counted without a push, %0d epochs and %0d merges on them",
             unpushed_rays, unpushed_advances, unpushed_merges);
    $finish;
  end

endmodule
