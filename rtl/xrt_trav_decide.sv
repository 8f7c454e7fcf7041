// Second stage of traversal control: one action against the ray context it read.
module xrt_trav_decide
  import xrt_fp_pkg::*;
  import xrt_pkg::*;
  import xrt_trav_pkg::*;
#(
    parameter xrt_cfg_t CFG = XRT_CFG_DEFAULT
) (
    input  logic                       valid,
    input  action_e                    action,
    input  fetch_err_t                 ferr,
    input  xform_out_t                 xform,
    input  box_plan_t                  box,
    input  tri_out_t                   triangle,
    input  resume_cmd_t                cmd,
    input  new_ray_t                   new_ray,
    input  stack_wake_t                wake,
    input  stack_fault_e               fault,         // recorded by the stack for this ray
    input  logic                       cont_held,     // the stack holds the continuation
    input  ctx_main_t                  main_rd,
    input  ctx_next_t                  next_rd,
    input  child_ref_t                 cont_rd,
    input  logic         [VISIT_W-1:0] visit_limit,
    output logic                       main_wr_en,
    output slot_t                      main_wr_slot,
    output ctx_main_t                  main_wr,
    output logic                       hit_wr_en,
    output hit_rec_t                   hit_wr,
    output logic                       stack_op_en,
    output stack_op_t                  stack_op,
    output logic                       rec_en,
    output out_rec_t                   rec,
    output logic                       carry_en,
    output pop_carry_t                 carry,
    output logic                       err_en,
    output err_event_t                 err
);

  localparam logic [DEPTH_W-1:0] STACK_LIMIT = DEPTH_W'(CFG.stack_limit);
  localparam int OFFSET_W = $clog2(CFG.ring_depth / 2);
  localparam int RING_W = $clog2(RING_ENTRIES);

  // The instance flags reach the pipes through the object record instead.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [7:0] inst_flags_unused;
  /* verilator lint_on UNUSEDSIGNAL */
  assign inst_flags_unused = xform.inst_flags;

  // INTENT
  slot_t slot;
  ctx_main_t ctx;
  ctx_next_t cur;
  logic want_next;
  logic want_pop;
  logic want_end;
  logic want_cand_tri;
  logic enter_blas;
  logic ring_pop;
  logic retry;
  logic leave;
  logic leave_pop;
  logic fault_end;
  logic [DEPTH_W-1:0] tlas_top;
  status_e end_status;
  child_ref_t target;
  mode_e target_mode;
  logic target_line;
  logic [1:0] target_keep;
  logic target_reread;
  logic express;
  logic first;
  logic commit;
  hit_t commit_hit;
  logic [2:0] push_count;

  // box pushes against the stack limit
  logic push_drop;  // the nearest pushes would pass the limit
  logic [2:0] push_fit;
  logic [DEPTH_W-1:0] push_depth;

  // box pushes aligned to the ring
  logic [RING_ENTRIES-1:0] ring_mask;
  child_ref_t [RING_ENTRIES-1:0] ring_push;

  // resume
  logic proc_cand;
  logic proc_in_range;
  logic accepted;
  logic [1:0] remaining;

  // The limit is compared against the depth alone and the sum is formed
  // beside it, so no adder sits in front of the compare or the depth mux.
  always_comb begin
    push_drop  = main_rd.depth > (STACK_LIMIT - DEPTH_W'(box.push_wanted));
    push_fit   = push_drop ? 3'(STACK_LIMIT - main_rd.depth) : box.push_wanted;
    push_depth = push_drop ? STACK_LIMIT : main_rd.depth + DEPTH_W'(box.push_wanted);
  end

  // Push k lands at ring entry (depth + k) mod 16. Entries that take no push
  // stay zero.
  always_comb begin
    logic [RING_W-1:0] offset;
    for (int e = 0; e < RING_ENTRIES; e++) begin
      offset = RING_W'(e) - main_rd.depth[RING_W-1:0];
      ring_mask[e] = offset < RING_W'(push_fit);
      ring_push[e] = '0;
      for (int k = 0; k < PUSH_MAX; k++) begin
        if (ring_mask[e] && (offset == RING_W'(k))) begin
          ring_push[e] = box.push[k];
        end
      end
    end
  end

  always_comb begin
    proc_cand = ref_type(next_rd.cur_ref) == REF_PROC;
    proc_in_range = fp_le(main_rd.tmin, cmd.t) && fp_le(cmd.t, main_rd.t_best) &&
        (fp_lt(cmd.t, main_rd.t_best) || !main_rd.has_hit);
    // command code 3 acts as ignore
    accepted = ((cmd.cmd == CMD_ACCEPT) || (cmd.cmd == CMD_END)) && (!proc_cand || proc_in_range);

    // a triangle candidate clears itself and every triangle before it
    remaining = leaf_line_mask(next_rd.cur_ref, next_rd.leaf_line) &
        (main_rd.cand_index ? 2'b00 : 2'b10);
  end

  always_comb begin
    slot = '0;
    ctx = main_rd;
    cur = next_rd;
    want_next = 1'b0;
    want_pop = 1'b0;
    want_end = 1'b0;
    want_cand_tri = 1'b0;
    enter_blas = 1'b0;
    ring_pop = 1'b0;
    retry = 1'b0;
    leave = 1'b0;
    leave_pop = 1'b0;
    tlas_top = '0;
    end_status = ST_MISS;
    target = '0;
    target_mode = main_rd.mode;
    target_line = 1'b0;
    target_keep = 2'b11;
    target_reread = 1'b0;
    express = 1'b0;
    first = 1'b0;
    commit = 1'b0;
    commit_hit = '0;
    push_count = '0;
    err_en = 1'b0;
    err = '0;

    unique case (action)
      ACT_FERR: begin
        slot = ferr.slot;
        want_end = 1'b1;
        end_status = ferr.status;
      end

      ACT_XFORM: begin
        slot = xform.slot;
        if ((xform.result == XF_ENTER) && !ref_filtered(xform.blas_root, main_rd.flags)) begin
          enter_blas = 1'b1;
          want_next = 1'b1;
          target = xform.blas_root;
          target_mode = MODE_BLAS;
          express = 1'b1;
          ctx.mode = MODE_BLAS;
          ctx.inst_id = xform.inst_id;
          ctx.user_id = xform.user_id;
          // The BLAS starts at the next half boundary, so it never shares
          // a half with the TLAS top.
          ctx.cont_valid = main_rd.depth != '0;
          if (main_rd.depth != '0) begin
            tlas_top = main_rd.depth - 1'b1;
          end
          ctx.tlas_depth = tlas_top;
          ctx.depth = {
            tlas_top[DEPTH_W-1:OFFSET_W] + (DEPTH_W - OFFSET_W)'(tlas_top[OFFSET_W-1:0] != '0),
            OFFSET_W'(0)
          };
          ctx.boundary = ctx.depth;
        end else begin
          want_pop = 1'b1;
        end
        // The action register follows the grant even in a stalled cycle, so
        // the event is gated by valid like every other output.
        if (xform.result == XF_BAD) begin
          err_en   = valid;
          err.code = ST_BAD_MATRIX;
          err.slot = xform.slot;
          err.tag  = main_rd.tag;
          err.info = 32'(xform.inst_id);
        end
      end

      ACT_BOX: begin
        slot = box.slot;
        if (!box.any) begin
          want_pop = 1'b1;
        end else begin
          want_next = 1'b1;
          target = box.nearest;
          // farthest first, so a drop loses the nearest of the pushes
          push_count = push_fit;
          ctx.depth = push_depth;
          ctx.overflowed = main_rd.overflowed || push_drop;
        end
      end

      ACT_TRI: begin
        slot = triangle.slot;
        if (triangle.commit) begin
          commit = 1'b1;
          commit_hit = triangle_hit(triangle.commit_hit);
        end
        if (triangle.terminate) begin
          want_end   = 1'b1;
          end_status = ST_HIT;
        end else if (triangle.cand) begin
          want_cand_tri  = 1'b1;
          ctx.cand_index = triangle.cand_index;
          ctx.cand_hit   = triangle.cand_hit;
        end else if (!next_rd.leaf_line && leaf_has_line1(next_rd.cur_ref)) begin
          want_next = 1'b1;
          target = next_rd.cur_ref;
          target_line = 1'b1;
        end else begin
          want_pop = 1'b1;
        end
      end

      ACT_CMD: begin
        slot = cmd.slot;
        if (accepted) begin
          commit = 1'b1;
          commit_hit = proc_cand ? procedural_hit(cmd.t, next_rd.cur_ref) :
              triangle_hit(main_rd.cand_hit);
        end
        if (cmd.cmd == CMD_END) begin
          want_end   = 1'b1;
          end_status = (accepted || main_rd.has_hit) ? ST_HIT : ST_MISS;
        end else if (accepted && main_rd.flags[RF_TERMINATE_ON_FIRST_HIT]) begin
          want_end   = 1'b1;
          end_status = ST_HIT;
        end else if (proc_cand) begin
          want_pop = 1'b1;
        end else if (remaining != '0) begin
          want_next = 1'b1;
          target = next_rd.cur_ref;
          target_line = next_rd.leaf_line;
          target_keep = remaining;
          target_reread = 1'b1;
        end else if (!next_rd.leaf_line && leaf_has_line1(next_rd.cur_ref)) begin
          want_next = 1'b1;
          target = next_rd.cur_ref;
          target_line = 1'b1;
        end else begin
          want_pop = 1'b1;
        end
      end

      ACT_NEW: begin
        slot = new_ray.slot;
        ctx = '0;
        ctx.mode = MODE_TLAS;
        ctx.flags = new_ray.flags;
        ctx.tmin = new_ray.tmin;
        ctx.t_best = new_ray.tmax;
        ctx.tag = new_ray.tag;
        cur = '0;
        cur.cur_ref = new_ray.root;
        target_mode = MODE_TLAS;
        if (ref_filtered(new_ray.root, new_ray.flags)) begin
          want_end   = 1'b1;
          end_status = ST_MISS;
        end else begin
          want_next = 1'b1;
          target = new_ray.root;
          first = 1'b1;
        end
      end

      ACT_WAKE: begin
        slot  = wake.slot;
        retry = 1'b1;
      end

      default: begin
      end
    endcase

    // A fault recorded by the stack ends the ray at this step instead.
    fault_end = (fault != FAULT_NONE) && (action != ACT_NEW) && (action != ACT_FERR);
    if (fault_end) begin
      ctx = main_rd;
      cur = next_rd;
      want_next = 1'b0;
      want_pop = 1'b0;
      want_cand_tri = 1'b0;
      enter_blas = 1'b0;
      retry = 1'b0;
      commit = 1'b0;
      push_count = '0;
      want_end = 1'b1;
      unique case (fault)
        FAULT_WINDOW: end_status = ST_WINDOW;
        FAULT_READ: end_status = ST_AXI_READ;
        default: end_status = ST_AXI_WRITE;
      endcase
    end

    // commit
    if (commit) begin
      commit_hit  = with_instance(commit_hit, main_rd.mode, main_rd.inst_id, main_rd.user_id);
      ctx.t_best  = commit_hit.t;
      ctx.has_hit = 1'b1;
    end

    // pop, BLAS exit or end of the TLAS
    if (want_pop) begin
      if ((ctx.mode == MODE_BLAS) && (ctx.depth == ctx.boundary)) begin
        ctx.mode = MODE_TLAS;
        ctx.depth = ctx.tlas_depth;
        leave = 1'b1;
        if (ctx.cont_valid && cont_held) begin
          // the continuation is still with the stack
          ctx.cont_valid = 1'b0;
          leave_pop = 1'b1;
        end else if (ctx.cont_valid) begin
          ctx.cont_valid = 1'b0;
          want_next = 1'b1;
          target = cont_rd;
          target_mode = MODE_TLAS;
          express = 1'b1;
        end else begin
          want_end   = 1'b1;
          end_status = ctx.has_hit ? ST_HIT : ST_MISS;
        end
      end else if (ctx.depth != '0) begin
        ring_pop  = 1'b1;
        ctx.depth = ctx.depth - 1'b1;
      end else begin
        want_end   = 1'b1;
        end_status = ctx.has_hit ? ST_HIT : ST_MISS;
      end
    end
  end

  // NEXT REFERENCE
  next_step_t step;

  xrt_trav_next u_next (
      .slot       (slot),
      .target     (target),
      .mode       (target_mode),
      .leaf_line  (target_line),
      .tri_keep   (target_keep),
      .reread     (target_reread),
      .visits     (cur.visits),
      .visit_limit(visit_limit),
      .step       (step)
  );

  // OUTPUTS
  logic finish;
  status_e finish_status;
  logic continues;

  always_comb begin
    finish = want_end || (want_next && step.finish);
    finish_status = want_end ? end_status : step.status;
    continues = !finish;

    // An overflowed ray gives STACK_OVERFLOW wherever it would give HIT or MISS.
    if (ctx.overflowed && ((finish_status == ST_HIT) || (finish_status == ST_MISS))) begin
      finish_status = ST_STACK_OVERFLOW;
    end

    main_wr_en = valid;
    main_wr_slot = slot;
    main_wr = ctx;

    hit_wr_en = valid && (commit || (action == ACT_NEW));
    hit_wr = '0;
    if (action == ACT_NEW) begin
      hit_wr.hit.t = new_ray.tmax;
    end else begin
      hit_wr.has_hit = 1'b1;
      hit_wr.hit = commit_hit;
    end

    // ring
    stack_op_en = 1'b0;
    stack_op = '0;
    stack_op.slot = slot;
    stack_op.depth = main_rd.depth;
    carry_en = 1'b0;
    carry = '0;
    carry.slot = slot;
    carry.mode = ctx.mode;
    carry.visits = cur.visits;
    carry.tag = ctx.tag;
    carry.t_best = ctx.t_best;
    carry.inst_id = ctx.inst_id;
    carry.user_id = ctx.user_id;
    if (ring_pop) begin
      stack_op_en = valid;
      stack_op.pop = 1'b1;
      carry_en = valid;
    end else if (retry) begin
      stack_op_en = valid;
      stack_op.retry = 1'b1;
      stack_op.pop = 1'b1;
      carry_en = valid;
      carry.express = wake.leave;
    end else if (leave_pop) begin
      stack_op_en = valid;
      stack_op.leave = 1'b1;
      stack_op.pop = 1'b1;
      carry_en = valid;
      carry.express = 1'b1;
    end else if (enter_blas && continues) begin
      stack_op_en = valid;
      stack_op.enter = 1'b1;
      stack_op.pop = ctx.cont_valid;
      carry_en = valid && ctx.cont_valid;
      carry.capture = 1'b1;
    end else if (leave && continues) begin
      stack_op_en = valid;
      stack_op.leave = 1'b1;
    end else if ((action == ACT_NEW) && continues) begin
      stack_op_en = valid;
      stack_op.start = 1'b1;
      stack_op.depth = '0;
      stack_op.tag = new_ray.tag;
    end else if ((push_count != '0) && continues) begin
      stack_op_en = valid;
      stack_op.push_count = push_count;
      stack_op.push_mask = ring_mask;
      stack_op.push_ring = ring_push;
    end

    // queue entry
    rec_en = valid && !ring_pop && !retry && !leave_pop;
    rec = '0;
    rec.fault_taken = fault_end;
    rec.slot = slot;
    rec.new_ray = action == ACT_NEW;
    rec.next = cur;
    rec.done.slot = slot;
    rec.done.tag = ctx.tag;
    rec.done.kind = RESP_FINAL;
    rec.done.status = finish_status;
    rec.push.req = step.req;
    rec.push.express = express;
    rec.push.first = first;
    if (want_next && !finish) begin
      rec.next.cur_ref = target;
      rec.next.leaf_line = target_line;
      rec.next.visits = step.visits;
    end
    if (finish) begin
      rec.done_en = 1'b1;
      if (want_end && (action == ACT_FERR)) begin
        rec.done.info = 32'(ferr.line);
      end
    end else if (want_cand_tri) begin
      rec.done_en = 1'b1;
      rec.done.kind = RESP_CANDIDATE;
      rec.done.status = ST_HIT;
      rec.done.cand = with_instance(triangle_hit(triangle.cand_hit), main_rd.mode, main_rd.inst_id,
                                    main_rd.user_id);
    end else if (want_next && step.cand) begin
      rec.done_en = 1'b1;
      rec.done.kind = RESP_CANDIDATE;
      rec.done.status = ST_HIT;
      rec.done.cand =
          with_instance(procedural_hit(ctx.t_best, target), target_mode, ctx.inst_id, ctx.user_id);
    end else if (want_next && step.fetch) begin
      rec.push_en = 1'b1;
    end
  end

endmodule
