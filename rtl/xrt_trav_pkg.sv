// Internal types of traversal control.
package xrt_trav_pkg;

  import xrt_fp_pkg::*;
  import xrt_pkg::*;

  // Cycles from a stack operation to its response, fixed by xrt_stack
  localparam int STACK_LATENCY = 2;

  // Depth of the output queue that holds pushes and responses
  localparam int QUEUE_DEPTH = 8;

  typedef enum logic [2:0] {
    ACT_FERR  = 3'd0,
    ACT_XFORM = 3'd1,
    ACT_BOX   = 3'd2,
    ACT_TRI   = 3'd3,
    ACT_CMD   = 3'd4,
    ACT_NEW   = 3'd5,
    ACT_WAKE  = 3'd6
  } action_e;

  // Context written by the decide stage
  typedef struct packed {
    mode_e mode;
    logic [DEPTH_W-1:0] depth;
    logic [DEPTH_W-1:0] boundary;  // first BLAS entry, on a half boundary
    logic [DEPTH_W-1:0] tlas_depth;  // TLAS depth to return to at BLAS exit
    logic cont_valid;  // a continuation was popped at BLAS entry
    ray_flags_t flags;
    fp32_t tmin;
    fp32_t t_best;
    logic has_hit;
    logic overflowed;  // a push was dropped at the stack limit
    tag_t tag;
    logic [INST_W-1:0] inst_id;
    logic [USER_W-1:0] user_id;
    logic cand_index;
    tri_hit_t cand_hit;
  } ctx_main_t;

  // Context written together with the push or response that leaves the queue
  typedef struct packed {
    child_ref_t cur_ref;  // triangle leaf or procedural candidate
    logic leaf_line;
    logic [VISIT_W-1:0] visits;
  } ctx_next_t;

  // Entry of the output queue
  typedef struct packed {
    slot_t slot;
    logic new_ray;  // first step of a new ray, counted for the age classes
    logic push_en;
    sched_push_t push;
    logic done_en;
    done_t done;
    logic fault_taken;  // the ending reports the stack's fault
    ctx_next_t next;
  } out_rec_t;

  // State carried beside a ring pop until its entry returns
  typedef struct packed {
    logic capture;  // BLAS entry: the entry becomes the continuation
    logic express;  // BLAS exit: the entry is the continuation
    slot_t slot;
    mode_e mode;
    logic [VISIT_W-1:0] visits;
    tag_t tag;
    fp32_t t_best;
    logic [INST_W-1:0] inst_id;
    logic [USER_W-1:0] user_id;
  } pop_carry_t;

  // Outcome of setting the next reference
  typedef struct packed {
    logic fetch;
    logic cand;  // procedural candidate, no fetch
    logic finish;
    status_e status;
    fetch_req_t req;
    logic [VISIT_W-1:0] visits;
  } next_step_t;

  // Box result after the skip filters, read by the decide stage
  typedef struct packed {
    slot_t slot;
    logic any;  // a child is left
    child_ref_t nearest;
    logic [2:0] push_wanted;  // children left besides the nearest, 0..7
    child_ref_t [PUSH_MAX-1:0] push;  // farthest first
  } box_plan_t;

  // The helpers read only some bits of a reference.
  /* verilator lint_off UNUSEDSIGNAL */

  // Triangles held by line 0 or 1 of a leaf
  function automatic logic [1:0] leaf_line_mask(child_ref_t leaf, logic line);
    logic [1:0] extra;
    extra = leaf[29:28];  // count - 1
    if (line == 1'b0) begin
      return (extra == 2'd0) ? 2'b01 : 2'b11;
    end
    return (extra == 2'd3) ? 2'b11 : 2'b01;
  endfunction

  function automatic logic leaf_has_line1(child_ref_t leaf);
    return leaf[29];
  endfunction

  function automatic logic ref_filtered(child_ref_t child, ray_flags_t flags);
    return ((ref_type(child) == REF_TRI) && flags[RF_SKIP_TRIANGLES]) ||
        ((ref_type(child) == REF_PROC) && flags[RF_SKIP_PROCEDURAL]);
  endfunction

  // Drops the filtered children of a box result and orders the rest. Push k
  // is the child with exactly k kept children farther than it.
  function automatic box_plan_t plan_box(box_out_t result, ray_flags_t flags);
    box_plan_t plan;
    logic [BOX_LANES-1:0] keep;
    logic [BOX_LANES-1:0] nearer;  // a kept child lies nearer than child i
    logic [2:0] farther;
    plan = '0;
    plan.slot = result.slot;
    for (int i = 0; i < BOX_LANES; i++) begin
      keep[i] = (4'(i) < result.count) && !ref_filtered(result.child[i], flags);
    end

    nearer[0] = 1'b0;
    for (int i = 1; i < BOX_LANES; i++) begin
      nearer[i] = nearer[i-1] || keep[i-1];
    end

    for (int i = BOX_LANES - 1; i >= 0; i--) begin
      if (keep[i] && !nearer[i]) begin
        plan.nearest = result.child[i];
      end
    end
    plan.any = keep != '0;

    farther  = '0;
    for (int i = BOX_LANES - 1; i >= 1; i--) begin
      for (int k = 0; k < PUSH_MAX; k++) begin
        if (keep[i] && nearer[i] && (farther == 3'(k))) begin
          plan.push[k] = result.child[i];
        end
      end
      farther = farther + 3'(keep[i]);
    end
    plan.push_wanted = (keep[0] || !plan.any) ? farther : farther - 3'd1;
    return plan;
  endfunction

  function automatic hit_t with_instance(hit_t fields, mode_e mode, logic [INST_W-1:0] inst_id,
                                         logic [USER_W-1:0] user_id);
    hit_t result;
    result = fields;
    result.inst_valid = (mode == MODE_BLAS);
    result.inst_id = (mode == MODE_BLAS) ? inst_id : '0;
    result.user_id = (mode == MODE_BLAS) ? user_id : '0;
    return result;
  endfunction

  function automatic hit_t triangle_hit(tri_hit_t found);
    hit_t result;
    result = '0;
    result.t = found.t;
    result.u = found.u;
    result.v = found.v;
    result.prim_id = found.prim_id;
    result.prim_kind = PRIM_TRIANGLE;
    result.front_face = found.front_face;
    return result;
  endfunction

  function automatic hit_t procedural_hit(fp32_t t, child_ref_t leaf);
    hit_t result;
    result = '0;
    result.t = t;
    result.prim_id = {2'b00, leaf[29:0]};
    result.prim_kind = PRIM_PROCEDURAL;
    return result;
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

endpackage
