// Lower and upper planes of the eight box lanes in XF, from a node of either format.
module xrt_box_dequant
  import xrt_pkg::*;
  import xrt_fp_pkg::*;
  import xrt_box_pkg::*;
(
    input  logic                                            clk,
    input  logic                                            in_wide,
    input  line_data_t                                      in_node,
    output xf_t        [BOX_LANES-1:0][AXES-1:0][SIDES-1:0] plane
);

  localparam int FP32_LANES = 4;
  localparam int EXP_W = 8;

  // INPUT STAGE
  // Every plane goes through an adder. An FP32 plane enters as the origin
  // with q = 0, which the adder returns exactly, so both formats take the
  // same path and latency and no bypass registers are needed.
  // References, the valid mask and the reserved bytes are read by xrt_box.
  /* verilator lint_off UNUSEDSIGNAL */
  node_t fp32_node;
  wide_node_t wide_node;
  /* verilator lint_on UNUSEDSIGNAL */
  xf_t [FP32_LANES-1:0][AXES-1:0] fp32_lo;
  xf_t [FP32_LANES-1:0][AXES-1:0] fp32_hi;
  qbyte_t [BOX_LANES-1:0][AXES-1:0] q_lo;
  qbyte_t [BOX_LANES-1:0][AXES-1:0] q_hi;
  xf_t [AXES-1:0] grid_origin;

  assign fp32_node = node_t'(in_node);
  assign wide_node = wide_node_t'(in_node);

  always_comb begin
    for (int c = 0; c < FP32_LANES; c++) begin
      fp32_lo[c][0] = fp_to_xf(fp32_node.lo_x[c]);
      fp32_lo[c][1] = fp_to_xf(fp32_node.lo_y[c]);
      fp32_lo[c][2] = fp_to_xf(fp32_node.lo_z[c]);
      fp32_hi[c][0] = fp_to_xf(fp32_node.hi_x[c]);
      fp32_hi[c][1] = fp_to_xf(fp32_node.hi_y[c]);
      fp32_hi[c][2] = fp_to_xf(fp32_node.hi_z[c]);
    end
    for (int c = 0; c < BOX_LANES; c++) begin
      q_lo[c][0] = wide_node.qlo_x[c];
      q_lo[c][1] = wide_node.qlo_y[c];
      q_lo[c][2] = wide_node.qlo_z[c];
      q_hi[c][0] = wide_node.qhi_x[c];
      q_hi[c][1] = wide_node.qhi_y[c];
      q_hi[c][2] = wide_node.qhi_z[c];
    end
    for (int a = 0; a < AXES; a++) begin
      grid_origin[a] = fp_to_xf(wide_node.origin[a]);
    end
  end

  // A lo plane rounds down and a hi plane up, so the box only grows. The
  // lanes pick entry and exit by the signs of their reciprocals.
  xf_t [BOX_LANES-1:0][AXES-1:0][SIDES-1:0] prep_origin;
  qbyte_t [BOX_LANES-1:0][AXES-1:0][SIDES-1:0] prep_q;
  logic [AXES-1:0][EXP_W-1:0] prep_exponent;  // two's complement

  always_ff @(posedge clk) begin
    for (int a = 0; a < AXES; a++) begin
      prep_exponent[a] <= in_wide ? wide_node.exponent[a] : '0;
      for (int c = 0; c < BOX_LANES; c++) begin
        if (in_wide) begin
          prep_origin[c][a][LOWER] <= grid_origin[a];
          prep_origin[c][a][UPPER] <= grid_origin[a];
          prep_q[c][a][LOWER] <= q_lo[c][a];
          prep_q[c][a][UPPER] <= q_hi[c][a];
        end else if (c < FP32_LANES) begin
          prep_origin[c][a][LOWER] <= fp32_lo[c][a];
          prep_origin[c][a][UPPER] <= fp32_hi[c][a];
          prep_q[c][a] <= '0;
        end else begin
          prep_origin[c][a] <= '0;
          prep_q[c][a] <= '0;
        end
      end
    end
  end

  // PLANE ADDERS
  for (genvar c = 0; c < BOX_LANES; c++) begin : g_lane
    for (genvar a = 0; a < AXES; a++) begin : g_axis
      for (genvar s = 0; s < SIDES; s++) begin : g_side
        xrt_box_plane u_plane (
            .clk     (clk),
            .origin  (prep_origin[c][a][s]),
            .exponent(prep_exponent[a]),
            .q       (prep_q[c][a][s]),
            .round_up(s == UPPER),
            .y       (plane[c][a][s])
        );
      end
    end
  end

`ifndef SYNTHESIS
  // ASSERTIONS
  // Lanes 4 to 7 of an FP32 node get zero planes, which their lane mask
  // keeps from being entered.
  assert property (@(posedge clk) !in_wide |-> ##(1+PLANE_LAT) plane[BOX_LANES-1:FP32_LANES] == '0);
`endif

endmodule
