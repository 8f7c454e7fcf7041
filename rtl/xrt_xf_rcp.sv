// Reciprocal in the extended slab format, correctly rounded to nearest even.
module xrt_xf_rcp
  import xrt_fp_pkg::*;
(
    input  logic clk,
    input  xf_t  a,
    output xf_t  y
);

  localparam int SHIFT_W = XF_EXP_W + 2;

  typedef logic signed [SHIFT_W-1:0] shift_t;

  typedef struct packed {
    logic sign;
    logic nan;
    logic infinite;
    logic zero;
    shift_t shift;  // XF_BIAS less the input exponent
  } side_t;

  // SIGNIFICAND RECIPROCAL
  // The significand goes in as an FP32 number m in [1, 2). 1/a is 1/m
  // scaled by a power of two, and XF has no subnormals, so 1/m rounded and
  // scaled the same way is 1/a rounded, unless it falls below 2^-510.
  fp32_t significand;
  xf_t   magnitude;

  assign significand = {1'b0, FP32_EXP_W'(FP32_BIAS), a[FRAC_W-1:0]};

  // The FP32 reciprocal is not needed, and synthesis removes its logic.
  /* verilator lint_off PINCONNECTEMPTY */
  xrt_fp_rcp significand_rcp (
      .clk(clk),
      .a  (significand),
      .y  (),
      .yx (magnitude)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // CLASS AND EXPONENT BESIDE THE PIPE
  side_t side_in;
  side_t side_pipe[FP_RCP_LAT];

  always_comb begin
    side_in.sign = a[XF_W-1];
    side_in.nan = xf_is_nan(a);
    side_in.infinite = xf_is_inf(a);
    side_in.zero = xf_is_zero(a);
    side_in.shift = shift_t'(XF_BIAS) - shift_t'(a[XF_W-2:FRAC_W]);
  end

  always_ff @(posedge clk) begin
    side_pipe[0] <= side_in;
    for (int stage = 1; stage < FP_RCP_LAT; stage++) begin
      side_pipe[stage] <= side_pipe[stage-1];
    end
  end

  // SCALE AND PACK
  side_t side_out;
  shift_t result_exp;
  xf_t result;

  always_comb begin
    side_out   = side_pipe[FP_RCP_LAT-1];
    result_exp = shift_t'(magnitude[XF_W-2:FRAC_W]) + side_out.shift;

    if (side_out.nan) begin
      result = XF_QNAN;
    end else if (side_out.zero) begin
      result = {side_out.sign, 10'h3FF, FRAC_W'(0)};
    end else if (side_out.infinite || result_exp < shift_t'(1)) begin
      result = {side_out.sign, (XF_W - 1)'(0)};
    end else begin
      result = {side_out.sign, result_exp[XF_EXP_W-1:0], magnitude[FRAC_W-1:0]};
    end
  end

  always_ff @(posedge clk) begin
    y <= result;
  end

`ifndef SYNTHESIS
  // ASSERTIONS
  // Every significand gives a positive reciprocal in (1/2, 1], so no scaled
  // result can overflow. The check waits until the pipe holds input values.
  logic magnitude_in_range;

  assign magnitude_in_range = !magnitude[XF_W-1] &&
      (magnitude[XF_W-2:FRAC_W] == XF_EXP_W'(XF_BIAS) ||
       magnitude[XF_W-2:FRAC_W] == XF_EXP_W'(XF_BIAS - 1));

  assert property (@(posedge clk) ##FP_RCP_LAT !$isunknown(magnitude) |-> magnitude_in_range);
  // Function calls stay out of the properties, which the coverage build
  // cannot instrument. Idle cycles carry whatever the pipe input holds, so
  // the checks take known inputs only.
  logic a_known_nan;
  logic a_known_number;
  logic y_nan;

  assign a_known_nan = !$isunknown(a) && xf_is_nan(a);
  assign a_known_number = !$isunknown(a) && !xf_is_nan(a);
  assign y_nan = xf_is_nan(y);

  assert property (@(posedge clk) a_known_nan |-> ##XF_RCP_LAT y == XF_QNAN);
  assert property (@(posedge clk) a_known_number |-> ##XF_RCP_LAT !y_nan);
  // A zero result has a zero fraction, once the pipe holds input values
  logic zero_result_clean;

  assign zero_result_clean = $isunknown(result) || !xf_is_zero(result) || result[FRAC_W-1:0] == '0;

  assert property (@(posedge clk) ##FP_RCP_LAT zero_result_clean);
`endif

endmodule
