// Node fetch pipeline and line cache of the traversal unit.
module xrt_fetch
  import xrt_pkg::*;
#(
    parameter xrt_cfg_t CFG = XRT_CFG_DEFAULT
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic       [  LINE_W:0] window_lines,
    input  logic                    invalidate,
    // scheduler pick
    input  logic                    pick_valid,
    output logic                    pick_ready,
    input  fetch_req_t              pick,
    // ray store read
    output logic                    ray_rd_valid,
    output slot_t                   ray_rd_slot,
    output mode_e                   ray_rd_mode,
    input  pipe_ray_t               ray_rd_data,
    input  ray_time_t               ray_rd_time,
    // pipes
    output logic                    box_valid,
    output box_in_t                 box_in,
    input  logic                    box_credit,
    output logic                    tri_valid,
    output tri_in_t                 tri_in,
    input  logic                    tri_credit,
    output logic                    xform_valid,
    output xform_in_t               xform_in,
    input  logic                    xform_credit,
    // ray endings
    output logic                    err_valid,
    input  logic                    err_ready,
    output fetch_err_t              err,
    // memory port
    output logic                    ar_valid,
    input  logic                    ar_ready,
    output logic       [MSHR_W-1:0] ar_id,
    output line_t                   ar_line,
    output logic                    ar_record,
    output logic                    ar_half,
    input  logic                    r_valid,
    input  logic       [MSHR_W-1:0] r_id,
    input  beat_data_t              r_data,
    input  logic                    r_error,
    input  logic                    r_last,
    output logic                    busy,
    output logic                    perf_hit,
    output logic                    perf_miss
);

  localparam int Ways = CFG.cache_ways;
  localparam int WayW = $clog2(Ways);
  localparam int Sets = CFG.cache_sets;
  localparam int SetW = $clog2(Sets);
  localparam int Lines = Sets * Ways;
  localparam int CreditW = 8;
  localparam int Pipes = 3;

  typedef logic [WayW-1:0] way_t;
  typedef logic [CreditW-1:0] credit_t;

  // Picks are refused until the first edge after reset.
  logic live;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) live <= 1'b0;
    else live <= 1'b1;
  end

  // STAGE REGISTERS

  logic s1_valid;
  fetch_req_t s1;

  logic s2_valid;
  fetch_req_t s2;
  logic s2_error;
  status_e s2_status;
  logic s2_replay;
  logic s2_first;
  logic s2_bypass;
  logic s2_buffer;
  way_t s2_way;

  logic s3_valid;
  fetch_req_t s3;
  logic s3_error;
  status_e s3_status;
  logic s3_first;
  logic s3_bypass;
  logic s3_buffer;

  // S1 LOOKUP

  logic tag_hit;
  way_t tag_way;
  logic cam_hit;
  logic [MSHR_W-1:0] cam_index;
  logic free_any;
  logic [MSHR_W-1:0] free_index;
  logic [MSHR_W:0] free_count;
  logic outside;
  logic s1_hit;
  logic s1_to_s2;
  logic install_valid;
  way_t victim_way;
  logic s1_fire;
  logic advance;

  assign outside  = {1'b0, s1.line} >= window_lines;
  assign s1_hit   = !outside && tag_hit;
  assign s1_to_s2 = s1_valid && (outside || tag_hit);

  xrt_fetch_tags #(
      .CFG(CFG)
  ) u_tags (
      .clk          (clk),
      .rst_n        (rst_n),
      .invalidate   (invalidate),
      .lookup_line  (s1.line),
      .lookup_hit   (tag_hit),
      .lookup_way   (tag_way),
      .touch_valid  (s1_fire && s1_hit),
      .install_line (s2.line),
      .install_valid(install_valid),
      .victim_way   (victim_way)
  );

  // REPLAY AND MISS REGISTERS

  logic append_valid;
  fetch_req_t append_req;
  logic append_overflow;
  logic append_alloc;
  logic [MSHR_W-1:0] append_index;
  logic alloc_valid;

  logic start_valid;
  logic [MSHR_W-1:0] start_index;
  line_t start_line;
  logic start_error;
  logic start_record;
  logic start_take;
  logic data_busy;
  logic [MSHR_W-1:0] fill_row;
  logic [BEATS_PER_LINE-1:0] fill_want;
  logic [BEATS_PER_LINE-1:0] fill_issued;
  beat_data_t [BEATS_PER_LINE-1:0] fill_data;
  line_data_t [1:0] replay_data;
  logic deliver_valid;
  logic deliver_urgent;
  fetch_req_t deliver;
  logic deliver_first;
  logic deliver_buffer;
  logic deliver_error;
  logic deliver_bypass;
  logic deliver_take;
  logic walk_mark_valid;
  logic [MSHR_W-1:0] walk_mark_index;
  logic release_valid;
  logic [MSHR_W-1:0] release_index;
  logic overflow_valid;
  fetch_req_t overflow_req;
  logic overflow_take;
  logic mshr_busy;
  logic replay_busy;

  xrt_fetch_mshr #(
      .CFG(CFG)
  ) u_mshr (
      .clk          (clk),
      .rst_n        (rst_n),
      .lookup_line  (s1.line),
      .lookup_record(s1.kind == FETCH_INST),
      .lookup_half  (s1.half),
      .lookup_motion(s1.motion),
      .cam_hit      (cam_hit),
      .cam_index    (cam_index),
      .free_any     (free_any),
      .free_index   (free_index),
      .free_count   (free_count),
      .alloc_valid  (alloc_valid),
      .join_valid   (s1_fire && !s1_to_s2 && cam_hit),
      .inst_valid   (append_valid && !append_overflow && append_req.kind == FETCH_INST),
      .inst_index   (append_index),
      .start_valid  (start_valid),
      .start_index  (start_index),
      .start_line   (start_line),
      .start_error  (start_error),
      .start_record (start_record),
      .start_take   (start_take),
      .walk_valid   (walk_mark_valid),
      .walk_index   (walk_mark_index),
      .release_valid(release_valid),
      .release_index(release_index),
      .fill_row     (fill_row),
      .fill_want    (fill_want),
      .fill_issued  (fill_issued),
      .fill_data    (fill_data),
      .ar_valid     (ar_valid),
      .ar_ready     (ar_ready),
      .ar_id        (ar_id),
      .ar_line      (ar_line),
      .ar_record    (ar_record),
      .ar_half      (ar_half),
      .r_valid      (r_valid),
      .r_id         (r_id),
      .r_data       (r_data),
      .r_error      (r_error),
      .r_last       (r_last),
      .busy         (mshr_busy)
  );

  xrt_fetch_replay #(
      .CFG(CFG)
  ) u_replay (
      .clk            (clk),
      .rst_n          (rst_n),
      .append_valid   (append_valid),
      .append_req     (append_req),
      .append_overflow(append_overflow),
      .append_alloc   (append_alloc),
      .append_index   (append_index),
      .start_valid    (start_valid),
      .start_index    (start_index),
      .start_line     (start_line),
      .start_error    (start_error),
      .start_record   (start_record),
      .start_take     (start_take),
      .data_busy      (data_busy),
      .advance        (advance),
      .fill_row       (fill_row),
      .fill_want      (fill_want),
      .fill_issued    (fill_issued),
      .fill_data      (fill_data),
      .replay_data    (replay_data),
      .deliver_valid  (deliver_valid),
      .deliver_urgent (deliver_urgent),
      .deliver        (deliver),
      .deliver_first  (deliver_first),
      .deliver_buffer (deliver_buffer),
      .deliver_error  (deliver_error),
      .deliver_bypass (deliver_bypass),
      .deliver_take   (deliver_take),
      .walk_mark_valid(walk_mark_valid),
      .walk_mark_index(walk_mark_index),
      .release_valid  (release_valid),
      .release_index  (release_index),
      .overflow_valid (overflow_valid),
      .overflow_req   (overflow_req),
      .overflow_take  (overflow_take),
      .busy           (replay_busy)
  );

  // PIPELINE CONTROL

  credit_t credits[Pipes];
  logic s3_done;
  logic s2_go;
  logic same_line;
  logic urgent;
  logic s1_load;
  logic release_ok;
  logic pick_fire;

  assign s3_done = !(s3_valid && s3_error && !err_ready);
  logic credit_ok;

  always_comb begin
    case (s2.kind)
      FETCH_NODE: credit_ok = credits[0] != '0;
      FETCH_TRI: credit_ok = credits[1] != '0;
      FETCH_INST: credit_ok = credits[2] != '0;
      default: credit_ok = 1'b0;
    endcase
  end

  assign s2_go = s2_valid && s3_done && (s2_error || credit_ok);
  assign advance = !s2_valid || s2_go;

  // A lookup of the line whose first delivery is being selected must wait a
  // cycle, because its append would land after the walk has read the list.
  assign same_line = deliver_first && s1_valid && (s1.line == deliver.line);
  assign urgent = deliver_valid && (deliver_urgent || same_line);

  // A missing lookup needs no S2 slot, so it goes to the append stage beside
  // an urgent delivery unless it asks for the line being delivered. S1 is
  // then refilled a cycle later, which keeps the tag compare out of
  // pick_ready.
  assign s1_fire = advance && s1_valid && !(urgent && (s1_to_s2 || same_line));
  assign deliver_take = advance && deliver_valid && (urgent || !s1_to_s2);
  assign s1_load = advance && (!s1_valid || !urgent);

  // Released rays go ahead of picks while a register is free. One that would
  // race the lookup in S1 for the last free register waits a cycle.
  assign release_ok = (free_count > (MSHR_W + 1)'(1)) || (free_count != '0 && !s1_valid);
  assign overflow_take = s1_load && overflow_valid && release_ok;
  assign pick_ready = live && s1_load && !(overflow_valid && free_any);
  assign pick_fire = pick_valid && pick_ready;

  // A record walk takes every delivery from its line buffer, so no row read
  // may start while one of them waits in S2.
  assign install_valid = s2_go && s2_first && !s2_error && !s2_bypass;
  assign data_busy = s2_valid && (s2_first || s2_bypass) && !s2_error && !s2_go;

  // S1

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) s1_valid <= 1'b0;
    else if (s1_load) s1_valid <= overflow_take || pick_fire;
    else if (s1_fire) s1_valid <= 1'b0;
  end

  always_ff @(posedge clk) begin
    if (overflow_take) s1 <= overflow_req;
    else if (pick_fire) s1 <= pick;
  end

  // APPEND STAGE

  assign alloc_valid = s1_fire && !s1_to_s2 && !cam_hit && free_any;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) append_valid <= 1'b0;
    else append_valid <= s1_fire && !s1_to_s2;
  end

  always_ff @(posedge clk) begin
    if (s1_fire && !s1_to_s2) begin
      append_req      <= s1;
      append_overflow <= !cam_hit && !free_any;
      append_alloc    <= !cam_hit;
      append_index    <= cam_hit ? cam_index : free_index;
    end
  end

  // S2

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) s2_valid <= 1'b0;
    else if (advance) s2_valid <= deliver_take || (s1_fire && s1_to_s2);
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      if (deliver_take) begin
        s2        <= deliver;
        s2_error  <= deliver_error;
        s2_status <= ST_AXI_READ;
        s2_replay <= 1'b1;
        s2_first  <= deliver_first;
        s2_bypass <= deliver_bypass;
        s2_buffer <= deliver_buffer;
        s2_way    <= '0;
      end else begin
        s2        <= s1;
        s2_error  <= outside;
        s2_status <= ST_WINDOW;
        s2_replay <= 1'b0;
        s2_first  <= 1'b0;
        s2_bypass <= 1'b0;
        s2_way    <= tag_way;
      end
    end
  end

  // DATA RAM
  // Later deliveries of a walk read the way its first delivery installed,
  // which no other install can touch before the walk ends.

  way_t walk_way;
  way_t read_way;
  line_data_t ram_data;
  logic [$clog2(Lines)-1:0] ram_addr;

  always_ff @(posedge clk) begin
    if (install_valid) walk_way <= victim_way;
  end

  assign read_way = s2_first ? victim_way : (s2_replay ? walk_way : s2_way);
  assign ram_addr = {s2.line[SetW-1:0], read_way};

  xrt_ram_1p #(
      .WORDS(Lines),
      .BITS (LINE_BITS)
  ) u_data (
      .clk  (clk),
      .en   (s2_valid && !s2_error && !s2_bypass),
      .we   (s2_first),
      .addr (ram_addr),
      .wdata(replay_data[s2_buffer]),
      .rdata(ram_data)
  );

  assign ray_rd_valid = s2_valid && !s2_error;
  assign ray_rd_slot  = s2.slot;
  assign ray_rd_mode  = s2.mode;

  // S3

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) s3_valid <= 1'b0;
    else if (s2_go || s3_done) s3_valid <= s2_go;
  end

  always_ff @(posedge clk) begin
    if (s2_go) begin
      s3        <= s2;
      s3_error  <= s2_error;
      s3_status <= s2_status;
      s3_first  <= s2_first;
      s3_bypass <= s2_bypass;
      s3_buffer <= s2_buffer;
    end
  end

  // S4 HAND-OFF
  // The line leaves S3 through its mux into a register, and the pipes see
  // only flops: this stage and the ray store's registered read data.

  line_data_t line_data;
  line_data_t s4_line;
  logic s4_valid;
  fetch_kind_e s4_kind;
  logic s4_wide;
  logic s4_motion;
  slot_t s4_slot;
  logic [1:0] s4_tri_mask;
  logic [INST_W-1:0] s4_inst_id;
  pipe_ray_t ray;
  logic handoff;

  assign line_data = (s3_first || s3_bypass) ? replay_data[s3_buffer] : ram_data;
  assign handoff   = s3_valid && !s3_error;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) s4_valid <= 1'b0;
    else s4_valid <= handoff;
  end

  // A static record is moved to the lower half here, so the transform input
  // has no mux. A motion record keeps its whole line.
  always_ff @(posedge clk) begin
    if (handoff) begin
      s4_kind <= s3.kind;
      s4_wide <= s3.wide;
      s4_motion <= s3.kind == FETCH_INST && s3.motion;
      s4_slot <= s3.slot;
      s4_tri_mask <= s3.tri_mask;
      s4_inst_id <= {s3.line[INST_W-2:0], s3.half};
      s4_line[LINE_BITS-1:LINE_BITS/2] <= line_data[LINE_BITS-1:LINE_BITS/2];
      s4_line[LINE_BITS/2-1:0] <= (s3.kind == FETCH_INST && s3.half && !s3.motion)
          ? line_data[LINE_BITS-1:LINE_BITS/2] : line_data[LINE_BITS/2-1:0];
    end
  end

  assign ray = ray_rd_data;

  assign box_valid = s4_valid && (s4_kind == FETCH_NODE);
  assign box_in = '{
          slot: s4_slot,
          wide: s4_wide,
          node: s4_line,
          origin: ray.rec.origin,
          dir: ray.rec.dir,
          rcp: ray.rec.rcp,
          tmin: ray.rec.tmin,
          t_best: ray.t_best
      };

  assign tri_valid = s4_valid && (s4_kind == FETCH_TRI);
  assign tri_in = '{slot: s4_slot, tris: tri_line_t'(s4_line), tri_mask: s4_tri_mask, ray: ray};

  // The reserved bytes of a motion record are not read.
  /* verilator lint_off UNUSEDSIGNAL */
  motion_inst_t motion_line;
  /* verilator lint_on UNUSEDSIGNAL */

  assign motion_line = motion_inst_t'(s4_line);

  assign xform_valid = s4_valid && (s4_kind == FETCH_INST);
  assign xform_in = '{
          slot: s4_slot,
          inst: motion_line.inst,
          motion: s4_motion,
          matrix1: s4_motion ? motion_line.matrix1 : '0,
          ray_time: ray_rd_time,
          inst_id: s4_inst_id,
          origin: ray.rec.origin,
          dir: ray.rec.dir,
          tmin: ray.rec.tmin,
          flags: ray.rec.flags,
          mask: ray.rec.mask
      };

  assign err_valid = s3_valid && s3_error;
  assign err = '{slot: s3.slot, status: s3_status, line: s3.line};

  // CREDITS
  // A credit is taken when a line leaves S2, so a line never waits in S3 or S4.

  logic [Pipes-1:0] credit_return;
  credit_t [Pipes-1:0] credit_depth;

  assign credit_return = {xform_credit, tri_credit, box_credit};
  assign credit_depth = {
    credit_t'(CFG.xform_fifo_depth), credit_t'(CFG.tri_fifo_depth), credit_t'(CFG.box_fifo_depth)
  };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int p = 0; p < Pipes; p++) credits[p] <= credit_depth[p];
    end else begin
      for (int p = 0; p < Pipes; p++) begin
        credits[p] <= credits[p] + credit_t'(credit_return[p])
            - credit_t'(s2_go && !s2_error && (int'(s2.kind) == p));
      end
    end
  end

  // STATUS

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      perf_hit  <= 1'b0;
      perf_miss <= 1'b0;
    end else begin
      perf_hit  <= s1_fire && s1_hit;
      perf_miss <= s1_fire && !outside && !tag_hit;
    end
  end

  // S3 keeps the whole request for simplicity, though the mode is read at S2.
  /* verilator lint_off UNUSEDSIGNAL */
  mode_e unused_mode;
  assign unused_mode = s3.mode;
  /* verilator lint_on UNUSEDSIGNAL */

  assign busy = s1_valid || s2_valid || s3_valid || s4_valid || append_valid || mshr_busy
      || replay_busy;

