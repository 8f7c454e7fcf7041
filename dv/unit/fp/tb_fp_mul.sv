// Checks xrt_fp_mul against C float products and an exact integer product.
module tb_fp_mul;
  import xrt_fp_pkg::*;

  import "DPI-C" function void ref_seed(longint unsigned seed);
  import "DPI-C" function int fp32_special_count();
  import "DPI-C" function int unsigned fp32_special(int index);
  import "DPI-C" function void gen_mul_pair(
    output int unsigned a,
    output int unsigned b
  );
  import "DPI-C" function int unsigned ref_fp_mul(
    int unsigned a,
    int unsigned b
  );
  import "DPI-C" function longint unsigned ref_fp_exact(
    int unsigned a,
    int unsigned b
  );

  localparam int RANDOM_VECTORS = 300_000;
  localparam longint unsigned SEED = 64'h6D75_6C74_0001;

  typedef struct packed {
    fp32_t a;
    fp32_t b;
    fp32_t y;
    fp_exact_t exact;
  } vector_t;

  logic clk;
  fp32_t a;
  fp32_t b;
  fp32_t y;
  fp_exact_t exact;
  vector_t pending[$];
  int unsigned passed = 0;
  int unsigned failed = 0;

  xrt_fp_mul dut (
      .clk(clk),
      .a(a),
      .b(b),
      .y(y),
      .exact(exact)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  task automatic check_oldest();
    vector_t expected;
    expected = pending.pop_front();
    if (y === expected.y && exact === expected.exact) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 20) begin
        $display("MISMATCH a=%h b=%h y=%h expected %h exact=%h expected %h", expected.a,
                 expected.b, y, expected.y, exact, expected.exact);
      end
    end
  endtask

  task automatic apply(fp32_t a_value, fp32_t b_value);
    @(negedge clk);
    if (pending.size() == FP_MUL_LAT) begin
      check_oldest();
    end
    a = a_value;
    b = b_value;
    pending.push_back({
                      a_value,
                      b_value,
                      fp32_t'(ref_fp_mul(a_value, b_value)),
                      fp_exact_t'(ref_fp_exact(a_value, b_value))
                      });
  endtask

  initial begin
    int unsigned a_value;
    int unsigned b_value;
    ref_seed(SEED);

    // every pair of special values
    for (int i = 0; i < fp32_special_count(); i++) begin
      for (int j = 0; j < fp32_special_count(); j++) begin
        apply(fp32_special(i), fp32_special(j));
      end
    end

    // subnormal ties and the overflow edge
    apply(32'h0000_0001, 32'h3F00_0000);
    apply(32'h0000_0003, 32'h3F00_0000);
    apply(32'h0000_0003, 32'hBF00_0000);
    apply(32'h3FC0_0001, 32'h3F80_0001);
    apply(32'h7F7F_FFFF, 32'h3F80_0001);
    apply(32'h7F7F_FFFF, 32'h3F7F_FFFF);
    apply(32'h0080_0000, 32'h3F7F_FFFF);
    apply(32'h0080_0001, 32'h3F00_0000);

    for (int i = 0; i < RANDOM_VECTORS; i++) begin
      gen_mul_pair(a_value, b_value);
      apply(a_value, b_value);
    end

    while (pending.size() != 0) begin
      @(negedge clk);
      check_oldest();
    end
    $display("fp_mul: %0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "fp_mul mismatches");
    end
    $finish;
  end

endmodule
