// Proof harness of the scheduler with a shadow of each slot's visits and age class.
module xrt_fv_sched
  import xrt_pkg::*;
#(
    parameter  int NUM_SLOTS  = 2,
    parameter  int EPOCH_RAYS = 2,
    localparam int INDEX_W    = $clog2(NUM_SLOTS)
) (
    input logic               clk,
    input logic               push_valid,
    input logic [INDEX_W-1:0] push_index,
    input logic [        2:0] push_line,     // line number, the rest of the request is fixed
    input logic               push_express,
    input logic               push_first,
    input logic               new_ray_valid,
    input logic               free_valid,
    input logic [INDEX_W-1:0] free_index,
    input logic               pick_ready
);

  localparam xrt_cfg_t CFG = '{
      num_slots: NUM_SLOTS,
      num_mshr: 4,
      cache_sets: 4,
      cache_ways: 4,
      ring_depth: 16,
      stack_limit: 256,
      express_depth: 2,
      starve_period: 4,
      epoch_rays: EPOCH_RAYS,
      errlog_depth: 8,
      box_fifo_depth: 32,
      tri_fifo_depth: 64,
      xform_fifo_depth: 48,

      bin_depth: 4
  };
  localparam int COUNT_W = 7;
  localparam int NUM_CLASSES = 8;
  localparam int LIVE_W = $clog2(NUM_SLOTS + 1);
  localparam int EPOCH_W = $clog2(EPOCH_RAYS + 1);

  typedef logic [2:0] class_t;

  // Starvation rule scaled to this configuration: every slot in turn, each
  // turn a starvation period of picks, plus the picks already in the pipeline
  localparam int PICK_LIMIT = 4 * NUM_SLOTS + 24;

  // Cycles from push to pick when the fetch unit never stalls
  localparam int CYCLE_LIMIT = PICK_LIMIT + 8;

  typedef enum logic [1:0] {
    SLOT_FREE,   // no ray, a first push may come
    SLOT_LIVE,   // ray between visits
    SLOT_QUEUED  // pushed, not yet picked
  } slot_state_e;

  // RESET

  logic rst_n;
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  assign rst_n = started;

  // UNIT

  sched_push_t push;
  logic        pick_valid;
  fetch_req_t  pick;

  always_comb begin
    push = '0;
    push.req.slot = slot_t'(push_index);
    push.req.line = line_t'(push_line);
    push.req.kind = FETCH_NODE;
    push.express = push_express;
    push.first = push_first;
  end

  xrt_sched #(
      .CFG(CFG)
  ) u_sched (
      .clk          (clk),
      .rst_n        (rst_n),
      .push_valid   (push_valid),
      .push         (push),
      .new_ray_valid(new_ray_valid),
      .free_valid   (free_valid),
      .free_slot    (slot_t'(free_index)),
      .pick_valid   (pick_valid),
      .pick_ready   (pick_ready),
      .pick         (pick)
  );

  // SLOT SHADOW

  logic                             pop;
  logic        [  INDEX_W-1:0]      pick_index;
  slot_state_e [NUM_SLOTS-1:0]      state_h;
  logic        [NUM_SLOTS-1:0][2:0] line_h;
  logic        [  COUNT_W-1:0]      picks_h    [NUM_SLOTS];  // picks of other slots while queued
  logic        [  COUNT_W-1:0]      cycles_h   [NUM_SLOTS];

  assign pop = pick_valid && pick_ready;
  assign pick_index = pick.slot[INDEX_W-1:0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int s = 0; s < NUM_SLOTS; s++) begin
        state_h[s]  <= SLOT_FREE;
        line_h[s]   <= '0;
        picks_h[s]  <= '0;
        cycles_h[s] <= '0;
      end
    end else begin
      for (int s = 0; s < NUM_SLOTS; s++) begin
        if (pop && pick_index == INDEX_W'(s)) begin
          state_h[s] <= SLOT_LIVE;
        end
        if (push_valid && push_index == INDEX_W'(s)) begin
          state_h[s] <= SLOT_QUEUED;
          line_h[s]  <= push_line;
        end
        if (free_valid && free_index == INDEX_W'(s)) begin
          state_h[s] <= SLOT_FREE;
        end

        if (state_h[s] != SLOT_QUEUED) begin
          picks_h[s]  <= '0;
          cycles_h[s] <= '0;
        end else begin
          if (pop && picks_h[s] != '1) begin
            picks_h[s] <= picks_h[s] + COUNT_W'(1);
          end
          if (cycles_h[s] != '1) begin
            cycles_h[s] <= cycles_h[s] + COUNT_W'(1);
          end
        end
      end
    end
  end

  // AGE SHADOW
  // The class given to new rays moves on after every EPOCH_RAYS new rays,
  // whether they push or not. Rays still holding the class it reuses join
  // the next class up.

  logic                                 advance;
  class_t                               reused_class;
  class_t                               epoch_h;
  logic   [    EPOCH_W-1:0]             epoch_count_h;
  logic   [  NUM_SLOTS-1:0]             aged_h;
  class_t [  NUM_SLOTS-1:0]             class_h;
  logic                                 advanced_h;
  logic                                 advanced_push_h;  // that advance came with a first push
  logic   [  NUM_SLOTS-1:0]             ready_before_h;  // scheduler's ready set one cycle ago
  logic   [NUM_CLASSES-1:0][LIVE_W-1:0] live_h;

  assign advance = new_ray_valid && epoch_count_h == EPOCH_W'(EPOCH_RAYS);
  assign reused_class = epoch_h + 3'd1;

  always_comb begin
    for (int k = 0; k < NUM_CLASSES; k++) begin
      live_h[k] = '0;
      for (int s = 0; s < NUM_SLOTS; s++) begin
        live_h[k] = live_h[k] + LIVE_W'(aged_h[s] && class_h[s] == class_t'(k));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      epoch_h <= '0;
      epoch_count_h <= '0;
      aged_h <= '0;
      class_h <= '0;
      advanced_h <= 1'b0;
      advanced_push_h <= 1'b0;
      ready_before_h <= '0;
    end else begin
      advanced_h <= advance;
      advanced_push_h <= push_valid && push_first;
      ready_before_h <= u_sched.ready_q;
      if (new_ray_valid) begin
        epoch_count_h <= advance ? EPOCH_W'(1) : epoch_count_h + EPOCH_W'(1);
      end
      if (advance) begin
        epoch_h <= reused_class;
      end
      for (int s = 0; s < NUM_SLOTS; s++) begin
        if (advance && aged_h[s] && class_h[s] == reused_class) begin
          class_h[s] <= reused_class + 3'd1;
        end
        if (free_valid && free_index == INDEX_W'(s)) begin
          aged_h[s] <= 1'b0;
        end
        if (push_valid && push_first && push_index == INDEX_W'(s)) begin
          aged_h[s]  <= 1'b1;
          class_h[s] <= advance ? reused_class : epoch_h;
        end
      end
    end
  end

  // ENVIRONMENT

  // A slot is pushed only between visits, first when its ray is new, and
  // freed only between visits, never in the cycle it is pushed. A new ray
  // comes with its first push or alone, in a cycle without a push.
  logic env_push_ok;
  logic env_free_ok;

  assign env_push_ok = !push_valid || (push_first == new_ray_valid && (push_first ?
      state_h[push_index] == SLOT_FREE : state_h[push_index] == SLOT_LIVE));
  assign env_free_ok = !free_valid || (state_h[free_index] == SLOT_LIVE
      && !(push_valid && push_index == free_index));

  assume property (@(posedge clk) env_push_ok);
  assume property (@(posedge clk) env_free_ok);

`ifdef FV_PROGRESS
  assume property (@(posedge clk) pick_ready);
`endif

  // PROPERTIES

  // Every pick is of a queued slot and carries its request
  logic pick_ok;
  assign pick_ok = !rst_n || !pop || (state_h[pick_index] == SLOT_QUEUED
      && pick.line == line_t'(line_h[pick_index]) && pick.kind == FETCH_NODE);
`ifndef FV_MERGE
  assert property (@(posedge clk) pick_ok);
`endif

  // A queued slot is picked within the starvation bound
  logic bound_ok;
  always_comb begin
    bound_ok = 1'b1;
    for (int s = 0; s < NUM_SLOTS; s++) begin
      bound_ok = bound_ok && 32'(picks_h[s]) <= PICK_LIMIT;
`ifdef FV_PROGRESS
      bound_ok = bound_ok && 32'(cycles_h[s]) <= CYCLE_LIMIT;
`endif
    end
    bound_ok = bound_ok || !rst_n;
  end
`ifndef FV_MERGE
  assert property (@(posedge clk) bound_ok);
`endif

  // Age classes match the shadow, and the class given to new rays holds only
  // the ray that opened it, or nothing if that ray made no push.
  logic classes_ok;
  always_comb begin
    classes_ok = u_sched.epoch_q == epoch_h;
    for (int s = 0; s < NUM_SLOTS; s++) begin
      classes_ok = classes_ok && u_sched.aged_q[s] == aged_h[s]
          && (!aged_h[s] || u_sched.class_q[s] == class_h[s]);
    end
    for (int k = 0; k < NUM_CLASSES; k++) begin
      classes_ok = classes_ok && u_sched.live_q[k] == live_h[k];
    end
    classes_ok = classes_ok && (!advanced_h || live_h[epoch_h] == LIVE_W'(advanced_push_h));
    classes_ok = classes_ok || !rst_n;
  end
  assert property (@(posedge clk) classes_ok);

  // Only ready slots are read, and each candidate register names a ready slot
  // of its own class.
  logic reads_ok;
  always_comb begin
    reads_ok = !u_sched.ready_read || u_sched.ready_q[u_sched.read_slot];
    for (int k = 0; k < NUM_CLASSES; k++) begin
      reads_ok = reads_ok && (!u_sched.cand_valid_q[k]
          || (u_sched.ready_q[u_sched.cand_slot_q[k]]
          && class_h[u_sched.cand_slot_q[k]] == class_t'(k)));
    end
    reads_ok = reads_ok || !rst_n;
  end
  assert property (@(posedge clk) reads_ok);

  // An age pick takes the oldest class among slots that were ready in the
  // previous cycle too. Rank 0 is the oldest class, the one after the epoch.
  logic   age_order_ok;
  class_t age_pick_rank;
  always_comb begin
    age_pick_rank = class_h[u_sched.cand_slot_q[u_sched.age_class]] - epoch_h - 3'd1;
    age_order_ok  = 1'b1;
    for (int s = 0; s < NUM_SLOTS; s++) begin
      if (u_sched.take_age && u_sched.ready_q[s] && ready_before_h[s]
          && class_t'(class_h[s] - epoch_h - 3'd1) < age_pick_rank) begin
        age_order_ok = 1'b0;
      end
    end
    age_order_ok = age_order_ok || !rst_n;
  end
  assert property (@(posedge clk) age_order_ok);

  // No two candidate registers name one slot
  logic distinct_ok;
  always_comb begin
    distinct_ok = 1'b1;
    for (int k = 0; k < NUM_CLASSES; k++) begin
      for (int j = k + 1; j < NUM_CLASSES; j++) begin
        if (u_sched.cand_valid_q[k] && u_sched.cand_valid_q[j]
            && u_sched.cand_slot_q[k] == u_sched.cand_slot_q[j]) begin
          distinct_ok = 1'b0;
        end
      end
    end
    distinct_ok = distinct_ok || !rst_n;
  end
  assert property (@(posedge clk) distinct_ok);

`ifdef FV_MERGE
  // STRENGTHENING
  // Invariants for k-induction. A queued slot sits in one place at most: the
  // ready set, a FIFO entry, the RAM read, the spare or the output register.
  localparam int FRONT_DEPTH = CFG.express_depth;
  localparam int FRONT_W = $clog2(FRONT_DEPTH + 1);
  localparam int ORDER_W = $clog2(NUM_SLOTS + 1);
  localparam int PLACES_W = $clog2(NUM_SLOTS + FRONT_DEPTH + 5);

  logic [NUM_SLOTS-1:0][PLACES_W-1:0] places_h;
  logic                               fifos_ok;
  logic                               places_ok;
  logic                               candidates_ok;

  always_comb begin
    for (int s = 0; s < NUM_SLOTS; s++) begin
      places_h[s] = PLACES_W'(u_sched.ready_q[s])
          + PLACES_W'(u_sched.read_pending_q && u_sched.read_slot_q == INDEX_W'(s))
          + PLACES_W'(u_sched.spare_valid_q && u_sched.spare_q.slot[INDEX_W-1:0] == INDEX_W'(s))
          + PLACES_W'(u_sched.out_valid_q && u_sched.out_q.slot[INDEX_W-1:0] == INDEX_W'(s));
      for (int i = 0; i < FRONT_DEPTH; i++) begin
        places_h[s] = places_h[s] + PLACES_W'(
            FRONT_W'((i + FRONT_DEPTH - 32'(u_sched.u_express_fifo.read_pointer)) % FRONT_DEPTH)
            < u_sched.u_express_fifo.count
            && u_sched.u_express_fifo.storage[i].slot[INDEX_W-1:0] == INDEX_W'(s));
      end
      for (int i = 0; i < NUM_SLOTS; i++) begin
        places_h[s] = places_h[s] + PLACES_W'(
            ORDER_W'((i + NUM_SLOTS - 32'(u_sched.u_express_order.read_pointer)) % NUM_SLOTS)
            < u_sched.u_express_order.count
            && u_sched.u_express_order.storage[i] == INDEX_W'(s));
      end
    end
  end

  always_comb begin
    fifos_ok = 32'(u_sched.u_express_fifo.count) <= FRONT_DEPTH
        && u_sched.u_express_fifo.out_valid == (u_sched.u_express_fifo.count != '0)
        && 32'(u_sched.u_express_fifo.write_pointer) == (32'(u_sched.u_express_fifo.read_pointer)
        + 32'(u_sched.u_express_fifo.count)) % FRONT_DEPTH
        && 32'(u_sched.u_express_order.count) <= NUM_SLOTS
        && u_sched.u_express_order.out_valid == (u_sched.u_express_order.count != '0)
        && 32'(u_sched.u_express_order.write_pointer) == (32'(u_sched.u_express_order.read_pointer)
        + 32'(u_sched.u_express_order.count)) % NUM_SLOTS;
    fifos_ok = fifos_ok || !rst_n;
  end

  always_comb begin
    places_ok = u_sched.epoch_rays_q == epoch_count_h;
    for (int s = 0; s < NUM_SLOTS; s++) begin
      places_ok = places_ok && state_h[s] <= SLOT_QUEUED
          && aged_h[s] == (state_h[s] != SLOT_FREE)
          && places_h[s] <= PLACES_W'(1)
          && (places_h[s] == '0 || state_h[s] == SLOT_QUEUED);
    end
    places_ok = places_ok && !(u_sched.spare_valid_q && u_sched.read_pending_q)
        && (!u_sched.spare_valid_q || u_sched.out_valid_q);
    places_ok = places_ok || !rst_n;
  end

  // A claimed starvation turn is the one reason for a ready slot to have no
  // candidate in its class.
  always_comb begin
    candidates_ok = !u_sched.starve_fresh || u_sched.ready_q[u_sched.starve_slot_q];
    for (int s = 0; s < NUM_SLOTS; s++) begin
      candidates_ok = candidates_ok && (!(u_sched.ready_q[s] && ready_before_h[s])
          || (u_sched.starve_claim && u_sched.starve_slot_q == INDEX_W'(s))
          || u_sched.cand_valid_q[class_h[s]]);
    end
    candidates_ok = candidates_ok || !rst_n;
  end

  assert property (@(posedge clk) fifos_ok);
  assert property (@(posedge clk) places_ok);
  assert property (@(posedge clk) candidates_ok);
`endif

`ifdef FV_COVER
  // REACHABILITY
  logic late_pick;
  assign late_pick = pop && picks_h[pick_index] >= COUNT_W'(3);

  cover property (@(posedge clk) rst_n && pop && push_valid && push_express);
  cover property (@(posedge clk) rst_n && late_pick);
  cover property (@(posedge clk) rst_n && free_valid);
  cover property (@(posedge clk) rst_n && u_sched.merge);
  cover property (@(posedge clk) rst_n && u_sched.merge && u_sched.take_age
      && u_sched.age_class == u_sched.next_epoch);
  cover property (@(posedge clk) rst_n && u_sched.merge && !push_valid && u_sched.take_age);
`ifdef FV_TWO_CANDIDATES
  cover property (@(posedge clk) rst_n && u_sched.merge && u_sched.cand_valid_q[u_sched.next_epoch]
      && u_sched.cand_valid_q[u_sched.merge_class]);
`endif
`endif

endmodule
