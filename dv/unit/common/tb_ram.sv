// RAM wrapper tests at flop sizes and at sizes that tile macros.
module tb_ram;

  localparam int HARNESSES = 11;

  logic clk;
  logic [HARNESSES-1:0] done;
  int unsigned passed[HARNESSES];
  int unsigned failed[HARNESSES];

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // flops, fakeram7_256x256 columns, 64-word tiles in two rows, one short row,
  // three rows of 256 words
  ram_harness #(
      .KIND ("1p"),
      .WORDS(16),
      .BITS (32),
      .SEED (51)
  ) u_1p_flops (
      .clk(clk),
      .done(done[0]),
      .passed(passed[0]),
      .failed(failed[0])
  );
  ram_harness #(
      .KIND ("1p"),
      .WORDS(256),
      .BITS (1024),
      .SEED (52)
  ) u_1p_256x1024 (
      .clk(clk),
      .done(done[1]),
      .passed(passed[1]),
      .failed(failed[1])
  );
  ram_harness #(
      .KIND ("1p"),
      .WORDS(128),
      .BITS (300),
      .SEED (53)
  ) u_1p_128x300 (
      .clk(clk),
      .done(done[2]),
      .passed(passed[2]),
      .failed(failed[2])
  );
  ram_harness #(
      .KIND ("1p"),
      .WORDS(20),
      .BITS (300),
      .SEED (54)
  ) u_1p_20x300 (
      .clk(clk),
      .done(done[3]),
      .passed(passed[3]),
      .failed(failed[3])
  );
  ram_harness #(
      .KIND ("1p"),
      .WORDS(600),
      .BITS (8),
      .SEED (55)
  ) u_1p_600x8 (
      .clk(clk),
      .done(done[4]),
      .passed(passed[4]),
      .failed(failed[4])
  );

  // flops, 128-word tiles two deep and eight wide, 64-word tiles, one short
  // row three wide, three rows one wide
  ram_harness #(
      .KIND ("1r1w"),
      .WORDS(16),
      .BITS (32),
      .SEED (61)
  ) u_1r1w_flops (
      .clk(clk),
      .done(done[5]),
      .passed(passed[5]),
      .failed(failed[5])
  );
  ram_harness #(
      .KIND ("1r1w"),
      .WORDS(256),
      .BITS (512),
      .SEED (62)
  ) u_1r1w_256x512 (
      .clk(clk),
      .done(done[6]),
      .passed(passed[6]),
      .failed(failed[6])
  );
  ram_harness #(
      .KIND ("1r1w"),
      .WORDS(64),
      .BITS (96),
      .SEED (63)
  ) u_1r1w_64x96 (
      .clk(clk),
      .done(done[7]),
      .passed(passed[7]),
      .failed(failed[7])
  );
  ram_harness #(
      .KIND ("1r1w"),
      .WORDS(100),
      .BITS (130),
      .SEED (64)
  ) u_1r1w_100x130 (
      .clk(clk),
      .done(done[8]),
      .passed(passed[8]),
      .failed(failed[8])
  );
  ram_harness #(
      .KIND ("1r1w"),
      .WORDS(300),
      .BITS (20),
      .SEED (65)
  ) u_1r1w_300x20 (
      .clk(clk),
      .done(done[9]),
      .passed(passed[9]),
      .failed(failed[9])
  );
  ram_harness #(
      .KIND ("1r1w"),
      .WORDS(5),
      .BITS (1),
      .SEED (66)
  ) u_1r1w_5x1 (
      .clk(clk),
      .done(done[10]),
      .passed(passed[10]),
      .failed(failed[10])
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
    $display("ram: %0d passed, %0d failed", total_passed, total_failed);
    if (total_failed != 0) begin
      $fatal(1, "RAM failures");
    end
    $finish;
  end

endmodule
