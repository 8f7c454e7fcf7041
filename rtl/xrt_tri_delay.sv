// Shift register that aligns a value with a parallel datapath.
module xrt_tri_delay #(
    parameter int  DEPTH  = 1,
    parameter type data_t = logic
) (
    input  logic  clk,
    input  data_t in_data,
    output data_t out_data
);

  if (DEPTH < 0) begin : g_bad_depth
    $error("xrt_tri_delay: negative depth %0d", DEPTH);
  end else if (DEPTH == 0) begin : g_wire
    logic unused_clk;
    assign unused_clk = clk;
    assign out_data   = in_data;
  end else begin : g_shift
    data_t stage[DEPTH];

    always_ff @(posedge clk) begin
      stage[0] <= in_data;
      for (int i = 1; i < DEPTH; i++) begin
        stage[i] <= stage[i-1];
      end
    end

    assign out_data = stage[DEPTH-1];
  end

endmodule
