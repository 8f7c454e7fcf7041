// Traversal control: takes pipe results, resumes and new rays, and decides each ray's next step.
module xrt_trav
  import xrt_fp_pkg::*;
  import xrt_pkg::*;
  import xrt_trav_pkg::*;
#(
    parameter  xrt_cfg_t CFG   = XRT_CFG_DEFAULT,
    localparam int       SLOTS = CFG.num_slots
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic         [VISIT_W-1:0] visit_limit,
    // new rays
    input  logic                       new_valid,
    output logic                       new_ready,
    input  new_ray_t                   new_ray,
    // pipe results
    input  logic                       box_valid,
    input  box_out_t                   box_out,
    output logic                       box_credit,
    input  logic                       tri_valid,
    input  tri_out_t                   tri_out,
    output logic                       tri_credit,
    input  logic                       xform_valid,
    input  xform_out_t                 xform_out,
    output logic                       xform_credit,
    // fetch endings
    input  logic                       ferr_valid,
    output logic                       ferr_ready,
    input  fetch_err_t                 ferr,
    // resume commands
    input  logic                       cmd_valid,
    output logic                       cmd_ready,
    input  resume_cmd_t                cmd,
    // scheduler
    output logic                       push_valid,
    output sched_push_t                push,
    output logic                       new_ray_valid,
    // stack
    output logic                       stack_op_valid,
    output stack_op_t                  stack_op,
    input  logic                       stack_rsp_valid,
    input  stack_rsp_t                 stack_rsp,
    input  logic                       wake_valid,
    output logic                       wake_ready,
    input  stack_wake_t                wake,
    input  logic                       stack_hold,
    input  stack_fault_e [  SLOTS-1:0] slot_fault,
    output logic                       stack_end_valid,
    output stack_end_t                 stack_end,
    // ray state store
    output logic                       hit_wr_valid,
    output slot_t                      hit_wr_slot,
    output hit_rec_t                   hit_wr,
    // return unit and log
    output logic                       done_valid,
    output done_t                      done,
    output logic                       err_valid,
    output err_event_t                 err
);

  localparam int INDEX_W = $clog2(SLOTS);
  localparam int COUNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam int STARVE_LIMIT = 7;  // a waiting new ray or resume goes first on its 8th cycle

  // RESULT FIFOS
  logic box_head_valid;
  logic box_take;
  box_out_t box_head;
  logic tri_head_valid;
  logic tri_take;
  tri_out_t tri_head;
  logic xform_head_valid;
  logic xform_take;
  xform_out_t xform_head;

  xrt_trav_fifo #(
      .T    (box_out_t),
      .DEPTH(CFG.box_fifo_depth)
  ) u_box_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (box_valid),
      .in_data  (box_out),
      .out_valid(box_head_valid),
      .out_ready(box_take),
      .out_data (box_head)
  );

  xrt_trav_fifo #(
      .T        (tri_out_t),
      .DEPTH    (CFG.tri_fifo_depth),
      .FORCE_RAM(1'b1)
  ) u_tri_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (tri_valid),
      .in_data  (tri_out),
      .out_valid(tri_head_valid),
      .out_ready(tri_take),
      .out_data (tri_head)
  );

  xrt_trav_fifo #(
      .T    (xform_out_t),
      .DEPTH(CFG.xform_fifo_depth)
  ) u_xform_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (xform_valid),
      .in_data  (xform_out),
      .out_valid(xform_head_valid),
      .out_ready(xform_take),
      .out_data (xform_head)
  );

  // ARBITRATION
  logic [COUNT_W-1:0] queue_count;
  logic t1_valid;
  logic [STACK_LATENCY:0] carry_valid;
  logic [COUNT_W-1:0] pending_pops;
  logic stall;
  logic [2:0] new_wait;
  logic [2:0] cmd_wait;
  logic new_force;
  logic cmd_force;
  logic [1:0] pipe_req;
  logic [1:0] pipe_grant;
  logic pipe_index;
  logic pipe_take;
  logic grant_valid;
  action_e grant_action;
  slot_t grant_slot;

  always_comb begin
    pending_pops = '0;
    for (int i = 0; i <= STACK_LATENCY; i++) begin
      pending_pops = pending_pops + COUNT_W'(carry_valid[i]);
    end
  end

  // Every granted action may add one queue entry, so grant only while the
  // queue has room for it and for everything already in flight.
  assign stall = ((32'(queue_count) + 32'(t1_valid) + 32'(pending_pops)) >= QUEUE_DEPTH) ||
      stack_hold;
  assign new_force = new_valid && (new_wait == 3'(STARVE_LIMIT));
  assign cmd_force = cmd_valid && (cmd_wait == 3'(STARVE_LIMIT));

  assign pipe_req = (stall || new_force || cmd_force || ferr_valid || wake_valid || xform_head_valid) ?
      2'b00 : {tri_head_valid, box_head_valid};

  xrt_rr_arb #(
      .N(2)
  ) u_pipe_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (pipe_req),
      .advance    (pipe_take),
      .grant      (pipe_grant),
      .grant_index(pipe_index)
  );

  assign pipe_take = pipe_grant != '0;

  always_comb begin
    grant_valid  = !stall;
    grant_action = ACT_NEW;
    if (new_force) begin
      grant_action = ACT_NEW;
    end else if (cmd_force) begin
      grant_action = ACT_CMD;
    end else if (ferr_valid) begin
      grant_action = ACT_FERR;
    end else if (wake_valid) begin
      grant_action = ACT_WAKE;
    end else if (xform_head_valid) begin
      grant_action = ACT_XFORM;
    end else if (pipe_take) begin
      grant_action = pipe_index ? ACT_TRI : ACT_BOX;
    end else if (cmd_valid) begin
      grant_action = ACT_CMD;
    end else if (new_valid) begin
      grant_action = ACT_NEW;
    end else begin
      grant_valid = 1'b0;
    end

    unique case (grant_action)
      ACT_FERR:  grant_slot = ferr.slot;
      ACT_XFORM: grant_slot = xform_head.slot;
      ACT_BOX:   grant_slot = box_head.slot;
      ACT_TRI:   grant_slot = tri_head.slot;
      ACT_CMD:   grant_slot = cmd.slot;
      ACT_WAKE:  grant_slot = wake.slot;
      default:   grant_slot = new_ray.slot;
    endcase
  end

  assign xform_take = grant_valid && (grant_action == ACT_XFORM);
  assign box_take   = grant_valid && (grant_action == ACT_BOX);
  assign tri_take   = grant_valid && (grant_action == ACT_TRI);

  // The ready ports are formed from the requests directly rather than from
  // the grant, which keeps them a few gates from their inputs. The arbiter
  // grants whenever a pipe result waits, so they equal the grant.
  logic results_waiting;

  assign results_waiting = xform_head_valid || box_head_valid || tri_head_valid;
  assign ferr_ready = !stall && !new_force && !cmd_force && ferr_valid;
  assign wake_ready = !stall && !new_force && !cmd_force && !ferr_valid && wake_valid;
  assign cmd_ready = !stall && !new_force && cmd_valid &&
      (cmd_force || (!ferr_valid && !wake_valid && !results_waiting));
  assign new_ready = !stall && new_valid &&
      (new_force || (!cmd_force && !ferr_valid && !wake_valid && !results_waiting && !cmd_valid));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      new_wait <= '0;
      cmd_wait <= '0;
      box_credit <= 1'b0;
      tri_credit <= 1'b0;
      xform_credit <= 1'b0;
    end else begin
      new_wait <= (new_valid && !new_ready && (new_wait != 3'(STARVE_LIMIT))) ? new_wait + 1'b1 :
          (new_valid && !new_ready) ? new_wait : '0;
      cmd_wait <= (cmd_valid && !cmd_ready && (cmd_wait != 3'(STARVE_LIMIT))) ? cmd_wait + 1'b1 :
          (cmd_valid && !cmd_ready) ? cmd_wait : '0;
      box_credit <= box_take;
      tri_credit <= tri_take;
      xform_credit <= xform_take;
    end
  end

  // BOX PLAN
  // The skip filters and the push order of a box result are settled while it
  // waits at the FIFO head, so the decide stage only places the pushes. The
  // skip flags are copied per slot when a new ray is decided, long before its
  // first box result.
  logic [SLOTS-1:0] skip_tri;
  logic [SLOTS-1:0] skip_proc;
  ray_flags_t box_flags;
  box_plan_t box_plan;

  always_comb begin
    box_flags = '0;
    box_flags[RF_SKIP_TRIANGLES] = skip_tri[box_head.slot[INDEX_W-1:0]];
    box_flags[RF_SKIP_PROCEDURAL] = skip_proc[box_head.slot[INDEX_W-1:0]];
    box_plan = plan_box(box_head, box_flags);
  end

  // DECIDE STAGE REGISTERS
  action_e t1_action;
  fetch_err_t t1_ferr;
  xform_out_t t1_xform;
  box_plan_t t1_box;
  tri_out_t t1_tri;
  resume_cmd_t t1_cmd;
  new_ray_t t1_new;
  stack_wake_t t1_wake;
  stack_fault_e t1_fault;
  logic t1_cont_held;
  logic [SLOTS-1:0] cont_held;  // the stack holds the continuation of the ray

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      t1_valid  <= 1'b0;
      t1_action <= ACT_NEW;
    end else begin
      t1_valid  <= grant_valid;
      t1_action <= grant_action;
    end
  end

  // Every input is taken each cycle, and the decide stage reads only the one
  // that its action names. Load enables from the grant would put some 1,000
  // flops behind the ready ports.
  always_ff @(posedge clk) begin
    t1_ferr <= ferr;
    t1_xform <= xform_head;
    t1_box <= box_plan;
    t1_tri <= tri_head;
    t1_cmd <= cmd;
    t1_new <= new_ray;
    t1_wake <= wake;
    t1_fault <= slot_fault[grant_slot[INDEX_W-1:0]];
    t1_cont_held <= cont_held[grant_slot[INDEX_W-1:0]];
  end

  // CONTEXT RAMS
  ctx_main_t main_rd;
  ctx_next_t next_rd;
  child_ref_t cont_rd;
  logic main_wr_en;
  slot_t main_wr_slot;
  ctx_main_t main_wr;
  logic queue_valid;
  out_rec_t queue_out;
  logic cont_wr_en;
  slot_t cont_wr_slot;

  xrt_ram_1r1w #(
      .WORDS(SLOTS),
      .BITS ($bits(ctx_main_t))
  ) u_main_ram (
      .clk  (clk),
      .ren  (grant_valid),
      .raddr(grant_slot[INDEX_W-1:0]),
      .rdata(main_rd),
      .wen  (main_wr_en),
      .waddr(main_wr_slot[INDEX_W-1:0]),
      .wdata(main_wr)
  );

  xrt_ram_1r1w #(
      .WORDS(SLOTS),
      .BITS ($bits(ctx_next_t))
  ) u_next_ram (
      .clk  (clk),
      .ren  (grant_valid),
      .raddr(grant_slot[INDEX_W-1:0]),
      .rdata(next_rd),
      .wen  (queue_valid),
      .waddr(queue_out.slot[INDEX_W-1:0]),
      .wdata(queue_out.next)
  );

  xrt_ram_1r1w #(
      .WORDS(SLOTS),
      .BITS ($bits(child_ref_t))
  ) u_cont_ram (
      .clk  (clk),
      .ren  (grant_valid),
      .raddr(grant_slot[INDEX_W-1:0]),
      .rdata(cont_rd),
      .wen  (cont_wr_en),
      .waddr(cont_wr_slot[INDEX_W-1:0]),
      .wdata(stack_rsp.entry)
  );

  // DECIDE
  logic hit_en;
  hit_rec_t hit_data;
  logic op_en;
  stack_op_t op_data;
  logic rec_en;
  out_rec_t rec;
  logic carry_en;
  pop_carry_t carry;
  logic event_en;
  err_event_t event_data;

  xrt_trav_decide #(
      .CFG(CFG)
  ) u_decide (
      .valid       (t1_valid),
      .action      (t1_action),
      .ferr        (t1_ferr),
      .xform       (t1_xform),
      .box         (t1_box),
      .triangle    (t1_tri),
      .cmd         (t1_cmd),
      .new_ray     (t1_new),
      .wake        (t1_wake),
      .fault       (t1_fault),
      .cont_held   (t1_cont_held),
      .main_rd     (main_rd),
      .next_rd     (next_rd),
      .cont_rd     (cont_rd),
      .visit_limit (visit_limit),
      .main_wr_en  (main_wr_en),
      .main_wr_slot(main_wr_slot),
      .main_wr     (main_wr),
      .hit_wr_en   (hit_en),
      .hit_wr      (hit_data),
      .stack_op_en (op_en),
      .stack_op    (op_data),
      .rec_en      (rec_en),
      .rec         (rec),
      .carry_en    (carry_en),
      .carry       (carry),
      .err_en      (event_en),
      .err         (event_data)
  );

  // The hit record is written in the decide cycle, like the context, so a
  // response or fetch that leaves the queue a cycle later reads the new hit.
  assign hit_wr_valid = hit_en;
  assign hit_wr_slot  = main_wr_slot;
  assign hit_wr       = hit_data;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stack_op_valid <= 1'b0;
      err_valid      <= 1'b0;
    end else begin
      stack_op_valid <= op_en;
      err_valid      <= event_en;
    end
  end

  always_ff @(posedge clk) begin
    stack_op <= op_data;
    err      <= event_data;
  end

  // POP LANDING
  // The carried context waits beside the ring read, so its last stage lines
  // up with the stack response. A continuation lands three cycles after its
  // BLAS entry, well before the resume of a procedural BLAS root can return
  // through the return unit and the shader.
  pop_carry_t [STACK_LATENCY:0] carry_stage;
  pop_carry_t landing;
  next_step_t pop_step;
  logic pop_rec_en;
  out_rec_t pop_rec;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      carry_valid <= '0;
    end else begin
      carry_valid <= {carry_valid[STACK_LATENCY-1:0], carry_en};
    end
  end

  always_ff @(posedge clk) begin
    carry_stage <= {carry_stage[STACK_LATENCY-1:0], carry};
  end

  assign landing = carry_stage[STACK_LATENCY];

  xrt_trav_next u_pop_next (
      .slot       (landing.slot),
      .target     (stack_rsp.entry),
      .mode       (landing.mode),
      .leaf_line  (1'b0),
      .tri_keep   (2'b11),
      .reread     (1'b0),
      .visits     (landing.visits),
      .visit_limit(visit_limit),
      .step       (pop_step)
  );

  assign cont_wr_en   = carry_valid[STACK_LATENCY] && landing.capture && stack_rsp.popped;
  assign cont_wr_slot = landing.slot;
  assign pop_rec_en   = carry_valid[STACK_LATENCY] && !landing.capture && stack_rsp.popped;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      skip_tri  <= '0;
      skip_proc <= '0;
    end else if (t1_valid && (t1_action == ACT_NEW)) begin
      skip_tri[t1_new.slot[INDEX_W-1:0]]  <= t1_new.flags[RF_SKIP_TRIANGLES];
      skip_proc[t1_new.slot[INDEX_W-1:0]] <= t1_new.flags[RF_SKIP_PROCEDURAL];
    end
  end

  // A continuation that was off chip at BLAS entry stays with the stack,
  // and the BLAS exit asks for it there.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cont_held <= '0;
    end else begin
      if (main_wr_en && !main_wr.cont_valid) begin
        cont_held[main_wr_slot[INDEX_W-1:0]] <= 1'b0;
      end
      if (carry_valid[STACK_LATENCY] && landing.capture && stack_rsp.parked) begin
        cont_held[landing.slot[INDEX_W-1:0]] <= 1'b1;
      end
    end
  end

  always_comb begin
    pop_rec = '0;
    pop_rec.slot = landing.slot;
    pop_rec.next.cur_ref = stack_rsp.entry;
    pop_rec.next.visits = pop_step.visits;
    pop_rec.push_en = pop_step.fetch;
    pop_rec.push.req = pop_step.req;
    pop_rec.push.express = landing.express;
    pop_rec.done_en = pop_step.finish || pop_step.cand;
    pop_rec.done.slot = landing.slot;
    pop_rec.done.tag = landing.tag;
    pop_rec.done.kind = pop_step.cand ? RESP_CANDIDATE : RESP_FINAL;
    pop_rec.done.status = pop_step.status;
    if (pop_step.cand) begin
      pop_rec.done.cand = with_instance(
        procedural_hit(
          landing.t_best, stack_rsp.entry
        ),
        landing.mode,
        landing.inst_id,
        landing.user_id
      );
    end
  end

  // OUTPUT QUEUE
  xrt_trav_queue #(
      .DEPTH(QUEUE_DEPTH)
  ) u_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in0_valid(rec_en),
      .in0      (rec),
      .in1_valid(pop_rec_en),
      .in1      (pop_rec),
      .out_valid(queue_valid),
      .out      (queue_out),
      .count    (queue_count)
  );

  assign push_valid            = queue_valid && queue_out.push_en;
  assign push                  = queue_out.push;
  assign new_ray_valid         = queue_valid && queue_out.new_ray;
  assign done_valid            = queue_valid && queue_out.done_en;
  assign done                  = queue_out.done;

  assign stack_end_valid       = done_valid && (queue_out.done.kind == RESP_FINAL);
  assign stack_end.slot        = queue_out.slot;
  assign stack_end.tag         = queue_out.done.tag;
  assign stack_end.fault_taken = queue_out.fault_taken;

`ifndef SYNTHESIS
  // ASSERTIONS
  // disable iff samples rst_n on the clock, which Verilator reports as a
  // synchronous use of the asynchronous reset
  /* verilator lint_off SYNCASYNCNET */
  localparam logic [DEPTH_W-1:0] STACK_LIMIT = DEPTH_W'(CFG.stack_limit);

  logic [SLOTS-1:0] fetch_out;  // a push is out and its result or ending is due
  logic [SLOTS-1:0] waiting;  // a candidate is out and its resume is due
  logic [1:0] owed[SLOTS];  // queue entries and ring landings still to come
  logic grant_result;

  assign grant_result = grant_valid && (grant_action inside {ACT_FERR, ACT_XFORM, ACT_BOX, ACT_TRI});

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_out <= '0;
      waiting   <= '0;
      for (int s = 0; s < SLOTS; s++) begin
        owed[s] <= '0;
      end
    end else begin
      if (grant_result) begin
        fetch_out[grant_slot[INDEX_W-1:0]] <= 1'b0;
      end
      if (push_valid) begin
        fetch_out[push.req.slot[INDEX_W-1:0]] <= 1'b1;
      end
      if (cmd_ready) begin
        waiting[cmd.slot[INDEX_W-1:0]] <= 1'b0;
      end
      if (done_valid && (done.kind == RESP_CANDIDATE)) begin
        waiting[done.slot[INDEX_W-1:0]] <= 1'b1;
      end
      for (int s = 0; s < SLOTS; s++) begin
        owed[s] <= owed[s]
            + 2'(rec_en && (main_wr_slot[INDEX_W-1:0] == INDEX_W'(s)))
            + 2'(carry_en && (main_wr_slot[INDEX_W-1:0] == INDEX_W'(s)))
            + 2'(pop_rec_en && (landing.slot[INDEX_W-1:0] == INDEX_W'(s)))
            - 2'(carry_valid[STACK_LATENCY] && (landing.slot[INDEX_W-1:0] == INDEX_W'(s)))
            - 2'(queue_valid && (queue_out.slot[INDEX_W-1:0] == INDEX_W'(s)));
      end
    end
  end

  // one operation per slot
  assert property (@(posedge clk) disable iff (!rst_n)
      push_valid |-> !fetch_out[push.req.slot[INDEX_W-1:0]] && !waiting[push.req.slot[INDEX_W-1:0]])
  else $error("slot %0d pushed while an operation is out", push.req.slot);

  assert property (@(posedge clk) disable iff (!rst_n)
      grant_result |-> fetch_out[grant_slot[INDEX_W-1:0]])
  else $error("result for slot %0d with no fetch out", grant_slot);

  assert property (@(posedge clk) disable iff (!rst_n) cmd_ready |-> waiting[cmd.slot[INDEX_W-1:0]])
  else $error("resume for slot %0d that waits for none", cmd.slot);

  // A fetch ending may meet the continuation landing of a ray that failed
  // its BLAS root, which touches nothing the ending reads.
  assert property (@(posedge clk) disable iff (!rst_n)
      grant_valid && (grant_action != ACT_FERR) |->
      (owed[grant_slot[INDEX_W-1:0]] == '0) && !(t1_valid && (main_wr_slot == grant_slot)))
  else $error("slot %0d taken again before its last step finished", grant_slot);

  assert property (@(posedge clk) disable iff (!rst_n) rec_en |-> rec.push_en || rec.done_en)
  else $error("decide stage queued an empty entry");

  assert property (@(posedge clk) disable iff (!rst_n) push_valid && push.first |-> new_ray_valid)
  else $error("first push of slot %0d without its new ray", push.req.slot);

  // ring landings
  assert property (@(posedge clk) disable iff (!rst_n)
      stack_rsp_valid == carry_valid[STACK_LATENCY])
  else $error("stack response out of step with the pop it answers");

  assert property (@(posedge clk) disable iff (!rst_n)
      stack_rsp_valid |-> (stack_rsp.popped != stack_rsp.parked) && (stack_rsp.slot == landing.slot))
  else $error("stack response for the wrong slot");

  // depth
  assert property (@(posedge clk) disable iff (!rst_n)
      main_wr_en |-> (main_wr.depth <= STACK_LIMIT) &&
      ((main_wr.mode == MODE_TLAS) || (main_wr.boundary <= main_wr.depth)))
  else $error("stack depth out of range");

  assert property (@(posedge clk) disable iff (!rst_n)
      stack_op_valid && stack_op.pop && !stack_op.retry && !stack_op.leave |->
      (stack_op.depth + DEPTH_W'(stack_op.push_count)) != '0)
  else $error("pop of an empty stack");

  // stack limit
  logic [SLOTS-1:0] marked;  // overflow mark last written for each slot

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      marked <= '0;
    end else if (main_wr_en) begin
      marked[main_wr_slot[INDEX_W-1:0]] <= main_wr.overflowed;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      stack_op_valid && !stack_op.start && !stack_op.enter |->
      (32'(stack_op.depth) + 32'(stack_op.push_count)) <= CFG.stack_limit)
  else $error("slot %0d pushed past the stack limit", stack_op.slot);

  assert property (@(posedge clk) disable iff (!rst_n)
      main_wr_en && (t1_action == ACT_NEW) |-> !main_wr.overflowed)
  else $error("new ray in slot %0d starts overflowed", main_wr_slot);

  assert property (@(posedge clk) disable iff (!rst_n)
      main_wr_en && main_wr.overflowed && !main_rd.overflowed |->
      (t1_action == ACT_BOX) && (main_wr.depth == STACK_LIMIT))
  else $error("slot %0d marked overflowed without a drop at the limit", main_wr_slot);

  assert property (@(posedge clk) disable iff (!rst_n)
      done_valid && (done.kind == RESP_FINAL) && marked[done.slot[INDEX_W-1:0]] |->
      (done.status != ST_HIT) && (done.status != ST_MISS))
  else $error("overflowed slot %0d ended with status %0d", done.slot, done.status);

  assert property (@(posedge clk) disable iff (!rst_n)
      done_valid && (done.kind == RESP_FINAL) && (done.status == ST_STACK_OVERFLOW) |->
      marked[done.slot[INDEX_W-1:0]])
  else $error("slot %0d ended with STACK_OVERFLOW without a dropped push", done.slot);

  // one log event per decided transform
  assert property (@(posedge clk) disable iff (!rst_n) err_valid |-> $past(t1_valid))
  else $error("log event of slot %0d from a cycle with no decision", err.slot);

  // box results and ring-aligned pushes
  function automatic logic [RING_ENTRIES-1:0] ring_span(logic [$clog2(RING_ENTRIES)-1:0] start,
                                                        logic [2:0] count);
    logic [  RING_ENTRIES-1:0] run;
    logic [2*RING_ENTRIES-1:0] shifted;
    run = (RING_ENTRIES'(1) << count) - 1'b1;
    shifted = (2 * RING_ENTRIES)'(run) << start;
    return shifted[RING_ENTRIES-1:0] | shifted[2*RING_ENTRIES-1:RING_ENTRIES];
  endfunction

  int marked_pushes;
  logic [RING_ENTRIES-1:0] expected_mask;

  assign marked_pushes = $countones(stack_op.push_mask);
  assign expected_mask = ring_span(stack_op.depth[$clog2(RING_ENTRIES)-1:0], stack_op.push_count);

  assert property (@(posedge clk) disable iff (!rst_n) box_valid |-> box_out.count <= 4'(BOX_LANES))
  else $error("box result for slot %0d with %0d children", box_out.slot, box_out.count);

  assert property (@(posedge clk) disable iff (!rst_n)
      stack_op_valid |-> (marked_pushes <= PUSH_MAX) && (marked_pushes == 32'(stack_op.push_count)))
  else
    $error(
        "slot %0d pushes %0d with mask %h", stack_op.slot, stack_op.push_count, stack_op.push_mask
    );

  assert property (@(posedge clk) disable iff (!rst_n)
      stack_op_valid |-> stack_op.push_mask == expected_mask)
  else
    $error("slot %0d push mask %h, expected %h", stack_op.slot, stack_op.push_mask, expected_mask);

  // arbitration
  logic [3:0] granted_ports;

  assign granted_ports = {4{grant_valid}} & {(grant_action == ACT_NEW), (grant_action == ACT_CMD),
                                             (grant_action == ACT_FERR), (grant_action == ACT_WAKE)};

  assert property (@(posedge clk) disable iff (!rst_n)
      {new_ready, cmd_ready, ferr_ready, wake_ready} == granted_ports)
  else $error("ready ports differ from the grant");

  assert property (@(posedge clk) disable iff (!rst_n) new_force && !stall |-> new_ready);
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(pipe_grant));
  assert property (@(posedge clk) disable iff (!rst_n)
      (pipe_grant != '0) |-> pipe_grant[pipe_index]);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
