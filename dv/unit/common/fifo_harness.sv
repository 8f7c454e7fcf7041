// Random traffic, a mid-traffic reset and a scoreboard for one FIFO or skid buffer.
module fifo_harness #(
    parameter string KIND = "fifo",  // fifo, fifo_ram or skid
    parameter int DEPTH = 4,
    parameter type T = logic [31:0],
    parameter int CYCLES = 20_000,
    parameter int unsigned SEED = 1
) (
    input  logic        clk,
    output logic        done,
    output int unsigned passed,
    output int unsigned failed
);

  localparam int CAPACITY = (KIND == "skid") ? 2 : DEPTH;
  localparam int COUNT_W = $clog2(CAPACITY + 1);
  localparam int THROUGHPUT_CYCLES = 200;
  localparam int FILL_CYCLES = 4;  // allowed loss when a full-rate stream starts

  logic rst_n;
  logic in_valid;
  logic in_ready;
  T in_data;
  logic out_valid;
  logic out_ready;
  T out_data;
  logic [COUNT_W-1:0] count;
  T expected[$];
  int unsigned random_state = SEED;
  int unsigned valid_percent;
  int unsigned ready_percent;
  int unsigned transfers;
  logic first_after_reset;
  logic accepted;  // the input handshake at the last edge

  if (KIND == "fifo") begin : g_fifo
    xrt_fifo #(
        .T(T),
        .DEPTH(DEPTH)
    ) dut (
        .clk(clk),
        .rst_n(rst_n),
        .in_valid(in_valid),
        .in_ready(in_ready),
        .in_data(in_data),
        .out_valid(out_valid),
        .out_ready(out_ready),
        .out_data(out_data),
        .count(count)
    );
  end else if (KIND == "fifo_ram") begin : g_fifo_ram
    xrt_fifo_ram #(
        .T(T),
        .DEPTH(DEPTH)
    ) dut (
        .clk(clk),
        .rst_n(rst_n),
        .in_valid(in_valid),
        .in_ready(in_ready),
        .in_data(in_data),
        .out_valid(out_valid),
        .out_ready(out_ready),
        .out_data(out_data),
        .count(count)
    );
  end else begin : g_skid
    xrt_skid #(
        .T(T)
    ) dut (
        .clk(clk),
        .rst_n(rst_n),
        .in_valid(in_valid),
        .in_ready(in_ready),
        .in_data(in_data),
        .out_valid(out_valid),
        .out_ready(out_ready),
        .out_data(out_data)
    );
    assign count = COUNT_W'(expected.size());
  end

  function automatic int unsigned next_random();
    random_state ^= random_state << 13;
    random_state ^= random_state >> 17;
    random_state ^= random_state << 5;
    return random_state;
  endfunction

  function automatic T random_data();
    return T'({next_random(), next_random(), next_random(), next_random()});
  endfunction

  function automatic void fail(string message);
    failed++;
    if (failed <= 10) begin
      $display("%s depth %0d: %s at %0t", KIND, DEPTH, message, $time);
    end
  endfunction

  // SCOREBOARD
  // Transfers are sampled at the edge, before the DUT flops update. The
  // sampled reset is what Verilator reports as a synchronous use.
  /* verilator lint_off SYNCASYNCNET */
  initial
    forever begin
      @(posedge clk);
      accepted = rst_n && in_valid && in_ready;
      if (accepted) begin
        expected.push_back(in_data);
        transfers++;
      end
      if (rst_n && out_valid && out_ready) begin
        if (expected.size() == 0) begin
          fail("pop from an empty FIFO");
        end else if (out_data !== expected[0]) begin
          fail("data mismatch");
          void'(expected.pop_front());
        end else begin
          passed++;
          void'(expected.pop_front());
        end
      end
    end
  /* verilator lint_on SYNCASYNCNET */

  // Checks after each edge: state matches the model, nothing moves in reset.
  task automatic check_state();
    if (!rst_n) begin
      if (in_ready || out_valid) begin
        fail("ready or valid high in reset");
      end
    end else if (!first_after_reset) begin
      if (32'(count) != expected.size()) begin
        fail("count differs from the model");
      end
      if (in_ready != (expected.size() < CAPACITY)) begin
        fail("in_ready differs from not full");
      end
      if (out_valid != (expected.size() != 0)) begin
        fail("out_valid differs from not empty");
      end
    end
  endtask

  // A valid stays up with its data until it is taken.
  task automatic drive();
    if (!in_valid || accepted) begin
      in_valid = (next_random() % 100) < valid_percent;
      in_data  = random_data();
    end
    out_ready = (next_random() % 100) < ready_percent;
  endtask

  task automatic run(int cycles);
    repeat (cycles) begin
      @(negedge clk);
      check_state();
      first_after_reset = 1'b0;
      drive();
    end
  endtask

  initial begin
    int reset_cycle;
    done = 1'b0;
    passed = 0;
    failed = 0;
    transfers = 0;
    in_valid = 1'b0;
    in_data = random_data();
    out_ready = 1'b0;
    first_after_reset = 1'b0;
    accepted = 1'b0;
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    check_state();
    rst_n = 1'b1;
    first_after_reset = 1'b1;

    // access in the first cycle after reset
    in_valid = 1'b1;
    in_data = random_data();
    out_ready = 1'b1;

    for (int phase = 0; phase < 8; phase++) begin
      case (phase % 4)
        0: begin
          valid_percent = 50;
          ready_percent = 50;
        end
        1: begin
          valid_percent = 90;
          ready_percent = 20;
        end
        2: begin
          valid_percent = 20;
          ready_percent = 90;
        end
        default: begin
          valid_percent = next_random() % 101;
          ready_percent = next_random() % 101;
        end
      endcase
      run(CYCLES / 8);

      // reset in mid-traffic, asserted between edges and released at a negedge
      if (phase == 3) begin
        reset_cycle = int'(next_random() % 7);
        run(reset_cycle);
        @(posedge clk);
        #2;
        rst_n = 1'b0;
        expected.delete();
        repeat (3) begin
          @(negedge clk);
          check_state();
        end
        rst_n = 1'b1;
        first_after_reset = 1'b1;
        in_valid = 1'b1;
        in_data = random_data();
      end
    end

    // full rate in and out
    valid_percent = 100;
    ready_percent = 100;
    run(FILL_CYCLES);
    transfers = 0;
    run(THROUGHPUT_CYCLES);
    // with one entry, ready means empty, so only every other cycle moves
    if (transfers < ((CAPACITY > 1) ? THROUGHPUT_CYCLES : THROUGHPUT_CYCLES / 2)) begin
      fail($sformatf("throughput %0d in %0d cycles", transfers, THROUGHPUT_CYCLES));
    end

    // drain
    valid_percent = 0;
    ready_percent = 100;
    run(2 * DEPTH + 8);
    if (expected.size() != 0) begin
      fail("entries left after draining");
    end
    done = 1'b1;
  end

endmodule
