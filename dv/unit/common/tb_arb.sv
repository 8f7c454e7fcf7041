// Round-robin arbiter tests for several widths.
module tb_arb;

  localparam int HARNESSES = 6;

  logic clk;
  logic [HARNESSES-1:0] done;
  int unsigned passed[HARNESSES];
  int unsigned failed[HARNESSES];

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  arb_harness #(
      .N(1),
      .SEED(41)
  ) u_arb_1 (
      .clk(clk),
      .done(done[0]),
      .passed(passed[0]),
      .failed(failed[0])
  );
  arb_harness #(
      .N(2),
      .SEED(42)
  ) u_arb_2 (
      .clk(clk),
      .done(done[1]),
      .passed(passed[1]),
      .failed(failed[1])
  );
  arb_harness #(
      .N(3),
      .SEED(43)
  ) u_arb_3 (
      .clk(clk),
      .done(done[2]),
      .passed(passed[2]),
      .failed(failed[2])
  );
  arb_harness #(
      .N(8),
      .SEED(44)
  ) u_arb_8 (
      .clk(clk),
      .done(done[3]),
      .passed(passed[3]),
      .failed(failed[3])
  );
  arb_harness #(
      .N(13),
      .SEED(45)
  ) u_arb_13 (
      .clk(clk),
      .done(done[4]),
      .passed(passed[4]),
      .failed(failed[4])
  );
  arb_harness #(
      .N(256),
      .SEED(46)
  ) u_arb_256 (
      .clk(clk),
      .done(done[5]),
      .passed(passed[5]),
      .failed(failed[5])
  );

  initial begin
    int unsigned total_passed;
    int unsigned total_failed;
    wait (done == '1);
    total_passed = 0;
    total_failed = 0;
    for (int i = 0; i < HARNESSES; i++) begin
      total_passed += passed[i];
      total_failed += failed[i];
    end
    $display("arb: %0d passed, %0d failed", total_passed, total_failed);
    if (total_failed != 0) begin
      $fatal(1, "arbiter failures");
    end
    $finish;
  end

endmodule
