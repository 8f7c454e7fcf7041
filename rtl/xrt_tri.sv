// Triangle pipeline: two watertight testers a line and in-order hit resolution.
module xrt_tri
  import xrt_pkg::*;
  import xrt_fp_pkg::*;
  import xrt_tri_pkg::*;
#(
    // The pipe has no sizes to configure, and CFG keeps the unit interface uniform.
    /* verilator lint_off UNUSEDPARAM */
    parameter xrt_cfg_t CFG = XRT_CFG_DEFAULT
    /* verilator lint_on UNUSEDPARAM */
) (
    input  logic     clk,
    input  logic     rst_n,
    input  logic     in_valid,
    input  tri_in_t  in_data,
    output logic     out_valid,
    output tri_out_t out_data
);

  ray_rec_t ray;
  assign ray = in_data.ray.rec;

  // FLAGS

  logic [1:0] live;
  logic [1:0] opaque;
  line_side_t line_side;
  line_side_t line_side_late;
  tri_side_t [1:0] tri_side;
  tri_side_t [1:0] tri_side_late;

  // Geometry bit, then the instance force flags with opaque winning, then the
  // ray force flags. The ray never carries both, and opaque wins here too.
  always_comb begin
    for (int i = 0; i < 2; i++) begin
      opaque[i] = in_data.tris[i].geom_flags[GEOM_OPAQUE];
      if (ray.inst_flags[INST_FORCE_OPAQUE]) begin
        opaque[i] = 1'b1;
      end else if (ray.inst_flags[INST_FORCE_NON_OPAQUE]) begin
        opaque[i] = 1'b0;
      end
      if (ray.flags[RF_FORCE_OPAQUE]) begin
        opaque[i] = 1'b1;
      end else if (ray.flags[RF_FORCE_NON_OPAQUE]) begin
        opaque[i] = 1'b0;
      end
      live[i] = in_data.tri_mask[i] &&
          !(opaque[i] ? ray.flags[RF_CULL_OPAQUE] : ray.flags[RF_CULL_NON_OPAQUE]);
      tri_side[i] = '{live: live[i], opaque: opaque[i], prim_id: in_data.tris[i].prim_id};
    end

    line_side = '{
        slot: in_data.slot,
        tmin: ray.tmin,
        t_best: in_data.ray.t_best,
        has_hit: in_data.ray.has_hit,
        terminate: ray.flags[RF_TERMINATE_ON_FIRST_HIT],
        cull_back: ray.flags[RF_CULL_BACK_FACING] && !ray.inst_flags[INST_DISABLE_CULL],
        cull_front: ray.flags[RF_CULL_FRONT_FACING] && !ray.inst_flags[INST_DISABLE_CULL],
        flip: ray.inst_flags[INST_FLIP_FACING]
    };
  end

  xrt_tri_delay #(
      .DEPTH (TESTER_LAT),
      .data_t(line_side_t)
  ) u_line_delay (
      .clk     (clk),
      .in_data (line_side),
      .out_data(line_side_late)
  );

  xrt_tri_delay #(
      .DEPTH (TESTER_LAT),
      .data_t(tri_side_t[1:0])
  ) u_tri_side_delay (
      .clk     (clk),
      .in_data (tri_side),
      .out_data(tri_side_late)
  );

  // TESTERS

  logic [1:0] tester_valid;
  tri_result_t [1:0] result;

  for (genvar i = 0; i < 2; i++) begin : g_tester
    xrt_tri_tester u_tester (
        .clk         (clk),
        .rst_n       (rst_n),
        .in_valid    (in_valid),
        .vertex      ({in_data.tris[i].v2, in_data.tris[i].v1, in_data.tris[i].v0}),
        .origin      (ray.origin),
        .kx          (ray.kx),
        .ky          (ray.ky),
        .kz          (ray.kz),
        .shear_x     (ray.shear_x),
        .shear_y     (ray.shear_y),
        .shear_z     (ray.shear_z),
        .out_valid   (tester_valid[i]),
        .t           (result[i].t),
        .u           (result[i].u),
        .v           (result[i].v),
        .pass        (result[i].pass),
        .det_positive(result[i].det_positive)
    );

    assign result[i].side = tri_side_late[i];
  end

  // COMBINE

  xrt_tri_combine u_combine (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (tester_valid[0]),
      .line     (line_side_late),
      .result   (result),
      .out_valid(out_valid),
      .out_data (out_data)
  );

  // UNUSED FIELDS

  logic unused_fields;
  assign unused_fields = ^{
      ray.dir,
      ray.rcp,
      ray.mask,
      ray.flags[RAY_FLAGS_W-1:RF_CULL_NON_OPAQUE+1],
      ray.inst_flags[7:INST_FLIP_FACING+1],
      in_data.tris[0].reserved,
      in_data.tris[1].reserved,
      in_data.tris[0].geom_flags[31:GEOM_OPAQUE+1],
      in_data.tris[1].geom_flags[31:GEOM_OPAQUE+1]
  };

`ifndef SYNTHESIS
  // ASSERTIONS
  // The disable condition reads rst_n as data, which is harmless in checks.
  /* verilator lint_off SYNCASYNCNET */
  typedef struct packed {
    logic valid;
    slot_t slot;
    logic [1:0] mask;
  } sent_t;

  sent_t sent_late;

  xrt_tri_delay #(
      .DEPTH (TRI_LAT),
      .data_t(sent_t)
  ) u_sent_delay (
      .clk     (clk),
      .in_data ('{valid: in_valid, slot: in_data.slot, mask: in_data.tri_mask}),
      .out_data(sent_late)
  );

  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> ##TRI_LAT out_valid);
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> sent_late.valid);
  assert property (@(posedge clk) disable iff (!rst_n) tester_valid[0] == tester_valid[1]);
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid |-> out_data.slot == sent_late.slot);
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && out_data.terminate |-> out_data.commit && !out_data.cand);
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && out_data.commit && out_data.cand |-> out_data.cand_index);
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && out_data.cand |-> sent_late.mask[out_data.cand_index]);
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && out_data.commit |-> sent_late.mask != '0);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
