// Two-level ray traversal unit: shader streams, AXI4 node and stack port, APB4 registers.
module xrt_top
  import xrt_pkg::*;
#(
    parameter xrt_cfg_t CFG = XRT_CFG_DEFAULT,
    parameter type ray_req_t = xrt_pkg::ray_req_t,
    parameter type resume_t = xrt_pkg::resume_t,
    parameter type resp_t = xrt_pkg::resp_t,
    parameter type axi_req_t = xrt_pkg::axi_req_t,
    parameter type axi_rsp_t = xrt_pkg::axi_rsp_t,
    parameter type apb_req_t = xrt_pkg::apb_req_t,
    parameter type apb_rsp_t = xrt_pkg::apb_rsp_t
) (
    input  logic     clk,
    input  logic     rst_n,
    // ray requests
    input  logic     ray_valid,
    output logic     ray_ready,
    input  ray_req_t ray,
    // resume commands
    input  logic     resume_valid,
    output logic     resume_ready,
    input  resume_t  resume,
    // responses
    output logic     resp_valid,
    input  logic     resp_ready,
    output resp_t    resp,
    // AXI4 master
    output axi_req_t axi_req,
    input  axi_rsp_t axi_rsp,
    // APB4 slave
    input  apb_req_t apb_req,
    output apb_rsp_t apb_rsp,
    output logic     irq
);

  // REGISTERS

  localparam int BIN_CLAIM_W = bin_claim_w(CFG.bin_depth);

  regs_t regs;
  bin_regs_t bin_regs;
  logic invalidate;
  logic idle;
  logic [SLOT_W:0] slots_in_use;
  logic [BIN_CLAIM_W-1:0] bin_claimed;
  logic axi_outstanding;
  logic fetch_busy;
  perf_t perf;

  // INTAKE

  logic world_wr_valid;
  world_wr_t world_wr;
  logic new_valid;
  logic new_ready;
  new_ray_t new_ray;
  logic retire_valid;
  logic retire_ready;
  retire_t retire;
  logic free_valid;
  slot_t free_slot;

  xrt_intake #(
      .CFG(CFG),
      .ray_req_t(ray_req_t)
  ) u_intake (
      .clk             (clk),
      .rst_n           (rst_n),
      .ray_valid       (ray_valid),
      .ray_ready       (ray_ready),
      .ray             (ray),
      .enable          (regs.enable),
      .bin_regs        (bin_regs),
      .world_wr_valid  (world_wr_valid),
      .world_wr        (world_wr),
      .new_valid       (new_valid),
      .new_ready       (new_ready),
      .new_ray         (new_ray),
      .retire_valid    (retire_valid),
      .retire_ready    (retire_ready),
      .retire          (retire),
      .free_valid      (free_valid),
      .free_slot       (free_slot),
      .slots_in_use    (slots_in_use),
      .bin_claimed     (bin_claimed),
      .perf_accepted   (perf.ray_accepted),
      .perf_bin_written(perf.bin_written),
      .perf_bin_turn   (perf.bin_turn)
  );

  // SCHEDULER

  logic sched_push_valid;
  sched_push_t sched_push;
  logic sched_new_ray_valid;
  logic pick_valid;
  logic pick_ready;
  fetch_req_t pick;

  xrt_sched #(
      .CFG(CFG)
  ) u_sched (
      .clk          (clk),
      .rst_n        (rst_n),
      .push_valid   (sched_push_valid),
      .push         (sched_push),
      .new_ray_valid(sched_new_ray_valid),
      .free_valid   (free_valid),
      .free_slot    (free_slot),
      .pick_valid   (pick_valid),
      .pick_ready   (pick_ready),
      .pick         (pick)
  );

  // NODE FETCH AND CACHE

  logic ray_rd_valid;
  slot_t ray_rd_slot;
  mode_e ray_rd_mode;
  pipe_ray_t ray_rd_data;
  ray_time_t ray_rd_time;
  logic box_in_valid;
  box_in_t box_in;
  logic box_credit;
  logic tri_in_valid;
  tri_in_t tri_in;
  logic tri_credit;
  logic xform_in_valid;
  xform_in_t xform_in;
  logic xform_credit;
  logic ferr_valid;
  logic ferr_ready;
  fetch_err_t ferr;
  logic node_ar_valid;
  logic node_ar_ready;
  logic [MSHR_W-1:0] node_ar_id;
  line_t node_ar_line;
  logic node_ar_record;
  logic node_ar_half;
  logic node_r_valid;
  logic [MSHR_W-1:0] node_r_id;
  beat_data_t node_r_data;
  logic node_r_error;
  logic node_r_last;

  xrt_fetch #(
      .CFG(CFG)
  ) u_fetch (
      .clk           (clk),
      .rst_n         (rst_n),
      .window_lines  (regs.window_lines),
      .invalidate    (invalidate),
      .pick_valid    (pick_valid),
      .pick_ready    (pick_ready),
      .pick          (pick),
      .ray_rd_valid  (ray_rd_valid),
      .ray_rd_slot   (ray_rd_slot),
      .ray_rd_mode   (ray_rd_mode),
      .ray_rd_data   (ray_rd_data),
      .ray_rd_time   (ray_rd_time),
      .box_valid     (box_in_valid),
      .box_in        (box_in),
      .box_credit    (box_credit),
      .tri_valid     (tri_in_valid),
      .tri_in        (tri_in),
      .tri_credit    (tri_credit),
      .xform_valid   (xform_in_valid),
      .xform_in      (xform_in),
      .xform_credit  (xform_credit),
      .err_valid     (ferr_valid),
      .err_ready     (ferr_ready),
      .err           (ferr),
      .ar_valid      (node_ar_valid),
      .ar_ready      (node_ar_ready),
      .ar_id         (node_ar_id),
      .ar_line       (node_ar_line),
      .ar_record     (node_ar_record),
      .ar_half       (node_ar_half),
      .r_valid       (node_r_valid),
      .r_id          (node_r_id),
      .r_data        (node_r_data),
      .r_error       (node_r_error),
      .r_last        (node_r_last),
      .busy          (fetch_busy),
      .perf_hit      (perf.cache_hit),
      .perf_miss     (perf.cache_miss)
  );

  assign perf.visit_box   = box_in_valid;
  assign perf.visit_tri   = tri_in_valid;
  assign perf.visit_xform = xform_in_valid;

  // MEMORY PORT

  logic fill_ar_valid;
  logic fill_ar_ready;
  slot_t fill_ar_slot;
  logic [BLOCK_W-1:0] fill_ar_block;
  logic fill_r_valid;
  beat_data_t fill_r_data;
  logic fill_r_error;
  logic spill_valid;
  logic spill_ready;
  slot_t spill_slot;
  logic [BLOCK_W-1:0] spill_block;
  beat_data_t spill_data;
  logic spill_b_valid;
  logic spill_b_error;

  xrt_mem_port #(
      .CFG(CFG),
      .axi_req_t(axi_req_t),
      .axi_rsp_t(axi_rsp_t)
  ) u_mem_port (
      .clk            (clk),
      .rst_n          (rst_n),
      .window_base    (regs.window_base),
      .window_lines   (regs.window_lines),
      .spill_base     (regs.spill_base),
      .node_ar_valid  (node_ar_valid),
      .node_ar_ready  (node_ar_ready),
      .node_ar_id     (node_ar_id),
      .node_ar_line   (node_ar_line),
      .node_ar_record (node_ar_record),
      .node_ar_half   (node_ar_half),
      .node_r_valid   (node_r_valid),
      .node_r_id      (node_r_id),
      .node_r_data    (node_r_data),
      .node_r_error   (node_r_error),
      .node_r_last    (node_r_last),
      .fill_ar_valid  (fill_ar_valid),
      .fill_ar_ready  (fill_ar_ready),
      .fill_ar_slot   (fill_ar_slot),
      .fill_ar_block  (fill_ar_block),
      .fill_r_valid   (fill_r_valid),
      .fill_r_data    (fill_r_data),
      .fill_r_error   (fill_r_error),
      .spill_valid    (spill_valid),
      .spill_ready    (spill_ready),
      .spill_slot     (spill_slot),
      .spill_block    (spill_block),
      .spill_data     (spill_data),
      .spill_b_valid  (spill_b_valid),
      .spill_b_error  (spill_b_error),
      .outstanding    (axi_outstanding),
      .axi_req        (axi_req),
      .axi_rsp        (axi_rsp)
  );

  // PIPES

  logic box_out_valid;
  box_out_t box_out;
  logic tri_out_valid;
  tri_out_t tri_out;
  logic xform_out_valid;
  xform_out_t xform_out;
  logic obj_wr_valid;
  ray_wr_t obj_wr;

  xrt_box #(
      .CFG(CFG)
  ) u_box (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (box_in_valid),
      .in_data  (box_in),
      .out_valid(box_out_valid),
      .out_data (box_out)
  );

  xrt_tri #(
      .CFG(CFG)
  ) u_tri (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (tri_in_valid),
      .in_data  (tri_in),
      .out_valid(tri_out_valid),
      .out_data (tri_out)
  );

  xrt_xform #(
      .CFG(CFG)
  ) u_xform (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (xform_in_valid),
      .in_data     (xform_in),
      .out_valid   (xform_out_valid),
      .out_data    (xform_out),
      .obj_wr_valid(obj_wr_valid),
      .obj_wr      (obj_wr)
  );

  // TRAVERSAL CONTROL AND STACK

  logic stack_op_valid;
  stack_op_t stack_op;
  logic stack_rsp_valid;
  stack_rsp_t stack_rsp;
  logic hit_wr_valid;
  slot_t hit_wr_slot;
  hit_rec_t hit_wr;
  logic done_valid;
  done_t done;
  logic cmd_valid;
  logic cmd_ready;
  resume_cmd_t cmd;
  logic [2:0] err_valid;
  err_event_t [2:0] err;
  logic [CFG.num_slots-1:0] slot_axi_busy;
  logic wake_valid;
  logic wake_ready;
  stack_wake_t wake;
  logic stack_hold;
  stack_fault_e [CFG.num_slots-1:0] slot_fault;
  logic stack_end_valid;
  stack_end_t stack_end;

  xrt_trav #(
      .CFG(CFG)
  ) u_trav (
      .clk            (clk),
      .rst_n          (rst_n),
      .visit_limit    (regs.visit_limit),
      .new_valid      (new_valid),
      .new_ready      (new_ready),
      .new_ray        (new_ray),
      .box_valid      (box_out_valid),
      .box_out        (box_out),
      .box_credit     (box_credit),
      .tri_valid      (tri_out_valid),
      .tri_out        (tri_out),
      .tri_credit     (tri_credit),
      .xform_valid    (xform_out_valid),
      .xform_out      (xform_out),
      .xform_credit   (xform_credit),
      .ferr_valid     (ferr_valid),
      .ferr_ready     (ferr_ready),
      .ferr           (ferr),
      .cmd_valid      (cmd_valid),
      .cmd_ready      (cmd_ready),
      .cmd            (cmd),
      .push_valid     (sched_push_valid),
      .push           (sched_push),
      .new_ray_valid  (sched_new_ray_valid),
      .stack_op_valid (stack_op_valid),
      .stack_op       (stack_op),
      .stack_rsp_valid(stack_rsp_valid),
      .stack_rsp      (stack_rsp),
      .wake_valid     (wake_valid),
      .wake_ready     (wake_ready),
      .wake           (wake),
      .stack_hold     (stack_hold),
      .slot_fault     (slot_fault),
      .stack_end_valid(stack_end_valid),
      .stack_end      (stack_end),
      .hit_wr_valid   (hit_wr_valid),
      .hit_wr_slot    (hit_wr_slot),
      .hit_wr         (hit_wr),
      .done_valid     (done_valid),
      .done           (done),
      .err_valid      (err_valid[1]),
      .err            (err[1])
  );

  xrt_stack #(
      .CFG(CFG)
  ) u_stack (
      .clk          (clk),
      .rst_n        (rst_n),
      .window_base  (regs.window_base),
      .window_lines (regs.window_lines),
      .spill_base   (regs.spill_base),
      .op_valid     (stack_op_valid),
      .op           (stack_op),
      .rsp_valid    (stack_rsp_valid),
      .rsp          (stack_rsp),
      .wake_valid   (wake_valid),
      .wake_ready   (wake_ready),
      .wake         (wake),
      .end_valid    (stack_end_valid),
      .end_info     (stack_end),
      .hold         (stack_hold),
      .slot_fault   (slot_fault),
      .slot_axi_busy(slot_axi_busy),
      .fill_ar_valid(fill_ar_valid),
      .fill_ar_ready(fill_ar_ready),
      .fill_ar_slot (fill_ar_slot),
      .fill_ar_block(fill_ar_block),
      .fill_r_valid (fill_r_valid),
      .fill_r_data  (fill_r_data),
      .fill_r_error (fill_r_error),
      .spill_valid  (spill_valid),
      .spill_ready  (spill_ready),
      .spill_slot   (spill_slot),
      .spill_block  (spill_block),
      .spill_data   (spill_data),
      .spill_b_valid(spill_b_valid),
      .spill_b_error(spill_b_error),
      .err_valid    (err_valid[2]),
      .err          (err[2])
  );

  // RAY STATE STORE

  logic hit_rd_valid;
  slot_t hit_rd_slot;
  hit_rec_t hit_rd_data;

  xrt_raystore #(
      .CFG(CFG)
  ) u_raystore (
      .clk           (clk),
      .rst_n         (rst_n),
      .world_wr_valid(world_wr_valid),
      .world_wr      (world_wr),
      .obj_wr_valid  (obj_wr_valid),
      .obj_wr        (obj_wr),
      .hit_wr_valid  (hit_wr_valid),
      .hit_wr_slot   (hit_wr_slot),
      .hit_wr        (hit_wr),
      .rd_valid      (ray_rd_valid),
      .rd_slot       (ray_rd_slot),
      .rd_mode       (ray_rd_mode),
      .rd_data       (ray_rd_data),
      .rd_time       (ray_rd_time),
      .hit_rd_valid  (hit_rd_valid),
      .hit_rd_slot   (hit_rd_slot),
      .hit_rd_data   (hit_rd_data)
  );

  // SHADER RETURN AND RESUME

  xrt_return #(
      .CFG(CFG),
      .resume_t(resume_t),
      .resp_t(resp_t)
  ) u_return (
      .clk          (clk),
      .rst_n        (rst_n),
      .retire_valid (retire_valid),
      .retire_ready (retire_ready),
      .retire       (retire),
      .done_valid   (done_valid),
      .done         (done),
      .hit_rd_valid (hit_rd_valid),
      .hit_rd_slot  (hit_rd_slot),
      .hit_rd_data  (hit_rd_data),
      .slot_axi_busy(slot_axi_busy),
      .resp_valid   (resp_valid),
      .resp_ready   (resp_ready),
      .resp         (resp),
      .resume_valid (resume_valid),
      .resume_ready (resume_ready),
      .resume       (resume),
      .cmd_valid    (cmd_valid),
      .cmd_ready    (cmd_ready),
      .cmd          (cmd),
      .free_valid   (free_valid),
      .free_slot    (free_slot),
      .err_valid    (err_valid[0]),
      .err          (err[0]),
      .perf_retired (perf.ray_retired)
  );

  // CONTROL AND ERRORS

  // The control block also requires an empty bin buffer (bin_claimed zero).
  assign idle = (slots_in_use == '0) && !axi_outstanding && !fetch_busy;

  xrt_ctrl #(
      .CFG(CFG),
      .apb_req_t(apb_req_t),
      .apb_rsp_t(apb_rsp_t)
  ) u_ctrl (
      .clk         (clk),
      .rst_n       (rst_n),
      .apb_req     (apb_req),
      .apb_rsp     (apb_rsp),
      .regs        (regs),
      .bin_regs    (bin_regs),
      .invalidate  (invalidate),
      .idle        (idle),
      .ray_accept  (ray_valid && ray_ready),
      .slots_in_use(slots_in_use),
      .bin_claimed (bin_claimed),
      .err_valid   (err_valid),
      .err         (err),
      .perf        (perf),
      .irq         (irq)
  );

