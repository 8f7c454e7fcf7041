// Proof harness of the bin buffer with two marked rays and a shadow of the buffer counts.
module xrt_fv_bin
  import xrt_pkg::*;
  import xrt_fp_pkg::*;
#(
    parameter  int BINS  = 4,
    localparam int BIN_W = $clog2(BINS)
) (
    input logic                  clk,
    input logic                  in_valid,
    input logic            [1:0] in_mark,  // the ray is the first or the second followed ray
    input logic            [1:0] origin_x,  // cell of the origin on x, 0 to 3
    input logic                  origin_y,  // cell on y, 0 or 1
    input logic                  slot_ready,
    input logic            [1:0] mode,
    input logic [BIN_SKIP_W-1:0] skip
);

  localparam xrt_cfg_t CFG = '{
      num_slots: 4,
      num_mshr: 4,
      cache_sets: 4,
      cache_ways: 4,
      ring_depth: 16,
      stack_limit: 256,
      express_depth: 4,
      starve_period: 16,
      epoch_rays: 4,
      errlog_depth: 8,
      box_fifo_depth: 32,
      tri_fifo_depth: 64,
      xform_fifo_depth: 48,
      bin_depth: 4
  };
  localparam int DEPTH = int'(CFG.bin_depth);
  localparam int EPOCH = int'(CFG.epoch_rays);
  localparam int COUNT_W = $clog2(DEPTH + 1);
  localparam int LIVE_W = COUNT_W + 1;  // rays in the unit, the output pipeline included
  localparam int TURN_W = 8;  // turns a ray waits, up to 4 x (15 + 4)

  localparam logic [1:0] MARK_NONE = 2'd0;
  localparam logic [1:0] MARK_FIRST = 2'd1;
  localparam logic [1:0] MARK_SECOND = 2'd2;

  // The key reads the origin and the direction. The harness's own bin and
  // the mark ride along and come back with the release.
  typedef struct packed {
    fp32_t [2:0] origin;
    fp32_t [2:0] dir;
    logic [BIN_W-1:0] bin;
    logic [1:0] mark;
  } fv_entry_t;

  // PAYLOADS

  // Origins 0.0, 1.0, 2.0 and 3.0 on x and 0.0 or 1.0 on y, with a cell size
  // of 1, give CELL the bin origin_x and CELL_OCTANT the bin
  // {origin_y, origin_x[0]}. The directions are +0.
  localparam logic [31:0] FP_ONE = 32'h3F80_0000;
  localparam logic [31:0] FP_TWO = 32'h4000_0000;
  localparam logic [31:0] FP_THREE = 32'h4040_0000;

  bin_regs_t regs;
  fv_entry_t in_entry;
  logic [BIN_W-1:0] in_bin;

  always_comb begin
    regs.mode = mode;
    regs.cell_exp = '0;
    regs.skip = skip;
    case (mode)
      2'd1: in_bin = BIN_W'(origin_x);
      2'd2: in_bin = BIN_W'({origin_y, origin_x[0]});
      default: in_bin = '0;
    endcase
    in_entry = '0;
    case (origin_x)
      2'd1: in_entry.origin[0] = FP_ONE;
      2'd2: in_entry.origin[0] = FP_TWO;
      2'd3: in_entry.origin[0] = FP_THREE;
      default: in_entry.origin[0] = '0;
    endcase
    in_entry.origin[1] = origin_y ? FP_ONE : '0;
    in_entry.bin = in_bin;
    in_entry.mark = in_mark;
  end

  // RESET

  logic rst_n;
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  assign rst_n = started;

  // UNIT

  logic claim;
  logic out_valid;
  fv_entry_t out_entry;
  logic perf_written;
  logic perf_turn;

  xrt_bin #(
      .CFG    (CFG),
      .BINS   (BINS),
      .entry_t(fv_entry_t)
  ) u_bin (
      .clk         (clk),
      .rst_n       (rst_n),
      .regs        (regs),
      .in_valid    (in_valid),
      .in_entry    (in_entry),
      .slot_ready  (slot_ready),
      .claim       (claim),
      .out_valid   (out_valid),
      .out_entry   (out_entry),
      .perf_written(perf_written),
      .perf_turn   (perf_turn)
  );

  logic [BIN_W-1:0] out_bin;
  logic out_first;
  logic out_second;

  assign out_bin = out_entry.bin;
  assign out_first = out_valid && out_entry.mark == MARK_FIRST;
  assign out_second = out_valid && out_entry.mark == MARK_SECOND;

  // BUFFER SHADOW
  // The buffer holds every ray offered and not bypassed, until its claim. A
  // claim while the buffer holds nothing releases the ray of the input stage.

  logic stage_h;  // a ray in the input stage
  logic [BIN_W-1:0] stage_bin_h;
  logic [COUNT_W-1:0] held_h;
  logic [COUNT_W:0] claimed_h;  // offered and not yet claimed
  logic bypass;
  logic buffered_claim;
  logic write;

  assign bypass = claim && held_h == '0;
  assign buffered_claim = claim && held_h != '0;
  assign write = stage_h && !bypass;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_h <= 1'b0;
      stage_bin_h <= '0;
      held_h <= '0;
      claimed_h <= '0;
    end else begin
      stage_h <= in_valid;
      stage_bin_h <= in_bin;
      held_h <= held_h + COUNT_W'(write) - COUNT_W'(buffered_claim);
      claimed_h <= claimed_h + (COUNT_W + 1)'(in_valid) - (COUNT_W + 1)'(claim);
    end
  end

  // Claim and write history
  logic claim_d1;
  logic bypass_d1;
  logic buffered_d1;
  logic buffered_d2;
  logic slot_d1;
  logic write_d1;
  logic write_d2;
  logic [BIN_W-1:0] write_bin_d1;
  logic [BIN_W-1:0] write_bin_d2;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      claim_d1 <= 1'b0;
      bypass_d1 <= 1'b0;
      buffered_d1 <= 1'b0;
      buffered_d2 <= 1'b0;
      slot_d1 <= 1'b0;
      write_d1 <= 1'b0;
      write_d2 <= 1'b0;
      write_bin_d1 <= '0;
      write_bin_d2 <= '0;
    end else begin
      claim_d1 <= claim;
      bypass_d1 <= bypass;
      buffered_d1 <= buffered_claim;
      buffered_d2 <= buffered_d1;
      slot_d1 <= slot_ready;
      write_d1 <= write;
      write_d2 <= write_d1;
      write_bin_d1 <= stage_bin_h;
      write_bin_d2 <= write_bin_d1;
    end
  end

  // Turn starts, where the ports show them: a buffered claim after a cycle
  // with a free slot and no claim, since a turn in progress claims in every
  // cycle with a free slot. Its first ray leaves two cycles later.
  logic start_now;
  logic start_d1;
  logic start_seen;

  assign start_now = buffered_claim && !claim_d1 && slot_d1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      start_d1 <= 1'b0;
      start_seen <= 1'b0;
    end else begin
      start_d1 <= start_now;
      start_seen <= start_d1;
    end
  end

  // ENVIRONMENT

  // The caller offers a ray only while fewer than DEPTH are claimed, and
  // nothing in reset.
  logic env_offer_ok;
  assign env_offer_ok = !in_valid || (rst_n && claimed_h < (COUNT_W + 1)'(DEPTH));
  assume property (@(posedge clk) env_offer_ok);

  // Each followed ray is in the unit at most once at a time.
  logic first_in;
  logic second_in;
  logic env_mark_ok;
  assign env_mark_ok = !in_valid || in_mark == MARK_NONE || (in_mark == MARK_FIRST && !first_in)
      || (in_mark == MARK_SECOND && !second_in);
  assume property (@(posedge clk) env_mark_ok);

  // BIN_SKIP, and for the order task also MODE, may be held at their first
  // values.
  logic [BIN_SKIP_W-1:0] skip_first;
  logic [1:0] mode_first;

  always_ff @(posedge clk) begin
    skip_first <= skip;
    mode_first <= mode;
  end

`ifdef FV_BOUND
  // Slots are always free.
  assume property (@(posedge clk) !rst_n || slot_ready);
  assume property (@(posedge clk) !rst_n || skip == skip_first);
`endif
`ifdef FV_FIXED_SKIP
  assume property (@(posedge clk) !rst_n || skip == skip_first);
`endif
`ifdef FV_FIXED_MODE
  assume property (@(posedge clk) !rst_n || mode == mode_first);
`endif

  // PROPERTIES

  // A buffered claim leaves two cycles later and a bypass one cycle later,
  // and nothing else leaves.
  logic latency_ok;
  assign latency_ok = !rst_n || out_valid == (buffered_d2 || bypass_d1);

  // A claim needs a free slot and a ray, and a claim with the buffer empty
  // takes the ray of the input stage.
  logic claim_ok;
  assign claim_ok = !rst_n || !claim || (slot_ready && (held_h != '0 || stage_h));

  // The buffer never holds more than its entries, and every ray offered and
  // not claimed is in the stage or in the buffer.
  logic held_ok;
  assign held_ok = !rst_n || (held_h <= COUNT_W'(DEPTH)
      && claimed_h == (COUNT_W + 1)'(held_h) + (COUNT_W + 1)'(stage_h));

  // A bypass needs no claim in the cycle before.
  logic bypass_ok;
  assign bypass_ok = !rst_n || !bypass || !claim_d1;

  // Performance pulses: once per event, in its cycle or the next one. Turn
  // starts are known from the ports when the slot was free in the cycle
  // before, and any other pulse must be near a buffered claim after a cycle
  // without one.
  logic written_due_h;
  logic turn_due_h;
  logic start_maybe;
  logic start_maybe_d1;
  logic written_ok;
  logic turn_ok;

  assign start_maybe = buffered_claim && !claim_d1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      written_due_h <= 1'b0;
      turn_due_h <= 1'b0;
      start_maybe_d1 <= 1'b0;
    end else begin
      written_due_h <= (written_due_h || write) && !perf_written
          || (written_due_h && write && perf_written);
      turn_due_h <= (turn_due_h || start_now) && !perf_turn || (turn_due_h && start_now && perf_turn);
      start_maybe_d1 <= start_maybe;
    end
  end

  assign written_ok = !rst_n || ((!written_due_h || perf_written)
      && (!perf_written || written_due_h || write));
  assign turn_ok = !rst_n || ((!turn_due_h || perf_turn)
      && (!perf_turn || turn_due_h || start_maybe || start_maybe_d1));

`ifdef FV_FLOW
  assert property (@(posedge clk) latency_ok);
  assert property (@(posedge clk) claim_ok);
  assert property (@(posedge clk) held_ok);
  assert property (@(posedge clk) bypass_ok);
  assert property (@(posedge clk) written_ok);
  assert property (@(posedge clk) turn_ok);
`endif

  // FOLLOWED RAYS
  // The first followed ray is released only while it is in the unit, so
  // exactly once. The second is never released ahead of the first when it
  // was offered into the first's bin while the first was in the unit.
  logic [BIN_W-1:0] first_bin;
  logic second_behind;
  logic order_ok;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      first_in <= 1'b0;
      first_bin <= '0;
      second_in <= 1'b0;
      second_behind <= 1'b0;
    end else begin
      if (out_first) begin
        first_in <= 1'b0;
        second_behind <= 1'b0;
      end
      if (out_second) begin
        second_in <= 1'b0;
        second_behind <= 1'b0;
      end
      if (in_valid && in_mark == MARK_FIRST) begin
        first_in  <= 1'b1;
        first_bin <= in_bin;
      end
      if (in_valid && in_mark == MARK_SECOND) begin
        second_in <= 1'b1;
        second_behind <= first_in && !out_first && first_bin == in_bin;
      end
    end
  end

  assign order_ok = !rst_n || ((!out_first || first_in) && (!out_second || (second_in && !second_behind))
      && (!out_valid || out_entry.mark != 2'd3));

`ifdef FV_ORDER
  assert property (@(posedge clk) order_ok);
`endif

`ifdef FV_BOUND
  // BOUND IN TURNS
  // The first followed ray is p-th in its bin when it is written, with p
  // counted from the rays of its bin still unclaimed then. It must be
  // released within p turns of its bin and p x (BIN_SKIP + BINS) turns in
  // all. Claims of the three cycles from its offer on leave by the third
  // cycle after it, and turns are counted from the cycle it is in its bin.
  logic [LIVE_W-1:0] live_h[BINS];  // rays of each bin in the unit
  logic [1:0] first_age;  // cycles since its offer, up to 3
  logic [LIVE_W-1:0] first_place;
  logic [TURN_W-1:0] first_own;
  logic [TURN_W-1:0] first_all;
  logic same_bin_out;
  logic counted;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int b = 0; b < BINS; b++) live_h[b] <= '0;
    end else begin
      for (int b = 0; b < BINS; b++) begin
        live_h[b] <= live_h[b] + LIVE_W'(in_valid && in_bin == BIN_W'(b))
            - LIVE_W'(out_valid && out_bin == BIN_W'(b));
      end
    end
  end

  assign same_bin_out = out_valid && !out_first && out_bin == first_bin;
  assign counted = start_seen && first_age == 2'd3;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      first_age <= '0;
      first_place <= '0;
      first_own <= '0;
      first_all <= '0;
    end else if (in_valid && in_mark == MARK_FIRST) begin
      first_age <= '0;
      first_place <= live_h[in_bin] - LIVE_W'(out_valid && out_bin == in_bin) + LIVE_W'(1);
      first_own <= '0;
      first_all <= '0;
    end else if (first_in) begin
      if (first_age != 2'd3) first_age <= first_age + 2'd1;
      if (first_age != 2'd3 && same_bin_out) first_place <= first_place - LIVE_W'(1);
      if (counted) begin
        first_all <= first_all + TURN_W'(1);
        if (out_bin == first_bin) first_own <= first_own + TURN_W'(1);
      end
    end
  end

  // Counts with a turn seen in the cycle of the release
  logic [TURN_W-1:0] own_now;
  logic [TURN_W-1:0] all_now;
  logic [TURN_W-1:0] all_limit;
  logic bound_ok;
  logic place_ok;

  assign own_now = first_own + TURN_W'(counted && out_bin == first_bin);
  assign all_now = first_all + TURN_W'(counted);
  assign all_limit = TURN_W'(first_place) * (TURN_W'(skip) + TURN_W'(BINS));
  assign bound_ok = !rst_n || !out_first || first_age != 2'd3
      || (own_now <= TURN_W'(first_place) && all_now <= all_limit);

  // Once the ray is in its bin its place lies within the buffer.
  assign place_ok = !rst_n || !first_in || first_age != 2'd3
      || (first_place != '0 && first_place <= LIVE_W'(DEPTH));

  assert property (@(posedge clk) bound_ok);
  assert property (@(posedge clk) place_ok);
`endif

`ifdef FV_CHECKS
  // UNIT INVARIANTS
  // The properties of this task are the unit's own assertions. k-induction
  // also needs the shadow tied to the unit, and the head held for a turn or
  // a choice tied to the head of its bin, which a stalled slot can leave
  // unread for any number of cycles.
  logic shadow_ok;
  logic heads_ok;

  assign shadow_ok = !rst_n || (held_h == u_bin.held && stage_h == u_bin.stage_valid
      && claimed_h == (COUNT_W + 1)'(held_h) + (COUNT_W + 1)'(stage_h));
  assign heads_ok = !rst_n
      || ((!u_bin.turn_active || u_bin.turn_head == u_bin.head[u_bin.turn_bin])
      && (u_bin.turn_active || u_bin.claimed || !u_bin.choice_valid
          || u_bin.choice_head == u_bin.head[u_bin.choice_bin]));

  assert property (@(posedge clk) shadow_ok);
  assert property (@(posedge clk) heads_ok);
`endif

`ifdef FV_COVER
  // REACHABILITY

  // Counts of the bins two and three cycles back. The release of a buffered
  // claim two cycles back is on the output now, with its bin.
  logic [COUNT_W-1:0] count_d2[BINS];
  logic [COUNT_W-1:0] count_d3[BINS];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int b = 0; b < BINS; b++) begin
        count_d2[b] <= '0;
        count_d3[b] <= '0;
      end
    end else begin
      for (int b = 0; b < BINS; b++) begin
        count_d2[b] <= count_d2[b] + COUNT_W'(write_d2 && write_bin_d2 == BIN_W'(b))
            - COUNT_W'(buffered_d2 && out_bin == BIN_W'(b));
        count_d3[b] <= count_d2[b];
      end
    end
  end

  // A turn ends at the epoch boundary while its bin still holds a ray: the
  // release three cycles back made the count a multiple of EPOCH, the cycle
  // after it had a free slot and no claim, and the bin was not empty then.
  logic [$clog2(EPOCH)-1:0] released_h;
  logic epoch_d1, epoch_d2, epoch_d3;
  logic gap_d1, gap_d2;
  logic [BIN_W-1:0] out_bin_d1;
  logic epoch_end;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      released_h <= '0;
      epoch_d1 <= 1'b0;
      epoch_d2 <= 1'b0;
      epoch_d3 <= 1'b0;
      gap_d1 <= 1'b0;
      gap_d2 <= 1'b0;
      out_bin_d1 <= '0;
    end else begin
      if (claim) released_h <= released_h + 1'b1;
      epoch_d1 <= buffered_claim && released_h == '1;
      epoch_d2 <= epoch_d1;
      epoch_d3 <= epoch_d2;
      gap_d1 <= slot_ready && !claim;
      gap_d2 <= gap_d1;
      out_bin_d1 <= out_bin;
    end
  end

  assign epoch_end = epoch_d3 && gap_d2 && count_d2[out_bin_d1] != '0;

  // A turn goes to a bin that held fewer rays than another bin when the
  // choice was made, which only the skip rule does.
  logic override_seen;
  always_comb begin
    override_seen = 1'b0;
    for (int b = 0; b < BINS; b++) begin
      if (start_seen && count_d3[b] > count_d3[out_bin]) override_seen = 1'b1;
    end
  end

  cover property (@(posedge clk) rst_n && epoch_end);
  cover property (@(posedge clk) rst_n && override_seen);
  cover property (@(posedge clk) rst_n && held_h == COUNT_W'(DEPTH));
  cover property (@(posedge clk) rst_n && bypass);
  cover property (@(posedge clk) rst_n && stage_h && held_h == '0 && claim_d1 && slot_ready);
`endif

endmodule

`ifndef SYNTHESIS
// Random stimulus within the harness assumptions, so that the properties
// also run as concurrent assertions in simulation.
module tb_fv_bin;
  import xrt_pkg::*;

  localparam int CYCLES = 40000;

  logic clk = 1'b0;
  logic in_valid = 1'b0;
  logic [1:0] in_mark = '0;
  logic [1:0] origin_x = '0;
  logic origin_y = 1'b0;
  logic slot_ready = 1'b0;
  logic [1:0] mode = '0;
  logic [BIN_SKIP_W-1:0] skip = '0;
  int rate;
  int slot_rate;

  always #5 clk = !clk;

  xrt_fv_bin harness (
      .clk       (clk),
      .in_valid  (in_valid),
      .in_mark   (in_mark),
      .origin_x  (origin_x),
      .origin_y  (origin_y),
      .slot_ready(slot_ready),
      .mode      (mode),
      .skip      (skip)
  );

  initial begin
    skip = 4'($urandom);
    rate = 50;
    slot_rate = 50;
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(posedge clk);
      #1;
      if (cycle % 2000 == 0) begin
        rate = $urandom_range(100, 10);
        slot_rate = $urandom_range(100, 5);
      end
      in_valid = harness.rst_n && harness.claimed_h < 4 && $urandom_range(99) < rate;
      in_mark = 2'($urandom_range(2));
      if (in_mark == 2'd1 && harness.first_in) in_mark = 2'd0;
      if (in_mark == 2'd2 && harness.second_in) in_mark = 2'd0;
      origin_x = 2'($urandom);
      origin_y = 1'($urandom);
      if ($urandom_range(99) < 3) mode = 2'($urandom);
`ifdef FV_BOUND
      slot_ready = 1'b1;
`else
      slot_ready = $urandom_range(99) < slot_rate;
      if ($urandom_range(199) == 0) skip = 4'($urandom);
`endif
    end
    $display("PASS tb_fv_bin");
    $finish;
  end

endmodule
`endif
