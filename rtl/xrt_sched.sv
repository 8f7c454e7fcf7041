// Scheduler that issues one ready ray slot a cycle to the node fetch unit.
module xrt_sched
  import xrt_pkg::*;
#(
    parameter xrt_cfg_t CFG = XRT_CFG_DEFAULT
) (
    input  logic        clk,
    input  logic        rst_n,
    input  logic        push_valid,
    input  sched_push_t push,
    input  logic        new_ray_valid,  // a new ray took a slot, with its first push if any
    input  logic        free_valid,
    input  slot_t       free_slot,
    output logic        pick_valid,
    input  logic        pick_ready,
    output fetch_req_t  pick
);

  localparam int NUM_SLOTS = CFG.num_slots;
  localparam int INDEX_W = $clog2(NUM_SLOTS);
  localparam int NUM_CLASSES = 8;
  localparam int CLASS_W = $clog2(NUM_CLASSES);
  localparam int LIVE_W = $clog2(NUM_SLOTS + 1);
  localparam int EPOCH_RAYS = CFG.epoch_rays;
  localparam int EPOCH_W = $clog2(EPOCH_RAYS + 1);
  localparam int STARVE_PERIOD = CFG.starve_period;
  localparam int TURN_W = $clog2(STARVE_PERIOD + 1);
  localparam int EXPRESS_DEPTH = CFG.express_depth;
  localparam int EXPRESS_COUNT_W = $clog2(EXPRESS_DEPTH + 1);
  localparam int ORDER_COUNT_W = $clog2(NUM_SLOTS + 1);

  typedef logic [INDEX_W-1:0] index_t;
  typedef logic [CLASS_W-1:0] class_t;
  typedef logic [NUM_SLOTS-1:0] slot_vec_t;

  // Request as held in the RAM, without the slot that addresses it
  typedef struct packed {
    mode_e       mode;
    fetch_kind_e kind;
    logic        wide;
    line_t       line;
    logic        half;
    logic        motion;
    logic [1:0]  tri_mask;
  } entry_t;

  localparam int ENTRY_BITS = $bits(entry_t);

  // HELPERS

  // A reduced configuration leaves the upper slot bits unused.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic index_t slot_index(slot_t slot);
    return slot[INDEX_W-1:0];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic fetch_req_t request_of(index_t index, entry_t entry);
    fetch_req_t req;
    req.slot     = slot_t'(index);
    req.mode     = entry.mode;
    req.kind     = entry.kind;
    req.wide     = entry.wide;
    req.line     = entry.line;
    req.half     = entry.half;
    req.motion   = entry.motion;
    req.tri_mask = entry.tri_mask;
    return req;
  endfunction

  // Lowest set bit as {valid, index}, reduced as a binary tree.
  function automatic logic [INDEX_W:0] find_first(slot_vec_t vec);
    slot_vec_t valid;
    index_t [NUM_SLOTS-1:0] index;
    valid = vec;
    for (int i = 0; i < NUM_SLOTS; i++) begin
      index[i] = index_t'(i);
    end
    for (int width = NUM_SLOTS >> 1; width >= 1; width = width >> 1) begin
      for (int i = 0; i < width; i++) begin
        index[i] = valid[2*i] ? index[2*i] : index[2*i+1];
        valid[i] = valid[2*i] | valid[2*i+1];
      end
    end
    return {valid[0], index[0]};
  endfunction

  // READY SET AND AGE STATE

  slot_vec_t ready_q;
  slot_vec_t aged_q;  // slot holds an age class
  class_t [NUM_SLOTS-1:0] class_q;
  logic [NUM_CLASSES-1:0][LIVE_W-1:0] live_q;  // slots holding each class
  class_t epoch_q;  // class given to new rays
  logic [EPOCH_W-1:0] epoch_rays_q;  // rays that took a slot in the current epoch

  // SELECTION STAGE

  logic [NUM_CLASSES-1:0] cand_valid_q;  // next ready slot of each class
  index_t [NUM_CLASSES-1:0] cand_slot_q;
  index_t [NUM_CLASSES-1:0] class_pointer_q;  // last slot taken from each class
  logic starve_valid_q;
  index_t starve_slot_q;
  index_t pointer_q;
  logic [TURN_W-1:0] turn_count_q;

  // ISSUE AND OUTPUT STAGE

  logic read_pending_q;  // RAM read issued last cycle
  logic read_express_q;  // that read is for the express order
  index_t read_slot_q;
  logic out_valid_q;
  fetch_req_t out_q;
  logic spare_valid_q;
  logic spare_express_q;
  logic spare_passed_q;  // a direct request went out over the read in the spare
  fetch_req_t spare_q;

  assign pick_valid = out_valid_q;
  assign pick = out_q;

  // EXPRESS FRONT AND ORDER

  // The front FIFO holds whole requests and issues straight to the output
  // register. Express pushes that find it full, or that find older express
  // requests in the order, keep only their slot number in the order FIFO and
  // their request in the RAM. A slot is queued at most once, so the order
  // FIFO never fills.
  logic front_in_valid;
  logic front_in_ready;
  logic front_valid;
  logic front_ready;
  fetch_req_t front_out;
  logic [EXPRESS_COUNT_W-1:0] front_count;
  logic order_in_valid;
  logic order_in_ready;
  logic order_valid;
  logic order_ready;
  index_t order_slot;
  logic [ORDER_COUNT_W-1:0] order_count;

  xrt_fifo #(
      .T    (fetch_req_t),
      .DEPTH(EXPRESS_DEPTH)
  ) u_express_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (front_in_valid),
      .in_ready (front_in_ready),
      .in_data  (push.req),
      .out_valid(front_valid),
      .out_ready(front_ready),
      .out_data (front_out),
      .count    (front_count)
  );

  xrt_fifo #(
      .T    (index_t),
      .DEPTH(NUM_SLOTS)
  ) u_express_order (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (order_in_valid),
      .in_ready (order_in_ready),
      .in_data  (slot_index(push.req.slot)),
      .out_valid(order_valid),
      .out_ready(order_ready),
      .out_data (order_slot),
      .count    (order_count)
  );

  // An express read still in the RAM or the spare register would be
  // overtaken by a request sent straight to the output, so the front and the
  // bypass wait for it.
  logic order_clear;

  assign order_clear = !order_valid
      && !(read_pending_q && read_express_q)
      && !(spare_valid_q && spare_express_q);

  // ISSUE DECISION
  // Every STARVE_PERIOD-th issue is a starvation turn for the first ready age
  // slot after the pointer. A turn without a fresh candidate is not claimed
  // and its issue follows the other rules. Other issues go to the express
  // order, and to the oldest age class only when no express request waits or
  // arrives. Issues are counted, not picks: a front or bypass request reaches
  // the output a cycle before a read issued just ahead of it, so the port can
  // show a turn one place later.

  logic   pop;
  logic   hold;
  logic   read_ok;
  logic   express_ok;
  logic   turn;
  logic   starve_fresh;
  logic   starve_served;
  logic   starve_claim;
  logic   take_starve;
  logic   bypass_offer;
  logic   express_want;
  logic   take_front;
  logic   take_bypass;
  logic   take_direct;
  logic   take_order;
  logic   take_age;
  logic   issue;
  class_t age_class;
  logic   ready_read;
  logic   read_en;
  index_t read_slot;

  assign pop = out_valid_q && pick_ready;
  assign hold = out_valid_q && !pick_ready;

  // A read lands one cycle after it is issued, so it is issued only when the
  // output register and the spare still have room without counting a pop.
  assign read_ok = (2'(hold) + 2'(spare_valid_q) + 2'(read_pending_q)) <= 2'd1;

  // A request sent straight to the output register may pass the read in the
  // spare once after it landed there, then waits a cycle for it. Otherwise a
  // run of express pushes, one a cycle, would hold that read in the spare for
  // as long as the run lasts.
  assign express_ok = !hold && !(spare_valid_q && (read_pending_q || spare_passed_q));

  assign turn = turn_count_q == TURN_W'(STARVE_PERIOD - 1);

  // The starvation candidate was found one cycle ago and may be the slot
  // issued then. That turn is served already, so only the pointer moves.
  assign starve_fresh = starve_valid_q && !(read_pending_q && read_slot_q == starve_slot_q);
  assign starve_served = turn && starve_valid_q && !starve_fresh;
  assign starve_claim = turn && starve_fresh;
  assign take_starve = starve_claim && read_ok;

  // Express order: front FIFO, then the order FIFO, then the bypass of an
  // empty order. An express push that goes to the order FIFO behind a read
  // still in flight keeps the age pick back too, at the cost of an idle issue
  // cycle, so that no express request waits behind an age pick.
  assign bypass_offer = push_valid && push.express && !front_valid && order_clear;
  assign express_want = front_valid || order_valid || (push_valid && push.express);
  assign take_front = !starve_claim && front_valid && express_ok;
  assign take_bypass = !starve_claim && bypass_offer && express_ok;
  assign take_direct = take_front || take_bypass;
  assign take_order = !starve_claim && !front_valid && order_valid && read_ok;
  assign front_ready = take_front;
  assign order_ready = take_order;

  // Oldest class first: the class after the current epoch is the oldest one
  // that can still be live.
  always_comb begin
    age_class = epoch_q;
    for (int step = NUM_CLASSES; step >= 1; step--) begin
      if (cand_valid_q[class_t'(epoch_q+class_t'(step))]) begin
        age_class = class_t'(epoch_q + class_t'(step));
      end
    end
  end

  assign take_age = !starve_claim && !express_want && (|cand_valid_q) && read_ok;

  assign issue = take_starve || take_direct || take_order || take_age;
  assign ready_read = take_starve || take_age;
  assign read_en = ready_read || take_order;
  assign read_slot = starve_claim ? starve_slot_q : order_valid ? order_slot : cand_slot_q[age_class];

  // PUSH

  logic   to_ready;
  logic   store;
  logic   first_push;
  logic   epoch_advance;
  logic   merge;
  class_t next_epoch;
  class_t merge_class;
  class_t new_class;

  assign front_in_valid = push_valid && push.express && !take_bypass && order_clear
      && front_in_ready;
  assign order_in_valid = push_valid && push.express && !take_bypass && !front_in_valid;
  assign to_ready = push_valid && !push.express;
  assign store = to_ready || order_in_valid;
  assign first_push = push_valid && push.first;

  // The epoch advances whatever the oldest class holds. Its rays then join
  // the second-oldest class in the same cycle, so new rays never share a
  // class with rays of a whole turn ago and intake never waits.
  //
  // Every ray that takes a slot is counted, including one that ends or
  // answers with a candidate before any push. A first push always comes with
  // its own ray's count, so it takes the class that the count gives.
  assign next_epoch = epoch_q + 1'b1;
  assign merge_class = epoch_q + 2'd2;
  assign epoch_advance = new_ray_valid && (epoch_rays_q == EPOCH_W'(EPOCH_RAYS));
  assign merge = epoch_advance && (live_q[next_epoch] != '0);
  assign new_class = epoch_advance ? next_epoch : epoch_q;

  // REQUEST RAM

  entry_t read_entry;
  entry_t write_entry;

  assign write_entry = '{
          mode: push.req.mode,
          kind: push.req.kind,
          wide: push.req.wide,
          line: push.req.line,
          half: push.req.half,
          motion: push.req.motion,
          tri_mask: push.req.tri_mask
      };

  xrt_ram_1r1w #(
      .WORDS(NUM_SLOTS),
      .BITS (ENTRY_BITS)
  ) u_request_ram (
      .clk  (clk),
      .ren  (read_en),
      .raddr(read_slot),
      .rdata(read_entry),
      .wen  (store),
      .waddr(slot_index(push.req.slot)),
      .wdata(write_entry)
  );

  // READY SET AND CLASSES

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q <= '0;
      class_q <= '0;
      aged_q  <= '0;
    end else begin
      if (ready_read) begin
        ready_q[read_slot] <= 1'b0;
      end
      if (to_ready) begin
        ready_q[slot_index(push.req.slot)] <= 1'b1;
      end
      if (free_valid) begin
        aged_q[slot_index(free_slot)] <= 1'b0;
      end
      if (epoch_advance) begin
        for (int s = 0; s < NUM_SLOTS; s++) begin
          if (class_q[s] == next_epoch) begin
            class_q[s] <= merge_class;
          end
        end
      end
      if (first_push) begin
        class_q[slot_index(push.req.slot)] <= new_class;
        aged_q[slot_index(push.req.slot)]  <= 1'b1;
      end
    end
  end

  // EPOCHS

  class_t free_class;
  class_t free_class_merged;
  logic free_aged;
  logic [NUM_CLASSES-1:0][LIVE_W-1:0] live_held;
  logic [NUM_CLASSES-1:0][LIVE_W-1:0] live_held_new;
  logic [NUM_CLASSES-1:0][LIVE_W-1:0] live_advanced;

  // A ray that ends before its first push (a procedural root, say) counts
  // in its epoch but holds no class, so its free releases nothing.
  assign free_class = class_q[slot_index(free_slot)];
  assign free_class_merged = free_class == next_epoch ? merge_class : free_class;
  assign free_aged = free_valid && aged_q[slot_index(free_slot)];

  // The counts for an epoch that holds and for one that advances are formed
  // from the free alone, and the push only selects among them, because the
  // push reaches the unit about half way through the cycle. An epoch can
  // advance on a ray that makes no push, which leaves the new class empty.
  always_comb begin
    for (int k = 0; k < NUM_CLASSES; k++) begin
      live_held[k] = live_q[k] - LIVE_W'(free_aged && free_class == class_t'(k));
      live_held_new[k] = live_held[k] + 1'b1;
      if (class_t'(k) == next_epoch) begin
        live_advanced[k] = LIVE_W'(first_push);
      end else if (class_t'(k) == merge_class) begin
        live_advanced[k] = live_q[k] + live_q[next_epoch]
            - LIVE_W'(free_aged && free_class_merged == class_t'(k));
      end else begin
        live_advanced[k] = live_held[k];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q <= '0;
      epoch_q <= '0;
      epoch_rays_q <= '0;
    end else begin
      for (int k = 0; k < NUM_CLASSES; k++) begin
        if (epoch_advance) begin
          live_q[k] <= live_advanced[k];
        end else if (first_push && class_t'(k) == epoch_q) begin
          live_q[k] <= live_held_new[k];
        end else begin
          live_q[k] <= live_held[k];
        end
      end
      if (epoch_advance) begin
        epoch_q <= next_epoch;
        epoch_rays_q <= EPOCH_W'(1);
      end else if (new_ray_valid) begin
        epoch_rays_q <= epoch_rays_q + 1'b1;
      end
    end
  end

  // CLASS CANDIDATES

  // Each class holds a registered candidate until it is issued, and then
  // takes the next ready slot above it, wrapping at the last slot. A class
  // without a candidate searches from the slot it issued last. A slot that
  // becomes ready behind the candidate therefore waits for the next round.
  // The late issue decision only drives the final select, and the slot
  // issued this cycle can never reappear next cycle.
  //
  // A claimed starvation turn will read its slot, which a class search could
  // also take, so that slot is left out of every search while the claim waits.
  //
  // In a merge the reused class hands its candidate and pointer to the
  // second-oldest class, which is the next class up. The second-oldest class
  // then leaves its own candidate to the search, so no slot is named by two
  // registers, and none by a register of a class it has left.
  slot_vec_t starve_mask;
  logic [NUM_CLASSES-1:0] cand_valid_next;
  index_t [NUM_CLASSES-1:0] cand_slot_next;
  index_t [NUM_CLASSES-1:0] class_pointer_next;
  logic [NUM_CLASSES-1:0] cand_valid_d;
  index_t [NUM_CLASSES-1:0] cand_slot_d;
  index_t [NUM_CLASSES-1:0] class_pointer_d;

  assign starve_mask = starve_claim ? slot_vec_t'(1) << starve_slot_q : '0;

  always_comb begin
    for (int k = 0; k < NUM_CLASSES; k++) begin
      slot_vec_t members;
      slot_vec_t after_start;
      index_t start;
      logic [INDEX_W:0] found_after;
      logic [INDEX_W:0] found_any;
      logic picked;

      start = cand_valid_q[k] ? cand_slot_q[k] : class_pointer_q[k];
      for (int s = 0; s < NUM_SLOTS; s++) begin
        members[s] = ready_q[s] && class_q[s] == class_t'(k) && !starve_mask[s]
            && !(cand_valid_q[k] && cand_slot_q[k] == index_t'(s));
      end
      after_start = {{(NUM_SLOTS - 1) {1'b1}}, 1'b0} << start;
      found_after = find_first(members & after_start);
      found_any = find_first(members);
      picked = cand_valid_q[k] && ((take_age && age_class == class_t'(k))
          || (take_starve && cand_slot_q[k] == starve_slot_q));

      if (cand_valid_q[k] && !picked) begin
        cand_valid_next[k] = 1'b1;
        cand_slot_next[k]  = cand_slot_q[k];
      end else begin
        cand_valid_next[k] = found_any[INDEX_W];
        cand_slot_next[k]  = found_after[INDEX_W] ? found_after[INDEX_W-1:0] : found_any[INDEX_W-1:0];
      end
      class_pointer_next[k] = picked ? cand_slot_q[k] : class_pointer_q[k];
    end
  end

  always_comb begin
    for (int k = 0; k < NUM_CLASSES; k++) begin
      class_t below;
      below = class_t'(k) - 1'b1;
      cand_valid_d[k] = cand_valid_next[k];
      cand_slot_d[k] = cand_slot_next[k];
      class_pointer_d[k] = class_pointer_next[k];
      if (epoch_advance && class_t'(k) == next_epoch) begin
        cand_valid_d[k] = 1'b0;
      end
      if (merge && class_t'(k) == merge_class) begin
        class_pointer_d[k] = class_pointer_next[below];
        if (cand_valid_next[below]) begin
          cand_valid_d[k] = 1'b1;
          cand_slot_d[k]  = cand_slot_next[below];
        end
      end
    end
  end

  // STARVATION CANDIDATE

  logic [INDEX_W:0] starve_after;
  logic [INDEX_W:0] starve_any;
  slot_vec_t after_pointer;

  assign after_pointer = {{(NUM_SLOTS - 1) {1'b1}}, 1'b0} << pointer_q;
  assign starve_after = find_first(ready_q & after_pointer);
  assign starve_any = find_first(ready_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cand_valid_q <= '0;
      cand_slot_q <= '0;
      class_pointer_q <= {NUM_CLASSES{index_t'(NUM_SLOTS - 1)}};
      starve_valid_q <= 1'b0;
      starve_slot_q <= '0;
      pointer_q <= index_t'(NUM_SLOTS - 1);
      turn_count_q <= '0;
    end else begin
      cand_valid_q <= cand_valid_d;
      cand_slot_q <= cand_slot_d;
      class_pointer_q <= class_pointer_d;
      // A claimed turn keeps its slot until the read is issued. Nothing else
      // issues meanwhile, so the slot stays ready, and the class searches that
      // left it out cannot pass it by. The turn ends with the read, so the
      // search result lost in that cycle is never claimed.
      if (!starve_claim) begin
        starve_valid_q <= starve_any[INDEX_W];
        starve_slot_q  <= starve_after[INDEX_W] ? starve_after[INDEX_W-1:0] : starve_any[INDEX_W-1:0];
      end
      if (take_starve || starve_served) begin
        pointer_q <= starve_slot_q;
      end
      if (issue) begin
        turn_count_q <= turn ? '0 : turn_count_q + 1'b1;
      end
    end
  end

  // OUTPUT REGISTER AND SPARE

  fetch_req_t direct_req;
  fetch_req_t read_req;

  assign direct_req = front_valid ? front_out : push.req;
  assign read_req   = request_of(read_slot_q, read_entry);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_pending_q <= 1'b0;
      read_express_q <= 1'b0;
      read_slot_q <= '0;
      out_valid_q <= 1'b0;
      spare_valid_q <= 1'b0;
      spare_express_q <= 1'b0;
      spare_passed_q <= 1'b0;
    end else begin
      read_pending_q <= read_en;
      read_express_q <= take_order;
      if (read_en) begin
        read_slot_q <= read_slot;
      end

      if (take_direct) begin
        out_valid_q   <= 1'b1;
        spare_valid_q <= spare_valid_q || read_pending_q;
      end else if (hold) begin
        spare_valid_q <= spare_valid_q || read_pending_q;
      end else begin
        out_valid_q   <= spare_valid_q || read_pending_q;
        spare_valid_q <= spare_valid_q && read_pending_q;
      end
      if (read_pending_q && (!spare_valid_q || (!take_direct && !hold))) begin
        spare_express_q <= read_express_q;
        spare_passed_q  <= 1'b0;
      end else if (take_direct && spare_valid_q) begin
        spare_passed_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (take_direct) begin
      out_q <= direct_req;
    end else if (!hold) begin
      out_q <= spare_valid_q ? spare_q : read_req;
    end
    if (read_pending_q && (!spare_valid_q || (!take_direct && !hold))) begin
      spare_q <= read_req;
    end
  end

`ifndef SYNTHESIS
  // ASSERTIONS
  // The disable condition reads rst_n as data, which is harmless in checks.
  /* verilator lint_off SYNCASYNCNET */

  // Picks of other slots that may come between a push and its pick. An
  // express request waits for at most every other slot and one starvation
  // turn per STARVE_PERIOD - 1 express picks. An age request waits for one
  // turn per slot, a partial period, and front requests that pass a read
  // parked in the spare register. Both include the three requests that may
  // already sit in the read, spare and output registers.
  localparam int TURN_SHARE = (NUM_SLOTS + STARVE_PERIOD - 2) / (STARVE_PERIOD - 1);
  localparam int EXPRESS_WAIT_LIMIT = NUM_SLOTS + TURN_SHARE + 3;
  localparam int AGE_WAIT_LIMIT = STARVE_PERIOD * NUM_SLOTS + STARVE_PERIOD + EXPRESS_DEPTH;
  localparam int WAIT_W = $clog2(AGE_WAIT_LIMIT + 1);
  localparam int GAP_LIMIT = 3;  // cycles from a push into an idle scheduler to pick_valid

  slot_vec_t queued_q;  // pushed and not yet handed to the fetch unit
  slot_vec_t express_q;
  logic [NUM_SLOTS-1:0][WAIT_W-1:0] wait_q;  // picks of other slots since the push
  logic [NUM_SLOTS-1:0][ORDER_COUNT_W-1:0] ticket_q;  // express push number
  logic [ORDER_COUNT_W-1:0] express_pushes_q;
  logic [ORDER_COUNT_W-1:0] express_picks_q;
  logic [2:0] gap_q;  // cycles with a queued slot and no pick on offer

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queued_q <= '0;
      express_q <= '0;
      wait_q <= '0;
      ticket_q <= '0;
      express_pushes_q <= '0;
      express_picks_q <= '0;
      gap_q <= '0;
    end else begin
      for (int s = 0; s < NUM_SLOTS; s++) begin
        if (pop && queued_q[s] && index_t'(s) != slot_index(pick.slot) && wait_q[s] != '1) begin
          wait_q[s] <= wait_q[s] + 1'b1;
        end
      end
      if (pop) begin
        queued_q[slot_index(pick.slot)] <= 1'b0;
        if (express_q[slot_index(pick.slot)]) begin
          express_picks_q <= express_picks_q + 1'b1;
        end
      end
      if (push_valid) begin
        queued_q[slot_index(push.req.slot)] <= 1'b1;
        express_q[slot_index(push.req.slot)] <= push.express;
        wait_q[slot_index(push.req.slot)] <= '0;
        if (push.express) begin
          ticket_q[slot_index(push.req.slot)] <= express_pushes_q;
          express_pushes_q <= express_pushes_q + 1'b1;
        end
      end
      if (pick_valid || queued_q == '0) begin
        gap_q <= '0;
      end else if (gap_q != '1) begin
        gap_q <= gap_q + 1'b1;
      end
    end
  end

  initial begin
    assert (NUM_SLOTS == (1 << INDEX_W))
    else $error("slot count must be a power of two");
    assert (STARVE_PERIOD >= 2 && EPOCH_RAYS >= 1 && EXPRESS_DEPTH >= 1)
    else $error("scheduler configuration out of range");
  end

  // pushes and frees
  assert property (@(posedge clk) disable iff (!rst_n)
      push_valid |-> int'(push.req.slot) < NUM_SLOTS && !queued_q[slot_index(
      push.req.slot
  )])
  else $error("slot pushed while it is still queued or in flight");

  assert property (@(posedge clk) disable iff (!rst_n)
      push_valid && free_valid |-> push.req.slot != free_slot)
  else $error("slot pushed and freed in one cycle");

  assert property (@(posedge clk) disable iff (!rst_n) free_valid |-> !queued_q[slot_index(
      free_slot
  )])
  else $error("slot freed while it is queued");

  assert property (@(posedge clk) disable iff (!rst_n) free_aged |-> live_q[free_class] != '0)
  else $error("free of a slot whose class holds no live ray");

  // every push picked exactly once
  pick_was_pushed :
  assert property (@(posedge clk) disable iff (!rst_n) pick_valid |-> queued_q[slot_index(
      pick.slot
  )])
  else $error("pick of a slot that was not pushed");

  express_in_push_order :
  assert property (@(posedge clk) disable iff (!rst_n) pop && express_q[slot_index(
      pick.slot
  )] |-> ticket_q[slot_index(
      pick.slot
  )] == express_picks_q)
  else $error("express slot %0d picked out of push order", pick.slot);

  for (genvar s = 0; s < NUM_SLOTS; s++) begin : gen_slot_checks
    pick_within_bound :
    assert property (@(posedge clk) disable iff (!rst_n)
        queued_q[s] |-> 32'(wait_q[s]) < (express_q[s] ? EXPRESS_WAIT_LIMIT : AGE_WAIT_LIMIT))
    else $error("slot %0d waited %0d picks", s, wait_q[s]);
  end

  no_stall_while_queued :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(gap_q) <= GAP_LIMIT)
  else $error("slots queued and no pick on offer for %0d cycles", gap_q);

  // issue and output
  assert property (@(posedge clk) disable iff (!rst_n)
      pick_valid && !pick_ready |=> pick_valid && $stable(
      pick
  ))
  else $error("pick changed while stalled");

  no_issue_unready :
  assert property (@(posedge clk) disable iff (!rst_n) ready_read |-> ready_q[read_slot])
  else $error("issue of a slot that is not ready");

  assert property (@(posedge clk) disable iff (!rst_n) (ready_q & express_q) == '0)
  else $error("express slot in the age ready set");

  assert property (@(posedge clk) disable iff (!rst_n) !(hold && spare_valid_q && read_pending_q))
  else $error("scheduler output overflow");

  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {take_starve, take_front, take_bypass, take_order, take_age}
  ))
  else $error("more than one issue in a cycle");

  assert property (@(posedge clk) disable iff (!rst_n) order_in_valid |-> order_in_ready)
  else $error("express order full");

  assert property (@(posedge clk) disable iff (!rst_n)
      32'(front_count) + 32'(order_count) <= NUM_SLOTS)
  else $error("express requests outnumber the slots");

  // age classes
  logic [NUM_CLASSES-1:0][LIVE_W-1:0] aged_count;

  always_comb begin
    for (int k = 0; k < NUM_CLASSES; k++) begin
      aged_count[k] = '0;
      for (int s = 0; s < NUM_SLOTS; s++) begin
        aged_count[k] += LIVE_W'(aged_q[s] && class_q[s] == class_t'(k));
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) (ready_q & ~aged_q) == '0)
  else $error("ready slot without an age class");

  new_class_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
      epoch_advance |=> live_q[epoch_q] == LIVE_W'($past(first_push)))
  else $error("epoch advanced into a class that still holds rays");

  assert property (@(posedge clk) disable iff (!rst_n) first_push |-> new_ray_valid)
  else $error("first push without the count of its ray");

  for (genvar k = 0; k < NUM_CLASSES; k++) begin : gen_class_checks
    live_matches_class :
    assert property (@(posedge clk) disable iff (!rst_n) live_q[k] == aged_count[k])
    else $error("live count of class %0d is %0d, %0d slots hold it", k, live_q[k], aged_count[k]);

    cand_in_class :
    assert property (@(posedge clk) disable iff (!rst_n)
        cand_valid_q[k] |-> ready_q[cand_slot_q[k]] && class_q[cand_slot_q[k]] == class_t'(k))
    else $error("class candidate is not a ready slot of its class");

    for (genvar j = k + 1; j < NUM_CLASSES; j++) begin : gen_pairs
      assert property (@(posedge clk) disable iff (!rst_n)
          !(cand_valid_q[k] && cand_valid_q[j] && cand_slot_q[k] == cand_slot_q[j]))
      else $error("slot %0d is the candidate of classes %0d and %0d", cand_slot_q[k], k, j);
    end
  end

  // COVER POINTS

  c_express_order_full :
  cover property (@(posedge clk) disable iff (!rst_n)
      32'(front_count) == EXPRESS_DEPTH && 32'(order_count) > EXPRESS_DEPTH);

  c_turn_over_express :
  cover property (@(posedge clk) disable iff (!rst_n) take_starve && (front_valid || order_valid));

  c_age_merge :
  cover property (@(posedge clk) disable iff (!rst_n) merge);

  c_age_merge_two_candidates :
  cover property (@(posedge clk) disable iff (!rst_n)
      merge && cand_valid_q[next_epoch] && cand_valid_q[merge_class]);

  c_age_merge_pick :
  cover property (@(posedge clk) disable iff (!rst_n) merge && take_age && age_class == next_epoch);

  c_age_merge_no_push :
  cover property (@(posedge clk) disable iff (!rst_n) merge && !first_push);

  c_epoch_no_push :
  cover property (@(posedge clk) disable iff (!rst_n) epoch_advance && !push_valid);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
