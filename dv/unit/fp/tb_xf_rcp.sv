// Checks xrt_xf_rcp against an exact integer quotient rounded to the extended format.
module tb_xf_rcp;
  import xrt_fp_pkg::*;

  import "DPI-C" function void ref_seed(longint unsigned seed);
  import "DPI-C" function int xf_special_count();
  import "DPI-C" function longint unsigned xf_special(int index);
  import "DPI-C" function longint unsigned gen_xf();
  import "DPI-C" function longint unsigned ref_xf_rcp(longint unsigned a);

  localparam int RANDOM_VECTORS = 300_000;
  localparam longint unsigned SEED = 64'h7866_7263_0001;
  localparam int FRACTIONS = 1 << FRAC_W;
  localparam int XF_EXP_MAX = 1023;

  typedef struct packed {
    xf_t a;
    xf_t y;
  } vector_t;

  logic clk;
  xf_t a;
  xf_t y;
  vector_t pending[$];
  int unsigned passed = 0;
  int unsigned failed = 0;

  xrt_xf_rcp dut (
      .clk(clk),
      .a  (a),
      .y  (y)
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

  task automatic check_oldest();
    vector_t expected;
    expected = pending.pop_front();
    if (y === expected.y) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 20) begin
        $display("MISMATCH a=%h y=%h expected %h", expected.a, y, expected.y);
      end
    end
  endtask

  task automatic apply(xf_t a_value);
    @(negedge clk);
    if (pending.size() == XF_RCP_LAT) begin
      check_oldest();
    end
    a = a_value;
    pending.push_back({a_value, xf_t'(ref_xf_rcp(64'(a_value)))});
  endtask

  initial begin
    int exponent;
    ref_seed(SEED);

    for (int i = 0; i < xf_special_count(); i++) begin
      apply(xf_t'(xf_special(i)));
    end

    // zeros with stray fraction bits, infinities and NaNs of both signs
    apply(make_xf(1'b0, 0, 23'h00_0001));
    apply(make_xf(1'b1, 0, 23'h7F_FFFF));
    apply(make_xf(1'b1, XF_EXP_MAX, 23'd0));
    apply(make_xf(1'b1, XF_EXP_MAX, 23'h00_0001));
    apply(make_xf(1'b1, XF_EXP_MAX, 23'h40_0000));

    // every exponent with the smallest, largest and a middle significand
    for (int biased = 1; biased < XF_EXP_MAX; biased++) begin
      apply(make_xf(1'b0, biased, 23'd0));
      apply(make_xf(1'b1, biased, 23'd0));
      apply(make_xf(1'b0, biased, 23'h7F_FFFF));
      apply(make_xf(1'b1, biased, 23'h40_0000));
    end

    // every significand: results near 2^510, at the smallest normal, flushed, and anywhere
    for (int fraction = 0; fraction < FRACTIONS; fraction++) begin
      exponent = 1 + int'(gen_xf() % 64'(XF_EXP_MAX - 1));
      apply(make_xf(fraction[0], 1, 23'(fraction)));
      apply(make_xf(fraction[1], 1020, 23'(fraction)));
      apply(make_xf(fraction[2], 1021, 23'(fraction)));
      apply(make_xf(fraction[3], exponent, 23'(fraction)));
    end

    for (int i = 0; i < RANDOM_VECTORS; i++) begin
      apply(xf_t'(gen_xf()));
    end

    while (pending.size() != 0) begin
      @(negedge clk);
      check_oldest();
    end
    $display("xf_rcp: %0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "xf_rcp mismatches");
    end
    $finish;
  end

endmodule
