// FP32 and extended-format types, pipeline latencies and combinational functions.
package xrt_fp_pkg;

  // Each importer uses only some of these constants.
  /* verilator lint_off UNUSEDPARAM */

  // FORMATS
  localparam int FP32_W = 32;
  localparam int FP32_EXP_W = 8;
  localparam int FRAC_W = 23;  // fraction bits of both formats
  localparam int SIG_W = FRAC_W + 1;  // significand with hidden bit
  localparam int FP32_BIAS = 127;
  localparam int XF_W = 34;
  localparam int XF_EXP_W = 10;
  localparam int XF_BIAS = 511;
  localparam int EXACT_EXP_W = 11;
  localparam int EXACT_SIG_W = 2 * SIG_W;

  typedef logic [FP32_W-1:0] fp32_t;
  typedef logic [XF_W-1:0] xf_t;

  localparam fp32_t FP32_QNAN = 32'h7FC0_0000;
  localparam fp32_t FP32_ONE = 32'h3F80_0000;
  localparam fp32_t FP32_POS_INF = 32'h7F80_0000;
  localparam fp32_t FP32_NEG_INF = 32'hFF80_0000;
  localparam xf_t XF_QNAN = {1'b0, 10'h3FF, 23'h40_0000};
  localparam xf_t XF_POS_INF = {1'b0, 10'h3FF, 23'h00_0000};
  localparam xf_t XF_NEG_INF = {1'b1, 10'h3FF, 23'h00_0000};
  localparam xf_t XF_ONE = {1'b0, 10'd511, 23'h00_0000};

  // LATENCIES
  localparam int FP_ADD_LAT = 3;
  localparam int FP_MUL_LAT = 3;
  localparam int FP_RCP_LAT = 8;
  localparam int XF_ADD_LAT = 3;
  localparam int XF_MUL_LAT = 3;
  localparam int XF_RCP_LAT = FP_RCP_LAT + 1;
  localparam int XF_ROT_MUL_LAT = 3;
  localparam int FP_WSUB_LAT = 3;
  /* verilator lint_on UNUSEDPARAM */

  // XF ROUNDING
  typedef enum logic [1:0] {
    XF_ROUND_NEAREST = 2'd0,  // nearest even, tiny results flush to zero
    XF_ROUND_UP      = 2'd1,  // toward plus infinity
    XF_ROUND_DOWN    = 2'd2   // toward minus infinity
  } xf_round_e;

  // Exact product of two FP32 values, value = (-1)^sign * sig * 2^(exp - 46).
  // xrt_fp_mul normalizes a nonzero sig to bit 47 for every input, subnormal
  // ones included, and xrt_fp_wsub needs sig[47] set on nonzero operands.
  typedef struct packed {
    logic sign;
    logic zero;     // exactly zero
    logic special;  // an input was inf or NaN, the rest is meaningless
    logic signed [EXACT_EXP_W-1:0] exp;
    logic [EXACT_SIG_W-1:0] sig;
  } fp_exact_t;

  // FP32 CLASSIFICATION
  // Classification ignores the sign bit.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic fp_is_nan(fp32_t a);
    return (a[30:23] == 8'hFF) && (a[22:0] != '0);
  endfunction

  function automatic logic fp_is_inf(fp32_t a);
    return (a[30:23] == 8'hFF) && (a[22:0] == '0);
  endfunction

  function automatic logic fp_is_zero(fp32_t a);
    return a[30:0] == '0;
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  // FP32 COMPARE
  // IEEE ordering: false when either side is NaN, and -0 equals +0.
  function automatic logic fp_lt(fp32_t a, fp32_t b);
    logic both_zero;
    both_zero = fp_is_zero(a) && fp_is_zero(b);
    if (fp_is_nan(a) || fp_is_nan(b) || both_zero) begin
      return 1'b0;
    end
    if (a[31] != b[31]) begin
      return a[31];
    end
    return a[31] ? (a[30:0] > b[30:0]) : (a[30:0] < b[30:0]);
  endfunction

  function automatic logic fp_le(fp32_t a, fp32_t b);
    logic equal;
    if (fp_is_nan(a) || fp_is_nan(b)) begin
      return 1'b0;
    end
    equal = (a == b) || (fp_is_zero(a) && fp_is_zero(b));
    return equal || fp_lt(a, b);
  endfunction

  // A NaN operand is dropped and the other one returned, so a NaN comes out
  // only when both are NaN (then canonical). min(-0, +0) is -0 and
  // max(-0, +0) is +0.
  function automatic fp32_t fp_min(fp32_t a, fp32_t b);
    if (fp_is_nan(a)) begin
      return fp_is_nan(b) ? FP32_QNAN : b;
    end
    if (fp_is_nan(b)) begin
      return a;
    end
    if (fp_lt(a, b)) begin
      return a;
    end
    if (fp_lt(b, a)) begin
      return b;
    end
    return a[31] ? a : b;
  endfunction

  function automatic fp32_t fp_max(fp32_t a, fp32_t b);
    if (fp_is_nan(a)) begin
      return fp_is_nan(b) ? FP32_QNAN : b;
    end
    if (fp_is_nan(b)) begin
      return a;
    end
    if (fp_lt(a, b)) begin
      return b;
    end
    if (fp_lt(b, a)) begin
      return a;
    end
    return a[31] ? b : a;
  endfunction

  // XF CLASSIFICATION
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic xf_is_nan(xf_t a);
    return (a[32:23] == 10'h3FF) && (a[22:0] != '0);
  endfunction

  function automatic logic xf_is_inf(xf_t a);
    return (a[32:23] == 10'h3FF) && (a[22:0] == '0);
  endfunction

  function automatic logic xf_is_zero(xf_t a);
    return a[32:23] == '0;
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  // XF COMPARE
  function automatic logic xf_lt(xf_t a, xf_t b);
    logic both_zero;
    both_zero = xf_is_zero(a) && xf_is_zero(b);
    if (xf_is_nan(a) || xf_is_nan(b) || both_zero) begin
      return 1'b0;
    end
    if (a[33] != b[33]) begin
      return a[33];
    end
    return a[33] ? (a[32:0] > b[32:0]) : (a[32:0] < b[32:0]);
  endfunction

  function automatic logic xf_le(xf_t a, xf_t b);
    logic equal;
    if (xf_is_nan(a) || xf_is_nan(b)) begin
      return 1'b0;
    end
    equal = (a == b) || (xf_is_zero(a) && xf_is_zero(b));
    return equal || xf_lt(a, b);
  endfunction

  // Same NaN and signed-zero rules as fp_min and fp_max.
  function automatic xf_t xf_min(xf_t a, xf_t b);
    if (xf_is_nan(a)) begin
      return xf_is_nan(b) ? XF_QNAN : b;
    end
    if (xf_is_nan(b)) begin
      return a;
    end
    if (xf_lt(a, b)) begin
      return a;
    end
    if (xf_lt(b, a)) begin
      return b;
    end
    return a[33] ? a : b;
  endfunction

  function automatic xf_t xf_max(xf_t a, xf_t b);
    if (xf_is_nan(a)) begin
      return xf_is_nan(b) ? XF_QNAN : b;
    end
    if (xf_is_nan(b)) begin
      return a;
    end
    if (xf_lt(a, b)) begin
      return b;
    end
    if (xf_lt(b, a)) begin
      return a;
    end
    return a[33] ? b : a;
  endfunction

  // XF SIGN
  // Both keep a NaN canonical instead of touching its sign bit.
  function automatic xf_t xf_abs(xf_t a);
    return xf_is_nan(a) ? XF_QNAN : {1'b0, a[32:0]};
  endfunction

  function automatic xf_t xf_neg(xf_t a);
    return xf_is_nan(a) ? XF_QNAN : {~a[33], a[32:0]};
  endfunction

  // CONVERSION
  // Leading zeros of a 23-bit fraction, 23 when it is zero.
  function automatic logic [4:0] frac_lzc(logic [FRAC_W-1:0] frac);
    logic [4:0] count;
    count = 5'd23;
    for (int i = 0; i < FRAC_W; i++) begin
      if (frac[i]) begin
        count = 5'(FRAC_W - 1 - i);
      end
    end
    return count;
  endfunction

  // Exact, subnormals are normalized.
  function automatic xf_t fp_to_xf(fp32_t a);
    logic [FP32_EXP_W-1:0] exp_field;
    logic [FRAC_W-1:0] frac;
    logic [4:0] zeros;
    logic [FRAC_W-1:0] shifted;
    exp_field = a[30:23];
    frac = a[22:0];
    if (exp_field == 8'hFF) begin
      if (frac != '0) begin
        return XF_QNAN;
      end
      return a[31] ? XF_NEG_INF : XF_POS_INF;
    end
    if (exp_field == '0) begin
      if (frac == '0) begin
        return {a[31], 33'd0};
      end
      zeros   = frac_lzc(frac);
      shifted = frac << (zeros + 5'd1);
      return {a[31], 10'(10'd384 - 10'(zeros)), shifted};
    end
    return {a[31], 10'(exp_field) + 10'd384, frac};
  endfunction

  // Round to FP32 with subnormal results, overflow goes to inf.
  function automatic fp32_t xf_to_fp(xf_t a);
    logic [XF_EXP_W-1:0] exp_field;
    logic [XF_EXP_W-1:0] shift;
    logic [4:0] shift_clamped;
    logic [2*SIG_W+1:0] extended;
    logic [SIG_W-1:0] kept;
    logic round_bit;
    logic sticky;
    logic [SIG_W-1:0] rounded;
    exp_field = a[32:23];
    if (xf_is_nan(a)) begin
      return FP32_QNAN;
    end
    if (xf_is_inf(a) || (exp_field >= 10'd639)) begin
      return {a[33], 8'hFF, 23'd0};
    end
    if (exp_field == '0) begin
      return {a[33], 31'd0};
    end
    if (exp_field >= 10'd385) begin
      return {a[33], 8'(exp_field - 10'd384), a[22:0]};
    end

    // subnormal, shift of 26 or more leaves only sticky bits
    shift = 10'd385 - exp_field;
    shift_clamped = (shift > 10'd26) ? 5'd26 : shift[4:0];
    extended = {1'b1, a[22:0], 26'd0} >> shift_clamped;
    kept = extended[2*SIG_W+1:26];
    round_bit = extended[25];
    sticky = extended[24:0] != '0;
    rounded = kept + SIG_W'(round_bit && (sticky || kept[0]));
    return {a[33], 7'd0, rounded};
  endfunction

endpackage
