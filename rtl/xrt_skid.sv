// Two-entry skid buffer with every output driven from a flop.
module xrt_skid #(
    parameter type T = logic
) (
    input  logic clk,
    input  logic rst_n,
    input  logic in_valid,
    output logic in_ready,
    input  T     in_data,
    output logic out_valid,
    input  logic out_ready,
    output T     out_data
);

  logic skid_valid;
  T skid_data;
  logic push;
  logic move;  // the output register takes a new entry
  logic skid_valid_next;

  assign push = in_valid && in_ready;
  assign move = out_ready || !out_valid;

  always_comb begin
    skid_valid_next = skid_valid;
    if (move) begin
      skid_valid_next = 1'b0;
    end else if (push) begin
      skid_valid_next = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid  <= 1'b0;
      skid_valid <= 1'b0;
      in_ready   <= 1'b0;
    end else begin
      if (move) begin
        out_valid <= skid_valid || push;
      end
      skid_valid <= skid_valid_next;
      in_ready   <= !skid_valid_next;
    end
  end

  always_ff @(posedge clk) begin
    if (move) begin
      out_data <= skid_valid ? skid_data : in_data;
    end else if (push) begin
      skid_data <= in_data;
    end
  end

`ifndef SYNTHESIS
  // ASSERTIONS
  // disable iff samples rst_n on the clock, which Verilator reports as a
  // synchronous use of the asynchronous reset
  /* verilator lint_off SYNCASYNCNET */
  assert property (@(posedge clk) disable iff (!rst_n) skid_valid |-> out_valid);
  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) |-> in_ready == !skid_valid);
  assert property (@(posedge clk) disable iff (!rst_n)
                   out_valid && !out_ready |=> out_valid && $stable(
      out_data
  ));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
