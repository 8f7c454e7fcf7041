// Watertight shear-and-scale test of one triangle, one per cycle.
module xrt_tri_tester
  import xrt_fp_pkg::*;
  import xrt_tri_pkg::*;
(
    input  logic             clk,
    input  logic             rst_n,
    input  logic             in_valid,
    input  fp32_t [2:0][2:0] vertex,       // [vertex][axis]
    input  fp32_t [2:0]      origin,
    input  logic  [1:0]      kx,
    input  logic  [1:0]      ky,
    input  logic  [1:0]      kz,
    input  fp32_t            shear_x,
    input  fp32_t            shear_y,
    input  xf_t              shear_z,
    output logic             out_valid,
    output fp32_t            t,
    output fp32_t            u,
    output fp32_t            v,
    output logic             pass,         // edge signs agree and det is nonzero
    output logic             det_positive
);

  localparam int NUM_VERTICES = 3;
  localparam int NUM_EDGES = 3;
  localparam int AXIS_X = 0;  // kx after the permutation
  localparam int AXIS_Y = 1;
  localparam int AXIS_Z = 2;

  typedef fp32_t [NUM_VERTICES-1:0][2:0] vertex_set_t;
  typedef fp32_t [NUM_VERTICES-1:0][1:0] plane_set_t;
  typedef fp32_t [NUM_EDGES-1:0] edge_set_t;
  typedef xf_t [NUM_EDGES-1:0] xf_set_t;

  function automatic fp32_t pick_axis(fp32_t [2:0] value, logic [1:0] axis);
    case (axis)
      2'd0: return value[0];
      2'd1: return value[1];
      default: return value[2];
    endcase
  endfunction

  function automatic fp32_t negate(fp32_t value);
    return {~value[31], value[30:0]};
  endfunction

  // VALID

  logic [TESTER_LAT-1:0] valid_pipe;  // bit n holds the line n+1 cycles after entry

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_pipe <= '0;
    end else begin
      valid_pipe <= {valid_pipe[TESTER_LAT-2:0], in_valid};
    end
  end

  assign out_valid = valid_pipe[TESTER_LAT-1];

  // AXIS PERMUTATION

  vertex_set_t perm_vertex;
  fp32_t [2:0] perm_origin;
  fp32_t perm_shear_x;
  fp32_t perm_shear_y;
  xf_t perm_shear_z;

  always_ff @(posedge clk) begin
    for (int i = 0; i < NUM_VERTICES; i++) begin
      perm_vertex[i][AXIS_X] <= pick_axis(vertex[i], kx);
      perm_vertex[i][AXIS_Y] <= pick_axis(vertex[i], ky);
      perm_vertex[i][AXIS_Z] <= pick_axis(vertex[i], kz);
    end
    perm_origin[AXIS_X] <= pick_axis(origin, kx);
    perm_origin[AXIS_Y] <= pick_axis(origin, ky);
    perm_origin[AXIS_Z] <= pick_axis(origin, kz);
    perm_shear_x <= shear_x;
    perm_shear_y <= shear_y;
    perm_shear_z <= shear_z;
  end

  // VERTEX MINUS ORIGIN

  vertex_set_t rel;

  for (genvar i = 0; i < NUM_VERTICES; i++) begin : g_rel_vertex
    for (genvar k = 0; k < 3; k++) begin : g_rel_axis
      xrt_fp_add u_rel (
          .clk(clk),
          .a  (perm_vertex[i][k]),
          .b  (negate(perm_origin[k])),
          .y  (rel[i][k])
      );
    end
  end

  // SHEAR

  fp32_t shear_x_early;
  fp32_t shear_y_early;

  // One copy of each shear constant for every vertex multiplier. A single
  // register would drive the partial products of three multipliers, and that
  // fan-out alone costs a third of the first multiply stage in the full design.
  (* dont_touch = "true" *) fp32_t [NUM_VERTICES-1:0] shear_x_rel;
  (* dont_touch = "true" *) fp32_t [NUM_VERTICES-1:0] shear_y_rel;
  plane_set_t shear_product;
  plane_set_t rel_plane;
  plane_set_t rel_plane_late;
  fp_exact_t [NUM_VERTICES-1:0][1:0] unused_shear_exact;

  xrt_tri_delay #(
      .DEPTH (FP_ADD_LAT - 1),
      .data_t(fp32_t)
  ) u_shear_x_delay (
      .clk     (clk),
      .in_data (perm_shear_x),
      .out_data(shear_x_early)
  );

  xrt_tri_delay #(
      .DEPTH (FP_ADD_LAT - 1),
      .data_t(fp32_t)
  ) u_shear_y_delay (
      .clk     (clk),
      .in_data (perm_shear_y),
      .out_data(shear_y_early)
  );

  always_ff @(posedge clk) begin
    for (int i = 0; i < NUM_VERTICES; i++) begin
      shear_x_rel[i] <= shear_x_early;
      shear_y_rel[i] <= shear_y_early;
    end
  end

  for (genvar i = 0; i < NUM_VERTICES; i++) begin : g_shear
    assign rel_plane[i][AXIS_X] = rel[i][AXIS_X];
    assign rel_plane[i][AXIS_Y] = rel[i][AXIS_Y];

    xrt_fp_mul u_shear_x (
        .clk  (clk),
        .a    (shear_x_rel[i]),
        .b    (rel[i][AXIS_Z]),
        .y    (shear_product[i][AXIS_X]),
        .exact(unused_shear_exact[i][AXIS_X])
    );

    xrt_fp_mul u_shear_y (
        .clk  (clk),
        .a    (shear_y_rel[i]),
        .b    (rel[i][AXIS_Z]),
        .y    (shear_product[i][AXIS_Y]),
        .exact(unused_shear_exact[i][AXIS_Y])
    );
  end

  xrt_tri_delay #(
      .DEPTH (FP_MUL_LAT),
      .data_t(plane_set_t)
  ) u_rel_plane_delay (
      .clk     (clk),
      .in_data (rel_plane),
      .out_data(rel_plane_late)
  );

  plane_set_t proj;

  for (genvar i = 0; i < NUM_VERTICES; i++) begin : g_proj_vertex
    for (genvar k = 0; k < 2; k++) begin : g_proj_axis
      xrt_fp_add u_proj (
          .clk(clk),
          .a  (rel_plane_late[i][k]),
          .b  (negate(shear_product[i][k])),
          .y  (proj[i][k])
      );
    end
  end

  // EDGE FUNCTIONS
  // Edge e is the cross product of vertices e+2 and e+1 (U from C and B).

  edge_set_t edge_left;
  edge_set_t edge_right;
  fp_exact_t [NUM_EDGES-1:0] edge_left_exact;
  fp_exact_t [NUM_EDGES-1:0] edge_right_exact;

  for (genvar e = 0; e < NUM_EDGES; e++) begin : g_edge_prod
    localparam int FIRST = (e + 2) % NUM_VERTICES;
    localparam int SECOND = (e + 1) % NUM_VERTICES;

    xrt_fp_mul u_left (
        .clk  (clk),
        .a    (proj[FIRST][AXIS_X]),
        .b    (proj[SECOND][AXIS_Y]),
        .y    (edge_left[e]),
        .exact(edge_left_exact[e])
    );

    xrt_fp_mul u_right (
        .clk  (clk),
        .a    (proj[FIRST][AXIS_Y]),
        .b    (proj[SECOND][AXIS_X]),
        .y    (edge_right[e]),
        .exact(edge_right_exact[e])
    );
  end

  // Both differences run for every edge, and the wide one is chosen when the
  // FP32 one is a zero, so the recompute never holds the pipe.
  edge_set_t edge_narrow;
  edge_set_t edge_wide;
  edge_set_t edge_narrow_late;
  edge_set_t edge_wide_late;

  for (genvar e = 0; e < NUM_EDGES; e++) begin : g_edge_sub
    xrt_fp_add u_narrow (
        .clk(clk),
        .a  (edge_left[e]),
        .b  (negate(edge_right[e])),
        .y  (edge_narrow[e])
    );

    xrt_fp_wsub u_wide (
        .clk(clk),
        .p  (edge_left_exact[e]),
        .q  (edge_right_exact[e]),
        .y  (edge_wide[e])
    );
  end

  xrt_tri_delay #(
      .DEPTH (EDGE_SUB_LAT - FP_ADD_LAT),
      .data_t(edge_set_t)
  ) u_narrow_delay (
      .clk     (clk),
      .in_data (edge_narrow),
      .out_data(edge_narrow_late)
  );

  xrt_tri_delay #(
      .DEPTH (EDGE_SUB_LAT - FP_WSUB_LAT),
      .data_t(edge_set_t)
  ) u_wide_delay (
      .clk     (clk),
      .in_data (edge_wide),
      .out_data(edge_wide_late)
  );

  edge_set_t edge_value;

  always_ff @(posedge clk) begin
    for (int e = 0; e < NUM_EDGES; e++) begin
      edge_value[e] <= fp_is_zero(edge_narrow_late[e]) ? edge_wide_late[e] : edge_narrow_late[e];
    end
  end

  // SIGN TEST

  logic [NUM_EDGES-1:0] edge_nan;
  logic [NUM_EDGES-1:0] edge_negative;
  logic [NUM_EDGES-1:0] edge_positive;
  logic edge_ok;
  logic edge_ok_late;

  always_comb begin
    for (int e = 0; e < NUM_EDGES; e++) begin
      edge_nan[e] = fp_is_nan(edge_value[e]);
      edge_negative[e] = edge_value[e][31] && !fp_is_zero(edge_value[e]) && !edge_nan[e];
      edge_positive[e] = !edge_value[e][31] && !fp_is_zero(edge_value[e]) && !edge_nan[e];
    end
    edge_ok = (edge_nan == '0) && !((edge_negative != '0) && (edge_positive != '0));
  end

  xrt_tri_delay #(
      .DEPTH (TESTER_LAT - AT_EDGE),
      .data_t(logic)
  ) u_edge_ok_delay (
      .clk     (clk),
      .in_data (edge_ok),
      .out_data(edge_ok_late)
  );

  // DETERMINANT AND RECIPROCAL

  fp32_t sum_uv;
  fp32_t edge_w_late;
  fp32_t det;
  xf_t   det_rcp;

  xrt_fp_add u_sum_uv (
      .clk(clk),
      .a  (edge_value[0]),
      .b  (edge_value[1]),
      .y  (sum_uv)
  );

  xrt_tri_delay #(
      .DEPTH (FP_ADD_LAT),
      .data_t(fp32_t)
  ) u_edge_w_delay (
      .clk     (clk),
      .in_data (edge_value[2]),
      .out_data(edge_w_late)
  );

  xrt_fp_add u_det (
      .clk(clk),
      .a  (sum_uv),
      .b  (edge_w_late),
      .y  (det)
  );

  fp32_t unused_rcp_fp;

  xrt_fp_rcp u_rcp (
      .clk(clk),
      .a  (det),
      .y  (unused_rcp_fp),
      .yx (det_rcp)
  );

  logic [1:0] det_sign;  // nonzero, positive
  logic [1:0] det_sign_late;

  assign det_sign = {!fp_is_zero(det), !det[31] && !fp_is_zero(det) && !fp_is_nan(det)};

  xrt_tri_delay #(
      .DEPTH (TESTER_LAT - AT_DET),
      .data_t(logic [1:0])
  ) u_det_sign_delay (
      .clk     (clk),
      .in_data (det_sign),
      .out_data(det_sign_late)
  );

  // DEPTH SCALE

  xf_t shear_z_rel;
  xf_t [NUM_VERTICES-1:0] rel_z_xf;
  xf_t [NUM_VERTICES-1:0] depth_scale;
  xf_t [NUM_VERTICES-1:0] depth_scale_late;

  xrt_tri_delay #(
      .DEPTH (AT_REL_XF - AT_PERM),
      .data_t(xf_t)
  ) u_shear_z_delay (
      .clk     (clk),
      .in_data (perm_shear_z),
      .out_data(shear_z_rel)
  );

  always_ff @(posedge clk) begin
    for (int i = 0; i < NUM_VERTICES; i++) begin
      rel_z_xf[i] <= fp_to_xf(rel[i][AXIS_Z]);
    end
  end

  for (genvar i = 0; i < NUM_VERTICES; i++) begin : g_depth_scale
    xrt_xf_mul u_depth_scale (
        .clk(clk),
        .a  (shear_z_rel),
        .b  (rel_z_xf[i]),
        .y  (depth_scale[i])
    );
  end

  xrt_tri_delay #(
      .DEPTH (AT_EDGE_XF - AT_DEPTH_SCALE),
      .data_t(xf_set_t)
  ) u_depth_scale_delay (
      .clk     (clk),
      .in_data (depth_scale),
      .out_data(depth_scale_late)
  );

  // HIT DEPTH

  xf_set_t edge_xf;
  xf_set_t depth_term;
  xf_t depth_partial;
  xf_t depth_term_w_late;
  xf_t depth;

  always_ff @(posedge clk) begin
    for (int e = 0; e < NUM_EDGES; e++) begin
      edge_xf[e] <= fp_to_xf(edge_value[e]);
    end
  end

  for (genvar e = 0; e < NUM_EDGES; e++) begin : g_depth_term
    xrt_xf_mul u_depth_term (
        .clk(clk),
        .a  (edge_xf[e]),
        .b  (depth_scale_late[e]),
        .y  (depth_term[e])
    );
  end

  xrt_xf_add u_depth_partial (
      .clk(clk),
      .a  (depth_term[0]),
      .b  (depth_term[1]),
      .y  (depth_partial)
  );

  xrt_tri_delay #(
      .DEPTH (XF_ADD_LAT),
      .data_t(xf_t)
  ) u_depth_term_w_delay (
      .clk     (clk),
      .in_data (depth_term[2]),
      .out_data(depth_term_w_late)
  );

  xrt_xf_add u_depth (
      .clk(clk),
      .a  (depth_partial),
      .b  (depth_term_w_late),
      .y  (depth)
  );

  // SCALE BY 1/DET

  xf_t depth_late;
  xf_t det_rcp_late;
  xf_t [1:0] edge_uv_xf_late;

  xrt_tri_delay #(
      .DEPTH (AT_SCALE - AT_DEPTH),
      .data_t(xf_t)
  ) u_depth_delay (
      .clk     (clk),
      .in_data (depth),
      .out_data(depth_late)
  );

  xrt_tri_delay #(
      .DEPTH (AT_SCALE - AT_RCP),
      .data_t(xf_t)
  ) u_det_rcp_delay (
      .clk     (clk),
      .in_data (det_rcp),
      .out_data(det_rcp_late)
  );

  xrt_tri_delay #(
      .DEPTH (AT_SCALE - AT_EDGE_XF),
      .data_t(xf_t[1:0])
  ) u_edge_uv_delay (
      .clk     (clk),
      .in_data (edge_xf[1:0]),
      .out_data(edge_uv_xf_late)
  );

  xf_t t_xf;
  xf_t u_xf;
  xf_t v_xf;

  xrt_xf_mul u_scale_t (
      .clk(clk),
      .a  (depth_late),
      .b  (det_rcp_late),
      .y  (t_xf)
  );

  xrt_xf_mul u_scale_u (
      .clk(clk),
      .a  (edge_uv_xf_late[0]),
      .b  (det_rcp_late),
      .y  (u_xf)
  );

  xrt_xf_mul u_scale_v (
      .clk(clk),
      .a  (edge_uv_xf_late[1]),
      .b  (det_rcp_late),
      .y  (v_xf)
  );

  // OUTPUT

  always_ff @(posedge clk) begin
    t <= xf_to_fp(t_xf);
    u <= xf_to_fp(u_xf);
    v <= xf_to_fp(v_xf);
  end

  assign pass = edge_ok_late && det_sign_late[1];
  assign det_positive = det_sign_late[0];

`ifndef SYNTHESIS
  // ASSERTIONS
  // The disable condition reads rst_n as data, which is harmless in checks.
  /* verilator lint_off SYNCASYNCNET */
  logic det_nan;
  logic t_nan;
  logic edge_ok_at_det;

  assign det_nan = fp_is_nan(det);
  assign t_nan   = fp_is_nan(t);

  xrt_tri_delay #(
      .DEPTH (AT_DET - AT_EDGE),
      .data_t(logic)
  ) u_edge_ok_check_delay (
      .clk     (clk),
      .in_data (edge_ok),
      .out_data(edge_ok_at_det)
  );

  // Agreeing edges never hold infinities of opposite sign, so det is a number.
  assert property (@(posedge clk) disable iff (!rst_n)
      valid_pipe[AT_DET-1] && edge_ok_at_det |-> !det_nan);
  assert property (@(posedge clk) disable iff (!rst_n) out_valid && t_nan |-> t == FP32_QNAN);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
