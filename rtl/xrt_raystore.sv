// Ray state store: world and object records, closest distance and hit record of every slot.
module xrt_raystore
  import xrt_fp_pkg::*;
  import xrt_pkg::*;
#(
    parameter xrt_cfg_t CFG = XRT_CFG_DEFAULT
) (
    input  logic      clk,
    input  logic      rst_n,
    // writers
    input  logic      world_wr_valid,
    input  world_wr_t world_wr,
    input  logic      obj_wr_valid,
    input  ray_wr_t   obj_wr,
    input  logic      hit_wr_valid,
    input  slot_t     hit_wr_slot,
    input  hit_rec_t  hit_wr,
    // fetch read
    input  logic      rd_valid,
    input  slot_t     rd_slot,
    input  mode_e     rd_mode,
    output pipe_ray_t rd_data,
    output ray_time_t rd_time,         // TLAS reads only
    // return unit read
    input  logic      hit_rd_valid,
    input  slot_t     hit_rd_slot,
    output hit_rec_t  hit_rd_data
);

  localparam int SLOTS = CFG.num_slots;
  localparam int INDEX_W = $clog2(SLOTS);

  typedef struct packed {
    logic  has_hit;
    fp32_t t_best;
  } best_t;

  ray_rec_t world_rd;
  ray_time_t time_rd;
  ray_rec_t obj_rd;
  best_t best_rd;
  best_t best_wr;
  mode_e mode_q;

  assign best_wr.has_hit = hit_wr.has_hit;
  assign best_wr.t_best  = hit_wr.hit.t;

  // RECORDS
  xrt_ram_1r1w #(
      .WORDS(SLOTS),
      .BITS ($bits(ray_rec_t))
  ) u_world_ram (
      .clk  (clk),
      .ren  (rd_valid && (rd_mode == MODE_TLAS)),
      .raddr(rd_slot[INDEX_W-1:0]),
      .rdata(world_rd),
      .wen  (world_wr_valid),
      .waddr(world_wr.slot[INDEX_W-1:0]),
      .wdata(world_wr.rec)
  );

  // Time and w0 sit in a RAM of their own. A world word widened to 526 bits
  // would take the same nine tile columns, and the object RAM keeps its width.
  xrt_ram_1r1w #(
      .WORDS(SLOTS),
      .BITS ($bits(ray_time_t))
  ) u_time_ram (
      .clk  (clk),
      .ren  (rd_valid && (rd_mode == MODE_TLAS)),
      .raddr(rd_slot[INDEX_W-1:0]),
      .rdata(time_rd),
      .wen  (world_wr_valid),
      .waddr(world_wr.slot[INDEX_W-1:0]),
      .wdata(world_wr.ray_time)
  );

  xrt_ram_1r1w #(
      .WORDS(SLOTS),
      .BITS ($bits(ray_rec_t))
  ) u_obj_ram (
      .clk  (clk),
      .ren  (rd_valid && (rd_mode == MODE_BLAS)),
      .raddr(rd_slot[INDEX_W-1:0]),
      .rdata(obj_rd),
      .wen  (obj_wr_valid),
      .waddr(obj_wr.slot[INDEX_W-1:0]),
      .wdata(obj_wr.rec)
  );

  // CLOSEST DISTANCE AND HIT
  xrt_ram_1r1w #(
      .WORDS(SLOTS),
      .BITS ($bits(best_t))
  ) u_best_ram (
      .clk  (clk),
      .ren  (rd_valid),
      .raddr(rd_slot[INDEX_W-1:0]),
      .rdata(best_rd),
      .wen  (hit_wr_valid),
      .waddr(hit_wr_slot[INDEX_W-1:0]),
      .wdata(best_wr)
  );

  xrt_ram_1r1w #(
      .WORDS(SLOTS),
      .BITS ($bits(hit_rec_t))
  ) u_hit_ram (
      .clk  (clk),
      .ren  (hit_rd_valid),
      .raddr(hit_rd_slot[INDEX_W-1:0]),
      .rdata(hit_rd_data),
      .wen  (hit_wr_valid),
      .waddr(hit_wr_slot[INDEX_W-1:0]),
      .wdata(hit_wr)
  );

  // FETCH VIEW
  // The record is registered after the mode select, so the pipes start from
  // a flop. Read data reaches the pipes two cycles after the read.
  logic rd_stage_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mode_q <= MODE_TLAS;
      rd_stage_valid <= 1'b0;
    end else begin
      if (rd_valid) mode_q <= rd_mode;
      rd_stage_valid <= rd_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (rd_stage_valid) begin
      rd_data.rec     <= (mode_q == MODE_BLAS) ? obj_rd : world_rd;
      rd_data.t_best  <= best_rd.t_best;
      rd_data.has_hit <= best_rd.has_hit;
      rd_time         <= time_rd;
    end
  end

`ifndef SYNTHESIS
  // ASSERTIONS
  // disable iff samples rst_n on the clock, which Verilator reports as a
  // synchronous use of the asynchronous reset
  /* verilator lint_off SYNCASYNCNET */
  // A read in the cycle of its slot's write returns the old word.
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_valid && world_wr_valid |-> rd_slot != world_wr.slot)
  else $error("world record of slot %0d read while written", rd_slot);

  assert property (@(posedge clk) disable iff (!rst_n)
      rd_valid && (rd_mode == MODE_BLAS) && obj_wr_valid |-> rd_slot != obj_wr.slot)
  else $error("object record of slot %0d read while written", rd_slot);

  assert property (@(posedge clk) disable iff (!rst_n)
      rd_valid && hit_wr_valid |-> rd_slot != hit_wr_slot)
  else $error("closest distance of slot %0d read while written", rd_slot);

  assert property (@(posedge clk) disable iff (!rst_n)
      hit_rd_valid && hit_wr_valid |-> hit_rd_slot != hit_wr_slot)
  else $error("hit record of slot %0d read while written", hit_rd_slot);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
