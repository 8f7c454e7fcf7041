// Output queue of traversal control with two write ports and one entry leaving every cycle.
module xrt_trav_queue
  import xrt_trav_pkg::*;
#(
    parameter  int DEPTH   = QUEUE_DEPTH,
    localparam int PTR_W   = $clog2(DEPTH),
    localparam int COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   in0_valid,
    input  out_rec_t               in0,
    input  logic                   in1_valid,
    input  out_rec_t               in1,
    output logic                   out_valid,
    output out_rec_t               out,
    output logic     [COUNT_W-1:0] count
);

  out_rec_t [DEPTH-1:0] entries;
  logic [PTR_W-1:0] head;
  logic [PTR_W-1:0] tail;
  logic [PTR_W-1:0] tail_next;
  logic [1:0] written;

  assign out_valid = count != '0;
  assign out = entries[head];
  assign tail_next = tail + 1'b1;
  assign written = 2'(in0_valid) + 2'(in1_valid);

  // STORAGE
  always_ff @(posedge clk) begin
    if (in0_valid) begin
      entries[tail] <= in0;
    end
    if (in1_valid) begin
      entries[in0_valid?tail_next : tail] <= in1;
    end
  end

  // POINTERS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head  <= '0;
      tail  <= '0;
      count <= '0;
    end else begin
      tail  <= tail + PTR_W'(written);
      head  <= head + PTR_W'(out_valid);
      count <= count + COUNT_W'(written) - COUNT_W'(out_valid);
    end
  end

`ifndef SYNTHESIS
  // ASSERTIONS
  // disable iff samples rst_n on the clock, which Verilator reports as a
  // synchronous use of the asynchronous reset
  /* verilator lint_off SYNCASYNCNET */
  initial begin
    assert (DEPTH == (1 << PTR_W))
    else $error("queue depth must be a power of two");
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      (32'(count) + 32'(written)) <= (DEPTH + 32'(out_valid)))
  else $error("traversal output queue overflow");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
