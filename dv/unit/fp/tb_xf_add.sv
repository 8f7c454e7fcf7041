// Checks xrt_xf_add against an exact integer sum rounded to the extended format.
module tb_xf_add;
  import xrt_fp_pkg::*;

  import "DPI-C" function void ref_seed(longint unsigned seed);
  import "DPI-C" function int xf_special_count();
  import "DPI-C" function longint unsigned xf_special(int index);
  import "DPI-C" function longint unsigned gen_xf();
  import "DPI-C" function longint unsigned gen_xf_near(longint unsigned base);
  import "DPI-C" function longint unsigned ref_xf_add(
    longint unsigned a,
    longint unsigned b
  );

  localparam int RANDOM_VECTORS = 300_000;
  localparam longint unsigned SEED = 64'h7866_6164_0001;

  typedef struct packed {
    xf_t a;
    xf_t b;
    xf_t y;
  } vector_t;

  logic clk;
  xf_t a;
  xf_t b;
  xf_t y;
  vector_t pending[$];
  int unsigned passed = 0;
  int unsigned failed = 0;

  xrt_xf_add dut (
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

  task automatic apply(xf_t a_value, xf_t b_value);
    @(negedge clk);
    if (pending.size() == XF_ADD_LAT) begin
      check_oldest();
    end
    a = a_value;
    b = b_value;
    pending.push_back({a_value, b_value, xf_t'(ref_xf_add(64'(a_value), 64'(b_value)))});
  endtask

  initial begin
    xf_t first;
    xf_t second;
    ref_seed(SEED);

    // every pair of special values
    for (int i = 0; i < xf_special_count(); i++) begin
      for (int j = 0; j < xf_special_count(); j++) begin
        apply(xf_t'(xf_special(i)), xf_t'(xf_special(j)));
      end
    end

    // ties, overflow and the flush edge
    apply(34'h0_FF80_0000, 34'h0_7F80_0000);
    apply(34'h0_FF80_0001, 34'h0_7F80_0000);
    apply(34'h0_FF80_0000, 34'h2_7F80_0000);
    apply(34'h0_FF80_0000, 34'h2_FF7F_FFFF);
    apply(34'h1_FF7F_FFFF, 34'h1_FF7F_FFFF);
    apply(34'h1_FF7F_FFFF, 34'h1_F300_0000);
    apply(34'h0_0080_0000, 34'h2_0080_0001);
    apply(34'h0_0100_0000, 34'h2_00FF_FFFF);
    apply(34'h0_00FF_FFFF, 34'h2_0080_0000);
    apply(34'h2_0000_0000, 34'h2_0000_0000);

    for (int i = 0; i < RANDOM_VECTORS; i++) begin
      first  = xf_t'(gen_xf());
      second = xf_t'((i % 3 == 0) ? gen_xf() : gen_xf_near(64'(first)));
      apply(first, second);
    end

    while (pending.size() != 0) begin
      @(negedge clk);
      check_oldest();
    end
    $display("xf_add: %0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "xf_add mismatches");
    end
    $finish;
  end

endmodule
