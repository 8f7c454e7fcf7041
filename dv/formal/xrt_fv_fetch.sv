// Proof harness of the node fetch unit with shadows of rays, bursts and credits.
module xrt_fv_fetch
  import xrt_pkg::*;
#(
    parameter int SLOTS = 4,
    parameter int REGS  = 2
) (
    input logic              clk,
    input logic              pick_valid,
    input logic        [1:0] pick_code,       // slot
    input fetch_kind_e       pick_kind,
    input logic        [2:0] pick_line_code,  // lines 0 to 4 in the window, 5 to 7 outside
    input logic              pick_half,
    input logic              pick_motion,
    input logic              invalidate,
    input logic              err_ready,
    input logic              ar_ready,
    input logic              r_valid,
    input logic        [1:0] r_code,
    input logic              r_error,
    input logic              box_credit,
    input logic              tri_credit,
    input logic              xform_credit
);

  // Two sets of two ways, so the three window lines of set 0 evict
  localparam xrt_cfg_t CFG = '{
      num_slots: SLOTS,
      num_mshr: REGS,
      cache_sets: 2,
      cache_ways: 2,
      ring_depth: 16,
      stack_limit: 256,
      express_depth: 4,
      starve_period: 16,
      epoch_rays: 4,
      errlog_depth: 8,
      box_fifo_depth: 2,
      tri_fifo_depth: 3,
      xform_fifo_depth: 2,

      bin_depth: 4
  };
  localparam int WINDOW = 5;
  localparam int PIPES = 3;
  localparam int COUNT_W = 3;

  typedef enum logic [2:0] {
    REG_FREE,
    REG_ALLOCATED,  // read request not yet accepted
    REG_FILLING,    // beats of the burst still to come
    REG_QUEUED,     // burst complete, replay not started
    REG_STARTED,    // replay started, first delivery not yet selected
    REG_WALKING     // first delivery selected, release pending
  } reg_state_e;

  // RESET

  logic rst_n;
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  assign rst_n = started;

  // UNIT

  // Mode and triangle mask only pass through the unit, so they are held at
  // zero. Line data and ray data are zero, which removes the data storage.
  fetch_req_t              pick;
  logic                    pick_ready;
  logic                    ray_rd_valid;
  slot_t                   ray_rd_slot;
  mode_e                   ray_rd_mode;
  logic                    box_valid;
  box_in_t                 box_in;
  logic                    tri_valid;
  tri_in_t                 tri_in;
  logic                    xform_valid;
  xform_in_t               xform_in;
  logic                    err_valid;
  fetch_err_t              err;
  logic                    ar_valid;
  logic       [MSHR_W-1:0] ar_id;
  line_t                   ar_line;
  logic                    ar_record;
  logic                    ar_half;
  logic                    r_last;
  logic                    busy;
  logic                    perf_hit;
  logic                    perf_miss;

  always_comb begin
    pick = '0;
    pick.slot = slot_t'(pick_code);
    pick.kind = pick_kind;
    pick.line = line_t'(pick_line_code);
    pick.half = pick_half;
    pick.motion = pick_motion;
  end

  xrt_fetch #(
      .CFG(CFG)
  ) u_fetch (
      .clk         (clk),
      .rst_n       (rst_n),
      .window_lines((LINE_W + 1)'(WINDOW)),
      .invalidate  (invalidate),
      .pick_valid  (pick_valid),
      .pick_ready  (pick_ready),
      .pick        (pick),
      .ray_rd_valid(ray_rd_valid),
      .ray_rd_slot (ray_rd_slot),
      .ray_rd_mode (ray_rd_mode),
      .ray_rd_data ('0),
      .ray_rd_time ('0),
      .box_valid   (box_valid),
      .box_in      (box_in),
      .box_credit  (box_credit),
      .tri_valid   (tri_valid),
      .tri_in      (tri_in),
      .tri_credit  (tri_credit),
      .xform_valid (xform_valid),
      .xform_in    (xform_in),
      .xform_credit(xform_credit),
      .err_valid   (err_valid),
      .err_ready   (err_ready),
      .err         (err),
      .ar_valid    (ar_valid),
      .ar_ready    (ar_ready),
      .ar_id       (ar_id),
      .ar_line     (ar_line),
      .ar_record   (ar_record),
      .ar_half     (ar_half),
      .r_valid     (r_valid),
      .r_id        (MSHR_W'(r_code)),
      .r_data      ('0),
      .r_error     (r_error),
      .r_last      (r_last),
      .busy        (busy),
      .perf_hit    (perf_hit),
      .perf_miss   (perf_miss)
  );

  // PORT EVENTS

  logic                    pick_fire;
  logic                    handoff;
  slot_t                   handoff_slot;
  fetch_kind_e             handoff_kind;
  logic                    ending;
  logic                    ar_take;
  logic        [      1:0] ar_code;
  logic        [PIPES-1:0] to_pipe;
  logic        [PIPES-1:0] credit;

  assign pick_fire = pick_valid && pick_ready;
  assign handoff = box_valid || tri_valid || xform_valid;
  assign handoff_slot = box_valid ? box_in.slot : (tri_valid ? tri_in.slot : xform_in.slot);
  assign handoff_kind = box_valid ? FETCH_NODE : (tri_valid ? FETCH_TRI : FETCH_INST);
  assign ending = err_valid && err_ready;
  assign ar_take = ar_valid && ar_ready;
  assign ar_code = ar_id[1:0];
  assign to_pipe = {xform_valid, tri_valid, box_valid};
  assign credit = {xform_credit, tri_credit, box_credit};

  // RAY SHADOW
  // A ray is in the unit from its pick to its hand-off or its ending.

  logic [SLOTS-1:0] in_unit_h;
  fetch_kind_e kind_h[SLOTS];
  logic [2:0] line_h[SLOTS];
  logic half_h[SLOTS];
  logic motion_h[SLOTS];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_unit_h <= '0;
    end else begin
      for (int s = 0; s < SLOTS; s++) begin
        if (handoff && handoff_slot == slot_t'(s)) in_unit_h[s] <= 1'b0;
        if (ending && err.slot == slot_t'(s)) in_unit_h[s] <= 1'b0;
        if (pick_fire && pick_code == 2'(s)) begin
          in_unit_h[s] <= 1'b1;
          kind_h[s] <= pick_kind;
          line_h[s] <= pick_line_code;
          half_h[s] <= pick_half;
          motion_h[s] <= pick_motion;
        end
      end
    end
  end

  // BURST SHADOW
  // Register states as the memory port and the replay side move them.

  logic                       alloc;
  logic       [     1:0]      alloc_code;
  logic                       start;
  logic       [     1:0]      start_code;
  logic                       walk_mark;
  logic       [     1:0]      walk_code;
  logic                       release_walk;
  logic       [     1:0]      release_code;
  logic                       inst_mark;
  logic       [     1:0]      inst_code;

  reg_state_e [REGS-1:0]      state_h;
  logic       [REGS-1:0][2:0] beats_h;  // beats still to come
  logic       [REGS-1:0]      error_h;  // an error beat in the current burst

  assign alloc = u_fetch.alloc_valid;
  assign alloc_code = u_fetch.free_index[1:0];
  assign start = u_fetch.start_take;
  assign start_code = u_fetch.start_index[1:0];
  assign walk_mark = u_fetch.walk_mark_valid;
  assign walk_code = u_fetch.walk_mark_index[1:0];
  assign release_walk = u_fetch.release_valid;
  assign release_code = u_fetch.release_index[1:0];
  assign inst_mark = u_fetch.append_valid && !u_fetch.append_overflow
      && u_fetch.append_req.kind == FETCH_INST;
  assign inst_code = u_fetch.append_index[1:0];
  assign r_last = beats_h[r_code] == 3'd1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int m = 0; m < REGS; m++) begin
        state_h[m] <= REG_FREE;
        beats_h[m] <= '0;
        error_h[m] <= 1'b0;
      end
    end else begin
      for (int m = 0; m < REGS; m++) begin
        if (alloc && alloc_code == 2'(m)) state_h[m] <= REG_ALLOCATED;
        if (ar_take && ar_code == 2'(m)) begin
          state_h[m] <= REG_FILLING;
          beats_h[m] <= ar_record ? 3'(BEATS_PER_LINE / 2) : 3'(BEATS_PER_LINE);
          error_h[m] <= 1'b0;
        end
        if (r_valid && r_code == 2'(m)) begin
          beats_h[m] <= beats_h[m] - 3'd1;
          if (r_error) error_h[m] <= 1'b1;
          if (r_last) state_h[m] <= REG_QUEUED;
        end
        if (start && start_code == 2'(m)) state_h[m] <= REG_STARTED;
        if (walk_mark && walk_code == 2'(m)) state_h[m] <= REG_WALKING;
        if (release_walk && release_code == 2'(m)) state_h[m] <= REG_FREE;
      end
    end
  end

  // WAITER SHADOW
  // A slot is parked on a register from its append to its selection for
  // delivery, and each register counts its parked slots.

  logic list_append;
  logic [1:0] append_code;
  logic [1:0] append_reg;
  logic deliver_take;
  logic [1:0] deliver_code;
  logic [1:0] deliver_reg;

  logic [SLOTS-1:0] parked_h;
  logic [1:0] parked_on_h[SLOTS];
  logic [COUNT_W-1:0] parked_count_h[REGS];

  assign list_append  = u_fetch.append_valid && !u_fetch.append_overflow;
  assign append_code  = u_fetch.append_req.slot[1:0];
  assign append_reg   = u_fetch.append_index[1:0];
  assign deliver_take = u_fetch.deliver_take;
  assign deliver_code = u_fetch.deliver.slot[1:0];
  assign deliver_reg  = u_fetch.u_replay.walk_index[1:0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      parked_h <= '0;
      for (int m = 0; m < REGS; m++) parked_count_h[m] <= '0;
    end else begin
      for (int s = 0; s < SLOTS; s++) begin
        if (deliver_take && deliver_code == 2'(s)) parked_h[s] <= 1'b0;
        if (list_append && append_code == 2'(s)) begin
          parked_h[s] <= 1'b1;
          parked_on_h[s] <= append_reg;
        end
      end
      for (int m = 0; m < REGS; m++) begin
        parked_count_h[m] <= parked_count_h[m]
            + COUNT_W'(list_append && append_reg == 2'(m))
            - COUNT_W'(deliver_take && deliver_reg == 2'(m));
      end
    end
  end

  // CREDIT SHADOW
  // Lines handed to each pipe and not yet returned as a credit.

  logic [PIPES-1:0][COUNT_W-1:0] in_pipe_h;
  logic [PIPES-1:0][COUNT_W-1:0] depth;

  assign depth[0] = COUNT_W'(CFG.box_fifo_depth);
  assign depth[1] = COUNT_W'(CFG.tri_fifo_depth);
  assign depth[2] = COUNT_W'(CFG.xform_fifo_depth);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int p = 0; p < PIPES; p++) in_pipe_h[p] <= '0;
    end else begin
      for (int p = 0; p < PIPES; p++) begin
        in_pipe_h[p] <= in_pipe_h[p] + COUNT_W'(to_pipe[p]) - COUNT_W'(credit[p]);
      end
    end
  end

  // ENVIRONMENT

  // The scheduler picks a slot only while the slot has no line visit in the
  // unit, with a defined kind. A motion record is an instance visit with the
  // half bit clear. Software invalidates only while the unit is idle.
  logic env_pick_ok;
  logic env_invalidate_ok;

  assign env_pick_ok = !pick_valid
      || (int'(pick_code) < SLOTS && !in_unit_h[pick_code] && pick_kind != fetch_kind_e'(2'd3)
      && (!pick_motion || (pick_kind == FETCH_INST && !pick_half)));
  assign env_invalidate_ok = !invalidate || !busy;

  // The memory sends the beats of each accepted read, two for a record half
  // and four for a line or a motion record, bursts of different IDs interleaved freely.
  logic env_beat_ok;

  assign env_beat_ok = !r_valid || (int'(r_code) < REGS && beats_h[r_code] != '0);

  // A pipe returns one credit for each line it was handed in an earlier cycle.
  logic env_credit_ok;

  always_comb begin
    env_credit_ok = 1'b1;
    for (int p = 0; p < PIPES; p++) begin
      env_credit_ok = env_credit_ok && (!credit[p] || in_pipe_h[p] != '0);
    end
  end

  assume property (@(posedge clk) env_pick_ok);
  assume property (@(posedge clk) env_invalidate_ok);
  assume property (@(posedge clk) env_beat_ok);
  assume property (@(posedge clk) env_credit_ok);

  // PROPERTIES

`ifdef FV_WAITERS
  // Every line visit leaves the unit exactly once, as a hand-off to the pipe
  // of its kind or as an ending, and only for a line it asked for.
  logic handoff_ok;
  logic ending_ok;
  logic inst_id_ok;

  assign inst_id_ok = !xform_valid
      || xform_in.inst_id == INST_W'({line_h[handoff_slot[1:0]], half_h[handoff_slot[1:0]]});
  assign handoff_ok = !rst_n || !handoff || ((to_pipe & (to_pipe - 1'b1)) == '0
      && int'(handoff_slot) < SLOTS && in_unit_h[handoff_slot[1:0]]
      && kind_h[handoff_slot[1:0]] == handoff_kind && int'(line_h[handoff_slot[1:0]]) < WINDOW
      && inst_id_ok);
  assign ending_ok = !rst_n || !ending || (int'(err.slot) < SLOTS && in_unit_h[err.slot[1:0]]
      && err.line == line_t'(line_h[err.slot[1:0]]) && !(handoff && handoff_slot == err.slot)
      && (err.status == ST_WINDOW ? int'(line_h[err.slot[1:0]]) >= WINDOW
      : (err.status == ST_AXI_READ && int'(line_h[err.slot[1:0]]) < WINDOW)));
  assert property (@(posedge clk) handoff_ok);
  assert property (@(posedge clk) ending_ok);

  // A slot is appended once, and only while its visit is in the unit. It is
  // delivered from the register it was appended to.
  logic append_ok;
  logic deliver_ok;

  assign append_ok = !rst_n || !list_append || (int'(u_fetch.append_req.slot) < SLOTS
      && in_unit_h[append_code] && !parked_h[append_code]);
  assign deliver_ok = !rst_n || !deliver_take || (int'(u_fetch.deliver.slot) < SLOTS
      && parked_h[deliver_code] && parked_on_h[deliver_code] == deliver_reg);
  assert property (@(posedge clk) append_ok);
  assert property (@(posedge clk) deliver_ok);

  // A new register starts with an empty list, and a register is released at
  // its last waiter's delivery with no append landing on it.
  logic first_waiter_ok;
  logic release_list_ok;

  assign first_waiter_ok = !rst_n || !(list_append && u_fetch.append_alloc)
      || parked_count_h[append_reg] == '0;
  assign release_list_ok = !rst_n || !release_walk || (parked_count_h[release_code] == COUNT_W'(1)
      && !(list_append && append_reg == release_code));
  assert property (@(posedge clk) first_waiter_ok);
  assert property (@(posedge clk) release_list_ok);

  // Strengthening invariants. A visit in the unit is in exactly one place,
  // and the list of each register runs from its head, or from the walk
  // position while it walks, through its parked slots to its tail.
  localparam int OVERFLOW = (SLOTS > REGS) ? SLOTS - REGS : 1;

  logic places_ok;
  logic lists_ok;

  logic [SLOTS-1:0] overflowed;
  logic [SLOTS-1:0][1:0] overflow_entries;  // entries of each slot on the overflow list

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      overflow_entries[s] = '0;
      for (int k = 0; k < OVERFLOW; k++) begin
        int position;
        position = int'(u_fetch.u_replay.overflow_head) + k;
        if (position >= OVERFLOW) position -= OVERFLOW;
        if (k < int'(u_fetch.u_replay.overflow_count)
            && u_fetch.u_replay.overflow_slots[position] == slot_t'(s)) begin
          overflow_entries[s] = overflow_entries[s] + 2'd1;
        end
      end
      overflowed[s] = overflow_entries[s] != '0;
    end
  end

  always_comb begin
    int tail;
    tail = int'(u_fetch.u_replay.overflow_head) + int'(u_fetch.u_replay.overflow_count);
    if (tail >= OVERFLOW) tail -= OVERFLOW;
    places_ok = int'(u_fetch.u_replay.overflow_count) <= OVERFLOW
        && int'(u_fetch.u_replay.overflow_head) < OVERFLOW
        && int'(u_fetch.u_replay.overflow_tail) == tail;
    for (int s = 0; s < SLOTS; s++) begin
      int places;
      places = int'(u_fetch.s1_valid && u_fetch.s1.slot == slot_t'(s))
          + int'(u_fetch.append_valid && u_fetch.append_req.slot == slot_t'(s))
          + int'(parked_h[s])
          + int'(u_fetch.s2_valid && u_fetch.s2.slot == slot_t'(s))
          + int'(u_fetch.s3_valid && u_fetch.s3.slot == slot_t'(s))
          + int'(u_fetch.s4_valid && u_fetch.s4_slot == slot_t'(s));
      places += int'(overflow_entries[s]);
      places_ok = places_ok && places == int'(in_unit_h[s]);
    end
    places_ok = places_ok || !rst_n;
  end

  always_comb begin
    lists_ok = 1'b1;
    for (int m = 0; m < REGS; m++) begin
      int parked;
      slot_t position;
      logic [SLOTS-1:0] visited;
      parked = 0;
      for (int s = 0; s < SLOTS; s++) parked += int'(parked_h[s] && parked_on_h[s] == 2'(m));
      lists_ok = lists_ok && parked == int'(parked_count_h[m])
          && (state_h[m] == REG_FREE ? parked == 0 : (parked != 0
          || (list_append && u_fetch.append_alloc && append_reg == 2'(m))));
      position = (u_fetch.u_replay.walk_valid && int'(u_fetch.u_replay.walk_index) == m)
          ? u_fetch.u_replay.walk_slot : u_fetch.u_replay.head[m];
      visited = '0;
      for (int k = 0; k < SLOTS; k++) begin
        if (k < int'(parked_count_h[m])) begin
          lists_ok = lists_ok && int'(position) < SLOTS && parked_h[position[1:0]]
              && parked_on_h[position[1:0]] == 2'(m) && !visited[position[1:0]];
          visited[position[1:0]] = 1'b1;
          if (k == int'(parked_count_h[m]) - 1) begin
            lists_ok = lists_ok && position == u_fetch.u_replay.tail[m];
          end
          position = u_fetch.u_replay.next_slot[position[1:0]];
        end
      end
    end
    if (u_fetch.u_replay.walk_valid) begin
      lists_ok = lists_ok && int'(u_fetch.u_replay.walk_index) < REGS
          && parked_count_h[u_fetch.u_replay.walk_index[1:0]] != '0;
    end
    lists_ok = lists_ok || !rst_n;
  end

  // Strengthening invariant. Every place holds the kind, line, half and
  // record kind that its slot asked for, and an error is held only with its
  // cause.
  logic payload_ok;

  function automatic logic request_of(fetch_req_t req);
    return int'(req.slot) < SLOTS && req.kind == kind_h[req.slot[1:0]]
        && req.line == line_t'(line_h[req.slot[1:0]]) && req.half == half_h[req.slot[1:0]]
        && req.motion == motion_h[req.slot[1:0]];
  endfunction

  function automatic logic error_of(logic error, status_e status, line_t line);
    return error ? (status == ST_WINDOW ? int'(line) >= WINDOW
        : status == ST_AXI_READ && int'(line) < WINDOW) : int'(line) < WINDOW;
  endfunction

  always_comb begin
    payload_ok = 1'b1;
    if (u_fetch.s1_valid) begin
      payload_ok = payload_ok && request_of(u_fetch.s1);
    end
    if (u_fetch.append_valid) begin
      payload_ok = payload_ok && request_of(u_fetch.append_req) &&
          int'(u_fetch.append_req.line) < WINDOW;
    end
    if (u_fetch.s2_valid) begin
      payload_ok = payload_ok && request_of(u_fetch.s2) &&
          error_of(u_fetch.s2_error, u_fetch.s2_status, u_fetch.s2.line);
    end
    if (u_fetch.s3_valid) begin
      payload_ok = payload_ok && request_of(u_fetch.s3) &&
          error_of(u_fetch.s3_error, u_fetch.s3_status, u_fetch.s3.line);
    end
    if (u_fetch.s4_valid) begin
      payload_ok = payload_ok && int'(u_fetch.s4_slot) < SLOTS
          && u_fetch.s4_kind == kind_h[u_fetch.s4_slot[1:0]]
          && u_fetch.s4_motion == (kind_h[u_fetch.s4_slot[1:0]] == FETCH_INST
          && motion_h[u_fetch.s4_slot[1:0]])
          && u_fetch.s4_inst_id == INST_W'({line_h[u_fetch.s4_slot[1:0]],
          half_h[u_fetch.s4_slot[1:0]]}) && int'(line_h[u_fetch.s4_slot[1:0]]) < WINDOW;
    end
    for (int s = 0; s < SLOTS; s++) begin
      if (parked_h[s]) begin
        payload_ok = payload_ok && int'(parked_on_h[s]) < REGS
            && u_fetch.u_mshr.lines[parked_on_h[s]] == line_t'(line_h[s])
            && u_fetch.u_mshr.record[parked_on_h[s]] == (kind_h[s] == FETCH_INST)
            && u_fetch.u_mshr.motion[parked_on_h[s]] == motion_h[s];
      end
      if (in_unit_h[s]) begin
        payload_ok = payload_ok && int'(kind_h[s]) < 3;
      end
      if (parked_h[s] || overflowed[s]) begin
        payload_ok = payload_ok && int'(line_h[s]) < WINDOW
            && u_fetch.u_replay.waiter[s].kind == kind_h[s]
            && u_fetch.u_replay.waiter[s].half == half_h[s]
            && u_fetch.u_replay.waiter[s].motion == motion_h[s];
      end
    end
    for (int m = 0; m < REGS; m++) begin
      if (u_fetch.u_mshr.valid[m]) begin
        payload_ok = payload_ok && int'(u_fetch.u_mshr.lines[m]) < WINDOW;
      end
    end
    for (int k = 0; k < OVERFLOW; k++) begin
      if (k < int'(u_fetch.u_replay.overflow_count)) begin
        int position;
        slot_t slot;
        position = int'(u_fetch.u_replay.overflow_head) + k;
        if (position >= OVERFLOW) position -= OVERFLOW;
        slot = u_fetch.u_replay.overflow_slots[position];
        payload_ok = payload_ok && int'(slot) < SLOTS
            && u_fetch.u_replay.overflow_lines[position] == line_t'(line_h[slot[1:0]]);
      end
    end
    payload_ok = payload_ok || !rst_n;
  end

  assert property (@(posedge clk) places_ok);
  assert property (@(posedge clk) lists_ok);
  assert property (@(posedge clk) payload_ok);
`endif

`ifdef FV_LINES
  // A whole line that is valid in the tags is on no register that still
  // takes waiters. That no two such registers hold one line or record half
  // is asserted with the strengthening invariants.
  logic one_place_ok;

  always_comb begin
    one_place_ok = 1'b1;
    for (int m = 0; m < REGS; m++) begin
      logic  matching;
      line_t line;
      matching = u_fetch.u_mshr.valid[m] && !u_fetch.u_mshr.walking[m];
      line = u_fetch.u_mshr.lines[m];
      if (matching && !u_fetch.u_mshr.record[m]) begin
        if (u_fetch.u_tags.valid[line[0]][0]
            && u_fetch.u_tags.g_way[0].tags[line[0]] == line[LINE_W-1:1]) begin
          one_place_ok = 1'b0;
        end
        if (u_fetch.u_tags.valid[line[0]][1]
            && u_fetch.u_tags.g_way[1].tags[line[0]] == line[LINE_W-1:1]) begin
          one_place_ok = 1'b0;
        end
      end
    end
    one_place_ok = one_place_ok || !rst_n;
  end
  assert property (@(posedge clk) one_place_ok);

  // The lookup at S1 never finds a whole line in both places.
  logic lookup_ok;

  assign lookup_ok = !rst_n || !(u_fetch.s1_valid && u_fetch.s1.kind != FETCH_INST
      && u_fetch.tag_hit && u_fetch.cam_hit);
  assert property (@(posedge clk) lookup_ok);

  // A line read from the data RAM at S2 is the line in the way it reads.
  logic read_way_ok;

  function automatic logic cached(line_t line, logic way);
    return u_fetch.u_tags.valid[line[0]][way] && line[LINE_W-1:1] == (way
        ? u_fetch.u_tags.g_way[1].tags[line[0]] : u_fetch.u_tags.g_way[0].tags[line[0]]);
  endfunction

  assign read_way_ok = !rst_n || !(u_fetch.s2_valid && !u_fetch.s2_error && !u_fetch.s2_bypass
      && !u_fetch.s2_first) || cached(
      u_fetch.s2.line, u_fetch.read_way
  );
  assert property (@(posedge clk) read_way_ok);

  // Strengthening invariant. A first delivery that will install its line
  // meets no register still taking waiters for it.
  logic install_ok;

  always_comb begin
    install_ok = 1'b1;
    if (u_fetch.s2_valid && u_fetch.s2_first && !u_fetch.s2_error && !u_fetch.s2_bypass) begin
      for (int m = 0; m < REGS; m++) begin
        if (u_fetch.u_mshr.valid[m] && !u_fetch.u_mshr.walking[m] && !u_fetch.u_mshr.record[m]
            && u_fetch.u_mshr.lines[m] == u_fetch.s2.line) begin
          install_ok = 1'b0;
        end
      end
    end
    install_ok = install_ok || !rst_n;
  end

  assert property (@(posedge clk) install_ok);

  // Strengthening invariant. A hit at S2 holds the way it hit, and a walk
  // past its first delivery holds the way that delivery installed.
  logic walk_way_ok;

  always_comb begin
    walk_way_ok = 1'b1;
    if (u_fetch.s2_valid && !u_fetch.s2_replay && !u_fetch.s2_error) begin
      walk_way_ok = walk_way_ok && cached(u_fetch.s2.line, u_fetch.s2_way);
    end
    if (u_fetch.u_replay.walk_valid && !u_fetch.u_replay.walk_first) begin
      if (u_fetch.s2_valid && u_fetch.s2_first) begin
        walk_way_ok = walk_way_ok && u_fetch.u_replay.walk_line == u_fetch.s2.line
            && u_fetch.u_replay.walk_error == u_fetch.s2_error
            && u_fetch.u_replay.walk_record == u_fetch.s2_bypass;
      end else if (!u_fetch.u_replay.walk_error && !u_fetch.u_replay.walk_record) begin
        walk_way_ok = walk_way_ok && cached(u_fetch.u_replay.walk_line, u_fetch.walk_way);
      end
    end
    walk_way_ok = walk_way_ok || !rst_n;
  end

  assert property (@(posedge clk) walk_way_ok);
`endif

`ifdef FV_REPLAY_STATE
  // Strengthening invariant. A register waits for beats, waits for its
  // replay, is the pending walk or is the walk, one at a time.
  logic replay_state_ok;

  always_comb begin
    logic walk_valid;
    logic pending_valid;
    walk_valid = u_fetch.u_replay.walk_valid;
    pending_valid = u_fetch.u_replay.pending_valid;
    replay_state_ok = !(pending_valid && walk_valid
        && u_fetch.u_replay.pending_index == u_fetch.u_replay.walk_index);
    if (list_append) begin
      replay_state_ok = replay_state_ok && int'(u_fetch.append_index) < REGS
          && (u_fetch.append_alloc ? state_h[append_reg] == REG_ALLOCATED
          : (state_h[append_reg] != REG_FREE && state_h[append_reg] != REG_WALKING));
    end
    for (int m = 0; m < REGS; m++) begin
      logic is_walk;
      logic is_pending;
      is_walk = walk_valid && int'(u_fetch.u_replay.walk_index) == m;
      is_pending = pending_valid && int'(u_fetch.u_replay.pending_index) == m;
      if (u_fetch.u_mshr.due[m] || u_fetch.u_mshr.queued[m] || is_walk || is_pending) begin
        replay_state_ok = replay_state_ok && u_fetch.u_mshr.valid[m];
      end
      replay_state_ok = replay_state_ok
          && int'(u_fetch.u_mshr.due[m]) + int'(u_fetch.u_mshr.queued[m]) + int'(is_walk)
          + int'(is_pending) <= 1;
      if (u_fetch.u_mshr.valid[m] && u_fetch.u_mshr.walking[m]) begin
        replay_state_ok = replay_state_ok && is_walk && !u_fetch.u_replay.walk_first;
      end
    end
    replay_state_ok = replay_state_ok || !rst_n;
  end

  assert property (@(posedge clk) replay_state_ok);

  // Strengthening invariant. Only instance visits, their waiter entries and
  // instance registers carry the motion bit.
  logic shape_ok;

  function automatic logic shape_of(fetch_kind_e kind, logic motion);
    return !motion || kind == FETCH_INST;
  endfunction

  always_comb begin
    shape_ok = (!u_fetch.s1_valid || shape_of(u_fetch.s1.kind, u_fetch.s1.motion)) &&
        (!u_fetch.append_valid || shape_of(u_fetch.append_req.kind, u_fetch.append_req.motion)) &&
        (!u_fetch.s2_valid || shape_of(u_fetch.s2.kind, u_fetch.s2.motion)) &&
        (!u_fetch.s3_valid || shape_of(u_fetch.s3.kind, u_fetch.s3.motion));
    for (int s = 0; s < SLOTS; s++) begin
      shape_ok = shape_ok &&
          shape_of(u_fetch.u_replay.waiter[s].kind, u_fetch.u_replay.waiter[s].motion);
    end
    for (int m = 0; m < REGS; m++) begin
      if (u_fetch.u_mshr.valid[m]) begin
        shape_ok = shape_ok && (!u_fetch.u_mshr.motion[m] || u_fetch.u_mshr.record[m]);
      end
    end
    shape_ok = shape_ok || !rst_n;
  end

  assert property (@(posedge clk) shape_ok);

  // No two registers that still take waiters hold one line, record half or
  // motion record.
  logic one_register_ok;

  always_comb begin
    one_register_ok = 1'b1;
    for (int m = 0; m < REGS; m++) begin
      for (int n = m + 1; n < REGS; n++) begin
        if (u_fetch.u_mshr.valid[m] && !u_fetch.u_mshr.walking[m] && u_fetch.u_mshr.valid[n]
            && !u_fetch.u_mshr.walking[n] && u_fetch.u_mshr.lines[n] == u_fetch.u_mshr.lines[m]
            && u_fetch.u_mshr.record[n] == u_fetch.u_mshr.record[m]
            && u_fetch.u_mshr.motion[n] == u_fetch.u_mshr.motion[m]
            && (!u_fetch.u_mshr.record[m]
            || u_fetch.u_mshr.record_half[n] == u_fetch.u_mshr.record_half[m])) begin
          one_register_ok = 1'b0;
        end
      end
    end
    one_register_ok = one_register_ok || !rst_n;
  end

  assert property (@(posedge clk) one_register_ok);

  // Strengthening invariant. The walk and the pending walk carry the line of
  // their register, which takes waiters until its first delivery.
  logic walk_line_ok;

  always_comb begin
    logic [1:0] walk_reg;
    logic [1:0] pending_reg;
    walk_reg = u_fetch.u_replay.walk_index[1:0];
    pending_reg = u_fetch.u_replay.pending_index[1:0];
    walk_line_ok = 1'b1;
    if (u_fetch.u_replay.walk_valid) begin
      walk_line_ok = walk_line_ok && int'(u_fetch.u_replay.walk_index) < REGS
          && u_fetch.u_mshr.valid[walk_reg]
          && u_fetch.u_replay.walk_line == u_fetch.u_mshr.lines[walk_reg]
          && u_fetch.u_replay.walk_record == u_fetch.u_mshr.record[walk_reg]
          && u_fetch.u_replay.walk_error == u_fetch.u_mshr.error[walk_reg]
          && u_fetch.u_mshr.walking[walk_reg] == !u_fetch.u_replay.walk_first;
    end
    if (u_fetch.u_replay.pending_valid) begin
      walk_line_ok = walk_line_ok && int'(u_fetch.u_replay.pending_index) < REGS
          && u_fetch.u_mshr.valid[pending_reg] && !u_fetch.u_mshr.walking[pending_reg]
          && u_fetch.u_replay.pending_line == u_fetch.u_mshr.lines[pending_reg]
          && u_fetch.u_replay.pending_record == u_fetch.u_mshr.record[pending_reg]
          && u_fetch.u_replay.pending_error == u_fetch.u_mshr.error[pending_reg];
    end
    walk_line_ok = walk_line_ok || !rst_n;
  end

  assert property (@(posedge clk) walk_line_ok);

  // Strengthening invariant. The register table follows the burst shadow,
  // one cycle behind it for a beat held in the R stage, and the read
  // request queue holds the allocated registers.
  logic table_ok;

  always_comb begin
    logic [1:0] stage_code;
    int allocated;
    stage_code = u_fetch.u_mshr.r_stage_id[1:0];
    allocated = 0;
    table_ok = !u_fetch.u_mshr.r_stage_valid || (int'(u_fetch.u_mshr.r_stage_id) < REGS
        && (state_h[stage_code] == REG_FILLING
        || (state_h[stage_code] == REG_QUEUED && u_fetch.u_mshr.r_stage_last))
        && u_fetch.u_mshr.r_stage_last == (state_h[stage_code] == REG_QUEUED));
    for (int m = 0; m < REGS; m++) begin
      logic in_stage;
      logic is_walk;
      logic is_pending;
      logic [2:0] total;
      logic [2:0] counted;
      in_stage = u_fetch.u_mshr.r_stage_valid && int'(u_fetch.u_mshr.r_stage_id) == m;
      is_walk = u_fetch.u_replay.walk_valid && int'(u_fetch.u_replay.walk_index) == m;
      is_pending = u_fetch.u_replay.pending_valid && int'(u_fetch.u_replay.pending_index) == m;
      total = u_fetch.u_mshr.half_read[m] ? 3'(BEATS_PER_LINE / 2) : 3'(BEATS_PER_LINE);
      counted = 3'(u_fetch.u_mshr.beat[m])
          - (u_fetch.u_mshr.half_read[m] ? {1'b0, u_fetch.u_mshr.record_half[m], 1'b0} : 3'd0);
      allocated += int'(state_h[m] == REG_ALLOCATED);
      table_ok = table_ok && state_h[m] <= REG_WALKING && beats_h[m] <= total
          && (state_h[m] != REG_FREE || beats_h[m] == '0);
      table_ok = table_ok && u_fetch.u_mshr.valid[m] == (state_h[m] != REG_FREE)
          && u_fetch.u_mshr.due[m] == (state_h[m] == REG_ALLOCATED
          || state_h[m] == REG_FILLING || (state_h[m] == REG_QUEUED && in_stage))
          && u_fetch.u_mshr.queued[m] == (state_h[m] == REG_QUEUED && !in_stage)
          && (state_h[m] == REG_STARTED) == (is_pending || (is_walk && u_fetch.u_replay.walk_first))
          && (state_h[m] == REG_WALKING) == (is_walk && !u_fetch.u_replay.walk_first);
      if (state_h[m] == REG_ALLOCATED) begin
        table_ok = table_ok && counted == '0 && beats_h[m] == '0 && !u_fetch.u_mshr.error[m];
      end
      if (state_h[m] == REG_FILLING) begin
        table_ok = table_ok && counted + 3'(in_stage) + beats_h[m] == total && beats_h[m] != '0;
      end
      if (state_h[m] == REG_FILLING || state_h[m] == REG_QUEUED) begin
        table_ok = table_ok && error_h[m] == (u_fetch.u_mshr.error[m]
            || (in_stage && u_fetch.u_mshr.r_stage_error));
      end
      if (state_h[m] == REG_QUEUED || state_h[m] == REG_STARTED || state_h[m] == REG_WALKING) begin
        table_ok = table_ok && beats_h[m] == '0
            && (in_stage ? counted + 3'd1 == total : u_fetch.u_mshr.beat[m] == '0);
      end
      if (state_h[m] == REG_STARTED || state_h[m] == REG_WALKING) begin
        table_ok = table_ok && error_h[m] == u_fetch.u_mshr.error[m];
      end
    end
    table_ok = table_ok && allocated == int'(u_fetch.u_mshr.ar_count) + int'(u_fetch.ar_valid)
        && int'(u_fetch.free_count) == REGS - $countones(u_fetch.u_mshr.valid);
    if (ar_valid) begin
      table_ok = table_ok && int'(ar_id) < REGS && state_h[ar_code] == REG_ALLOCATED
          && ar_record == u_fetch.u_mshr.half_read[ar_code]
          && ar_half == u_fetch.u_mshr.record_half[ar_code];
    end
    begin
      int tail;
      tail = int'(u_fetch.u_mshr.ar_head) + int'(u_fetch.u_mshr.ar_count);
      if (tail >= REGS) tail -= REGS;
      table_ok = table_ok && int'(u_fetch.u_mshr.ar_tail) == tail;
    end
    for (int k = 0; k < REGS; k++) begin
      int position;
      logic [MSHR_W-1:0] queued_id;
      position = int'(u_fetch.u_mshr.ar_head) + k;
      if (position >= REGS) position -= REGS;
      queued_id = u_fetch.u_mshr.ar_queue[position];
      if (k < int'(u_fetch.u_mshr.ar_count)) begin
        table_ok = table_ok && int'(queued_id) < REGS && state_h[queued_id[1:0]] == REG_ALLOCATED
            && !(ar_valid && ar_id == queued_id);
        for (int j = 0; j < k; j++) begin
          int earlier;
          earlier = int'(u_fetch.u_mshr.ar_head) + j;
          if (earlier >= REGS) earlier -= REGS;
          table_ok = table_ok && u_fetch.u_mshr.ar_queue[earlier] != queued_id;
        end
      end
    end
    table_ok = table_ok || !rst_n;
  end

  assert property (@(posedge clk) table_ok);
`endif

`ifdef FV_BURSTS
  // A register is allocated only when free, so its ID is reused only after
  // the last beat of its burst, error or not. The read request leaves once.
  logic alloc_ok;
  logic ar_ok;

  assign alloc_ok = !rst_n || !alloc || (int'(u_fetch.free_index) < REGS
      && state_h[alloc_code] == REG_FREE);
  assign ar_ok = !rst_n || !ar_take || (int'(ar_id) < REGS && state_h[ar_code] == REG_ALLOCATED
      && beats_h[ar_code] == '0);
  assert property (@(posedge clk) alloc_ok);
  assert property (@(posedge clk) ar_ok);

  // The replay side drives the miss registers as the miss-register harness
  // assumes. A replay starts after the last beat, the first delivery marks
  // a started register, the release follows or comes with that mark, and
  // instance waiters join live registers only.
  logic start_ok;
  logic walk_ok;
  logic release_walk_ok;
  logic inst_ok;

  assign start_ok = !rst_n || !start || (u_fetch.start_valid && int'(u_fetch.start_index) < REGS
      && state_h[start_code] == REG_QUEUED && u_fetch.start_error == error_h[start_code]);
  assign walk_ok = !rst_n || !walk_mark || (int'(u_fetch.walk_mark_index) < REGS
      && state_h[walk_code] == REG_STARTED);
  assign release_walk_ok = !rst_n || !release_walk || (int'(u_fetch.release_index) < REGS
      && (state_h[release_code] == REG_WALKING || (walk_mark && walk_code == release_code))
      && beats_h[release_code] == '0);
  assign inst_ok = !rst_n || !inst_mark || (int'(u_fetch.append_index) < REGS
      && (state_h[inst_code] != REG_FREE || (alloc && alloc_code == inst_code))
      && !(release_walk && release_code == inst_code));
  assert property (@(posedge clk) start_ok);
  assert property (@(posedge clk) walk_ok);
  assert property (@(posedge clk) release_walk_ok);
  assert property (@(posedge clk) inst_ok);

  // The row read of the fill buffer names a register.
  logic fill_row_ok;

  assign fill_row_ok = !rst_n || u_fetch.fill_want == '0 || int'(u_fetch.fill_row) < REGS;
  assert property (@(posedge clk) fill_row_ok);

  // Every delivery of a register carries its burst's error flag.
  logic deliver_error_ok;

  assign deliver_error_ok = !rst_n || !deliver_take
      || u_fetch.deliver_error == error_h[u_fetch.u_replay.walk_index[1:0]];
  assert property (@(posedge clk) deliver_error_ok);
`endif

`ifdef FV_CREDITS
  // Each pipe holds at most its FIFO depth of lines, and the credit count
  // plus the lines in S3, in S4 and in the pipe is exactly that depth.
  logic credits_ok;

  always_comb begin
    credits_ok = 1'b1;
    for (int p = 0; p < PIPES; p++) begin
      logic [COUNT_W-1:0] held;
      held = COUNT_W'(u_fetch.s3_valid && !u_fetch.s3_error && int'(u_fetch.s3.kind) == p)
          + COUNT_W'(u_fetch.s4_valid && int'(u_fetch.s4_kind) == p);
      credits_ok = credits_ok && in_pipe_h[p] <= depth[p]
          && u_fetch.credits[p] <= 8'(depth[p])
          && u_fetch.credits[p] + 8'(held) + 8'(in_pipe_h[p]) == 8'(depth[p]);
    end
    credits_ok = credits_ok || !rst_n;
  end
  assert property (@(posedge clk) credits_ok);
`endif

`ifdef FV_COVER
  // REACHABILITY
  cover property (@(posedge clk) rst_n && u_fetch.s1_fire && !u_fetch.s1_to_s2
      && u_fetch.cam_hit && state_h[u_fetch.cam_index[1:0]] == REG_FILLING);
  cover property (@(posedge clk) rst_n && ending && err.status == ST_AXI_READ);
  logic buffer_handoff;  // an S4 line that came from a line buffer after its first delivery

  always_ff @(posedge clk) begin
    buffer_handoff <= u_fetch.handoff && u_fetch.s3_bypass && !u_fetch.s3_first;
  end

  cover property (@(posedge clk) rst_n && xform_valid && buffer_handoff);
  cover property (@(posedge clk) rst_n && xform_valid && xform_in.motion && buffer_handoff);
  cover property (@(posedge clk) rst_n && u_fetch.s1_fire && u_fetch.s1_hit && u_fetch.s1.motion);
  cover property (@(posedge clk) rst_n && in_pipe_h[0] == depth[0]);
  cover property (@(posedge clk) rst_n && in_pipe_h[1] == depth[1]);
  cover property (@(posedge clk) rst_n && in_pipe_h[2] == depth[2]);
  cover property (@(posedge clk) rst_n && u_fetch.overflow_take);
  cover property (@(posedge clk) rst_n && u_fetch.install_valid
      && u_fetch.u_tags.valid[u_fetch.s2.line[0]][u_fetch.victim_way]);
`endif

endmodule
