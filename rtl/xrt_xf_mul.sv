// Multiplier in the extended slab format, round to nearest even with flush to zero.
module xrt_xf_mul
  import xrt_fp_pkg::*;
(
    input  logic clk,
    input  xf_t  a,
    input  xf_t  b,
    output xf_t  y
);

  localparam int SLICE_W = 8;  // multiplier bits of one partial product
  localparam int SLICES = 3;
  localparam int PART_W = SIG_W + SLICE_W;
  localparam int RESULT_EXP_W = XF_EXP_W + 2;
  localparam int PACK_W = RESULT_EXP_W + FRAC_W;
  localparam int XF_EXP_MAX = 1023;

  typedef logic signed [RESULT_EXP_W-1:0] result_exp_t;

  // STAGE 1: CLASSIFY, PARTIAL PRODUCTS
  // Slices of eight multiplier bits keep each product tree to eight rows, so
  // stage 1 has room for the operand selects in front of it.
  logic a_zero;
  logic b_zero;
  logic a_inf;
  logic b_inf;
  logic a_nan;
  logic b_nan;
  logic [SIG_W-1:0] a_sig;
  logic [SIG_W-1:0] b_sig;

  logic s1_sign;
  logic s1_nan;
  logic s1_inf;
  logic s1_zero;
  result_exp_t s1_exp;  // biased exponent when bit 46 of the product leads
  logic [SLICES-1:0][PART_W-1:0] s1_part;  // a_sig times one slice of b_sig

  always_comb begin
    a_zero = xf_is_zero(a);
    b_zero = xf_is_zero(b);
    a_inf  = xf_is_inf(a);
    b_inf  = xf_is_inf(b);
    a_nan  = xf_is_nan(a);
    b_nan  = xf_is_nan(b);
    a_sig  = {1'b1, a[22:0]};
    b_sig  = {1'b1, b[22:0]};
  end

  always_ff @(posedge clk) begin
    s1_sign <= a[33] ^ b[33];
    s1_nan  <= a_nan || b_nan || (a_inf && b_zero) || (a_zero && b_inf);
    s1_inf  <= a_inf || b_inf;
    s1_zero <= a_zero || b_zero;
    s1_exp  <= result_exp_t'(a[32:23]) + result_exp_t'(b[32:23]) - result_exp_t'(XF_BIAS);
    for (int slice = 0; slice < SLICES; slice++) begin
      s1_part[slice] <= a_sig * b_sig[SLICE_W*slice+:SLICE_W];
    end
  end

  // STAGE 2: SUM, PICK THE ROUNDING POSITION
  logic [EXACT_SIG_W-1:0] product;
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
    product = EXACT_SIG_W'(s1_part[0]) + (EXACT_SIG_W'(s1_part[1]) << SLICE_W) +
        (EXACT_SIG_W'(s1_part[2]) << (2 * SLICE_W));
    lead_high = product[EXACT_SIG_W-1];
  end

  always_ff @(posedge clk) begin
    s2_sign <= s1_sign;
    s2_nan  <= s1_nan;
    s2_inf  <= s1_inf;
    s2_zero <= s1_zero;
    s2_exp  <= s1_exp + result_exp_t'(lead_high);
    if (lead_high) begin
      s2_kept   <= product[EXACT_SIG_W-1:SIG_W];
      s2_round  <= product[SIG_W-1];
      s2_sticky <= product[SIG_W-2:0] != '0;
    end else begin
      s2_kept   <= product[EXACT_SIG_W-2:SIG_W-1];
      s2_round  <= product[SIG_W-2];
      s2_sticky <= product[SIG_W-3:0] != '0;
    end
  end

  // STAGE 3: ROUND AND PACK
  logic signed [PACK_W-1:0] packed_value;
  result_exp_t packed_exp;
  xf_t result;

  always_comb begin
    // the hidden bit of kept adds the missing one to the exponent field
    packed_value = {s2_exp - result_exp_t'(1), 23'd0} + PACK_W'(s2_kept) +
        PACK_W'(s2_round && (s2_sticky || s2_kept[0]));
    packed_exp = packed_value[PACK_W-1:FRAC_W];

    if (s2_nan) begin
      result = XF_QNAN;
    end else if (s2_inf || packed_exp >= result_exp_t'(XF_EXP_MAX)) begin
      result = {s2_sign, 10'h3FF, 23'd0};
    end else if (s2_zero || packed_exp < result_exp_t'(1)) begin
      result = {s2_sign, 33'd0};
    end else begin
      result = {s2_sign, packed_exp[XF_EXP_W-1:0], packed_value[FRAC_W-1:0]};
    end
  end

  always_ff @(posedge clk) begin
    y <= result;
  end

  if (SLICES * SLICE_W != SIG_W) begin : g_bad_slices
    $error("%0d slices of %0d bits do not cover the significand", SLICES, SLICE_W);
  end

`ifndef SYNTHESIS
  // ASSERTIONS
  assert property (@(posedge clk) xf_is_nan(result) |-> result == XF_QNAN);
  assert property (@(posedge clk) xf_is_zero(result) |-> result[FRAC_W-1:0] == '0);
`endif

endmodule
