// Dequantized plane: an XF origin plus q x 2^e, rounded once toward minus or plus infinity.
module xrt_box_plane
  import xrt_fp_pkg::*;
  import xrt_box_pkg::*;
(
    input  logic              clk,
    input  xf_t               origin,
    input  logic signed [7:0] exponent,
    input  logic        [7:0] q,
    input  logic              round_up,  // toward plus infinity, else toward minus infinity
    output xf_t               y
);

  localparam int Q_W = 8;
  localparam int LEAD_W = 3;
  localparam int GUARD_W = 3;  // guard, round and sticky
  localparam int ALIGN_W = SIG_W + GUARD_W;
  localparam int SUM_W = ALIGN_W + 1;
  localparam int ALIGN_MAX = SIG_W + 2;  // the whole significand lands in sticky
  localparam int DISTANCE_W = 5;
  localparam int ZEROS_W = 5;
  localparam int DIFF_W = XF_EXP_W + 2;
  localparam int PACK_W = XF_EXP_W + 1 + FRAC_W;

  typedef logic signed [DIFF_W-1:0] diff_t;

  // STAGE 1: ORDER AND ALIGN
  // The q term is exact in XF: q shifted up to its leading one, with
  // exponent e + lead. Only its top eight significand bits can be set, so
  // the order of a tie in exponent is settled by one byte compare.
  logic origin_zero;
  logic q_zero;
  logic [SIG_W-1:0] origin_sig;
  logic [LEAD_W-1:0] q_lead;
  logic [Q_W-1:0] q_norm;
  logic [SIG_W-1:0] q_sig;
  diff_t base_diff;  // origin exponent less the exponent of q bit 0
  diff_t diff;  // origin exponent less q term exponent
  logic [XF_EXP_W-1:0] q_exp;
  logic origin_first;
  diff_t distance;
  logic [DISTANCE_W-1:0] distance_clamped;
  logic [SIG_W-1:0] smaller_sig;
  logic [SIG_W+ALIGN_MAX-1:0] smaller_wide;
  logic [ALIGN_W-1:0] smaller_aligned;

  logic s1_sign;
  logic s1_subtract;
  logic s1_round_up;
  logic s1_q_zero;
  logic [XF_EXP_W-1:0] s1_exp;
  logic [SIG_W-1:0] s1_larger_sig;
  logic [ALIGN_W-1:0] s1_smaller_sig;

  always_comb begin
    origin_zero = xf_is_zero(origin);
    q_zero = q == '0;
    origin_sig = origin_zero ? '0 : {1'b1, origin[FRAC_W-1:0]};

    q_lead = '0;
    for (int i = 1; i < Q_W; i++) begin
      if (q[i]) begin
        q_lead = LEAD_W'(i);
      end
    end
    q_norm = q << (LEAD_W'(Q_W - 1) - q_lead);
    q_sig = {q_norm, (SIG_W - Q_W)'(0)};

    base_diff = diff_t'(origin[XF_W-2:FRAC_W]) - diff_t'(XF_BIAS) - diff_t'(exponent);
    diff = base_diff - diff_t'(q_lead);
    q_exp = XF_EXP_W'(diff_t'(XF_BIAS) + diff_t'(exponent) + diff_t'(q_lead));

    // A zero origin has exponent field 0, so a nonzero q always goes first.
    // A zero q keeps the origin first, and the origin passes exactly.
    origin_first = q_zero || (diff > diff_t'(0)) ||
        (diff == diff_t'(0) && origin_sig[SIG_W-1-:Q_W] >= q_norm);
    distance = origin_first ? diff : -diff;
    if (distance < diff_t'(0) || distance > diff_t'(ALIGN_MAX)) begin
      distance_clamped = DISTANCE_W'(ALIGN_MAX);
    end else begin
      distance_clamped = DISTANCE_W'(distance);
    end

    smaller_sig = origin_first ? q_sig : origin_sig;
    smaller_wide = {smaller_sig, ALIGN_MAX'(0)} >> distance_clamped;
    smaller_aligned = {
      smaller_wide[SIG_W+ALIGN_MAX-1-:ALIGN_W-1], smaller_wide[ALIGN_MAX-GUARD_W:0] != '0
    };
  end

  // The q term is never negative, so the origin sign alone picks the
  // operation, and the larger magnitude gives the sign of the sum.
  always_ff @(posedge clk) begin
    s1_sign <= origin_first && origin[XF_W-1];
    s1_subtract <= origin[XF_W-1];
    s1_round_up <= round_up;
    s1_q_zero <= q_zero;
    s1_exp <= origin_first ? origin[XF_W-2:FRAC_W] : q_exp;
    s1_larger_sig <= origin_first ? origin_sig : q_sig;
    s1_smaller_sig <= smaller_aligned;
  end

  // STAGE 2: ADD AND COUNT LEADING ZEROS
  logic [SUM_W-1:0] sum;
  logic [ZEROS_W-1:0] zeros;

  logic s2_sign;
  logic s2_round_up;
  logic s2_q_zero;
  logic s2_zero;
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
    s2_sign <= s1_sign;
    s2_round_up <= s1_round_up;
    s2_q_zero <= s1_q_zero;
    s2_zero <= sum == '0;
    s2_exp <= s1_exp;
    s2_sum <= sum;
    s2_zeros <= zeros;
  end

  // STAGE 3: NORMALIZE, ROUND, PACK
  // The sum needs no overflow or underflow check: it is a multiple of
  // 2^-149 below 2^136 for every finite FP32 origin.
  logic carry;
  logic [ALIGN_W-1:0] normalized;
  logic [XF_EXP_W:0] exp_field;
  logic [SIG_W-1:0] kept;
  logic inexact;
  logic increment;
  logic [PACK_W-1:0] packed_value;
  xf_t result;

  always_comb begin
    carry = s2_sum[SUM_W-1];
    if (carry) begin
      normalized = {s2_sum[SUM_W-1:2], s2_sum[1] || s2_sum[0]};
      exp_field  = (XF_EXP_W + 1)'(s2_exp) + (XF_EXP_W + 1)'(1);
    end else begin
      normalized = s2_sum[ALIGN_W-1:0] << s2_zeros;
      exp_field  = (XF_EXP_W + 1)'(s2_exp) - (XF_EXP_W + 1)'(s2_zeros);
    end
    kept = normalized[ALIGN_W-1:GUARD_W];
    inexact = normalized[GUARD_W-1:0] != '0;

    // Rounding away from zero is toward plus infinity for a positive sum and
    // toward minus infinity for a negative one. A carry out of kept raises
    // the exponent through the packed add.
    increment = inexact && (s2_round_up != s2_sign);
    packed_value = {exp_field - (XF_EXP_W + 1)'(1), FRAC_W'(0)} + PACK_W'(kept) +
        PACK_W'(increment);

    // An exact cancellation gives +0, and a zero q returns the origin's zero.
    if (s2_zero) begin
      result = {s2_q_zero && s2_sign, (XF_W - 1)'(0)};
    end else begin
      result = {s2_sign, packed_value[XF_W-2:0]};
    end
  end

  always_ff @(posedge clk) begin
    y <= result;
  end

`ifndef SYNTHESIS
  // ASSERTIONS
  localparam int RESULT_AT = PLANE_LAT - 1;  // edges from an input to its stage 3 values

  logic [XF_EXP_W:0] result_exp;

  assign result_exp = packed_value[PACK_W-1:FRAC_W];

  // The lane is not reset and takes whatever the box input holds between
  // nodes, so in four-state simulation every check waits for known inputs.
  logic inputs_known;

  assign inputs_known = !$isunknown({origin, exponent, q, round_up});

  // A zero q returns the origin bit for bit, which is how FP32 planes pass.
  assert property (@(posedge clk) inputs_known && q == '0 |-> ##PLANE_LAT y == $past(
      origin, PLANE_LAT
  ));
  // A finite FP32 origin keeps every sum inside the XF exponent range. The
  // check takes only origins that an FP32 value converts to, because the
  // input registers hold arbitrary values until reset ends.
  logic origin_from_fp32;

  assign origin_from_fp32 = xf_is_zero(
      origin
  ) || (origin[XF_W-2:FRAC_W] >= XF_EXP_W'(XF_BIAS - 149) &&
        origin[XF_W-2:FRAC_W] <= XF_EXP_W'(XF_BIAS + FP32_BIAS));

  assert property (@(posedge clk)
      inputs_known && origin_from_fp32 |-> ##RESULT_AT
      s2_zero || (result_exp > '0 && result_exp < (XF_EXP_W + 1)'(1023)));
  // A zero result has a zero fraction. The stage registers hold values of
  // the inputs only from RESULT_AT edges after start, so the check waits.
  logic zero_result_clean;

  assign zero_result_clean = !xf_is_zero(result) || result[FRAC_W-1:0] == '0;

  assert property (@(posedge clk) inputs_known |-> ##RESULT_AT zero_result_clean);
`endif

endmodule
