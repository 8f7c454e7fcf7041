// Instance matrix at the ray's time, blended per element from the two poses of a motion record.
module xrt_xform_interp
  import xrt_pkg::*;
  import xrt_fp_pkg::*;
#(
    parameter int ADD_STAGES = 2,
    localparam int LAT = FP_MUL_LAT + ADD_STAGES
) (
    input  logic             clk,
    input  logic             motion,
    input  fp32_t     [11:0] matrix0,
    input  fp32_t     [11:0] matrix1,
    input  ray_time_t        time_in,
    output fp32_t     [11:0] matrix    // LAT cycles after the input
);

  localparam int ELEMENTS = 12;
  localparam fp32_t FP32_NEG_ZERO = 32'h8000_0000;

  // OPERANDS
  // A static record goes through the same arithmetic as (m0 x 1) + (-0 x +0),
  // which returns each element of M0 unchanged. The one exception is a NaN,
  // which comes out as the quiet NaN, and a NaN element is bad either way.
  fp32_t weight0;
  fp32_t weight1;
  fp32_t [ELEMENTS-1:0] pose1;

  always_comb begin
    weight0 = motion ? time_in.w0 : FP32_ONE;
    weight1 = motion ? time_in.ray_time : FP32_NEG_ZERO;
    pose1   = motion ? matrix1 : '0;
  end

  // PRODUCTS AND SUMS
  fp32_t [ELEMENTS-1:0] product0;
  fp32_t [ELEMENTS-1:0] product1;
  fp_exact_t [ELEMENTS-1:0][1:0] unused_exact;

  for (genvar e = 0; e < ELEMENTS; e++) begin : g_element
    xrt_fp_mul u_pose0 (
        .clk  (clk),
        .a    (weight0),
        .b    (matrix0[e]),
        .y    (product0[e]),
        .exact(unused_exact[e][0])
    );

    xrt_fp_mul u_pose1 (
        .clk  (clk),
        .a    (weight1),
        .b    (pose1[e]),
        .y    (product1[e]),
        .exact(unused_exact[e][1])
    );

    xrt_fp_add #(
        .STAGES(ADD_STAGES)
    ) u_sum (
        .clk(clk),
        .a  (product0[e]),
        .b  (product1[e]),
        .y  (matrix[e])
    );
  end

`ifndef SYNTHESIS
  // ASSERTIONS
  // A static record leaves with M0, once the pipe holds only real inputs.
  int unsigned cycles_seen;

  initial begin
    cycles_seen = 0;
  end

  always @(posedge clk) begin
    cycles_seen <= cycles_seen + 1;
  end

  for (genvar e = 0; e < ELEMENTS; e++) begin : g_static_check
    assert property (@(posedge clk) cycles_seen > LAT && !$isunknown(
        $past(motion, LAT)
    ) && !$past(
        motion, LAT
    ) && !$isunknown(
        $past(matrix0[e], LAT)
    ) && !fp_is_nan(
        $past(matrix0[e], LAT)
    ) |-> matrix[e] == $past(
        matrix0[e], LAT
    ))
    else $error("static element %0d changed in the interpolation", e);
  end
`endif

endmodule
