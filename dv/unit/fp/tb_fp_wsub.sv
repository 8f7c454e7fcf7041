// Checks xrt_fp_wsub against (float)((double)p - (double)q) in C.
module tb_fp_wsub;
  import xrt_fp_pkg::*;

  import "DPI-C" function void ref_seed(longint unsigned seed);
  import "DPI-C" function int fp32_special_count();
  import "DPI-C" function int unsigned fp32_special(int index);
  import "DPI-C" function longint unsigned ref_fp_exact(
    int unsigned a,
    int unsigned b
  );
  import "DPI-C" function void gen_wsub_pair(
    output longint unsigned p,
    output longint unsigned q
  );
  import "DPI-C" function int unsigned ref_fp_wsub(
    longint unsigned p,
    longint unsigned q
  );

  localparam int RANDOM_VECTORS = 400_000;
  localparam longint unsigned SEED = 64'h7773_7562_0001;

  typedef struct packed {
    fp_exact_t p;
    fp_exact_t q;
    fp32_t y;
  } vector_t;

  logic clk;
  fp_exact_t p;
  fp_exact_t q;
  fp32_t y;
  vector_t pending[$];
  int unsigned passed = 0;
  int unsigned failed = 0;

  xrt_fp_wsub dut (
      .clk(clk),
      .p  (p),
      .q  (q),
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
        $display("MISMATCH p=%h q=%h y=%h expected %h", expected.p, expected.q, y, expected.y);
      end
    end
  endtask

  task automatic apply(longint unsigned p_value, longint unsigned q_value);
    @(negedge clk);
    if (pending.size() == FP_WSUB_LAT) begin
      check_oldest();
    end
    if (((p_value | q_value) >> $bits(fp_exact_t)) != 0) begin
      $fatal(1, "operand generator out of range");
    end
    p = fp_exact_t'(p_value);
    q = fp_exact_t'(q_value);
    pending.push_back({p, q, fp32_t'(ref_fp_wsub(p_value, q_value))});
  endtask

  initial begin
    longint unsigned p_value;
    longint unsigned q_value;
    int count;
    ref_seed(SEED);
    count = fp32_special_count();

    // products of special values against each other
    for (int i = 0; i < count; i++) begin
      for (int j = 0; j < count; j++) begin
        apply(ref_fp_exact(fp32_special(i), fp32_special(j)), ref_fp_exact(
              fp32_special(j), fp32_special((i + j) % count)));
        apply(ref_fp_exact(fp32_special(i), fp32_special(j)), ref_fp_exact(
              fp32_special(j), fp32_special(i)));
      end
    end

    // binary64 then FP32 double rounding, overflow, subnormal results
    apply(ref_fp_exact(32'h3F80_0001, 32'h3F80_0001), ref_fp_exact(32'h3F80_0000, 32'h3F80_0000));
    apply(ref_fp_exact(32'h3F80_0001, 32'h3F80_0001), ref_fp_exact(32'h3380_0000, 32'h3380_0000));
    apply(ref_fp_exact(32'h7F7F_FFFF, 32'h7F7F_FFFF), ref_fp_exact(32'h3F80_0000, 32'h3F80_0000));
    apply(ref_fp_exact(32'h7F7F_FFFF, 32'h3F80_0000), ref_fp_exact(32'hF300_0000, 32'h3F80_0000));
    apply(ref_fp_exact(32'h0080_0000, 32'h3F80_0000), ref_fp_exact(32'h0080_0001, 32'h3F80_0000));
    apply(ref_fp_exact(32'h0000_0003, 32'h3F00_0000), ref_fp_exact(32'h0000_0000, 32'h3F80_0000));
    apply(ref_fp_exact(32'h1F80_0000, 32'h1F80_0000), ref_fp_exact(32'h0000_0001, 32'h3F80_0000));
    // Far addition whose binary64 sum is a tie at the double lsb and, once
    // rounded to even, exactly an FP32 tie that rounds down. Rounding the
    // double up instead would make the FP32 result round up.
    apply(ref_fp_exact(32'h3FFE_72D1, 32'h3FFF_E2AA), ref_fp_exact(32'h3D07_6CE3, 32'hBFF7_330B));

    // far subtraction that loses its leading bit with bits below the low
    // rounding position, ending on a subnormal FP32 tie
    apply(64'h076D_C000_0000_0001, 64'h0774_8010_0000_0000);

    for (int i = 0; i < RANDOM_VECTORS; i++) begin
      gen_wsub_pair(p_value, q_value);
      apply(p_value, q_value);
    end

    while (pending.size() != 0) begin
      @(negedge clk);
      check_oldest();
    end
    $display("fp_wsub: %0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "fp_wsub mismatches");
    end
    $finish;
  end

endmodule
