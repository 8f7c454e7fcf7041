// Flop FIFO with valid/ready on both sides.
module xrt_fifo #(
    parameter type T = logic,
    parameter int DEPTH = 4,
    localparam int COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               in_valid,
    output logic               in_ready,
    input  T                   in_data,
    output logic               out_valid,
    input  logic               out_ready,
    output T                   out_data,
    output logic [COUNT_W-1:0] count
);

  localparam int POINTER_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  T storage[DEPTH];
  logic [POINTER_W-1:0] write_pointer;
  logic [POINTER_W-1:0] read_pointer;
  logic push;
  logic pop;
  logic [COUNT_W-1:0] count_next;

  function automatic logic [POINTER_W-1:0] advance(logic [POINTER_W-1:0] pointer);
    return (32'(pointer) == DEPTH - 1) ? '0 : pointer + POINTER_W'(1);
  endfunction

  assign push = in_valid && in_ready;
  assign pop = out_valid && out_ready;
  assign count_next = count + COUNT_W'(push) - COUNT_W'(pop);

  // READ MUX
  // Where DEPTH is not a power of two, the read selects among exactly DEPTH
  // entries and pointer values past the end read the last one. The pointers
  // never take those values, but an index past the end would leave the read
  // undefined for synthesis and the equivalence check.
  if (DEPTH == (1 << POINTER_W)) begin : g_indexed
    assign out_data = storage[read_pointer];
  end else begin : g_selected
    always_comb begin
      out_data = storage[DEPTH-1];
      for (int i = 0; i < DEPTH - 1; i++) begin
        if (read_pointer == POINTER_W'(i)) begin
          out_data = storage[i];
        end
      end
    end
  end

  // in_ready is a flop, low in reset and high from the first edge after it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count <= '0;
      write_pointer <= '0;
      read_pointer <= '0;
      in_ready <= 1'b0;
      out_valid <= 1'b0;
    end else begin
      count <= count_next;
      in_ready <= count_next != COUNT_W'(DEPTH);
      out_valid <= count_next != '0;
      if (push) begin
        write_pointer <= advance(write_pointer);
      end
      if (pop) begin
        read_pointer <= advance(read_pointer);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (push) begin
      storage[write_pointer] <= in_data;
    end
  end

`ifndef SYNTHESIS
  // ASSERTIONS
  // disable iff samples rst_n on the clock, which Verilator reports as a
  // synchronous use of the asynchronous reset
  /* verilator lint_off SYNCASYNCNET */
  assert property (@(posedge clk) disable iff (!rst_n) 32'(count) <= DEPTH);
  assert property (@(posedge clk) disable iff (!rst_n)
                   32'(read_pointer) < DEPTH && 32'(write_pointer) < DEPTH);
  assert property (@(posedge clk) disable iff (!rst_n) out_valid == (count != '0));
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> in_ready == (count != COUNT_W'(DEPTH)));
  assert property (@(posedge clk) disable iff (!rst_n)
                   out_valid && !out_ready |=> out_valid && $stable(
      out_data
  ));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
