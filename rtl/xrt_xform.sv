// Instance transform: mask test, matrix interpolation and check, object ray and its constants.
module xrt_xform
  import xrt_pkg::*;
  import xrt_fp_pkg::*;
#(
    parameter xrt_cfg_t CFG = XRT_CFG_DEFAULT
) (
    input  logic       clk,
    input  logic       rst_n,
    input  logic       in_valid,
    input  xform_in_t  in_data,
    output logic       out_valid,
    output xform_out_t out_data,
    output logic       obj_wr_valid,
    output ray_wr_t    obj_wr
);

  // Interpolation, object direction, reciprocal, shear multiply, record register
  localparam int INTERP_ADD_STAGES = 2;
  localparam int INTERP_LAT = FP_MUL_LAT + INTERP_ADD_STAGES;
  localparam int DIR_LAT = INTERP_LAT + FP_MUL_LAT + 2 * FP_ADD_LAT;
  localparam int ORIGIN_LAT = INTERP_LAT + FP_MUL_LAT + 3 * FP_ADD_LAT;
  localparam int CHECK_LAT = INTERP_LAT + 2 * FP_MUL_LAT + 3 * FP_ADD_LAT + 1;
  localparam int XFORM_LAT = DIR_LAT + FP_RCP_LAT + XF_MUL_LAT + 1;
  localparam int LAST = XFORM_LAT - 1;  // cycle of the output stage logic
  localparam int RECORD_GAP = 2;  // cycles from a result to its object record write
  localparam int RESULT_AT = XFORM_LAT - RECORD_GAP;  // cycle of the result logic
  localparam int RESULT_LAT = RESULT_AT + 1;  // in_valid to out_valid

  localparam int SIDE_DELAY = RESULT_AT;
  localparam int RAY_SIDE_DELAY = LAST;
  localparam int CHECK_DELAY = LAST - CHECK_LAT;
  localparam int ORIGIN_DELAY = LAST - ORIGIN_LAT;
  localparam int DIR_DELAY = LAST - DIR_LAT;
  localparam int AXES_DELAY = LAST - DIR_LAT;
  localparam int RCP_DELAY = LAST - DIR_LAT - FP_RCP_LAT;
  localparam int SHEAR_Z_DELAY = XF_MUL_LAT;

  // Fields for the result, then those that only the object record needs
  typedef struct packed {
    slot_t slot;
    logic [INST_W-1:0] inst_id;
    child_ref_t blas_root;
    logic [USER_W-1:0] user_id;
    logic [7:0] inst_flags;
    logic masked;
  } side_t;

  typedef struct packed {
    fp32_t tmin;
    ray_flags_t flags;
    logic [7:0] mask;
  } ray_side_t;

  typedef struct packed {
    slot_t slot;
    logic [7:0] inst_flags;
  } record_side_t;

  typedef struct packed {
    logic [1:0] kx;
    logic [1:0] ky;
    logic [1:0] kz;
  } axes_t;

  // Axis of the largest magnitude, lowest index on ties
  function automatic logic [1:0] major_axis(fp32_t [2:0] dir);
    logic [30:0] x, y, z;
    x = dir[0][30:0];
    y = dir[1][30:0];
    z = dir[2][30:0];
    if (x >= y) begin
      return (x >= z) ? 2'd0 : 2'd2;
    end
    return (y >= z) ? 2'd1 : 2'd2;
  endfunction

  // Component of a three-element vector, axis 3 never occurs
  function automatic fp32_t fp_component(fp32_t [2:0] vector, logic [1:0] axis);
    case (axis)
      2'd0: return vector[0];
      2'd1: return vector[1];
      default: return vector[2];
    endcase
  endfunction

  function automatic xf_t xf_component(xf_t [2:0] vector, logic [1:0] axis);
    case (axis)
      2'd0: return vector[0];
      2'd1: return vector[1];
      default: return vector[2];
    endcase
  endfunction

  function automatic logic [1:0] next_axis(logic [1:0] axis);
    return (axis == 2'd2) ? 2'd0 : axis + 2'd1;
  endfunction

  function automatic logic fp_bad(fp32_t value);
    return fp_is_nan(value) || fp_is_inf(value);
  endfunction

  // INPUT REGISTER
  // The record and ray come from the fetch unit's hand-off register and are
  // registered again, so that no path runs from another unit into the first
  // multiply stage, whose operands fan out to several multipliers.
  logic in_valid_q;
  xform_in_t in_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_valid_q <= 1'b0;
    end else begin
      in_valid_q <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    in_q <= in_data;
  end

  // VALID PIPE
  logic [RESULT_AT-1:0] valid_pipe;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_pipe <= '0;
    end else begin
      valid_pipe <= {valid_pipe[RESULT_AT-2:0], in_valid_q};
    end
  end

  // SIDE FIELDS
  side_t in_side;
  side_t [SIDE_DELAY-1:0] side_pipe;
  ray_side_t in_ray_side;
  ray_side_t [RAY_SIDE_DELAY-1:0] ray_side_pipe;

  always_comb begin
    in_side.slot = in_q.slot;
    in_side.inst_id = in_q.inst_id;
    in_side.blas_root = in_q.inst.blas_root;
    in_side.user_id = in_q.inst.user_id;
    in_side.inst_flags = in_q.inst.flags;
    in_side.masked = (in_q.inst.mask & in_q.mask) == '0;
    in_ray_side.tmin = in_q.tmin;
    in_ray_side.flags = in_q.flags;
    in_ray_side.mask = in_q.mask;
  end

  always_ff @(posedge clk) begin
    side_pipe <= {side_pipe[SIDE_DELAY-2:0], in_side};
    ray_side_pipe <= {ray_side_pipe[RAY_SIDE_DELAY-2:0], in_ray_side};
  end

  // INTERPOLATION
  // The world ray waits beside the interpolation for the apply.
  fp32_t [11:0] matrix;
  fp32_t [INTERP_LAT-1:0][2:0] ray_origin_pipe;
  fp32_t [INTERP_LAT-1:0][2:0] ray_dir_pipe;

  xrt_xform_interp #(
      .ADD_STAGES(INTERP_ADD_STAGES)
  ) u_interp (
      .clk    (clk),
      .motion (in_q.motion),
      .matrix0(in_q.inst.matrix),
      .matrix1(in_q.matrix1),
      .time_in(in_q.ray_time),
      .matrix (matrix)
  );

  always_ff @(posedge clk) begin
    ray_origin_pipe <= {ray_origin_pipe[INTERP_LAT-2:0], in_q.origin};
    ray_dir_pipe <= {ray_dir_pipe[INTERP_LAT-2:0], in_q.dir};
  end

  // MATRIX CHECK
  logic matrix_ok;
  logic [CHECK_DELAY-1:0] matrix_ok_pipe;

  xrt_xform_check u_check (
      .clk      (clk),
      .matrix   (matrix),
      .matrix_ok(matrix_ok)
  );

  always_ff @(posedge clk) begin
    matrix_ok_pipe <= {matrix_ok_pipe[CHECK_DELAY-2:0], matrix_ok};
  end

  // TRANSFORM
  fp32_t [2:0] object_dir;
  fp32_t [2:0] object_origin;
  fp32_t [DIR_DELAY-1:0][2:0] dir_pipe;
  fp32_t [ORIGIN_DELAY-1:0][2:0] origin_pipe;

  xrt_xform_apply u_apply (
      .clk          (clk),
      .matrix       (matrix),
      .origin       (ray_origin_pipe[INTERP_LAT-1]),
      .dir          (ray_dir_pipe[INTERP_LAT-1]),
      .object_dir   (object_dir),
      .object_origin(object_origin)
  );

  always_ff @(posedge clk) begin
    dir_pipe <= {dir_pipe[DIR_DELAY-2:0], object_dir};
    origin_pipe <= {origin_pipe[ORIGIN_DELAY-2:0], object_origin};
  end

  // AXES AND RECIPROCAL
  axes_t dir_axes;
  xf_t [1:0] shear_operand;
  axes_t [AXES_DELAY-1:0] axes_pipe;
  xf_t [FP_RCP_LAT-1:0][1:0] shear_operand_pipe;
  xf_t [2:0] rcp;
  fp32_t [2:0] unused_rcp_fp32;
  xf_t [RCP_DELAY-1:0][2:0] rcp_pipe;

  always_comb begin
    dir_axes.kz = major_axis(object_dir);
    dir_axes.kx = next_axis(dir_axes.kz);
    dir_axes.ky = next_axis(dir_axes.kx);
    if (fp_component(object_dir, dir_axes.kz) [31]) begin
      {dir_axes.kx, dir_axes.ky} = {dir_axes.ky, dir_axes.kx};
    end
    shear_operand[0] = fp_to_xf(fp_component(object_dir, dir_axes.kx));
    shear_operand[1] = fp_to_xf(fp_component(object_dir, dir_axes.ky));
  end

  always_ff @(posedge clk) begin
    axes_pipe <= {axes_pipe[AXES_DELAY-2:0], dir_axes};
    shear_operand_pipe <= {shear_operand_pipe[FP_RCP_LAT-2:0], shear_operand};
  end

  for (genvar a = 0; a < 3; a++) begin : g_rcp
    xrt_fp_rcp u_rcp (
        .clk(clk),
        .a  (object_dir[a]),
        .y  (unused_rcp_fp32[a]),
        .yx (rcp[a])
    );
  end

  always_ff @(posedge clk) begin
    rcp_pipe <= {rcp_pipe[RCP_DELAY-2:0], rcp};
  end

  // SHEAR
  // The reciprocal of the major axis is picked in front of the multiplier,
  // whose first stage has room for the select.
  xf_t select_rcp;
  xf_t [1:0] shear_xf;
  xf_t [SHEAR_Z_DELAY-1:0] shear_z_pipe;

  assign select_rcp = xf_component(rcp, axes_pipe[FP_RCP_LAT-1].kz);

  always_ff @(posedge clk) begin
    shear_z_pipe <= {shear_z_pipe[SHEAR_Z_DELAY-2:0], select_rcp};
  end

  for (genvar k = 0; k < 2; k++) begin : g_shear
    xrt_xf_mul u_shear (
        .clk(clk),
        .a  (shear_operand_pipe[FP_RCP_LAT-1][k]),
        .b  (select_rcp),
        .y  (shear_xf[k])
    );
  end

  // RESULT
  // The result needs only the mask, the check and the object ray, so it is
  // formed RECORD_GAP - 1 cycles ahead of the object record and leaves the
  // unit without a register. Traversal control registers it in its FIFO.
  // Fetch S2 reads the object record no sooner than five cycles after the
  // result leaves, and the record is written RECORD_GAP cycles after it.
  side_t result_side;
  fp32_t [2:0] result_origin;
  fp32_t [2:0] result_dir;
  logic object_bad;
  xform_result_e result;
  logic [RECORD_GAP-2:0] enter_pipe;

  assign result_side = side_pipe[SIDE_DELAY-1];
  assign result_origin = origin_pipe[ORIGIN_DELAY-RECORD_GAP];
  assign result_dir = dir_pipe[DIR_DELAY-RECORD_GAP];

  always_comb begin
    object_bad = fp_is_zero(result_dir[0]) && fp_is_zero(result_dir[1]) &&
        fp_is_zero(result_dir[2]);
    for (int a = 0; a < 3; a++) begin
      if (fp_bad(result_origin[a]) || fp_bad(result_dir[a])) begin
        object_bad = 1'b1;
      end
    end

    if (result_side.masked) begin
      result = XF_MASKED;
    end else if (!matrix_ok_pipe[CHECK_DELAY-RECORD_GAP] || object_bad) begin
      result = XF_BAD;
    end else begin
      result = XF_ENTER;
    end
  end

  assign out_valid = valid_pipe[RESULT_AT-1];

  always_comb begin
    out_data.slot = result_side.slot;
    out_data.result = result;
    out_data.blas_root = result_side.blas_root;
    out_data.inst_id = result_side.inst_id;
    out_data.user_id = result_side.user_id;
    out_data.inst_flags = result_side.inst_flags;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enter_pipe <= '0;
    end else begin
      enter_pipe[0] <= out_valid && (result == XF_ENTER);
      for (int i = 1; i < RECORD_GAP - 1; i++) begin
        enter_pipe[i] <= enter_pipe[i-1];
      end
    end
  end

  // OBJECT RECORD
  record_side_t [RECORD_GAP-2:0] record_side_pipe;
  record_side_t record_side;
  ray_side_t last_ray_side;
  axes_t last_axes;
  ray_rec_t object_rec;

  always_ff @(posedge clk) begin
    record_side_pipe[0] <= '{slot: result_side.slot, inst_flags: result_side.inst_flags};
    for (int i = 1; i < RECORD_GAP - 1; i++) begin
      record_side_pipe[i] <= record_side_pipe[i-1];
    end
  end

  assign record_side = record_side_pipe[RECORD_GAP-2];
  assign last_ray_side = ray_side_pipe[RAY_SIDE_DELAY-1];
  assign last_axes = axes_pipe[AXES_DELAY-1];

  always_comb begin
    object_rec.origin = origin_pipe[ORIGIN_DELAY-1];
    object_rec.dir = dir_pipe[DIR_DELAY-1];
    object_rec.rcp = rcp_pipe[RCP_DELAY-1];
    object_rec.kx = last_axes.kx;
    object_rec.ky = last_axes.ky;
    object_rec.kz = last_axes.kz;
    object_rec.shear_x = xf_to_fp(shear_xf[0]);
    object_rec.shear_y = xf_to_fp(shear_xf[1]);
    object_rec.shear_z = shear_z_pipe[SHEAR_Z_DELAY-1];
    object_rec.tmin = last_ray_side.tmin;
    object_rec.flags = last_ray_side.flags;
    object_rec.mask = last_ray_side.mask;
    object_rec.inst_flags = record_side.inst_flags;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      obj_wr_valid <= 1'b0;
    end else begin
      obj_wr_valid <= enter_pipe[RECORD_GAP-2];
    end
  end

  always_ff @(posedge clk) begin
    obj_wr.slot <= record_side.slot;
    obj_wr.rec  <= object_rec;
  end

`ifndef SYNTHESIS
  // ASSERTIONS
  // The disable condition reads rst_n as data, which is harmless in checks.
  /* verilator lint_off SYNCASYNCNET */
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> ##RESULT_LAT out_valid);
  assert property (@(posedge clk) disable iff (!rst_n) !in_valid |-> ##RESULT_LAT !out_valid);
  assert property (@(posedge clk) disable iff (!rst_n) obj_wr_valid |-> $past(
      out_valid, RECORD_GAP
  ) && ($past(
      out_data.result, RECORD_GAP
  ) == XF_ENTER) && (obj_wr.slot == $past(
      out_data.slot, RECORD_GAP
  )));
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && (out_data.result == XF_ENTER) |-> ##RECORD_GAP obj_wr_valid);
  assert property (@(posedge clk) disable iff (!rst_n)
      in_valid |-> 32'(in_data.slot) < CFG.num_slots);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
