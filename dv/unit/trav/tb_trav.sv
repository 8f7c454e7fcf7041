// Directed cases for traversal control with the stack manager behind it.
module tb_trav;
  import xrt_fp_pkg::*;
  import xrt_pkg::*;

  localparam xrt_cfg_t CFG = XRT_CFG_DEFAULT;
  localparam int SLOTS = CFG.num_slots;
  localparam int TIMEOUT = 64;

  localparam fp32_t F_0_5 = 32'h3F00_0000;
  localparam fp32_t F_1 = 32'h3F80_0000;
  localparam fp32_t F_1_5 = 32'h3FC0_0000;
  localparam fp32_t F_2 = 32'h4000_0000;
  localparam fp32_t F_3 = 32'h4040_0000;
  localparam fp32_t F_4 = 32'h4080_0000;
  localparam fp32_t F_5 = 32'h40A0_0000;
  localparam fp32_t F_7 = 32'h40E0_0000;
  localparam fp32_t F_10 = 32'h4120_0000;
  localparam fp32_t F_20 = 32'h41A0_0000;

  logic clk;
  logic rst_n;
  logic [VISIT_W-1:0] visit_limit;
  logic new_valid;
  logic new_ready;
  new_ray_t new_ray;
  logic box_valid;
  box_out_t box_out;
  logic box_credit;
  logic tri_valid;
  tri_out_t tri_out;
  logic tri_credit;
  logic xform_valid;
  xform_out_t xform_out;
  logic xform_credit;
  logic ferr_valid;
  logic ferr_ready;
  fetch_err_t ferr;
  logic cmd_valid;
  logic cmd_ready;
  resume_cmd_t cmd;
  logic push_valid;
  sched_push_t push;
  logic new_ray_valid;
  logic stack_op_valid;
  stack_op_t stack_op;
  logic stack_rsp_valid;
  stack_rsp_t stack_rsp;
  logic hit_wr_valid;
  slot_t hit_wr_slot;
  hit_rec_t hit_wr;
  logic done_valid;
  done_t done;
  logic err_valid;
  err_event_t err;
  logic [SLOTS-1:0] slot_axi_busy;
  logic stack_err_valid;
  err_event_t stack_err;
  logic wake_valid;
  logic wake_ready;
  stack_wake_t wake;
  logic stack_hold;
  logic stack_hold_mem;
  logic hold_force;  // the test holds traversal control as the stack would
  stack_fault_e [SLOTS-1:0] slot_fault;
  logic stack_end_valid;
  stack_end_t stack_end;
  logic fill_ar_valid;
  logic fill_ar_ready;
  slot_t fill_ar_slot;
  logic [BLOCK_W-1:0] fill_ar_block;
  logic fill_r_valid;
  beat_data_t fill_r_data;
  logic fill_r_error;
  logic spill_valid;
  logic spill_ready;
  slot_t spill_slot;
  logic [BLOCK_W-1:0] spill_block;
  beat_data_t spill_data;
  logic spill_b_valid;
  logic spill_b_error;

  xrt_trav #(
      .CFG(CFG)
  ) dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .visit_limit    (visit_limit),
      .new_valid      (new_valid),
      .new_ready      (new_ready),
      .new_ray        (new_ray),
      .box_valid      (box_valid),
      .box_out        (box_out),
      .box_credit     (box_credit),
      .tri_valid      (tri_valid),
      .tri_out        (tri_out),
      .tri_credit     (tri_credit),
      .xform_valid    (xform_valid),
      .xform_out      (xform_out),
      .xform_credit   (xform_credit),
      .ferr_valid     (ferr_valid),
      .ferr_ready     (ferr_ready),
      .ferr           (ferr),
      .cmd_valid      (cmd_valid),
      .cmd_ready      (cmd_ready),
      .cmd            (cmd),
      .push_valid     (push_valid),
      .push           (push),
      .new_ray_valid  (new_ray_valid),
      .stack_op_valid (stack_op_valid),
      .stack_op       (stack_op),
      .stack_rsp_valid(stack_rsp_valid),
      .stack_rsp      (stack_rsp),
      .wake_valid     (wake_valid),
      .wake_ready     (wake_ready),
      .wake           (wake),
      .stack_hold     (stack_hold),
      .slot_fault     (slot_fault),
      .stack_end_valid(stack_end_valid),
      .stack_end      (stack_end),
      .hit_wr_valid   (hit_wr_valid),
      .hit_wr_slot    (hit_wr_slot),
      .hit_wr         (hit_wr),
      .done_valid     (done_valid),
      .done           (done),
      .err_valid      (err_valid),
      .err            (err)
  );

  xrt_stack #(
      .CFG(CFG)
  ) u_stack (
      .clk          (clk),
      .rst_n        (rst_n),
      .window_base  (48'h0),
      .window_lines ('1),
      .spill_base   (48'h0040_0000),
      .op_valid     (stack_op_valid),
      .op           (stack_op),
      .rsp_valid    (stack_rsp_valid),
      .rsp          (stack_rsp),
      .wake_valid   (wake_valid),
      .wake_ready   (wake_ready),
      .wake         (wake),
      .end_valid    (stack_end_valid),
      .end_info     (stack_end),
      .hold         (stack_hold_mem),
      .slot_fault   (slot_fault),
      .slot_axi_busy(slot_axi_busy),
      .fill_ar_valid(fill_ar_valid),
      .fill_ar_ready(fill_ar_ready),
      .fill_ar_slot (fill_ar_slot),
      .fill_ar_block(fill_ar_block),
      .fill_r_valid (fill_r_valid),
      .fill_r_data  (fill_r_data),
      .fill_r_error (fill_r_error),
      .spill_valid  (spill_valid),
      .spill_ready  (spill_ready),
      .spill_slot   (spill_slot),
      .spill_block  (spill_block),
      .spill_data   (spill_data),
      .spill_b_valid(spill_b_valid),
      .spill_b_error(spill_b_error),
      .err_valid    (stack_err_valid),
      .err          (stack_err)
  );

  assign stack_hold = stack_hold_mem || hold_force;

  // STACK MEMORY
  // Spill writes land with their B response after a fixed delay, and fills
  // read memory when they are issued.
  localparam int MEMORY_DELAY = 20;

  beat_data_t stack_memory[int];
  int write_slot[$];
  int write_block[$];
  beat_data_t write_data[$];
  longint write_due[$];
  beat_data_t read_data[$];
  longint read_due[$];
  longint now;
  bit b_fail_next;
  bit r_stop;

  // The model keeps its queues with blocking updates and samples rst_n on
  // the clock beside the design's asynchronous use.
  /* verilator lint_off BLKSEQ */
  /* verilator lint_off SYNCASYNCNET */
  always @(posedge clk) begin
    if (!rst_n) begin
      now = 0;
    end else begin
      now = now + 1;
      if (spill_valid && spill_ready) begin
        write_slot.push_back(int'(spill_slot));
        write_block.push_back(int'(spill_block));
        write_data.push_back(spill_data);
        write_due.push_back(now + longint'(MEMORY_DELAY));
      end
      if (spill_b_valid) begin
        if (!spill_b_error) begin
          stack_memory[write_slot[0]*64+write_block[0]] = write_data[0];
        end
        void'(write_slot.pop_front());
        void'(write_block.pop_front());
        void'(write_data.pop_front());
        void'(write_due.pop_front());
        if (spill_b_error) b_fail_next = 1'b0;
      end
      if (fill_ar_valid && fill_ar_ready) begin
        read_data.push_back(stack_memory.exists(int'(fill_ar_slot) * 64 + int'(fill_ar_block)
                            ) ? stack_memory[int'(fill_ar_slot)*64+int'(fill_ar_block)] : '1);
        read_due.push_back(now + longint'(MEMORY_DELAY));
      end
      if (fill_r_valid) begin
        void'(read_data.pop_front());
        void'(read_due.pop_front());
      end
    end
  end
  /* verilator lint_on SYNCASYNCNET */
  /* verilator lint_on BLKSEQ */

  always @(negedge clk) begin
    spill_ready   <= rst_n;
    fill_ar_ready <= rst_n;
    spill_b_valid <= rst_n && (write_due.size() != 0) && (write_due[0] <= now);
    spill_b_error <= b_fail_next;
    fill_r_valid  <= rst_n && !r_stop && (read_due.size() != 0) && (read_due[0] <= now);
    fill_r_data   <= (read_data.size() != 0) ? read_data[0] : '0;
    fill_r_error  <= 1'b0;
  end

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // REFERENCES AND EXPECTED MESSAGES
  function automatic child_ref_t node_ref(int offset);
    return {2'd0, 1'b0, 29'(offset)};
  endfunction

  function automatic child_ref_t wide_ref(int offset);
    return {2'd0, 1'b1, 29'(offset)};
  endfunction

  function automatic child_ref_t tri_ref(int count, int offset);
    return {2'd1, 2'(count - 1), 28'(offset)};
  endfunction

  function automatic child_ref_t proc_ref(int index);
    return {2'd2, 30'(index)};
  endfunction

  function automatic child_ref_t inst_ref(int offset);
    return {2'd3, 30'(offset)};
  endfunction

  function automatic child_ref_t motion_ref(int line);
    return {2'd3, 1'b1, 29'(line)};
  endfunction

  function automatic sched_push_t fetch(int slot, fetch_kind_e kind, int line, mode_e mode,
                                        logic half = 1'b0, logic [1:0] mask = 2'b00,
                                        logic express = 1'b0, logic first = 1'b0,
                                        logic wide = 1'b0, logic motion = 1'b0);
    sched_push_t result;
    result = '0;
    result.req.slot = slot_t'(slot);
    result.req.mode = mode;
    result.req.kind = kind;
    result.req.wide = wide;
    result.req.line = line_t'(line);
    result.req.half = half;
    result.req.motion = motion;
    result.req.tri_mask = mask;
    result.express = express;
    result.first = first;
    return result;
  endfunction

  function automatic done_t final_done(int slot, int tag, status_e status);
    done_t result;
    result = '0;
    result.slot = slot_t'(slot);
    result.tag = tag_t'(tag);
    result.kind = RESP_FINAL;
    result.status = status;
    return result;
  endfunction

  // hit record of a new ray
  function automatic hit_t fresh(fp32_t tmax);
    hit_t result;
    result   = '0;
    result.t = tmax;
    return result;
  endfunction

  function automatic hit_t tri_fields(fp32_t t, fp32_t u, fp32_t v, int prim, logic front,
                                      logic inst_valid = 1'b0, int inst_id = 0, int user_id = 0);
    hit_t result;
    result = '0;
    result.t = t;
    result.u = u;
    result.v = v;
    result.prim_id = 32'(prim);
    result.prim_kind = PRIM_TRIANGLE;
    result.front_face = front;
    result.inst_valid = inst_valid;
    result.inst_id = INST_W'(inst_id);
    result.user_id = USER_W'(user_id);
    return result;
  endfunction

  function automatic hit_t proc_fields(fp32_t t, int prim, logic inst_valid = 1'b0, int inst_id = 0,
                                       int user_id = 0);
    hit_t result;
    result = '0;
    result.t = t;
    result.prim_id = 32'(prim);
    result.prim_kind = PRIM_PROCEDURAL;
    result.inst_valid = inst_valid;
    result.inst_id = INST_W'(inst_id);
    result.user_id = USER_W'(user_id);
    return result;
  endfunction

  function automatic done_t cand_done(int slot, int tag, hit_t fields);
    done_t result;
    result = '0;
    result.slot = slot_t'(slot);
    result.tag = tag_t'(tag);
    result.kind = RESP_CANDIDATE;
    result.status = ST_HIT;
    result.cand = fields;
    return result;
  endfunction

  function automatic tri_hit_t tri_found(fp32_t t, fp32_t u, fp32_t v, int prim, logic front);
    tri_hit_t result;
    result.t = t;
    result.u = u;
    result.v = v;
    result.prim_id = 32'(prim);
    result.front_face = front;
    return result;
  endfunction

  // Pushes are given farthest first. Push k is written to ring entry
  // (depth + k) mod 16, and only those entries are marked.
  function automatic stack_op_t push_list_op(int slot, int depth, child_ref_t pushes[$]);
    stack_op_t result;
    int entry;
    result = '0;
    result.slot = slot_t'(slot);
    result.depth = DEPTH_W'(depth);
    result.push_count = 3'(pushes.size());
    foreach (pushes[k]) begin
      entry = (depth + k) % RING_ENTRIES;
      result.push_mask[entry] = 1'b1;
      result.push_ring[entry] = pushes[k];
    end
    return result;
  endfunction

  function automatic stack_op_t push_op(int slot, int depth, int count, child_ref_t first_push,
                                        child_ref_t second_push = '0, child_ref_t third_push = '0);
    child_ref_t pushes[$];
    pushes = {first_push, second_push, third_push};
    return push_list_op(slot, depth, pushes[0:count-1]);
  endfunction

  // The stack reads only the marked ring entries.
  function automatic stack_op_t marked_only(stack_op_t op);
    stack_op_t result;
    result = op;
    for (int entry = 0; entry < RING_ENTRIES; entry++) begin
      if (!op.push_mask[entry]) result.push_ring[entry] = '0;
    end
    return result;
  endfunction

  function automatic stack_op_t start_op(int slot, int tag);
    stack_op_t result;
    result = '0;
    result.slot = slot_t'(slot);
    result.start = 1'b1;
    result.tag = tag_t'(tag);
    return result;
  endfunction

  function automatic stack_op_t enter_op(int slot, int depth, logic pop);
    stack_op_t result;
    result = '0;
    result.slot = slot_t'(slot);
    result.depth = DEPTH_W'(depth);
    result.enter = 1'b1;
    result.pop = pop;
    return result;
  endfunction

  function automatic stack_op_t leave_op(int slot, int depth, logic pop);
    stack_op_t result;
    result = '0;
    result.slot = slot_t'(slot);
    result.depth = DEPTH_W'(depth);
    result.leave = 1'b1;
    result.pop = pop;
    return result;
  endfunction

  function automatic stack_op_t retry_op(int slot, int depth);
    stack_op_t result;
    result = '0;
    result.slot = slot_t'(slot);
    result.depth = DEPTH_W'(depth);
    result.retry = 1'b1;
    result.pop = 1'b1;
    return result;
  endfunction

  function automatic stack_op_t pop_op(int slot, int depth);
    stack_op_t result;
    result = '0;
    result.slot = slot_t'(slot);
    result.depth = DEPTH_W'(depth);
    result.pop = 1'b1;
    return result;
  endfunction

  // OUTPUT MONITOR
  sched_push_t seen_push[$];
  done_t seen_done[$];
  stack_op_t seen_op[$];
  slot_t seen_hit_slot[$];
  hit_rec_t seen_hit[$];
  err_event_t seen_err[$];
  logic [VISIT_W-1:0] pushed_visits[SLOTS];  // count stored with the slot's last push
  int unsigned sent_box = 0;
  int unsigned sent_tri = 0;
  int unsigned sent_xform = 0;
  int unsigned box_credits;
  int unsigned tri_credits;
  int unsigned xform_credits;
  int unsigned errors = 0;
  int unsigned checks = 0;
  int unsigned stack_log_events;

  // New rays in order of acceptance, each to be counted once with the first
  // entry it makes: its first push, or else its response.
  slot_t new_taken[$];
  tag_t new_tags[$];
  int unsigned new_accepted;
  int unsigned new_counted;
  int unsigned new_unpushed;  // counted with a response alone

  // The monitor samples rst_n on the clock beside the design's asynchronous use.
  /* verilator lint_off SYNCASYNCNET */
  always @(posedge clk) begin
    if (!rst_n) begin
      box_credits <= 0;
      tri_credits <= 0;
      xform_credits <= 0;
      stack_log_events <= 0;
      new_taken.delete();
      new_tags.delete();
      new_accepted <= 0;
      new_counted <= 0;
      new_unpushed <= 0;
    end else begin
      if (new_valid && new_ready) begin
        new_taken.push_back(new_ray.slot);
        new_tags.push_back(new_ray.tag);
        new_accepted <= new_accepted + 1;
      end
      if (push_valid && push.first && !new_ray_valid) begin
        fail($sformatf("first push of slot %0d without its new ray", push.req.slot));
      end
      if (new_ray_valid) begin
        new_counted <= new_counted + 1;
        if (new_taken.size() == 0) begin
          fail("new ray counted with none accepted");
        end else begin
          automatic slot_t slot = new_taken.pop_front();
          automatic tag_t tag = new_tags.pop_front();
          if (push_valid) begin
            if (!push.first || push.req.slot != slot) begin
              fail($sformatf("new ray of slot %0d counted with push %p", slot, push));
            end
          end else if (!done_valid || done.slot != slot || done.tag != tag) begin
            fail($sformatf("new ray of slot %0d counted without its push or response", slot));
          end else begin
            new_unpushed <= new_unpushed + 1;
          end
        end
      end
      // The visit count reaches no port, so it is read where the queue
      // writes it to the next reference RAM beside the push.
      if (push_valid) begin
        seen_push.push_back(push);
        pushed_visits[push.req.slot[$clog2(SLOTS)-1:0]] <= dut.queue_out.next.visits;
      end
      if (done_valid) seen_done.push_back(done);
      if (stack_op_valid) seen_op.push_back(stack_op);
      if (hit_wr_valid) begin
        seen_hit_slot.push_back(hit_wr_slot);
        seen_hit.push_back(hit_wr);
      end
      if (err_valid) seen_err.push_back(err);
      if (stack_err_valid) stack_log_events <= stack_log_events + 1;
      if (box_credit) box_credits <= box_credits + 1;
      if (tri_credit) tri_credits <= tri_credits + 1;
      if (xform_credit) xform_credits <= xform_credits + 1;
    end
  end
  /* verilator lint_on SYNCASYNCNET */

  task automatic fail(string text);
    errors++;
    $display("ERROR at %0t: %s", $time, text);
  endtask

  task automatic expect_push(sched_push_t expected);
    int found;
    found = -1;
    for (int wait_cycles = 0; wait_cycles < TIMEOUT && found < 0; wait_cycles++) begin
      foreach (seen_push[i]) begin
        if (found < 0 && seen_push[i].req.slot == expected.req.slot) found = i;
      end
      if (found < 0) @(posedge clk);
    end
    checks++;
    if (found < 0) begin
      fail($sformatf("no push for slot %0d, expected %p", expected.req.slot, expected));
    end else begin
      if (seen_push[found] !== expected) begin
        fail($sformatf(
             "slot %0d push %p, expected %p", expected.req.slot, seen_push[found], expected));
      end
      seen_push.delete(found);
    end
  endtask

  // Called after the push has been matched, so the count of that push has
  // settled by the falling edge.
  task automatic expect_visits(int slot, int count);
    @(negedge clk);
    checks++;
    if (pushed_visits[slot] !== VISIT_W'(count)) begin
      fail($sformatf("slot %0d pushed with visit count %0d, expected %0d", slot,
                     pushed_visits[slot], count));
    end
  endtask

  task automatic expect_done(done_t expected);
    int found;
    found = -1;
    for (int wait_cycles = 0; wait_cycles < TIMEOUT && found < 0; wait_cycles++) begin
      foreach (seen_done[i]) begin
        if (found < 0 && seen_done[i].slot == expected.slot) found = i;
      end
      if (found < 0) @(posedge clk);
    end
    checks++;
    if (found < 0) begin
      fail($sformatf("no response for slot %0d, expected %p", expected.slot, expected));
    end else begin
      if (seen_done[found] !== expected) begin
        fail($sformatf(
             "slot %0d response %p, expected %p", expected.slot, seen_done[found], expected));
      end
      seen_done.delete(found);
    end
  endtask

  task automatic expect_op(stack_op_t expected);
    int found;
    found = -1;
    for (int wait_cycles = 0; wait_cycles < TIMEOUT && found < 0; wait_cycles++) begin
      foreach (seen_op[i]) begin
        if (found < 0 && seen_op[i].slot == expected.slot) found = i;
      end
      if (found < 0) @(posedge clk);
    end
    checks++;
    if (found < 0) begin
      fail($sformatf("no stack operation for slot %0d, expected %p", expected.slot, expected));
    end else begin
      if (marked_only(seen_op[found]) !== expected) begin
        fail($sformatf(
             "slot %0d stack operation %p, expected %p", expected.slot, seen_op[found], expected));
      end
      seen_op.delete(found);
    end
  endtask

  task automatic expect_hit(int slot, logic has_hit, hit_t fields);
    int found;
    hit_rec_t expected;
    expected.has_hit = has_hit;
    expected.hit = fields;
    found = -1;
    for (int wait_cycles = 0; wait_cycles < TIMEOUT && found < 0; wait_cycles++) begin
      foreach (seen_hit_slot[i]) begin
        if (found < 0 && seen_hit_slot[i] == slot_t'(slot)) found = i;
      end
      if (found < 0) @(posedge clk);
    end
    checks++;
    if (found < 0) begin
      fail($sformatf("no hit write for slot %0d", slot));
    end else begin
      if (seen_hit[found] !== expected) begin
        fail($sformatf("slot %0d hit write %p, expected %p", slot, seen_hit[found], expected));
      end
      seen_hit_slot.delete(found);
      seen_hit.delete(found);
    end
  endtask

  task automatic expect_err(err_event_t expected);
    for (int wait_cycles = 0; wait_cycles < TIMEOUT && seen_err.size() == 0; wait_cycles++) begin
      @(posedge clk);
    end
    checks++;
    if (seen_err.size() == 0) begin
      fail($sformatf("no log event, expected %p", expected));
    end else begin
      if (seen_err[0] !== expected) begin
        fail($sformatf("log event %p, expected %p", seen_err[0], expected));
      end
      void'(seen_err.pop_front());
    end
  endtask

  // Nothing else may come out after a case.
  task automatic expect_quiet(string name);
    repeat (TIMEOUT) @(posedge clk);
    checks++;
    if (seen_push.size() != 0 || seen_done.size() != 0 || seen_op.size() != 0 ||
        seen_hit.size() != 0 || seen_err.size() != 0) begin
      fail($sformatf(
           "%s: unexpected output: %0d pushes, %0d responses, %0d stack operations, %0d hit writes, %0d log events",
           name,
           seen_push.size(),
           seen_done.size(),
           seen_op.size(),
           seen_hit.size(),
           seen_err.size()
           ));
      foreach (seen_push[i]) $display("  push %p", seen_push[i]);
      foreach (seen_done[i]) $display("  response %p", seen_done[i]);
      foreach (seen_op[i]) $display("  stack %p", seen_op[i]);
      seen_push.delete();
      seen_done.delete();
      seen_op.delete();
      seen_hit.delete();
      seen_hit_slot.delete();
      seen_err.delete();
    end
  endtask

  // STIMULUS
  task automatic send_new(int slot, child_ref_t root, ray_flags_t flags, fp32_t tmin, fp32_t tmax,
                          int tag);
    new_ray.slot <= slot_t'(slot);
    new_ray.root <= root;
    new_ray.flags <= flags;
    new_ray.tmin <= tmin;
    new_ray.tmax <= tmax;
    new_ray.tag <= tag_t'(tag);
    new_valid <= 1'b1;
    do @(negedge clk); while (!new_ready);
    @(posedge clk);
    new_valid <= 1'b0;
  endtask

  // A slot is given to a new ray only once its spill writes and fill have
  // ended, as the return unit frees it.
  task automatic free_slot(int slot);
    for (int wait_cycles = 0; wait_cycles < 4 * TIMEOUT && slot_axi_busy[slot]; wait_cycles++) begin
      @(posedge clk);
    end
    checks++;
    if (slot_axi_busy[slot]) fail($sformatf("slot %0d still busy on the stack's port", slot));
  endtask

  // Pipe results are queued and driven one a cycle by the driver below.
  box_out_t   box_send  [$];
  tri_out_t   tri_send  [$];
  xform_out_t xform_send[$];

  always @(posedge clk) begin
    box_valid <= box_send.size() != 0;
    if (box_send.size() != 0) box_out <= box_send.pop_front();
    tri_valid <= tri_send.size() != 0;
    if (tri_send.size() != 0) tri_out <= tri_send.pop_front();
    xform_valid <= xform_send.size() != 0;
    if (xform_send.size() != 0) xform_out <= xform_send.pop_front();
  end

  task automatic drain_results();
    while (box_send.size() != 0 || tri_send.size() != 0 || xform_send.size() != 0) begin
      @(posedge clk);
    end
  endtask

  function automatic void queue_box(int slot, int count, child_ref_t c0 = '0, child_ref_t c1 = '0,
                                    child_ref_t c2 = '0, child_ref_t c3 = '0);
    box_out_t result;
    result = '0;
    result.slot  = slot_t'(slot);
    result.count = 4'(count);
    result.child[3:0] = {c3, c2, c1, c0};
    box_send.push_back(result);
    sent_box++;
  endfunction

  task automatic send_box(int slot, int count, child_ref_t c0 = '0, child_ref_t c1 = '0,
                          child_ref_t c2 = '0, child_ref_t c3 = '0);
    queue_box(slot, count, c0, c1, c2, c3);
    drain_results();
  endtask

  // Children nearest first, up to eight. Lanes past the count hold junk,
  // which must never be read.
  task automatic send_wide_box(int slot, child_ref_t children[$]);
    box_out_t result;
    result.slot  = slot_t'(slot);
    result.count = 4'(children.size());
    for (int i = 0; i < BOX_LANES; i++) begin
      result.child[i] = (i < children.size()) ? children[i] : node_ref('h7_0000 + i);
    end
    box_send.push_back(result);
    sent_box++;
    drain_results();
  endtask

  task automatic send_tri(int slot, logic commit, tri_hit_t commit_hit, logic terminate, logic cand,
                          logic cand_index, tri_hit_t cand_hit);
    tri_out_t result;
    result.slot = slot_t'(slot);
    result.commit = commit;
    result.commit_hit = commit_hit;
    result.terminate = terminate;
    result.cand = cand;
    result.cand_index = cand_index;
    result.cand_hit = cand_hit;
    tri_send.push_back(result);
    sent_tri++;
    drain_results();
  endtask

  task automatic send_tri_empty(int slot);
    send_tri(slot, 1'b0, '0, 1'b0, 1'b0, 1'b0, '0);
  endtask

  task automatic send_xform(int slot, xform_result_e result, child_ref_t root, int inst_id,
                            int user_id);
    xform_out_t message;
    message.slot = slot_t'(slot);
    message.result = result;
    message.blas_root = root;
    message.inst_id = INST_W'(inst_id);
    message.user_id = USER_W'(user_id);
    message.inst_flags = 8'h0;
    xform_send.push_back(message);
    sent_xform++;
    drain_results();
  endtask

  task automatic send_ferr(int slot, status_e status, int line);
    ferr.slot   <= slot_t'(slot);
    ferr.status <= status;
    ferr.line   <= line_t'(line);
    ferr_valid  <= 1'b1;
    do @(negedge clk); while (!ferr_ready);
    @(posedge clk);
    ferr_valid <= 1'b0;
  endtask

  // A resume reaches traversal control no sooner than this after its
  // candidate, because it passes the return unit and the shader.
  localparam int RESUME_DELAY = 4;

  task automatic send_cmd(int slot, resume_cmd_e command, fp32_t t = '0);
    repeat (RESUME_DELAY) @(posedge clk);
    cmd.slot <= slot_t'(slot);
    cmd.cmd <= command;
    cmd.t <= t;
    cmd_valid <= 1'b1;
    do @(negedge clk); while (!cmd_ready);
    @(posedge clk);
    cmd_valid <= 1'b0;
  endtask

  // CASES
  // A box result with a filtered child, a leaf of three triangles over two
  // lines, then pops down to an empty TLAS stack.
  task automatic case_box_and_leaf();
    localparam int S = 3;
    localparam int TAG = 'h1234;
    localparam ray_flags_t FLAGS = 16'(1 << RF_SKIP_PROCEDURAL);
    send_new(S, node_ref('h100), FLAGS, '0, F_10, TAG);
    expect_op(start_op(S, TAG));
    expect_hit(S, 1'b0, fresh(F_10));
    expect_push(fetch(S, FETCH_NODE, 'h100, MODE_TLAS, .first(1'b1)));

    send_box(S, 4, tri_ref(3, 'h200), proc_ref(7), node_ref('h300), node_ref('h400));
    expect_op(push_op(S, 0, 2, node_ref('h400), node_ref('h300)));
    expect_push(fetch(S, FETCH_TRI, 'h200, MODE_TLAS, .mask(2'b11)));

    send_tri(S, 1'b1, tri_found(F_5, F_0_5, 32'h3E80_0000, 'h77, 1'b1), 1'b0, 1'b0, 1'b0, '0);
    expect_hit(S, 1'b1, tri_fields(F_5, F_0_5, 32'h3E80_0000, 'h77, 1'b1));
    expect_push(fetch(S, FETCH_TRI, 'h201, MODE_TLAS, .mask(2'b01)));

    send_tri_empty(S);
    expect_op(pop_op(S, 2));
    expect_push(fetch(S, FETCH_NODE, 'h300, MODE_TLAS));

    send_box(S, 0);
    expect_op(pop_op(S, 1));
    expect_push(fetch(S, FETCH_NODE, 'h400, MODE_TLAS));

    send_box(S, 0);
    expect_done(final_done(S, TAG, ST_HIT));
    expect_quiet("box and leaf");
  endtask

  // Non-opaque triangles: ignore, accept and end.
  task automatic case_triangle_candidates();
    localparam int S = 5;
    localparam int TAG = 'h0505;
    hit_t first_cand;
    hit_t second_cand;
    hit_t third_cand;
    first_cand  = tri_fields(F_2, F_0_5, F_0_5, 'h50, 1'b0);
    second_cand = tri_fields(F_3, '0, F_0_5, 'h51, 1'b1);
    third_cand  = tri_fields(F_1_5, F_0_5, '0, 'h52, 1'b1);
    send_new(S, tri_ref(4, 'h500), '0, '0, F_10, TAG);
    expect_op(start_op(S, TAG));
    expect_hit(S, 1'b0, fresh(F_10));
    expect_push(fetch(S, FETCH_TRI, 'h500, MODE_TLAS, .mask(2'b11), .first(1'b1)));

    send_tri(S, 1'b0, '0, 1'b0, 1'b1, 1'b0, tri_found(F_2, F_0_5, F_0_5, 'h50, 1'b0));
    expect_done(cand_done(S, TAG, first_cand));
    expect_quiet("first candidate waits");

    send_cmd(S, CMD_IGNORE);
    expect_push(fetch(S, FETCH_TRI, 'h500, MODE_TLAS, .mask(2'b10)));

    send_tri(S, 1'b0, '0, 1'b0, 1'b1, 1'b1, tri_found(F_3, '0, F_0_5, 'h51, 1'b1));
    expect_done(cand_done(S, TAG, second_cand));

    send_cmd(S, CMD_ACCEPT);
    expect_hit(S, 1'b1, second_cand);
    expect_push(fetch(S, FETCH_TRI, 'h501, MODE_TLAS, .mask(2'b11)));

    send_tri(S, 1'b0, '0, 1'b0, 1'b1, 1'b0, tri_found(F_1_5, F_0_5, '0, 'h52, 1'b1));
    expect_done(cand_done(S, TAG, third_cand));

    send_cmd(S, CMD_END);
    expect_hit(S, 1'b1, third_cand);
    expect_done(final_done(S, TAG, ST_HIT));
    expect_quiet("triangle candidates");
  endtask

  // An opaque commit and a candidate in one line, then the rest of the leaf.
  task automatic case_commit_then_candidate();
    localparam int S = 4;
    localparam int TAG = 'h0404;
    hit_t cand;
    cand = tri_fields(F_1, '0, '0, 'h41, 1'b0);
    send_new(S, tri_ref(3, 'h480), '0, '0, F_10, TAG);
    expect_op(start_op(S, TAG));
    expect_hit(S, 1'b0, fresh(F_10));
    expect_push(fetch(S, FETCH_TRI, 'h480, MODE_TLAS, .mask(2'b11), .first(1'b1)));

    send_tri(S, 1'b1, tri_found(F_2, F_0_5, F_0_5, 'h40, 1'b1), 1'b0, 1'b1, 1'b1, tri_found(
             F_1, '0, '0, 'h41, 1'b0));
    expect_hit(S, 1'b1, tri_fields(F_2, F_0_5, F_0_5, 'h40, 1'b1));
    expect_done(cand_done(S, TAG, cand));

    // command code 3 acts as ignore, and nothing is left in line 0, so line 1
    // with its single triangle follows
    send_cmd(S, resume_cmd_e'(2'd3));
    expect_push(fetch(S, FETCH_TRI, 'h481, MODE_TLAS, .mask(2'b01)));

    send_tri_empty(S);
    expect_done(final_done(S, TAG, ST_HIT));
    expect_quiet("commit then candidate");
  endtask

  // Procedural candidates: accept out of range, accept in range, end out of range.
  task automatic case_procedural();
    localparam int S = 6;
    localparam int TAG = 'h0606;
    localparam int S2 = 7;
    localparam int TAG2 = 'h0707;
    send_new(S, node_ref('h600), '0, F_1, F_10, TAG);
    expect_op(start_op(S, TAG));
    expect_hit(S, 1'b0, fresh(F_10));
    expect_push(fetch(S, FETCH_NODE, 'h600, MODE_TLAS, .first(1'b1)));

    send_box(S, 2, proc_ref('h11), node_ref('h610));
    expect_op(push_op(S, 0, 1, node_ref('h610)));
    expect_done(cand_done(S, TAG, proc_fields(F_10, 'h11)));

    send_cmd(S, CMD_ACCEPT, F_20);
    expect_op(pop_op(S, 1));
    expect_push(fetch(S, FETCH_NODE, 'h610, MODE_TLAS));

    send_box(S, 1, proc_ref('h12));
    expect_done(cand_done(S, TAG, proc_fields(F_10, 'h12)));

    send_cmd(S, CMD_ACCEPT, F_4);
    expect_hit(S, 1'b1, proc_fields(F_4, 'h12));
    expect_done(final_done(S, TAG, ST_HIT));
    expect_quiet("procedural accept");

    // a procedural root, ended below tmin
    send_new(S2, proc_ref('h21), '0, F_1, F_10, TAG2);
    expect_op(start_op(S2, TAG2));
    expect_hit(S2, 1'b0, fresh(F_10));
    expect_done(cand_done(S2, TAG2, proc_fields(F_10, 'h21)));

    send_cmd(S2, CMD_END, F_0_5);
    expect_done(final_done(S2, TAG2, ST_MISS));
    expect_quiet("procedural end");
  endtask

  // The fourth visit would exceed a limit of three.
  task automatic case_visit_limit();
    localparam int S = 8;
    localparam int TAG = 'h0808;
    visit_limit = 3;
    send_new(S, node_ref('h800), '0, '0, F_10, TAG);
    expect_op(start_op(S, TAG));
    expect_hit(S, 1'b0, fresh(F_10));
    expect_push(fetch(S, FETCH_NODE, 'h800, MODE_TLAS, .first(1'b1)));

    send_box(S, 2, node_ref('h810), node_ref('h820));
    expect_op(push_op(S, 0, 1, node_ref('h820)));
    expect_push(fetch(S, FETCH_NODE, 'h810, MODE_TLAS));

    send_box(S, 1, node_ref('h830));
    expect_push(fetch(S, FETCH_NODE, 'h830, MODE_TLAS));

    send_box(S, 0);
    expect_op(pop_op(S, 1));
    expect_done(final_done(S, TAG, ST_VISIT_LIMIT));
    expect_quiet("visit limit");
    visit_limit = 4096;
  endtask

  // A candidate on the first of two triangles in a line, taken at a visit
  // count equal to the limit. Reading the line again for the second triangle
  // is no visit, and the stack entry after it ends the ray.
  task automatic case_visit_limit_reread();
    localparam int S = 11;
    localparam int TAG = 'h0B0B;
    hit_t first_cand;
    hit_t second_cand;
    first_cand  = tri_fields(F_2, F_0_5, F_0_5, 'hB1, 1'b0);
    second_cand = tri_fields(F_3, '0, F_0_5, 'hB2, 1'b1);
    visit_limit = 2;
    send_new(S, node_ref('hB00), '0, '0, F_10, TAG);
    expect_op(start_op(S, TAG));
    expect_hit(S, 1'b0, fresh(F_10));
    expect_push(fetch(S, FETCH_NODE, 'hB00, MODE_TLAS, .first(1'b1)));
    expect_visits(S, 1);

    send_box(S, 2, tri_ref(2, 'hB10), node_ref('hB20));
    expect_op(push_op(S, 0, 1, node_ref('hB20)));
    expect_push(fetch(S, FETCH_TRI, 'hB10, MODE_TLAS, .mask(2'b11)));
    expect_visits(S, 2);

    send_tri(S, 1'b0, '0, 1'b0, 1'b1, 1'b0, tri_found(F_2, F_0_5, F_0_5, 'hB1, 1'b0));
    expect_done(cand_done(S, TAG, first_cand));
    expect_quiet("candidate at the visit limit waits");

    // rest of the line
    send_cmd(S, CMD_IGNORE);
    expect_push(fetch(S, FETCH_TRI, 'hB10, MODE_TLAS, .mask(2'b10)));
    expect_visits(S, 2);

    send_tri(S, 1'b0, '0, 1'b0, 1'b1, 1'b1, tri_found(F_3, '0, F_0_5, 'hB2, 1'b1));
    expect_done(cand_done(S, TAG, second_cand));

    // the pop takes node 0xB20, a new visit past the limit
    send_cmd(S, CMD_IGNORE);
    expect_op(pop_op(S, 1));
    expect_done(final_done(S, TAG, ST_VISIT_LIMIT));
    expect_quiet("visit limit after a line read again");
    visit_limit = 4096;
  endtask

  // BLAS entry with a continuation, a commit inside the instance, BLAS exit
  // to the continuation, then a masked and a bad instance.
  task automatic case_instances();
    localparam int S = 9;
    localparam int TAG = 'h0909;
    localparam int USER = 'hABCDE;
    send_new(S, node_ref('h900), '0, '0, F_10, TAG);
    expect_op(start_op(S, TAG));
    expect_hit(S, 1'b0, fresh(F_10));
    expect_push(fetch(S, FETCH_NODE, 'h900, MODE_TLAS, .first(1'b1)));

    send_box(S, 3, inst_ref('h40), inst_ref('h43), node_ref('h950));
    expect_op(push_op(S, 0, 2, node_ref('h950), inst_ref('h43)));
    expect_push(fetch(S, FETCH_INST, 'h20, MODE_TLAS));

    send_xform(S, XF_ENTER, node_ref('hA00), 'h40, USER);
    expect_op(enter_op(S, 2, 1'b1));
    expect_push(fetch(S, FETCH_NODE, 'hA00, MODE_BLAS, .express(1'b1)));

    send_box(S, 2, tri_ref(1, 'hA10), node_ref('hA20));
    expect_op(push_op(S, 8, 1, node_ref('hA20)));
    expect_push(fetch(S, FETCH_TRI, 'hA10, MODE_BLAS, .mask(2'b01)));

    send_tri(S, 1'b1, tri_found(F_7, F_0_5, F_0_5, 'h99, 1'b1), 1'b0, 1'b0, 1'b0, '0);
    expect_hit(S, 1'b1, tri_fields(F_7, F_0_5, F_0_5, 'h99, 1'b1, 1'b1, 'h40, USER));
    expect_op(pop_op(S, 9));
    expect_push(fetch(S, FETCH_NODE, 'hA20, MODE_BLAS));

    // the stack is at the boundary: leave the BLAS for the continuation
    send_box(S, 0);
    expect_op(leave_op(S, 8, 1'b0));
    expect_push(fetch(S, FETCH_INST, 'h21, MODE_TLAS, .half(1'b1), .express(1'b1)));

    send_xform(S, XF_MASKED, node_ref('hB00), 'h43, USER);
    expect_op(pop_op(S, 1));
    expect_push(fetch(S, FETCH_NODE, 'h950, MODE_TLAS));

    // a motion record names its whole line
    send_box(S, 2, motion_ref('h1234), inst_ref('h44));
    expect_op(push_op(S, 0, 1, inst_ref('h44)));
    expect_push(fetch(S, FETCH_INST, 'h1234, MODE_TLAS, .motion(1'b1)));

    send_xform(S, XF_MASKED, node_ref('hB00), 'h2468, USER);
    expect_op(pop_op(S, 1));
    expect_push(fetch(S, FETCH_INST, 'h22, MODE_TLAS));

    send_xform(S, XF_BAD, node_ref('hC00), 'h44, USER);
    expect_err('{code: ST_BAD_MATRIX, slot: slot_t'(S), tag: tag_t'(TAG), info: 32'h44});
    expect_done(final_done(S, TAG, ST_HIT));
    expect_quiet("instances");
  endtask

  // BLAS entry at depth 0, nested instance, filtered BLAS root, exit with no
  // continuation, and a procedural BLAS root.
  task automatic case_instance_edges();
    localparam int USER = 'h12345;
    send_new(10, inst_ref('h50), '0, '0, F_10, 'h0A0A);
    expect_op(start_op(10, 'h0A0A));
    expect_hit(10, 1'b0, fresh(F_10));
    expect_push(fetch(10, FETCH_INST, 'h28, MODE_TLAS, .first(1'b1)));
    send_xform(10, XF_ENTER, node_ref('hB00), 'h50, USER);
    expect_op(enter_op(10, 0, 1'b0));
    expect_push(fetch(10, FETCH_NODE, 'hB00, MODE_BLAS, .express(1'b1)));
    send_box(10, 1, inst_ref('h60));
    expect_done(final_done(10, 'h0A0A, ST_NESTED_INSTANCE));
    expect_quiet("nested instance");

    send_new(11, inst_ref('h52), 16'(1 << RF_SKIP_PROCEDURAL), '0, F_10, 'h0B0B);
    expect_op(start_op(11, 'h0B0B));
    expect_hit(11, 1'b0, fresh(F_10));
    expect_push(fetch(11, FETCH_INST, 'h29, MODE_TLAS, .first(1'b1)));
    send_xform(11, XF_ENTER, proc_ref('h99), 'h52, USER);
    expect_done(final_done(11, 'h0B0B, ST_MISS));
    expect_quiet("filtered BLAS root");

    send_new(12, inst_ref('h54), '0, '0, F_10, 'h0C0C);
    expect_op(start_op(12, 'h0C0C));
    expect_hit(12, 1'b0, fresh(F_10));
    expect_push(fetch(12, FETCH_INST, 'h2A, MODE_TLAS, .first(1'b1)));
    send_xform(12, XF_ENTER, node_ref('hC00), 'h54, USER);
    expect_op(enter_op(12, 0, 1'b0));
    expect_push(fetch(12, FETCH_NODE, 'hC00, MODE_BLAS, .express(1'b1)));
    send_box(12, 0);
    expect_done(final_done(12, 'h0C0C, ST_MISS));
    expect_quiet("exit without continuation");

    // procedural BLAS root under a TLAS node: the candidate carries the
    // instance, and the pop after it leaves the BLAS for the continuation
    send_new(17, node_ref('h1700), '0, F_1, F_10, 'h1111);
    expect_op(start_op(17, 'h1111));
    expect_hit(17, 1'b0, fresh(F_10));
    expect_push(fetch(17, FETCH_NODE, 'h1700, MODE_TLAS, .first(1'b1)));
    send_box(17, 2, inst_ref('h70), node_ref('h1710));
    expect_op(push_op(17, 0, 1, node_ref('h1710)));
    expect_push(fetch(17, FETCH_INST, 'h38, MODE_TLAS));
    send_xform(17, XF_ENTER, proc_ref('h5), 'h70, USER);
    expect_op(enter_op(17, 1, 1'b1));
    expect_done(cand_done(17, 'h1111, proc_fields(F_10, 'h5, 1'b1, 'h70, USER)));
    send_cmd(17, CMD_ACCEPT, F_3);
    expect_op(leave_op(17, 0, 1'b0));
    expect_hit(17, 1'b1, proc_fields(F_3, 'h5, 1'b1, 'h70, USER));
    expect_push(fetch(17, FETCH_NODE, 'h1710, MODE_TLAS, .express(1'b1)));
    send_box(17, 0);
    expect_done(final_done(17, 'h1111, ST_HIT));
    expect_quiet("procedural BLAS root");
  endtask

  // Fetch ending, filtered TLAS root and terminate on first hit.
  task automatic case_endings();
    send_new(14, node_ref('hE00), '0, '0, F_10, 'h0E0E);
    expect_op(start_op(14, 'h0E0E));
    expect_hit(14, 1'b0, fresh(F_10));
    expect_push(fetch(14, FETCH_NODE, 'hE00, MODE_TLAS, .first(1'b1)));
    send_ferr(14, ST_WINDOW, 'hE00);
    begin
      done_t expected;
      expected = final_done(14, 'h0E0E, ST_WINDOW);
      expected.info = 32'hE00;
      expect_done(expected);
    end
    expect_quiet("fetch ending");

    send_new(15, tri_ref(2, 'hF00), 16'(1 << RF_SKIP_TRIANGLES), '0, F_10, 'h0F0F);
    expect_hit(15, 1'b0, fresh(F_10));
    expect_done(final_done(15, 'h0F0F, ST_MISS));
    expect_quiet("filtered TLAS root");

    send_new(16, tri_ref(2, 'h1000), 16'(1 << RF_TERMINATE_ON_FIRST_HIT), '0, F_10, 'h1010);
    expect_op(start_op(16, 'h1010));
    expect_hit(16, 1'b0, fresh(F_10));
    expect_push(fetch(16, FETCH_TRI, 'h1000, MODE_TLAS, .mask(2'b11), .first(1'b1)));
    send_tri(16, 1'b1, tri_found(F_4, '0, '0, 'h3, 1'b1), 1'b1, 1'b0, 1'b0, '0);
    expect_hit(16, 1'b1, tri_fields(F_4, '0, '0, 'h3, 1'b1));
    expect_done(final_done(16, 'h1010, ST_HIT));
    expect_quiet("terminate on first hit");
  endtask

  // Results every cycle from many rays while a new ray waits: the new ray
  // must get in within eight cycles, and every ray still ends.
  task automatic case_busy();
    localparam int FIRST = 32;
    localparam int RAYS = 40;
    int waited;
    for (int s = FIRST; s < FIRST + RAYS; s++) begin
      send_new(s, node_ref('h2000 + s), '0, '0, F_10, s);
      expect_op(start_op(s, s));
      expect_hit(s, 1'b0, fresh(F_10));
      expect_push(fetch(s, FETCH_NODE, 'h2000 + s, MODE_TLAS, .first(1'b1)));
    end
    for (int s = FIRST; s < FIRST + RAYS; s++) begin
      queue_box(s, 2, node_ref('h3000 + s), node_ref('h4000 + s));
    end
    drain_results();
    for (int s = FIRST; s < FIRST + RAYS; s++) begin
      expect_op(push_op(s, 0, 1, node_ref('h4000 + s)));
      expect_push(fetch(s, FETCH_NODE, 'h3000 + s, MODE_TLAS));
    end

    // every result pops, with a new ray knocking all the while
    fork
      begin
        for (int s = FIRST; s < FIRST + RAYS; s++) begin
          queue_box(s, 0);
        end
        drain_results();
      end
      begin
        repeat (4) @(posedge clk);
        new_ray.slot <= slot_t'(200);
        new_ray.root <= node_ref('h5000);
        new_ray.flags <= '0;
        new_ray.tmin <= '0;
        new_ray.tmax <= F_10;
        new_ray.tag <= tag_t'(200);
        new_valid <= 1'b1;
        waited = 0;
        do begin
          @(negedge clk);
          waited++;
        end while (!new_ready);
        @(posedge clk);
        new_valid <= 1'b0;
        checks++;
        if (waited > 8) fail($sformatf("new ray waited %0d cycles behind results", waited));
      end
    join
    expect_op(start_op(200, 200));
    for (int s = FIRST; s < FIRST + RAYS; s++) begin
      expect_op(pop_op(s, 1));
      expect_push(fetch(s, FETCH_NODE, 'h4000 + s, MODE_TLAS));
    end
    expect_hit(200, 1'b0, fresh(F_10));
    expect_push(fetch(200, FETCH_NODE, 'h5000, MODE_TLAS, .first(1'b1)));
    for (int s = FIRST; s < FIRST + RAYS; s++) begin
      send_box(s, 0);
    end
    send_ferr(200, ST_AXI_READ, 'h5000);
    for (int s = FIRST; s < FIRST + RAYS; s++) begin
      expect_done(final_done(s, s, ST_MISS));
    end
    begin
      done_t expected;
      expected = final_done(200, 200, ST_AXI_READ);
      expected.info = 32'h5000;
      expect_done(expected);
    end
    expect_quiet("busy");
  endtask

  // Pushes node children three at a time: level l pushes c + 3, c + 2 and
  // c + 1 of base 'h100 x l and goes on with c.
  task automatic grow(int slot, int levels, int first_level, int depth, child_ref_t special = '0,
                      int special_level = -1);
    for (int level = first_level; level < first_level + levels; level++) begin
      int base;
      child_ref_t third;
      base  = slot * 'h10000 + 'h100 * level;
      third = (level == special_level) ? special : node_ref(base + 1);
      send_box(slot, 4, node_ref(base), third, node_ref(base + 2), node_ref(base + 3));
      expect_op(push_op(slot, depth, 3, node_ref(base + 3), node_ref(base + 2), third));
      expect_push(fetch(slot, FETCH_NODE, base, MODE_TLAS));
      depth += 3;
    end
  endtask

  // Pops with empty boxes: the entry pushed at each depth is fetched.
  task automatic shrink(int slot, int first_level, int depth, int count);
    for (int n = 0; n < count; n++) begin
      int position;
      int level;
      position = depth - 1 - n;
      level = first_level + position / 3;
      send_box(slot, 0);
      expect_op(pop_op(slot, position + 1));
      expect_push(fetch(
                  slot, FETCH_NODE, slot * 'h10000 + 'h100 * level + 3 - position % 3, MODE_TLAS));
    end
  endtask

  // STACK LIMIT
  // A ray of 84 levels of three pushes and one of two reaches depth 254.
  // Four children there push their two farthest and drop the third, so the
  // ray stands at 256 and is overflowed after 87 visits.
  task automatic overflow_ray(int slot, int tag, ray_flags_t flags, fp32_t tmin = '0);
    int base;
    base = slot * 'h10000 + 'hF000;
    send_new(slot, node_ref(base), flags, tmin, F_10, tag);
    expect_op(start_op(slot, tag));
    expect_hit(slot, 1'b0, fresh(F_10));
    expect_push(fetch(slot, FETCH_NODE, base, MODE_TLAS, .first(1'b1)));
    grow(slot, 84, 0, 0);

    base = slot * 'h10000 + 'hF100;
    send_box(slot, 3, node_ref(base), node_ref(base + 1), node_ref(base + 2));
    expect_op(push_op(slot, 252, 2, node_ref(base + 2), node_ref(base + 1)));
    expect_push(fetch(slot, FETCH_NODE, base, MODE_TLAS));

    base = slot * 'h10000 + 'hF200;
    send_box(slot, 4, node_ref(base), node_ref(base + 1), node_ref(base + 2), node_ref(base + 3));
    expect_op(push_op(slot, 254, 2, node_ref(base + 3), node_ref(base + 2)));
    expect_push(fetch(slot, FETCH_NODE, base, MODE_TLAS));
  endtask

  function automatic int limit_node(int slot, int offset);
    return slot * 'h10000 + offset;
  endfunction

  // Drops at depths 254, 255 and 256, a commit on the way, and the end of
  // the TLAS with STACK_OVERFLOW instead of HIT. The next ray of the slot
  // starts without the mark.
  task automatic case_stack_limit();
    localparam int S = 13;
    localparam int TAG = 'h0D0D;
    overflow_ray(S, TAG, '0);

    send_box(S, 0);
    expect_op(pop_op(S, 256));
    expect_push(fetch(S, FETCH_NODE, limit_node(S, 'hF202), MODE_TLAS));

    // one of three fits at 255
    send_box(S, 4, node_ref(limit_node(S, 'hF300)), node_ref(limit_node(S, 'hF301)),
             node_ref(limit_node(S, 'hF302)), node_ref(limit_node(S, 'hF303)));
    expect_op(push_op(S, 255, 1, node_ref(limit_node(S, 'hF303))));
    expect_push(fetch(S, FETCH_NODE, limit_node(S, 'hF300), MODE_TLAS));

    // none fits at 256, and the nearest child is still taken
    send_box(S, 4, tri_ref(1, limit_node(S, 'hF400)), node_ref(limit_node(S, 'hF401)),
             node_ref(limit_node(S, 'hF402)), node_ref(limit_node(S, 'hF403)));
    expect_push(fetch(S, FETCH_TRI, limit_node(S, 'hF400), MODE_TLAS, .mask(2'b01)));
    send_tri(S, 1'b1, tri_found(F_5, F_0_5, F_0_5, 'hD7, 1'b1), 1'b0, 1'b0, 1'b0, '0);
    expect_hit(S, 1'b1, tri_fields(F_5, F_0_5, F_0_5, 'hD7, 1'b1));
    expect_op(pop_op(S, 256));
    expect_push(fetch(S, FETCH_NODE, limit_node(S, 'hF303), MODE_TLAS));

    send_box(S, 0);
    expect_op(pop_op(S, 255));
    expect_push(fetch(S, FETCH_NODE, limit_node(S, 'hF203), MODE_TLAS));
    send_box(S, 0);
    expect_op(pop_op(S, 254));
    expect_push(fetch(S, FETCH_NODE, limit_node(S, 'hF101), MODE_TLAS));
    send_box(S, 0);
    expect_op(pop_op(S, 253));
    expect_push(fetch(S, FETCH_NODE, limit_node(S, 'hF102), MODE_TLAS));
    shrink(S, 0, 252, 252);
    send_box(S, 0);
    expect_done(final_done(S, TAG, ST_STACK_OVERFLOW));
    expect_quiet("stack limit");

    free_slot(S);
    send_new(S, node_ref('hD800), '0, '0, F_10, TAG + 1);
    expect_op(start_op(S, TAG + 1));
    expect_hit(S, 1'b0, fresh(F_10));
    expect_push(fetch(S, FETCH_NODE, 'hD800, MODE_TLAS, .first(1'b1)));
    send_box(S, 0);
    expect_done(final_done(S, TAG + 1, ST_MISS));
    expect_quiet("new ray after an overflow");
  endtask

  // Commits that would end an overflowed ray with HIT: a triangle under
  // TERMINATE_ON_FIRST_HIT, a procedural accept under the same flag, and an
  // end command.
  task automatic case_overflow_commits();
    localparam ray_flags_t FIRST_HIT = 16'(1 << RF_TERMINATE_ON_FIRST_HIT);
    overflow_ray(22, 'h2222, FIRST_HIT);
    send_box(22, 2, tri_ref(2, limit_node(22, 'hF300)), node_ref(limit_node(22, 'hF301)));
    expect_push(fetch(22, FETCH_TRI, limit_node(22, 'hF300), MODE_TLAS, .mask(2'b11)));
    send_tri(22, 1'b1, tri_found(F_4, F_0_5, '0, 'h22, 1'b0), 1'b1, 1'b0, 1'b0, '0);
    expect_hit(22, 1'b1, tri_fields(F_4, F_0_5, '0, 'h22, 1'b0));
    expect_done(final_done(22, 'h2222, ST_STACK_OVERFLOW));
    expect_quiet("overflow at a terminating commit");

    overflow_ray(23, 'h2323, FIRST_HIT, F_1);
    send_box(23, 2, proc_ref('h23), node_ref(limit_node(23, 'hF301)));
    expect_done(cand_done(23, 'h2323, proc_fields(F_10, 'h23)));
    send_cmd(23, CMD_ACCEPT, F_4);
    expect_hit(23, 1'b1, proc_fields(F_4, 'h23));
    expect_done(final_done(23, 'h2323, ST_STACK_OVERFLOW));
    expect_quiet("overflow at a terminating accept");

    overflow_ray(24, 'h2424, '0, F_1);
    send_box(24, 3, proc_ref('h24), node_ref(limit_node(24, 'hF301)),
             node_ref(limit_node(24, 'hF302)));
    expect_done(cand_done(24, 'h2424, proc_fields(F_10, 'h24)));
    send_cmd(24, CMD_END, F_3);
    expect_hit(24, 1'b1, proc_fields(F_3, 'h24));
    expect_done(final_done(24, 'h2424, ST_STACK_OVERFLOW));
    expect_quiet("overflow at an end command");
  endtask

  // Endings other than HIT and MISS keep their codes on an overflowed ray.
  task automatic case_overflow_errors();
    visit_limit = 87;
    overflow_ray(25, 'h2525, '0);
    send_box(25, 2, node_ref(limit_node(25, 'hF300)), node_ref(limit_node(25, 'hF301)));
    expect_done(final_done(25, 'h2525, ST_VISIT_LIMIT));
    expect_quiet("visit limit on an overflowed ray");
    visit_limit = 4096;

    overflow_ray(27, 'h2727, '0);
    send_ferr(27, ST_WINDOW, limit_node(27, 'hF200));
    begin
      done_t expected;
      expected = final_done(27, 'h2727, ST_WINDOW);
      expected.info = 32'(limit_node(27, 'hF200));
      expect_done(expected);
    end
    expect_quiet("window on an overflowed ray");
  endtask

  // A TLAS depth of 250 puts the BLAS start at 256, so no BLAS push fits. The
  // mark outlives the BLAS exit, and the end of the TLAS gives STACK_OVERFLOW
  // instead of MISS.
  task automatic case_blas_at_limit();
    localparam int S = 26;
    localparam int TAG = 'h2626;
    localparam int USER = 'h626;
    int base;
    base = limit_node(S, 'hF000);
    send_new(S, node_ref(base), '0, '0, F_10, TAG);
    expect_op(start_op(S, TAG));
    expect_hit(S, 1'b0, fresh(F_10));
    expect_push(fetch(S, FETCH_NODE, base, MODE_TLAS, .first(1'b1)));
    grow(S, 83, 0, 0);

    base = limit_node(S, 'hF100);
    send_box(S, 2, inst_ref('h260), node_ref(base));
    expect_op(push_op(S, 249, 1, node_ref(base)));
    expect_push(fetch(S, FETCH_INST, 'h130, MODE_TLAS));
    send_xform(S, XF_ENTER, node_ref(base + 'h10), 'h260, USER);
    expect_op(enter_op(S, 250, 1'b1));
    expect_push(fetch(S, FETCH_NODE, base + 'h10, MODE_BLAS, .express(1'b1)));

    send_box(S, 3, node_ref(base + 'h20), node_ref(base + 'h21), node_ref(base + 'h22));
    expect_push(fetch(S, FETCH_NODE, base + 'h20, MODE_BLAS));
    send_box(S, 0);
    expect_op(leave_op(S, 256, 1'b0));
    expect_push(fetch(S, FETCH_NODE, base, MODE_TLAS, .express(1'b1)));

    shrink(S, 0, 249, 249);
    send_box(S, 0);
    expect_done(final_done(S, TAG, ST_STACK_OVERFLOW));
    expect_quiet("BLAS at the stack limit");
  endtask

  // EIGHT-CHILD RESULTS
  // The model follows one ray at a time: its stack, and whether it dropped a
  // push at the limit of 256 entries.
  localparam int STACK_ENTRIES = 256;

  child_ref_t model_stack[$];
  bit model_marked;
  bit model_ended;  // the final response of the ray has been checked

  function automatic bit taken(child_ref_t child, ray_flags_t flags);
    return !((child[31:30] == 2'd1) && flags[RF_SKIP_TRIANGLES]) &&
        !((child[31:30] == 2'd2) && flags[RF_SKIP_PROCEDURAL]);
  endfunction

  // Fetch of a node, triangle leaf or instance reference
  function automatic sched_push_t fetch_of(int slot, child_ref_t child, mode_e mode,
                                           logic express = 1'b0, logic first = 1'b0);
    case (child[31:30])
      2'd0:
      return fetch(slot, FETCH_NODE, int'(child[28:0]), mode, .express(express), .first(first),
                   .wide(child[29]));
      2'd1:
      return fetch(slot, FETCH_TRI, int'(child[27:0]), mode, .mask((child[29:28] == 2'd0) ? 2'b01 :
                                                                     2'b11), .express(express),
                   .first(first));
      default:
      if (child[29]) begin
        return fetch(slot, FETCH_INST, int'(child[28:0]), mode, .motion(1'b1), .express(express),
                     .first(first));
      end else begin
        return fetch(slot, FETCH_INST, int'(child[28:1]), mode, .half(child[0]), .express(express),
                     .first(first));
      end
    endcase
  endfunction

  task automatic model_start(int slot, child_ref_t root, ray_flags_t flags, int tag);
    model_stack.delete();
    model_marked = 1'b0;
    model_ended  = 1'b0;
    send_new(slot, root, flags, '0, F_10, tag);
    expect_op(start_op(slot, tag));
    expect_hit(slot, 1'b0, fresh(F_10));
    expect_push(fetch_of(slot, root, MODE_TLAS, .first(1'b1)));
  endtask

  // After a result with nothing to take: the next entry, or the end of the
  // TLAS.
  task automatic model_pop(int slot, int tag);
    if (model_stack.size() == 0) begin
      expect_done(final_done(slot, tag, model_marked ? ST_STACK_OVERFLOW : ST_MISS));
      model_ended = 1'b1;
    end else begin
      expect_op(pop_op(slot, model_stack.size()));
      expect_push(fetch_of(slot, model_stack.pop_back(), MODE_TLAS));
    end
  endtask

  // A box result in TLAS mode. The nearest child left after the filters is
  // taken, and the others are pushed farthest first while they fit.
  task automatic model_box(int slot, int tag, ray_flags_t flags, child_ref_t children[$]);
    child_ref_t kept[$];
    child_ref_t pushes[$];
    int depth;
    foreach (children[i]) if (taken(children[i], flags)) kept.push_back(children[i]);
    send_wide_box(slot, children);
    if (kept.size() == 0) begin
      model_pop(slot, tag);
      return;
    end
    depth = model_stack.size();
    for (int k = 0; k < kept.size() - 1; k++) begin
      if (depth + k < STACK_ENTRIES) pushes.push_back(kept[kept.size()-1-k]);
      else model_marked = 1'b1;
    end
    if (pushes.size() != 0) expect_op(push_list_op(slot, depth, pushes));
    foreach (pushes[k]) model_stack.push_back(pushes[k]);
    expect_push(fetch_of(slot, kept[0], MODE_TLAS));
  endtask

  // Empty results until the ray ends.
  task automatic model_unwind(int slot, int tag);
    while (model_stack.size() != 0) begin
      send_box(slot, 0);
      model_pop(slot, tag);
    end
    send_box(slot, 0);
    model_pop(slot, tag);
  endtask

  // A child of the given kind (wide node, FP32 node, triangle leaf or
  // procedural leaf), at a line drawn from the slot's own range
  function automatic child_ref_t draw_child(int slot, int kind);
    int line;
    line = slot * 'h10000 + $urandom_range(0, 'hFFFF);
    case (kind)
      0: return wide_ref(line);
      1: return node_ref(line);
      2: return tri_ref($urandom_range(1, 4), line);
      default: return proc_ref(line);
    endcase
  endfunction

  // Every count from 0 to 8 with the skip filters: triangles dropped, then
  // procedural leaves, then both, with nodes of both formats kept.
  task automatic case_wide_counts();
    localparam ray_flags_t SKIP_TRI = 16'(1 << RF_SKIP_TRIANGLES);
    localparam ray_flags_t SKIP_PROC = 16'(1 << RF_SKIP_PROCEDURAL);
    ray_flags_t flags;
    int slot;
    int tag;
    int counts[$];
    int kinds[$];
    counts = {1, 2, 3, 4, 5, 6, 7, 8, 0, 8, 8, 3, 0, 0, 7, 8, 1, 6, 8, 5, 8, 2, 8, 4, 8, 7, 8};
    for (int run = 0; run < 3; run++) begin
      slot  = 50 + run;
      tag   = 'h5000 + run;
      flags = (run == 0) ? SKIP_TRI : (run == 1) ? SKIP_PROC : (SKIP_TRI | SKIP_PROC);
      // both node formats, and the leaf kinds that this run drops
      kinds = (run == 0) ? '{0, 1, 2} : (run == 1) ? '{0, 1, 3} : '{0, 1, 2, 3};
      model_start(slot, wide_ref(slot * 'h10000), flags, tag);
      foreach (counts[n]) begin
        child_ref_t children[$];
        // A drawn box can leave nothing on an empty stack, which ends the
        // ray, so the counts after it go to a new ray in the same slot.
        if (model_ended) begin
          expect_quiet($sformatf("eight children, run %0d, ray 0x%0h ended", run, tag));
          free_slot(slot);
          tag = tag + 'h100;
          model_start(slot, wide_ref(slot * 'h10000), flags, tag);
        end
        children.delete();
        for (int i = 0; i < counts[n]; i++) begin
          children.push_back(draw_child(slot, kinds[$urandom_range(0, kinds.size()-1)]));
        end
        model_box(slot, tag, flags, children);
      end
      if (!model_ended) model_unwind(slot, tag);
      expect_quiet($sformatf("eight children, run %0d", run));
    end
  endtask

  // Seven pushes at depths 249 to 256: those past 256 entries are dropped,
  // the farthest kept, and the ray ends with STACK_OVERFLOW at its first
  // hit unless nothing was dropped.
  task automatic case_wide_limit();
    localparam ray_flags_t FIRST_HIT = 16'(1 << RF_TERMINATE_ON_FIRST_HIT);
    for (int target = 249; target <= 256; target++) begin
      int slot;
      int tag;
      child_ref_t children[$];
      slot = 60 + target - 249;
      tag  = 'h6000 + target;
      model_start(slot, wide_ref(slot * 'h10000), FIRST_HIT, tag);
      while (model_stack.size() < target) begin
        int pushes;
        pushes = target - model_stack.size();
        if (pushes > PUSH_MAX) pushes = PUSH_MAX;
        children.delete();
        for (int i = 0; i <= pushes; i++) begin
          children.push_back(((i + model_stack.size()) % 3 == 0) ?
                             wide_ref(slot * 'h10000 + 'h100 + model_stack.size() * 8 + i) :
                             node_ref(slot * 'h10000 + 'h100 + model_stack.size() * 8 + i));
        end
        model_box(slot, tag, FIRST_HIT, children);
      end

      children.delete();
      children.push_back(tri_ref(1, slot * 'h10000 + 'hF000));
      for (int i = 1; i < BOX_LANES; i++) begin
        children.push_back((i % 2 == 0) ? wide_ref(slot * 'h10000 + 'hF000 + i) :
                           node_ref(slot * 'h10000 + 'hF000 + i));
      end
      model_box(slot, tag, FIRST_HIT, children);
      checks++;
      if (model_marked != (target > STACK_ENTRIES - PUSH_MAX))
        fail($sformatf("limit model: depth %0d marked %0d", target, model_marked));
      send_tri(slot, 1'b1, tri_found(F_2, F_0_5, F_0_5, target, 1'b1), 1'b1, 1'b0, 1'b0, '0);
      expect_hit(slot, 1'b1, tri_fields(F_2, F_0_5, F_0_5, target, 1'b1));
      expect_done(final_done(slot, tag, model_marked ? ST_STACK_OVERFLOW : ST_HIT));
      expect_quiet($sformatf("seven pushes at depth %0d", target));
    end
  endtask

  // The format bit from every source of a node reference: the TLAS root, a
  // child, a stack entry, a BLAS root and the continuation. The line is bits
  // 28:0 of the reference in each case.
  task automatic case_wide_refs();
    localparam int S = 70;
    localparam int TAG = 'h7070;
    localparam int USER = 'h707;
    localparam int TOP_LINE = 'h1FFF_FFFF;
    send_new(S, wide_ref('h0ABC_DEF0), '0, '0, F_10, TAG);
    expect_op(start_op(S, TAG));
    expect_hit(S, 1'b0, fresh(F_10));
    expect_push(fetch(S, FETCH_NODE, 'h0ABC_DEF0, MODE_TLAS, .first(1'b1), .wide(1'b1)));

    send_box(S, 4, inst_ref('h1_0000), wide_ref('h0123_4567), node_ref(TOP_LINE),
             wide_ref(TOP_LINE));
    expect_op(push_op(S, 0, 3, wide_ref(TOP_LINE), node_ref(TOP_LINE), wide_ref('h0123_4567)));
    expect_push(fetch(S, FETCH_INST, 'h8000, MODE_TLAS));

    send_xform(S, XF_ENTER, wide_ref('h1555_5555), 'h1_0000, USER);
    expect_op(enter_op(S, 3, 1'b1));
    expect_push(fetch(S, FETCH_NODE, 'h1555_5555, MODE_BLAS, .express(1'b1), .wide(1'b1)));

    send_box(S, 0);
    expect_op(leave_op(S, 8, 1'b0));
    expect_push(fetch(S, FETCH_NODE, 'h0123_4567, MODE_TLAS, .express(1'b1), .wide(1'b1)));

    send_box(S, 0);
    expect_op(pop_op(S, 2));
    expect_push(fetch(S, FETCH_NODE, TOP_LINE, MODE_TLAS));

    send_box(S, 0);
    expect_op(pop_op(S, 1));
    expect_push(fetch(S, FETCH_NODE, TOP_LINE, MODE_TLAS, .wide(1'b1)));

    send_ferr(S, ST_WINDOW, TOP_LINE);
    begin
      done_t expected;
      expected = final_done(S, TAG, ST_WINDOW);
      expected.info = 32'(TOP_LINE);
      expect_done(expected);
    end
    expect_quiet("node formats");
  endtask

  // A bad transform result that waits at the FIFO head while traversal
  // control is held is logged once, when it is decided, and so is the one
  // decided before it.
  task automatic case_held_transform();
    localparam int USER = 'h808;
    send_new(80, inst_ref('h200), '0, '0, F_10, 'h8080);
    expect_op(start_op(80, 'h8080));
    expect_hit(80, 1'b0, fresh(F_10));
    expect_push(fetch(80, FETCH_INST, 'h100, MODE_TLAS, .first(1'b1)));
    send_new(81, inst_ref('h202), '0, '0, F_10, 'h8181);
    expect_op(start_op(81, 'h8181));
    expect_hit(81, 1'b0, fresh(F_10));
    expect_push(fetch(81, FETCH_INST, 'h101, MODE_TLAS, .first(1'b1)));

    send_xform(80, XF_BAD, node_ref('h8000), 'h200, USER);
    expect_err('{code: ST_BAD_MATRIX, slot: slot_t'(80), tag: tag_t'('h8080), info: 32'h200});
    expect_done(final_done(80, 'h8080, ST_MISS));

    hold_force <= 1'b1;
    send_xform(81, XF_BAD, node_ref('h8100), 'h202, USER);
    repeat (12) @(posedge clk);
    checks++;
    if (seen_err.size() != 0 || seen_done.size() != 0) fail("held transform: decided while held");
    hold_force <= 1'b0;
    expect_err('{code: ST_BAD_MATRIX, slot: slot_t'(81), tag: tag_t'('h8181), info: 32'h202});
    expect_done(final_done(81, 'h8181, ST_MISS));
    expect_quiet("held transform");
  endtask

  // A pop whose block is still in flight parks the ray without holding up
  // others, and the wake brings the entry.
  task automatic case_parked_pop();
    localparam int S = 18;
    localparam int TAG = 'h1818;
    send_new(S, node_ref('h18000), '0, '0, F_10, TAG);
    expect_op(start_op(S, TAG));
    expect_hit(S, 1'b0, fresh(F_10));
    expect_push(fetch(S, FETCH_NODE, 'h18000, MODE_TLAS, .first(1'b1)));
    grow(S, 7, 0, 0);  // depth 21, block 0 spilled
    repeat (2 * MEMORY_DELAY) @(posedge clk);
    r_stop = 1;
    shrink(S, 0, 21, 13);  // down to depth 8, block 0 in flight
    send_box(S, 0);
    expect_op(pop_op(S, 8));
    repeat (30) @(posedge clk);
    checks++;
    if (seen_push.size() != 0) fail("parked pop: fetch before the landing");
    r_stop = 0;
    expect_op(retry_op(S, 7));
    expect_push(fetch(S, FETCH_NODE, S * 'h10000 + 'h100 * 2 + 2, MODE_TLAS));
    shrink(S, 0, 7, 7);
    send_box(S, 0);
    expect_done(final_done(S, TAG, ST_MISS));
    expect_quiet("parked pop");
  endtask

  // A spill write error ends the ray at its next step with AXI_WRITE.
  task automatic case_spill_fault();
    localparam int S = 19;
    localparam int TAG = 'h1919;
    send_new(S, node_ref('h19000), '0, '0, F_10, TAG);
    expect_op(start_op(S, TAG));
    expect_hit(S, 1'b0, fresh(F_10));
    expect_push(fetch(S, FETCH_NODE, 'h19000, MODE_TLAS, .first(1'b1)));
    b_fail_next = 1;
    grow(S, 6, 0, 0);  // depth 18, the spill of block 0 fails
    repeat (2 * MEMORY_DELAY) @(posedge clk);
    checks++;
    if (slot_fault[S] != FAULT_WRITE) fail("spill fault: not recorded");
    send_box(S, 2, node_ref('h19900), node_ref('h19901));
    expect_done(final_done(S, TAG, ST_AXI_WRITE));
    expect_quiet("spill fault");
  endtask

  // The continuation is off chip at BLAS entry, so the stack keeps it and
  // the BLAS exit waits for it.
  task automatic case_held_continuation();
    localparam int S = 21;
    localparam int TAG = 'h2121;
    localparam int USER = 'h777;
    send_new(S, node_ref('h21000), '0, '0, F_10, TAG);
    expect_op(start_op(S, TAG));
    expect_hit(S, 1'b0, fresh(F_10));
    expect_push(fetch(S, FETCH_NODE, 'h21000, MODE_TLAS, .first(1'b1)));
    grow(S, 6, 0, 0, inst_ref('h90), 2);  // depth 18, depth 8 holds an instance
    repeat (2 * MEMORY_DELAY) @(posedge clk);
    r_stop = 1;
    shrink(S, 0, 18, 9);  // down to depth 9, block 0 in flight
    send_box(S, 0);
    expect_op(pop_op(S, 9));
    expect_push(fetch(S, FETCH_INST, 'h48, MODE_TLAS));
    send_xform(S, XF_ENTER, node_ref('h21A00), 'h90, USER);
    expect_op(enter_op(S, 8, 1'b1));
    expect_push(fetch(S, FETCH_NODE, 'h21A00, MODE_BLAS, .express(1'b1)));
    send_box(S, 0);
    expect_op(leave_op(S, 8, 1'b1));
    repeat (30) @(posedge clk);
    checks++;
    if (seen_push.size() != 0) fail("held continuation: BLAS exit did not wait");
    r_stop = 0;
    expect_op(retry_op(S, 7));
    expect_push(fetch(S, FETCH_NODE, S * 'h10000 + 'h100 * 2 + 2, MODE_TLAS, .express(1'b1)));
    shrink(S, 0, 7, 7);
    send_box(S, 0);
    expect_done(final_done(S, TAG, ST_MISS));
    expect_quiet("held continuation");
  endtask

  initial begin
    // The reset must fall after time 0, or a random start value of 0 gives
    // no edge and the asynchronous resets wait for the first clock edge.
    rst_n = 1'b1;
    hold_force <= 1'b0;
    b_fail_next = 1'b0;
    r_stop = 1'b0;
    visit_limit = 4096;
    new_valid = 1'b0;
    new_ray = '0;
    ferr_valid = 1'b0;
    ferr = '0;
    cmd_valid = 1'b0;
    cmd = '0;
    #1 rst_n = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    case_box_and_leaf();
    case_triangle_candidates();
    case_commit_then_candidate();
    case_procedural();
    case_visit_limit();
    case_visit_limit_reread();
    case_instances();
    case_instance_edges();
    case_stack_limit();
    case_overflow_commits();
    case_overflow_errors();
    case_blas_at_limit();
    case_endings();
    case_busy();
    case_parked_pop();
    case_spill_fault();
    case_held_continuation();
    case_held_transform();
    case_wide_refs();
    case_wide_counts();
    case_wide_limit();

    checks++;
    if (stack_log_events != 0) fail($sformatf("%0d stack log events", stack_log_events));

    checks++;
    if (new_accepted == 0 || new_counted != new_accepted || new_unpushed == 0) begin
      fail($sformatf("%0d new rays accepted, %0d counted, %0d of them without a push", new_accepted,
                     new_counted, new_unpushed));
    end
    $display("new rays: %0d accepted, %0d counted, %0d without a push", new_accepted, new_counted,
             new_unpushed);

    checks++;
    if (box_credits != sent_box || tri_credits != sent_tri || xform_credits != sent_xform) begin
      fail($sformatf(
           "credits box %0d/%0d tri %0d/%0d xform %0d/%0d",
           box_credits,
           sent_box,
           tri_credits,
           sent_tri,
           xform_credits,
           sent_xform
           ));
    end
    if (errors == 0) begin
      $display("PASS tb_trav: %0d checks", checks);
    end else begin
      $display("FAIL tb_trav: %0d errors in %0d checks", errors, checks);
      $fatal(1);
    end
    $finish;
  end

endmodule
