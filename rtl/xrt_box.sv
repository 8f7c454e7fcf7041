// Box pipeline: slab tests of the four children of a node, sorted by entry distance.
module xrt_box
  import xrt_pkg::*;
  import xrt_fp_pkg::*;
#(
    parameter xrt_cfg_t CFG = XRT_CFG_DEFAULT
) (
    input  logic     clk,
    input  logic     rst_n,
    input  logic     in_valid,
    input  box_in_t  in_data,
    output logic     out_valid,
    output box_out_t out_data
);

  localparam int CHILDREN = 4;
  localparam int AXES = 3;

  // Latency from in_valid to out_valid: input stage, subtract, slab multiply,
  // reduce, widening multiply, entry test, sort.
  localparam int BOX_LAT = 1 + XF_ADD_LAT + XF_MUL_LAT + 1 + XF_MUL_LAT + 1 + 1;
  localparam int SIDE_DELAY = XF_ADD_LAT + XF_MUL_LAT + 1 + XF_MUL_LAT;
  localparam int PAIRS = CHILDREN * (CHILDREN - 1) / 2;

  // 1 - 2^-20 and 1 + 2^-20
  localparam xf_t WIDEN_DOWN = {1'b0, 10'd510, 23'h7F_FFF0};
  localparam xf_t WIDEN_UP = {1'b0, 10'd511, 23'h00_0008};

  typedef logic [$clog2(CHILDREN)-1:0] rank_t;

  // Fields that ride beside the arithmetic
  typedef struct packed {
    slot_t slot;
    child_ref_t [CHILDREN-1:0] child;
    logic [CHILDREN-1:0] nan_bound;
    xf_t tmin;
    xf_t t_best;
  } side_t;

  function automatic logic xf_positive(xf_t value);
    return !value[XF_W-1] && !xf_is_zero(value) && !xf_is_nan(value);
  endfunction

  // VALID PIPE
  logic [BOX_LAT-1:0] valid_pipe;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_pipe <= '0;
    end else begin
      valid_pipe <= {valid_pipe[BOX_LAT-2:0], in_valid};
    end
  end

  assign out_valid = valid_pipe[BOX_LAT-1];

  // INPUT STAGE
  fp32_t [CHILDREN-1:0][AXES-1:0] lo;
  fp32_t [CHILDREN-1:0][AXES-1:0] hi;
  side_t in_side;

  always_comb begin
    for (int c = 0; c < CHILDREN; c++) begin
      lo[c][0] = in_data.node.lo_x[c];
      lo[c][1] = in_data.node.lo_y[c];
      lo[c][2] = in_data.node.lo_z[c];
      hi[c][0] = in_data.node.hi_x[c];
      hi[c][1] = in_data.node.hi_y[c];
      hi[c][2] = in_data.node.hi_z[c];
    end

    in_side.slot   = in_data.slot;
    in_side.child  = in_data.node.child;
    in_side.tmin   = fp_to_xf(in_data.tmin);
    in_side.t_best = fp_to_xf(in_data.t_best);
    for (int c = 0; c < CHILDREN; c++) begin
      in_side.nan_bound[c] = 1'b0;
      for (int a = 0; a < AXES; a++) begin
        if (fp_is_nan(lo[c][a]) || fp_is_nan(hi[c][a])) begin
          in_side.nan_bound[c] = 1'b1;
        end
      end
    end
  end

  xf_t [CHILDREN-1:0][AXES-1:0] prep_near;
  xf_t [CHILDREN-1:0][AXES-1:0] prep_far;
  xf_t [AXES-1:0] prep_neg_origin;
  xf_t [AXES-1:0] prep_rcp;
  side_t prep_side;

  always_ff @(posedge clk) begin
    for (int a = 0; a < AXES; a++) begin
      prep_neg_origin[a] <= xf_neg(fp_to_xf(in_data.origin[a]));
      prep_rcp[a] <= in_data.rcp[a];
      for (int c = 0; c < CHILDREN; c++) begin
        if (in_data.rcp[a][XF_W-1]) begin
          prep_near[c][a] <= fp_to_xf(hi[c][a]);
          prep_far[c][a]  <= fp_to_xf(lo[c][a]);
        end else begin
          prep_near[c][a] <= fp_to_xf(lo[c][a]);
          prep_far[c][a]  <= fp_to_xf(hi[c][a]);
        end
      end
    end
    prep_side <= in_side;
  end

  // SIDE DELAY
  side_t [SIDE_DELAY-1:0] side_pipe;

  always_ff @(posedge clk) begin
    side_pipe <= {side_pipe[SIDE_DELAY-2:0], prep_side};
  end

  // SUBTRACT
  xf_t [  CHILDREN-1:0][AXES-1:0] near_delta;
  xf_t [  CHILDREN-1:0][AXES-1:0] far_delta;
  xf_t [XF_ADD_LAT-2:0][AXES-1:0] rcp_pipe;

  // The last stage holds one copy of the reciprocal for every child. A single
  // register would drive the partial products of eight slab multipliers.
  (* dont_touch = "true" *)xf_t [  CHILDREN-1:0][AXES-1:0] slab_rcp;

  always_ff @(posedge clk) begin
    rcp_pipe <= {rcp_pipe[XF_ADD_LAT-3:0], prep_rcp};
    for (int c = 0; c < CHILDREN; c++) begin
      slab_rcp[c] <= rcp_pipe[XF_ADD_LAT-2];
    end
  end

  for (genvar c = 0; c < CHILDREN; c++) begin : g_sub_child
    for (genvar a = 0; a < AXES; a++) begin : g_sub_axis
      xrt_xf_add u_sub_near (
          .clk(clk),
          .a  (prep_near[c][a]),
          .b  (prep_neg_origin[a]),
          .y  (near_delta[c][a])
      );

      xrt_xf_add u_sub_far (
          .clk(clk),
          .a  (prep_far[c][a]),
          .b  (prep_neg_origin[a]),
          .y  (far_delta[c][a])
      );
    end
  end

  // SLAB MULTIPLY
  xf_t [CHILDREN-1:0][AXES-1:0] near_t;
  xf_t [CHILDREN-1:0][AXES-1:0] far_t;
  logic [CHILDREN-1:0][AXES-1:0] near_zero_inf;
  logic [CHILDREN-1:0][AXES-1:0] far_zero_inf;
  logic [XF_MUL_LAT-1:0][CHILDREN-1:0][AXES-1:0] near_zero_inf_pipe;
  logic [XF_MUL_LAT-1:0][CHILDREN-1:0][AXES-1:0] far_zero_inf_pipe;

  // A zero times an infinity would give NaN. Flag it at the multiplier input
  // and substitute the infinity at its output.
  always_comb begin
    for (int c = 0; c < CHILDREN; c++) begin
      for (int a = 0; a < AXES; a++) begin
        near_zero_inf[c][a] = (xf_is_zero(near_delta[c][a]) && xf_is_inf(slab_rcp[c][a])) ||
            (xf_is_inf(near_delta[c][a]) && xf_is_zero(slab_rcp[c][a]));
        far_zero_inf[c][a] = (xf_is_zero(far_delta[c][a]) && xf_is_inf(slab_rcp[c][a])) ||
            (xf_is_inf(far_delta[c][a]) && xf_is_zero(slab_rcp[c][a]));
      end
    end
  end

  always_ff @(posedge clk) begin
    near_zero_inf_pipe <= {near_zero_inf_pipe[XF_MUL_LAT-2:0], near_zero_inf};
    far_zero_inf_pipe  <= {far_zero_inf_pipe[XF_MUL_LAT-2:0], far_zero_inf};
  end

  for (genvar c = 0; c < CHILDREN; c++) begin : g_mul_child
    for (genvar a = 0; a < AXES; a++) begin : g_mul_axis
      xrt_xf_mul u_mul_near (
          .clk(clk),
          .a  (near_delta[c][a]),
          .b  (slab_rcp[c][a]),
          .y  (near_t[c][a])
      );

      xrt_xf_mul u_mul_far (
          .clk(clk),
          .a  (far_delta[c][a]),
          .b  (slab_rcp[c][a]),
          .y  (far_t[c][a])
      );
    end
  end

  // REDUCE
  xf_t [CHILDREN-1:0][AXES-1:0] near_fixed;
  xf_t [CHILDREN-1:0][AXES-1:0] far_fixed;
  xf_t [CHILDREN-1:0] reduce_enter;
  xf_t [CHILDREN-1:0] reduce_exit;

  always_comb begin
    for (int c = 0; c < CHILDREN; c++) begin
      for (int a = 0; a < AXES; a++) begin
        near_fixed[c][a] = near_zero_inf_pipe[XF_MUL_LAT-1][c][a] ? XF_NEG_INF : near_t[c][a];
        far_fixed[c][a]  = far_zero_inf_pipe[XF_MUL_LAT-1][c][a] ? XF_POS_INF : far_t[c][a];
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int c = 0; c < CHILDREN; c++) begin
      reduce_enter[c] <= xf_max(xf_max(near_fixed[c][0], near_fixed[c][1]), near_fixed[c][2]);
      reduce_exit[c]  <= xf_min(xf_min(far_fixed[c][0], far_fixed[c][1]), far_fixed[c][2]);
    end
  end

  // WIDEN
  xf_t [CHILDREN-1:0] enter_scale;
  xf_t [CHILDREN-1:0] exit_scale;
  xf_t [CHILDREN-1:0] wide_enter;
  xf_t [CHILDREN-1:0] wide_exit;

  for (genvar c = 0; c < CHILDREN; c++) begin : g_widen
    assign enter_scale[c] = xf_positive(reduce_enter[c]) ? WIDEN_DOWN : WIDEN_UP;
    assign exit_scale[c]  = xf_positive(reduce_exit[c]) ? WIDEN_UP : WIDEN_DOWN;

    xrt_xf_mul u_widen_enter (
        .clk(clk),
        .a  (reduce_enter[c]),
        .b  (enter_scale[c]),
        .y  (wide_enter[c])
    );

    xrt_xf_mul u_widen_exit (
        .clk(clk),
        .a  (reduce_exit[c]),
        .b  (exit_scale[c]),
        .y  (wide_exit[c])
    );
  end

  // ENTRY TEST AND PAIR ORDER
  // max(enter, tmin) <= min(exit, t_best) is evaluated as four compares,
  // which is the same for the NaN-free values that reach this stage.
  side_t test_side;
  logic [CHILDREN-1:0] entered;
  logic [PAIRS-1:0] later_first;  // child j goes ahead of child i, for i < j

  assign test_side = side_pipe[SIDE_DELAY-1];

  always_comb begin
    int pair;
    for (int c = 0; c < CHILDREN; c++) begin
      entered[c] = !test_side.nan_bound[c] && xf_le(wide_enter[c], wide_exit[c]) &&
          xf_le(wide_enter[c], test_side.t_best) && xf_le(test_side.tmin, wide_exit[c]) &&
          xf_le(test_side.tmin, test_side.t_best);
    end

    pair = 0;
    for (int i = 0; i < CHILDREN; i++) begin
      for (int j = i + 1; j < CHILDREN; j++) begin
        later_first[pair] = entered[j] && (!entered[i] || xf_lt(wide_enter[j], wide_enter[i]));
        pair++;
      end
    end
  end

  logic [CHILDREN-1:0] sort_entered;
  logic [PAIRS-1:0] sort_later_first;
  slot_t sort_slot;
  child_ref_t [CHILDREN-1:0] sort_child;

  always_ff @(posedge clk) begin
    sort_entered <= entered;
    sort_later_first <= later_first;
    sort_slot <= test_side.slot;
    sort_child <= test_side.child;
  end

  // SORT
  // The pair results form a total order, so the ranks are a permutation and
  // entered children take the first places.
  rank_t [CHILDREN-1:0] rank;
  box_out_t sorted;

  always_comb begin
    int pair;
    rank = '0;
    pair = 0;
    for (int i = 0; i < CHILDREN; i++) begin
      for (int j = i + 1; j < CHILDREN; j++) begin
        if (sort_later_first[pair]) begin
          rank[i] = rank[i] + rank_t'(1);
        end else begin
          rank[j] = rank[j] + rank_t'(1);
        end
        pair++;
      end
    end

    sorted.slot  = sort_slot;
    sorted.count = '0;
    sorted.child = '0;
    for (int c = 0; c < CHILDREN; c++) begin
      if (sort_entered[c]) begin
        sorted.count = sorted.count + 3'd1;
        sorted.child[rank[c]] = sort_child[c];
      end
    end
  end

  always_ff @(posedge clk) begin
    out_data <= sorted;
  end

`ifndef SYNTHESIS
  // ASSERTIONS
  // The disable condition reads rst_n as data, which is harmless in checks.
  /* verilator lint_off SYNCASYNCNET */
  logic [CHILDREN-1:0] rank_seen;

  always_comb begin
    rank_seen = '0;
    for (int c = 0; c < CHILDREN; c++) begin
      rank_seen[rank[c]] = 1'b1;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> 32'(in_data.slot) < CFG.num_slots);
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> ##BOX_LAT out_valid);
  assert property (@(posedge clk) disable iff (!rst_n) !in_valid |-> ##BOX_LAT !out_valid);
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> out_data.count <= 3'd4);
  assert property (@(posedge clk) disable iff (!rst_n) valid_pipe[BOX_LAT-2] |-> &rank_seen);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
