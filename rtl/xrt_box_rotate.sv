// Rotation front end: origins and slope reciprocals of the lower and upper planes of a node.
module xrt_box_rotate
  import xrt_pkg::*;
  import xrt_fp_pkg::*;
  import xrt_box_pkg::*;
(
    input  logic                    clk,
    input  logic                    in_oriented,
    input  fp32_t [       AXES-1:0] in_origin,
    input  fp32_t [       AXES-1:0] in_dir,
    input  xf_t   [       AXES-1:0] in_rcp,
    input  rot_t  [ROT_ENTRIES-1:0] in_rot,
    output xf_t   [       AXES-1:0] lower_origin,  // after ROTATE_ORIGIN_LAT edges
    output xf_t   [       AXES-1:0] upper_origin,
    output xf_t   [       AXES-1:0] lower_rcp,     // after ROTATE_LAT edges
    output xf_t   [       AXES-1:0] upper_rcp
);

  localparam int RAYS = 2;  // origin and direction
  localparam int ORIGIN = 0;
  localparam int DIR = 1;
  localparam int BOUND_DELAY = XF_ROT_MUL_LAT + 2 * XF_ADD_LAT;
  localparam int BOUND_SHIFT = 18;  // the bound is 2^-18 of the largest component
  localparam int FLAG_DELAY = ROTATE_LAT - 1;

  // INPUT STAGE
  fp32_t [RAYS-1:0][AXES-1:0] ray;
  rot_t [ROT_ENTRIES-1:0] rot;
  logic oriented;

  always_ff @(posedge clk) begin
    ray[ORIGIN] <= in_origin;
    ray[DIR] <= in_dir;
    rot <= in_rot;
    oriented <= in_oriented;
  end

  // ROTATION BOUNDS
  // A subnormal component counts by its leading one.
  logic [RAYS-1:0][XF_EXP_W-1:0] largest_exp;
  xf_t [RAYS-1:0] bound;
  xf_t [BOUND_DELAY-1:0][RAYS-1:0] bound_pipe;

  function automatic logic [XF_EXP_W-1:0] exponent_field(logic [FP32_W-2:0] magnitude);
    if (magnitude[30:23] != '0) begin
      return XF_EXP_W'(magnitude[30:23]) + XF_EXP_W'(XF_BIAS - FP32_BIAS);
    end
    if (magnitude[FRAC_W-1:0] == '0) begin
      return '0;
    end
    return XF_EXP_W'(XF_BIAS - FP32_BIAS) - XF_EXP_W'(frac_lzc(magnitude[FRAC_W-1:0]));
  endfunction

  always_comb begin
    for (int v = 0; v < RAYS; v++) begin
      largest_exp[v] = '0;
      for (int j = 0; j < AXES; j++) begin
        if (exponent_field(ray[v][j][FP32_W-2:0]) > largest_exp[v]) begin
          largest_exp[v] = exponent_field(ray[v][j][FP32_W-2:0]);
        end
      end
      if (largest_exp[v] == '0) begin
        bound[v] = '0;
      end else begin
        bound[v] = {1'b0, largest_exp[v] - XF_EXP_W'(BOUND_SHIFT), FRAC_W'(0)};
      end
    end
  end

  always_ff @(posedge clk) begin
    bound_pipe <= {bound_pipe[BOUND_DELAY-2:0], bound};
  end

  // ROTATED RAY
  // Each row sums its first two products, then adds the third.
  xf_t [RAYS-1:0][AXES-1:0][AXES-1:0] product;
  xf_t [RAYS-1:0][AXES-1:0] partial;
  xf_t [XF_ADD_LAT-1:0][RAYS-1:0][AXES-1:0] last_product_pipe;
  xf_t [RAYS-1:0][AXES-1:0] rotated;

  for (genvar v = 0; v < RAYS; v++) begin : g_ray
    for (genvar a = 0; a < AXES; a++) begin : g_row
      for (genvar j = 0; j < AXES; j++) begin : g_column
        xrt_xf_rot_mul u_product (
            .clk(clk),
            .a  (ray[v][j]),
            .r  (rot[AXES*a+j]),
            .y  (product[v][a][j])
        );
      end

      xrt_xf_add u_partial (
          .clk(clk),
          .a  (product[v][a][0]),
          .b  (product[v][a][1]),
          .y  (partial[v][a])
      );

      xrt_xf_add u_rotated (
          .clk(clk),
          .a  (partial[v][a]),
          .b  (last_product_pipe[XF_ADD_LAT-1][v][a]),
          .y  (rotated[v][a])
      );
    end
  end

  always_ff @(posedge clk) begin
    for (int v = 0; v < RAYS; v++) begin
      for (int a = 0; a < AXES; a++) begin
        last_product_pipe[0][v][a] <= product[v][a][2];
      end
    end
    for (int stage = 1; stage < XF_ADD_LAT; stage++) begin
      last_product_pipe[stage] <= last_product_pipe[stage-1];
    end
  end

  // DIRECTED SUMS
  // The lower plane takes the rotated value plus the bound rounded up, the
  // upper plane the value less the bound rounded down.
  xf_t [RAYS-1:0][AXES-1:0] lower_sum;
  xf_t [RAYS-1:0][AXES-1:0] upper_sum;

  for (genvar v = 0; v < RAYS; v++) begin : g_bound
    for (genvar a = 0; a < AXES; a++) begin : g_axis
      xrt_xf_add #(
          .ROUND(XF_ROUND_UP)
      ) u_lower (
          .clk(clk),
          .a  (rotated[v][a]),
          .b  (bound_pipe[BOUND_DELAY-1][v]),
          .y  (lower_sum[v][a])
      );

      xrt_xf_add #(
          .ROUND(XF_ROUND_DOWN)
      ) u_upper (
          .clk(clk),
          .a  (rotated[v][a]),
          .b  (xf_neg(bound_pipe[BOUND_DELAY-1][v])),
          .y  (upper_sum[v][a])
      );
    end
  end

  // SLOPE RECIPROCALS
  xf_t [AXES-1:0] lower_slope_rcp;
  xf_t [AXES-1:0] upper_slope_rcp;

  for (genvar a = 0; a < AXES; a++) begin : g_rcp
    xrt_xf_rcp u_lower (
        .clk(clk),
        .a  (lower_sum[DIR][a]),
        .y  (lower_slope_rcp[a])
    );

    xrt_xf_rcp u_upper (
        .clk(clk),
        .a  (upper_sum[DIR][a]),
        .y  (upper_slope_rcp[a])
    );
  end

  // AXIS-ALIGNED OPERANDS
  // An axis-aligned node takes the ray's own origin and reciprocal for both
  // planes, delayed to the outputs they replace.
  fp32_t [ROTATE_ORIGIN_LAT-2:0][AXES-1:0] origin_pipe;
  xf_t [ROTATE_LAT-1:0][AXES-1:0] rcp_pipe;
  logic [FLAG_DELAY-1:0] oriented_pipe;
  logic origin_oriented;
  logic rcp_oriented;

  always_ff @(posedge clk) begin
    origin_pipe <= {origin_pipe[ROTATE_ORIGIN_LAT-3:0], ray[ORIGIN]};
    rcp_pipe <= {rcp_pipe[ROTATE_LAT-2:0], in_rcp};
    oriented_pipe <= {oriented_pipe[FLAG_DELAY-2:0], oriented};
  end

  assign origin_oriented = oriented_pipe[ROTATE_ORIGIN_LAT-2];
  assign rcp_oriented = oriented_pipe[FLAG_DELAY-1];

  always_comb begin
    for (int a = 0; a < AXES; a++) begin
      if (origin_oriented) begin
        lower_origin[a] = lower_sum[ORIGIN][a];
        upper_origin[a] = upper_sum[ORIGIN][a];
      end else begin
        lower_origin[a] = fp_to_xf(origin_pipe[ROTATE_ORIGIN_LAT-2][a]);
        upper_origin[a] = fp_to_xf(origin_pipe[ROTATE_ORIGIN_LAT-2][a]);
      end
      if (rcp_oriented) begin
        lower_rcp[a] = lower_slope_rcp[a];
        upper_rcp[a] = upper_slope_rcp[a];
      end else begin
        lower_rcp[a] = rcp_pipe[ROTATE_LAT-1][a];
        upper_rcp[a] = rcp_pipe[ROTATE_LAT-1][a];
      end
    end
  end

`ifndef SYNTHESIS
  // ASSERTIONS
  // The bounds make the lower operands at least the upper ones, which only
  // a NaN escapes. Four-state runs hold unknown inputs between nodes, so the
  // check waits for known ones.
  logic inputs_known;
  logic [AXES-1:0] origin_ordered;
  logic [AXES-1:0] slope_ordered;

  assign inputs_known = !$isunknown({in_origin, in_dir, in_rot});

  always_comb begin
    for (int a = 0; a < AXES; a++) begin
      origin_ordered[a] = xf_le(upper_sum[ORIGIN][a], lower_sum[ORIGIN][a]) ||
          xf_is_nan(lower_sum[ORIGIN][a]) || xf_is_nan(upper_sum[ORIGIN][a]);
      slope_ordered[a] = xf_le(upper_sum[DIR][a], lower_sum[DIR][a]) ||
          xf_is_nan(lower_sum[DIR][a]) || xf_is_nan(upper_sum[DIR][a]);
    end
  end

  assert property (@(posedge clk)
      inputs_known |-> ##ROTATE_ORIGIN_LAT &origin_ordered && &slope_ordered);
`endif

endmodule
