// Wide subtract with both operands in the form that the multiplier emits.
module xrt_eqy_wsub
  import xrt_fp_pkg::*;
(
    input  logic      clk,
    input  fp_exact_t p,
    input  fp_exact_t q,
    output fp32_t     y
);

  fp_exact_t p_product;
  fp_exact_t q_product;

  // A nonzero product has its leading bit at the top of sig
  always_comb begin
    p_product = p;
    q_product = q;
    if (!p.zero) begin
      p_product.sig[EXACT_SIG_W-1] = 1'b1;
    end
    if (!q.zero) begin
      q_product.sig[EXACT_SIG_W-1] = 1'b1;
    end
  end

  xrt_fp_wsub u_wsub (
      .clk(clk),
      .p  (p_product),
      .q  (q_product),
      .y  (y)
  );

endmodule
