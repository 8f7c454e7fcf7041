// FP32 value times a rotation element r / 16384, rounded to nearest even in the extended format.
module xrt_xf_rot_mul
  import xrt_fp_pkg::*;
(
    input  logic               clk,
    input  fp32_t              a,
    input  logic signed [15:0] r,
    output xf_t                y
);

  localparam int ROT_W = 16;
  localparam int ROT_FRAC_W = 14;  // r counts units of 2^-14
  localparam int ROT_LEAD_W = 4;
  localparam int PRODUCT_W = SIG_W + ROT_W;
  localparam int RESULT_EXP_W = XF_EXP_W + 2;
  localparam int PACK_W = RESULT_EXP_W + FRAC_W;

  typedef logic signed [RESULT_EXP_W-1:0] result_exp_t;

  // STAGE 1: CLASSIFY, NORMALIZE BOTH FACTORS
  // A subnormal FP32 value is exact in XF once its leading one is moved up.
  // The magnitude of r is up to 2^15, so it fits ROT_W bits unsigned.
  logic [4:0] a_zeros;
  logic [SIG_W-1:0] a_sig;
  result_exp_t a_exp;  // unbiased exponent of the leading one
  logic [ROT_W-1:0] r_magnitude;
  logic [ROT_LEAD_W-1:0] r_lead;
  logic [ROT_W-1:0] r_sig;

  logic s1_sign;
  logic s1_nan;
  logic s1_inf;
  logic s1_zero;
  result_exp_t s1_exp;  // biased exponent when bit 38 of the product leads
  logic [SIG_W-1:0] s1_a_sig;
  logic [ROT_W-1:0] s1_r_sig;

  always_comb begin
    a_zeros = frac_lzc(a[FRAC_W-1:0]);
    if (a[30:23] == '0) begin
      a_sig = {a[FRAC_W-1:0], 1'b0} << a_zeros;
      a_exp = result_exp_t'(-FP32_BIAS) - result_exp_t'(a_zeros);
    end else begin
      a_sig = {1'b1, a[FRAC_W-1:0]};
      a_exp = result_exp_t'(a[30:23]) - result_exp_t'(FP32_BIAS);
    end

    r_magnitude = r[ROT_W-1] ? ROT_W'(-r) : ROT_W'(r);
    r_lead = '0;
    for (int i = 1; i < ROT_W; i++) begin
      if (r_magnitude[i]) begin
        r_lead = ROT_LEAD_W'(i);
      end
    end
    r_sig = r_magnitude << (ROT_LEAD_W'(ROT_W - 1) - r_lead);
  end

  always_ff @(posedge clk) begin
    s1_sign  <= a[31] ^ r[ROT_W-1];
    s1_nan   <= fp_is_nan(a) || (fp_is_inf(a) && r == '0);
    s1_inf   <= fp_is_inf(a);
    s1_zero  <= fp_is_zero(a) || r == '0;
    s1_exp   <= a_exp + result_exp_t'(r_lead) - result_exp_t'(ROT_FRAC_W) + result_exp_t'(XF_BIAS);
    s1_a_sig <= a_sig;
    s1_r_sig <= r_sig;
  end

  // STAGE 2: MULTIPLY, PICK THE ROUNDING POSITION
  logic [PRODUCT_W-1:0] product;
  logic lead_high;

  logic s2_sign;
  logic s2_nan;
  logic s2_inf;
  logic s2_zero;
  result_exp_t s2_exp;
  logic [SIG_W-1:0] s2_kept;
  logic s2_round;
  logic s2_sticky;

  always_comb begin
    product   = s1_a_sig * s1_r_sig;
    lead_high = product[PRODUCT_W-1];
  end

  always_ff @(posedge clk) begin
    s2_sign <= s1_sign;
    s2_nan  <= s1_nan;
    s2_inf  <= s1_inf;
    s2_zero <= s1_zero;
    s2_exp  <= s1_exp + result_exp_t'(lead_high);
    if (lead_high) begin
      s2_kept   <= product[PRODUCT_W-1-:SIG_W];
      s2_round  <= product[ROT_W-1];
      s2_sticky <= product[ROT_W-2:0] != '0;
    end else begin
      s2_kept   <= product[PRODUCT_W-2-:SIG_W];
      s2_round  <= product[ROT_W-2];
      s2_sticky <= product[ROT_W-3:0] != '0;
    end
  end

  // STAGE 3: ROUND AND PACK
  // Finite factors keep the result between 2^-163 and 2^129, far inside the
  // XF range, so there is no overflow or flush.
  logic signed [PACK_W-1:0] packed_value;
  result_exp_t packed_exp;
  xf_t result;

  always_comb begin
    // the hidden bit of kept adds the missing one to the exponent field
    packed_value = {s2_exp - result_exp_t'(1), FRAC_W'(0)} + PACK_W'(s2_kept) +
        PACK_W'(s2_round && (s2_sticky || s2_kept[0]));
    packed_exp = packed_value[PACK_W-1:FRAC_W];

    if (s2_nan) begin
      result = XF_QNAN;
    end else if (s2_inf) begin
      result = {s2_sign, 10'h3FF, FRAC_W'(0)};
    end else if (s2_zero) begin
      result = {s2_sign, (XF_W - 1)'(0)};
    end else begin
      result = {s2_sign, packed_exp[XF_EXP_W-1:0], packed_value[FRAC_W-1:0]};
    end
  end

  always_ff @(posedge clk) begin
    y <= result;
  end

  if (XF_ROT_MUL_LAT != 3) begin : g_bad_latency
    $error("XF_ROT_MUL_LAT is %0d, the pipe has three stages", XF_ROT_MUL_LAT);
  end

`ifndef SYNTHESIS
  // ASSERTIONS
  localparam int RESULT_AT = XF_ROT_MUL_LAT - 1;  // edges from an input to its stage 3 values

  // Idle cycles carry whatever the pipe input holds, unknown in four-state
  // simulation, so the checks take known inputs only.
  logic inputs_known;
  logic nan_inputs;
  logic finite_inputs;

  assign inputs_known = !$isunknown({a, r});
  assign nan_inputs = fp_is_nan(a) || (fp_is_inf(a) && r == '0);
  assign finite_inputs = !fp_is_nan(a) && !fp_is_inf(a);

  // Function calls stay out of the properties, which the coverage build
  // cannot instrument.
  logic y_nan;
  logic range_checked;
  logic exp_in_range;

  assign y_nan = xf_is_nan(y);
  assign range_checked = inputs_known && finite_inputs && !fp_is_zero(a) && r != '0;
  assign exp_in_range = packed_exp >= result_exp_t'(XF_BIAS - 163) &&
      packed_exp <= result_exp_t'(XF_BIAS + 128);

  assert property (@(posedge clk) inputs_known && nan_inputs |-> ##XF_ROT_MUL_LAT y == XF_QNAN);
  assert property (@(posedge clk) inputs_known && !nan_inputs |-> ##XF_ROT_MUL_LAT !y_nan);
  assert property (@(posedge clk) range_checked |-> ##RESULT_AT exp_in_range);
`endif

endmodule
