// Random valid/ready tests of xrt_fifo, xrt_fifo_ram and xrt_skid.
module tb_fifo;

  typedef struct packed {
    logic [7:0]  tag;
    logic [31:0] value;
    logic        last;
  } item_t;

  typedef logic [95:0] wide_t;
  typedef logic [39:0] word_t;

  localparam int HARNESSES = 13;

  logic clk;
  logic [HARNESSES-1:0] done;
  int unsigned passed[HARNESSES];
  int unsigned failed[HARNESSES];

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  fifo_harness #(
      .KIND("fifo"),
      .DEPTH(1),
      .T(item_t),
      .SEED(11)
  ) u_fifo_1 (
      .clk(clk),
      .done(done[0]),
      .passed(passed[0]),
      .failed(failed[0])
  );
  fifo_harness #(
      .KIND("fifo"),
      .DEPTH(2),
      .T(item_t),
      .SEED(12)
  ) u_fifo_2 (
      .clk(clk),
      .done(done[1]),
      .passed(passed[1]),
      .failed(failed[1])
  );
  fifo_harness #(
      .KIND("fifo"),
      .DEPTH(3),
      .T(word_t),
      .SEED(13)
  ) u_fifo_3 (
      .clk(clk),
      .done(done[2]),
      .passed(passed[2]),
      .failed(failed[2])
  );
  fifo_harness #(
      .KIND("fifo"),
      .DEPTH(4),
      .T(logic),
      .SEED(14)
  ) u_fifo_4 (
      .clk(clk),
      .done(done[3]),
      .passed(passed[3]),
      .failed(failed[3])
  );
  fifo_harness #(
      .KIND("fifo"),
      .DEPTH(8),
      .T(item_t),
      .SEED(15)
  ) u_fifo_8 (
      .clk(clk),
      .done(done[4]),
      .passed(passed[4]),
      .failed(failed[4])
  );
  fifo_harness #(
      .KIND("fifo"),
      .DEPTH(17),
      .T(item_t),
      .SEED(16)
  ) u_fifo_17 (
      .clk(clk),
      .done(done[5]),
      .passed(passed[5]),
      .failed(failed[5])
  );
  fifo_harness #(
      .KIND("fifo_ram"),
      .DEPTH(1),
      .T(word_t),
      .SEED(21)
  ) u_fifo_ram_1 (
      .clk(clk),
      .done(done[6]),
      .passed(passed[6]),
      .failed(failed[6])
  );
  fifo_harness #(
      .KIND("fifo_ram"),
      .DEPTH(3),
      .T(item_t),
      .SEED(22)
  ) u_fifo_ram_3 (
      .clk(clk),
      .done(done[7]),
      .passed(passed[7]),
      .failed(failed[7])
  );
  fifo_harness #(
      .KIND("fifo_ram"),
      .DEPTH(16),
      .T(word_t),
      .SEED(23)
  ) u_fifo_ram_16 (
      .clk(clk),
      .done(done[8]),
      .passed(passed[8]),
      .failed(failed[8])
  );
  fifo_harness #(
      .KIND("fifo_ram"),
      .DEPTH(64),
      .T(wide_t),
      .SEED(24)
  ) u_fifo_ram_64 (
      .clk(clk),
      .done(done[9]),
      .passed(passed[9]),
      .failed(failed[9])
  );
  fifo_harness #(
      .KIND("fifo_ram"),
      .DEPTH(200),
      .T(word_t),
      .SEED(25)
  ) u_fifo_ram_200 (
      .clk(clk),
      .done(done[10]),
      .passed(passed[10]),
      .failed(failed[10])
  );
  fifo_harness #(
      .KIND("skid"),
      .T(item_t),
      .SEED(31)
  ) u_skid_item (
      .clk(clk),
      .done(done[11]),
      .passed(passed[11]),
      .failed(failed[11])
  );
  fifo_harness #(
      .KIND("skid"),
      .T(logic),
      .SEED(32)
  ) u_skid_bit (
      .clk(clk),
      .done(done[12]),
      .passed(passed[12]),
      .failed(failed[12])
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
    $display("fifo: %0d passed, %0d failed", total_passed, total_failed);
    if (total_failed != 0) begin
      $fatal(1, "fifo failures");
    end
    $finish;
  end

endmodule
