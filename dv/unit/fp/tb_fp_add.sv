// Checks xrt_fp_add against C float addition.
module tb_fp_add;
  import xrt_fp_pkg::*;

  import "DPI-C" function void ref_seed(longint unsigned seed);
  import "DPI-C" function int fp32_special_count();
  import "DPI-C" function int unsigned fp32_special(int index);
  import "DPI-C" function int unsigned gen_fp32();
  import "DPI-C" function int unsigned gen_fp32_near(int unsigned base);
  import "DPI-C" function int unsigned ref_fp_add(
    int unsigned a,
    int unsigned b
  );

  localparam int RANDOM_VECTORS = 300_000;
  localparam longint unsigned SEED = 64'h6164_6400_0001;

  typedef struct packed {
    fp32_t a;
    fp32_t b;
    fp32_t y;
  } vector_t;

  logic clk;
  fp32_t a;
  fp32_t b;
  fp32_t y;
  vector_t pending[$];
  int unsigned passed = 0;
  int unsigned failed = 0;

  xrt_fp_add dut (
      .clk(clk),
      .a  (a),
      .b  (b),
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
        $display("MISMATCH a=%h b=%h y=%h expected %h", expected.a, expected.b, y, expected.y);
      end
    end
  endtask

  task automatic apply(fp32_t a_value, fp32_t b_value);
    @(negedge clk);
    if (pending.size() == FP_ADD_LAT) begin
      check_oldest();
    end
    a = a_value;
    b = b_value;
    pending.push_back({a_value, b_value, fp32_t'(ref_fp_add(a_value, b_value))});
  endtask

  initial begin
    fp32_t first;
    ref_seed(SEED);

    // every pair of special values
    for (int i = 0; i < fp32_special_count(); i++) begin
      for (int j = 0; j < fp32_special_count(); j++) begin
        apply(fp32_special(i), fp32_special(j));
      end
    end

    // ties, cancellation, overflow and the subnormal boundary
    apply(32'h3F80_0000, 32'h3380_0000);
    apply(32'h3F80_0001, 32'h3380_0000);
    apply(32'h3F80_0000, 32'hB380_0000);
    apply(32'h3F80_0000, 32'hBF7F_FFFF);
    apply(32'h7F7F_FFFF, 32'h7F7F_FFFF);
    apply(32'h7F7F_FFFF, 32'h7300_0000);
    apply(32'h7F7F_FFFF, 32'h72FF_FFFF);
    apply(32'h0080_0000, 32'h8000_0001);
    apply(32'h007F_FFFF, 32'h0000_0001);
    apply(32'h3F80_0000, 32'hBF80_0000);
    apply(32'h8000_0000, 32'h8000_0000);

    for (int i = 0; i < RANDOM_VECTORS; i++) begin
      first = gen_fp32();
      apply(first, (i % 3 == 0) ? gen_fp32() : gen_fp32_near(first));
    end

    while (pending.size() != 0) begin
      @(negedge clk);
      check_oldest();
    end
    $display("fp_add: %0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "fp_add mismatches");
    end
    $finish;
  end

endmodule
