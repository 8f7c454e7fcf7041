// Checks xrt_intake screening, bin release, world-ray constants, slot allocation and flow control.
module tb_intake #(
    parameter bit SMALL_CONFIG = 1'b0
);
  import xrt_pkg::*;
  import xrt_fp_pkg::*;

  import "DPI-C" function void intake_seed(longint unsigned seed);
  import "DPI-C" function void intake_unique_tags(int on);
  import "DPI-C" function int intake_live(int id);
  import "DPI-C" function int intake_directed_count();
  import "DPI-C" function int intake_make_directed(int index);
  import "DPI-C" function int intake_make_good();
  import "DPI-C" function int intake_make_random();
  import "DPI-C" function int unsigned ray_origin(
    int id,
    int axis
  );
  import "DPI-C" function int unsigned ray_dir(
    int id,
    int axis
  );
  import "DPI-C" function int unsigned ray_tmin(int id);
  import "DPI-C" function int unsigned ray_tmax(int id);
  import "DPI-C" function int unsigned ray_time(int id);
  import "DPI-C" function int unsigned ray_w0(int id);
  import "DPI-C" function int unsigned ray_flags(int id);
  import "DPI-C" function int unsigned ray_mask(int id);
  import "DPI-C" function int unsigned ray_root(int id);
  import "DPI-C" function int unsigned ray_tag(int id);
  import "DPI-C" function int ray_status(int id);
  import "DPI-C" function longint unsigned ray_rcp(
    int id,
    int axis
  );
  import "DPI-C" function int ray_kx(int id);
  import "DPI-C" function int ray_ky(int id);
  import "DPI-C" function int ray_kz(int id);
  import "DPI-C" function int unsigned ray_shear_x(int id);
  import "DPI-C" function int unsigned ray_shear_y(int id);
  import "DPI-C" function longint unsigned ray_shear_z(int id);

  localparam xrt_cfg_t CFG = SMALL_CONFIG ? XRT_CFG_SMALL : XRT_CFG_DEFAULT;
  localparam int NUM_SLOTS = int'(CFG.num_slots);
  localparam int BIN_DEPTH = int'(CFG.bin_depth);
  localparam int BIN_CLAIM_W = $clog2(CFG.bin_depth + 1);
  localparam int RETIRE_DEPTH = 8;
  localparam int EPOCH_RAYS = int'(CFG.epoch_rays);
  // A buffered ray's release claim is at most this many cycles ahead of its
  // world record: two to the release register, the allocate stage, and the
  // record register.
  localparam int RELEASE_WINDOW = 2 + FP_RCP_LAT + 1 + XF_MUL_LAT + 1 + 1;
  localparam longint unsigned SEED = 64'h1A7A_CE00_0000_0002;
  localparam int RANDOM_RAYS = 20_000;
  localparam int BINNED_RAYS = 20_000;
  localparam int REGS_PERIOD = 1_500;  // accepted rays between bin register changes
  localparam int FULL_RAYS = NUM_SLOTS + BIN_DEPTH + 40;
  localparam int QUIET_CYCLES = 60;
  localparam int DRAIN_LIMIT = 200_000;

  logic clk;
  logic rst_n;
  logic ray_valid;
  logic ray_ready;
  ray_req_t ray;
  logic enable;
  bin_regs_t bin_regs;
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
  logic [SLOT_W:0] slots_in_use;
  logic [BIN_CLAIM_W-1:0] bin_claimed;
  logic perf_accepted;
  logic perf_bin_written;
  logic perf_bin_turn;

  xrt_intake #(
      .CFG(CFG),
      .ray_req_t(ray_req_t)
  ) dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .ray_valid       (ray_valid),
      .ray_ready       (ray_ready),
      .ray             (ray),
      .enable          (enable),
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
      .perf_accepted   (perf_accepted),
      .perf_bin_written(perf_bin_written),
      .perf_bin_turn   (perf_bin_turn)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // SCOREBOARD STATE
  int unsigned passed = 0;
  int unsigned failed = 0;
  int good_ids[$];  // accepted good rays waiting for their world record
  int new_ids[$];  // allocated rays waiting on the new-ray port
  slot_t new_slots[$];
  int retire_ids[$];
  // With binning the rays leave in bin order, so each world record waits for
  // its new ray, whose tag names the ray.
  bit by_tag;
  ray_rec_t record_recs[$];
  ray_time_t record_times[$];
  int unreleased;  // accepted rays neither retired by screening nor written to a slot
  int retire_claims;
  bit screen_valid;  // the ray accepted in the previous cycle
  bit screen_good;
  int unsigned since_reset;
  int unsigned good_total;
  int unsigned written_total;
  int unsigned turn_total;
  int unsigned reordered;  // new rays that overtook an older waiting ray
  int unsigned stalled;  // cycles a presented ray has waited
  bit slot_free[2**SLOT_W];
  slot_t held[$];  // allocated slots the testbench may free
  int presented_id;
  bit presenting;
  bit pending_free_valid;
  slot_t pending_free_slot;
  int unsigned accepted_total;
  int unsigned perf_total;
  int unsigned time_retired;
  longint unsigned cycle_count;
  longint unsigned accept_cycle;

  // settings of the driver
  int present_percent = 100;
  int free_percent = 0;
  int new_ready_percent = 100;
  int retire_ready_percent = 100;
  int ray_source = 0;  // 0 random mix, 1 good only
  int directed_next = 0;
  bit forced_free = 1'b0;
  slot_t forced_slot;

  task automatic fail(string message);
    failed++;
    if (failed <= 30) begin
      $display("FAIL at cycle %0d: %s", cycle_count, message);
    end
  endtask

  function automatic void model_reset();
    good_ids.delete();
    new_ids.delete();
    new_slots.delete();
    retire_ids.delete();
    record_recs.delete();
    record_times.delete();
    held.delete();
    unreleased = 0;
    retire_claims = 0;
    screen_valid = 1'b0;
    screen_good = 1'b0;
    for (int s = 0; s < 2 ** SLOT_W; s++) begin
      slot_free[s] = s < NUM_SLOTS;
    end
    pending_free_valid = 1'b0;
    presenting = 1'b0;
  endfunction

  function automatic int lowest_free();
    for (int s = 0; s < NUM_SLOTS; s++) begin
      if (slot_free[s]) begin
        return s;
      end
    end
    return -1;
  endfunction

  // CHECKS
  task automatic check_record(input int id, input ray_rec_t rec, input ray_time_t times,
                              output bit ok);
    ok = 1'b1;
    for (int a = 0; a < 3; a++) begin
      if (rec.origin[a] !== ray_origin(
              id, a
          ) || rec.dir[a] !== ray_dir(
              id, a
          ) || rec.rcp[a] !== xf_t'(ray_rcp(
              id, a
          ))) begin
        fail($sformatf(
             "ray %0d axis %0d: origin %h dir %h rcp %h, expected rcp %h",
             id,
             a,
             rec.origin[a],
             rec.dir[a],
             rec.rcp[a],
             ray_rcp(
                 id, a
             )
             ));
        ok = 1'b0;
      end
    end
    if (int'(rec.kx) != ray_kx(
            id
        ) || int'(rec.ky) != ray_ky(
            id
        ) || int'(rec.kz) != ray_kz(
            id
        )) begin
      fail($sformatf(
           "ray %0d axes %0d %0d %0d, expected %0d %0d %0d",
           id,
           rec.kx,
           rec.ky,
           rec.kz,
           ray_kx(
               id
           ),
           ray_ky(
               id
           ),
           ray_kz(
               id
           )
           ));
      ok = 1'b0;
    end
    if (rec.shear_x !== ray_shear_x(
            id
        ) || rec.shear_y !== ray_shear_y(
            id
        ) || rec.shear_z !== xf_t'(ray_shear_z(
            id
        ))) begin
      fail($sformatf(
           "ray %0d dir %h %h %h shear %h %h %h, expected %h %h %h",
           id,
           rec.dir[0],
           rec.dir[1],
           rec.dir[2],
           rec.shear_x,
           rec.shear_y,
           rec.shear_z,
           ray_shear_x(
               id
           ),
           ray_shear_y(
               id
           ),
           ray_shear_z(
               id
           )
           ));
      ok = 1'b0;
    end
    if (rec.tmin !== ray_tmin(
            id
        ) || rec.flags !== ray_flags_t'(ray_flags(
            id
        )) || rec.mask !== 8'(ray_mask(
            id
        )) || rec.inst_flags !== '0) begin
      fail($sformatf("ray %0d tmin, flags, mask or instance flags differ", id));
      ok = 1'b0;
    end
    if (times.ray_time !== ray_time(id) || times.w0 !== ray_w0(id)) begin
      fail($sformatf(
           "ray %0d time %h w0 %h, expected time %h w0 %h",
           id,
           times.ray_time,
           times.w0,
           ray_time(
               id
           ),
           ray_w0(
               id
           )
           ));
      ok = 1'b0;
    end
  endtask

  task automatic check_world();
    int id;
    int expected_slot;
    bit ok;
    bit record_ok;
    expected_slot = lowest_free();
    ok = 1'b1;
    if (expected_slot < 0 || int'(world_wr.slot) != expected_slot) begin
      fail($sformatf("world record got slot %0d, lowest free is %0d", world_wr.slot, expected_slot
           ));
      ok = 1'b0;
    end
    if (by_tag) begin
      new_slots.push_back(world_wr.slot);
      record_recs.push_back(world_wr.rec);
      record_times.push_back(world_wr.ray_time);
    end else begin
      if (good_ids.size() == 0) begin
        fail("world record without an accepted good ray");
        return;
      end
      id = good_ids.pop_front();
      check_record(id, world_wr.rec, world_wr.ray_time, record_ok);
      if (record_ok && ok) begin
        passed++;
      end
      new_ids.push_back(id);
      new_slots.push_back(world_wr.slot);
    end
    if (expected_slot >= 0) begin
      slot_free[world_wr.slot] = 1'b0;
      held.push_back(world_wr.slot);
    end
  endtask

  function automatic int waiting_index(tag_t tag);
    foreach (good_ids[i]) begin
      if (tag_t'(ray_tag(good_ids[i])) == tag) begin
        return i;
      end
    end
    return -1;
  endfunction

  // Slot, root, flags and interval of the new ray against ray id
  function automatic bit new_fields_match(int id, slot_t slot);
    return new_ray.slot === slot && new_ray.root === ray_root(id) &&
        new_ray.flags === ray_flags_t'(ray_flags(id)) && new_ray.tmin === ray_tmin(id) &&
        new_ray.tmax === ray_tmax(id);
  endfunction

  // The new ray names the ray of the oldest unmatched world record.
  task automatic check_new_by_tag();
    int index;
    int id;
    slot_t slot;
    ray_rec_t rec;
    ray_time_t times;
    bit ok;
    if (new_slots.size() == 0) begin
      fail("new ray without a world record");
      return;
    end
    slot  = new_slots.pop_front();
    rec   = record_recs.pop_front();
    times = record_times.pop_front();
    index = waiting_index(new_ray.tag);
    if (index < 0) begin
      fail($sformatf("new ray with tag %h matches no waiting ray", new_ray.tag));
      return;
    end
    id = good_ids[index];
    good_ids.delete(index);
    if (index != 0) begin
      reordered++;
    end
    if (intake_live(id) == 0) begin
      fail($sformatf("ray %0d waited past the reference ring", id));
      return;
    end
    check_record(id, rec, times, ok);
    if (!new_fields_match(id, slot)) begin
      fail($sformatf(
           "new ray %0d: slot %0d, expected slot %0d, or root, flags or interval differ",
           id,
           new_ray.slot,
           slot
           ));
      ok = 1'b0;
    end
    if (ok) begin
      passed++;
    end
  endtask

  task automatic check_new();
    int id;
    slot_t slot;
    if (by_tag) begin
      check_new_by_tag();
      return;
    end
    if (new_ids.size() == 0) begin
      fail("new ray without a world record");
      return;
    end
    id   = new_ids.pop_front();
    slot = new_slots.pop_front();
    if (new_ray.tag !== tag_t'(ray_tag(id)) || !new_fields_match(id, slot)) begin
      fail($sformatf(
           "new ray %0d: slot %0d tag %h, expected slot %0d tag %h",
           id,
           new_ray.slot,
           new_ray.tag,
           slot,
           ray_tag(
               id
           )
           ));
    end else begin
      passed++;
    end
  endtask

  task automatic check_retire();
    int id;
    if (retire_ids.size() == 0) begin
      fail("retire without a bad ray");
      return;
    end
    id = retire_ids.pop_front();
    if (retire.tag !== tag_t'(ray_tag(id)) || int'(retire.status) != ray_status(id)) begin
      fail($sformatf(
           "retire of ray %0d: tag %h status %0d, expected tag %h status %0d",
           id,
           retire.tag,
           retire.status,
           ray_tag(
               id
           ),
           ray_status(
               id
           )
           ));
    end else begin
      passed++;
    end
    if (retire.status == ST_BAD_TIME) begin
      time_retired++;
    end
  endtask

  // ray_ready from the claim rule, and the buffer claims within the rays
  // between acceptance and their world record
  task automatic check_claims();
    bit expected_ready;
    expected_ready = since_reset != 0 && enable && 32'(bin_claimed) < BIN_DEPTH &&
        retire_claims < RETIRE_DEPTH;
    if (ray_ready !== expected_ready) begin
      fail($sformatf(
           "ray_ready %b with %0d buffer claims and %0d retire claims",
           ray_ready,
           bin_claimed,
           retire_claims
           ));
    end
    if (int'(bin_claimed) > unreleased || int'(bin_claimed) + RELEASE_WINDOW < unreleased ||
        32'(bin_claimed) > BIN_DEPTH) begin
      fail($sformatf("bin_claimed %0d with %0d rays unreleased", bin_claimed, unreleased));
    end
  endtask

  // MONITOR
  // Samples the cycle that ends at this edge. A free takes effect after its
  // edge, so the one of the previous edge is applied after the allocation check.
  initial begin
    forever begin
      @(posedge clk);
      monitor();
    end
  end

  task automatic monitor();
    cycle_count++;
    if (!rst_n) begin
      since_reset = 0;
      if (ray_ready) begin
        fail("ray_ready high in reset");
      end
    end else begin
      check_claims();
      since_reset++;
      if (screen_valid) begin
        if (screen_good) begin
          retire_claims--;
        end else begin
          unreleased--;
        end
      end
      screen_valid = 1'b0;
      if (world_wr_valid) begin
        unreleased--;
      end
      if (retire_valid && retire_ready) begin
        retire_claims--;
      end
      if (perf_bin_written) begin
        written_total++;
      end
      if (perf_bin_turn) begin
        turn_total++;
      end
      if (world_wr_valid) begin
        check_world();
      end
      if (pending_free_valid) begin
        slot_free[pending_free_slot] = 1'b1;
      end
      pending_free_valid = free_valid;
      pending_free_slot  = free_slot;

      if (new_valid && new_ready) begin
        check_new();
      end
      if (retire_valid && retire_ready) begin
        check_retire();
      end
      if (perf_accepted) begin
        perf_total++;
      end
      stalled = (ray_valid && !ray_ready) ? stalled + 1 : 0;
      if (stalled > DRAIN_LIMIT) begin
        $fatal(1, "ray not accepted in %0d cycles, %0d mismatches before", stalled, failed);
      end
      if (ray_valid && ray_ready) begin
        if (!presenting) begin
          fail("accepted a ray that was not presented");
        end
        if (!enable) begin
          fail("accepted a ray while disabled");
        end
        accepted_total++;
        accept_cycle = cycle_count;
        unreleased++;
        retire_claims++;
        screen_valid = 1'b1;
        screen_good  = ray_status(presented_id) == int'(ST_MISS);
        if (screen_good) begin
          if (by_tag && waiting_index(ray.tag) >= 0) begin
            fail($sformatf("stimulus reused tag %h of a waiting ray", ray.tag));
          end
          good_ids.push_back(presented_id);
          good_total++;
        end else begin
          retire_ids.push_back(presented_id);
        end
        presenting = 1'b0;
      end
    end
  endtask

  // DRIVER
  function automatic ray_req_t ray_of(int id);
    ray_req_t value;
    for (int a = 0; a < 3; a++) begin
      value.origin[a] = ray_origin(id, a);
      value.dir[a] = ray_dir(id, a);
    end
    value.tmin = ray_tmin(id);
    value.tmax = ray_tmax(id);
    value.ray_time = ray_time(id);
    value.flags = ray_flags_t'(ray_flags(id));
    value.mask = 8'(ray_mask(id));
    value.tlas_root = ray_root(id);
    value.tag = tag_t'(ray_tag(id));
    return value;
  endfunction

  function automatic int next_ray();
    if (directed_next < intake_directed_count()) begin
      directed_next++;
      return intake_make_directed(directed_next - 1);
    end
    return (ray_source == 1) ? intake_make_good() : intake_make_random();
  endfunction

  task automatic drive();
    @(negedge clk);
    if (!presenting && $urandom_range(99) < present_percent) begin
      presented_id = next_ray();
      presenting   = 1'b1;
    end
    ray_valid = presenting;
    ray = presenting ? ray_of(presented_id) : ray_req_t'({$urandom(), $urandom()});

    new_ready = $urandom_range(99) < new_ready_percent;
    retire_ready = $urandom_range(99) < retire_ready_percent;

    free_valid = 1'b0;
    free_slot = slot_t'($urandom());
    if (forced_free) begin
      int index[$];
      index = held.find_first_index(s) with (s == forced_slot);
      forced_free = 1'b0;
      if (index.size() == 0) begin
        fail($sformatf("slot %0d is not held", forced_slot));
      end else begin
        held.delete(index[0]);
        free_valid = 1'b1;
        free_slot  = forced_slot;
      end
    end else if (held.size() != 0 && $urandom_range(99) < free_percent) begin
      int pick;
      pick = $urandom_range(held.size() - 1);
      free_valid = 1'b1;
      free_slot = held[pick];
      held.delete(pick);
    end
  endtask

  task automatic free_now(slot_t slot);
    forced_free = 1'b1;
    forced_slot = slot;
    drive();
  endtask

  function automatic int outputs_due();
    return good_ids.size() + new_ids.size() + new_slots.size() + retire_ids.size();
  endfunction

  task automatic drive_while_presenting();
    int waited;
    waited = 0;
    while (presenting && waited < DRAIN_LIMIT) begin
      drive();
      waited++;
    end
    if (presenting) begin
      fail("presented ray never accepted");
    end
  endtask

  // Buffered rays leave only as slots are freed, so the wait runs until every
  // output has appeared, within a limit. The last cycles free nothing, so a
  // free driven last has been sampled before slots_in_use is compared with
  // the held slots.
  task automatic wait_quiet();
    int saved_present;
    int saved_free;
    int waited;
    saved_present = present_percent;
    saved_free = free_percent;
    present_percent = 0;
    drive_while_presenting();
    waited = 0;
    while (outputs_due() != 0 && waited < DRAIN_LIMIT) begin
      drive();
      waited++;
    end
    repeat (QUIET_CYCLES) begin
      drive();
    end
    free_percent = 0;
    repeat (2) begin
      drive();
    end
    present_percent = saved_present;
    free_percent = saved_free;
    if (outputs_due() != 0) begin
      fail($sformatf(
           "outputs missing: %0d world, %0d new, %0d retire",
           good_ids.size(),
           new_ids.size() + new_slots.size(),
           retire_ids.size()
           ));
    end
    if (bin_claimed != '0 || unreleased != 0) begin
      fail($sformatf("bin_claimed %0d, %0d rays unreleased when quiet", bin_claimed, unreleased));
    end
  endtask

  task automatic free_all();
    int saved_free;
    int saved_present;
    int waited;
    saved_free = free_percent;
    saved_present = present_percent;
    free_percent = 100;
    present_percent = 0;
    drive_while_presenting();
    repeat (QUIET_CYCLES) begin
      drive();
    end
    waited = 0;
    while ((held.size() != 0 || outputs_due() != 0) && waited < DRAIN_LIMIT) begin
      drive();
      waited++;
    end
    free_percent = saved_free;
    present_percent = saved_present;
    wait_quiet();
  endtask

  // Every slot held and every buffer entry taken by a ray written into it
  task automatic check_full(int unsigned written_before);
    if (held.size() != NUM_SLOTS || !presenting || ray_ready) begin
      fail($sformatf("full slots: %0d held, ready %0b", held.size(), ray_ready));
    end
    if (int'(slots_in_use) != NUM_SLOTS) begin
      fail($sformatf("slots_in_use %0d with every slot held", slots_in_use));
    end
    if (int'(bin_claimed) != BIN_DEPTH || unreleased != BIN_DEPTH) begin
      fail($sformatf(
           "full buffer: bin_claimed %0d, %0d rays unreleased, depth %0d",
           bin_claimed,
           unreleased,
           BIN_DEPTH
           ));
    end
    if (written_total - written_before < BIN_DEPTH) begin
      fail($sformatf(
           "%0d rays written into a full buffer of %0d", written_total - written_before, BIN_DEPTH
           ));
    end
  endtask

  // A turn releases at most one epoch of rays.
  task automatic check_drain_turns(int unsigned turns_before);
    if (turn_total - turns_before < (BIN_DEPTH + EPOCH_RAYS - 1) / EPOCH_RAYS) begin
      fail($sformatf("full buffer drained in %0d turns", turn_total - turns_before));
    end
  endtask

  function automatic void random_bin_regs();
    logic signed [CELL_EXP_W-1:0] exponents[8] = '{
        -8'sd128,
        -8'sd4,
        8'sd0,
        8'sd0,
        8'sd3,
        8'sd6,
        8'sd7,
        8'sd127
    };
    logic [1:0] modes[5] = '{BIN_CELL, BIN_CELL, BIN_CELL_OCTANT, BIN_OFF, 2'd3};
    bin_regs.mode = modes[$urandom_range(4)];
    bin_regs.cell_exp = exponents[$urandom_range(7)];
    bin_regs.skip = BIN_SKIP_W'($urandom_range(15));
  endfunction

  // Slots come back at once and the new-ray port is slow, so releases wait
  // for new-ray FIFO places and the buffer fills.
  task automatic new_port_backpressure(int rays);
    int target;
    free_percent = 100;
    ray_source = 1;
    new_ready_percent = 25;
    present_percent = 100;
    target = int'(accepted_total) + rays;
    while (int'(accepted_total) < target) begin
      drive();
    end
    wait_quiet();
    free_all();
    ray_source = 0;
  endtask

  task automatic reset_in_traffic(int rays);
    int target;
    free_percent = 20;
    new_ready_percent = 50;
    repeat (500) begin
      drive();
    end
    @(negedge clk);
    rst_n = 1'b0;
    free_valid = 1'b0;
    repeat (3) @(negedge clk);
    model_reset();
    ray_valid = 1'b0;
    accepted_total = 0;
    perf_total = 0;
    rst_n = 1'b1;
    target = int'(accepted_total) + rays;
    while (int'(accepted_total) < target) begin
      drive();
    end
    wait_quiet();
    free_all();
    if (slots_in_use != '0) begin
      fail($sformatf("slots_in_use %0d after every slot was freed", slots_in_use));
    end
    if (perf_total != accepted_total) begin
      fail($sformatf("perf_accepted counted %0d of %0d rays", perf_total, accepted_total));
    end
  endtask

  // SEQUENCE
  initial begin
    int target;
    int next_change;
    int unsigned written_before;
    int unsigned turns_before;
    intake_seed(SEED);
    model_reset();
    cycle_count = 0;
    accepted_total = 0;
    perf_total = 0;
    time_retired = 0;
    good_total = 0;
    written_total = 0;
    turn_total = 0;
    reordered = 0;
    stalled = 0;
    rst_n = 1'b0;
    enable = 1'b1;
    ray_valid = 1'b0;
    ray = '0;
    new_ready = 1'b1;
    retire_ready = 1'b1;
    free_valid = 1'b0;
    free_slot = '0;

    // ARRIVAL ORDER
    // With one bin the buffer releases in arrival order.
    by_tag = 1'b0;
    intake_unique_tags(0);
    bin_regs.mode = BIN_OFF;
    bin_regs.cell_exp = BIN_CELL_EXP_RESET;
    bin_regs.skip = BIN_SKIP_RESET;

    // a ray presented while in reset and in the first cycle after it
    repeat (3) drive();
    @(negedge clk);
    rst_n = 1'b1;
    presented_id = intake_make_good();
    presenting = 1'b1;
    ray_valid = 1'b1;
    ray = ray_of(presented_id);
    target = int'(cycle_count) + 2;
    @(negedge clk);
    @(negedge clk);
    if (presenting || accept_cycle != longint'(target)) begin
      fail("ray presented after reset was not accepted at the second edge");
    end
    ray_valid = 1'b0;

    // screening vectors and random mix with backpressure and frees
    free_percent = 30;
    new_ready_percent = 70;
    retire_ready_percent = 60;
    present_percent = 90;
    target = int'(accepted_total) + RANDOM_RAYS;
    while (int'(accepted_total) < target) begin
      drive();
    end
    wait_quiet();
    if (int'(slots_in_use) != held.size()) begin
      fail($sformatf("slots_in_use %0d, %0d slots held", slots_in_use, held.size()));
    end
    free_all();

    // every slot and buffer entry taken in order, then backpressure
    free_percent = 0;
    ray_source = 1;
    new_ready_percent = 100;
    present_percent = 100;
    written_before = written_total;
    repeat (FULL_RAYS * 2) begin
      drive();
    end
    check_full(written_before);

    // freed slots come back lowest first
    free_now(slot_t'(NUM_SLOTS - 3));
    free_now(slot_t'(5));
    free_now(slot_t'(NUM_SLOTS / 2 + 1));
    repeat (QUIET_CYCLES) begin
      drive();
    end
    if (held.size() != NUM_SLOTS || ray_ready) begin
      fail("freed slots were not reused");
    end
    turns_before = turn_total;
    free_all();
    check_drain_turns(turns_before);
    ray_source = 0;

    // disabled intake accepts nothing
    enable = 1'b0;
    present_percent = 100;
    repeat (QUIET_CYCLES) begin
      drive();
    end
    enable = 1'b1;
    wait_quiet();

    new_port_backpressure(2000);

    // reset in mid-traffic, then traffic again
    reset_in_traffic(3000);

    // BINNED RELEASE
    // Rays leave in bin order, so world records are matched to rays by the
    // tag of their new ray, and waiting rays have distinct tags. The bin
    // registers change under traffic.
    by_tag = 1'b1;
    intake_unique_tags(1);
    bin_regs.mode = BIN_CELL;
    bin_regs.cell_exp = 8'sd0;
    bin_regs.skip = BIN_SKIP_RESET;
    free_percent = 30;
    new_ready_percent = 70;
    retire_ready_percent = 60;
    present_percent = 90;
    target = int'(accepted_total) + BINNED_RAYS;
    next_change = int'(accepted_total) + REGS_PERIOD;
    while (int'(accepted_total) < target) begin
      drive();
      if (int'(accepted_total) >= next_change) begin
        random_bin_regs();
        next_change += REGS_PERIOD;
      end
    end
    wait_quiet();
    if (int'(slots_in_use) != held.size()) begin
      fail($sformatf("slots_in_use %0d, %0d slots held", slots_in_use, held.size()));
    end
    free_all();

    // a full buffer over few bins, then drained
    bin_regs.mode = BIN_CELL;
    bin_regs.cell_exp = 8'sd7;
    bin_regs.skip = BIN_SKIP_W'($urandom_range(15));
    free_percent = 0;
    ray_source = 1;
    new_ready_percent = 100;
    present_percent = 100;
    written_before = written_total;
    repeat (FULL_RAYS * 2) begin
      drive();
    end
    check_full(written_before);
    turns_before = turn_total;
    free_all();
    check_drain_turns(turns_before);
    if (reordered == 0) begin
      fail("binned rays left in arrival order");
    end
    ray_source = 0;

    // slots freed slowly, so the buffer stays full under a random mix
    bin_regs.mode = BIN_CELL_OCTANT;
    bin_regs.cell_exp = 8'sd3;
    bin_regs.skip = '0;
    free_percent = 5;
    new_ready_percent = 60;
    present_percent = 100;
    target = int'(accepted_total) + 5000;
    while (int'(accepted_total) < target) begin
      drive();
    end
    wait_quiet();
    free_all();

    new_port_backpressure(2000);

    // reset with rays in the buffer
    reset_in_traffic(3000);

    // MODE 3 keys like OFF
    by_tag = 1'b0;
    intake_unique_tags(0);
    bin_regs.mode = 2'd3;
    bin_regs.cell_exp = -8'sd2;
    bin_regs.skip = 4'd1;
    free_percent = 30;
    new_ready_percent = 70;
    present_percent = 90;
    target = int'(accepted_total) + 3000;
    while (int'(accepted_total) < target) begin
      drive();
    end
    wait_quiet();
    free_all();

    if (time_retired == 0) begin
      fail("no ray was retired with BAD_TIME");
    end
    if (written_total == 0 || turn_total == 0 || written_total > good_total ||
        turn_total > written_total) begin
      fail($sformatf(
           "%0d rays written into the buffer and %0d turns for %0d good rays",
           written_total,
           turn_total,
           good_total
           ));
    end

    $display(
        "intake: %0d passed, %0d failed, %0d BAD_TIME, %0d good, %0d buffered, %0d turns, %0d reordered",
        passed, failed, time_retired, good_total, written_total, turn_total, reordered);
    if (failed != 0) begin
      $fatal(1, "intake mismatches");
    end
    $finish;
  end

endmodule
