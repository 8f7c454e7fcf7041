// Reference-model, fairness and reset checks for one round-robin arbiter.
module arb_harness #(
    parameter int N = 4,
    parameter int CYCLES = 20_000,
    parameter int unsigned SEED = 1
) (
    input  logic        clk,
    output logic        done,
    output int unsigned passed,
    output int unsigned failed
);

  localparam int INDEX_W = (N > 1) ? $clog2(N) : 1;
  localparam int ROUNDS = 20;

  logic rst_n;
  logic [N-1:0] req;
  logic advance;
  logic [N-1:0] grant;
  logic [INDEX_W-1:0] grant_index;
  int pointer;  // model of the priority pointer
  int unsigned random_state = SEED;
  int waited[N];  // grants to others while a request is held
  int granted[N];

  xrt_rr_arb #(
      .N(N)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .req(req),
      .advance(advance),
      .grant(grant),
      .grant_index(grant_index)
  );

  function automatic int unsigned next_random();
    random_state ^= random_state << 13;
    random_state ^= random_state >> 17;
    random_state ^= random_state << 5;
    return random_state;
  endfunction

  function automatic void fail(string message);
    failed++;
    if (failed <= 10) begin
      $display("arbiter %0d: %s at %0t", N, message, $time);
    end
  endfunction

  function automatic int expected_index();
    for (int k = 0; k < N; k++) begin
      if (req[(pointer+k)%N]) begin
        return (pointer + k) % N;
      end
    end
    return -1;
  endfunction

  // Compares the grant with the model, then takes it with the chance given.
  task automatic step(int advance_percent);
    int expected;
    #1;
    expected = expected_index();
    if (expected < 0) begin
      if (grant != '0) begin
        fail("grant without request");
      end
      advance = 1'b0;
    end else if (grant != (N'(1) << expected) || 32'(grant_index) != expected) begin
      fail($sformatf("grant %b index %0d, expected %0d", grant, grant_index, expected));
      advance = 1'b0;
    end else begin
      passed++;
      advance = (next_random() % 100) < advance_percent;
    end
    @(posedge clk);
    if (advance) begin
      granted[expected]++;
      for (int i = 0; i < N; i++) begin
        if (i == expected || !req[i]) begin
          waited[i] = 0;
        end else begin
          waited[i]++;
          if (waited[i] > N - 1) begin
            fail($sformatf("requester %0d passed over %0d times", i, waited[i]));
          end
        end
      end
      pointer = (expected + 1) % N;
    end
    @(negedge clk);
  endtask

  // Requests that stay up until granted, plus random new ones.
  task automatic random_requests();
    for (int i = 0; i < N; i++) begin
      if (!req[i] || (advance && 32'(grant_index) == i)) begin
        req[i] = (next_random() % 100) < 40;
      end
    end
  endtask

  initial begin
    done = 1'b0;
    passed = 0;
    failed = 0;
    req = '0;
    advance = 1'b0;
    pointer = 0;
    rst_n = 1'b0;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;

    // every requester up: strict rotation, equal shares
    req   = '1;
    for (int i = 0; i < N; i++) begin
      granted[i] = 0;
      waited[i]  = 0;
    end
    repeat (ROUNDS * N) step(100);
    for (int i = 0; i < N; i++) begin
      if (granted[i] != ROUNDS) begin
        fail($sformatf("requester %0d got %0d of %0d grants", i, granted[i], ROUNDS));
      end
    end

    // random requests, grants used at random
    repeat (CYCLES / 2) begin
      random_requests();
      step(70);
    end

    // reset in mid-traffic returns the pointer to requester 0
    @(posedge clk);
    #2;
    rst_n = 1'b0;
    req   = '1;
    @(negedge clk);
    if (grant != '0 && grant != N'(1)) begin
      fail("grant in reset not from requester 0");
    end
    rst_n   = 1'b1;
    pointer = 0;
    for (int i = 0; i < N; i++) begin
      waited[i] = 0;
    end
    repeat (CYCLES / 2) begin
      random_requests();
      step(85);
    end
    done = 1'b1;
  end

endmodule
