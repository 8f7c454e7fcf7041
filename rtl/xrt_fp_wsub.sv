// Difference of two exact products, rounded to binary64 and then to FP32.
module xrt_fp_wsub
  import xrt_fp_pkg::*;
(
    input  logic      clk,
    input  fp_exact_t p,
    input  fp_exact_t q,
    output fp32_t     y
);

  localparam int EXP_W = 12;
  localparam int WINDOW_W = 57;  // carry, 48 product bits, 8 bits below
  localparam int WINDOW_LOW = 8;
  localparam int ALIGN_MAX = 64;  // past this the smaller product is only sticky
  localparam int ALIGN_W = 7;
  localparam int NEAR_W = EXACT_SIG_W + 1;
  localparam int NEAR_ZEROS_W = 6;
  localparam int DOUBLE_W = 53;
  localparam int ROUND_SHIFT_W = 6;
  localparam int SUBNORMAL_MAX = 26;  // every bit of the double below the round bit
  localparam int PACK_W = 33;

  typedef logic signed [EXP_W-1:0] exp_t;
  typedef logic [EXACT_SIG_W-1:0] sig_t;

  // Exponent of the double's leading bit to the FP32 base field, the
  // subnormal shift and the overflow flag used by the last stage.
  typedef struct packed {
    logic overflow;
    logic [7:0] base;
    logic [4:0] subnormal_shift;
  } round_t;

  // Near differences leave stage 1 in halves: the lower half with its borrow
  // and the upper half for either borrow, joined in stage 2. Synthesis merges
  // a carry select inside one stage back into a single 49-bit ripple chain,
  // which misses the clock in the full design.
  localparam int NEAR_LOW_W = 24;
  localparam int NEAR_HIGH_W = NEAR_W - NEAR_LOW_W;

  typedef struct packed {
    logic [NEAR_HIGH_W:0] high_plain;   // the top bit is the borrow out
    logic [NEAR_HIGH_W:0] high_borrow;
    logic [NEAR_LOW_W:0]  low;          // the top bit is the borrow into the upper half
  } near_split_t;

  function automatic near_split_t near_split(logic [NEAR_W-1:0] a, logic [NEAR_W-1:0] b);
    near_split_t difference;
    difference.low = {1'b0, a[NEAR_LOW_W-1:0]} - {1'b0, b[NEAR_LOW_W-1:0]};
    difference.high_plain = {1'b0, a[NEAR_W-1:NEAR_LOW_W]} - {1'b0, b[NEAR_W-1:NEAR_LOW_W]};
    difference.high_borrow = {1'b0, a[NEAR_W-1:NEAR_LOW_W]} + {1'b1, ~b[NEAR_W-1:NEAR_LOW_W]};
    return difference;
  endfunction

  // Borrow and difference
  function automatic logic [NEAR_W:0] near_join(near_split_t difference);
    return {
      difference.low[NEAR_LOW_W] ? difference.high_borrow : difference.high_plain,
      difference.low[NEAR_LOW_W-1:0]
    };
  endfunction

  function automatic round_t round_info(exp_t lead_exp);
    round_t info;
    exp_t   biased;
    exp_t   shift;
    biased = lead_exp + exp_t'(FP32_BIAS);
    shift = exp_t'(1) - biased;
    info.overflow = biased >= exp_t'(255);
    info.base = (biased >= exp_t'(1)) ? 8'(biased - exp_t'(1)) : 8'd0;
    if (biased >= exp_t'(1)) begin
      info.subnormal_shift = '0;
    end else if (shift > exp_t'(SUBNORMAL_MAX)) begin
      info.subnormal_shift = 5'(SUBNORMAL_MAX);
    end else begin
      info.subnormal_shift = 5'(shift);
    end
    return info;
  endfunction

  // STAGE 1: ORDER, ALIGN, NEAR DIFFERENCES
  exp_t p_exp;
  exp_t q_exp;
  exp_t p_minus_q;
  exp_t q_minus_p;
  logic p_first;  // p has the larger exponent or q is zero
  logic subtract;
  sig_t larger_sig;
  sig_t smaller_sig;
  exp_t larger_exp;
  logic [ALIGN_W-1:0] distance_pq;
  logic [ALIGN_W-1:0] distance_qp;
  logic [ALIGN_W-1:0] distance_clamped;
  logic [EXACT_SIG_W+WINDOW_LOW+ALIGN_MAX-1:0] smaller_wide;
  logic [WINDOW_W-2:0] smaller_window;
  logic p_above;
  logic q_above;
  logic near;

  logic s1_special;
  logic s1_both_zero;
  logic s1_zero_sign;
  logic s1_near;
  logic s1_subtract;
  logic s1_far_sign;
  logic s1_p_sign;
  logic s1_q_sign;
  exp_t s1_exp;
  sig_t s1_larger_sig;
  logic [WINDOW_W-1:0] s1_far_addend;  // the smaller operand, inverted to subtract
  logic [2:0] s1_round_carry;  // subtract without a borrow below each double lsb
  logic s1_near_above;  // exponents differ by one
  logic s1_q_above;
  near_split_t s1_near_pq_same;
  near_split_t s1_near_qp_same;
  near_split_t s1_near_pq_above;
  near_split_t s1_near_qp_above;

  always_comb begin
    p_exp = exp_t'(p.exp);
    q_exp = exp_t'(q.exp);
    p_minus_q = p_exp - q_exp;
    q_minus_p = q_exp - p_exp;
    p_first = q.zero || (!p.zero && !p_minus_q[EXP_W-1]);
    subtract = p.sign == q.sign;

    // far path: the smaller exponent shifts right, lost bits become sticky
    larger_sig = p_first ? p.sig : q.sig;
    smaller_sig = p_first ? (q.zero ? '0 : q.sig) : (p.zero ? '0 : p.sig);
    larger_exp = p_first ? p_exp : q_exp;
    distance_pq = (p_minus_q > exp_t'(ALIGN_MAX)) ? ALIGN_W'(ALIGN_MAX) : ALIGN_W'(p_minus_q);
    distance_qp = (q_minus_p > exp_t'(ALIGN_MAX)) ? ALIGN_W'(ALIGN_MAX) : ALIGN_W'(q_minus_p);
    distance_clamped = p_first ? distance_pq : distance_qp;
    smaller_wide = {smaller_sig, (WINDOW_LOW + ALIGN_MAX)'(0)} >> distance_clamped;
    smaller_window = {
      smaller_wide[EXACT_SIG_W+WINDOW_LOW+ALIGN_MAX-1-:WINDOW_W-2], smaller_wide[ALIGN_MAX:0] != '0
    };

    // near path: exponents within one, exact difference, no rounding needed
    p_above = p_minus_q == exp_t'(1);
    q_above = q_minus_p == exp_t'(1);
    near = subtract && !p.zero && !q.zero && (p_minus_q == exp_t'(0) || p_above || q_above);
  end

  // All four near differences are registered and stage 2 picks one. Picking
  // here would put the borrow or the exponent compare in front of a shared
  // 49-bit subtracter, which synthesis builds to save area.
  always_ff @(posedge clk) begin
    s1_special <= p.special || q.special;
    s1_both_zero <= p.zero && q.zero;
    s1_zero_sign <= p.sign && !q.sign;
    s1_near <= near;
    s1_subtract <= subtract;
    s1_far_sign <= p_first ? p.sign : !q.sign;
    s1_p_sign <= p.sign;
    s1_q_sign <= q.sign;
    s1_exp <= larger_exp;
    s1_larger_sig <= larger_sig;
    s1_far_addend <= subtract ? ~{1'b0, smaller_window} : {1'b0, smaller_window};
    // the double lsb is bit 2, 3 or 4 of the window
    for (int k = 0; k < 3; k++) begin
      s1_round_carry[k] <= subtract && (smaller_window & ~({(WINDOW_W - 1) {1'b1}} << (k + 2))) == '0;
    end
    s1_near_above <= p_above || q_above;
    s1_q_above <= q_above;
    s1_near_pq_same <= near_split({p.sig, 1'b0}, {q.sig, 1'b0});
    s1_near_qp_same <= near_split({q.sig, 1'b0}, {p.sig, 1'b0});
    s1_near_pq_above <= near_split({p.sig, 1'b0}, {1'b0, q.sig});
    s1_near_qp_above <= near_split({q.sig, 1'b0}, {1'b0, p.sig});
  end

  // STAGE 2: FAR SUM WITH BINARY64 ROUNDING, NEAR NORMALIZATION
  // The larger operand has zeros below bit WINDOW_LOW, so the low bits of the
  // sum and the carry into each double lsb come from the smaller one alone.
  // Each rounded sum is then an add of the upper slices with a small carry
  // in, formed in parallel with the plain sum instead of after it.
  // Every sum is split at FAR_SPLIT. The upper halves are the same in all
  // four and are formed once for each carry in. Written as one 57-bit add,
  // the plain sum came out of synthesis as a ripple chain that missed the
  // clock in the full design.
  localparam int LSB_LOW = 2;  // double lsb when the leading bit is 54
  localparam int LSB_MID = 3;  // leading bit 55
  localparam int LSB_HIGH = 4;  // leading bit 56
  localparam int LEAD_OFFSETS = 3;
  localparam int FAR_SPLIT = 28;
  localparam int FAR_HIGH_W = WINDOW_W - FAR_SPLIT;

  logic [WINDOW_W-1:0] far_larger;
  logic [WINDOW_W-1:0] far_sum;
  logic [FAR_HIGH_W-1:0] far_high_plain;
  logic [FAR_HIGH_W-1:0] far_high_carry;
  logic [FAR_SPLIT:0] far_sum_low;  // the top bit is the carry into the upper half
  logic [FAR_SPLIT-LSB_LOW:0] far_low_low;
  logic [FAR_SPLIT-LSB_MID:0] far_low_mid;
  logic [FAR_SPLIT-LSB_HIGH:0] far_low_high;
  logic up_low;
  logic up_mid;
  logic up_high;
  logic [1:0] carry_low;  // one for the subtract, less the borrow, plus the rounding
  logic [1:0] carry_mid;
  logic [1:0] carry_high;
  logic [DOUBLE_W:0] far_round_low;  // one extra bit for a carry out of the rounding
  logic [DOUBLE_W:0] far_round_mid;
  logic [DOUBLE_W-1:0] far_round_high;
  logic [DOUBLE_W:0] far_double;
  logic [1:0] far_offset;
  logic [DOUBLE_W-1:0] far_normal;
  round_t [LEAD_OFFSETS-1:0] far_info;  // for leading exponents s1_exp + 0, 1, 2
  round_t far_round;
  logic [NEAR_W:0] near_pq_same;  // the top bit is the borrow, so q is larger
  logic near_q_larger;
  logic near_sign;
  logic [NEAR_W-1:0] near_difference;
  logic [NEAR_ZEROS_W-1:0] near_zeros;
  logic [NEAR_W-1:0] near_normal;
  exp_t near_lead_exp;

  logic s2_special;
  logic s2_zero;
  logic s2_zero_sign;
  logic s2_sign;
  logic [DOUBLE_W-1:0] s2_double;
  round_t s2_round;

  always_comb begin
    far_larger = {1'b0, s1_larger_sig, WINDOW_LOW'(0)};
    far_high_plain = far_larger[WINDOW_W-1:FAR_SPLIT] + s1_far_addend[WINDOW_W-1:FAR_SPLIT];
    far_high_carry = far_larger[WINDOW_W-1:FAR_SPLIT] + s1_far_addend[WINDOW_W-1:FAR_SPLIT] +
        FAR_HIGH_W'(1);
    far_sum_low = {1'b0, far_larger[FAR_SPLIT-1:0]} + {1'b0, s1_far_addend[FAR_SPLIT-1:0]} +
        (FAR_SPLIT + 1)'(s1_subtract);
    far_sum = {
      far_sum_low[FAR_SPLIT] ? far_high_carry : far_high_plain, far_sum_low[FAR_SPLIT-1:0]
    };

    // round to nearest even at the binary64 lsb of each leading position
    up_high = far_sum[3] && (far_sum[2:0] != '0 || far_sum[4]);
    up_mid = far_sum[2] && (far_sum[1:0] != '0 || far_sum[3]);
    up_low = far_sum[1] && (far_sum[0] || far_sum[2]);
    carry_low = 2'(s1_round_carry[0]) + 2'(up_low);
    carry_mid = 2'(s1_round_carry[1]) + 2'(up_mid);
    carry_high = 2'(s1_round_carry[2]) + 2'(up_high);

    // The low halves carry at most one into the upper half, because the
    // larger operand is zero below bit WINDOW_LOW.
    far_low_low = {1'b0, far_larger[FAR_SPLIT-1:LSB_LOW]} +
        {1'b0, s1_far_addend[FAR_SPLIT-1:LSB_LOW]} + (FAR_SPLIT - LSB_LOW + 1)'(carry_low);
    far_low_mid = {1'b0, far_larger[FAR_SPLIT-1:LSB_MID]} +
        {1'b0, s1_far_addend[FAR_SPLIT-1:LSB_MID]} + (FAR_SPLIT - LSB_MID + 1)'(carry_mid);
    far_low_high = {1'b0, far_larger[FAR_SPLIT-1:LSB_HIGH]} +
        {1'b0, s1_far_addend[FAR_SPLIT-1:LSB_HIGH]} + (FAR_SPLIT - LSB_HIGH + 1)'(carry_high);
    far_round_low = (DOUBLE_W + 1)'({
      far_low_low[FAR_SPLIT-LSB_LOW] ? far_high_carry : far_high_plain,
      far_low_low[FAR_SPLIT-LSB_LOW-1:0]
    });
    far_round_mid = {
      far_low_mid[FAR_SPLIT-LSB_MID] ? far_high_carry : far_high_plain,
      far_low_mid[FAR_SPLIT-LSB_MID-1:0]
    };
    far_round_high = {
      far_low_high[FAR_SPLIT-LSB_HIGH] ? far_high_carry : far_high_plain,
      far_low_high[FAR_SPLIT-LSB_HIGH-1:0]
    };

    // Only the leading bit picks the rounded sum. A carry out of the rounding
    // leaves exactly a power of two one place up, and it cannot happen when
    // bit 56 leads because the sum stays below 2^57 - 2^8.
    if (far_sum[WINDOW_W-1]) begin
      far_double = {1'b0, far_round_high};
      far_offset = 2'd2;
    end else if (far_sum[WINDOW_W-2]) begin
      far_double = far_round_mid;
      far_offset = 2'd1;
    end else begin
      far_double = far_round_low;
      far_offset = 2'd0;
    end
    if (far_double[DOUBLE_W]) begin
      far_normal = {1'b1, (DOUBLE_W - 1)'(0)};
      far_offset = far_offset + 2'd1;
    end else begin
      far_normal = far_double[DOUBLE_W-1:0];
    end

    // rounding figures of every leading exponent, formed beside the sum
    for (int k = 0; k < LEAD_OFFSETS; k++) begin
      far_info[k] = round_info(s1_exp + exp_t'(k));
    end
    case (far_offset)
      2'd0: far_round = far_info[0];
      2'd1: far_round = far_info[1];
      default: far_round = far_info[2];
    endcase

    near_pq_same = near_join(s1_near_pq_same);
    near_q_larger = s1_near_above ? s1_q_above : near_pq_same[NEAR_W];
    near_sign = near_q_larger ? !s1_q_sign : s1_p_sign;
    if (s1_near_above) begin
      near_difference = NEAR_W'(near_join(s1_q_above ? s1_near_qp_above : s1_near_pq_above));
    end else if (near_pq_same[NEAR_W]) begin
      near_difference = NEAR_W'(near_join(s1_near_qp_same));
    end else begin
      near_difference = NEAR_W'(near_pq_same);
    end
    near_zeros = NEAR_ZEROS_W'(NEAR_W);
    for (int i = 0; i < NEAR_W; i++) begin
      if (near_difference[i]) begin
        near_zeros = NEAR_ZEROS_W'(NEAR_W - 1 - i);
      end
    end
    near_normal   = near_difference << near_zeros;
    near_lead_exp = s1_exp + exp_t'(1) - exp_t'(near_zeros);
  end

  always_ff @(posedge clk) begin
    s2_special <= s1_special;
    s2_zero <= s1_both_zero || (s1_near && near_difference == '0);
    s2_zero_sign <= s1_both_zero && s1_zero_sign;
    if (s1_near) begin
      s2_sign   <= near_sign;
      s2_double <= {near_normal, (DOUBLE_W - NEAR_W)'(0)};
      s2_round  <= round_info(near_lead_exp);
    end else begin
      s2_sign   <= s1_far_sign;
      s2_double <= far_normal;
      s2_round  <= far_round;
    end
  end

  // STAGE 3: ROUND THE DOUBLE TO FP32
  logic [ROUND_SHIFT_W-1:0] shift;
  logic [DOUBLE_W:0] extended;
  logic [SIG_W:0] window;
  logic [DOUBLE_W:0] sticky_mask;
  logic [SIG_W-1:0] kept;
  logic round_bit;
  logic sticky;
  logic [PACK_W-1:0] packed_value;
  fp32_t result;

  always_comb begin
    shift = ROUND_SHIFT_W'(DOUBLE_W - SIG_W) + ROUND_SHIFT_W'(s2_round.subnormal_shift);
    extended = {s2_double, 1'b0};
    window = (SIG_W + 1)'(extended >> shift);
    sticky_mask = ~({(DOUBLE_W + 1) {1'b1}} << shift);
    kept = window[SIG_W:1];
    round_bit = window[0];
    sticky = (extended & sticky_mask) != '0;
    packed_value = {1'b0, s2_round.base, 23'd0} + PACK_W'(kept) +
        PACK_W'(round_bit && (sticky || kept[0]));

    if (s2_special) begin
      result = FP32_QNAN;
    end else if (s2_zero) begin
      result = {s2_zero_sign, 31'd0};
    end else if (s2_round.overflow || packed_value[PACK_W-1:23] >= 10'd255) begin
      result = {s2_sign, 8'hFF, 23'd0};
    end else begin
      result = {s2_sign, packed_value[30:0]};
    end
  end

  always_ff @(posedge clk) begin
    y <= result;
  end

`ifndef SYNTHESIS
  // ASSERTIONS
  assert property (@(posedge clk) fp_is_nan(result) |-> result == FP32_QNAN);
  // The far sum of a normalized far pair never rounds past bit 56.
  assert property (@(posedge clk)
      !s1_special && !s1_near && s1_larger_sig[EXACT_SIG_W-1] && far_sum[WINDOW_W-1]
      |-> far_round_high[DOUBLE_W-1]);
`endif

endmodule
