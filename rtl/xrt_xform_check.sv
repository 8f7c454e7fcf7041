// Matrix check of an instance: finite elements and a determinant clear of zero.
module xrt_xform_check
  import xrt_fp_pkg::*;
(
    input  logic         clk,
    input  fp32_t [11:0] matrix,
    output logic         matrix_ok
);

  // Products, differences and sums, outer products, two sums, compare.
  localparam int CHECK_LAT = 2 * FP_MUL_LAT + 3 * FP_ADD_LAT + 1;
  localparam int TERMS = 3;

  localparam fp32_t MIN_BOUND = 32'h0D80_0000;  // 2^-100
  localparam logic [7:0] SCALE_SHIFT = 8'd20;  // 2^-20

  function automatic fp32_t fp_abs(fp32_t value);
    return value & 32'h7FFF_FFFF;
  endfunction

  function automatic fp32_t fp_negate(fp32_t value);
    return {~value[31], value[30:0]};
  endfunction

  // ELEMENT CHECK
  logic elements_finite;
  logic [CHECK_LAT-1:0] finite_pipe;

  always_comb begin
    elements_finite = 1'b1;
    for (int e = 0; e < 12; e++) begin
      if (fp_is_nan(matrix[e]) || fp_is_inf(matrix[e])) begin
        elements_finite = 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    finite_pipe <= {finite_pipe[CHECK_LAT-2:0], elements_finite};
  end

  // MINOR PRODUCTS
  // Rounding is symmetric in sign, so |a| x |b| is taken as |a x b| and each
  // minor product serves both the determinant and its bound.
  fp32_t [TERMS-1:0] minor_left_a;
  fp32_t [TERMS-1:0] minor_left_b;
  fp32_t [TERMS-1:0] minor_right_a;
  fp32_t [TERMS-1:0] minor_right_b;
  fp32_t [TERMS-1:0] minor_left;
  fp32_t [TERMS-1:0] minor_right;
  fp_exact_t [TERMS-1:0][1:0] unused_minor_exact;

  // c0 = m11 m22 - m12 m21, c1 = m10 m22 - m12 m20, c2 = m10 m21 - m11 m20
  assign minor_left_a  = {matrix[4], matrix[4], matrix[5]};
  assign minor_left_b  = {matrix[9], matrix[10], matrix[10]};
  assign minor_right_a = {matrix[5], matrix[6], matrix[6]};
  assign minor_right_b = {matrix[8], matrix[8], matrix[9]};

  for (genvar t = 0; t < TERMS; t++) begin : g_minor
    xrt_fp_mul u_left (
        .clk  (clk),
        .a    (minor_left_a[t]),
        .b    (minor_left_b[t]),
        .y    (minor_left[t]),
        .exact(unused_minor_exact[t][0])
    );

    xrt_fp_mul u_right (
        .clk  (clk),
        .a    (minor_right_a[t]),
        .b    (minor_right_b[t]),
        .y    (minor_right[t]),
        .exact(unused_minor_exact[t][1])
    );
  end

  // COFACTORS AND BOUNDS
  fp32_t [TERMS-1:0] cofactor;
  fp32_t [TERMS-1:0] bound;

  for (genvar t = 0; t < TERMS; t++) begin : g_cofactor
    xrt_fp_add u_cofactor (
        .clk(clk),
        .a  (minor_left[t]),
        .b  (fp_negate(minor_right[t])),
        .y  (cofactor[t])
    );

    xrt_fp_add u_bound (
        .clk(clk),
        .a  (fp_abs(minor_left[t])),
        .b  (fp_abs(minor_right[t])),
        .y  (bound[t])
    );
  end

  // OUTER PRODUCTS
  fp32_t [FP_MUL_LAT+FP_ADD_LAT-1:0][TERMS-1:0] top_row_pipe;
  fp32_t [TERMS-1:0] top_row;
  fp32_t [TERMS-1:0] det_term;
  fp32_t [TERMS-1:0] bound_term;
  fp_exact_t [TERMS-1:0][1:0] unused_outer_exact;

  always_ff @(posedge clk) begin
    top_row_pipe <= {top_row_pipe[FP_MUL_LAT+FP_ADD_LAT-2:0], {matrix[2], matrix[1], matrix[0]}};
  end

  assign top_row = top_row_pipe[FP_MUL_LAT+FP_ADD_LAT-1];

  for (genvar t = 0; t < TERMS; t++) begin : g_outer
    xrt_fp_mul u_det (
        .clk  (clk),
        .a    (top_row[t]),
        .b    (cofactor[t]),
        .y    (det_term[t]),
        .exact(unused_outer_exact[t][0])
    );

    xrt_fp_mul u_bound (
        .clk  (clk),
        .a    (fp_abs(top_row[t])),
        .b    (bound[t]),
        .y    (bound_term[t]),
        .exact(unused_outer_exact[t][1])
    );
  end

  // SUMS
  // det = ((m00 c0) - (m01 c1)) + (m02 c2), P likewise with magnitudes
  fp32_t det_partial;
  fp32_t bound_partial;
  fp32_t [FP_ADD_LAT-1:0][1:0] last_term_pipe;
  fp32_t det;
  fp32_t bound_total;

  always_ff @(posedge clk) begin
    last_term_pipe <= {last_term_pipe[FP_ADD_LAT-2:0], {bound_term[2], det_term[2]}};
  end

  xrt_fp_add u_det_partial (
      .clk(clk),
      .a  (det_term[0]),
      .b  (fp_negate(det_term[1])),
      .y  (det_partial)
  );

  xrt_fp_add u_bound_partial (
      .clk(clk),
      .a  (bound_term[0]),
      .b  (bound_term[1]),
      .y  (bound_partial)
  );

  xrt_fp_add u_det_total (
      .clk(clk),
      .a  (det_partial),
      .b  (last_term_pipe[FP_ADD_LAT-1][0]),
      .y  (det)
  );

  xrt_fp_add u_bound_total (
      .clk(clk),
      .a  (bound_partial),
      .b  (last_term_pipe[FP_ADD_LAT-1][1]),
      .y  (bound_total)
  );

  // COMPARE
  // Once P >= 2^-100 holds, 2^-20 x P is exact and only lowers the exponent.
  logic  bound_usable;
  fp32_t bound_scaled;

  always_comb begin
    bound_usable = !fp_is_nan(bound_total) && !fp_is_inf(bound_total) &&
        fp_le(MIN_BOUND, bound_total);
    bound_scaled = {1'b0, bound_total[30:23] - SCALE_SHIFT, bound_total[22:0]};
  end

  always_ff @(posedge clk) begin
    matrix_ok <= finite_pipe[CHECK_LAT-2] && bound_usable && fp_lt(bound_scaled, fp_abs(det));
  end

endmodule
