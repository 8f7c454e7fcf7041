// Proof harness of the stack manager with a memory model and a shadow of one marked entry.
module xrt_fv_stack
  import xrt_pkg::*;
#(
    parameter  int NUM_SLOTS   = 2,
    parameter  int DEPTH_LIMIT = 32,                // deepest stack the environment builds
    parameter  int WRITES      = 2,                 // spill writes the memory keeps open
    localparam int INDEX_W     = $clog2(NUM_SLOTS)
) (
    input logic                 clk,
    input logic                 op_go,
    input logic [          2:0] op_code,
    input logic [  INDEX_W-1:0] op_index,
    input logic [          2:0] push_code,
    input logic                 mark_go,
    input logic [          2:0] mark_code,
    input logic                 end_go,
    input logic [  INDEX_W-1:0] end_index,
    input logic [NUM_SLOTS-1:0] release_go,
    input logic                 wake_ready,
    input logic                 spill_ready,
    input logic                 b_go,
    input logic                 b_error,
    input logic                 ar_ready,
    input logic                 r_go,
    input logic                 r_error,
    input logic [         15:0] r_noise,      // read data of a block that memory does not hold
    input addr_t                window_base_in,
    input logic [     LINE_W:0] window_lines_in,
    input addr_t                spill_base_in
);

  localparam int RING = RING_ENTRIES;
  localparam int HALF = RING / 2;
  localparam int BLOCKS = DEPTH_LIMIT / HALF;
  localparam int BLOCK_INDEX_W = $clog2(BLOCKS);
  localparam int ENV_DEPTH_W = $clog2(DEPTH_LIMIT + 1);

  localparam xrt_cfg_t CFG = '{
      num_slots: NUM_SLOTS,
      num_mshr: 4,
      cache_sets: 4,
      cache_ways: 4,
      ring_depth: RING,
      stack_limit: 32 * HALF,
      express_depth: 4,
      starve_period: 16,
      epoch_rays: 4,
      errlog_depth: 8,
      box_fifo_depth: 32,
      tri_fifo_depth: 64,
      xform_fifo_depth: 48,

      bin_depth: 4
  };

  // The marked entry sets the top and bottom bits, every other pushed entry is
  // zero. The checks read those two bits, because every bit of an entry takes
  // the same path through the unit.
  localparam child_ref_t MARK = 32'h8000_0001;

  typedef enum logic [2:0] {
    OP_START,
    OP_PUSH,
    OP_POP,
    OP_ENTER,
    OP_LEAVE,
    OP_RETRY
  } op_kind_e;

  typedef enum logic [1:0] {
    POP_TOP,    // ring pop or its retry
    POP_ENTER,  // continuation at BLAS entry
    POP_LEAVE   // held continuation at BLAS exit, or its retry
  } pop_kind_e;

  // RESET

  logic rst_n;
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  assign rst_n = started;

  // WINDOW

  addr_t window_base;
  logic [LINE_W:0] window_lines;
  addr_t spill_base;

`ifdef FV_WINDOW
  // The window and spill base are free and keep the values of the first
  // cycle. The unit's bound registers have no reset and settle four cycles
  // later, before a ray can spill.
  addr_t window_base_h;
  logic [LINE_W:0] window_lines_h;
  addr_t spill_base_h;
  logic [ADDR_W+1:0] window_limit;

  assign window_base = started ? window_base_h : window_base_in;
  assign window_lines = started ? window_lines_h : window_lines_in;
  assign spill_base = started ? spill_base_h : spill_base_in;
  assign window_limit = (ADDR_W + 2)'(window_base) + (ADDR_W + 2)'({window_lines, 7'b0});

  always_ff @(posedge clk) begin
    window_base_h  <= window_base;
    window_lines_h <= window_lines;
    spill_base_h   <= spill_base;
  end

  // register alignment, at most 2^30 lines, and a limit that the limit
  // register can hold
  logic window_legal;
  assign window_legal = window_base[6:0] == '0 && spill_base[9:0] == '0
      && window_lines <= (LINE_W + 1)'(1 << LINE_W)
      && window_limit <= (ADDR_W + 2)'((1 << ADDR_W) - 128);
  assume property (@(posedge clk) window_legal);

  // A block lies in the window when its whole 32 bytes do, at spill base +
  // slot x 1024 + block x 32 without wrapping at 2^48.
  function automatic logic block_inside(slot_t slot, logic [BLOCK_W-1:0] block);
    logic [ADDR_W+1:0] address;
    address = (ADDR_W + 2)'(spill_base) + (ADDR_W + 2)'({slot, 10'b0})
        + (ADDR_W + 2)'({block, 5'b0});
    return address >= (ADDR_W + 2)'(window_base) && address + 32 <= window_limit;
  endfunction
`else
  assign window_base = '0;
  assign window_lines = {1'b1, LINE_W'(0)};
  assign spill_base = '0;
