// FP32 reciprocal, correctly rounded to FP32 and to the extended slab format.
module xrt_fp_rcp
  import xrt_fp_pkg::*;
(
    input  logic  clk,
    input  fp32_t a,
    output fp32_t y,
    output xf_t   yx
);

  localparam int INDEX_W = 6;  // table intervals of 1/64
  localparam int SLOPE_IN_W = 12;  // significand bits below the index used by the slope
  localparam int SEED_W = 17;  // seed in units of 2^-17
  localparam int SLOPE_W = 12;  // slope in units of 2^-12
  localparam int SLOPE_SHIFT = 13;
  localparam int ERROR_W = 27;  // low bits of 2^40 - m * seed, which is below 2^26
  localparam int ERROR_DROP = 12;
  localparam int STEP_W = ERROR_W - ERROR_DROP;
  localparam int STEP_SHIFT = 18;
  localparam int QUOTIENT_W = SIG_W + 2;  // floor(2^48 / m), at most 2^25
  localparam int HALF_W = QUOTIENT_W / 2;
  localparam int REMAINDER_W = 27;
  localparam int EXP_W = 9;  // unbiased input exponent, -149 to 127
  localparam int PACK_W = 35;

  typedef logic signed [EXP_W-1:0] exp_t;
  typedef logic [SEED_W+SLOPE_W-1:0] entry_t;

  // Linear fit of 1/x on each interval [1 + i/64, 1 + (i+1)/64): the secant
  // lowered by half its largest gap, seed and slope rounded to their units.
  // Newton-Raphson then leaves floor(2^48 / m) or one less, for every m.
  function automatic entry_t seed_entry(logic [INDEX_W-1:0] index);
    entry_t entry;
    case (index)
      6'd0: entry = {17'd131068, 12'd4033};
      6'd1: entry = {17'd129052, 12'd3911};
      6'd2: entry = {17'd127097, 12'd3794};
      6'd3: entry = {17'd125200, 12'd3682};
      6'd4: entry = {17'd123359, 12'd3576};
      6'd5: entry = {17'd121571, 12'd3474};
      6'd6: entry = {17'd119834, 12'd3376};
      6'd7: entry = {17'd118147, 12'd3282};
      6'd8: entry = {17'd116506, 12'd3192};
      6'd9: entry = {17'd114910, 12'd3106};
      6'd10: entry = {17'd113357, 12'd3023};
      6'd11: entry = {17'd111846, 12'd2943};
      6'd12: entry = {17'd110374, 12'd2867};
      6'd13: entry = {17'd108941, 12'd2793};
      6'd14: entry = {17'd107544, 12'd2723};
      6'd15: entry = {17'd106183, 12'd2655};
      6'd16: entry = {17'd104856, 12'd2589};
      6'd17: entry = {17'd103561, 12'd2526};
      6'd18: entry = {17'd102298, 12'd2465};
      6'd19: entry = {17'd101066, 12'd2406};
      6'd20: entry = {17'd99863, 12'd2350};
      6'd21: entry = {17'd98688, 12'd2295};
      6'd22: entry = {17'd97540, 12'd2242};
      6'd23: entry = {17'd96419, 12'd2191};
      6'd24: entry = {17'd95324, 12'd2142};
      6'd25: entry = {17'd94253, 12'd2095};
      6'd26: entry = {17'd93205, 12'd2049};
      6'd27: entry = {17'd92181, 12'd2004};
      6'd28: entry = {17'd91179, 12'd1961};
      6'd29: entry = {17'd90199, 12'd1919};
      6'd30: entry = {17'd89239, 12'd1879};
      6'd31: entry = {17'd88300, 12'd1840};
      6'd32: entry = {17'd87380, 12'd1802};
      6'd33: entry = {17'd86479, 12'd1765};
      6'd34: entry = {17'd85597, 12'd1729};
      6'd35: entry = {17'd84732, 12'd1695};
      6'd36: entry = {17'd83885, 12'd1661};
      6'd37: entry = {17'd83055, 12'd1629};
      6'd38: entry = {17'd82240, 12'd1597};
      6'd39: entry = {17'd81442, 12'd1566};
      6'd40: entry = {17'd80659, 12'd1536};
      6'd41: entry = {17'd79891, 12'd1507};
      6'd42: entry = {17'd79137, 12'd1479};
      6'd43: entry = {17'd78397, 12'd1452};
      6'd44: entry = {17'd77671, 12'd1425};
      6'd45: entry = {17'd76959, 12'd1399};
      6'd46: entry = {17'd76259, 12'd1374};
      6'd47: entry = {17'd75572, 12'd1350};
      6'd48: entry = {17'd74898, 12'd1326};
      6'd49: entry = {17'd74235, 12'd1302};
      6'd50: entry = {17'd73584, 12'd1280};
      6'd51: entry = {17'd72944, 12'd1258};
      6'd52: entry = {17'd72315, 12'd1236};
      6'd53: entry = {17'd71697, 12'd1215};
      6'd54: entry = {17'd71089, 12'd1195};
      6'd55: entry = {17'd70492, 12'd1175};
      6'd56: entry = {17'd69904, 12'd1155};
      6'd57: entry = {17'd69327, 12'd1137};
      6'd58: entry = {17'd68759, 12'd1118};
      6'd59: entry = {17'd68200, 12'd1100};
      6'd60: entry = {17'd67650, 12'd1082};
      6'd61: entry = {17'd67108, 12'd1065};
      6'd62: entry = {17'd66576, 12'd1048};
      6'd63: entry = {17'd66052, 12'd1032};
      default: entry = '0;
    endcase
    return entry;
  endfunction

  // STAGE 1: CLASSIFY, NORMALIZE, TABLE
  logic [4:0] zeros;
  logic [SIG_W-1:0] significand;
  exp_t exponent;
  entry_t entry;

  logic s1_sign;
  logic s1_nan;
  logic s1_inf;
  logic s1_zero;
  logic s1_power;  // significand 1.0, the quotient is exact
  exp_t s1_exp;
  logic [SIG_W-1:0] s1_sig;
  logic [SEED_W-1:0] s1_seed_base;
  logic [SLOPE_W-1:0] s1_slope;

  always_comb begin
    zeros = frac_lzc(a[22:0]);
    if (a[30:23] == '0) begin
      significand = {a[22:0], 1'b0} << zeros;
      exponent = exp_t'(-127) - exp_t'(zeros);
    end else begin
      significand = {1'b1, a[22:0]};
      exponent = exp_t'(a[30:23]) - exp_t'(FP32_BIAS);
    end
    entry = seed_entry(significand[FRAC_W-1-:INDEX_W]);
  end

  always_ff @(posedge clk) begin
    s1_sign <= a[31];
    s1_nan <= fp_is_nan(a);
    s1_inf <= fp_is_inf(a);
    s1_zero <= fp_is_zero(a);
    s1_power <= significand[FRAC_W-1:0] == '0;
    s1_exp <= exponent;
    s1_sig <= significand;
    s1_seed_base <= entry[SEED_W+SLOPE_W-1:SLOPE_W];
    s1_slope <= entry[SLOPE_W-1:0];
  end

  // STAGE 2: SEED
  logic [SLOPE_W+SLOPE_IN_W-1:0] slope_product;
  logic [SEED_W-1:0] seed;

  logic s2_sign;
  logic s2_nan;
  logic s2_inf;
  logic s2_zero;
  logic s2_power;
  exp_t s2_exp;
  logic [SIG_W-1:0] s2_sig;
  logic [SEED_W-1:0] s2_seed;

  always_comb begin
    slope_product = s1_slope * s1_sig[FRAC_W-INDEX_W-1-:SLOPE_IN_W];
    seed = s1_seed_base - SEED_W'(slope_product >> SLOPE_SHIFT);
  end

  always_ff @(posedge clk) begin
    s2_sign  <= s1_sign;
    s2_nan   <= s1_nan;
    s2_inf   <= s1_inf;
    s2_zero  <= s1_zero;
    s2_power <= s1_power;
    s2_exp   <= s1_exp;
    s2_sig   <= s1_sig;
    s2_seed  <= seed;
  end

  // STAGE 3: SEED ERROR
  // The complement of the low product bits is 2^40 - m * seed - 1, exact
  // because that difference is below 2^26.
  logic [ERROR_W-1:0] seed_error;

  logic s3_sign;
  logic s3_nan;
  logic s3_inf;
  logic s3_zero;
  logic s3_power;
  exp_t s3_exp;
  logic [SIG_W-1:0] s3_sig;
  logic [SEED_W-1:0] s3_seed;
  logic signed [STEP_W-1:0] s3_error;

  always_comb begin
    seed_error = ~ERROR_W'(s2_sig * s2_seed);
  end

  always_ff @(posedge clk) begin
    s3_sign  <= s2_sign;
    s3_nan   <= s2_nan;
    s3_inf   <= s2_inf;
    s3_zero  <= s2_zero;
    s3_power <= s2_power;
    s3_exp   <= s2_exp;
    s3_sig   <= s2_sig;
    s3_seed  <= s2_seed;
    s3_error <= STEP_W'(seed_error >> ERROR_DROP);
  end

  // STAGE 4: NEWTON STEP PRODUCT
  logic s4_sign;
  logic s4_nan;
  logic s4_inf;
  logic s4_zero;
  logic s4_power;
  exp_t s4_exp;
  logic [SIG_W-1:0] s4_sig;
  logic [SEED_W-1:0] s4_seed;
  logic signed [SEED_W+STEP_W:0] s4_step;

  always_ff @(posedge clk) begin
    s4_sign  <= s3_sign;
    s4_nan   <= s3_nan;
    s4_inf   <= s3_inf;
    s4_zero  <= s3_zero;
    s4_power <= s3_power;
    s4_exp   <= s3_exp;
    s4_sig   <= s3_sig;
    s4_seed  <= s3_seed;
    s4_step  <= $signed({1'b0, s3_seed}) * s3_error;
  end

  // STAGE 5: QUOTIENT ESTIMATE
  logic signed [QUOTIENT_W+2:0] refined;  // 2^27 / x
  logic [QUOTIENT_W-1:0] estimate;

  logic s5_sign;
  logic s5_nan;
  logic s5_inf;
  logic s5_zero;
  logic s5_power;
  exp_t s5_exp;
  logic [SIG_W-1:0] s5_sig;
  logic [QUOTIENT_W-1:0] s5_estimate;
  logic [QUOTIENT_W-1:0] s5_estimate_next;

  always_comb begin
    refined  = $signed({1'b0, s4_seed, 10'd0}) + (QUOTIENT_W + 3)'(s4_step >>> STEP_SHIFT);
    estimate = QUOTIENT_W'(refined >>> 2);
  end

  always_ff @(posedge clk) begin
    s5_sign <= s4_sign;
    s5_nan <= s4_nan;
    s5_inf <= s4_inf;
    s5_zero <= s4_zero;
    s5_power <= s4_power;
    s5_exp <= s4_exp;
    s5_sig <= s4_sig;
    s5_estimate <= estimate;
    s5_estimate_next <= estimate + QUOTIENT_W'(1);
  end

  // STAGE 6: REMAINDER PARTIAL PRODUCTS
  // Only the low bits matter, the remainder 2^48 - m * estimate is below 2m.
  logic s6_sign;
  logic s6_nan;
  logic s6_inf;
  logic s6_zero;
  logic s6_power;
  exp_t s6_exp;
  logic [SIG_W-1:0] s6_sig;
  logic [QUOTIENT_W-1:0] s6_estimate;
  logic [QUOTIENT_W-1:0] s6_estimate_next;
  logic [REMAINDER_W-1:0] s6_part_low;
  logic [REMAINDER_W-HALF_W-1:0] s6_part_high;

  always_ff @(posedge clk) begin
    s6_sign <= s5_sign;
    s6_nan <= s5_nan;
    s6_inf <= s5_inf;
    s6_zero <= s5_zero;
    s6_power <= s5_power;
    s6_exp <= s5_exp;
    s6_sig <= s5_sig;
    s6_estimate <= s5_estimate;
    s6_estimate_next <= s5_estimate_next;
    s6_part_low <= REMAINDER_W'(s5_sig * s5_estimate[HALF_W-1:0]);
    s6_part_high <= (REMAINDER_W - HALF_W)'(s5_sig * s5_estimate[QUOTIENT_W-1:HALF_W]);
  end

  // STAGE 7: CORRECTION
  logic [REMAINDER_W-1:0] remainder;
  logic [REMAINDER_W-1:0] remainder_less_sig;

  logic s7_sign;
  logic s7_nan;
  logic s7_inf;
  logic s7_zero;
  logic s7_power;
  exp_t s7_exp;
  logic [QUOTIENT_W-1:0] s7_quotient;

  always_comb begin
    remainder = REMAINDER_W'(0) - s6_part_low - {s6_part_high, HALF_W'(0)};
    remainder_less_sig = remainder - REMAINDER_W'(s6_sig);
  end

  always_ff @(posedge clk) begin
    s7_sign <= s6_sign;
    s7_nan <= s6_nan;
    s7_inf <= s6_inf;
    s7_zero <= s6_zero;
    s7_power <= s6_power;
    s7_exp <= s6_exp;
    s7_quotient <= remainder_less_sig[REMAINDER_W-1] ? s6_estimate : s6_estimate_next;
  end

  // STAGE 8: ROUND AND PACK
  // The quotient is exact only for a significand of 1.0, otherwise the
  // remainder is nonzero and the sticky bit is set.
  logic lead_high;
  logic [QUOTIENT_W-1:1] aligned;  // leading one at the top
  logic signed [EXP_W:0] result_exp;  // unbiased exponent of the leading one
  logic signed [EXP_W:0] fp_biased;
  logic [1:0] fp_shift;
  logic [QUOTIENT_W-1:1] fp_window;
  logic [SIG_W-1:0] fp_kept;
  logic fp_round;
  logic [PACK_W-1:0] fp_packed;
  logic [SIG_W-1:0] xf_kept;
  logic xf_round;
  logic [XF_W-2:0] xf_packed;
  fp32_t fp_result;
  xf_t xf_result;

  always_comb begin
    lead_high = s7_quotient[QUOTIENT_W-1];
    aligned = lead_high ? s7_quotient[QUOTIENT_W-1:1] : s7_quotient[QUOTIENT_W-2:0];
    result_exp = lead_high ? -(EXP_W + 1)'(s7_exp) : -(EXP_W + 1)'(s7_exp) - (EXP_W + 1)'(1);

    // FP32, subnormal only for inputs of 2^126 and up, two bits of shift
    fp_biased = result_exp + (EXP_W + 1)'(FP32_BIAS);
    fp_shift = (fp_biased >= 1) ? 2'd0 : 2'(1 - fp_biased);
    fp_window = aligned >> fp_shift;
    fp_kept = fp_window[QUOTIENT_W-1:2];
    fp_round = fp_window[1];
    fp_packed = {(fp_biased >= 1) ? 12'(fp_biased - 1) : 12'd0, 23'd0} + PACK_W'(fp_kept) +
        PACK_W'(fp_round && (!s7_power || fp_kept[0]));

    xf_kept = aligned[QUOTIENT_W-1:2];
    xf_round = aligned[1];
    xf_packed = {10'(result_exp + (EXP_W + 1)'(XF_BIAS - 1)), 23'd0} + (XF_W - 1)'(xf_kept) +
        (XF_W - 1)'(xf_round && (!s7_power || xf_kept[0]));

    if (s7_nan) begin
      fp_result = FP32_QNAN;
      xf_result = XF_QNAN;
    end else if (s7_inf) begin
      fp_result = {s7_sign, 31'd0};
      xf_result = {s7_sign, 33'd0};
    end else if (s7_zero) begin
      fp_result = {s7_sign, 8'hFF, 23'd0};
      xf_result = {s7_sign, 10'h3FF, 23'd0};
    end else begin
      if (fp_packed[PACK_W-1:FRAC_W] >= 12'd255) begin
        fp_result = {s7_sign, 8'hFF, 23'd0};
      end else begin
        fp_result = {s7_sign, fp_packed[30:0]};
      end
      xf_result = {s7_sign, xf_packed};
    end
  end

  always_ff @(posedge clk) begin
    y  <= fp_result;
    yx <= xf_result;
  end

`ifndef SYNTHESIS
  // ASSERTIONS
  assert property (@(posedge clk) fp_is_nan(fp_result) |-> fp_result == FP32_QNAN);
  assert property (@(posedge clk) xf_is_nan(xf_result) |-> xf_result == XF_QNAN);

  // The estimate is floor(2^48 / m) or one less, so the remainder lies in
  // [0, 2m). Checked once the pipeline holds only values from the input.
  localparam int FILL_CYCLES = 6;
  assert property (@(posedge clk) ##FILL_CYCLES(s6_sig[SIG_W-1] && !$isunknown(
      remainder
  )) |-> !remainder[REMAINDER_W-1] &&
      ((REMAINDER_W + 1)'(remainder) < {REMAINDER_W'(s6_sig), 1'b0}));
`endif

endmodule
