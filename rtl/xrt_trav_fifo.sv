// Pipe result FIFO of traversal control, in flops when small and in RAM otherwise.
module xrt_trav_fifo #(
    parameter type T = logic,
    parameter int DEPTH = 32,
    parameter bit FORCE_RAM = 1'b0
) (
    input  logic clk,
    input  logic rst_n,
    input  logic in_valid,
    input  T     in_data,
    output logic out_valid,
    input  logic out_ready,
    output T     out_data
);

  localparam int FLOP_LIMIT = 4096;
  localparam bit USE_RAM = FORCE_RAM || (($bits(T) * DEPTH) >= FLOP_LIMIT);
  localparam int COUNT_W = $clog2(DEPTH + 1);

  // Credits keep the FIFO from overflowing, so in_ready only feeds the check.
  logic in_ready;

  // The fill level is not needed, because credits bound it.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [COUNT_W-1:0] count;
  /* verilator lint_on UNUSEDSIGNAL */

  if (USE_RAM) begin : g_ram
    xrt_fifo_ram #(
        .T    (T),
        .DEPTH(DEPTH)
    ) u_fifo (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (in_valid),
        .in_ready (in_ready),
        .in_data  (in_data),
        .out_valid(out_valid),
        .out_ready(out_ready),
        .out_data (out_data),
        .count    (count)
    );
  end else begin : g_flops
    xrt_fifo #(
        .T    (T),
        .DEPTH(DEPTH)
    ) u_fifo (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (in_valid),
        .in_ready (in_ready),
        .in_data  (in_data),
        .out_valid(out_valid),
        .out_ready(out_ready),
        .out_data (out_data),
        .count    (count)
    );
  end

`ifndef SYNTHESIS
  // ASSERTIONS
  // disable iff samples rst_n on the clock, which Verilator reports as a
  // synchronous use of the asynchronous reset
  /* verilator lint_off SYNCASYNCNET */
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> in_ready)
  else $error("pipe result FIFO overflow: a result arrived without a credit");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
