// Ray intake: screening, bin buffer, world-ray constants and slot allocation.
module xrt_intake
  import xrt_pkg::*;
  import xrt_fp_pkg::*;
#(
    parameter xrt_cfg_t CFG = XRT_CFG_DEFAULT,
    parameter type ray_req_t = xrt_pkg::ray_req_t,
    localparam int BIN_CLAIM_W = bin_claim_w(CFG.bin_depth)
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        ray_valid,
    output logic                        ray_ready,
    input  ray_req_t                    ray,
    input  logic                        enable,
    input  bin_regs_t                   bin_regs,
    output logic                        world_wr_valid,
    output world_wr_t                   world_wr,
    output logic                        new_valid,
    input  logic                        new_ready,
    output new_ray_t                    new_ray,
    output logic                        retire_valid,
    input  logic                        retire_ready,
    output retire_t                     retire,
    input  logic                        free_valid,
    input  slot_t                       free_slot,
    output logic      [       SLOT_W:0] slots_in_use,
    output logic      [BIN_CLAIM_W-1:0] bin_claimed,
    output logic                        perf_accepted,
    output logic                        perf_bin_written,
    output logic                        perf_bin_turn
);

  localparam int NUM_SLOTS = int'(CFG.num_slots);
  localparam int BIN_DEPTH = int'(CFG.bin_depth);

  // Cycles from the release register to the allocate stage: reciprocal,
  // select, shear multiply, conversion.
  localparam int ALLOC_STAGE = FP_RCP_LAT + 1 + XF_MUL_LAT + 1;
  localparam int RCP_DELAY = XF_MUL_LAT + 2;  // reciprocal output to the allocate stage
  localparam int W0_STAGE = ALLOC_STAGE - FP_ADD_LAT - 1;  // side stage that feeds the w0 adder

  // A new ray holds its place in the new-ray FIFO from its release claim
  // until traversal control takes it. The depth covers the claim of a
  // buffered ray, two cycles ahead of the release register, and the whole
  // pipeline, so releases keep up with a ready traversal control.
  localparam int NEW_DEPTH = ALLOC_STAGE + 4;
  localparam int RETIRE_DEPTH = 8;
  localparam int CLAIM_W = $clog2(NEW_DEPTH + 1);
  localparam int RETIRE_CLAIM_W = $clog2(RETIRE_DEPTH + 1);

  typedef logic [SLOT_W:0] slot_count_t;

  // Fields that ride beside the reciprocal and shear arithmetic
  typedef struct packed {
    tag_t tag;
    fp32_t [2:0] origin;
    fp32_t [2:0] dir;
    fp32_t tmin;
    fp32_t tmax;
    fp32_t ray_time;
    ray_flags_t flags;
    logic [7:0] mask;
    child_ref_t root;
    logic [1:0] kx;
    logic [1:0] ky;
    logic [1:0] kz;
  } side_t;

  typedef struct packed {
    xf_t dir_x;  // X(d[kx])
    xf_t dir_y;  // X(d[ky])
  } shear_in_t;

  // SCREENING
  function automatic logic flags_bad(ray_flags_t flags);
    logic [2:0] opacity_count;
    opacity_count = 3'(flags[RF_FORCE_OPAQUE]) + 3'(flags[RF_FORCE_NON_OPAQUE]) +
        3'(flags[RF_CULL_OPAQUE]) + 3'(flags[RF_CULL_NON_OPAQUE]);
    return ((flags & ~RF_DEFINED) != '0) || (opacity_count > 3'd1) ||
        (flags[RF_CULL_BACK_FACING] && flags[RF_CULL_FRONT_FACING]) ||
        (flags[RF_SKIP_TRIANGLES] && flags[RF_SKIP_PROCEDURAL]) ||
        (flags[RF_SKIP_TRIANGLES] && (flags[RF_CULL_BACK_FACING] || flags[RF_CULL_FRONT_FACING]));
  endfunction

  function automatic logic fp_bad(fp32_t value);
    return fp_is_nan(value) || fp_is_inf(value);
  endfunction

  // NaN or outside [0, 1], where -0 is inside
  function automatic logic time_bad(fp32_t value);
    return fp_is_nan(value) || fp_lt(value, '0) || fp_lt(FP32_ONE, value);
  endfunction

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

  // ACCEPT STAGE
  logic started;
  logic accept;
  logic accept_valid;
  ray_req_t accept_ray;
  logic [BIN_CLAIM_W-1:0] bin_claimed_q;
  logic [RETIRE_CLAIM_W-1:0] retire_claimed;

  assign ray_ready = started && enable && (bin_claimed_q < BIN_CLAIM_W'(BIN_DEPTH)) &&
      (retire_claimed < RETIRE_CLAIM_W'(RETIRE_DEPTH));
  assign accept = ray_valid && ray_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started <= 1'b0;
      accept_valid <= 1'b0;
    end else begin
      started <= 1'b1;
      accept_valid <= accept;
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      accept_ray <= ray;
    end
  end

  assign perf_accepted = accept_valid;

  // SCREEN
  logic accept_bad;
  status_e accept_status;

  always_comb begin
    accept_bad = 1'b1;
    if (fp_bad(
            accept_ray.origin[0]
        ) || fp_bad(
            accept_ray.origin[1]
        ) || fp_bad(
            accept_ray.origin[2]
        )) begin
      accept_status = ST_BAD_ORIGIN;
    end else if (fp_bad(
            accept_ray.dir[0]
        ) || fp_bad(
            accept_ray.dir[1]
        ) || fp_bad(
            accept_ray.dir[2]
        )) begin
      accept_status = ST_BAD_DIRECTION;
    end else if (fp_is_zero(
            accept_ray.dir[0]
        ) && fp_is_zero(
            accept_ray.dir[1]
        ) && fp_is_zero(
            accept_ray.dir[2]
        )) begin
      accept_status = ST_ZERO_DIRECTION;
    end else if (fp_is_nan(
            accept_ray.tmin
        ) || fp_is_nan(
            accept_ray.tmax
        ) || fp_lt(
            accept_ray.tmin, '0
        ) || fp_lt(
            accept_ray.tmax, accept_ray.tmin
        ) || (accept_ray.tmin == FP32_POS_INF)) begin
      accept_status = ST_BAD_INTERVAL;
    end else if (flags_bad(accept_ray.flags)) begin
      accept_status = ST_BAD_FLAGS;
    end else if (time_bad(accept_ray.ray_time)) begin
      accept_status = ST_BAD_TIME;
    end else if (accept_ray.mask == '0) begin
      accept_status = ST_MASK_ZERO;
    end else begin
      accept_status = ST_MISS;
      accept_bad = 1'b0;
    end
  end

  // RETIRE FIFO
  logic retire_push;
  logic retire_in_ready;
  retire_t retire_entry;
  logic [RETIRE_CLAIM_W-1:0] retire_count;

  assign retire_push = accept_valid && accept_bad;
  assign retire_entry.tag = accept_ray.tag;
  assign retire_entry.status = accept_status;

  xrt_fifo #(
      .T    (retire_t),
      .DEPTH(RETIRE_DEPTH)
  ) u_retire_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (retire_push),
      .in_ready (retire_in_ready),
      .in_data  (retire_entry),
      .out_valid(retire_valid),
      .out_ready(retire_ready),
      .out_data (retire),
      .count    (retire_count)
  );

  // BIN BUFFER
  // Good rays wait here and leave a bin at a time. A release claims its slot
  // and its new-ray FIFO place in the cycle the release is decided.
  logic bin_push;
  logic slot_ready;
  logic release_claim;
  logic release_valid;
  ray_req_t release_ray;
  logic bin_written;
  logic bin_turn;

  assign bin_push = accept_valid && !accept_bad;

  xrt_bin #(
      .CFG    (CFG),
      .entry_t(ray_req_t)
  ) u_bin (
      .clk         (clk),
      .rst_n       (rst_n),
      .regs        (bin_regs),
      .in_valid    (bin_push),
      .in_entry    (accept_ray),
      .slot_ready  (slot_ready),
      .claim       (release_claim),
      .out_valid   (release_valid),
      .out_entry   (release_ray),
      .perf_written(bin_written),
      .perf_turn   (bin_turn)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      perf_bin_written <= 1'b0;
      perf_bin_turn <= 1'b0;
    end else begin
      perf_bin_written <= bin_written;
      perf_bin_turn <= bin_turn;
    end
  end

  // RELEASE STAGE
  side_t release_side;
  shear_in_t release_shear_in;

  always_comb begin
    release_side.tag = release_ray.tag;
    release_side.origin = release_ray.origin;
    release_side.dir = release_ray.dir;
    release_side.tmin = release_ray.tmin;
    release_side.tmax = release_ray.tmax;
    release_side.ray_time = release_ray.ray_time;
    release_side.flags = release_ray.flags;
    release_side.mask = release_ray.mask;
    release_side.root = release_ray.tlas_root;
    release_side.kz = major_axis(release_ray.dir);
    release_side.kx = next_axis(release_side.kz);
    release_side.ky = next_axis(release_side.kx);
    if (fp_component(release_ray.dir, release_side.kz) [31]) begin
      {release_side.kx, release_side.ky} = {release_side.ky, release_side.kx};
    end
    release_shear_in.dir_x = fp_to_xf(fp_component(release_ray.dir, release_side.kx));
    release_shear_in.dir_y = fp_to_xf(fp_component(release_ray.dir, release_side.ky));
  end

  // GOOD-RAY PIPE
  logic [ALLOC_STAGE-1:0] good_pipe;
  side_t [ALLOC_STAGE-1:0] side_pipe;
  shear_in_t [FP_RCP_LAT:0] shear_in_pipe;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      good_pipe <= '0;
    end else begin
      good_pipe <= {good_pipe[ALLOC_STAGE-2:0], release_valid};
    end
  end

  always_ff @(posedge clk) begin
    side_pipe <= {side_pipe[ALLOC_STAGE-2:0], release_side};
    shear_in_pipe <= {shear_in_pipe[FP_RCP_LAT-1:0], release_shear_in};
  end

  // RECIPROCAL
  xf_t [2:0] rcp;
  // The records keep only the extended reciprocal.
  /* verilator lint_off UNUSEDSIGNAL */
  fp32_t [2:0] rcp_fp32;
  /* verilator lint_on UNUSEDSIGNAL */
  xf_t [RCP_DELAY-1:0][2:0] rcp_pipe;

  for (genvar a = 0; a < 3; a++) begin : g_rcp
    xrt_fp_rcp u_rcp (
        .clk(clk),
        .a  (release_ray.dir[a]),
        .y  (rcp_fp32[a]),
        .yx (rcp[a])
    );
  end

  always_ff @(posedge clk) begin
    rcp_pipe <= {rcp_pipe[RCP_DELAY-2:0], rcp};
  end

  // SHEAR
  logic [1:0] select_kz;
  xf_t select_rcp;
  xf_t [1:0] shear_xf;
  fp32_t [1:0] shear_fp32;

  assign select_kz = side_pipe[FP_RCP_LAT-1].kz;

  always_ff @(posedge clk) begin
    select_rcp <= xf_component(rcp, select_kz);
  end

  xrt_xf_mul u_shear_x (
      .clk(clk),
      .a  (shear_in_pipe[FP_RCP_LAT].dir_x),
      .b  (select_rcp),
      .y  (shear_xf[0])
  );

  xrt_xf_mul u_shear_y (
      .clk(clk),
      .a  (shear_in_pipe[FP_RCP_LAT].dir_y),
      .b  (select_rcp),
      .y  (shear_xf[1])
  );

  always_ff @(posedge clk) begin
    shear_fp32[0] <= xf_to_fp(shear_xf[0]);
    shear_fp32[1] <= xf_to_fp(shear_xf[1]);
  end

  // TIME COMPLEMENT
  // The subtraction starts from the side pipe so that w0 lands at the
  // allocate stage and needs no delay line of its own.
  fp32_t w0_time;
  fp32_t alloc_w0;

  assign w0_time = side_pipe[W0_STAGE].ray_time;

  xrt_fp_add u_w0 (
      .clk(clk),
      .a  (FP32_ONE),
      .b  ({~w0_time[31], w0_time[30:0]}),
      .y  (alloc_w0)
  );

  // ALLOCATE
  logic alloc_valid;
  side_t alloc_side;
  xf_t [2:0] alloc_rcp;
  slot_t alloc_slot;
  logic [NUM_SLOTS-1:0] free_slots;

  assign alloc_valid = good_pipe[ALLOC_STAGE-1];
  assign alloc_side  = side_pipe[ALLOC_STAGE-1];
  assign alloc_rcp   = rcp_pipe[RCP_DELAY-1];

  xrt_alloc #(
      .ENTRIES(NUM_SLOTS),
      .INDEX_W(SLOT_W)
  ) u_alloc (
      .clk       (clk),
      .rst_n     (rst_n),
      .take      (alloc_valid),
      .take_index(alloc_slot),
      .give      (free_valid),
      .give_index(free_slot),
      .free      (free_slots)
  );

  // WORLD RECORD AND NEW RAY
  ray_rec_t alloc_rec;
  new_ray_t new_entry;
  logic new_in_ready;
  logic [CLAIM_W-1:0] new_count;

  always_comb begin
    alloc_rec.origin = alloc_side.origin;
    alloc_rec.dir = alloc_side.dir;
    alloc_rec.rcp = alloc_rcp;
    alloc_rec.kx = alloc_side.kx;
    alloc_rec.ky = alloc_side.ky;
    alloc_rec.kz = alloc_side.kz;
    alloc_rec.shear_x = shear_fp32[0];
    alloc_rec.shear_y = shear_fp32[1];
    alloc_rec.shear_z = xf_component(alloc_rcp, alloc_side.kz);
    alloc_rec.tmin = alloc_side.tmin;
    alloc_rec.flags = alloc_side.flags;
    alloc_rec.mask = alloc_side.mask;
    alloc_rec.inst_flags = '0;

    new_entry.slot = alloc_slot;
    new_entry.tag = alloc_side.tag;
    new_entry.root = alloc_side.root;
    new_entry.flags = alloc_side.flags;
    new_entry.tmin = alloc_side.tmin;
    new_entry.tmax = alloc_side.tmax;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      world_wr_valid <= 1'b0;
    end else begin
      world_wr_valid <= alloc_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (alloc_valid) begin
      world_wr.slot <= alloc_slot;
      world_wr.rec <= alloc_rec;
      world_wr.ray_time.ray_time <= alloc_side.ray_time;
      world_wr.ray_time.w0 <= alloc_w0;
    end
  end

  xrt_fifo #(
      .T    (new_ray_t),
      .DEPTH(NEW_DEPTH)
  ) u_new_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (alloc_valid),
      .in_ready (new_in_ready),
      .in_data  (new_entry),
      .out_valid(new_valid),
      .out_ready(new_ready),
      .out_data (new_ray),
      .count    (new_count)
  );

  // CLAIMS
  // Every accepted ray claims a buffer entry and a retire FIFO place.
  // Screening returns the claim that the ray will not use one cycle later. A
  // release moves the ray's buffer claim to a slot and a new-ray FIFO place.
  logic new_pop;
  logic retire_pop;
  slot_count_t slots_claimed;
  logic [CLAIM_W-1:0] new_claimed;
  slot_count_t in_use;

  assign new_pop = new_valid && new_ready;
  assign retire_pop = retire_valid && retire_ready;
  assign slot_ready = (slots_claimed < slot_count_t'(NUM_SLOTS)) &&
      (new_claimed < CLAIM_W'(NEW_DEPTH));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bin_claimed_q <= '0;
      slots_claimed <= '0;
      new_claimed <= '0;
      retire_claimed <= '0;
      in_use <= '0;
    end else begin
      bin_claimed_q <= bin_claimed_q + BIN_CLAIM_W'(accept) - BIN_CLAIM_W'(retire_push) -
          BIN_CLAIM_W'(release_claim);
      slots_claimed <= slots_claimed + slot_count_t'(release_claim) - slot_count_t'(free_valid);
      new_claimed <= new_claimed + CLAIM_W'(release_claim) - CLAIM_W'(new_pop);
      retire_claimed <= retire_claimed + RETIRE_CLAIM_W'(accept) - RETIRE_CLAIM_W'(bin_push) -
          RETIRE_CLAIM_W'(retire_pop);
      in_use <= in_use + slot_count_t'(alloc_valid) - slot_count_t'(free_valid);
    end
  end

  assign bin_claimed  = bin_claimed_q;
  assign slots_in_use = slots_claimed;

`ifndef SYNTHESIS
  // ASSERTIONS
  // The disable condition reads rst_n as data, which is harmless in checks.
  /* verilator lint_off SYNCASYNCNET */
  initial begin
    assert (W0_STAGE >= 0)
    else $error("w0 adder longer than the intake pipeline");
    assert (BIN_DEPTH >= 1 && BIN_CLAIM_W <= 10)
    else $error("bin buffer depth outside the STATUS field");
  end

  assert property (@(posedge clk) disable iff (!rst_n) alloc_valid |-> !fp_is_nan(
      alloc_w0
  ) && !alloc_w0[31] && !fp_lt(
      FP32_ONE, alloc_w0
  ));

  slot_count_t free_total;
  logic [NUM_SLOTS-1:0] alloc_bit;
  logic [NUM_SLOTS-1:0] free_bit;

  assign alloc_bit = NUM_SLOTS'(1) << alloc_slot;
  assign free_bit  = NUM_SLOTS'(1) << free_slot;

  always_comb begin
    free_total = '0;
    for (int s = 0; s < NUM_SLOTS; s++) begin
      free_total = free_total + slot_count_t'(free_slots[s]);
    end
  end

  // A released ray finds a free slot, because its claim was taken below the
  // slot count.
  assert property (@(posedge clk) disable iff (!rst_n) alloc_valid |-> free_slots != '0);
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_valid |-> in_use < slot_count_t'(NUM_SLOTS));
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_valid |-> (free_slots & alloc_bit) != '0 && 32'(alloc_slot) < CFG.num_slots);
  assert property (@(posedge clk) disable iff (!rst_n)
      free_valid |-> (free_slots & free_bit) == '0 && 32'(free_slot) < CFG.num_slots);
  assert property (@(posedge clk) disable iff (!rst_n)
      in_use == slot_count_t'(NUM_SLOTS) - free_total);
  assert property (@(posedge clk) disable iff (!rst_n) in_use <= slots_claimed);
  assert property (@(posedge clk) disable iff (!rst_n) slots_claimed <= slot_count_t'(NUM_SLOTS));
  assert property (@(posedge clk) disable iff (!rst_n) retire_push |-> retire_in_ready);

  // Claims of the bin buffer and the release
  assert property (@(posedge clk) disable iff (!rst_n)
      accept |-> bin_claimed_q < BIN_CLAIM_W'(BIN_DEPTH) &&
      retire_claimed < RETIRE_CLAIM_W'(RETIRE_DEPTH));
  assert property (@(posedge clk) disable iff (!rst_n) 32'(bin_claimed_q) <= BIN_DEPTH);
  assert property (@(posedge clk) disable iff (!rst_n) 32'(retire_claimed) <= RETIRE_DEPTH);
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(retire_push) + 32'(release_claim) <= 32'(bin_claimed_q));
  assert property (@(posedge clk) disable iff (!rst_n) release_claim |-> slot_ready);
  assert property (@(posedge clk) disable iff (!rst_n) release_valid |-> $past(
      release_claim
  ) || $past(
      release_claim, 2
  ));
  assert property (@(posedge clk) disable iff (!rst_n) 32'(new_claimed) <= NEW_DEPTH);
  assert property (@(posedge clk) disable iff (!rst_n) alloc_valid |-> new_in_ready);
  assert property (@(posedge clk) disable iff (!rst_n) new_count <= new_claimed);
  assert property (@(posedge clk) disable iff (!rst_n) retire_count <= retire_claimed);
  assert property (@(posedge clk) disable iff (!rst_n)
      ray_valid && !ray_ready |=> ray_valid && $stable(
      ray
  ));

  // Ready stays low in reset, checked without the disable condition.
  always @(posedge clk) begin
    if (!rst_n) begin
      assert (!ray_ready);
    end
  end
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
