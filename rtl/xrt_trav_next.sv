// Turns a child reference into a line fetch, a procedural candidate or a ray end.
module xrt_trav_next
  import xrt_pkg::*;
  import xrt_trav_pkg::*;
(
    input  slot_t                    slot,
    input  child_ref_t               target,
    input  mode_e                    mode,
    input  logic                     leaf_line,
    input  logic       [        1:0] tri_keep,     // triangles still to test in that line
    input  logic                     reread,       // the rest of a line after its candidate
    input  logic       [VISIT_W-1:0] visits,
    input  logic       [VISIT_W-1:0] visit_limit,
    output next_step_t               step
);

  logic wants_fetch;

  always_comb begin
    step = '0;
    step.visits = visits;
    step.req.slot = slot;
    step.req.mode = mode;
    wants_fetch = 1'b0;

    unique case (ref_type(
        target
    ))
      REF_NODE: begin
        wants_fetch   = 1'b1;
        step.req.kind = FETCH_NODE;
        step.req.wide = ref_wide(target);
        step.req.line = ref_node_line(target);
      end
      REF_TRI: begin
        wants_fetch = 1'b1;
        step.req.kind = FETCH_TRI;
        step.req.line = {2'b00, target[27:0]} + LINE_W'(leaf_line);
        step.req.tri_mask = leaf_line_mask(target, leaf_line) & tri_keep;
      end
      REF_INST: begin
        if (mode == MODE_TLAS) begin
          wants_fetch   = 1'b1;
          step.req.kind = FETCH_INST;
          if (ref_motion(target)) begin
            step.req.line   = LINE_W'(target[28:0]);
            step.req.motion = 1'b1;
          end else begin
            step.req.line = LINE_W'(target[28:1]);
            step.req.half = target[0];
          end
        end else begin
          step.finish = 1'b1;
          step.status = ST_NESTED_INSTANCE;
        end
      end
      default: begin
        step.cand = 1'b1;
      end
    endcase

    // visit limit
    // Reading a line again for the triangles after a candidate is not a
    // visit, so it is neither checked against the limit nor counted.
    if (wants_fetch) begin
      if (reread) begin
        step.fetch = 1'b1;
      end else if (visits >= visit_limit) begin
        step.finish = 1'b1;
        step.status = ST_VISIT_LIMIT;
      end else begin
        step.fetch  = 1'b1;
        step.visits = visits + 1'b1;
      end
    end
  end

endmodule