`endif

  // UNIT

  logic                         op_valid;
  stack_op_t                    op;
  logic                         rsp_valid;
  stack_rsp_t                   rsp;
  logic                         wake_valid;
  stack_wake_t                  wake;
  logic                         end_valid;
  stack_end_t                   end_info;
  logic                         hold;
  stack_fault_e [NUM_SLOTS-1:0] slot_fault;
  logic         [NUM_SLOTS-1:0] slot_axi_busy;
  logic                         fill_ar_valid;
  slot_t                        fill_ar_slot;
  logic         [  BLOCK_W-1:0] fill_ar_block;
  logic                         fill_r_valid;
  beat_data_t                   fill_r_data;
  logic                         spill_valid;
  slot_t                        spill_slot;
  logic         [  BLOCK_W-1:0] spill_block;
  beat_data_t                   spill_data;
  logic                         spill_b_valid;
  logic                         err_valid;
  err_event_t                   err;

  xrt_stack #(
      .CFG(CFG)
  ) u_stack (
      .clk          (clk),
      .rst_n        (rst_n),
      .window_base  (window_base),
      .window_lines (window_lines),
      .spill_base   (spill_base),
      .op_valid     (op_valid),
      .op           (op),
      .rsp_valid    (rsp_valid),
      .rsp          (rsp),
      .wake_valid   (wake_valid),
      .wake_ready   (wake_ready),
      .wake         (wake),
      .end_valid    (end_valid),
      .end_info     (end_info),
      .hold         (hold),
      .slot_fault   (slot_fault),
      .slot_axi_busy(slot_axi_busy),
      .fill_ar_valid(fill_ar_valid),
      .fill_ar_ready(ar_ready),
      .fill_ar_slot (fill_ar_slot),
      .fill_ar_block(fill_ar_block),
      .fill_r_valid (fill_r_valid),
      .fill_r_data  (fill_r_data),
      .fill_r_error (r_error),
      .spill_valid  (spill_valid),
      .spill_ready  (spill_ready),
      .spill_slot   (spill_slot),
      .spill_block  (spill_block),
      .spill_data   (spill_data),
      .spill_b_valid(spill_b_valid),
      .spill_b_error(b_error),
      .err_valid    (err_valid),
      .err          (err)
  );

  // RAY SHADOW

  logic [NUM_SLOTS-1:0] live_h;
  logic [NUM_SLOTS-1:0] released_h;  // ended, no AXI traffic left, may start again
  logic [NUM_SLOTS-1:0] busy_h;  // pop response due
  logic [NUM_SLOTS-1:0] parked_h;  // pop parked, wake due
  logic [NUM_SLOTS-1:0] woken_h;  // wake taken, retry or end due
  logic [NUM_SLOTS-1:0] blas_h;
  logic [NUM_SLOTS-1:0] cont_held_h;  // the unit holds the continuation
  logic [NUM_SLOTS-1:0] expect_h;  // the pending pop returns the marked entry
  logic [NUM_SLOTS-1:0] retry_h;  // the pending pop is a retry
  pop_kind_e [NUM_SLOTS-1:0] pop_kind_h;
  logic [NUM_SLOTS-1:0][ENV_DEPTH_W-1:0] depth_h;
  logic [NUM_SLOTS-1:0][ENV_DEPTH_W-1:0] tlas_depth_h;
  logic [NUM_SLOTS-1:0][ENV_DEPTH_W-1:0] base_h;

  // marked entry
  logic mark_used_h;
  logic track_h;
  logic [INDEX_W-1:0] track_slot_h;
  logic [ENV_DEPTH_W-1:0] track_position_h;
  logic track_cont_h;  // the marked entry is the held continuation

  // traversal control timing
  logic last_valid_h;
  logic [INDEX_W-1:0] last_slot_h;
  logic [1:0] hold_h;
  stack_fault_e [1:0][NUM_SLOTS-1:0] fault_h;
  logic [1:0] pop_due_h;
  logic [1:0][INDEX_W-1:0] pop_slot_h;

  // OPERATION

  op_kind_e kind;
  logic [INDEX_W-1:0] s;
  logic [ENV_DEPTH_W-1:0] depth_now;
  logic [ENV_DEPTH_W-1:0] tlas_top;
  logic [ENV_DEPTH_W-1:0] base_next;
  logic mark_now;
  logic op_pop;

  assign kind = op_kind_e'(op_code);
  assign s = op_index;
  assign depth_now = depth_h[s];
  assign tlas_top = (depth_now != '0) ? depth_now - 1'b1 : '0;
  assign base_next = ENV_DEPTH_W'((32'(tlas_top) + HALF - 1) / HALF * HALF);
  assign mark_now = op_valid && kind == OP_PUSH && mark_go && !mark_used_h && mark_code < push_code;

  always_comb begin
    op_pop = 1'b0;
    unique case (kind)
      OP_POP, OP_RETRY: op_pop = 1'b1;
      OP_ENTER: op_pop = depth_now != '0;
      OP_LEAVE: op_pop = cont_held_h[s];
      default: op_pop = 1'b0;
    endcase
  end

  assign op_valid = op_go;

  always_comb begin
    op = '0;
    op.slot = slot_t'(s);
    op.depth = DEPTH_W'(depth_now);
    op.start = kind == OP_START;
    op.enter = kind == OP_ENTER;
    op.leave = kind == OP_LEAVE;
    op.retry = kind == OP_RETRY;
    op.pop = op_pop;
    if (kind == OP_START) begin
      op.depth = '0;
    end
    if (kind == OP_PUSH) begin
      op.push_count = push_code;
      for (int k = 0; k < PUSH_MAX; k++) begin
        if (3'(k) < push_code) begin
          op.push_mask[4'(depth_now+ENV_DEPTH_W'(k))] = 1'b1;
          op.push_ring[4'(depth_now+ENV_DEPTH_W'(k))] = (mark_now && mark_code == 3'(k)) ? MARK : '0;
        end
      end
    end
  end

  assign end_valid = end_go;
  assign end_info  = '{slot: slot_t'(end_index), tag: '0, fault_taken: 1'b0};

  // ENVIRONMENT

  // Traversal control grants a step two cycles before its operation, and the
  // grant waits for hold low and reads the slot's fault. A faulted ray ends at
  // its step. Pushes and pops come as separate operations, one step of a ray
  // at a time, and a pop waits for its response and, when parked, its wake.
  logic op_common_ok;
  logic op_kind_ok;
  logic end_ok;

  assign op_common_ok = !hold_h[1] && !(last_valid_h && last_slot_h == s)
      && !busy_h[s] && !parked_h[s] && (int'(s) < NUM_SLOTS);

  always_comb begin
    op_kind_ok = 1'b0;
    unique case (kind)
      OP_START: op_kind_ok = !live_h[s] && released_h[s];
      OP_PUSH:
      op_kind_ok = !woken_h[s] && push_code != '0 && 32'(depth_now) + 32'(push_code) <= DEPTH_LIMIT;
      OP_POP: op_kind_ok = !woken_h[s] && depth_now > (blas_h[s] ? base_h[s] : '0);
      OP_ENTER: op_kind_ok = !woken_h[s] && !blas_h[s];
      OP_LEAVE: op_kind_ok = !woken_h[s] && blas_h[s] && depth_now == base_h[s];
      OP_RETRY: op_kind_ok = woken_h[s];
      default: op_kind_ok = 1'b0;
    endcase
    if (kind != OP_START) begin
      op_kind_ok = op_kind_ok && live_h[s] && fault_h[1][s] == FAULT_NONE;
    end
`ifdef FV_TLAS_ONLY
    op_kind_ok = op_kind_ok && kind != OP_ENTER && kind != OP_LEAVE;
