// FP32 adder, round to nearest even with subnormals.
module xrt_fp_add
  import xrt_fp_pkg::*;
#(
    parameter int STAGES = FP_ADD_LAT  // 3, or 2 with the sum and the rounding in one stage each
) (
    input  logic  clk,
    input  fp32_t a,
    input  fp32_t b,
    output fp32_t y
);

  localparam int GUARD_W = 3;  // guard, round and sticky
  localparam int ALIGN_W = SIG_W + GUARD_W;
  localparam int SUM_W = ALIGN_W + 1;
  localparam int ALIGN_MAX = SIG_W + 2;  // the whole significand lands in sticky
  localparam int ZEROS_W = 5;
  localparam int PACK_W = 33;

  // Stage boundaries, placed by STAGES
  typedef struct packed {
    logic nan;
    logic infinite;
    logic inf_sign;
    logic sign;
    logic subtract;
    logic [FP32_EXP_W-1:0] exp;
    logic [SIG_W-1:0] larger_sig;
    logic [ALIGN_W-1:0] smaller_sig;
  } align_t;

  typedef struct packed {
    logic nan;
    logic infinite;
    logic inf_sign;
    logic sign;
    logic subtract;
    logic [FP32_EXP_W-1:0] exp;
    logic [SUM_W-1:0] total;
  } sum_t;

  // STAGE 1: ORDER AND ALIGN
  logic a_nan;
  logic b_nan;
  logic a_inf;
  logic b_inf;
  logic swap;
  fp32_t larger;
  logic [FP32_EXP_W-1:0] a_exp;
  logic [FP32_EXP_W-1:0] b_exp;
  logic [SIG_W-1:0] a_sig;
  logic [SIG_W-1:0] b_sig;
  logic [FP32_EXP_W-1:0] a_minus_b;
  logic [FP32_EXP_W-1:0] b_minus_a;
  logic [4:0] distance_ab;
  logic [4:0] distance_ba;
  logic [FP32_EXP_W-1:0] larger_exp;
  logic [SIG_W-1:0] smaller_sig;
  logic [4:0] distance_clamped;
  logic [SIG_W+ALIGN_MAX-1:0] smaller_wide;
  logic [ALIGN_W-1:0] smaller_aligned;

  align_t align_next;
  align_t s1;

  always_comb begin
    a_nan = fp_is_nan(a);
    b_nan = fp_is_nan(b);
    a_inf = fp_is_inf(a);
    b_inf = fp_is_inf(b);

    // both alignment distances are formed beside the compare
    a_exp = (a[30:23] == '0) ? 8'd1 : a[30:23];
    b_exp = (b[30:23] == '0) ? 8'd1 : b[30:23];
    a_sig = {a[30:23] != '0, a[22:0]};
    b_sig = {b[30:23] != '0, b[22:0]};
    a_minus_b = a_exp - b_exp;
    b_minus_a = b_exp - a_exp;
    distance_ab = (a_minus_b > 8'(ALIGN_MAX)) ? 5'(ALIGN_MAX) : a_minus_b[4:0];
    distance_ba = (b_minus_a > 8'(ALIGN_MAX)) ? 5'(ALIGN_MAX) : b_minus_a[4:0];

    swap = b[30:0] > a[30:0];
    larger = swap ? b : a;
    larger_exp = swap ? b_exp : a_exp;
    smaller_sig = swap ? a_sig : b_sig;
    distance_clamped = swap ? distance_ba : distance_ab;
    smaller_wide = {smaller_sig, ALIGN_MAX'(0)} >> distance_clamped;
    smaller_aligned = {
      smaller_wide[SIG_W+ALIGN_MAX-1-:ALIGN_W-1], smaller_wide[ALIGN_MAX-GUARD_W:0] != '0
    };
  end

  always_comb begin
    align_next.nan = a_nan || b_nan || (a_inf && b_inf && (a[31] != b[31]));
    align_next.infinite = a_inf || b_inf;
    align_next.inf_sign = a_inf ? a[31] : b[31];
    align_next.sign = larger[31];
    align_next.subtract = a[31] != b[31];
    align_next.exp = larger_exp;
    align_next.larger_sig = {larger[30:23] != '0, larger[22:0]};
    align_next.smaller_sig = smaller_aligned;
  end

  if (STAGES == 3) begin : g_align_reg
    always_ff @(posedge clk) begin
      s1 <= align_next;
    end
  end else begin : g_align_wire
    assign s1 = align_next;
  end

  // STAGE 2: ADD AND COUNT LEADING ZEROS
  // The two-stage build registers the sum ahead of the count instead.
  logic [SUM_W-1:0] sum;
  sum_t sum_next;
  sum_t summed;
  logic [ZEROS_W-1:0] zeros;
  logic [FP32_EXP_W-1:0] left_limit;

  logic s2_nan;
  logic s2_inf;
  logic s2_inf_sign;
  logic s2_sign;
  logic s2_subtract;
  logic [FP32_EXP_W-1:0] s2_exp;
  logic [SUM_W-1:0] s2_sum;
  logic [ZEROS_W-1:0] s2_left_shift;

  always_comb begin
    if (s1.subtract) begin
      sum = {1'b0, s1.larger_sig, GUARD_W'(0)} - {1'b0, s1.smaller_sig};
    end else begin
      sum = {1'b0, s1.larger_sig, GUARD_W'(0)} + {1'b0, s1.smaller_sig};
    end
    sum_next.nan = s1.nan;
    sum_next.infinite = s1.infinite;
    sum_next.inf_sign = s1.inf_sign;
    sum_next.sign = s1.sign;
    sum_next.subtract = s1.subtract;
    sum_next.exp = s1.exp;
    sum_next.total = sum;
  end

  if (STAGES == 3) begin : g_sum_wire
    assign summed = sum_next;
  end else begin : g_sum_reg
    always_ff @(posedge clk) begin
      summed <= sum_next;
    end
  end

  always_comb begin
    zeros = ZEROS_W'(ALIGN_W);
    for (int i = 0; i < ALIGN_W; i++) begin
      if (summed.total[i]) begin
        zeros = ZEROS_W'(ALIGN_W - 1 - i);
      end
    end

    // stop at the smallest exponent, the result is then subnormal
    left_limit = summed.exp - 8'd1;
    if (8'(zeros) > left_limit) begin
      zeros = left_limit[ZEROS_W-1:0];
    end
  end

  if (STAGES == 3) begin : g_count_reg
    always_ff @(posedge clk) begin
      s2_nan <= summed.nan;
      s2_inf <= summed.infinite;
      s2_inf_sign <= summed.inf_sign;
      s2_sign <= summed.sign;
      s2_subtract <= summed.subtract;
      s2_exp <= summed.exp;
      s2_sum <= summed.total;
      s2_left_shift <= zeros;
    end
  end else begin : g_count_wire
    assign s2_nan = summed.nan;
    assign s2_inf = summed.infinite;
    assign s2_inf_sign = summed.inf_sign;
    assign s2_sign = summed.sign;
    assign s2_subtract = summed.subtract;
    assign s2_exp = summed.exp;
    assign s2_sum = summed.total;
    assign s2_left_shift = zeros;
  end

  // STAGE 3: NORMALIZE, ROUND, PACK
  logic carry;
  logic [ALIGN_W-1:0] normalized;
  logic [FP32_EXP_W:0] exp_field;
  logic [SIG_W-1:0] kept;
  logic round_bit;
  logic sticky;
  logic [PACK_W-1:0] packed_value;
  fp32_t result;

  always_comb begin
    carry = s2_sum[SUM_W-1];
    if (carry) begin
      normalized = {s2_sum[SUM_W-1:2], s2_sum[1] || s2_sum[0]};
      exp_field  = {1'b0, s2_exp} + 9'd1;
    end else begin
      normalized = s2_sum[ALIGN_W-1:0] << s2_left_shift;
      exp_field  = {1'b0, s2_exp} - 9'(s2_left_shift);
    end
    kept = normalized[ALIGN_W-1:GUARD_W];
    round_bit = normalized[GUARD_W-1];
    sticky = normalized[GUARD_W-2:0] != '0;

    // the hidden bit of kept adds the missing one to the exponent field
    packed_value = {exp_field - 9'd1, 23'd0} + PACK_W'(kept) +
        PACK_W'(round_bit && (sticky || kept[0]));

    if (s2_nan) begin
      result = FP32_QNAN;
    end else if (s2_inf) begin
      result = {s2_inf_sign, 8'hFF, 23'd0};
    end else if (s2_sum == '0) begin
      result = {s2_sign && !s2_subtract, 31'd0};
    end else if (packed_value[PACK_W-1:23] >= 10'd255) begin
      result = {s2_sign, 8'hFF, 23'd0};
    end else begin
      result = {s2_sign, packed_value[30:0]};
    end
  end

  always_ff @(posedge clk) begin
    y <= result;
  end

  if (STAGES != 2 && STAGES != 3) begin : g_bad_stages
    $error("an FP32 adder has two or three stages, not %0d", STAGES);
  end

`ifndef SYNTHESIS
  // ASSERTIONS
  assert property (@(posedge clk) fp_is_nan(result) |-> result == FP32_QNAN);
`endif

endmodule