`ifndef SYNTHESIS
  // ASSERTIONS
  // The checks sample rst_n in their disable condition, which is harmless.
  /* verilator lint_off SYNCASYNCNET */

  logic [CreditW-1:0] credits_box;
  logic [CreditW-1:0] credits_tri;
  logic [CreditW-1:0] credits_xform;

  assign credits_box   = credits[FETCH_NODE];
  assign credits_tri   = credits[FETCH_TRI];
  assign credits_xform = credits[FETCH_INST];

  // A line is installed or on a register still taking waiters, never both.
  // The lookup sees the install of this cycle, so a line may be looked up in
  // any state. Records of either kind are never installed, and a record
  // register may coexist with the install of its whole line.
  line_in_one_place :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(s1_valid && s1.kind != FETCH_INST && tag_hit && cam_hit));
  motion_whole_record :
  assert property (@(posedge clk) disable iff (!rst_n)
    s1_valid && s1.motion |-> s1.kind == FETCH_INST && !s1.half);
  no_pick_while_stalled :
  assert property (@(posedge clk) disable iff (!rst_n) pick_fire |-> advance && !(urgent && s1_valid));
  credits_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    credits_box <= credit_t'(CFG.box_fifo_depth) && credits_tri <= credit_t'(CFG.tri_fifo_depth)
        && credits_xform <= credit_t'(CFG.xform_fifo_depth));

  // Credits of each pipe: none taken at zero, none returned at the depth.
  // Single expressions, so the proofs read them as they are.
  logic [Pipes-1:0] credit_take;

  always_comb begin
    for (int p = 0; p < Pipes; p++) credit_take[p] = s2_go && !s2_error && (int'(s2.kind) == p);
  end

  credits_box_not_negative :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(credit_take[FETCH_NODE] && credits_box == '0));
  credits_box_not_over_depth :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(credit_return[FETCH_NODE] && !credit_take[FETCH_NODE]
        && credits_box >= credit_t'(CFG.box_fifo_depth)));
  credits_tri_not_negative :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(credit_take[FETCH_TRI] && credits_tri == '0));
  credits_tri_not_over_depth :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(credit_return[FETCH_TRI] && !credit_take[FETCH_TRI]
        && credits_tri >= credit_t'(CFG.tri_fifo_depth)));
  credits_xform_not_negative :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(credit_take[FETCH_INST] && credits_xform == '0));
  credits_xform_not_over_depth :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(credit_return[FETCH_INST] && !credit_take[FETCH_INST]
        && credits_xform >= credit_t'(CFG.xform_fifo_depth)));
  credit_taken :
  assert property (@(posedge clk) disable iff (!rst_n) s2_go && !s2_error |-> credit_ok);
  handoff_one_pipe :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {box_valid, tri_valid, xform_valid}
  ));
  handoff_known_kind :
  assert property (@(posedge clk) disable iff (!rst_n) handoff |-> s3.kind != 2'd3);
  err_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    err_valid && !err_ready |=> err_valid && $stable(
      err
  ));
  s1_held :
  assert property (@(posedge clk) disable iff (!rst_n) s1_valid && !s1_fire |=> s1_valid && $stable(
      s1
  ));
  s2_held :
  assert property (@(posedge clk) disable iff (!rst_n) s2_valid && !s2_go |=> s2_valid && $stable(
      s2
  ) && $stable(
      s2_first
  ) && $stable(
      s2_error
  ));
  replay_needs_slot :
  assert property (@(posedge clk) disable iff (!rst_n) deliver_take |-> !(s1_fire && s1_to_s2));
  invalidate_idle :
  assert property (@(posedge clk) disable iff (!rst_n) invalidate |-> !busy);

  // COVER POINTS

  c_merge_held_at_first_delivery :
  cover property (@(posedge clk) disable iff (!rst_n) deliver_take && same_line);
  c_miss_beside_urgent :
  cover property (@(posedge clk) disable iff (!rst_n)
    s1_fire && !s1_to_s2 && deliver_take && urgent);
  c_record_hold :
  cover property (@(posedge clk) disable iff (!rst_n)
    data_busy && s2_bypass && !s2_first && start_valid);
  c_record_hit :
  cover property (@(posedge clk) disable iff (!rst_n) s1_fire && s1_hit && s1.kind == FETCH_INST);
  c_motion_hit :
  cover property (@(posedge clk) disable iff (!rst_n) s1_fire && s1_hit && s1.motion);
  c_motion_handoff :
  cover property (@(posedge clk) disable iff (!rst_n) xform_valid && s4_motion);
`endif

endmodule