`endif
  end

  assign end_ok = !end_go || (int'(end_index) < NUM_SLOTS && live_h[end_index]
      && !busy_h[end_index] && !parked_h[end_index] && !(op_go && s == end_index));

  assume property (@(posedge clk) !op_go || (op_common_ok && op_kind_ok));
  assume property (@(posedge clk) end_ok);

  // The memory accepts a spill write only while it has room to track it.
  logic [$clog2(WRITES+1)-1:0] write_count_h;

  assume property (@(posedge clk) !spill_ready || 32'(write_count_h) < WRITES);

  // A quiet environment has one ray on slot 0, no AXI errors and no stalls.
  // Its traces are traces of the full environment too.
`ifdef FV_QUIET
  assume property (@(posedge clk) !op_go || s == '0);
  assume property (@(posedge clk) !end_go || end_index == '0);
  assume property (@(posedge clk) !b_error && !r_error);
  assume property (@(posedge clk) ar_ready && wake_ready && (spill_ready || write_count_h != '0));
`endif

  // SHADOW UPDATE

  logic rsp_expect;
  logic [INDEX_W-1:0] rsp_index;
  logic [INDEX_W-1:0] wake_index;
  logic wake_take;

  assign rsp_index  = rsp.slot[INDEX_W-1:0];
  assign wake_index = wake.slot[INDEX_W-1:0];
  assign wake_take  = wake_valid && wake_ready;
  assign rsp_expect = expect_h[rsp_index];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      live_h <= '0;
      released_h <= '1;
      busy_h <= '0;
      parked_h <= '0;
      woken_h <= '0;
      blas_h <= '0;
      cont_held_h <= '0;
      expect_h <= '0;
      retry_h <= '0;
      pop_kind_h <= '0;
      depth_h <= '0;
      tlas_depth_h <= '0;
      base_h <= '0;
      mark_used_h <= 1'b0;
      track_h <= 1'b0;
      track_slot_h <= '0;
      track_position_h <= '0;
      track_cont_h <= 1'b0;
      last_valid_h <= 1'b0;
      last_slot_h <= '0;
      hold_h <= '0;
      fault_h <= '0;
      pop_due_h <= '0;
      pop_slot_h <= '0;
    end else begin
      last_valid_h <= op_valid;
      last_slot_h <= s;
      hold_h <= {hold_h[0], hold};
      fault_h <= {fault_h[0], slot_fault};
      pop_due_h <= {pop_due_h[0], op_valid && op_pop};
      pop_slot_h <= {pop_slot_h[0], s};

      // responses
      if (rsp_valid) begin
        busy_h[rsp_index] <= 1'b0;
        if (rsp.popped && rsp_expect) begin
          track_h <= 1'b0;
        end
        if (rsp.parked) begin
          if (pop_kind_h[rsp_index] == POP_ENTER) begin
            cont_held_h[rsp_index] <= 1'b1;
            if (rsp_expect) begin
              track_cont_h <= 1'b1;
            end
          end else begin
            parked_h[rsp_index] <= 1'b1;
          end
        end
      end

      if (wake_take) begin
        parked_h[wake_index] <= 1'b0;
        woken_h[wake_index]  <= 1'b1;
      end

      // An ending and an operation of another ray can meet, so the ending
      // comes first for the marked entry.
      if (end_valid) begin
        live_h[end_index]  <= 1'b0;
        woken_h[end_index] <= 1'b0;
        if (track_slot_h == end_index) begin
          track_h <= 1'b0;
        end
      end

      // operations
      if (op_valid) begin
        unique case (kind)
          OP_START: begin
            live_h[s] <= 1'b1;
            released_h[s] <= 1'b0;
            depth_h[s] <= '0;
            blas_h[s] <= 1'b0;
            cont_held_h[s] <= 1'b0;
          end
          OP_PUSH: begin
            depth_h[s] <= depth_now + ENV_DEPTH_W'(push_code);
            if (mark_now) begin
              mark_used_h <= 1'b1;
              track_h <= 1'b1;
              track_slot_h <= s;
              track_position_h <= depth_now + ENV_DEPTH_W'(mark_code);
              track_cont_h <= 1'b0;
            end
          end
          OP_POP: begin
            depth_h[s] <= depth_now - 1'b1;
            expect_h[s] <= track_h && track_slot_h == s && !track_cont_h
                && track_position_h == depth_now - 1'b1;
            pop_kind_h[s] <= POP_TOP;
          end
          OP_ENTER: begin
            expect_h[s] <= op_pop && track_h && track_slot_h == s && !track_cont_h
                && track_position_h == tlas_top;
            pop_kind_h[s] <= POP_ENTER;
            blas_h[s] <= 1'b1;
            tlas_depth_h[s] <= tlas_top;
            base_h[s] <= base_next;
            depth_h[s] <= base_next;
          end
          OP_LEAVE: begin
            expect_h[s] <= track_h && track_slot_h == s && track_cont_h;
            pop_kind_h[s] <= POP_LEAVE;
            blas_h[s] <= 1'b0;
            cont_held_h[s] <= 1'b0;
            depth_h[s] <= tlas_depth_h[s];
          end
          OP_RETRY: begin
            woken_h[s] <= 1'b0;
          end
          default: begin
          end
        endcase
        if (op_pop) begin
          busy_h[s]  <= 1'b1;
          retry_h[s] <= kind == OP_RETRY;
        end
      end

      // A ray started in this cycle is not live yet, so it is kept from
      // being released again.
      for (int i = 0; i < NUM_SLOTS; i++) begin
        if (!live_h[i] && release_go[i] && !slot_axi_busy[i]
            && !(op_valid && kind == OP_START && int'(s) == i)) begin
          released_h[i] <= 1'b1;
        end
      end
    end
  end

  // MEMORY MODEL

  // A write's data is in memory from its acceptance. A read of a block with
  // an unanswered write, a failed write or no write at all, or of a block
  // written while the read is open, returns any data, as does a read error.
  typedef struct packed {
    logic [INDEX_W-1:0] slot;
    logic [BLOCK_INDEX_W-1:0] block;
  } write_rec_t;

  typedef logic [HALF-1:0][1:0] block_bits_t;  // bits 31 and 0 of each entry

  typedef struct packed {
    logic [INDEX_W-1:0] slot;
    logic [BLOCK_INDEX_W-1:0] block;
    logic unknown;
    block_bits_t data;
  } read_rec_t;

  block_bits_t [NUM_SLOTS-1:0][BLOCKS-1:0] memory_h;
  logic [NUM_SLOTS-1:0][BLOCKS-1:0] unknown_h;
  logic [NUM_SLOTS-1:0][BLOCKS-1:0][1:0] open_h;  // unanswered writes of the block
  write_rec_t [WRITES-1:0] writes_h;
  read_rec_t [NUM_SLOTS-1:0] reads_h;
  logic [$clog2(NUM_SLOTS+1)-1:0] read_count_h;

  logic spill_take;
  logic ar_take;
  logic [INDEX_W-1:0] spill_index;
  logic [BLOCK_INDEX_W-1:0] spill_block_index;
  logic [INDEX_W-1:0] ar_index;
  logic [BLOCK_INDEX_W-1:0] ar_block_index;
  block_bits_t spill_bits;
  write_rec_t write_head;
  read_rec_t read_head;
  read_rec_t read_new;

  assign spill_take = spill_valid && spill_ready;
  assign ar_take = fill_ar_valid && ar_ready;
  assign spill_index = spill_slot[INDEX_W-1:0];
  assign spill_block_index = spill_block[BLOCK_INDEX_W-1:0];
  assign ar_index = fill_ar_slot[INDEX_W-1:0];
  assign ar_block_index = fill_ar_block[BLOCK_INDEX_W-1:0];
  assign spill_b_valid = b_go && write_count_h != '0;
  assign fill_r_valid = r_go && read_count_h != '0;
  assign write_head = writes_h[0];
  assign read_head = reads_h[0];

  always_comb begin
    for (int i = 0; i < HALF; i++) begin
      spill_bits[i] = {spill_data[32*i+31], spill_data[32*i]};
    end
    read_new.slot = ar_index;
    read_new.block = ar_block_index;
    read_new.unknown = unknown_h[ar_index][ar_block_index]
        || open_h[ar_index][ar_block_index] != '0
        || (spill_take && spill_index == ar_index && spill_block_index == ar_block_index);
    read_new.data = memory_h[ar_index][ar_block_index];
  end

  always_comb begin
    fill_r_data = '0;
    for (int i = 0; i < HALF; i++) begin
      if (read_head.unknown || r_error) begin
        {fill_r_data[32*i+31], fill_r_data[32*i]} = r_noise[2*i+:2];
      end else begin
        {fill_r_data[32*i+31], fill_r_data[32*i]} = read_head.data[i];
      end
    end
  end

  write_rec_t [WRITES-1:0] writes_next;
  read_rec_t [NUM_SLOTS-1:0] reads_next;

  always_comb begin
    writes_next = writes_h;
    if (spill_b_valid) begin
      for (int w = 0; w < WRITES - 1; w++) begin
        writes_next[w] = writes_h[w+1];
      end
    end
    if (spill_take) begin
      writes_next[write_count_h-(spill_b_valid?1 : 0)] = '{spill_index, spill_block_index};
    end

    reads_next = reads_h;
    if (spill_take) begin
      for (int r = 0; r < NUM_SLOTS; r++) begin
        if (reads_h[r].slot == spill_index && reads_h[r].block == spill_block_index) begin
          reads_next[r].unknown = 1'b1;
        end
      end
    end
    if (fill_r_valid) begin
      for (int r = 0; r < NUM_SLOTS - 1; r++) begin
        reads_next[r] = reads_next[r+1];
      end
    end
    if (ar_take) begin
      reads_next[read_count_h-(fill_r_valid?1 : 0)] = read_new;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      memory_h <= '0;
      unknown_h <= '1;
      open_h <= '0;
      writes_h <= '0;
      write_count_h <= '0;
      reads_h <= '0;
      read_count_h <= '0;
    end else begin
      if (spill_b_valid) begin
        open_h[write_head.slot][write_head.block] <= open_h[write_head.slot][write_head.block]
            - 2'd1;
      end
      if (spill_take) begin
        memory_h[spill_index][spill_block_index] <= spill_bits;
        unknown_h[spill_index][spill_block_index] <= 1'b0;
        open_h[spill_index][spill_block_index] <= open_h[spill_index][spill_block_index] + 2'd1
            - 2'(spill_b_valid && write_head == write_rec_t
'{spill_index, spill_block_index}
        );
      end
      if (spill_b_valid && b_error) begin
        unknown_h[write_head.slot][write_head.block] <= 1'b1;
      end
      writes_h <= writes_next;
      write_count_h <= write_count_h + (spill_take ? 1'b1 : 1'b0) - (spill_b_valid ? 1'b1 : 1'b0);
      reads_h <= reads_next;
      read_count_h <= read_count_h + (ar_take ? 1'b1 : 1'b0) - (fill_r_valid ? 1'b1 : 1'b0);
    end
  end

  // PROPERTIES

`ifndef FV_COVER
  // Spills and fills name a block below the deepest stack, so the memory
  // model's block index is exact.
  logic block_ok;
  assign block_ok = !rst_n || ((!spill_valid || (int'(spill_slot) < NUM_SLOTS
      && int'(spill_block) < BLOCKS)) && (!fill_ar_valid || (int'(fill_ar_slot) < NUM_SLOTS
      && int'(fill_ar_block) < BLOCKS)));
  assert property (@(posedge clk) block_ok);
`endif

`ifdef FV_ORDER
  // A fill reads a block only once every accepted write of that block has its
  // response, the last one without error.
  logic fill_ok;
  assign fill_ok = !rst_n || !ar_take || (open_h[ar_index][ar_block_index] == '0
      && !unknown_h[ar_index][ar_block_index]);
  assert property (@(posedge clk) fill_ok);

  // One fill per slot in flight
  logic one_fill_ok;
  always_comb begin
    one_fill_ok = 1'b1;
    for (int r = 0; r < NUM_SLOTS; r++) begin
      if (r < int'(read_count_h) && reads_h[r].slot == ar_index) begin
        one_fill_ok = 1'b0;
      end
    end
    one_fill_ok = one_fill_ok || !rst_n || !ar_take;
  end
  assert property (@(posedge clk) one_fill_ok);
`endif

`ifdef FV_ENTRIES
  // Every pop is answered two cycles later, once, and a retry never parks.
  logic rsp_ok;
  assign rsp_ok = !rst_n || (rsp_valid == pop_due_h[1] && (!rsp_valid
      || (rsp_index == pop_slot_h[1] && int'(rsp.slot) < NUM_SLOTS
      && rsp.popped != rsp.parked && !(retry_h[rsp_index] && rsp.parked))));
  assert property (@(posedge clk) rsp_ok);

  // A popped entry is the marked one exactly when the shadow says so.
  logic entry_ok;
  assign entry_ok = !rst_n || !rsp_valid || !rsp.popped
      || ({rsp.entry[31], rsp.entry[0]} == {2{rsp_expect}});
  assert property (@(posedge clk) entry_ok);

  // A wake goes to a parked ray and names its kind of pop
  logic wake_ok;
  assign wake_ok = !rst_n || !wake_valid || (int'(wake.slot) < NUM_SLOTS
      && parked_h[wake_index] && wake.leave == (pop_kind_h[wake_index] == POP_LEAVE));
  assert property (@(posedge clk) wake_ok);
`endif

`ifdef FV_WINDOW
  // WINDOW SHADOW

  // Block b is first written when a TLAS push takes the stack past
  // HALF x (b + 2) entries, at the first push of a BLAS whose stack starts at
  // HALF x (b + 2), or when a BLAS push takes the stack past HALF x (b + 1)
  // while block b holds BLAS entries. A BLAS entry writes nothing. Only the
  // first of these events counts for each block of a ray, and the shadow
  // needs no signal of the unit to know which spills a ray makes.
  logic [BLOCKS-1:0] first_write;
  logic first_outside;
  logic [1:0] first_outside_count;
  logic [NUM_SLOTS-1:0][BLOCKS-1:0] block_written_h;
  logic [NUM_SLOTS-1:0] outside_h;  // the ray wrote a block outside the window
  logic [NUM_SLOTS-1:0] late_out_h;  // the same, from two cycles after the step
  logic [NUM_SLOTS-1:0] error_seen_h;  // an error response of the ray arrived
  logic [NUM_SLOTS-1:0] window_rise;
  logic first_outside_h;
  logic [INDEX_W-1:0] first_slot_h;

  always_comb begin
    first_write = '0;
    first_outside = 1'b0;
    first_outside_count = '0;
    for (int b = 0; b < BLOCKS; b++) begin
      if (kind == OP_PUSH && !blas_h[s]) begin
        first_write[b] = 32'(depth_now) <= HALF * (b + 2)
            && 32'(depth_now) + 32'(push_code) > HALF * (b + 2);
      end else if (kind == OP_PUSH) begin
        first_write[b] = (32'(base_h[s]) == HALF * (b + 2) && depth_now == base_h[s])
            || (HALF * b >= 32'(base_h[s]) && 32'(depth_now) <= HALF * (b + 1)
            && 32'(depth_now) + 32'(push_code) > HALF * (b + 1));
      end
      first_write[b] = first_write[b] && op_valid && !block_written_h[s][b];
      if (first_write[b] && !block_inside(slot_t'(s), BLOCK_W'(b))) begin
        first_outside = 1'b1;
        first_outside_count = first_outside_count + 2'd1;
      end
    end
  end

  always_comb begin
    for (int i = 0; i < NUM_SLOTS; i++) begin
      window_rise[i] = slot_fault[i] == FAULT_WINDOW && fault_h[0][i] != FAULT_WINDOW;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      block_written_h <= '0;
      outside_h <= '0;
      late_out_h <= '0;
      first_outside_h <= 1'b0;
      first_slot_h <= '0;
      error_seen_h <= '0;
    end else begin
      first_outside_h <= first_outside;
      first_slot_h <= s;
      if (first_outside_h) begin
        late_out_h[first_slot_h] <= 1'b1;
      end
      block_written_h[s] <= block_written_h[s] | first_write;
      if (first_outside) begin
        outside_h[s] <= 1'b1;
      end
      if (spill_b_valid && b_error) begin
        error_seen_h[write_head.slot] <= 1'b1;
      end
      if (fill_r_valid && r_error) begin
        error_seen_h[read_head.slot] <= 1'b1;
      end
      if (op_valid && kind == OP_START) begin
        block_written_h[s] <= '0;
        outside_h[s] <= 1'b0;
        late_out_h[s] <= 1'b0;
        error_seen_h[s] <= 1'b0;
      end
    end
  end
`endif

`ifdef FV_WINDOW_CHECK
  // Every spill write and fill read lies in the window.
  logic address_ok;
  assign address_ok = !rst_n || ((!spill_valid || block_inside(spill_slot, spill_block))
      && (!fill_ar_valid || block_inside(fill_ar_slot, fill_ar_block)));
  assert property (@(posedge clk) address_ok);

  // A WINDOW fault follows a spill outside the window.
  logic window_cause_ok;
  assign window_cause_ok = !rst_n || (window_rise & ~outside_h) == '0;
  assert property (@(posedge clk) window_cause_ok);

  // Once a live ray with a spill outside the window has no AXI traffic left,
  // it has the WINDOW fault, or another fault after an error response. The
  // spill counts as traffic from the second cycle after its step.
  logic window_fault_ok;

  always_comb begin
    window_fault_ok = 1'b1;
    for (int i = 0; i < NUM_SLOTS; i++) begin
      if (live_h[i] && late_out_h[i] && !slot_axi_busy[i] && slot_fault[i] != FAULT_WINDOW
          && !(slot_fault[i] != FAULT_NONE && error_seen_h[i])) begin
        window_fault_ok = 1'b0;
      end
    end
    window_fault_ok = window_fault_ok || !rst_n;
  end
  assert property (@(posedge clk) window_fault_ok);

  // A WINDOW log entry names its slot and the address bits 31:0 of one of
  // the slot's blocks outside the window.
  logic [31:0] log_offset;
  logic window_log_ok;
  assign log_offset = err.info - spill_base[31:0];
  assign window_log_ok = !rst_n || !err_valid || err.code != ST_WINDOW
      || (int'(err.slot) < NUM_SLOTS && log_offset[31:18] == '0
      && log_offset[17:10] == err.slot && log_offset[4:0] == '0
      && !block_inside(err.slot, log_offset[9:5]));
  assert property (@(posedge clk) window_log_ok);
`endif

`ifdef FV_WINDOW_ENTRY
  // A ray has AXI traffic only once it has written a block, so a BLAS entry
  // writes nothing, and neither does a BLAS that never pushes.
  logic quiet_ok;
  always_comb begin
    quiet_ok = 1'b1;
    for (int i = 0; i < NUM_SLOTS; i++) begin
      if (live_h[i] && block_written_h[i] == '0 && slot_axi_busy[i]) begin
        quiet_ok = 1'b0;
      end
    end
    quiet_ok = quiet_ok || !rst_n;
  end
  assert property (@(posedge clk) quiet_ok);
`endif

`ifdef FV_WINDOW_LOG
  // Every spill block outside the window gives exactly one ending or one log
  // entry. Endings never take the fault here, so each block outside the
  // window that a ray first writes owes one WINDOW entry of its slot. No
  // entry may come without a debt, and a debt must be paid within LOG_WAIT
  // cycles once the ray has ended and its slot has no AXI traffic left. This
  // holds whether the ray ends before the spill is checked, in the same
  // cycle or later, and whether it already has the fault of an earlier block.
  localparam int LOG_WAIT = 8;

  logic [NUM_SLOTS-1:0][2:0] log_owed_h;
  logic [NUM_SLOTS-1:0][3:0] log_wait_h;
  logic [NUM_SLOTS-1:0] log_paid;
  logic log_ok;
  logic log_extra_ok;

  always_comb begin
    for (int i = 0; i < NUM_SLOTS; i++) begin
      log_paid[i] = err_valid && err.code == ST_WINDOW && int'(err.slot) == i;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      log_owed_h <= '0;
      log_wait_h <= '0;
    end else begin
      for (int i = 0; i < NUM_SLOTS; i++) begin
        log_owed_h[i] <= log_owed_h[i] - 3'(log_paid[i])
            + ((int'(s) == i) ? 3'(first_outside_count) : 3'd0);
        if (log_paid[i]) begin
          log_wait_h[i] <= '0;
        end else if (log_owed_h[i] != '0 && !live_h[i] && !slot_axi_busy[i]) begin
          log_wait_h[i] <= log_wait_h[i] + 1'b1;
        end
      end
    end
  end

  always_comb begin
    log_ok = 1'b1;
    log_extra_ok = 1'b1;
    for (int i = 0; i < NUM_SLOTS; i++) begin
      if (32'(log_wait_h[i]) >= LOG_WAIT) begin
        log_ok = 1'b0;
      end
      if (log_paid[i] && log_owed_h[i] == '0) begin
        log_extra_ok = 1'b0;
      end
    end
    log_ok = log_ok || !rst_n;
    log_extra_ok = log_extra_ok || !rst_n;
  end
  assert property (@(posedge clk) log_ok);
  assert property (@(posedge clk) log_extra_ok);

  // The WINDOW fault of a push's spill is visible three cycles after the
  // push, so a grant from then on ends the ray. Its operation would come two
  // cycles after the grant, which makes four cycles the latest that the ray
  // may still send one.
  logic [NUM_SLOTS-1:0][2:0] outside_age_h;
  logic step_ok;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outside_age_h <= '0;
    end else begin
      for (int i = 0; i < NUM_SLOTS; i++) begin
        if (!outside_h[i] || (op_valid && kind == OP_START && int'(s) == i)) begin
          outside_age_h[i] <= '0;
        end else if (outside_age_h[i] != '1) begin
          outside_age_h[i] <= outside_age_h[i] + 1'b1;
        end
      end
    end
  end

  assign step_ok = !rst_n || !op_valid || kind == OP_START || !outside_h[s]
      || outside_age_h[s] < 3'd4;
  assert property (@(posedge clk) step_ok);
`endif

`ifdef FV_COVER
`ifdef FV_WINDOW
  // WINDOW REACHABILITY
  logic [NUM_SLOTS-1:0] written_h;  // a spill write of the ray was taken

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      written_h <= '0;
    end else if (spill_take) begin
      written_h[spill_index] <= 1'b1;
    end
  end

  cover property (@(posedge clk) rst_n && first_outside);
  cover property (@(posedge clk) rst_n && window_rise != '0);
  cover property (@(posedge clk) rst_n && live_h[0] && late_out_h[0] && !slot_axi_busy[0]);
  cover property (@(posedge clk) rst_n && first_outside && blas_h[s] && depth_now == base_h[s]
      && base_h[s] != '0);
  cover property (@(posedge clk) rst_n && err_valid && err.code == ST_WINDOW);
`ifndef FV_QUIET
  cover property (@(posedge clk) rst_n && window_rise[1] && written_h[0]);
`endif
`else
  // REACHABILITY
  logic mark_spilled_h;
  logic mark_answered_h;
  logic mark_in_spill;
  logic mark_in_fill;

  assign mark_in_spill = spill_take && (spill_bits != '0);
  assign mark_in_fill  = fill_r_valid && !read_head.unknown && !r_error && (read_head.data != '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mark_spilled_h  <= 1'b0;
      mark_answered_h <= 1'b0;
    end else begin
      if (mark_in_spill) begin
        mark_spilled_h <= 1'b1;
      end
      if (spill_b_valid && !b_error && mark_spilled_h) begin
        mark_answered_h <= 1'b1;
      end
    end
  end

  // With halves of eight, a pop of a filled entry, a wake after a fill and a
  // BLAS entry with the continuation off chip lie past the bound, and a
  // cover task that reaches them does not finish, so they are left out.
  cover property (@(posedge clk) rst_n && ar_take);
  cover property (@(posedge clk) rst_n && mark_in_spill);
  cover property (@(posedge clk) rst_n && mark_in_fill && mark_answered_h);
`endif
`endif

endmodule
