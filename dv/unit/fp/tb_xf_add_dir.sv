// Checks the two directed roundings of xrt_xf_add against an exact integer sum.
module tb_xf_add_dir;
  import xrt_fp_pkg::*;

  import "DPI-C" function void ref_seed(longint unsigned seed);
  import "DPI-C" function int xf_special_count();
  import "DPI-C" function longint unsigned xf_special(int index);
  import "DPI-C" function longint unsigned gen_xf();
  import "DPI-C" function longint unsigned gen_xf_near(longint unsigned base);
  import "DPI-C" function void gen_xf_add_edge_pair(
    output longint unsigned a,
    output longint unsigned b
  );
  import "DPI-C" function longint unsigned ref_xf_add_dir(
    longint unsigned a,
    longint unsigned b,
    int up
  );

  localparam int RANDOM_VECTORS = 300_000;
  localparam int EDGE_VECTORS = 200_000;
  localparam longint unsigned SEED = 64'h7866_6164_0002;
  localparam int XF_EXP_MAX = 1023;

  typedef struct packed {
    xf_t a;
    xf_t b;
    xf_t up;
    xf_t down;
  } vector_t;

  logic clk;
  xf_t a;
  xf_t b;
  xf_t y_up;
  xf_t y_down;
  vector_t pending[$];
  int unsigned passed = 0;
  int unsigned failed = 0;

  xrt_xf_add #(
      .ROUND(XF_ROUND_UP)
  ) dut_up (
      .clk(clk),
      .a  (a),
      .b  (b),
      .y  (y_up)
  );

  xrt_xf_add #(
      .ROUND(XF_ROUND_DOWN)
  ) dut_down (
      .clk(clk),
      .a  (a),
      .b  (b),
      .y  (y_down)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  function automatic xf_t make_xf(logic sign, int exponent, logic [FRAC_W-1:0] fraction);
    if (exponent < 0 || exponent > XF_EXP_MAX) begin
      $fatal(1, "exponent %0d out of range", exponent);
    end
    return {sign, XF_EXP_W'(exponent), fraction};
  endfunction

  // Each direction counts as one check.
  task automatic check_oldest();
    vector_t expected;
    expected = pending.pop_front();
    if (y_up === expected.up) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 20) begin
        $display("MISMATCH up a=%h b=%h y=%h expected %h", expected.a, expected.b, y_up,
                 expected.up);
      end
    end
    if (y_down === expected.down) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 20) begin
        $display("MISMATCH down a=%h b=%h y=%h expected %h", expected.a, expected.b, y_down,
                 expected.down);
      end
    end
  endtask

  task automatic apply(xf_t a_value, xf_t b_value);
    xf_t up;
    xf_t down;
    @(negedge clk);
    if (pending.size() == XF_ADD_LAT) begin
      check_oldest();
    end
    a = a_value;
    b = b_value;
    up = xf_t'(ref_xf_add_dir(64'(a_value), 64'(b_value), 1));
    down = xf_t'(ref_xf_add_dir(64'(a_value), 64'(b_value), 0));
    pending.push_back({a_value, b_value, up, down});
  endtask

  // Both operand orders and both sign patterns of one pair.
  task automatic apply_mirrored(xf_t a_value, xf_t b_value);
    apply(a_value, b_value);
    apply(b_value, a_value);
    apply(xf_neg(a_value), xf_neg(b_value));
    apply(xf_neg(b_value), xf_neg(a_value));
  endtask

  initial begin
    longint unsigned first;
    longint unsigned second;
    ref_seed(SEED);

    // every pair of special values
    for (int i = 0; i < xf_special_count(); i++) begin
      for (int j = 0; j < xf_special_count(); j++) begin
        apply(xf_t'(xf_special(i)), xf_t'(xf_special(j)));
      end
    end

    // zeros of both signs, with and without stray fraction bits
    apply(make_xf(1'b0, 0, 23'd0), make_xf(1'b0, 0, 23'd0));
    apply(make_xf(1'b1, 0, 23'd0), make_xf(1'b1, 0, 23'd0));
    apply(make_xf(1'b0, 0, 23'd0), make_xf(1'b1, 0, 23'd0));
    apply(make_xf(1'b1, 0, 23'd0), make_xf(1'b0, 0, 23'd0));
    apply(make_xf(1'b1, 0, 23'h00_0005), make_xf(1'b1, 0, 23'h7F_FFFF));
    apply(make_xf(1'b0, 0, 23'h00_0005), make_xf(1'b1, 0, 23'h7F_FFFF));
    apply_mirrored(make_xf(1'b1, 0, 23'd0), make_xf(1'b0, 700, 23'h12_3456));

    // exact cancellations
    apply_mirrored(make_xf(1'b0, 511, 23'd0), make_xf(1'b1, 511, 23'd0));
    apply_mirrored(make_xf(1'b0, 1, 23'h7F_FFFF), make_xf(1'b1, 1, 23'h7F_FFFF));
    apply_mirrored(make_xf(1'b0, 1022, 23'h7F_FFFF), make_xf(1'b1, 1022, 23'h7F_FFFF));

    // overflow: exact at 2^512, inexact above the largest value, and just below
    apply_mirrored(make_xf(1'b0, 1022, 23'd0), make_xf(1'b0, 1022, 23'd0));
    apply_mirrored(make_xf(1'b0, 1022, 23'h7F_FFFF), make_xf(1'b0, 1022, 23'h7F_FFFF));
    apply_mirrored(make_xf(1'b0, 1022, 23'h7F_FFFF), make_xf(1'b0, 998, 23'd0));
    apply_mirrored(make_xf(1'b0, 1022, 23'h7F_FFFF), make_xf(1'b0, 999, 23'd0));
    apply_mirrored(make_xf(1'b0, 1022, 23'h7F_FFFF), make_xf(1'b0, 1, 23'd0));
    apply_mirrored(make_xf(1'b0, 1022, 23'h7F_FFFE), make_xf(1'b0, 999, 23'd0));
    apply_mirrored(make_xf(1'b0, 1022, 23'h7F_FFFF), make_xf(1'b1, 1, 23'd0));
    apply_mirrored(make_xf(1'b0, 1022, 23'd0), make_xf(1'b1, 1, 23'd0));

    // underflow: differences below 2^-510, exactly 2^-510, and just above
    apply_mirrored(make_xf(1'b0, 1, 23'h00_0001), make_xf(1'b1, 1, 23'd0));
    apply_mirrored(make_xf(1'b0, 1, 23'h7F_FFFF), make_xf(1'b1, 1, 23'h7F_FFFE));
    apply_mirrored(make_xf(1'b0, 2, 23'd0), make_xf(1'b1, 1, 23'h7F_FFFF));
    apply_mirrored(make_xf(1'b0, 2, 23'd0), make_xf(1'b1, 1, 23'd0));
    apply_mirrored(make_xf(1'b0, 2, 23'h00_0001), make_xf(1'b1, 1, 23'd0));
    apply_mirrored(make_xf(1'b0, 1, 23'd0), make_xf(1'b0, 1, 23'd0));
    apply_mirrored(make_xf(1'b0, 1, 23'd0), make_xf(1'b1, 0, 23'd0));

    // carries out of the significand in the rounding, and sticky-only tails
    apply_mirrored(make_xf(1'b0, 600, 23'h7F_FFFF), make_xf(1'b0, 570, 23'h00_0001));
    apply_mirrored(make_xf(1'b0, 600, 23'h7F_FFFF), make_xf(1'b0, 577, 23'd0));
    apply_mirrored(make_xf(1'b0, 600, 23'h7F_FFFF), make_xf(1'b0, 576, 23'h7F_FFFF));
    apply_mirrored(make_xf(1'b0, 600, 23'd0), make_xf(1'b1, 570, 23'h00_0001));
    apply_mirrored(make_xf(1'b0, 600, 23'd0), make_xf(1'b1, 1, 23'd0));
    apply_mirrored(make_xf(1'b0, 600, 23'd0), make_xf(1'b1, 575, 23'd0));
    apply_mirrored(make_xf(1'b0, 600, 23'd0), make_xf(1'b1, 576, 23'd0));
    apply_mirrored(make_xf(1'b0, 600, 23'd0), make_xf(1'b1, 598, 23'h7F_FFFF));

    for (int i = 0; i < EDGE_VECTORS; i++) begin
      gen_xf_add_edge_pair(first, second);
      if (((first | second) >> XF_W) != 0) begin
        $fatal(1, "operand generator out of range");
      end
      apply(xf_t'(first), xf_t'(second));
    end

    for (int i = 0; i < RANDOM_VECTORS; i++) begin
      first  = gen_xf();
      second = (i % 3 == 0) ? gen_xf() : gen_xf_near(first);
      apply(xf_t'(first), xf_t'(second));
    end

    while (pending.size() != 0) begin
      @(negedge clk);
      check_oldest();
    end
    $display("xf_add_dir: %0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "xf_add_dir mismatches");
    end
    $finish;
  end

endmodule
