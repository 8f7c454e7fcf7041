// Self-checking testbench of the node fetch unit behind the memory port.
module tb_fetch;
  import xrt_pkg::*;

`ifdef FETCH_TB_DEFAULT
  localparam xrt_cfg_t CFG = XRT_CFG_DEFAULT;
`else
  localparam xrt_cfg_t CFG = XRT_CFG_SMALL;
`endif

  localparam int Slots = CFG.num_slots;
  localparam int Regs = CFG.num_mshr;
  localparam int CacheLines = CFG.cache_sets * CFG.cache_ways;
  localparam int Pipes = 3;
  localparam addr_t WindowBase = 48'h0012_3456_7880;
  localparam int MaxLines = 4096;  // model arrays cover line numbers below this
  localparam int DrainLimit = 200000;

  // CLOCK AND RESET

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = !clk;

  // DUT

  logic [LINE_W:0] window_lines;
  logic invalidate;
  logic pick_valid;
  logic pick_ready;
  fetch_req_t pick;
  logic ray_rd_valid;
  slot_t ray_rd_slot;
  mode_e ray_rd_mode;
  pipe_ray_t ray_rd_data;
  ray_time_t ray_rd_time;
  logic box_valid;
  box_in_t box_in;
  logic box_credit;
  logic tri_valid;
  tri_in_t tri_in;
  logic tri_credit;
  logic xform_valid;
  xform_in_t xform_in;
  logic xform_credit;
  logic err_valid;
  logic err_ready;
  fetch_err_t err;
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
  logic fetch_busy;
  logic perf_hit;
  logic perf_miss;
  logic fill_r_valid;
  beat_data_t fill_r_data;
  logic fill_r_error;
  logic fill_ar_ready;
  logic spill_ready;
  logic spill_b_valid;
  logic spill_b_error;
  logic outstanding;
  axi_req_t axi_req;
  axi_rsp_t axi_rsp;

  xrt_fetch #(
      .CFG(CFG)
  ) u_fetch (
      .clk         (clk),
      .rst_n       (rst_n),
      .window_lines(window_lines),
      .invalidate  (invalidate),
      .pick_valid  (pick_valid),
      .pick_ready  (pick_ready),
      .pick        (pick),
      .ray_rd_valid(ray_rd_valid),
      .ray_rd_slot (ray_rd_slot),
      .ray_rd_mode (ray_rd_mode),
      .ray_rd_data (ray_rd_data),
      .ray_rd_time (ray_rd_time),
      .box_valid   (box_valid),
      .box_in      (box_in),
      .box_credit  (box_credit),
      .tri_valid   (tri_valid),
      .tri_in      (tri_in),
      .tri_credit  (tri_credit),
      .xform_valid (xform_valid),
      .xform_in    (xform_in),
      .xform_credit(xform_credit),
      .err_valid   (err_valid),
      .err_ready   (err_ready),
      .err         (err),
      .ar_valid    (node_ar_valid),
      .ar_ready    (node_ar_ready),
      .ar_id       (node_ar_id),
      .ar_line     (node_ar_line),
      .ar_record   (node_ar_record),
      .ar_half     (node_ar_half),
      .r_valid     (node_r_valid),
      .r_id        (node_r_id),
      .r_data      (node_r_data),
      .r_error     (node_r_error),
      .r_last      (node_r_last),
      .busy        (fetch_busy),
      .perf_hit    (perf_hit),
      .perf_miss   (perf_miss)
  );

  xrt_mem_port #(
      .CFG(CFG)
  ) u_mem_port (
      .clk          (clk),
      .rst_n        (rst_n),
      .window_base  (WindowBase),
      .window_lines (window_lines),
      .spill_base   (WindowBase),
      .node_ar_valid(node_ar_valid),
      .node_ar_ready(node_ar_ready),
      .node_ar_id   (node_ar_id),
      .node_ar_line (node_ar_line),
      .node_ar_record(node_ar_record),
      .node_ar_half (node_ar_half),
      .node_r_valid (node_r_valid),
      .node_r_id    (node_r_id),
      .node_r_data  (node_r_data),
      .node_r_error (node_r_error),
      .node_r_last  (node_r_last),
      .fill_ar_valid(1'b0),
      .fill_ar_ready(fill_ar_ready),
      .fill_ar_slot ('0),
      .fill_ar_block('0),
      .fill_r_valid (fill_r_valid),
      .fill_r_data  (fill_r_data),
      .fill_r_error (fill_r_error),
      .spill_valid  (1'b0),
      .spill_ready  (spill_ready),
      .spill_slot   ('0),
      .spill_block  ('0),
      .spill_data   ('0),
      .spill_b_valid(spill_b_valid),
      .spill_b_error(spill_b_error),
      .outstanding  (outstanding),
      .axi_req      (axi_req),
      .axi_rsp      (axi_rsp)
  );

  // REFERENCE CONTENTS

  function automatic logic [31:0] mix(logic [31:0] value);
    logic [31:0] x;
    x = value;
    x = x ^ (x >> 16);
    x = x * 32'h7FEB_352D;
    x = x ^ (x >> 15);
    x = x * 32'h846C_A68B;
    x = x ^ (x >> 16);
    return x;
  endfunction

  function automatic line_data_t line_value(line_t line, int epoch);
    line_data_t value;
    for (int w = 0; w < LINE_BITS / 32; w++) begin
      value[w*32+:32] = mix({line[22:0], 5'(w), 4'(epoch)} ^ 32'h5bd1_e995);
    end
    return value;
  endfunction

  function automatic pipe_ray_t ray_value(slot_t slot, mode_e mode);
    logic [((($bits(pipe_ray_t) + 31) / 32) * 32)-1:0] bits;
    for (int w = 0; w < ($bits(pipe_ray_t) + 31) / 32; w++) begin
      bits[w*32+:32] = mix({8'h3c, slot, 7'(w), 1'(mode), 8'h11});
    end
    return pipe_ray_t'(bits[$bits(pipe_ray_t)-1:0]);
  endfunction

  function automatic ray_time_t time_value(slot_t slot);
    return '{ray_time: mix({16'h71e5, 8'(slot), 8'h01}), w0: mix({16'h71e5, 8'(slot), 8'h02})};
  endfunction

  // TEST KNOBS

  string test_name;
  int line_space;  // picks draw lines below this
  int outside_pct;  // picks outside the window
  int pick_pct;
  int picks_total;
  int ar_ready_pct;
  int latency_min;
  int latency_max;
  int error_pct;  // bursts with an error beat
  int error_beat_zero;  // error always on the first beat
  int beat_pct;  // R beat offered in a cycle
  int credit_delay_max;
  int err_ready_pct;
  int inst_pct;
  int motion_pct;  // instance picks that name a motion record
  int hold_r;  // R beats held back until released
  int invalidate_every;  // picks between idle invalidates, 0 for none
  int reset_at;  // cycle of a reset under traffic, 0 for none
  int error_line;  // the next read of this line fails, -1 for none
  int error_line_beat;  // beat of that read that carries the error
  int err_ready_force;  // -1 random, else the value of err_ready
  int credit_hold;  // credits are kept back while set

  // MODEL STATE

  int cycle;
  int debug;
  int errors;
  int epoch;
  int picks_issued;
  int random_issued;
  int picks_done;
  int picks_since_invalidate;
  logic draining;
  logic want_invalidate;

  fetch_req_t forced[$];  // directed picks, issued ahead of random ones
  logic slot_busy[Slots];
  fetch_req_t slot_req[Slots];
  int slot_time[Slots];

  // A line is read whole (part 0) or as one of its record halves (part 1 +
  // half). A motion record (part 3) is read whole as well, so the memory side
  // sees the same burst as for part 0 and books both under part 0.
  localparam int Parts = 3;
  localparam int MotionPart = 3;

  typedef struct {
    int id;
    line_t line;
    int part;
    int beat;  // next column of the line to send
    int last_beat;
    int ready_time;
    logic error;
    int error_beat;
    logic hold;
    logic hold_last;  // beats before the last may go
  } burst_t;

  burst_t bursts[$];
  logic id_open[Regs];
  int line_open[MaxLines][Parts];  // bursts in flight for the line
  logic line_waiting[MaxLines][Parts];  // completed clean burst not yet delivered
  int record_reads;
  int whole_reads[MaxLines];  // line-sized reads, node and motion alike
  typedef struct {
    line_t line;
    int part;
    int done_time;
    int first_end;  // first AXI_READ end of the line after the burst, 0 before it
  } failed_read_t;

  failed_read_t failed_reads[$];
  int reads_open;
  int reads_open_max;
  int ar_count;

  int credit_due[Pipes][$];
  int credits_used[Pipes];
  int credit_limit[Pipes];

  int delivered_pipe[Pipes];
  int ended_window;
  int ended_axi;
  int ended_axi_motion;
  int ended_axi_other;
  int hit_count;
  int miss_count;

  // Directed timing checks
  int watch_line;
  int watch_done_time;
  int watch_delivered;
  int watch_limit;
  int inst_line;  // line whose instance waiter is timed, -1 for none
  int inst_delivered;

  function automatic void fail(string message);
    errors++;
    $display("%0d: ERROR %s", cycle, message);
  endfunction

  function automatic int pipe_of(fetch_kind_e kind);
    return (kind == FETCH_NODE) ? 0 : (kind == FETCH_TRI) ? 1 : 2;
  endfunction

  // Instance records are read as their own half or line and never share a
  // read with a lookup of another kind.
  function automatic int part_of(fetch_req_t req);
    if (req.kind == FETCH_INST) return req.motion ? MotionPart : 1 + int'(req.half);
    return 0;
  endfunction

  function automatic int read_of(int part);
    return (part == MotionPart) ? 0 : part;
  endfunction

  // Lookups in flight that need a whole-line read of a line: node or
  // triangle lookups count as one kind and motion lookups as the other.
  function automatic int whole_kinds(line_t line);
    logic line_kind;
    logic motion_kind;
    line_kind   = 1'b0;
    motion_kind = 1'b0;
    for (int s = 0; s < Slots; s++) begin
      if (slot_busy[s] && slot_req[s].line == line) begin
        if (part_of(slot_req[s]) == 0) line_kind = 1'b1;
        if (part_of(slot_req[s]) == MotionPart) motion_kind = 1'b1;
      end
    end
    return int'(line_kind) + int'(motion_kind);
  endfunction

  // DELIVERY CHECKS

  function automatic void complete(slot_t slot, int pipe);
    fetch_req_t req;
    if (int'(slot) >= Slots || !slot_busy[slot]) begin
      fail($sformatf("delivery to slot %0d that has no pick in flight", slot));
      return;
    end
    req = slot_req[slot];
    if (pipe_of(req.kind) != pipe) fail($sformatf("slot %0d delivered to pipe %0d", slot, pipe));
    if ({1'b0, req.line} >= window_lines)
      fail($sformatf("slot %0d line outside window delivered", slot));
    if (int'(req.line) < MaxLines) line_waiting[req.line][read_of(part_of(req))] = 1'b0;
    if (int'(req.line) == watch_line && watch_delivered == 0 && watch_done_time > 0) begin
      watch_delivered = cycle;
      if (cycle - watch_done_time > watch_limit) begin
        fail($sformatf(
             "line %0d delivered %0d cycles after its last beat, limit %0d",
             req.line,
             cycle - watch_done_time,
             watch_limit
             ));
      end
    end
    if (pipe == 2 && int'(req.line) == inst_line && inst_delivered == 0) inst_delivered = cycle;
    credits_used[pipe]++;
    if (credits_used[pipe] > credit_limit[pipe])
      fail($sformatf("pipe %0d handed a line without a credit", pipe));
    credit_due[pipe].push_back(cycle + $urandom_range(1, credit_delay_max));
    delivered_pipe[pipe]++;
    slot_busy[slot] = 1'b0;
    picks_done++;
  endfunction

  function automatic void check_box();
    fetch_req_t req;
    pipe_ray_t  ray;
    req = slot_req[box_in.slot];
    ray = ray_value(box_in.slot, req.mode);
    if (box_in.node != line_value(req.line, epoch))
      fail($sformatf("box line %0d data wrong, slot %0d", req.line, box_in.slot));
    if (box_in.wide != req.wide)
      fail($sformatf("box line %0d format %0d, slot %0d asked for %0d", req.line, box_in.wide,
                     box_in.slot, req.wide));
    if (box_in.origin != ray.rec.origin || box_in.rcp != ray.rec.rcp || box_in.tmin != ray.rec.tmin
        || box_in.t_best != ray.t_best)
      fail($sformatf("box ray record wrong, slot %0d", box_in.slot));
  endfunction

  function automatic void check_tri();
    fetch_req_t req;
    req = slot_req[tri_in.slot];
    if (tri_in.tris != tri_line_t'(line_value(req.line, epoch)))
      fail($sformatf("triangle line %0d data wrong, slot %0d", req.line, tri_in.slot));
    if (tri_in.tri_mask != req.tri_mask)
      fail($sformatf("triangle mask wrong, slot %0d", tri_in.slot));
    if (tri_in.ray != ray_value(tri_in.slot, req.mode))
      fail($sformatf("triangle ray record wrong, slot %0d", tri_in.slot));
  endfunction

  function automatic void check_xform();
    fetch_req_t req;
    pipe_ray_t ray;
    line_data_t data;
    inst_t inst;
    req  = slot_req[xform_in.slot];
    ray  = ray_value(xform_in.slot, req.mode);
    data = line_value(req.line, epoch);
    if (req.motion) begin
      // Bytes 0-63 are the record with M0, bytes 64-111 are M1
      inst = inst_t'(data[511:0]);
      if (xform_in.matrix1 != data[895:512] || !xform_in.motion)
        fail($sformatf("motion record %0d M1 wrong, slot %0d", req.line, xform_in.slot));
      if (xform_in.inst_id != {req.line[28:0], 1'b0})
        fail($sformatf("motion record index wrong, slot %0d", xform_in.slot));
    end else begin
      inst = req.half ? inst_t'(data[LINE_BITS-1:LINE_BITS/2]) : inst_t'(data[LINE_BITS/2-1:0]);
      if (xform_in.matrix1 != '0 || xform_in.motion)
        fail($sformatf("static record %0d.%0d marked as motion, slot %0d", req.line, req.half,
                       xform_in.slot));
      if (xform_in.inst_id != {req.line[INST_W-2:0], req.half})
        fail($sformatf("instance index wrong, slot %0d", xform_in.slot));
    end
    if (xform_in.inst != inst)
      fail($sformatf("instance record %0d.%0d wrong, slot %0d", req.line, req.half, xform_in.slot));
    if (xform_in.ray_time != time_value(xform_in.slot))
      fail($sformatf("ray time wrong, slot %0d", xform_in.slot));
    if (xform_in.origin != ray.rec.origin || xform_in.dir != ray.rec.dir || xform_in.tmin != ray.rec.tmin
        || xform_in.flags != ray.rec.flags || xform_in.mask != ray.rec.mask)
      fail($sformatf("instance ray wrong, slot %0d", xform_in.slot));
  endfunction

  function automatic void check_err();
    fetch_req_t req;
    if (int'(err.slot) >= Slots || !slot_busy[err.slot]) begin
      fail($sformatf("ray end for slot %0d that has no pick in flight", err.slot));
      return;
    end
    req = slot_req[err.slot];
    if (err.line != req.line)
      fail($sformatf("ray end line %0d, slot %0d asked for %0d", err.line, err.slot, req.line));
    if (err.status == ST_WINDOW) begin
      if ({1'b0, req.line} < window_lines)
        fail($sformatf("WINDOW end for line %0d inside the window", req.line));
      ended_window++;
    end else if (err.status == ST_AXI_READ) begin
      // The ray may have joined any failed read of its line that had not
      // started ending its waiters when the ray was picked.
      logic legal;
      int   oldest;
      legal  = 1'b0;
      oldest = -1;
      for (int i = 0; i < failed_reads.size(); i++) begin
        if (failed_reads[i].line == req.line && failed_reads[i].part == read_of(part_of(req))
            && failed_reads[i].done_time < cycle) begin
          if (failed_reads[i].first_end == 0 || failed_reads[i].first_end >= slot_time[err.slot])
            legal = 1'b1;
          if (failed_reads[i].first_end == 0 && oldest < 0) oldest = i;
        end
      end
      if (oldest >= 0) failed_reads[oldest].first_end = cycle;
      if (!legal)
        fail($sformatf(
             "AXI_READ end of slot %0d with no failed read of line %0d it could have joined",
             err.slot,
             req.line
             ));
      ended_axi++;
      if (req.kind == FETCH_INST && req.motion) ended_axi_motion++;
      else ended_axi_other++;
    end else begin
      fail($sformatf("ray end with status %0d", err.status));
    end
    slot_busy[err.slot] = 1'b0;
    picks_done++;
  endfunction

  // SCHEDULER, PIPES AND MEMORY MODEL

  function automatic int idle_slot();
    int start;
    start = $urandom_range(0, Slots - 1);
    for (int i = 0; i < Slots; i++) begin
      int s;
      s = (start + i) % Slots;
      if (!slot_busy[s] && !(pick_valid && int'(pick.slot) == s)) return s;
    end
    return -1;
  endfunction

  function automatic fetch_req_t random_pick(int slot);
    fetch_req_t req;
    int roll;
    req.slot = slot_t'(slot);
    req.mode = mode_e'($urandom_range(0, 1));
    roll = $urandom_range(0, 99);
    req.kind = (roll < inst_pct) ? FETCH_INST : (roll < inst_pct + (100 - inst_pct) / 2) ? FETCH_NODE : FETCH_TRI;
    req.wide = (req.kind == FETCH_NODE) && ($urandom_range(0, 1) == 1);
    req.half = 1'($urandom_range(0, 1));
    req.motion = (req.kind == FETCH_INST) && ($urandom_range(0, 99) < motion_pct);
    if (req.motion) req.half = 1'b0;
    req.tri_mask = 2'($urandom_range(0, 3));
    if ($urandom_range(0, 99) < outside_pct) begin
      req.line = ($urandom_range(0, 3) == 0) ? '1 :
          line_t'(int'(window_lines) + $urandom_range(0, 7));
    end else begin
      req.line = line_t'($urandom_range(0, line_space - 1));
    end
    return req;
  endfunction

  function automatic void reset_model();
    for (int s = 0; s < Slots; s++) slot_busy[s] = 1'b0;
    for (int l = 0; l < MaxLines; l++) begin
      for (int p = 0; p < Parts; p++) begin
        line_open[l][p] = 0;
        line_waiting[l][p] = 1'b0;
      end
    end
    for (int i = 0; i < Regs; i++) id_open[i] = 1'b0;
    bursts.delete();
    failed_reads.delete();
    forced.delete();
    for (int p = 0; p < Pipes; p++) begin
      credit_due[p].delete();
      credits_used[p] = 0;
    end
    reads_open = 0;
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      pick_valid <= 1'b0;
      pick <= '0;
      axi_rsp <= '0;
      err_ready <= 1'b0;
      box_credit <= 1'b0;
      tri_credit <= 1'b0;
      xform_credit <= 1'b0;
    end else begin
      // Hand-offs and ray ends seen at this edge
      if (box_valid) begin
        if (slot_busy[box_in.slot]) check_box();
        complete(box_in.slot, 0);
      end
      if (tri_valid) begin
        if (slot_busy[tri_in.slot]) check_tri();
        complete(tri_in.slot, 1);
      end
      if (xform_valid) begin
        if (slot_busy[xform_in.slot]) check_xform();
        complete(xform_in.slot, 2);
      end
      if (err_valid && err_ready) check_err();
      if (int'(box_valid) + int'(tri_valid) + int'(xform_valid) > 1)
        fail("more than one hand-off in a cycle");
      if (perf_hit) hit_count++;
      if (perf_miss) miss_count++;

      // Picks
      if (pick_valid && pick_ready) begin
        slot_busy[pick.slot] = 1'b1;
        slot_req[pick.slot]  = pick;
        slot_time[pick.slot] = cycle;
        picks_issued++;
        picks_since_invalidate++;
      end
      if (!pick_valid || pick_ready) begin
        int slot;
        slot = idle_slot();
        if (forced.size() > 0 && slot >= 0) begin
          fetch_req_t req;
          req = forced.pop_front();
          req.slot = slot_t'(slot);
          pick_valid <= 1'b1;
          pick <= req;
        end else if (!draining && !want_invalidate && random_issued < picks_total
            && slot >= 0 && $urandom_range(
                0, 99
            ) < pick_pct) begin
          pick_valid <= 1'b1;
          pick <= random_pick(slot);
          random_issued++;
        end else begin
          pick_valid <= 1'b0;
        end
      end

      // Credits come back after a random delay, one per pipe a cycle
      box_credit   <= 1'b0;
      tri_credit   <= 1'b0;
      xform_credit <= 1'b0;
      for (int p = 0; p < Pipes; p++) begin
        if (credit_hold == 0 && credit_due[p].size() > 0 && credit_due[p][0] <= cycle) begin
          void'(credit_due[p].pop_front());
          credits_used[p]--;
          if (p == 0) box_credit <= 1'b1;
          if (p == 1) tri_credit <= 1'b1;
          if (p == 2) xform_credit <= 1'b1;
        end
      end
      err_ready <= (err_ready_force >= 0) ? 1'(err_ready_force) : $urandom_range(
          0, 99
      ) < err_ready_pct;

      // AR channel
      if (axi_req.ar_valid && axi_rsp.ar_ready) begin
        burst_t burst;
        logic [ADDR_W-1:0] offset;
        logic record;
        offset = axi_req.ar.addr - WindowBase;
        record = axi_req.ar.len == 8'd1;
        burst.id = int'(axi_req.ar.id);
        burst.line = line_t'(offset >> 7);
        burst.part = record ? 1 + int'(offset[6]) : 0;
        burst.beat = record ? 2 * int'(offset[6]) : 0;
        burst.last_beat = record ? burst.beat + 1 : BEATS_PER_LINE - 1;
        burst.ready_time = cycle + $urandom_range(latency_min, latency_max);
        burst.error = $urandom_range(0, 99) < error_pct;
        burst.error_beat = error_beat_zero != 0 ? burst.beat : $urandom_range(
            burst.beat, burst.last_beat
        );
        burst.hold = hold_r != 0;
        burst.hold_last = 1'b0;
        if (int'(burst.line) == error_line) begin
          burst.error = 1'b1;
          burst.error_beat = burst.beat + error_line_beat;
          if (burst.error_beat > burst.last_beat) burst.error_beat = burst.last_beat;
          error_line = -1;
        end
        ar_count++;
        if (record) record_reads++;
        else if (int'(burst.line) < MaxLines) whole_reads[burst.line]++;
        if (axi_req.ar.addr < WindowBase || (record ? offset[5:0] != '0 : offset[6:0] != '0)
            || int'(burst.line) >= MaxLines || {1'b0, burst.line} >= window_lines)
          fail($sformatf("AR address %h outside the window or misaligned", axi_req.ar.addr));
        else begin
          // A line may have a node read and a motion record read at once.
          if (line_open[burst.line][burst.part] + int'(line_waiting[burst.line][burst.part])
              >= (record ? 1 : whole_kinds(burst.line)))
            fail($sformatf(
                 "second read of line %0d part %0d while its miss register is live",
                 burst.line,
                 burst.part
                 ));
          line_open[burst.line][burst.part]++;
        end
        if (record) begin
          // A record read must serve an instance lookup of that half.
          logic wanted;
          wanted = 1'b0;
          for (int s = 0; s < Slots; s++) begin
            if (slot_busy[s] && slot_req[s].kind == FETCH_INST && slot_req[s].line == burst.line
                && part_of(slot_req[s]) == burst.part)
              wanted = 1'b1;
          end
          if (!wanted)
            fail($sformatf("record read of line %0d part %0d that no lookup asked for", burst.line,
                           burst.part));
        end else if (int'(burst.line) < MaxLines && whole_kinds(burst.line) == 0) begin
          fail($sformatf("line read of line %0d that no lookup asked for", burst.line));
        end
        if (!(axi_req.ar.len == 8'd3 || axi_req.ar.len == 8'd1) || axi_req.ar.size != 3'd5
            || axi_req.ar.burst != AXI_BURST_INCR || axi_req.ar.cache != 4'b0011
            || axi_req.ar.prot != 3'b000)
          fail("AR attributes wrong");
        if (burst.id >= Regs || id_open[burst.id])
          fail($sformatf("AR ID %0d reused or out of range", burst.id));
        else id_open[burst.id] = 1'b1;
        bursts.push_back(burst);
        if (debug) $display("%0d: AR id %0d line %0d", cycle, burst.id, burst.line);
        reads_open++;
        if (reads_open > reads_open_max) reads_open_max = reads_open;
        if (reads_open > Regs) fail("more node reads outstanding than miss registers");
      end
      axi_rsp.ar_ready <= $urandom_range(0, 99) < ar_ready_pct;

      // R channel: a random burst whose latency has passed sends its next beat
      axi_rsp.r_valid  <= 1'b0;
      if (axi_rsp.r_valid && !axi_req.r_ready) fail("R beat refused");
      if ($urandom_range(0, 99) < beat_pct) begin
        int ready[$];
        ready.delete();
        for (int i = 0; i < bursts.size(); i++) begin
          if (bursts[i].ready_time <= cycle && !bursts[i].hold
              && !(bursts[i].hold_last && bursts[i].beat == bursts[i].last_beat))
            ready.push_back(i);
        end
        if (ready.size() > 0) begin
          int pick_index;
          burst_t burst;
          logic bad;
          beat_data_t data;
          pick_index = ready[$urandom_range(0, ready.size()-1)];
          burst = bursts[pick_index];
          bad = burst.error && (burst.beat == burst.error_beat || $urandom_range(0, 3) == 0);
          data = line_value(burst.line, epoch) [burst.beat*BEAT_BITS+:BEAT_BITS];
          if (bad) data = ~data;
          if (debug)
            $display(
                "%0d: R id %0d line %0d beat %0d bad %0d",
                cycle,
                burst.id,
                burst.line,
                burst.beat,
                bad
            );
          axi_rsp.r_valid <= 1'b1;
          axi_rsp.r.id <= 8'(burst.id);
          axi_rsp.r.data <= data;
          axi_rsp.r.resp <= bad ? 2'b10 : AXI_RESP_OKAY;
          axi_rsp.r.last <= burst.beat == burst.last_beat;
          if (burst.beat == burst.last_beat) begin
            id_open[burst.id] = 1'b0;
            line_open[burst.line][burst.part]--;
            reads_open--;
            // The end is visible to the unit from the next cycle.
            if (burst.error)
              failed_reads.push_back(
                  '{line: burst.line, part: burst.part, done_time: cycle, first_end: 0}
              );
            else line_waiting[burst.line][burst.part] = 1'b1;
            if (int'(burst.line) == watch_line) watch_done_time = cycle + 1;
            bursts.delete(pick_index);
          end else begin
            bursts[pick_index].beat++;
            bursts[pick_index].ready_time = cycle + $urandom_range(0, 2);
          end
        end
      end
    end
  end

  // RAY STORE STUB
  // Data follows a read by two cycles and is garbage without one.

  logic ray_rd_stage_valid;
  slot_t ray_rd_stage_slot;
  mode_e ray_rd_stage_mode;

  always @(posedge clk) begin
    ray_rd_stage_valid <= ray_rd_valid;
    ray_rd_stage_slot  <= ray_rd_slot;
    ray_rd_stage_mode  <= ray_rd_mode;
    if (ray_rd_stage_valid) ray_rd_time <= time_value(ray_rd_stage_slot);
    else ray_rd_time <= '{ray_time: $urandom, w0: $urandom};
    if (ray_rd_stage_valid) ray_rd_data <= ray_value(ray_rd_stage_slot, ray_rd_stage_mode);
    else
      ray_rd_data <= pipe_ray_t'({
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom
      });
  end

  // COVERAGE OF THE DIRECTED CASES

  int cover_victim_hit;
  int cover_install_line;
  int cover_steal;
  int cover_same_line;
  int cover_append_forward;
  int cover_inst_jump;
  int cover_overflow;
  int cover_overflow_release;
  int cover_error_walk;
  int cover_column_blocked;
  int cover_error_same_line;
  int cover_stalled_replay;
  int cover_inst_at_start;
  int cover_record_merge;
  int cover_record_same_line;
  int cover_record_hold;
  int cover_record_error_walk;
  int cover_record_hit;
  int cover_record_install;
  int cover_miss_beside_urgent;
  int cover_motion_merge;
  int cover_motion_hit;
  int cover_motion_install;
  int cover_motion_error_walk;
  int cover_collision;  // a beat wrote the column a replay row read wanted
  int cover_format_hit[2];  // node lines from a hit, by format
  int cover_format_replay[2];  // node lines from a replay, by format
  int cover_format_join;  // a node lookup joined a register whose first waiter has the other format
  logic register_wide[Regs];  // format of the first waiter of each register
  int overflow_max;

  always @(posedge clk) begin
    if (rst_n) begin
      if (u_fetch.install_valid && u_fetch.s1_fire && u_fetch.s1.line[$clog2(
              CFG.cache_sets
          )-1:0] == u_fetch.s2.line[$clog2(
              CFG.cache_sets
          )-1:0] && u_fetch.u_tags.raw_match[u_fetch.victim_way] &&
              u_fetch.s1.line != u_fetch.s2.line)
        cover_victim_hit++;
      if (u_fetch.install_valid && u_fetch.s1_fire && u_fetch.s1.line == u_fetch.s2.line)
        cover_install_line++;
      if (u_fetch.deliver_take && u_fetch.deliver_urgent && u_fetch.s1_valid) cover_steal++;
      if (u_fetch.deliver_take && u_fetch.same_line) cover_same_line++;
      if (u_fetch.deliver_take && u_fetch.u_replay.append_here) cover_append_forward++;
      if (u_fetch.start_take && u_fetch.u_mshr.has_inst[u_fetch.start_index] && !$onehot(u_fetch.u_mshr.queued))
        cover_inst_jump++;
      if (u_fetch.u_replay.overflow_push) cover_overflow++;
      if (u_fetch.overflow_take) cover_overflow_release++;
      if (u_fetch.deliver_take && u_fetch.deliver_error && u_fetch.deliver_first)
        cover_error_walk++;
      if (u_fetch.fill_want != '0 && u_fetch.fill_issued != u_fetch.fill_want)
        cover_column_blocked++;
      if (u_fetch.s1_fire && u_fetch.s2_valid && u_fetch.s2_first && u_fetch.s2_error
          && u_fetch.s1.line == u_fetch.s2.line)
        cover_error_same_line++;
      if (!u_fetch.advance && u_fetch.deliver_valid && u_fetch.deliver_first)
        cover_stalled_replay++;
      if (u_fetch.start_take && u_fetch.append_valid && !u_fetch.append_overflow
          && u_fetch.append_req.kind == FETCH_INST && u_fetch.append_index == u_fetch.start_index)
        cover_inst_at_start++;
      if (u_fetch.append_valid && !u_fetch.append_overflow && !u_fetch.append_alloc
          && u_fetch.append_req.kind == FETCH_INST)
        cover_record_merge++;
      if (u_fetch.deliver_take && u_fetch.same_line && u_fetch.deliver_bypass)
        cover_record_same_line++;
      if (u_fetch.data_busy && u_fetch.s2_bypass && !u_fetch.s2_first && u_fetch.start_valid)
        cover_record_hold++;
      if (u_fetch.deliver_take && u_fetch.deliver_error && u_fetch.deliver_bypass)
        cover_record_error_walk++;
      if (u_fetch.s1_fire && u_fetch.s1_hit && u_fetch.s1.kind == FETCH_INST) cover_record_hit++;
      if (u_fetch.s1_fire && u_fetch.install_valid && u_fetch.s1.kind == FETCH_INST
          && u_fetch.s1.line == u_fetch.s2.line)
        cover_record_install++;
      if (u_fetch.s1_fire && !u_fetch.s1_to_s2 && u_fetch.deliver_take && u_fetch.urgent)
        cover_miss_beside_urgent++;
      if (u_fetch.append_valid && !u_fetch.append_overflow && !u_fetch.append_alloc
          && u_fetch.append_req.kind == FETCH_INST && u_fetch.append_req.motion)
        cover_motion_merge++;
      if (u_fetch.s1_fire && u_fetch.s1_hit && u_fetch.s1.kind == FETCH_INST && u_fetch.s1.motion)
        cover_motion_hit++;
      if (u_fetch.s1_fire && u_fetch.install_valid && u_fetch.s1.kind == FETCH_INST
          && u_fetch.s1.motion && u_fetch.s1.line == u_fetch.s2.line)
        cover_motion_install++;
      if (u_fetch.deliver_take && u_fetch.deliver_error && u_fetch.deliver_bypass
          && u_fetch.deliver.motion)
        cover_motion_error_walk++;
      if (u_fetch.u_mshr.r_stage_valid
          && u_fetch.fill_want[u_fetch.u_mshr.r_stage_beat]
          && u_fetch.fill_row != u_fetch.u_mshr.r_stage_id)
        cover_collision++;
      if (u_fetch.s2_go && !u_fetch.s2_error && u_fetch.s2.kind == FETCH_NODE) begin
        if (u_fetch.s2_replay) cover_format_replay[u_fetch.s2.wide]++;
        else cover_format_hit[u_fetch.s2.wide]++;
      end
      if (u_fetch.append_valid && !u_fetch.append_overflow && u_fetch.append_alloc)
        register_wide[u_fetch.append_index] = u_fetch.append_req.wide;
      if (u_fetch.append_valid && !u_fetch.append_overflow && !u_fetch.append_alloc
          && u_fetch.append_req.kind == FETCH_NODE
          && u_fetch.append_req.wide != register_wide[u_fetch.append_index])
        cover_format_join++;
      if (int'(u_fetch.u_replay.overflow_count) > overflow_max)
        overflow_max = int'(u_fetch.u_replay.overflow_count);
    end
  end

  // CYCLE WATCHDOG
  // A run that neither accepts a pick nor completes one for this long has
  // hung, so it stops here instead of at the wall-clock limit.
  localparam int WatchdogCycles = 100000;
  int quiet_cycles;
  int last_done;

  always @(posedge clk) begin
    if (!rst_n || (pick_valid && pick_ready) || picks_done != last_done) quiet_cycles <= 0;
    else quiet_cycles <= quiet_cycles + 1;
    last_done <= picks_done;
    if (quiet_cycles > WatchdogCycles) begin
      $display("%0d: stuck with S1 %0d S2 %0d S3 %0d, credits %0d %0d %0d, delivery %0d, picks %0d of %0d",
               cycle, u_fetch.s1_valid, u_fetch.s2_valid, u_fetch.s3_valid, u_fetch.credits[0],
               u_fetch.credits[1], u_fetch.credits[2], u_fetch.deliver_valid, picks_done, picks_issued);
      $fatal(1, "%0d: cycle watchdog, no pick accepted or completed for %0d cycles", cycle,
             WatchdogCycles);
    end
  end

  // CHECKS OF RESET BEHAVIOUR

  always @(posedge clk) begin
    // The first edge applies the reset to flops that start at random values.
    if (!rst_n && cycle > 0 && (pick_ready || box_valid || tri_valid || xform_valid || err_valid || node_ar_valid
        || axi_req.ar_valid || axi_req.r_ready || axi_req.b_ready || node_ar_ready))
      fail("valid or ready output high during reset");
  end

  // TEST SEQUENCES

  task automatic set_defaults();
    line_space       = 3 * CacheLines;
    outside_pct      = 3;
    pick_pct         = 70;
    picks_total      = 20000;
    ar_ready_pct     = 70;
    latency_min      = 1;
    latency_max      = 40;
    error_pct        = 5;
    error_beat_zero  = 0;
    beat_pct         = 80;
    credit_delay_max = 40;
    err_ready_pct    = 70;
    inst_pct         = 20;
    motion_pct       = 40;
    hold_r           = 0;
    invalidate_every = 0;
    reset_at         = 0;
    watch_line       = -1;
    watch_limit      = 0;
    error_line       = -1;
    error_line_beat  = 0;
    err_ready_force  = -1;
    credit_hold      = 0;
  endtask

  task automatic apply_reset();
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    reset_model();
    picks_done = picks_issued;
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  task automatic wait_idle(int limit);
    int waited;
    waited = 0;
    while (picks_done != picks_issued || forced.size() > 0 || pick_valid || fetch_busy || outstanding) begin
      @(posedge clk);
      waited++;
      if (waited > limit) begin
        fail($sformatf(
             "no progress: %0d picks of %0d done, busy %0d, outstanding %0d",
             picks_done,
             picks_issued,
             fetch_busy,
             outstanding
             ));
        return;
      end
    end
  endtask

  task automatic do_invalidate();
    @(posedge clk);
    invalidate <= 1'b1;
    @(posedge clk);
    invalidate <= 1'b0;
    epoch++;
    picks_since_invalidate = 0;
  endtask

  task automatic release_held();
    for (int i = 0; i < bursts.size(); i++) bursts[i].hold = 1'b0;
  endtask

  function automatic void force_pick(int line, fetch_kind_e kind, logic wide = 1'b0);
    fetch_req_t req;
    req = '0;
    req.mode = MODE_TLAS;
    req.kind = kind;
    req.wide = wide;
    req.line = line_t'(line);
    req.tri_mask = 2'b11;
    forced.push_back(req);
  endfunction

  function automatic void force_record(int line, int half);
    fetch_req_t req;
    req = '0;
    req.mode = MODE_BLAS;
    req.kind = FETCH_INST;
    req.line = line_t'(line);
    req.half = 1'(half);
    forced.push_back(req);
  endfunction

  function automatic void force_motion(int line);
    fetch_req_t req;
    req = '0;
    req.mode = MODE_TLAS;
    req.kind = FETCH_INST;
    req.line = line_t'(line);
    req.motion = 1'b1;
    forced.push_back(req);
  endfunction

  // Lines [first, first + count) are read once, so later visits hit.
  task automatic warm(int first, int count);
    draining = 1'b1;
    for (int l = first; l < first + count; l++) force_pick(l, FETCH_NODE);
    wait_idle(DrainLimit);
  endtask

  task automatic run_random();
    draining = 1'b0;
    while (random_issued < picks_total) begin
      @(posedge clk);
      if (reset_at != 0 && cycle == reset_at) begin
        apply_reset();
        epoch++;
      end
      if (invalidate_every != 0 && picks_since_invalidate >= invalidate_every) begin
        want_invalidate = 1'b1;
        wait_idle(DrainLimit);
        do_invalidate();
        want_invalidate = 1'b0;
      end
    end
    draining = 1'b1;
    wait_idle(DrainLimit);
  endtask

  // A hit-only stream with one miss: the replay must steal a pick.
  task automatic run_steal();
    int hits;
    hits = CacheLines / 2;
    pick_pct = 100;
    error_pct = 0;
    outside_pct = 0;
    credit_delay_max = 2;
    err_ready_pct = 100;
    latency_min = 20;
    latency_max = 20;
    warm(0, hits);
    line_space  = hits;
    picks_total = random_issued + 400;
    watch_line  = CacheLines * 2 + 1;
    watch_limit = 12;
    fork
      run_random();
      begin
        repeat (30) @(posedge clk);
        force_pick(watch_line, FETCH_NODE);
      end
    join
    if (watch_delivered == 0) fail("the single miss was never delivered");
    if (cover_steal == 0) fail("no replay stole a pick");
  endtask

  // Many registers complete together: the one with an instance waiter walks first.
  task automatic run_inst_jump();
    int count;
    count = (Regs < 12) ? Regs - 1 : 12;
    window_lines = (LINE_W + 1)'(1024);
    error_pct = 0;
    outside_pct = 0;
    err_ready_pct = 100;
    hold_r = 1;
    draining = 1'b1;
    for (int i = 0; i < count; i++) begin
      // Two waiters on each line make every walk longer.
      force_pick(100 + i, FETCH_TRI);
      force_pick(100 + i, FETCH_NODE);
    end
    force_pick(300, FETCH_INST);
    repeat (300) @(posedge clk);
    if (bursts.size() != count + 1)
      fail($sformatf("%0d reads held, expected %0d", bursts.size(), count + 1));
    // Every burst but its last beat, then the last beats back to back with
    // the instance record's a few cycles behind, so it meets a full queue.
    beat_pct = 100;
    for (int i = 0; i < bursts.size(); i++) begin
      bursts[i].hold = 1'b0;
      bursts[i].hold_last = 1'b1;
    end
    repeat (100) @(posedge clk);
    for (int i = 0; i < bursts.size(); i++) begin
      if (bursts[i].line != 300) bursts[i].hold_last = 1'b0;
    end
    repeat (count / 2 + 1) @(posedge clk);
    watch_line  = 300;
    watch_limit = 14;
    for (int i = 0; i < bursts.size(); i++) bursts[i].hold_last = 1'b0;
    hold_r = 0;
    wait_idle(DrainLimit);
    if (watch_delivered == 0) fail("instance record never delivered");
    if (cover_inst_jump == 0) fail("instance register did not jump the replay queue");
  endtask

  function automatic int burst_of(int line);
    for (int i = 0; i < bursts.size(); i++) if (int'(bursts[i].line) == line) return i;
    return -1;
  endfunction

  // An instance waiter whose append lands in the cycle its record register
  // starts the walk must be delivered by that walk. Hits fill every pick, so
  // each delivery waits four cycles before it steals one, and the line's
  // first delivery must reach the transform within 14 cycles of its last
  // beat.
  task automatic run_inst_start();
    int hits;
    int line;
    hits = CacheLines / 2;
    window_lines = (LINE_W + 1)'(MaxLines);
    pick_pct = 100;
    error_pct = 0;
    outside_pct = 0;
    credit_delay_max = 2;
    err_ready_pct = 100;
    latency_min = 8;
    latency_max = 8;
    beat_pct = 100;
    warm(0, hits);
    line_space  = hits;
    picks_total = random_issued + 1000000;
    fork
      run_random();
      begin
        for (int attempt = 0; attempt < 30; attempt++) begin
          int offset;
          offset = attempt % 10;
          line = CacheLines * 2 + 1 + 2 * attempt;
          inst_line = line;
          inst_delivered = 0;
          force_record(line, 0);
          force_record(line, 0);
          force_record(line, 0);
          // Hold the last beat, then release it around the instance lookup
          while (burst_of(line) < 0) @(posedge clk);
          bursts[burst_of(line)].hold_last = 1'b1;
          while (bursts[burst_of(line)].beat != bursts[burst_of(line)].last_beat) @(posedge clk);
          watch_line = line;
          watch_done_time = 0;
          watch_delivered = 0;
          watch_limit = 1000;
          if (offset < 4) begin
            force_pick(line, FETCH_INST);
            repeat (4 - offset) @(posedge clk);
          end
          bursts[burst_of(line)].hold_last = 1'b0;
          if (offset >= 4) begin
            repeat (offset - 4) @(posedge clk);
            force_pick(line, FETCH_INST);
          end
          while (watch_done_time == 0) @(posedge clk);
          while (inst_delivered == 0 && cycle - watch_done_time < 1000) @(posedge clk);
          if (cycle - watch_done_time >= 1000 || inst_delivered - watch_done_time > 14)
            fail($sformatf(
                 "offset %0d: instance waiter of line %0d delivered %0d cycles after its last beat",
                 offset,
                 line,
                 inst_delivered - watch_done_time
                 ));
          if (debug)
            $display(
                "%0d: offset %0d instance delivered after %0d",
                cycle,
                offset,
                inst_delivered - watch_done_time
            );
          repeat (20) @(posedge clk);
        end
        picks_total = random_issued;
      end
    join
    inst_line = -1;
    if (cover_inst_at_start == 0) fail("no instance append met the start of its walk");
  endtask

  // Cases found by the protocol models. Each runs over a range of offsets
  // between the last beat of line L and a second lookup, so one of them
  // meets the walk of L in the cycle the case needs.
  task automatic wait_last_beat(int line);
    watch_line = line;
    watch_done_time = 0;
    watch_delivered = 0;
    watch_limit = 1000;
    while (watch_done_time == 0) @(posedge clk);
  endtask

  task automatic fresh_cache();
    draining = 1'b1;
    wait_idle(DrainLimit);
    do_invalidate();
  endtask

  int record_reads_before;
  int reads_before;
  int record_joined;
  int record_read_again;
  int whole_before;
  int motion_before;
  int other_before;
  int motion_joined;
  int motion_read_again;

  task automatic wait_bursts(int count, string name);
    int waited;
    waited = 0;
    while (bursts.size() < count && waited < 1000) begin
      @(posedge clk);
      waited++;
    end
    if (bursts.size() != count)
      fail($sformatf("%s: %0d reads held, expected %0d", name, bursts.size(), count));
  endtask

  // No errors, every beat at once after four cycles, prompt credits
  task automatic steady_memory();
    error_pct = 0;
    outside_pct = 0;
    latency_min = 4;
    latency_max = 4;
    beat_pct = 100;
    credit_delay_max = 2;
    err_ready_pct = 100;
  endtask

  task automatic run_meet(string name);
    int sets;
    sets = CFG.cache_sets;
    steady_memory();
    for (int offset = 0; offset < 12; offset++) begin
      int line;
      line = 1 + 2 * sets * (offset + 1);
      fresh_cache();
      case (name)
        "error_same_line": begin
          // A's read fails, B asks for the same line around its first delivery
          error_line = line;
          force_pick(line, FETCH_NODE);
          wait_last_beat(line);
          repeat (offset) @(posedge clk);
          force_pick(line, FETCH_TRI);
        end
        "append_last": begin
          // B joins the register of A's line around its single delivery
          force_pick(line, FETCH_NODE);
          wait_last_beat(line);
          repeat (offset) @(posedge clk);
          force_pick(line, FETCH_TRI);
        end
        "install_line": begin
          force_pick(line, FETCH_NODE);
          force_pick(line, FETCH_TRI);
          wait_last_beat(line);
          repeat (offset) @(posedge clk);
          force_pick(line, FETCH_NODE);
        end
        "victim_hit": begin
          // Fill the set of the line, then look up each resident line while
          // the new line is installed over one of them
          for (int w = 1; w <= CFG.cache_ways; w++) force_pick(line + w * sets, FETCH_NODE);
          wait_idle(DrainLimit);
          force_pick(line, FETCH_NODE);
          wait_last_beat(line);
          repeat (offset / 4) @(posedge clk);
          for (int w = 1; w <= CFG.cache_ways; w++) force_pick(line + w * sets, FETCH_TRI);
        end
        "stall_append": begin
          // A misses, then a WINDOW end held at S3 stalls the pipe until
          // after A's last beat, so the first delivery meets the end of the
          // stall
          latency_min = 1;
          latency_max = 1;
          err_ready_force = 0;
          force_pick(line, FETCH_NODE);
          force_pick(int'(window_lines) + 1, FETCH_NODE);
          force_pick(int'(window_lines) + 2, FETCH_TRI);
          wait_last_beat(line);
          repeat (offset) @(posedge clk);
          err_ready_force = 1;
        end
        "urgent_miss": begin
          // Hits take the picks, so the deliveries to the record's four
          // waiters wait until they steal, and misses arrive beside those
          // urgent deliveries and must go to the append stage.
          force_pick(line + 2 * sets, FETCH_NODE);
          wait_idle(DrainLimit);
          for (int i = 0; i < 4; i++) force_pick(line, FETCH_INST);
          wait_last_beat(line);
          repeat (offset) @(posedge clk);
          for (int i = 1; i <= 6; i++) begin
            for (int h = 0; h < 5; h++) force_pick(line + 2 * sets, FETCH_NODE);
            force_pick(line + i, FETCH_NODE);
          end
        end
        "record_merge": begin
          // Both halves and the whole line at once: three reads. A record
          // looked up around the install of the whole line hits.
          record_reads_before = record_reads;
          reads_before = ar_count;
          force_record(line, 0);
          force_record(line, 0);
          force_record(line, 1);
          force_pick(line, FETCH_NODE);
          force_record(line, 1);
          force_pick(line, FETCH_TRI);
          force_record(line, 0);
          wait_idle(DrainLimit);
          if (record_reads - record_reads_before != 2 || ar_count - reads_before != 3)
            fail($sformatf(
                 "record_merge: %0d reads, %0d of records, expected 3 and 2",
                 ar_count - reads_before,
                 record_reads - record_reads_before
                 ));
          fresh_cache();
          force_pick(line, FETCH_NODE);
          force_pick(line, FETCH_TRI);
          wait_last_beat(line);
          repeat (offset) @(posedge clk);
          force_record(line, offset % 2);
        end
        "record_append": begin
          // A second record lookup joins the read, or reads again once the
          // walk has started.
          record_reads_before = record_reads;
          force_record(line, 1);
          force_record(line, 1);
          wait_last_beat(line);
          repeat (offset) @(posedge clk);
          force_record(line, 1);
          force_pick(line, FETCH_NODE);
          wait_idle(DrainLimit);
          if (record_reads - record_reads_before == 1) record_joined++;
          else if (record_reads - record_reads_before == 2) record_read_again++;
          else fail($sformatf("record_append: %0d record reads", record_reads - record_reads_before));
        end
        "record_hold": begin
          // The transform credits run out in the middle of a record walk,
          // while the next register is complete: its row read must wait.
          while (credit_due[0].size() + credit_due[1].size() + credit_due[2].size() > 0)
            @(posedge clk);
          credit_hold = 1;
          for (int i = 0; i < CFG.xform_fifo_depth - 1 - offset % 3; i++)
            force_record(MaxLines - 1 - i, 0);
          wait_idle(DrainLimit);
          for (int i = 0; i < 3; i++) force_record(line, 0);
          force_pick(line + sets, FETCH_NODE);
          force_pick(line + sets, FETCH_TRI);
          force_record(line + 2 * sets, 1);
          repeat (60 + offset) @(posedge clk);
          credit_hold = 0;
        end
        "formats": begin
          // Two rays read one line as nodes of different formats: the
          // second joins the first's miss, a third meets the replay or the
          // install, and two more hit. Each must get its own format.
          reads_before = ar_count;
          force_pick(line, FETCH_NODE, 1'(offset % 2));
          force_pick(line, FETCH_NODE, 1'((offset + 1) % 2));
          wait_last_beat(line);
          repeat (offset) @(posedge clk);
          force_pick(line, FETCH_NODE, 1'((offset / 2) % 2));
          wait_idle(DrainLimit);
          force_pick(line, FETCH_NODE, 1'b1);
          force_pick(line, FETCH_NODE, 1'b0);
          wait_idle(DrainLimit);
          if (ar_count - reads_before != 1)
            fail($sformatf("formats: %0d reads of line %0d, expected 1", ar_count - reads_before, line));
        end
        "record_error": begin
          // The record read fails, the whole line of the same record does
          // not, and another record lookup meets the failed walk.
          error_line = line;
          force_record(line, 0);
          force_record(line, 0);
          force_pick(line, FETCH_NODE);
          force_record(line, 1);
          wait_last_beat(line);
          repeat (offset) @(posedge clk);
          force_record(line, 0);
          force_pick(line, FETCH_TRI);
        end
        "motion_shapes": begin
          // A motion record, a record half and the line itself, all of one
          // line: three reads outstanding together, each shared by its own
          // kind only.
          record_reads_before = record_reads;
          whole_before = whole_reads[line];
          hold_r = 1;
          force_motion(line);
          force_record(line, offset % 2);
          force_pick(line, FETCH_NODE);
          force_motion(line);
          force_record(line, offset % 2);
          force_pick(line, FETCH_TRI);
          force_motion(line);
          wait_bursts(3, name);
          repeat (20) @(posedge clk);
          hold_r = 0;
          release_held();
          wait_idle(DrainLimit);
          if (record_reads - record_reads_before != 1 || whole_reads[line] - whole_before != 2)
            fail($sformatf(
                 "motion_shapes: %0d record and %0d line reads, expected 1 and 2",
                 record_reads - record_reads_before,
                 whole_reads[line] - whole_before
                 ));
        end
        "motion_hit": begin
          // A motion read is held while the line is read and installed as a
          // node or triangle line. Motion lookups after that hit, those
          // around the install join the held read or hit the new way.
          whole_before = whole_reads[line];
          hold_r = 1;
          force_motion(line);
          wait_bursts(1, name);
          hold_r = 0;
          force_pick(line, (offset % 2 == 0) ? FETCH_NODE : FETCH_TRI);
          wait_last_beat(line);
          repeat (offset) @(posedge clk);
          force_motion(line);
          force_motion(line);
          repeat (40) @(posedge clk);
          force_motion(line);
          repeat (40) @(posedge clk);
          release_held();
          wait_idle(DrainLimit);
          if (whole_reads[line] - whole_before != 2)
            fail($sformatf("motion_hit: %0d line reads, expected 2", whole_reads[line] - whole_before));
        end
        "motion_append": begin
          // A motion lookup joins the read, or reads again once the walk
          // has started.
          whole_before = whole_reads[line];
          force_motion(line);
          force_motion(line);
          wait_last_beat(line);
          repeat (offset) @(posedge clk);
          force_motion(line);
          wait_idle(DrainLimit);
          if (whole_reads[line] - whole_before == 1) motion_joined++;
          else if (whole_reads[line] - whole_before == 2) motion_read_again++;
          else fail($sformatf("motion_append: %0d line reads", whole_reads[line] - whole_before));
        end
        "motion_error": begin
          // The motion read fails on one of its four beats. Its waiters end
          // with AXI_READ after the last beat, and the node and record
          // reads of the same line deliver.
          error_line = line;
          error_line_beat = offset % 4;
          motion_before = ended_axi_motion;
          other_before = ended_axi_other;
          force_motion(line);
          force_motion(line);
          force_pick(line, FETCH_NODE);
          force_record(line, 0);
          force_motion(line);
          wait_last_beat(line);
          repeat (offset) @(posedge clk);
          force_motion(line);
          force_pick(line, FETCH_TRI);
          wait_idle(DrainLimit);
          if (ended_axi_motion - motion_before < 3 || ended_axi_other != other_before)
            fail($sformatf(
                 "motion_error: %0d motion and %0d other rays ended with AXI_READ, expected 3 or 4 and 0",
                 ended_axi_motion - motion_before,
                 ended_axi_other - other_before
                 ));
        end
        default: fail($sformatf("unknown case %s", name));
      endcase
      wait_idle(DrainLimit);
      credit_hold = 0;
      err_ready_force = -1;
      if (watch_line >= 0 && watch_delivered == 0 && name != "error_same_line" && name != "stall_append"
          && name != "record_error" && name != "motion_error")
        fail($sformatf("%s: line %0d never delivered", name, line));
    end
    case (name)
      "error_same_line":
      if (cover_error_same_line == 0) fail("no lookup met the first delivery of a failed read");
      "append_last": if (cover_append_forward == 0) fail("no append met the last delivery");
      "install_line": if (cover_install_line == 0) fail("no lookup met the install of its line");
      "victim_hit": if (cover_victim_hit == 0) fail("no lookup hit the way being replaced");
      "stall_append": if (cover_stalled_replay == 0) fail("no first delivery waited on a stall");
      "urgent_miss":
      if (cover_miss_beside_urgent == 0) fail("no missing lookup went beside an urgent delivery");
      "record_merge": begin
        if (cover_record_merge == 0) fail("no record lookup joined a record read");
        if (cover_record_hit == 0) fail("no record lookup hit an installed line");
        if (cover_record_install == 0) fail("no record lookup met the install of its line");
      end
      "record_append": begin
        if (record_joined == 0) fail("no record lookup joined a read before its walk");
        if (record_read_again == 0) fail("no record lookup after its walk started read again");
        if (cover_record_same_line == 0) fail("no record lookup met its first delivery");
      end
      "record_hold": if (cover_record_hold == 0) fail("no record delivery held a row read");
      "formats": begin
        if (cover_format_join == 0) fail("no node lookup joined a miss of the other format");
        for (int wide = 0; wide < 2; wide++) begin
          if (cover_format_hit[wide] == 0) fail($sformatf("no hit delivered format %0d", wide));
          if (cover_format_replay[wide] == 0)
            fail($sformatf("no replay delivered format %0d", wide));
        end
      end
      "record_error": begin
        if (cover_record_error_walk == 0) fail("no failed record read ended its waiters");
        if (ended_axi == 0) fail("no ray ended with AXI_READ");
      end
      "motion_shapes": if (cover_motion_merge == 0) fail("no motion lookup joined a motion read");
      "motion_hit": begin
        if (cover_motion_hit == 0) fail("no motion lookup hit a cached line");
        if (cover_motion_install == 0) fail("no motion lookup met the install of its line");
      end
      "motion_append": begin
        if (motion_joined == 0) fail("no motion lookup joined a read before its walk");
        if (motion_read_again == 0) fail("no motion lookup after its walk started read again");
      end
      "motion_error":
      if (cover_motion_error_walk == 0) fail("no failed motion read ended its waiters");
      default: ;
    endcase
  endtask

  // The last beat of a motion read in register A arrives while register B's
  // replay reads its fill-buffer row. The beat must land, and B's first
  // delivery may come one cycle later than without the collision. Each
  // offset releases A's last beat that much after B's last beat.
  int collide_row;
  int collide_beat_reg;
  int cover_collision_pair;

  always @(posedge clk) begin
    if (rst_n && u_fetch.u_mshr.r_stage_valid && int'(u_fetch.u_mshr.r_stage_id) == collide_beat_reg
        && int'(u_fetch.fill_row) == collide_row
        && u_fetch.fill_want[u_fetch.u_mshr.r_stage_beat] && u_fetch.u_mshr.r_stage_beat == 2'd3)
      cover_collision_pair++;
  end

  task automatic run_collision();
    int reg_a;
    int reg_b;
    int base;
    int index_a;
    int index_b;
    int latency[12];
    logic collided[12];
    int clean_best;
    int collisions_before;
    reg_a = (Regs > 40) ? 9 : 1;
    reg_b = (Regs > 40) ? 40 : Regs - 2;
    base = 100;
    steady_memory();
    collide_row = reg_b;
    collide_beat_reg = reg_a;
    clean_best = -1;
    for (int offset = 0; offset < 12; offset++) begin
      fresh_cache();
      // Registers are taken lowest first, so the i-th miss owns register i.
      hold_r = 1;
      for (int i = 0; i <= reg_b; i++) begin
        if (i == reg_a) force_motion(base + i);
        else force_pick(base + i, FETCH_NODE);
      end
      wait_bursts(reg_b + 1, "motion_collision");
      hold_r = 0;
      index_a = burst_of(base + reg_a);
      index_b = burst_of(base + reg_b);
      if (index_a < 0 || index_b < 0 || bursts[index_a].id != reg_a || bursts[index_b].id != reg_b) begin
        fail("motion_collision: reads not owned by the expected registers");
        release_held();
        wait_idle(DrainLimit);
        return;
      end
      for (int i = 0; i < bursts.size(); i++) begin
        if (i != index_a && i != index_b) bursts[i].hold = 1'b0;
      end
      while (bursts.size() > 2) @(posedge clk);
      repeat (40) @(posedge clk);
      index_a = burst_of(base + reg_a);
      bursts[index_a].hold = 1'b0;
      bursts[index_a].hold_last = 1'b1;
      while (bursts[burst_of(base + reg_a)].beat != bursts[burst_of(base + reg_a)].last_beat)
        @(posedge clk);
      watch_line = base + reg_b;
      watch_done_time = 0;
      watch_delivered = 0;
      watch_limit = 1000;
      bursts[burst_of(base + reg_b)].hold = 1'b0;
      collisions_before = cover_collision_pair;
      while (watch_done_time == 0) @(posedge clk);
      repeat (offset) @(posedge clk);
      bursts[burst_of(base + reg_a)].hold_last = 1'b0;
      wait_idle(DrainLimit);
      latency[offset] = watch_delivered - watch_done_time;
      collided[offset] = cover_collision_pair != collisions_before;
      if (!collided[offset] && (clean_best < 0 || latency[offset] < clean_best))
        clean_best = latency[offset];
      if (debug)
        $display("%0d: offset %0d latency %0d collided %0d", cycle, offset, latency[offset],
                 collided[offset]);
    end
    watch_line = -1;
    if (cover_collision_pair == 0)
      fail($sformatf("no beat of register %0d met the row read of register %0d", reg_a, reg_b));
    if (clean_best < 0) fail("every offset collided, no latency to compare with");
    for (int offset = 0; offset < 12; offset++) begin
      if (collided[offset] && latency[offset] > clean_best + 1)
        fail($sformatf("offset %0d: replay of register %0d took %0d cycles, %0d without a collision",
                       offset, reg_b, latency[offset], clean_best));
    end
  endtask

  initial begin
    int picks_arg;
    set_defaults();
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    debug = $test$plusargs("debug");
    cycle = 0;
    errors = 0;
    epoch = 1;
    picks_issued = 0;
    random_issued = 0;
    picks_done = 0;
    picks_since_invalidate = 0;
    draining = 1'b0;
    want_invalidate = 1'b0;
    window_lines = (LINE_W + 1)'(4 * CacheLines);
    invalidate = 1'b0;
    watch_done_time = 0;
    watch_delivered = 0;
    inst_line = -1;
    inst_delivered = 0;
    collide_row = -1;
    collide_beat_reg = -1;
    reads_open_max = 0;
    ar_count = 0;
    record_reads = 0;
    credit_limit[0] = CFG.box_fifo_depth;
    credit_limit[1] = CFG.tri_fifo_depth;
    credit_limit[2] = CFG.xform_fifo_depth;
    reset_model();
    if ($value$plusargs("picks=%d", picks_arg)) picks_total = picks_arg;

    // Reset, then a transfer offered in the first cycle after it
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    case (test_name)
      "random": begin
        run_random();
      end
      "stress": begin
        // Short latency, tight credits and a small line set collide on every set
        line_space = CacheLines + CFG.cache_ways;
        latency_max = 6;
        credit_delay_max = 300;
        err_ready_pct = 40;
        pick_pct = 100;
        run_random();
      end
      "errors": begin
        // Errors on the first beat while every register is reused at once
        error_pct = 50;
        error_beat_zero = 1;
        line_space = 4 * Regs;
        latency_min = 20;
        latency_max = 120;
        pick_pct = 100;
        run_random();
        if (ended_axi == 0) fail("no ray ended with AXI_READ");
      end
      "overflow": begin
        // More lines in flight than registers, long latency
        line_space = 8 * Regs;
        if (line_space > MaxLines) line_space = MaxLines;
        window_lines = (LINE_W + 1)'(line_space);
        latency_min = 200;
        latency_max = 400;
        error_pct = 2;
        pick_pct = 100;
        run_random();
        if (cover_overflow == 0 || cover_overflow_release == 0) fail("overflow list never used");
      end
      "invalidate": begin
        invalidate_every = 300;
        line_space = CacheLines;
        run_random();
      end
      "reset": begin
        reset_at = 3000;
        run_random();
      end
      "steal": run_steal();
      "error_same_line", "append_last", "install_line", "victim_hit", "stall_append", "urgent_miss",
          "record_merge", "record_append", "record_hold", "record_error", "formats", "motion_shapes",
          "motion_hit", "motion_append", "motion_error": begin
        window_lines = (LINE_W + 1)'(MaxLines);
        run_meet(test_name);
      end
      "inst_jump": run_inst_jump();
      "motion_collision": begin
        window_lines = (LINE_W + 1)'(MaxLines);
        run_collision();
      end
      "inst_start": run_inst_start();
      "install": begin
        // Few sets and lines, so S1 meets the install on its own set and line
        line_space = (CFG.cache_ways + 2) * CFG.cache_sets;
        latency_min = 1;
        latency_max = 3;
        pick_pct = 100;
        error_pct = 0;
        outside_pct = 0;
        credit_delay_max = 2;
        err_ready_pct = 100;
        run_random();
        if (cover_victim_hit == 0) fail("no S1 hit on the victim way during an install");
        if (cover_install_line == 0) fail("no S1 lookup of the line being installed");
      end
      default: fail($sformatf("unknown test %s", test_name));
    endcase

    $display(
        "test %s: %0d picks, box %0d tri %0d xform %0d, WINDOW %0d AXI_READ %0d, hits %0d misses %0d",
        test_name, picks_done, delivered_pipe[0], delivered_pipe[1], delivered_pipe[2],
        ended_window, ended_axi, hit_count, miss_count);
    $display("reads %0d (records %0d), most outstanding %0d, overflow most %0d pushes %0d, steals %0d",
             ar_count, record_reads, reads_open_max, overflow_max, cover_overflow, cover_steal);
    $display(
        "covered: victim hit %0d, install line %0d, same line %0d, append forward %0d, inst jump %0d, error walks %0d, blocked columns %0d",
        cover_victim_hit, cover_install_line, cover_same_line, cover_append_forward,
        cover_inst_jump, cover_error_walk, cover_column_blocked);
    $display("covered: failed read met by a lookup %0d, replay held by a stall %0d",
             cover_error_same_line, cover_stalled_replay);
    $display(
        "covered: motion joins %0d, hits %0d, at install %0d, failed walks %0d, beat against row read %0d",
        cover_motion_merge, cover_motion_hit, cover_motion_install, cover_motion_error_walk,
        cover_collision);
    if (picks_done == 0) fail("no pick completed");
    for (int s = 0; s < Slots; s++)
    if (slot_busy[s]) fail($sformatf("slot %0d never completed", s));
    if (errors != 0) $fatal(1, "test %s FAILED with %0d errors", test_name, errors);
    $display("test %s PASSED", test_name);
    $finish;
  end

endmodule
