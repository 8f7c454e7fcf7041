// Adder in the extended slab format, rounded to nearest even or toward either infinity.
module xrt_xf_add
  import xrt_fp_pkg::*;
#(
    parameter xf_round_e ROUND = XF_ROUND_NEAREST
) (
    input  logic clk,
    input  xf_t  a,
    input  xf_t  b,
    output xf_t  y
);

  localparam int GUARD_W = 3;  // guard, round and sticky
  localparam int ALIGN_W = SIG_W + GUARD_W;
  localparam int SUM_W = ALIGN_W + 1;
  localparam int ALIGN_MAX = SIG_W + 2;  // the whole significand lands in sticky
  localparam int ZEROS_W = 5;
  localparam int RESULT_EXP_W = XF_EXP_W + 2;
  localparam int PACK_W = RESULT_EXP_W + FRAC_W;
  localparam int XF_EXP_MAX = 1023;
  localparam bit NEAREST = ROUND == XF_ROUND_NEAREST;
  localparam bit ROUND_UP = ROUND == XF_ROUND_UP;

  typedef logic signed [RESULT_EXP_W-1:0] result_exp_t;

  // STAGE 1: ORDER AND ALIGN
  logic a_nan;
  logic b_nan;
  logic a_inf;
  logic b_inf;
  logic swap;
  xf_t larger;
  logic [SIG_W-1:0] a_sig;  // zero for a zero operand
  logic [SIG_W-1:0] b_sig;
  logic [XF_EXP_W-1:0] a_minus_b;
  logic [XF_EXP_W-1:0] b_minus_a;
  logic [4:0] distance_ab;
  logic [4:0] distance_ba;
  logic [SIG_W-1:0] smaller_sig;
  logic [4:0] distance_clamped;
  logic [SIG_W+ALIGN_MAX-1:0] smaller_wide;
  logic [ALIGN_W-1:0] smaller_aligned;

  logic s1_nan;
  logic s1_inf;
  logic s1_inf_sign;
  logic s1_sign;
  logic s1_subtract;
  logic [XF_EXP_W-1:0] s1_exp;
  logic [SIG_W-1:0] s1_larger_sig;
  logic [ALIGN_W-1:0] s1_smaller_sig;

  always_comb begin
    a_nan = xf_is_nan(a);
    b_nan = xf_is_nan(b);
    a_inf = xf_is_inf(a);
    b_inf = xf_is_inf(b);

    // both alignment distances are formed beside the compare
    a_sig = xf_is_zero(a) ? '0 : {1'b1, a[22:0]};
    b_sig = xf_is_zero(b) ? '0 : {1'b1, b[22:0]};
    a_minus_b = a[32:23] - b[32:23];
    b_minus_a = b[32:23] - a[32:23];
    distance_ab = (a_minus_b > 10'(ALIGN_MAX)) ? 5'(ALIGN_MAX) : a_minus_b[4:0];
    distance_ba = (b_minus_a > 10'(ALIGN_MAX)) ? 5'(ALIGN_MAX) : b_minus_a[4:0];

    swap = b[32:0] > a[32:0];
    larger = swap ? b : a;
    smaller_sig = swap ? a_sig : b_sig;
    distance_clamped = swap ? distance_ba : distance_ab;
    smaller_wide = {smaller_sig, ALIGN_MAX'(0)} >> distance_clamped;
    smaller_aligned = {
      smaller_wide[SIG_W+ALIGN_MAX-1-:ALIGN_W-1], smaller_wide[ALIGN_MAX-GUARD_W:0] != '0
    };
  end

  always_ff @(posedge clk) begin
    s1_nan <= a_nan || b_nan || (a_inf && b_inf && (a[33] != b[33]));
    s1_inf <= a_inf || b_inf;
    s1_inf_sign <= a_inf ? a[33] : b[33];
    s1_sign <= larger[33];
    s1_subtract <= a[33] != b[33];
    s1_exp <= larger[32:23];
    s1_larger_sig <= (larger[32:23] == '0) ? '0 : {1'b1, larger[22:0]};
    s1_smaller_sig <= smaller_aligned;
  end

  // STAGE 2: ADD AND COUNT LEADING ZEROS
  logic [SUM_W-1:0] sum;
  logic [ZEROS_W-1:0] zeros;

  logic s2_nan;
  logic s2_inf;
  logic s2_inf_sign;
  logic s2_sign;
  logic s2_subtract;
  logic [XF_EXP_W-1:0] s2_exp;
  logic [SUM_W-1:0] s2_sum;
  logic [ZEROS_W-1:0] s2_zeros;

  always_comb begin
    if (s1_subtract) begin
      sum = {1'b0, s1_larger_sig, GUARD_W'(0)} - {1'b0, s1_smaller_sig};
    end else begin
      sum = {1'b0, s1_larger_sig, GUARD_W'(0)} + {1'b0, s1_smaller_sig};
    end
    zeros = ZEROS_W'(ALIGN_W);
    for (int i = 0; i < ALIGN_W; i++) begin
      if (sum[i]) begin
        zeros = ZEROS_W'(ALIGN_W - 1 - i);
      end
    end
  end

  always_ff @(posedge clk) begin
    s2_nan <= s1_nan;
    s2_inf <= s1_inf;
    s2_inf_sign <= s1_inf_sign;
    s2_sign <= s1_sign;
    s2_subtract <= s1_subtract;
    s2_exp <= s1_exp;
    s2_sum <= sum;
    s2_zeros <= zeros;
  end

  // STAGE 3: NORMALIZE, ROUND, PACK
  logic carry;
  logic [ALIGN_W-1:0] normalized;
  result_exp_t exp_field;
  logic [SIG_W-1:0] kept;
  logic round_bit;
  logic sticky;
  logic increment;
  logic away;  // a directed rounding raises the magnitude
  logic zero_sign;
  logic signed [PACK_W-1:0] packed_value;
  result_exp_t packed_exp;
  xf_t result;

  always_comb begin
    carry = s2_sum[SUM_W-1];
    if (carry) begin
      normalized = {s2_sum[SUM_W-1:2], s2_sum[1] || s2_sum[0]};
      exp_field  = result_exp_t'(s2_exp) + result_exp_t'(1);
    end else begin
      normalized = s2_sum[ALIGN_W-1:0] << s2_zeros;
      exp_field  = result_exp_t'(s2_exp) - result_exp_t'(s2_zeros);
    end
    kept = normalized[ALIGN_W-1:GUARD_W];
    round_bit = normalized[GUARD_W-1];
    sticky = normalized[GUARD_W-2:0] != '0;
    away = !NEAREST && (ROUND_UP != s2_sign);

    if (NEAREST) begin
      increment = round_bit && (sticky || kept[0]);
    end else begin
      increment = (round_bit || sticky) && away;
    end

    // the hidden bit of kept adds the missing one to the exponent field
    packed_value = {exp_field - result_exp_t'(1), 23'd0} + PACK_W'(kept) + PACK_W'(increment);
    packed_exp = packed_value[PACK_W-1:FRAC_W];

    // Zeros of opposite signs and exact cancellations give -0 only when
    // rounding down, as IEEE 754 has it.
    zero_sign = s2_subtract ? ROUND == XF_ROUND_DOWN : s2_sign;

    if (s2_nan) begin
      result = XF_QNAN;
    end else if (s2_inf) begin
      result = {s2_inf_sign, 10'h3FF, 23'd0};
    end else if (s2_sum == '0) begin
      result = {zero_sign, 33'd0};
    end else if (packed_exp >= result_exp_t'(XF_EXP_MAX)) begin
      result = (NEAREST || away) ? {s2_sign, 10'h3FF, 23'd0} : {s2_sign, 10'h3FE, 23'h7F_FFFF};
    end else if (packed_exp < result_exp_t'(1)) begin
      result = away ? {s2_sign, 10'h001, 23'd0} : {s2_sign, 33'd0};
    end else begin
      result = {s2_sign, packed_exp[XF_EXP_W-1:0], packed_value[FRAC_W-1:0]};
    end
  end

  always_ff @(posedge clk) begin
    y <= result;
  end

`ifndef SYNTHESIS
  // ASSERTIONS
  assert property (@(posedge clk) xf_is_nan(result) |-> result == XF_QNAN);

  // A NaN comes only from a NaN operand or from infinities of opposite signs.
  // Idle cycles carry whatever the pipe input holds, unknown in four-state
  // simulation, so the checks take known inputs only.
  logic inputs_known;
  logic nan_inputs;

  assign inputs_known = !$isunknown({a, b});
  assign nan_inputs   = a_nan || b_nan || (a_inf && b_inf && a[XF_W-1] != b[XF_W-1]);

  // Function calls stay out of the properties, which the coverage build
  // cannot instrument.
  logic y_nan;

  assign y_nan = xf_is_nan(y);

  assert property (@(posedge clk) inputs_known && nan_inputs |-> ##XF_ADD_LAT y == XF_QNAN);
  assert property (@(posedge clk) inputs_known && !nan_inputs |-> ##XF_ADD_LAT !y_nan);

  if (NEAREST) begin : g_nearest_checks
    assert property (@(posedge clk) xf_is_zero(result) |-> result[FRAC_W-1:0] == '0);
  end else begin : g_directed_checks
    // A zero result has a zero fraction, once the pipe holds input values
    logic zero_clean;

    assign zero_clean = $isunknown(result) || !xf_is_zero(result) || result[FRAC_W-1:0] == '0;

    assert property (@(posedge clk) ##(XF_ADD_LAT-1) zero_clean);

    // Finite operands never give an infinity on the side the rounding points away from.
    logic finite_inputs;
    logic inf_against_rounding;

    assign finite_inputs = !a_nan && !b_nan && !a_inf && !b_inf;
    assign inf_against_rounding = xf_is_inf(y) && y[XF_W-1] == ROUND_UP;

    assert property (@(posedge clk)
        inputs_known && finite_inputs |-> ##XF_ADD_LAT !inf_against_rounding);
  end
`endif

endmodule
