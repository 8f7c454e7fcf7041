// Box pipeline: slab tests of the children of a node in eight lanes, sorted by entry distance.
module xrt_box
  import xrt_pkg::*;
  import xrt_fp_pkg::*;
  import xrt_box_pkg::*;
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

  localparam int FP32_LANES = 4;
  localparam int LINE_USED_W = 896;  // bytes 0-111 hold every field that the lanes read
  localparam int SIDE_DELAY = PLANE_LAT + XF_ADD_LAT + XF_MUL_LAT + 1 + XF_MUL_LAT;
  localparam int COUNT_W = $bits(out_data.count);

  // 1 - 2^-20 and 1 + 2^-20
  localparam xf_t WIDEN_DOWN = {1'b0, 10'd510, 23'h7F_FFF0};
  localparam xf_t WIDEN_UP = {1'b0, 10'd511, 23'h00_0008};

  // Fields that wait for the rotation front end
  typedef struct packed {
    slot_t slot;
    logic wide;
    logic oriented;
    logic [LINE_USED_W-1:0] node;
    fp32_t tmin;
    fp32_t t_best;
  } record_t;

  // Fields that ride beside the arithmetic
  typedef struct packed {
    slot_t slot;
    logic wide;
    logic oriented;
    child_ref_t [BOX_LANES-1:0] child;
    logic [BOX_LANES-1:0] live;  // may be entered: a valid child with finite planes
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

  // ROTATION FRONT END
  // The rotation and flag bytes are read here, and the reserved bytes by
  // nothing.
  /* verilator lint_off UNUSEDSIGNAL */
  wide_node_t in_node;
  /* verilator lint_on UNUSEDSIGNAL */
  logic in_oriented;
  xf_t [AXES-1:0] lower_origin;
  xf_t [AXES-1:0] upper_origin;
  xf_t [AXES-1:0] lower_rcp;
  xf_t [AXES-1:0] upper_rcp;

  assign in_node = wide_node_t'(in_data.node);
  assign in_oriented = in_data.wide && in_node.oriented;

  xrt_box_rotate u_rotate (
      .clk         (clk),
      .in_oriented (in_oriented),
      .in_origin   (in_data.origin),
      .in_dir      (in_data.dir),
      .in_rcp      (in_data.rcp),
      .in_rot      (in_node.rot),
      .lower_origin(lower_origin),
      .upper_origin(upper_origin),
      .lower_rcp   (lower_rcp),
      .upper_rcp   (upper_rcp)
  );

  // LINE DELAY
  // The line is dequantized just ahead of the subtract, because its planes
  // would take half as many bits again as the line while they wait.
  record_t in_record;
  record_t [LINE_DELAY-1:0] record_pipe;
  record_t line;

  always_comb begin
    in_record.slot = in_data.slot;
    in_record.wide = in_data.wide;
    in_record.oriented = in_oriented;
    in_record.node = in_data.node[LINE_USED_W-1:0];
    in_record.tmin = in_data.tmin;
    in_record.t_best = in_data.t_best;
  end

  always_ff @(posedge clk) begin
    record_pipe <= {record_pipe[LINE_DELAY-2:0], in_record};
  end

  assign line = record_pipe[LINE_DELAY-1];

  // INPUT STAGE
  // The planes of the line are read by the dequantization stage.
  /* verilator lint_off UNUSEDSIGNAL */
  node_t fp32_node;
  wide_node_t wide_node;
  /* verilator lint_on UNUSEDSIGNAL */
  line_data_t line_node;
  logic grid_finite;
  side_t in_side;

  assign line_node = {(LINE_BITS - LINE_USED_W)'(0), line.node};
  assign fp32_node = node_t'(line_node);
  assign wide_node = wide_node_t'(line_node);

  always_comb begin
    // A NaN or infinite grid origin enters no child of the node.
    grid_finite = 1'b1;
    for (int a = 0; a < AXES; a++) begin
      if (fp_is_nan(wide_node.origin[a]) || fp_is_inf(wide_node.origin[a])) begin
        grid_finite = 1'b0;
      end
    end

    in_side.slot = line.slot;
    in_side.wide = line.wide;
    in_side.oriented = line.oriented;
    in_side.tmin = fp_to_xf(line.tmin);
    in_side.t_best = fp_to_xf(line.t_best);
    for (int c = 0; c < BOX_LANES; c++) begin
      if (line.wide) begin
        in_side.child[c] = wide_node.child[c];
        in_side.live[c]  = wide_node.valid[c] && grid_finite;
      end else if (c < FP32_LANES) begin
        in_side.child[c] = fp32_node.child[c];
        in_side.live[c] = !(fp_is_nan(fp32_node.lo_x[c]) || fp_is_nan(fp32_node.lo_y[c]) ||
                            fp_is_nan(fp32_node.lo_z[c]) || fp_is_nan(fp32_node.hi_x[c]) ||
                            fp_is_nan(fp32_node.hi_y[c]) || fp_is_nan(fp32_node.hi_z[c]));
      end else begin
        in_side.child[c] = '0;
        in_side.live[c]  = 1'b0;
      end
    end
  end

  side_t prep_side;

  always_ff @(posedge clk) begin
    prep_side <= in_side;
  end

  // DEQUANTIZE
  xf_t [BOX_LANES-1:0][AXES-1:0][SIDES-1:0] plane;

  xrt_box_dequant u_dequant (
      .clk    (clk),
      .in_wide(line.wide),
      .in_node(line_node),
      .plane  (plane)
  );

  // SIDE DELAY
  side_t [SIDE_DELAY-1:0] side_pipe;

  always_ff @(posedge clk) begin
    side_pipe <= {side_pipe[SIDE_DELAY-2:0], prep_side};
  end

  // SUBTRACT
  xf_t [ORIGIN_DELAY-1:0][AXES-1:0] neg_lower_pipe;
  xf_t [ORIGIN_DELAY-1:0][AXES-1:0] neg_upper_pipe;
  xf_t [BOX_LANES-1:0][AXES-1:0] lower_delta;
  xf_t [BOX_LANES-1:0][AXES-1:0] upper_delta;

  always_ff @(posedge clk) begin
    for (int a = 0; a < AXES; a++) begin
      neg_lower_pipe[0][a] <= xf_neg(lower_origin[a]);
      neg_upper_pipe[0][a] <= xf_neg(upper_origin[a]);
    end
    for (int stage = 1; stage < ORIGIN_DELAY; stage++) begin
      neg_lower_pipe[stage] <= neg_lower_pipe[stage-1];
      neg_upper_pipe[stage] <= neg_upper_pipe[stage-1];
    end
  end

  for (genvar c = 0; c < BOX_LANES; c++) begin : g_sub_lane
    for (genvar a = 0; a < AXES; a++) begin : g_sub_axis
      xrt_xf_add u_sub_lower (
          .clk(clk),
          .a  (plane[c][a][LOWER]),
          .b  (neg_lower_pipe[ORIGIN_DELAY-1][a]),
          .y  (lower_delta[c][a])
      );

      xrt_xf_add u_sub_upper (
          .clk(clk),
          .a  (plane[c][a][UPPER]),
          .b  (neg_upper_pipe[ORIGIN_DELAY-1][a]),
          .y  (upper_delta[c][a])
      );
    end
  end

  // SLAB MULTIPLY
  // Each lane holds its own copy of the reciprocals. A single register would
  // drive the partial products of eight slab multipliers.
  (* dont_touch = "true" *) xf_t [BOX_LANES-1:0][AXES-1:0] slab_lower_rcp;
  (* dont_touch = "true" *) xf_t [BOX_LANES-1:0][AXES-1:0] slab_upper_rcp;
  logic [AXES-1:0] lower_enters;  // lower plane is an entry: rL not negative
  logic [AXES-1:0] upper_enters;  // upper plane is an entry: rU negative

  always_ff @(posedge clk) begin
    for (int c = 0; c < BOX_LANES; c++) begin
      slab_lower_rcp[c] <= lower_rcp;
      slab_upper_rcp[c] <= upper_rcp;
    end
    for (int a = 0; a < AXES; a++) begin
      lower_enters[a] <= !lower_rcp[a][XF_W-1];
      upper_enters[a] <= upper_rcp[a][XF_W-1];
    end
  end

  xf_t [BOX_LANES-1:0][AXES-1:0] lower_t;
  xf_t [BOX_LANES-1:0][AXES-1:0] upper_t;
  logic [BOX_LANES-1:0][AXES-1:0] lower_zero_inf;
  logic [BOX_LANES-1:0][AXES-1:0] upper_zero_inf;
  logic [XF_MUL_LAT-1:0][BOX_LANES-1:0][AXES-1:0] lower_zero_inf_pipe;
  logic [XF_MUL_LAT-1:0][BOX_LANES-1:0][AXES-1:0] upper_zero_inf_pipe;
  logic [XF_MUL_LAT-1:0][AXES-1:0] lower_enters_pipe;
  logic [XF_MUL_LAT-1:0][AXES-1:0] upper_enters_pipe;

  // A zero times an infinity would give NaN. Flag it at the multiplier input
  // and substitute the infinity of the plane's role at its output.
  always_comb begin
    for (int c = 0; c < BOX_LANES; c++) begin
      for (int a = 0; a < AXES; a++) begin
        lower_zero_inf[c][a] = (xf_is_zero(lower_delta[c][a]) && xf_is_inf(slab_lower_rcp[c][a])) ||
            (xf_is_inf(lower_delta[c][a]) && xf_is_zero(slab_lower_rcp[c][a]));
        upper_zero_inf[c][a] = (xf_is_zero(upper_delta[c][a]) && xf_is_inf(slab_upper_rcp[c][a])) ||
            (xf_is_inf(upper_delta[c][a]) && xf_is_zero(slab_upper_rcp[c][a]));
      end
    end
  end

  always_ff @(posedge clk) begin
    lower_zero_inf_pipe <= {lower_zero_inf_pipe[XF_MUL_LAT-2:0], lower_zero_inf};
    upper_zero_inf_pipe <= {upper_zero_inf_pipe[XF_MUL_LAT-2:0], upper_zero_inf};
    lower_enters_pipe   <= {lower_enters_pipe[XF_MUL_LAT-2:0], lower_enters};
    upper_enters_pipe   <= {upper_enters_pipe[XF_MUL_LAT-2:0], upper_enters};
  end

  for (genvar c = 0; c < BOX_LANES; c++) begin : g_mul_lane
    for (genvar a = 0; a < AXES; a++) begin : g_mul_axis
      xrt_xf_mul u_mul_lower (
          .clk(clk),
          .a  (lower_delta[c][a]),
          .b  (slab_lower_rcp[c][a]),
          .y  (lower_t[c][a])
      );

      xrt_xf_mul u_mul_upper (
          .clk(clk),
          .a  (upper_delta[c][a]),
          .b  (slab_upper_rcp[c][a]),
          .y  (upper_t[c][a])
      );
    end
  end

  // REDUCE
  // An axis has one entry and one exit when its two reciprocals share a sign,
  // as on every axis-aligned node, and two entries when they differ. The
  // lower slope is never below the upper one, so no axis has two exits.
  logic [AXES-1:0] lower_entry;
  logic [AXES-1:0] upper_entry;
  xf_t [BOX_LANES-1:0][AXES-1:0] lower_fixed;
  xf_t [BOX_LANES-1:0][AXES-1:0] upper_fixed;
  xf_t [BOX_LANES-1:0][AXES-1:0] axis_enter;
  xf_t [BOX_LANES-1:0][AXES-1:0] axis_exit;
  xf_t [BOX_LANES-1:0] reduce_enter;
  xf_t [BOX_LANES-1:0] reduce_exit;

  assign lower_entry = lower_enters_pipe[XF_MUL_LAT-1];
  assign upper_entry = upper_enters_pipe[XF_MUL_LAT-1];

  always_comb begin
    for (int c = 0; c < BOX_LANES; c++) begin
      for (int a = 0; a < AXES; a++) begin
        if (lower_zero_inf_pipe[XF_MUL_LAT-1][c][a]) begin
          lower_fixed[c][a] = lower_entry[a] ? XF_NEG_INF : XF_POS_INF;
        end else begin
          lower_fixed[c][a] = lower_t[c][a];
        end
        if (upper_zero_inf_pipe[XF_MUL_LAT-1][c][a]) begin
          upper_fixed[c][a] = upper_entry[a] ? XF_NEG_INF : XF_POS_INF;
        end else begin
          upper_fixed[c][a] = upper_t[c][a];
        end

        if (lower_entry[a] && upper_entry[a]) begin
          axis_enter[c][a] = xf_max(lower_fixed[c][a], upper_fixed[c][a]);
          axis_exit[c][a]  = XF_POS_INF;
        end else if (lower_entry[a]) begin
          axis_enter[c][a] = lower_fixed[c][a];
          axis_exit[c][a]  = upper_fixed[c][a];
        end else begin
          axis_enter[c][a] = upper_fixed[c][a];
          axis_exit[c][a]  = lower_fixed[c][a];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int c = 0; c < BOX_LANES; c++) begin
      reduce_enter[c] <= xf_max(xf_max(axis_enter[c][0], axis_enter[c][1]), axis_enter[c][2]);
      reduce_exit[c]  <= xf_min(xf_min(axis_exit[c][0], axis_exit[c][1]), axis_exit[c][2]);
    end
  end

  // WIDEN
  xf_t [BOX_LANES-1:0] enter_scale;
  xf_t [BOX_LANES-1:0] exit_scale;
  xf_t [BOX_LANES-1:0] wide_enter;
  xf_t [BOX_LANES-1:0] wide_exit;

  for (genvar c = 0; c < BOX_LANES; c++) begin : g_widen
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

  // ENTRY TEST
  // max(enter, tmin) <= min(exit, t_best) is evaluated as four compares,
  // which is the same for the NaN-free values that reach this stage.
  // The flag of the node is read by the checks alone.
  /* verilator lint_off UNUSEDSIGNAL */
  side_t test_side;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [BOX_LANES-1:0] entered;

  assign test_side = side_pipe[SIDE_DELAY-1];

  always_comb begin
    for (int c = 0; c < BOX_LANES; c++) begin
      entered[c] = test_side.live[c] && xf_le(wide_enter[c], wide_exit[c]) &&
          xf_le(wide_enter[c], test_side.t_best) && xf_le(test_side.tmin, wide_exit[c]) &&
          xf_le(test_side.tmin, test_side.t_best);
    end
  end

  // SORT
  xrt_box_sort u_sort (
      .clk       (clk),
      .in_slot   (test_side.slot),
      .in_entered(entered),
      .in_enter  (wide_enter),
      .in_child  (test_side.child),
      .out_data  (out_data)
  );

`ifndef SYNTHESIS
  // ASSERTIONS
  // The disable condition reads rst_n as data, which is harmless in checks.
  /* verilator lint_off SYNCASYNCNET */
  logic [BOX_LANES-1:0] tail_clear;  // places past the count hold zero

  always_comb begin
    for (int k = 0; k < BOX_LANES; k++) begin
      tail_clear[k] = COUNT_W'(k) < out_data.count || out_data.child[k] == '0;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> 32'(in_data.slot) < CFG.num_slots);
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> ##BOX_LAT out_valid);
  assert property (@(posedge clk) disable iff (!rst_n) !in_valid |-> ##BOX_LAT !out_valid);
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid |-> out_data.count <= COUNT_W'(BOX_LANES) && &tail_clear);
  assert property (@(posedge clk) disable iff (!rst_n)
      in_valid && !in_data.wide |-> ##BOX_LAT out_data.count <= COUNT_W'(FP32_LANES));
  assert property (@(posedge clk) disable iff (!rst_n)
      valid_pipe[BOX_LAT-SORT_LAT-1] |-> (entered & ~test_side.live) == '0);
  assert property (@(posedge clk) disable iff (!rst_n)
      valid_pipe[BOX_LAT-SORT_LAT-1] && !test_side.wide
      |-> entered[BOX_LANES-1:FP32_LANES] == '0);

  // Every axis of an axis-aligned node has exactly one entry and one exit,
  // and no axis of any node has two exits.
  localparam int REDUCE_AT = LINE_DELAY + PLANE_LAT + XF_ADD_LAT + XF_MUL_LAT;

  /* verilator lint_off UNUSEDSIGNAL */
  side_t reduce_side;
  /* verilator lint_on UNUSEDSIGNAL */

  assign reduce_side = side_pipe[PLANE_LAT+XF_ADD_LAT+XF_MUL_LAT-1];

  assert property (@(posedge clk) disable iff (!rst_n)
      valid_pipe[REDUCE_AT] && !reduce_side.oriented
      |-> &(lower_entry ^ upper_entry));
  assert property (@(posedge clk) disable iff (!rst_n)
      valid_pipe[REDUCE_AT] |-> &(lower_entry | upper_entry));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
