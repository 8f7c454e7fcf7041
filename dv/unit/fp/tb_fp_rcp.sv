// Checks xrt_fp_rcp against C float division and an exact integer quotient.
module tb_fp_rcp;
  import xrt_fp_pkg::*;

  import "DPI-C" function void ref_seed(longint unsigned seed);
  import "DPI-C" function int fp32_special_count();
  import "DPI-C" function int unsigned fp32_special(int index);
  import "DPI-C" function int unsigned gen_fp32();
  import "DPI-C" function int unsigned ref_fp_rcp(int unsigned a);
  import "DPI-C" function longint unsigned ref_fp_rcp_xf(int unsigned a);

  localparam int RANDOM_VECTORS = 300_000;
  localparam longint unsigned SEED = 64'h7263_7000_0001;
  localparam int FRACTIONS = 1 << FRAC_W;

  typedef struct packed {
    fp32_t a;
    fp32_t y;
    xf_t   yx;
  } vector_t;

  logic clk;
  fp32_t a;
  fp32_t y;
  xf_t yx;
  vector_t pending[$];
  int unsigned passed = 0;
  int unsigned failed = 0;

  xrt_fp_rcp dut (
      .clk(clk),
      .a  (a),
      .y  (y),
      .yx (yx)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  task automatic check_oldest();
    vector_t expected;
    expected = pending.pop_front();
    if (y === expected.y && yx === expected.yx) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 20) begin
        $display("MISMATCH a=%h y=%h expected %h yx=%h expected %h", expected.a, y, expected.y, yx,
                 expected.yx);
      end
    end
  endtask

  task automatic apply(fp32_t a_value);
    @(negedge clk);
    if (pending.size() == FP_RCP_LAT) begin
      check_oldest();
    end
    a = a_value;
    pending.push_back({a_value, fp32_t'(ref_fp_rcp(a_value)), xf_t'(ref_fp_rcp_xf(a_value))});
  endtask

  initial begin
    logic [7:0] exponent;
    ref_seed(SEED);

    for (int i = 0; i < fp32_special_count(); i++) begin
      apply(fp32_special(i));
    end

    // every power of two, subnormal ones included, both signs
    for (int shift = 0; shift < FRAC_W; shift++) begin
      apply(fp32_t'(1 << shift));
      apply(fp32_t'(32'h8000_0000 | (1 << shift)));
    end
    for (int biased = 1; biased < 255; biased++) begin
      apply({1'b0, 8'(biased), 23'd0});
      apply({1'b1, 8'(biased), 23'd0});
    end

    // every fraction, with exponents that give normal, subnormal and overflowing results
    for (int fraction = 0; fraction < FRACTIONS; fraction++) begin
      case (fraction % 5)
        0: exponent = 8'd127;
        1: exponent = 8'd253;
        2: exponent = 8'd254;
        3: exponent = 8'(gen_fp32() % 4);
        default: exponent = 8'(1 + gen_fp32() % 254);
      endcase
      apply({fraction[0], exponent, 23'(fraction)});
    end

    // every subnormal input
    for (int fraction = 1; fraction < FRACTIONS; fraction++) begin
      apply({fraction[1], 8'd0, 23'(fraction)});
    end

    for (int i = 0; i < RANDOM_VECTORS; i++) begin
      apply(gen_fp32());
    end

    while (pending.size() != 0) begin
      @(negedge clk);
      check_oldest();
    end
    $display("fp_rcp: %0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "fp_rcp mismatches");
    end
    $finish;
  end

endmodule