`ifndef SYNTHESIS
  // ASSERTIONS
  // The port checks below stand beside those of the units that drive each
  // port. They run without the reset in their disable condition where reset
  // behaviour is the subject.
  /* verilator lint_off SYNCASYNCNET */
  quiet_in_reset :
  assert property (@(posedge clk) !rst_n |-> !ray_ready && !resume_ready && !resp_valid
      && !axi_req.ar_valid && !axi_req.aw_valid && !axi_req.w_valid && !axi_req.r_ready
      && !axi_req.b_ready && !apb_rsp.pready && !irq)
  else $error("a valid or ready output is high in reset");

  control_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {ray_ready, resume_ready, resp_valid, axi_req.ar_valid, axi_req.aw_valid, axi_req.w_valid,
       axi_req.r_ready, axi_req.b_ready, apb_rsp.pready, apb_rsp.pslverr, irq}
  ))
  else $error("a control output is unknown");

  resp_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      resp_valid && !resp_ready |=> resp_valid && $stable(resp))
  else $error("response changed before it was accepted");

  ray_held :
  assume property (@(posedge clk) disable iff (!rst_n)
      ray_valid && !ray_ready |=> ray_valid && $stable(ray))
  else $error("ray request changed before it was accepted");

  resume_held :
  assume property (@(posedge clk) disable iff (!rst_n)
      resume_valid && !resume_ready |=> resume_valid && $stable(resume))
  else $error("resume command changed before it was accepted");
  // The transform sends its result ahead of the object record write, and
  // the pipeline from the result to the next fetch read is longer than that
  // gap. A BLAS read of a slot whose record is still due would see the old one.
  logic [CFG.num_slots-1:0] object_due;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      object_due <= '0;
    end else begin
      if (xform_out_valid && xform_out.result == XF_ENTER) begin
        object_due[xform_out.slot] <= 1'b1;
      end
      if (obj_wr_valid) begin
        object_due[obj_wr.slot] <= 1'b0;
      end
    end
  end

  object_before_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      ray_rd_valid && ray_rd_mode == MODE_BLAS |-> !object_due[ray_rd_slot])
  else $error("object record of slot %0d read before its write", ray_rd_slot);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
