// Checks xrt_xf_rot_mul against the exact integer product rounded to the extended format.
module tb_xf_rot_mul;
  import xrt_fp_pkg::*;

  import "DPI-C" function void ref_seed(longint unsigned seed);
  import "DPI-C" function int fp32_special_count();
  import "DPI-C" function int unsigned fp32_special(int index);
  import "DPI-C" function int unsigned gen_fp32();
  import "DPI-C" function int rot_special_count();
  import "DPI-C" function int rot_special(int index);
  import "DPI-C" function int gen_rot();
  import "DPI-C" function longint unsigned ref_xf_rot_mul(
    int unsigned a,
    int r
  );

  localparam int RANDOM_VECTORS = 500_000;
  localparam longint unsigned SEED = 64'h7866_726D_0001;
  localparam int ROT_W = 16;

  typedef logic signed [ROT_W-1:0] rot_t;

  typedef struct packed {
    fp32_t a;
    rot_t  r;
    xf_t   y;
  } vector_t;

  logic clk;
  fp32_t a;
  rot_t r;
  xf_t y;
  vector_t pending[$];
  int unsigned passed = 0;
  int unsigned failed = 0;

  xrt_xf_rot_mul dut (
      .clk(clk),
      .a  (a),
      .r  (r),
      .y  (y)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  task automatic check_oldest();
    vector_t expected;
    expected = pending.pop_front();
    if (y === expected.y) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 20) begin
        $display("MISMATCH a=%h r=%0d y=%h expected %h", expected.a, expected.r, y, expected.y);
      end
    end
  endtask

  task automatic apply(fp32_t a_value, int r_value);
    if (r_value < -32768 || r_value > 32767) begin
      $fatal(1, "rotation element %0d out of range", r_value);
    end
    @(negedge clk);
    if (pending.size() == XF_ROT_MUL_LAT) begin
      check_oldest();
    end
    a = a_value;
    r = rot_t'(r_value);
    pending.push_back({a_value, rot_t'(r_value), xf_t'(ref_xf_rot_mul(a_value, r_value))});
  endtask

  initial begin
    ref_seed(SEED);

    // every pair of special values
    for (int i = 0; i < fp32_special_count(); i++) begin
      for (int j = 0; j < rot_special_count(); j++) begin
        apply(fp32_special(i), rot_special(j));
      end
    end

    // every subnormal position and every exponent against the ends of the range
    for (int shift = 0; shift < FRAC_W; shift++) begin
      apply(fp32_t'(1 << shift), -32768);
      apply(fp32_t'(32'h8000_0000 | (1 << shift)), 32767);
      apply(fp32_t'((1 << shift) | 1), -1);
    end
    for (int biased = 0; biased < 256; biased++) begin
      apply({1'b0, 8'(biased), 23'h7F_FFFF}, 32767);
      apply({1'b1, 8'(biased), 23'h7F_FFFF}, -32768);
      apply({1'b0, 8'(biased), 23'd0}, 1);
      apply({1'b1, 8'(biased), 23'h00_0001}, 0);
    end

    // every rotation element against a few significands
    for (int element = -32768; element < 32768; element++) begin
      apply(32'h3F80_0000, element);
      apply(32'h3FFF_FFFF, element);
      apply(gen_fp32(), element);
    end

    for (int i = 0; i < RANDOM_VECTORS; i++) begin
      apply(gen_fp32(), gen_rot());
    end

    while (pending.size() != 0) begin
      @(negedge clk);
      check_oldest();
    end
    $display("xf_rot_mul: %0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "xf_rot_mul mismatches");
    end
    $finish;
  end

endmodule
