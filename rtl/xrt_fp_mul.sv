// FP32 multiplier with the rounded product and the exact 48-bit product.
module xrt_fp_mul
  import xrt_fp_pkg::*;
(
    input  logic      clk,
    input  fp32_t     a,
    input  fp32_t     b,
    output fp32_t     y,
    output fp_exact_t exact
);

  localparam int SLICE_W = 8;  // multiplier bits of one partial product
  localparam int SLICES = 3;
  localparam int PART_W = SIG_W + SLICE_W;
  localparam int SHIFT_W = 6;
  localparam int SHIFT_MAX = 50;  // every product bit is below the round bit
  localparam int PACK_W = 33;

  typedef logic signed [EXACT_EXP_W-1:0] exp_t;
  typedef logic [EXACT_SIG_W-1:0] sig_t;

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
  logic [5:0] a_zeros;
  logic [5:0] b_zeros;
  logic [7:0] a_exp;
  logic [7:0] b_exp;

  logic s1_sign;
  logic s1_nan;
  logic s1_inf;
  logic s1_zero;
  logic s1_special;
  exp_t s1_exp;  // exponent of sig = a_sig * b_sig, biased as in fp_exact_t
  logic [5:0] s1_zeros;  // leading zeros of the product, or one fewer
  logic [SLICES-1:0][PART_W-1:0] s1_part;  // a_sig times one slice of b_sig

  always_comb begin
    a_zero  = a[30:0] == '0;
    b_zero  = b[30:0] == '0;
    a_inf   = fp_is_inf(a);
    b_inf   = fp_is_inf(b);
    a_nan   = fp_is_nan(a);
    b_nan   = fp_is_nan(b);
    a_sig   = {a[30:23] != '0, a[22:0]};
    b_sig   = {b[30:23] != '0, b[22:0]};
    a_exp   = (a[30:23] == '0) ? 8'd1 : a[30:23];
    b_exp   = (b[30:23] == '0) ? 8'd1 : b[30:23];
    a_zeros = (a[30:23] == '0) ? 6'(frac_lzc(a[22:0])) + 6'd1 : 6'd0;
    b_zeros = (b[30:23] == '0) ? 6'(frac_lzc(b[22:0])) + 6'd1 : 6'd0;
  end

  always_ff @(posedge clk) begin
    s1_sign <= a[31] ^ b[31];
    s1_nan <= a_nan || b_nan || (a_inf && b_zero) || (a_zero && b_inf);
    s1_inf <= a_inf || b_inf;
    s1_zero <= a_zero || b_zero;
    s1_special <= a_inf || b_inf || a_nan || b_nan;
    s1_exp <= exp_t'(a_exp) + exp_t'(b_exp) - exp_t'(254);
    s1_zeros <= a_zeros + b_zeros;
    for (int slice = 0; slice < SLICES; slice++) begin
      s1_part[slice] <= a_sig * b_sig[SLICE_W*slice+:SLICE_W];
    end
  end

  // STAGE 2: SUM, NORMALIZE TO BIT 46 OR 47
  sig_t product;
  sig_t product_shifted;
  exp_t unbiased_high;  // exponent of bit 47 after the shift
  logic signed [EXACT_EXP_W:0] biased_high;
  logic signed [EXACT_EXP_W:0] biased_low;

  logic s2_sign;
  logic s2_nan;
  logic s2_inf;
  logic s2_zero;
  logic s2_special;
  sig_t s2_sig;
  exp_t s2_exact_exp_high;  // exact exponent when bit 47 leads
  exp_t s2_exact_exp_low;
  logic [SHIFT_W-1:0] s2_shift_high;  // right shift to the FP32 lsb
  logic [SHIFT_W-1:0] s2_shift_low;
  logic [8:0] s2_base_high;  // exponent field below the hidden bit
  logic [8:0] s2_base_low;

  function automatic logic [SHIFT_W-1:0] round_shift(logic signed [EXACT_EXP_W:0] biased,
                                                     logic [SHIFT_W-1:0] normal_shift);
    logic signed [EXACT_EXP_W+1:0] shift;
    shift = (EXACT_EXP_W + 2)'(normal_shift);
    if (biased < 1) begin
      shift = shift + (EXACT_EXP_W + 2)'(1) - (EXACT_EXP_W + 2)'(biased);
    end
    return (shift > (EXACT_EXP_W + 2)'(SHIFT_MAX)) ? SHIFT_W'(SHIFT_MAX) : SHIFT_W'(shift);
  endfunction

  function automatic logic [8:0] round_base(logic signed [EXACT_EXP_W:0] biased);
    return (biased >= 1) ? 9'(biased - 1) : 9'd0;
  endfunction

  always_comb begin
    product = sig_t'(s1_part[0]) + (sig_t'(s1_part[1]) << SLICE_W) +
        (sig_t'(s1_part[2]) << (2 * SLICE_W));
    product_shifted = product << s1_zeros;
    unbiased_high = s1_exp + exp_t'(1) - exp_t'(s1_zeros);
    biased_high = (EXACT_EXP_W + 1)'(unbiased_high) + (EXACT_EXP_W + 1)'(FP32_BIAS);
    biased_low = biased_high - (EXACT_EXP_W + 1)'(1);
  end

  always_ff @(posedge clk) begin
    s2_sign <= s1_sign;
    s2_nan <= s1_nan;
    s2_inf <= s1_inf;
    s2_zero <= s1_zero;
    s2_special <= s1_special;
    s2_sig <= product_shifted;
    s2_exact_exp_high <= s1_exp - exp_t'(s1_zeros);
    s2_exact_exp_low <= s1_exp - exp_t'(s1_zeros) - exp_t'(1);
    s2_shift_high <= round_shift(biased_high, SHIFT_W'(SIG_W));
    s2_shift_low <= round_shift(biased_low, SHIFT_W'(SIG_W - 1));
    s2_base_high <= round_base(biased_high);
    s2_base_low <= round_base(biased_low);
  end

  // STAGE 3: ROUND AND PACK
  logic lead_high;
  logic [SHIFT_W-1:0] shift;
  logic [8:0] base;
  logic [EXACT_SIG_W:0] extended;
  logic [SIG_W:0] window;
  logic [EXACT_SIG_W:0] sticky_mask;
  logic [SIG_W-1:0] kept;
  logic round_bit;
  logic sticky;
  logic [PACK_W-1:0] packed_value;
  fp32_t result;
  fp_exact_t exact_result;

  always_comb begin
    lead_high = s2_sig[EXACT_SIG_W-1];
    shift = lead_high ? s2_shift_high : s2_shift_low;
    base = lead_high ? s2_base_high : s2_base_low;

    // a guard zero below the product keeps the round bit in range
    extended = {s2_sig, 1'b0};
    window = (SIG_W + 1)'(extended >> shift);
    sticky_mask = ~({(EXACT_SIG_W + 1) {1'b1}} << shift);
    kept = window[SIG_W:1];
    round_bit = window[0];
    sticky = (extended & sticky_mask) != '0;
    packed_value = {1'b0, base, 23'd0} + PACK_W'(kept) + PACK_W'(round_bit && (sticky || kept[0]));

    if (s2_nan) begin
      result = FP32_QNAN;
    end else if (s2_inf || packed_value[PACK_W-1:23] >= 10'd255) begin
      result = {s2_sign, 8'hFF, 23'd0};
    end else if (s2_zero) begin
      result = {s2_sign, 31'd0};
    end else begin
      result = {s2_sign, packed_value[30:0]};
    end

    exact_result.sign = s2_sign;
    exact_result.zero = s2_zero && !s2_special;
    exact_result.special = s2_special;
    if (s2_special || s2_zero) begin
      exact_result.exp = '0;
      exact_result.sig = '0;
    end else if (lead_high) begin
      exact_result.exp = s2_exact_exp_high;
      exact_result.sig = s2_sig;
    end else begin
      exact_result.exp = s2_exact_exp_low;
      exact_result.sig = {s2_sig[EXACT_SIG_W-2:0], 1'b0};
    end
  end

  always_ff @(posedge clk) begin
    y <= result;
    exact <= exact_result;
  end

  if (SLICES * SLICE_W != SIG_W) begin : g_bad_slices
    $error("%0d slices of %0d bits do not cover the significand", SLICES, SLICE_W);
  end

`ifndef SYNTHESIS
  // ASSERTIONS
  assert property (@(posedge clk) fp_is_nan(result) |-> result == FP32_QNAN);
  assert property (@(posedge clk) exact_result.zero |-> !exact_result.special);
  assert property (@(posedge clk)
      !s2_zero && !s2_special && s2_sig[EXACT_SIG_W-1-:2] != '0
      |-> exact_result.sig[EXACT_SIG_W-1]);
`endif

endmodule
