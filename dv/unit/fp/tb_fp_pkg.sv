// Checks the conversion, compare and sign functions of xrt_fp_pkg.
module tb_fp_pkg;
  import xrt_fp_pkg::*;

  import "DPI-C" function void ref_seed(longint unsigned seed);
  import "DPI-C" function int fp32_special_count();
  import "DPI-C" function int unsigned fp32_special(int index);
  import "DPI-C" function int xf_special_count();
  import "DPI-C" function longint unsigned xf_special(int index);
  import "DPI-C" function int unsigned gen_fp32();
  import "DPI-C" function int unsigned gen_fp32_near(int unsigned base);
  import "DPI-C" function longint unsigned gen_xf();
  import "DPI-C" function longint unsigned gen_xf_near(longint unsigned base);
  import "DPI-C" function longint unsigned ref_fp_to_xf(int unsigned a);
  import "DPI-C" function int unsigned ref_xf_to_fp(longint unsigned x);
  import "DPI-C" function int ref_fp_lt(
    int unsigned a,
    int unsigned b
  );
  import "DPI-C" function int ref_fp_le(
    int unsigned a,
    int unsigned b
  );
  import "DPI-C" function int unsigned ref_fp_min(
    int unsigned a,
    int unsigned b
  );
  import "DPI-C" function int unsigned ref_fp_max(
    int unsigned a,
    int unsigned b
  );
  import "DPI-C" function int ref_xf_lt(
    longint unsigned a,
    longint unsigned b
  );
  import "DPI-C" function int ref_xf_le(
    longint unsigned a,
    longint unsigned b
  );
  import "DPI-C" function longint unsigned ref_xf_min(
    longint unsigned a,
    longint unsigned b
  );
  import "DPI-C" function longint unsigned ref_xf_max(
    longint unsigned a,
    longint unsigned b
  );
  import "DPI-C" function longint unsigned ref_xf_abs(longint unsigned x);
  import "DPI-C" function longint unsigned ref_xf_neg(longint unsigned x);
  import "DPI-C" function int ref_fp_class(int unsigned a);
  import "DPI-C" function int ref_xf_class(longint unsigned x);

  localparam int RANDOM_VECTORS = 250_000;
  localparam longint unsigned SEED = 64'h706B_6700_0001;

  int unsigned passed = 0;
  int unsigned failed = 0;

  function automatic void check(string name, longint unsigned actual, longint unsigned expected,
                                longint unsigned a, longint unsigned b);
    if (actual == expected) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 20) begin
        $display("MISMATCH %s a=%h b=%h got %h expected %h", name, a, b, actual, expected);
      end
    end
  endfunction

  function automatic void check_fp32(fp32_t a, fp32_t b);
    xf_t converted;
    converted = fp_to_xf(a);
    check("fp_to_xf", 64'(converted), ref_fp_to_xf(a), 64'(a), 0);
    if (!fp_is_nan(a)) begin
      check("round trip", 64'(xf_to_fp(converted)), 64'(a), 64'(a), 0);
    end
    check("fp_class", 64'({fp_is_nan(a), fp_is_inf(a), fp_is_zero(a)}), 64'(ref_fp_class(a)),
          64'(a), 0);
    check("fp_lt", 64'(fp_lt(a, b)), 64'(ref_fp_lt(a, b)), 64'(a), 64'(b));
    check("fp_le", 64'(fp_le(a, b)), 64'(ref_fp_le(a, b)), 64'(a), 64'(b));
    check("fp_min", 64'(fp_min(a, b)), 64'(ref_fp_min(a, b)), 64'(a), 64'(b));
    check("fp_max", 64'(fp_max(a, b)), 64'(ref_fp_max(a, b)), 64'(a), 64'(b));
  endfunction

  function automatic void check_xf(xf_t a, xf_t b);
    check("xf_to_fp", 64'(xf_to_fp(a)), 64'(ref_xf_to_fp(64'(a))), 64'(a), 0);
    check("xf_class", 64'({xf_is_nan(a), xf_is_inf(a), xf_is_zero(a)}), 64'(ref_xf_class(64'(a))),
          64'(a), 0);
    check("xf_lt", 64'(xf_lt(a, b)), 64'(ref_xf_lt(64'(a), 64'(b))), 64'(a), 64'(b));
    check("xf_le", 64'(xf_le(a, b)), 64'(ref_xf_le(64'(a), 64'(b))), 64'(a), 64'(b));
    check("xf_min", 64'(xf_min(a, b)), ref_xf_min(64'(a), 64'(b)), 64'(a), 64'(b));
    check("xf_max", 64'(xf_max(a, b)), ref_xf_max(64'(a), 64'(b)), 64'(a), 64'(b));
    check("xf_abs", 64'(xf_abs(a)), ref_xf_abs(64'(a)), 64'(a), 0);
    check("xf_neg", 64'(xf_neg(a)), ref_xf_neg(64'(a)), 64'(a), 0);
  endfunction

  initial begin
    fp32_t fp_first;
    xf_t   xf_first;
    ref_seed(SEED);

    for (int i = 0; i < fp32_special_count(); i++) begin
      for (int j = 0; j < fp32_special_count(); j++) begin
        check_fp32(fp32_special(i), fp32_special(j));
      end
    end
    for (int i = 0; i < xf_special_count(); i++) begin
      for (int j = 0; j < xf_special_count(); j++) begin
        check_xf(xf_t'(xf_special(i)), xf_t'(xf_special(j)));
      end
    end

    // every subnormal leading-one position and the FP32 subnormal band of xf
    for (int shift = 0; shift < FRAC_W; shift++) begin
      check_fp32(fp32_t'(32'h0040_0000 >> shift), fp32_t'(32'h8040_0001 >> shift));
      check_fp32(fp32_t'(32'h007F_FFFF >> shift), 32'h0000_0000);
    end
    for (int exponent = 355; exponent <= 392; exponent++) begin
      for (int k = 0; k < 64; k++) begin
        xf_first = {k[0], 10'(exponent), 23'(gen_xf())};
        if (k < 4) begin
          xf_first[21:0] = (k < 2) ? '0 : '1;
        end
        check_xf(xf_first, xf_t'(gen_xf_near(64'(xf_first))));
      end
    end

    for (int i = 0; i < RANDOM_VECTORS; i++) begin
      fp_first = gen_fp32();
      check_fp32(fp_first, (i % 2 == 0) ? gen_fp32() : gen_fp32_near(fp_first));
      if (i % 5 == 0) begin
        check_fp32(fp_first, fp_first ^ 32'h8000_0000);
        check_fp32(fp_first, fp_first);
      end
      xf_first = xf_t'(gen_xf());
      check_xf(xf_first, xf_t'((i % 2 == 0) ? gen_xf() : gen_xf_near(64'(xf_first))));
      if (i % 5 == 0) begin
        check_xf(xf_first, xf_first ^ {1'b1, 33'd0});
        check_xf(xf_first, xf_first);
      end
    end

    $display("fp_pkg: %0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "fp_pkg mismatches");
    end
    $finish;
  end

endmodule
