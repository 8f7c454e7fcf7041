// Round-robin arbiter, the pointer moves past a grant when it is used.
module xrt_rr_arb #(
    parameter int N = 4,
    localparam int INDEX_W = (N > 1) ? $clog2(N) : 1
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic [      N-1:0] req,
    input  logic               advance,
    output logic [      N-1:0] grant,
    output logic [INDEX_W-1:0] grant_index
);

  logic [INDEX_W-1:0] pointer;  // highest priority requester
  logic [N-1:0] upper_req;
  logic found_upper;
  logic found_any;

  // first request at or after the pointer, else the first request overall
  always_comb begin
    for (int i = 0; i < N; i++) begin
      upper_req[i] = req[i] && (i >= 32'(pointer));
    end
    found_upper = upper_req != '0;
    found_any   = req != '0;
    grant_index = '0;
    for (int i = N - 1; i >= 0; i--) begin
      if (found_upper ? upper_req[i] : req[i]) begin
        grant_index = INDEX_W'(i);
      end
    end
    grant = found_any ? (N'(1) << grant_index) : '0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pointer <= '0;
    end else if (advance && found_any) begin
      pointer <= (32'(grant_index) == N - 1) ? '0 : grant_index + INDEX_W'(1);
    end
  end

`ifndef SYNTHESIS
  // ASSERTIONS
  // disable iff samples rst_n on the clock, which Verilator reports as a
  // synchronous use of the asynchronous reset
  /* verilator lint_off SYNCASYNCNET */
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(grant));
  assert property (@(posedge clk) disable iff (!rst_n) (grant & ~req) == '0);
  assert property (@(posedge clk) disable iff (!rst_n) (req != '0) |-> (grant != '0));
  assert property (@(posedge clk) disable iff (!rst_n) advance |-> (req != '0));
  assert property (@(posedge clk) disable iff (!rst_n) 32'(pointer) < N);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
