// Round-robin arbiter, the priority moves past a grant when it is used.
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

  logic [N-1:0] mask;  // requesters at or above the priority pointer
  logic [N-1:0] masked_req;
  logic [N-1:0] candidates;
  logic [N-1:0] candidates_below;
  logic found_any;

  // Bit i is set when x has a set bit below i. The prefix OR is written in
  // log2(N) levels because the wide arbiters (256 slots) cannot afford a
  // chain through every requester.
  function automatic logic [N-1:0] set_below(logic [N-1:0] x);
    logic [N-1:0] below;
    below = x << 1;
    for (int step = 1; step < N; step *= 2) begin
      below = below | (below << step);
    end
    return below;
  endfunction

  // first request at or after the pointer, else the first request overall
  always_comb begin
    masked_req = req & mask;
    found_any = req != '0;
    candidates = (masked_req != '0) ? masked_req : req;
    candidates_below = set_below(candidates);
    grant = candidates & ~candidates_below;
    grant_index = '0;
    for (int i = 0; i < N; i++) begin
      grant_index = grant_index | (grant[i] ? INDEX_W'(i) : '0);
    end
  end

  // The pointer moves past the grant, whose bits below are those of the
  // candidates. After the last requester the mask is empty, which picks from
  // all requests as a pointer of zero would.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mask <= '1;
    end else if (advance && found_any) begin
      mask <= candidates_below;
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
  assert property (@(posedge clk) disable iff (!rst_n) ((mask << 1) & ~mask) == '0);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
