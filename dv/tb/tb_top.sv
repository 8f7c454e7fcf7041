module tb_top;

  import xrt_pkg::*;

  // DPI

  import "DPI-C" function int tb_init(string path);
  import "DPI-C" function real tb_cfg(string key, real fallback);
  import "DPI-C" function longint tb_window_base();
  import "DPI-C" function longint tb_window_limit();
  import "DPI-C" function longint tb_spill_base();
  import "DPI-C" function int tb_visit_limit();
  import "DPI-C" function int tb_special_ray(int salt);
  import "DPI-C" function int unsigned tb_ray_word(int index, int field);
  import "DPI-C" function int tb_ray_accepted(int index);
  import "DPI-C" function void tb_expect_bad_resume(int handle, int cmd);
  import "DPI-C" function void tb_reset();
  import "DPI-C" function int tb_check_resp(
    int kind, int tag, int slot, int seq, int status, int hit, int unsigned t, int unsigned u,
    int unsigned v, int unsigned prim_id, int prim_kind, int front, int inst_valid,
    int unsigned inst_id, int unsigned user_id, output int cmd, output int unsigned t_cmd,
    output int handle);
  import "DPI-C" function int tb_in_flight();
  import "DPI-C" function int tb_mem_read(longint address, output bit [255:0] data);
  import "DPI-C" function int tb_mem_write(longint address, input bit [255:0] data,
                                           int unsigned strobe);
  import "DPI-C" function int tb_line_expected(longint address);
  import "DPI-C" function int tb_line_error(longint address);
  import "DPI-C" function void tb_resume_sent(int tag);
  import "DPI-C" function void tb_node_read(longint address);
  import "DPI-C" function longint tb_resumed_triangles();
  import "DPI-C" function longint tb_reread_after_resume();
  import "DPI-C" function int tb_log_entry(int code, int slot, int tag, int unsigned info);
  import "DPI-C" function int tb_events_left();
  import "DPI-C" function longint tb_expected_count(int code);
  import "DPI-C" function longint tb_expected_visits(int kind);
  import "DPI-C" function longint tb_expected_rereads();
  import "DPI-C" function longint tb_accepted_good();
  import "DPI-C" function longint tb_accepted_all();
  import "DPI-C" function longint tb_accepted_case_good();
  import "DPI-C" function longint tb_finals();
  import "DPI-C" function longint tb_errors();
  import "DPI-C" function void tb_list_events(int limit);
  import "DPI-C" function void tb_summary();
  import "DPI-C" function void tb_set_cycle(longint cycle);
  import "DPI-C" function longint unsigned tb_cover_take();
  import "DPI-C" function void tb_stack_error(int code, longint address, longint issued);
  import "DPI-C" function longint tb_stack_outcome(int kind, int logged);
  import "DPI-C" function longint tb_stack_after_end(int kind);
  import "DPI-C" function longint tb_stack_gap_max();
  import "DPI-C" function longint tb_window_outcome(int logged);
  import "DPI-C" function int tb_window_ended();
  import "DPI-C" function longint tb_window_after_spill();
  import "DPI-C" function void tb_node_error();
  import "DPI-C" function void tb_mem_poison(longint address);
  import "DPI-C" function int tb_slot_ended(longint address, longint issued);
  import "DPI-C" function int tb_optional_left();
  import "DPI-C" function longint tb_optional_count(int code);
  import "DPI-C" function longint tb_visit_slack(int kind);
  import "DPI-C" function longint tb_reread_slack();
  import "DPI-C" function longint tb_motion_rays(int kind);
  import "DPI-C" function int unsigned tb_random(int stream);
  import "DPI-C" function int tb_bin_ctrl_value(string prefix, int current);
  import "DPI-C" function int tb_bin_skip_value(string prefix);
  import "DPI-C" function int tb_bin_write_when(int k, output longint when);
  import "DPI-C" function void tb_bin_ctrl_set(int value);
  import "DPI-C" function int tb_bins_used();
  import "DPI-C" function void tb_bin_report();
  import "DPI-C" function int unsigned tb_version();
  import "DPI-C" function int unsigned tb_bin_ctrl_reset();
  import "DPI-C" function int unsigned tb_bin_skip_reset();
  import "DPI-C" function int tb_bin_round(int round, int part);
  import "DPI-C" function int tb_ray_good(int index);
  import "DPI-C" function void tb_order_reset();
  import "DPI-C" function void tb_order_start(int skip_limit);
  import "DPI-C" function void tb_order_skip(int skip_limit);
  import "DPI-C" function int tb_order_entries();
  import "DPI-C" function longint tb_order_turns();
  import "DPI-C" function int tb_order_bin(int index);
  import "DPI-C" function longint tb_order_rule(int kind);
  import "DPI-C" function int tb_order_enter(int index);
  import "DPI-C" function int tb_order_next();

  // REGISTER MAP

  localparam logic [11:0] R_CTRL = 12'h000;
  localparam logic [11:0] R_STATUS = 12'h004;
  localparam logic [11:0] R_VERSION = 12'h008;
  localparam logic [11:0] R_WIN_BASE_LO = 12'h010;
  localparam logic [11:0] R_WIN_BASE_HI = 12'h014;
  localparam logic [11:0] R_WIN_LIMIT_LO = 12'h018;
  localparam logic [11:0] R_WIN_LIMIT_HI = 12'h01C;
  localparam logic [11:0] R_SPILL_LO = 12'h020;
  localparam logic [11:0] R_SPILL_HI = 12'h024;
  localparam logic [11:0] R_VISIT_LIMIT = 12'h028;
  localparam logic [11:0] R_IRQ_ENABLE = 12'h030;
  localparam logic [11:0] R_IRQ_STATUS = 12'h034;
  localparam logic [11:0] R_ERR_COUNT = 12'h040;
  localparam logic [11:0] R_LOG_STATUS = 12'h080;
  localparam logic [11:0] R_LOG_HEAD0 = 12'h084;
  localparam logic [11:0] R_LOG_HEAD1 = 12'h088;
  localparam logic [11:0] R_ERR_COUNT_TIME = 12'h090;
  localparam logic [11:0] R_BIN_CTRL = 12'h0A0;
  localparam logic [11:0] R_BIN_SKIP = 12'h0A4;
  localparam logic [11:0] R_PERF_CYCLES = 12'h0C0;
  localparam logic [11:0] R_PERF_ACCEPTED = 12'h0C4;
  localparam logic [11:0] R_PERF_RETIRED = 12'h0C8;
  localparam logic [11:0] R_PERF_BOX = 12'h0CC;
  localparam logic [11:0] R_PERF_TRI = 12'h0D0;
  localparam logic [11:0] R_PERF_XFORM = 12'h0D4;
  localparam logic [11:0] R_PERF_HITS = 12'h0D8;
  localparam logic [11:0] R_PERF_MISSES = 12'h0DC;
  localparam logic [11:0] R_PERF_BIN_RAYS = 12'h0E0;
  localparam logic [11:0] R_PERF_BIN_TURNS = 12'h0E4;

  localparam int BIN_DEPTH = 256;
  localparam int BIN_FILL = 256;  // rays that take every slot in a bin order round
  localparam logic [31:0] BIN_CTRL_FIELDS = 32'h0000_FF03;
  localparam logic [31:0] STATUS_FIELDS = 32'h01FF_3FF1;

  localparam int LATENCY = 400;

  // random streams of the testbench
  localparam int SHADER_STREAM = 0;
  localparam int MEMORY_STREAM = 1;
  localparam int CONTROL_STREAM = 2;

  // ERRORS

  longint errors = 0;
  longint cycle = 0;

  function automatic void fail(string message);
    $display("ERROR: cycle %0d: %s", cycle, message);
    errors++;
  endfunction

  // SHADER MODEL

  typedef class axi_memory;

  class shader_model;
    int num_rays;
    int next_ray;
    bit released;  // regular rays may go
    longint released_at;
    bit hold;  // regular rays wait for send_one
    int ray_limit;  // regular rays below this index only
    int spacing;  // cycles from one acceptance to the next ray
    longint last_fire;
    bit hold_case;  // answers to case rays wait in held until let_go
    bit send_one;
    bit valid;
    int index;
    real gap;
    real ready_chance;
    int delay_min;
    int delay_max;
    real dup_chance;
    int stall_length;  // resp_ready low for this long after every stall_gap cycles
    int stall_gap;
    int special_pending;
    bit trace;
    int resume_wait;  // 1 spill write, 2 fill read, 3 fill read answered
    longint hold_max;
    longint gave_up;  // answers sent after hold_max without the transfer
    axi_memory memory;

    typedef struct {
      longint due;
      int handle;
      int cmd;
      int unsigned t;
      bit dup;
      int tag;
      longint received;
    } resume_entry_t;
    resume_entry_t queue[$];
    resume_entry_t held[int];
    bit resume_valid;
    resume_entry_t current;
    bit resp_ready;

    longint first_request;
    longint last_response;

    function new(int rays);
      num_rays = rays;
      next_ray = 0;
      ray_limit = rays;
      spacing = 0;
      last_fire = -1000;
      gap = tb_cfg("ray_gap", 0.0);
      ready_chance = tb_cfg("resp_ready", 1.0);
      delay_min = int'(tb_cfg("resume_delay_min", 0));
      delay_max = int'(tb_cfg("resume_delay", 8));
      dup_chance = tb_cfg("dup_resume", 0.0);
      stall_length = int'(tb_cfg("resp_stall", 0));
      stall_gap = int'(tb_cfg("resp_stall_gap", 2000));
      resume_wait = int'(tb_cfg("resume_wait", 0));
      hold_max = longint'(tb_cfg("hold_max", 5000));
      special_pending = -1;
      first_request = -1;
      trace = $test$plusargs("trace");
    endfunction

    function automatic bit draw(real chance);
      return real'(tb_random(SHADER_STREAM) % 1000000) < chance * 1000000.0;
    endfunction

    function automatic void reset();
      queue.delete();
      resume_valid = 0;
      valid = 0;
      released = 0;
      send_one = 0;
      special_pending = -1;
      held.delete();
    endfunction

    function automatic void let_go(int tag);
      resume_entry_t entry;
      entry = held[tag];
      held.delete(tag);
      entry.due = cycle;
      insert(entry);
    endfunction

    function automatic void schedule(int tag, int handle, int cmd, int unsigned t);
      resume_entry_t entry;
      int span;
      if (hold_case && tag < num_rays) begin
        entry = '{due: 0, handle: handle, cmd: cmd, t: t, dup: 0, tag: tag, received: cycle};
        held[tag] = entry;
        return;
      end
      span = delay_max > delay_min ? delay_max - delay_min : 0;
      entry.due = cycle + delay_min;
      if (span > 0) entry.due += longint'(tb_random(SHADER_STREAM) % span);
      entry.handle = handle;
      entry.cmd = cmd;
      entry.t = t;
      entry.dup = 0;
      entry.tag = tag;
      entry.received = cycle;
      insert(entry);
      if (draw(dup_chance)) begin
        entry.due += 1 + longint'(tb_random(SHADER_STREAM) % 8);
        entry.dup = 1;
        insert(entry);
      end
    endfunction

    function automatic void insert(resume_entry_t entry);
      int at;
      at = queue.size();
      while (at > 0 && queue[at-1].due > entry.due) at--;
      queue.insert(at, entry);
    endfunction

    // Ray stream
    function automatic void ray_tick(bit fired);
      if (fired) begin
        void'(tb_ray_accepted(index));
        if (trace) $display("%0d: ray %0d accepted", cycle, index);
        if (first_request < 0 && index < num_rays) first_request = cycle;
        last_fire = cycle;
        valid = 0;
        if (index == special_pending) special_pending = -1;
        else next_ray++;
      end
      if (!valid) begin
        if (special_pending >= 0) begin
          valid = 1;
          index = special_pending;
        end else if (released && next_ray < num_rays && next_ray < ray_limit &&
                     cycle >= last_fire + spacing && (!hold || send_one)) begin
          // A call inside the condition above can be evaluated even where the
          // condition is decided without it, which moves every later draw.
          bit gap_cycle;
          gap_cycle = draw(gap);
          if (!gap_cycle) begin
            valid = 1;
            index = next_ray;
            send_one = 0;
          end
        end
      end
    endfunction

    // With resume_wait set, a candidate of a case ray is answered only once its
    // slot has a stack transfer of that kind outstanding (or a fill answered
    // since the candidate), so the ray cannot end before the unit has issued
    // it. After hold_max cycles it is answered anyway.
    function automatic bit transfer_open(resume_entry_t entry);
      int slot;
      if (resume_wait == 0 || entry.dup || entry.tag >= num_rays) return 1;
      slot = (entry.handle >> 4) & 8'hFF;
      case (resume_wait)
        1: return memory.spill_open[slot] > 0;
        2: return memory.fill_open[slot] > 0;
        default: return memory.fill_answered[slot] >= entry.received;
      endcase
    endfunction

    function automatic void resume_tick(bit fired);
      if (fired) begin
        if (current.dup) tb_expect_bad_resume(current.handle, current.cmd);
        else tb_resume_sent(current.tag);
        resume_valid = 0;
      end
      if (!resume_valid) begin
        foreach (queue[i]) begin
          if (queue[i].due > cycle) break;
          if (transfer_open(queue[i]) || cycle >= queue[i].due + hold_max) begin
            if (!transfer_open(queue[i])) gave_up++;
            current = queue[i];
            queue.delete(i);
            resume_valid = 1;
            break;
          end
        end
      end
    endfunction

    function automatic void resp_tick(bit fired, resp_t r);
      int cmd;
      int unsigned t_cmd;
      int handle;
      if (fired) begin
        void'(tb_check_resp(int'(r.kind), int'(r.tag), int'(r.handle.slot), int'(r.handle.seq),
                            int'(r.status), int'(r.hit), r.fields.t, r.fields.u, r.fields.v,
                            r.fields.prim_id, int'(r.fields.prim_kind), int'(r.fields.front_face),
                            int'(r.fields.inst_valid), 32'(r.fields.inst_id),
                            32'(r.fields.user_id), cmd, t_cmd, handle));
        last_response = cycle;
        if (trace)
          $display("%0d: resp kind %0d tag %0d slot %0d seq %0d status %0d hit %0d t %h", cycle,
                   r.kind, r.tag, r.handle.slot, r.handle.seq, r.status, r.hit, r.fields.t);
        if (r.kind == RESP_CANDIDATE) begin
          memory.candidate_at[r.handle.slot] = cycle;
          schedule(int'(r.tag), handle, cmd, t_cmd);
        end else if (tb_window_ended() != 0 && memory.spill_open[r.handle.slot] > 0) begin
          tb_cover_window_open();
        end
      end
      resp_ready = draw(ready_chance);
      if (stall_length > 0 && released &&
          (cycle - released_at) % longint'(stall_length + stall_gap) >= longint'(stall_gap))
        resp_ready = 0;
    endfunction
  endclass

  // AXI4 SLAVE MEMORY

  class axi_memory;
    typedef struct {
      logic [7:0] id;
      longint addr;
      int beats;
      int sent;
      longint due;
      int error_beat;
      longint issued;
    } burst_t;
    burst_t reads[$];
    bit node_busy[128];
    typedef struct {
      axi_ax_t ax;
      longint issued;
    } aw_entry_t;
    aw_entry_t aw_queue[$];
    axi_w_t w_queue[$];
    typedef struct {
      longint due;
      logic [7:0] id;
      logic [1:0] resp;
      longint addr;
      longint issued;
    } b_entry_t;
    b_entry_t b_queue[$];

    bit ar_ready, aw_ready, w_ready;
    bit r_valid;
    axi_r_t r;
    int r_burst;  // index into reads of the beat on R
    bit b_valid;
    axi_b_t b;
    longint b_addr, b_issued;
    real ar_chance, aw_chance, w_chance;
    real spill_error, fill_error, b_late;
    int b_hold;  // 1 until the final response, 2 until the next candidate
    bit fill_hold;
    longint hold_max;
    longint gave_up;  // held responses sent after hold_max
    int spill_open[256];  // AW accepted, B not yet delivered
    int fill_open[256];  // AR accepted, R not yet delivered
    longint fill_answered[256];  // last fill delivered
    longint candidate_at[256];  // last candidate accepted
    longint window_base, window_limit, spill_base;
    longint node_reads, fill_reads, spill_writes, beats;
    longint spill_errors, fill_errors;
    longint ar_seen, aw_seen;  // first cycle of the address now presented

    function new();
      ar_chance = tb_cfg("ar_ready", 0.9);
      aw_chance = tb_cfg("aw_ready", 0.9);
      w_chance = tb_cfg("w_ready", 0.9);
      spill_error = tb_cfg("spill_error", 0.0);
      fill_error = tb_cfg("fill_error", 0.0);
      b_late = tb_cfg("b_late", 0.0);
      b_hold = int'(tb_cfg("b_hold", 0));
      fill_hold = tb_cfg("fill_hold", 0) != 0;
      hold_max = longint'(tb_cfg("hold_max", 5000));
      spill_errors = 0;
      fill_errors = 0;
      window_base = tb_window_base();
      window_limit = tb_window_limit();
      spill_base = tb_spill_base();
    endfunction

    function automatic bit draw(real chance);
      return real'(tb_random(MEMORY_STREAM) % 1000000) < chance * 1000000.0;
    endfunction

    function automatic void reset();
      reads.delete();
      aw_queue.delete();
      w_queue.delete();
      b_queue.delete();
      foreach (node_busy[i]) node_busy[i] = 0;
      foreach (spill_open[i]) spill_open[i] = 0;
      foreach (fill_open[i]) fill_open[i] = 0;
      foreach (fill_answered[i]) fill_answered[i] = -1;
      foreach (candidate_at[i]) candidate_at[i] = -1;
      r_valid = 0;
      b_valid = 0;
      node_reads = 0;
      fill_reads = 0;
      spill_writes = 0;
      ar_seen = -1;
      aw_seen = -1;
    endfunction

    function automatic bit quiet();
      return reads.size() == 0 && aw_queue.size() == 0 && w_queue.size() == 0 &&
          b_queue.size() == 0 && !b_valid && !r_valid;
    endfunction

    function automatic int slot_of(longint addr);
      return int'(((addr - spill_base) >> 10) & 'hFF);
    endfunction

    // A held response waits for its ray's final response, at most hold_max cycles
    function automatic bit waiting(int hold, longint addr, longint issued);
      if (hold == 2) return candidate_at[slot_of(addr)] < issued;
      return hold != 0 && tb_slot_ended(addr, issued) == 0;
    endfunction

    function automatic bit held(int hold, longint addr, longint issued);
      return waiting(hold, addr, issued) && cycle < issued + hold_max;
    endfunction

    function automatic void note_release(int hold, longint addr, longint issued);
      if (waiting(hold, addr, issued)) gave_up++;
    endfunction

    function automatic void check_ar(axi_ax_t ar);
      longint addr;
      addr = longint'(ar.addr);
      if (ar.size != 3'd5 || ar.burst != AXI_BURST_INCR || ar.cache != 4'b0011 || ar.prot != 3'b000)
        fail($sformatf("AR attributes size %0d burst %0d cache %b prot %b", ar.size, ar.burst,
                       ar.cache, ar.prot));
      if (ar.id == AXI_ID_FILL) begin
        if (ar.len != 0) fail($sformatf("fill read with length %0d", ar.len + 1));
        if (addr < spill_base || addr + 32 > spill_base + 256 * 1024 || addr[4:0] != 0)
          fail($sformatf("fill read at %h outside the spill area", addr));
      end else begin
        if (ar.id >= 128) fail($sformatf("node read with ID %h", ar.id));
        else if (node_busy[ar.id[6:0]]) fail($sformatf("node read ID %0d reused before RLAST", ar.id));
        // A static record is read as its own 64-byte half, a motion record as its line.
        if (ar.len != 3 && ar.len != 1) fail($sformatf("node read with length %0d", ar.len + 1));
        if (ar.len == 3 && addr[6:0] != 0) fail($sformatf("node read at %h not line aligned", addr));
        if (ar.len == 1 && addr[5:0] != 0) fail($sformatf("record read at %h not aligned", addr));
        if (addr >= spill_base && addr < spill_base + 256 * 1024)
          fail($sformatf("node read at %h inside the spill area", addr));
        else if (tb_line_expected(addr) == 0)
          fail($sformatf("node read of line %0d that no ray visits", (addr - window_base) / 128));
      end
      if (addr < window_base || addr + 32 * (ar.len + 1) > window_limit)
        fail($sformatf("read at %h outside the window", addr));
    endfunction

    function automatic void check_aw(axi_ax_t aw);
      longint addr;
      addr = longint'(aw.addr);
      if (aw.id != AXI_ID_SPILL || aw.len != 0 || aw.size != 3'd5 || aw.burst != AXI_BURST_INCR ||
          aw.cache != 4'b0011 || aw.prot != 3'b000)
        fail($sformatf("AW attributes id %h len %0d size %0d burst %0d cache %b prot %b", aw.id,
                       aw.len, aw.size, aw.burst, aw.cache, aw.prot));
      if (addr < spill_base || addr + 32 > spill_base + 256 * 1024 || addr[4:0] != 0)
        fail($sformatf("spill write at %h outside the spill area", addr));
      if (addr < window_base || addr + 32 > window_limit)
        fail($sformatf("write at %h outside the window", addr));
    endfunction

    function automatic void tick(axi_req_t req);
      // AR
      if (req.ar_valid && ar_seen < 0) ar_seen = cycle;
      if (req.aw_valid && aw_seen < 0) aw_seen = cycle;
      if (req.ar_valid && ar_ready) begin
        burst_t burst;
        check_ar(req.ar);
        burst.issued = ar_seen;
        ar_seen = -1;
        burst.id = req.ar.id;
        burst.addr = longint'(req.ar.addr);
        burst.beats = int'(req.ar.len) + 1;
        burst.sent = 0;
        burst.due = cycle + LATENCY;
        burst.error_beat = -1;
        if (req.ar.id != AXI_ID_FILL) begin
          if (req.ar.id < 128) node_busy[req.ar.id[6:0]] = 1;
          if (tb_line_error(burst.addr) != 0) burst.error_beat = int'(tb_random(MEMORY_STREAM) % burst.beats);
          node_reads++;
          tb_node_read(burst.addr);
        end else begin
          fill_reads++;
          fill_open[slot_of(burst.addr)]++;
          if (draw(fill_error)) burst.error_beat = 0;
        end
        reads.push_back(burst);
      end

      // R
      if (r_valid && req.r_ready) begin
        beats++;
        if (r.resp != AXI_RESP_OKAY) begin
          tb_cover_read_error(reads[r_burst].id == AXI_ID_FILL, reads[r_burst].sent);
          if (reads[r_burst].id == AXI_ID_FILL) begin
            fill_errors++;
            tb_stack_error(int'(ST_AXI_READ), reads[r_burst].addr, reads[r_burst].issued);
          end else begin
            tb_node_error();
          end
        end
        reads[r_burst].sent++;
        if (reads[r_burst].sent == reads[r_burst].beats) begin
          if (reads[r_burst].id < 128) node_busy[reads[r_burst].id[6:0]] = 0;
          if (reads[r_burst].id == AXI_ID_FILL) begin
            fill_open[slot_of(reads[r_burst].addr)]--;
            fill_answered[slot_of(reads[r_burst].addr)] = cycle;
          end
          reads.delete(r_burst);
        end
        r_valid = 0;
      end
      if (!r_valid) pick_beat();

      // AW, W and B
      if (req.aw_valid && aw_ready) begin
        aw_entry_t entry;
        check_aw(req.aw);
        entry.ax = req.aw;
        entry.issued = aw_seen;
        aw_seen = -1;
        aw_queue.push_back(entry);
        spill_open[slot_of(longint'(req.aw.addr))]++;
      end
      if (req.w_valid && w_ready) begin
        if (req.w.strb != '1 || !req.w.last) fail("W beat without full strobes or WLAST");
        w_queue.push_back(req.w);
      end
      while (aw_queue.size() > 0 && w_queue.size() > 0) begin
        aw_entry_t aw;
        axi_w_t w;
        b_entry_t entry;
        aw = aw_queue.pop_front();
        w = w_queue.pop_front();
        entry.resp = draw(spill_error) ? 2'b10 : AXI_RESP_OKAY;
        // a failed write stores references that no correct walk can use
        if (entry.resp != AXI_RESP_OKAY) tb_mem_poison(longint'(aw.ax.addr));
        else if (tb_mem_write(longint'(aw.ax.addr), w.data, w.strb) != 0)
          fail($sformatf("spill write at %h refused by the memory", aw.ax.addr));
        spill_writes++;
        entry.due = cycle + 20 + longint'(tb_random(MEMORY_STREAM) % 200);
        if (draw(b_late)) entry.due += 800 + longint'(tb_random(MEMORY_STREAM) % 2000);
        if (b_queue.size() > 0 && b_queue[$].due > entry.due) entry.due = b_queue[$].due;
        entry.id = aw.ax.id;
        entry.addr = longint'(aw.ax.addr);
        entry.issued = aw.issued;
        b_queue.push_back(entry);
      end
      if (b_valid && req.b_ready) begin
        b_valid = 0;
        spill_open[slot_of(b_addr)]--;
        if (b.resp != AXI_RESP_OKAY) begin
          spill_errors++;
          tb_stack_error(int'(ST_AXI_WRITE), b_addr, b_issued);
        end
      end
      if (!b_valid && b_queue.size() > 0 && b_queue[0].due <= cycle &&
          !held(b_hold, b_queue[0].addr, b_queue[0].issued)) begin
        b_entry_t entry;
        entry = b_queue.pop_front();
        note_release(b_hold, entry.addr, entry.issued);
        b_valid = 1;
        b.id = entry.id;
        b.resp = entry.resp;
        b_addr = entry.addr;
        b_issued = entry.issued;
      end

      ar_ready = draw(ar_chance);
      aw_ready = draw(aw_chance);
      w_ready = draw(w_chance);
    endfunction

    // One beat a cycle, from any burst that is due, oldest first within an ID
    function automatic void pick_beat();
      int eligible[$];
      bit seen_fill;
      bit [255:0] data;
      int status;
      seen_fill = 0;
      foreach (reads[i]) begin
        if (reads[i].id == AXI_ID_FILL) begin
          // fills share one ID, so only the oldest may return
          if (seen_fill) continue;
          seen_fill = 1;
          if (held(int'(fill_hold), reads[i].addr, reads[i].issued)) continue;
        end
        if (reads[i].due <= cycle) eligible.push_back(i);
      end
      if (eligible.size() == 0) return;
      r_burst = eligible[tb_random(MEMORY_STREAM) % eligible.size()];
      if (reads[r_burst].id == AXI_ID_FILL)
        note_release(int'(fill_hold), reads[r_burst].addr, reads[r_burst].issued);
      status = tb_mem_read(reads[r_burst].addr + 32 * reads[r_burst].sent, data);
      r.id = reads[r_burst].id;
      r.data = data;
      r.last = (reads[r_burst].sent + 1 == reads[r_burst].beats);
      r.resp = (reads[r_burst].error_beat == reads[r_burst].sent || status == 2) ? 2'b10 :
          AXI_RESP_OKAY;
      if (r.resp != AXI_RESP_OKAY && r.id == AXI_ID_FILL) r.data = {8{32'hDEAD_BEEF}};
      r_valid = 1;
    endfunction
  endclass

  // APB4 DRIVER

  typedef enum int {
    OP_WRITE,
    OP_READ,
    OP_READ_CHECK,
    OP_WRITE_ERR,
    OP_READ_ERR,
    OP_WAIT_IDLE,
    OP_LOG_STATUS,
    OP_LOG_HEAD0,
    OP_LOG_HEAD1,
    OP_FINAL,
    OP_PAUSE,
    OP_RESUME_INTAKE,
    OP_STATUS,
    OP_BIN_WRITE,
    OP_TRIAL_REFUSED,
    OP_STATUS_EXPECT,
    OP_STATUS_PROBE
  } op_kind_e;

  typedef struct {
    op_kind_e kind;
    logic [11:0] addr;
    logic [31:0] data;
    logic [31:0] mask;
    logic [3:0] strb;
  } apb_op_t;

  class apb_driver;
    apb_op_t queue[$];
    apb_op_t current;
    int phase;  // 0 idle, 1 setup, 2 access
    apb_req_t req;
    bit done;
    logic [31:0] rdata;
    bit slverr;
    apb_op_t finished;

    function automatic void reset();
      queue.delete();
      phase = 0;
      req = '0;
      done = 0;
    endfunction

    function automatic void push(op_kind_e kind, logic [11:0] addr, logic [31:0] data = 0,
                                 logic [31:0] mask = '1, logic [3:0] strb = 4'hF);
      apb_op_t op;
      op.kind = kind;
      op.addr = addr;
      op.data = data;
      op.mask = mask;
      op.strb = strb;
      queue.push_back(op);
    endfunction

    function automatic void push_front(op_kind_e kind, logic [11:0] addr);
      apb_op_t op;
      op = '{kind: kind, addr: addr, data: 0, mask: '1, strb: 4'hF};
      queue.push_front(op);
    endfunction

    function automatic bit busy();
      return phase != 0 || queue.size() > 0;
    endfunction

    function automatic void tick(apb_rsp_t rsp);
      done = 0;
      if (phase == 2 && rsp.pready) begin
        done = 1;
        finished = current;
        rdata = rsp.prdata;
        slverr = rsp.pslverr;
        phase = 0;
        req = '0;
      end else if (phase == 1) begin
        phase = 2;
        req.penable = 1;
      end
      if (phase == 0 && !done && queue.size() > 0) begin
        current = queue.pop_front();
        phase = 1;
        req.psel = 1;
        req.penable = 0;
        req.paddr = current.addr;
        req.pwrite = (current.kind == OP_WRITE || current.kind == OP_WRITE_ERR ||
                      current.kind == OP_PAUSE || current.kind == OP_RESUME_INTAKE ||
                      current.kind == OP_BIN_WRITE || current.kind == OP_TRIAL_REFUSED);
        req.pwdata = current.data;
        req.pstrb = req.pwrite ? current.strb : 4'h0;
        req.pprot = 3'b000;
      end
    endfunction
  endclass

  // DUT

  logic clk = 0;
  logic rst_n = 1;
  logic ray_valid, ray_ready;
  ray_req_t ray;
  logic resume_valid, resume_ready;
  resume_t resume;
  logic resp_valid, resp_ready;
  resp_t resp;
  axi_req_t axi_req;
  axi_rsp_t axi_rsp;
  apb_req_t apb_req;
  apb_rsp_t apb_rsp;
  logic irq;

  always #1 clk = ~clk;

  xrt_top u_dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .ray_valid   (ray_valid),
      .ray_ready   (ray_ready),
      .ray         (ray),
      .resume_valid(resume_valid),
      .resume_ready(resume_ready),
      .resume      (resume),
      .resp_valid  (resp_valid),
      .resp_ready  (resp_ready),
      .resp        (resp),
      .axi_req     (axi_req),
      .axi_rsp     (axi_rsp),
      .apb_req     (apb_req),
      .apb_rsp     (apb_rsp),
      .irq         (irq)
  );

  // COVER POINTS
  // The record kind of a read is known only inside the fetch unit, so its
  // lookups are probed by name, and a flat netlist leaves them at zero.

  logic fetch_lookup_valid;
  fetch_req_t fetch_lookup;
  logic fetch_lookup_hit;
  logic fetch_alloc_valid;
  logic [MSHR_W-1:0] fetch_alloc_index;

`ifndef XRT_GATE_NETLIST
  assign fetch_lookup_valid = u_dut.u_fetch.s1_fire;
  assign fetch_lookup = u_dut.u_fetch.s1;
  assign fetch_lookup_hit = u_dut.u_fetch.s1_hit;
  assign fetch_alloc_valid = u_dut.u_fetch.alloc_valid;
  assign fetch_alloc_index = u_dut.u_fetch.free_index;
`else
  assign fetch_lookup_valid = 1'b0;
  assign fetch_lookup = '0;
  assign fetch_lookup_hit = 1'b0;
  assign fetch_alloc_valid = 1'b0;
  assign fetch_alloc_index = '0;
`endif

  tb_cover u_cover (
      .clk         (clk),
      .rst_n       (rst_n),
      .ray_valid   (ray_valid),
      .ray_ready   (ray_ready),
      .ray         (ray),
      .resp_valid  (resp_valid),
      .resp_ready  (resp_ready),
      .resp        (resp),
      .axi_req     (axi_req),
      .axi_rsp     (axi_rsp),
      .lookup_valid(fetch_lookup_valid),
      .lookup      (fetch_lookup),
      .lookup_hit  (fetch_lookup_hit),
      .alloc_valid (fetch_alloc_valid),
      .alloc_index (fetch_alloc_index)
  );

  function automatic void tb_cover_read_error(bit fill, int beat);
    u_cover.sample_read_error(fill, beat);
  endfunction

  function automatic void tb_cover_window_open();
    u_cover.sample_window_open();
  endfunction

  // LATENCY MONITOR
  // It probes the fetch and traversal units by name, which a flat netlist
  // does not have, so the gate-level run leaves it out.

`ifndef XRT_GATE_NETLIST
  tb_latency u_latency (
      .clk            (clk),
      .rst_n          (rst_n),
      .lookup_valid   (u_dut.u_fetch.s1_fire),
      .lookup         (u_dut.u_fetch.s1),
      .lookup_to_s2   (u_dut.u_fetch.s1_to_s2),
      .lookup_hit     (u_dut.u_fetch.s1_hit),
      .alloc_valid    (u_dut.u_fetch.alloc_valid),
      .alloc_index    (u_dut.u_fetch.free_index),
      .append_valid   (u_dut.u_fetch.append_valid),
      .append_req     (u_dut.u_fetch.append_req),
      .append_overflow(u_dut.u_fetch.append_overflow),
      .append_index   (u_dut.u_fetch.append_index),
      .r_valid        (u_dut.u_fetch.r_valid),
      .r_id           (u_dut.u_fetch.r_id),
      .r_last         (u_dut.u_fetch.r_last),
      .decide_valid   (u_dut.u_trav.rec_en),
      .decide_push_en (u_dut.u_trav.rec.push_en),
      .decide_push    (u_dut.u_trav.rec.push),
      .transform_valid(u_dut.u_fetch.xform_valid),
      .starve_pick    (u_dut.u_sched.take_starve)
  );

  // age classes of the bin turns
  tb_turns #(
      .EPOCH_RAYS(XRT_CFG_DEFAULT.epoch_rays)
  ) u_turns (
      .clk          (clk),
      .rst_n        (rst_n),
      .claim        (u_dut.u_intake.u_bin.claim),
      .turn_start   (u_dut.u_intake.u_bin.start),
      .bypass       (u_dut.u_intake.u_bin.bypass),
      .out_valid    (u_dut.u_intake.u_bin.out_valid),
      .out_tag      (u_dut.u_intake.u_bin.out_entry.tag),
      .decide_valid (u_dut.u_trav.t1_valid),
      .decide_action(u_dut.u_trav.t1_action),
      .decide_new   (u_dut.u_trav.t1_new),
      .push_valid   (u_dut.sched_push_valid),
      .push         (u_dut.sched_push),
      .push_class   (u_dut.u_sched.new_class)
  );

  // ready to pick at the scheduler
  tb_waits u_waits (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(u_dut.sched_push_valid),
      .push      (u_dut.sched_push),
      .pick_valid(u_dut.pick_valid),
      .pick_ready(u_dut.pick_ready),
      .pick      (u_dut.pick)
  );
`endif

  // STATE

  shader_model shader;
  axi_memory memory;
  apb_driver apb;
  int num_rays;
  int resets_left;
  int reset_points[$];
  bit setup_done;
  bit final_done;
  bit measure;
  longint last_progress;
  longint watchdog;
  longint max_cycles;
  longint perf_clear_cycle;
  longint perf_read_cycle;
  logic [31:0] log_head0;
  longint dropped_seen;
  int log_reads_left;
  bit busy_check_done;
  logic [31:0] final_values[string];
  int special_salt;
  longint paused_at = -1;
  bit pause_done;
  bit first_cycle_check;

  // bin buffer
  logic [31:0] bin_ctrl_now;
  int bin_write_next;
  int bin_write_kind;
  longint bin_write_when;
  longint bin_writes_in_flight;
  longint status_poll;
  longint status_next;
  int bin_entries_max;
  longint bin_full_seen;
  longint status_reads;
  bit ready_now, ready_before;  // ray_ready in this cycle and the one before
  int reset_bin_entries;
  bit bin_reset_due;
  longint final_wait_start = -1;
  longint memory_quiet_since = -1;

  // bin order rounds
  logic [3:0] bin_skip_now;
  bit order_mode;
  bit order_done;
  bit order_reset_due;
  bit order_probes;  // BIN_ENTRIES read next to an acceptance, at the pauses of a round
  int probe_entries;  // rays in bins before the probe ray
  int probe_reads[$];  // BIN_ENTRIES of the probe's reads
  bit probe_late;  // the reads go out a cycle after the probe ray
  bit probe_good;
  int probe_pair;  // first read of an early tail probe above probe_entries, or -1
  bit order_broken;  // a release differed from the model, later ones are not compared
  int order_round;
  int order_phase;
  int order_steps;
  int order_compared;  // releases compared with the model in the round
  longint order_full_waits;  // cycles with 256 rays in bins, no slot free and a ray waiting
  longint order_ready_checks;  // cycles in which ray_ready had to be high
  int probes_done;
  int order_good;  // good rays of the round accepted
  int order_let_go;  // ray whose answer was let go in this step, or -1
  bit order_final_seen, order_release_seen, order_expect_release;
  bit order_write_done, order_drain_done;
  longint order_at;
  longint order_final_at;
  longint order_ray_event;  // last acceptance or final response of a bad ray
  int order_bad_open;  // bad rays of the round accepted without their final response
  int holders[$];  // rays holding a slot on a held candidate, oldest first
  bit order_seen[int];  // rays of the round seen taking a slot

  // window writes next to an acceptance
  bit window_trials;
  int trial_state;
  int trial_count;
  longint trial_at;
  longint trials_refused;

  function automatic ray_req_t make_ray(int index);
    ray_req_t r;
    for (int a = 0; a < 3; a++) begin
      r.origin[a] = tb_ray_word(index, a);
      r.dir[a] = tb_ray_word(index, 3 + a);
    end
    r.tmin = tb_ray_word(index, 6);
    r.tmax = tb_ray_word(index, 7);
    r.flags = 16'(tb_ray_word(index, 8));
    r.mask = 8'(tb_ray_word(index, 9));
    r.tlas_root = tb_ray_word(index, 10);
    r.ray_time = tb_ray_word(index, 12);
    r.tag = 16'(tb_ray_word(index, 11));
    return r;
  endfunction

  // APB SEQUENCES

  function automatic void program_unit();
    longint base, limit, spill;
    base = tb_window_base();
    limit = tb_window_limit();
    spill = tb_spill_base();
    apb.push(OP_WAIT_IDLE, R_STATUS);
    apb.push(OP_READ_CHECK, R_VERSION, tb_version());
    apb.push(OP_READ_ERR, 12'h100);
    apb.push(OP_READ_CHECK, R_CTRL, 32'h1);
    apb.push(OP_READ_CHECK, R_WIN_BASE_LO, 32'h0);
    apb.push(OP_WRITE, R_WIN_BASE_LO, 32'(base) | 32'h7F);
    apb.push(OP_WRITE, R_WIN_BASE_HI, 32'(base >> 32));
    apb.push(OP_WRITE, R_WIN_LIMIT_LO, 32'(limit));
    apb.push(OP_WRITE, R_WIN_LIMIT_HI, 32'(limit >> 32));
    apb.push(OP_WRITE, R_SPILL_LO, 32'(spill) | 32'h3FF);
    apb.push(OP_WRITE, R_SPILL_HI, 32'(spill >> 32));
    apb.push(OP_READ_CHECK, R_WIN_BASE_LO, 32'(base) & 32'hFFFF_FF80);
    apb.push(OP_READ_CHECK, R_WIN_BASE_HI, 32'(base >> 32) & 32'hFFFF);
    apb.push(OP_READ_CHECK, R_WIN_LIMIT_LO, 32'(limit) & 32'hFFFF_FF80);
    apb.push(OP_READ_CHECK, R_SPILL_LO, 32'(spill) & 32'hFFFF_FC00);
    // byte lanes: only lane 0 is written
    apb.push(OP_WRITE, R_VISIT_LIMIT, 32'h00AB_CD55, '1, 4'b0001);
    apb.push(OP_READ_CHECK, R_VISIT_LIMIT, (32'd4096 & 32'hFFFF_FF00) | 32'h55);
    apb.push(OP_WRITE, R_VISIT_LIMIT, 32'(tb_visit_limit()));
    apb.push(OP_READ_CHECK, R_VISIT_LIMIT, 32'(tb_visit_limit()));
    apb.push(OP_WRITE, R_IRQ_ENABLE, 32'h1);
    program_bins();
    apb.push(OP_WRITE, R_CTRL, 32'h3);
    apb.push(OP_WRITE, R_PERF_CYCLES, 32'h0);
    apb.push(OP_FINAL, 12'h0, 32'd1);  // marks the end of the setup
  endfunction

  function automatic void program_bins();
    int value;
    logic [31:0] reset_ctrl;
    reset_ctrl = tb_bin_ctrl_reset();
    apb.push(OP_READ_CHECK, R_BIN_CTRL, reset_ctrl);
    apb.push(OP_READ_CHECK, R_BIN_SKIP, tb_bin_skip_reset());

    // byte lane 1 alone carries CELL_EXP
    apb.push(OP_WRITE, R_BIN_CTRL, 32'h0000_A502, '1, 4'b0010);
    apb.push(OP_READ_CHECK, R_BIN_CTRL, (reset_ctrl & ~32'hFF00) | 32'hA500, BIN_CTRL_FIELDS);
    apb.push(OP_WRITE, R_BIN_CTRL, reset_ctrl);
    bin_ctrl_now = reset_ctrl;

    value = tb_bin_ctrl_value("bin", int'(bin_ctrl_now));
    if (value >= 0) begin
      apb.push(OP_WRITE, R_BIN_CTRL, value);
      apb.push(OP_READ_CHECK, R_BIN_CTRL, value, BIN_CTRL_FIELDS);
      bin_ctrl_now = value;
    end
    tb_bin_ctrl_set(int'(bin_ctrl_now));
    bin_skip_now = 4'(tb_bin_skip_reset());
    value = tb_bin_skip_value("bin");
    if (value >= 0) begin
      apb.push(OP_WRITE, R_BIN_SKIP, value);
      apb.push(OP_READ_CHECK, R_BIN_SKIP, value, 32'hF);
      bin_skip_now = 4'(value);
    end
  endfunction

  // BIN_CTRL and BIN_SKIP written under traffic
  function automatic void bin_write_step();
    string prefix;
    if (bin_write_kind < 0 || apb.busy()) return;
    if (bin_write_kind == 0 ? cycle - shader.released_at < bin_write_when :
        longint'(shader.next_ray) < bin_write_when)
      return;
    prefix = $sformatf("bin_write_%0d", bin_write_next);
    bin_register_writes(prefix);
    bin_write_next++;
    bin_write_kind = tb_bin_write_when(bin_write_next, bin_write_when);
  endfunction

  // WINDOW WRITES NEXT TO AN ACCEPTANCE
  // Each trial waits for the unit to be idle for a while and writes a window
  // register, which must be taken. It then presents one ray and a write of
  // the same register together, so the write's access phase falls in the
  // cycle after the acceptance and must get PSLVERR.

  function automatic logic [11:0] trial_register(int trial);
    case (trial % 4)
      0: return R_WIN_BASE_LO;
      1: return R_WIN_LIMIT_LO;
      2: return R_SPILL_LO;
      default: return R_CTRL;
    endcase
  endfunction

  function automatic logic [31:0] trial_value(logic [11:0] register);
    case (register)
      R_WIN_BASE_LO: return 32'(tb_window_base()) & 32'hFFFF_FF80;
      R_WIN_LIMIT_LO: return 32'(tb_window_limit()) & 32'hFFFF_FF80;
      R_SPILL_LO: return 32'(tb_spill_base()) & 32'hFFFF_FC00;
      default: return 32'h1;
    endcase
  endfunction

  function automatic void trial_step(bit ray_fire);
    logic [11:0] register;
    logic [31:0] value;
    register = trial_register(trial_count);
    value = trial_value(register);
    case (trial_state)
      0:
      if (shader.next_ray < num_rays && !shader.valid && tb_in_flight() == 0 &&
          shader.queue.size() == 0 && !shader.resume_valid && !apb.busy()) begin
        apb.push(OP_WAIT_IDLE, R_STATUS);
        trial_state = 1;
      end
      1:
      if (!apb.busy()) begin
        trial_at = cycle + 16 + longint'(tb_random(CONTROL_STREAM) % 48);
        trial_state = 2;
      end
      2:
      if (cycle >= trial_at && !apb.busy()) begin
        if (register == R_CTRL) begin
          apb.push(OP_WRITE, R_CTRL, 32'h3);
        end else begin
          apb.push(OP_WRITE, register, value + (register == R_SPILL_LO ? 32'h400 : 32'h80));
          apb.push(OP_READ_CHECK, register, value + (register == R_SPILL_LO ? 32'h400 : 32'h80));
          apb.push(OP_WRITE, register, value);
        end
        apb.push(OP_READ_CHECK, register, value);
        trial_state = 3;
      end
      3:
      if (!apb.busy()) begin
        // the write reaches the unit with the ray, in the next cycle
        apb.push(OP_TRIAL_REFUSED, register,
                 register == R_CTRL ? 32'h2 : value ^ (register == R_SPILL_LO ? 32'h400 : 32'h80));
        apb.push(OP_READ_CHECK, register, value);
        shader.send_one = 1;
        trial_at = cycle;
        trial_state = 4;
      end
      default:
      if (cycle == trial_at + 2) begin
        if (!ray_fire) fail("a ray presented to the idle unit was not accepted in its first cycle");
        if (apb.phase != 2 || apb.current.kind != OP_TRIAL_REFUSED)
          fail("the trial write is not in its access phase in the cycle after the acceptance");
        trial_count++;
        trial_state = 0;
      end
    endcase
  endfunction

  // BIN ORDER ROUNDS
  // Each round first fills every slot with rays that hold it on a candidate
  // whose answer is held back. The rays of the round then enter the bin
  // buffer, where no slot takes them, and the slots are freed one at a time.
  // Every freed slot takes exactly one ray, whose candidate names it, so the
  // order of release is seen at the ports and compared with the rule of
  // Release order.

  function automatic int order_key(string name, int fallback);
    return int'(tb_cfg($sformatf("bin_round_%0d_%s", order_round, name), real'(fallback)));
  endfunction

  function automatic void expect_status(int entries, int slots, int idle);
    logic [31:0] value, mask;
    value = {7'b0, 9'(slots), 2'b0, 10'(entries), 3'b0, idle == 1};
    mask = idle < 0 ? STATUS_FIELDS & ~32'h1 : STATUS_FIELDS;
    apb.push(OP_STATUS_EXPECT, R_STATUS, value, mask);
  endfunction

  function automatic void order_begin(int round);
    order_round = round;
    order_phase = 0;
    order_steps = 0;
    order_compared = 0;
    order_good = 0;
    order_let_go = -1;
    order_write_done = 0;
    order_drain_done = 0;
    order_broken = 0;
    order_bad_open = 0;
    holders.delete();
    order_seen.delete();
    if (tb_bin_round(round, 0) < 0) begin
      order_done = 1;
      shader.ray_limit = num_rays;
      return;
    end
    shader.ray_limit = tb_bin_round(round, 1);
    shader.spacing = 8;
  endfunction

  function automatic void bin_register_writes(string prefix);
    int value;
    value = tb_bin_ctrl_value(prefix, int'(bin_ctrl_now));
    if (value >= 0) begin
      apb.push(OP_BIN_WRITE, R_BIN_CTRL, value);
      apb.push(OP_READ_CHECK, R_BIN_CTRL, value, BIN_CTRL_FIELDS);
      bin_ctrl_now = value;
    end
    value = tb_bin_skip_value(prefix);
    if (value >= 0) begin
      apb.push(OP_BIN_WRITE, R_BIN_SKIP, value);
      apb.push(OP_READ_CHECK, R_BIN_SKIP, value, 32'hF);
    end
  endfunction

  // A probe presents one ray with two STATUS reads. The probe accepts a read
  // that shows either its setup or its access cycle, so the first
  // read of an early probe (access phase in the cycle after the acceptance)
  // may show the ray or not. The second read shows a bad ray gone and a good
  // one still there. A late probe moves the first read one cycle on (setup
  // phase in the cycle after the acceptance). A bad ray is counted in that
  // cycle alone, so of an early and a late probe of bad rays exactly one
  // first read shows the ray, whichever cycle reads show.
  function automatic void order_probe(bit late);
    probe_entries = tb_order_entries();
    probe_good = tb_ray_good(shader.next_ray) != 0;
    probe_late = late;
    probe_reads.delete();
    if (!late) begin
      apb.push(OP_STATUS_PROBE, R_STATUS);
      apb.push(OP_STATUS_PROBE, R_STATUS);
    end
    shader.ray_limit = shader.next_ray + 1;
    order_at = cycle;
  endfunction

  function automatic void probe_check();
    string name;
    name = $sformatf("%s probe of %s ray %0d in round %0d, %0d rays in bins before it",
                     probe_late ? "late" : "early", probe_good ? "good" : "bad",
                     shader.ray_limit - 1, order_round, probe_entries);
    if (probe_reads.size() != 2) begin
      fail($sformatf("%s: %0d reads", name, probe_reads.size()));
      return;
    end
    if (probe_reads[0] < probe_entries || probe_reads[0] > probe_entries + 1)
      fail($sformatf("%s: first read shows %0d entries", name, probe_reads[0]));
    if (probe_reads[1] != probe_entries + (probe_good ? 1 : 0))
      fail($sformatf("%s: second read shows %0d entries, %0d expected", name, probe_reads[1],
                     probe_entries + (probe_good ? 1 : 0)));
    if (!probe_good && !probe_late) probe_pair = probe_reads[0] - probe_entries;
    if (!probe_good && probe_late && probe_pair >= 0 &&
        probe_pair + probe_reads[0] - probe_entries != 1)
      fail($sformatf("%s: the first reads of the early and the late probe show the bad ray %0d times, once expected",
                     name, probe_pair + probe_reads[0] - probe_entries));
    probes_done++;
  endfunction

  // the last two tail rays are kept for the probes at the end of the load
  function automatic int load_limit(int tail_start, int round_end);
    if (!order_probes) return round_end;
    return round_end - tail_start >= 2 ? round_end - 2 : tail_start;
  endfunction

  function automatic void order_tick(bit ray_fire, int fired, bit resp_fire, resp_t r);
    int fill_start, test_start, tail_start, round_end;
    if (!order_mode || order_done || !setup_done) return;
    fill_start = tb_bin_round(order_round, 0);
    test_start = tb_bin_round(order_round, 1);
    tail_start = tb_bin_round(order_round, 2);
    round_end = tb_bin_round(order_round, 3);

    // ray_ready against the claimed entries, before this cycle's events count
    if (order_phase >= 2 && order_phase <= 3 && tb_order_entries() >= BIN_DEPTH &&
        (order_let_go < 0 || !order_final_seen)) begin
      if (ray_valid) order_full_waits++;
      if (ray_ready)
        fail($sformatf("ray_ready high with %0d good rays in the bin buffer and no slot free",
                       tb_order_entries()));
    end
    if ((order_phase == 2 || order_phase == 5 || order_phase == 6) &&
        tb_order_entries() < BIN_DEPTH && order_bad_open == 0 &&
        cycle - order_ray_event > 2 && cycle - shader.last_fire > 1) begin
      order_ready_checks++;
      if (!ray_ready)
        fail($sformatf("ray_ready low with %0d rays in the bin buffer and no bad ray waiting",
                       tb_order_entries()));
    end

    // acceptances
    if (ray_fire && fired >= test_start && fired < round_end) begin
      if (fired >= tail_start && tb_ray_good(fired) != 0)
        fail($sformatf("tail ray %0d of bin order round %0d is good", fired, order_round));
      if (order_phase < 2) fail($sformatf("ray %0d accepted before its round loaded", fired));
      if (tb_order_enter(fired) < 0) begin
        order_bad_open++;
        order_ray_event = cycle;
      end else begin
        order_good++;
      end
    end

    // responses
    if (resp_fire && int'(r.tag) < num_rays) begin
      int tag;
      tag = int'(r.tag);
      if (r.kind == RESP_FINAL) begin
        if (tag == order_let_go) begin
          order_final_seen = 1;
          order_final_at = cycle;
        end
        if (tag >= test_start && tag < round_end && tb_ray_good(tag) == 0) begin
          order_bad_open--;
          order_ray_event = cycle;
        end
      end else if (tag >= fill_start && tag < test_start) begin
        holders.push_back(tag);
      end else if (tag >= test_start && tag < tail_start && !order_seen.exists(tag)) begin
        int predicted;
        order_seen[tag] = 1;
        holders.push_back(tag);
        if (order_phase != 3 || order_let_go < 0 || !order_final_seen || order_release_seen) begin
          fail($sformatf("ray %0d (bin %0d) took a slot in round %0d with no slot freed for it",
                         tag, tb_order_bin(tag), order_round));
        end else begin
          predicted = tb_order_next();
          order_release_seen = 1;
          if (!order_broken) order_compared++;
          if (!order_broken && predicted != tag) begin
            fail($sformatf("round %0d release %0d: ray %0d of bin %0d took the slot, Release order gives ray %0d of bin %0d",
                           order_round, order_steps, tag, tb_order_bin(tag), predicted,
                           tb_order_bin(predicted)));
            order_broken = 1;
          end
        end
      end
    end

    case (order_phase)
      // every slot held by a fill ray, nothing in a bin, counters clear
      0:
      if (shader.next_ray == test_start && !shader.valid && holders.size() == BIN_FILL &&
          tb_in_flight() == BIN_FILL && !apb.busy()) begin
        apb.push(OP_READ_CHECK, R_PERF_BIN_RAYS, 32'h0);
        apb.push(OP_READ_CHECK, R_PERF_BIN_TURNS, 32'h0);
        bin_register_writes($sformatf("bin_round_%0d", order_round));
        expect_status(0, BIN_FILL, 0);
        order_phase = 1;
      end
      1:
      if (apb.busy()) order_at = cycle;
      else if (cycle >= order_at + 4) begin
        tb_order_start(int'(bin_skip_now));
        shader.ray_limit = load_limit(tail_start, round_end);
        shader.spacing = order_key("spacing", 0);
        order_phase = 2;
      end
      // the round's rays enter their bins, one BIN_CTRL write among them
      2: begin
        if (!order_write_done && order_key("write_at", -1) >= 0 &&
            shader.next_ray - test_start >= order_key("write_at", -1)) begin
          // a ray drawn this cycle has not reached the port yet
          if (shader.valid && shader.index == shader.next_ray) shader.valid = 0;
          shader.ray_limit = shader.next_ray;
          order_write_done = 1;
          order_phase = 5;
        end else if (cycle >= shader.last_fire + 8 &&
                     (shader.next_ray == shader.ray_limit || tb_order_entries() == BIN_DEPTH) &&
                     !apb.busy()) begin
          if (order_probes && shader.next_ray < round_end && tb_order_entries() < BIN_DEPTH) begin
            probe_pair = -1;
            order_probe(0);
            order_phase = 8;
          end else begin
            shader.ray_limit = round_end;
            expect_status(tb_order_entries(), BIN_FILL, 0);
            order_at = cycle;
            order_phase = 3;
          end
        end
      end
      // the probe ray is accepted two cycles after it is drawn
      7, 8, 9: begin
        if (probe_late && cycle == order_at + 1) begin
          apb.push(OP_STATUS_PROBE, R_STATUS);
          apb.push(OP_STATUS_PROBE, R_STATUS);
        end
        if (cycle == order_at + 2 && !(ray_fire && fired == shader.ray_limit - 1)) begin
          fail($sformatf("probe ray %0d not accepted in its first cycle with %0d rays in the bin buffer",
                         shader.ray_limit - 1, tb_order_entries()));
        end else if (cycle > order_at + 2 && !apb.busy()) begin
          probe_check();
          if (order_phase == 8 && shader.next_ray < round_end && tb_order_entries() < BIN_DEPTH) begin
            order_probe(1);
            order_phase = 9;
          end else if (order_phase >= 8) begin
            shader.ray_limit = round_end;
            expect_status(tb_order_entries(), BIN_FILL, 0);
            order_at = cycle;
            order_phase = 3;
          end else begin
            shader.ray_limit = load_limit(tail_start, round_end);
            order_phase = 2;
          end
        end
      end
      5:
      if (!apb.busy() && cycle >= shader.last_fire + 4) begin
        bin_register_writes($sformatf("bin_round_%0d_write", order_round));
        order_phase = 6;
      end
      6:
      if (apb.busy()) order_at = cycle;
      else if (cycle >= order_at + 4) begin
        if (order_probes && shader.next_ray < tail_start && tb_order_entries() < BIN_DEPTH) begin
          order_probe(0);
          order_phase = 7;
        end else begin
          shader.ray_limit = load_limit(tail_start, round_end);
          order_phase = 2;
        end
      end
      // one slot freed at a time
      3:
      if (order_let_go >= 0) begin
        if (order_final_seen && (order_release_seen || !order_expect_release) &&
            cycle >= order_final_at + 4) begin
          order_steps++;
          order_let_go = -1;
          order_at = cycle;
          if (shader.next_ray == round_end && !shader.valid && cycle >= shader.last_fire + 4)
            expect_status(tb_order_entries(), holders.size(), -1);
        end else if (cycle - order_at > 4000) begin
          fail($sformatf("round %0d step %0d: no ray took the slot of ray %0d (final response %0d) in 4000 cycles, %0d rays in the bin buffer",
                         order_round, order_steps, order_let_go, order_final_seen,
                         tb_order_entries()));
          order_broken = 1;
          order_expect_release = 0;
          order_final_seen = 1;
          order_final_at = cycle;
        end
      end else if (apb.busy()) begin
        order_at = cycle;
      end else if (cycle >= order_at + 4) begin
        if (!order_drain_done && order_steps == order_key("drain_at", -1)) begin
          bin_register_writes($sformatf("bin_round_%0d_drain", order_round));
          order_drain_done = 1;
        end else if (order_steps == order_key("reset_at", -1)) begin
          order_reset_due = 1;
        end else if (holders.size() > 0) begin
          order_let_go = holders.pop_front();
          shader.let_go(order_let_go);
          order_final_seen = 0;
          order_release_seen = 0;
          order_expect_release = tb_order_entries() > 0;
          order_at = cycle;
        end else if (tb_in_flight() == 0 && shader.next_ray == round_end && !shader.valid) begin
          apb.push(OP_READ_CHECK, R_PERF_BIN_RAYS, 32'(order_good));
          if (!order_broken) apb.push(OP_READ_CHECK, R_PERF_BIN_TURNS, 32'(tb_order_turns()));
          apb.push(OP_WRITE, R_PERF_BIN_RAYS, 32'h0);
          apb.push(OP_WRITE, R_PERF_BIN_TURNS, 32'h0);
          expect_status(0, 0, 1);
          $display("bin order round %0d: %0d rays in bins released in %0d turns over %0d steps, %0d releases as the model gives",
                   order_round, order_good, tb_order_turns(), order_steps, order_compared);
          if (order_compared != order_good)
            fail($sformatf("round %0d: %0d of %0d releases compared", order_round, order_compared,
                           order_good));
          order_phase = 4;
        end
      end
      4: if (!apb.busy()) order_begin(order_round + 1);
      default: ;
    endcase
  endfunction

  // codes 2 to 15 in the ERR_COUNT array, BAD_TIME on its own
  function automatic logic [11:0] err_count_address(int code);
    return code == int'(ST_BAD_TIME) ? R_ERR_COUNT_TIME : R_ERR_COUNT + 12'(4 * code);
  endfunction

  function automatic void final_checks();
    apb.push(OP_WAIT_IDLE, R_STATUS);
    for (int c = 2; c <= int'(ST_BAD_TIME); c++) apb.push(OP_READ, err_count_address(c));
    apb.push(OP_READ_CHECK, R_ERR_COUNT, 32'h0);
    apb.push(OP_READ_CHECK, R_ERR_COUNT + 12'h4, 32'h0);
    apb.push(OP_LOG_STATUS, R_LOG_STATUS);
    apb.push(OP_READ, R_PERF_CYCLES);
    apb.push(OP_READ, R_PERF_ACCEPTED);
    apb.push(OP_READ, R_PERF_RETIRED);
    apb.push(OP_READ, R_PERF_BOX);
    apb.push(OP_READ, R_PERF_TRI);
    apb.push(OP_READ, R_PERF_XFORM);
    apb.push(OP_READ, R_PERF_HITS);
    apb.push(OP_READ, R_PERF_MISSES);
    apb.push(OP_READ, R_PERF_BIN_RAYS);
    apb.push(OP_READ, R_PERF_BIN_TURNS);
    apb.push(OP_READ_CHECK, R_STATUS, 32'h1, STATUS_FIELDS);
    apb.push(OP_FINAL, 12'h0, 32'd2);
    final_wait_start = cycle;
  endfunction

  function automatic void check_status(logic [31:0] status);
    int entries, slots;
    entries = int'(status[13:4]);
    slots = int'(status[24:16]);
    status_reads++;
    if (entries > bin_entries_max) bin_entries_max = entries;
    if (entries > BIN_DEPTH) fail($sformatf("STATUS shows %0d bin buffer entries", entries));
    if (slots > 256) fail($sformatf("STATUS shows %0d slots in use", slots));
    if (status[0] && (entries != 0 || slots != 0))
      fail($sformatf("STATUS shows IDLE with %0d bin buffer entries and %0d slots in use", entries,
                     slots));
  endfunction

  function automatic void apb_done();
    apb_op_t op;
    op = apb.finished;
    case (op.kind)
      OP_WRITE: if (apb.slverr) fail($sformatf("APB write to %h got PSLVERR", op.addr));
      OP_WRITE_ERR: if (!apb.slverr) fail($sformatf("APB write to %h while busy was taken", op.addr));
      OP_READ_ERR:
      if (!apb.slverr || apb.rdata != 0)
        fail($sformatf("APB read of unmapped %h: PSLVERR %0d data %h", op.addr, apb.slverr,
                       apb.rdata));
      OP_READ_CHECK: begin
        if (apb.slverr) fail($sformatf("APB read of %h got PSLVERR", op.addr));
        if ((apb.rdata & op.mask) != (op.data & op.mask))
          fail($sformatf("register %h reads %h, expected %h", op.addr, apb.rdata, op.data));
      end
      OP_READ: begin
        if (apb.slverr) fail($sformatf("APB read of %h got PSLVERR", op.addr));
        final_values[$sformatf("%h", op.addr)] = apb.rdata;
        if (op.addr == R_PERF_CYCLES) perf_read_cycle = cycle;
      end
      OP_WAIT_IDLE: begin
        check_status(apb.rdata);
        if (!apb.rdata[0]) begin
          if (final_wait_start >= 0 && cycle - final_wait_start > 1000 &&
              memory_quiet_since >= 0 && cycle - memory_quiet_since > 1000)
            fail($sformatf("the unit is not idle %0d cycles after the last response, no AXI transfer open, STATUS %h",
                           cycle - final_wait_start, apb.rdata));
          else apb.push_front(OP_WAIT_IDLE, R_STATUS);
        end
      end
      OP_STATUS: begin
        if (apb.slverr) fail("STATUS read got PSLVERR");
        check_status(apb.rdata);
        if (apb.rdata[13:4] == 10'(BIN_DEPTH)) begin
          if (ready_now && ready_before) fail("ray_ready high while STATUS shows the bin buffer full");
          if (!ready_now && !ready_before) begin
            bin_full_seen++;
            u_cover.sample_bin_full();
          end
        end
        if (reset_bin_entries > 0 && int'(apb.rdata[13:4]) >= reset_bin_entries) bin_reset_due = 1;
      end
      OP_BIN_WRITE: begin
        if (apb.slverr) fail($sformatf("APB write to %h got PSLVERR", op.addr));
        if (op.addr == R_BIN_CTRL) tb_bin_ctrl_set(int'(op.data));
        if (op.addr == R_BIN_SKIP) begin
          bin_skip_now = op.data[3:0];
          tb_order_skip(int'(op.data[3:0]));
        end
        if (tb_in_flight() > 0) begin
          bin_writes_in_flight++;
          u_cover.sample_bin_write(op.addr == R_BIN_SKIP, int'(op.data));
        end
      end
      OP_STATUS_EXPECT: begin
        string idle;
        idle = op.mask[0] ? $sformatf("%0d", op.data[0]) : "either";
        if (apb.slverr) fail("STATUS read got PSLVERR");
        check_status(apb.rdata);
        if ((apb.rdata & op.mask) != (op.data & op.mask))
          fail($sformatf("STATUS %h in bin order round %0d step %0d: BIN_ENTRIES %0d SLOTS_IN_USE %0d IDLE %0d, expected %0d, %0d and %s",
                         apb.rdata, order_round, order_steps, apb.rdata[13:4], apb.rdata[24:16],
                         apb.rdata[0], op.data[13:4], op.data[24:16], idle));
      end
      OP_STATUS_PROBE: begin
        if (apb.slverr) fail("STATUS read got PSLVERR");
        check_status(apb.rdata);
        probe_reads.push_back(int'(apb.rdata[13:4]));
        if (int'(apb.rdata[24:16]) != BIN_FILL)
          fail($sformatf("STATUS shows %0d slots in use in a probe, %0d expected", apb.rdata[24:16],
                         BIN_FILL));
      end
      OP_TRIAL_REFUSED: begin
        if (!apb.slverr)
          fail($sformatf("write to %h in the cycle after an acceptance was taken", op.addr));
        else begin
          trials_refused++;
          u_cover.sample_window_refused();
        end
      end
      OP_LOG_STATUS: begin
        int entries;
        entries = int'(apb.rdata[5:0]);
        dropped_seen = longint'(apb.rdata[31:16]);
        if (entries > 0 && irq !== 1'b1) fail("irq low with entries in the error log");
        if (entries > 32) fail($sformatf("LOG_STATUS shows %0d entries", entries));
        for (int k = 0; k < entries; k++) begin
          apb.push_front(OP_LOG_HEAD1, R_LOG_HEAD1);
          apb.push_front(OP_LOG_HEAD0, R_LOG_HEAD0);
        end
        log_reads_left = entries;
      end
      OP_LOG_HEAD0: begin
        log_head0 = apb.rdata;
        if (!apb.rdata[31]) fail("LOG_HEAD0 not valid while entries are counted");
      end
      OP_LOG_HEAD1: begin
        u_cover.sample_log(int'(log_head0[28:24]));
        void'(tb_log_entry(int'(log_head0[28:24]), int'(log_head0[23:16]), int'(log_head0[15:0]),
                           apb.rdata));
        log_reads_left--;
      end
      OP_PAUSE: begin
        if (apb.slverr) fail("CTRL write got PSLVERR");
        paused_at = cycle;
      end
      OP_RESUME_INTAKE: begin
        if (apb.slverr) fail("CTRL write got PSLVERR");
        paused_at = -1;
      end
      OP_FINAL: begin
        if (op.data == 1) begin
          setup_done = 1;
          perf_clear_cycle = cycle;
          shader.released = 1;
          shader.released_at = cycle;
        end else begin
          final_done = 1;
        end
      end
      default: ;
    endcase
  endfunction

  function automatic void check_minimum(string name, longint count);
    real minimum;
    minimum = tb_cfg({"expect_min_", name}, 0);
    if (real'(count) < minimum) fail($sformatf("%s seen %0d times, at least %0.0f expected", name,
                                               count, minimum));
  endfunction

  // Every turn releases between 1 and 32 rays of its bin, and every ray that
  // entered a bin has been released once the unit is idle.
  function automatic void compare_bins();
    longint bin_rays, turns;
    bin_rays = longint'(final_values[$sformatf("%h", R_PERF_BIN_RAYS)]);
    turns = longint'(final_values[$sformatf("%h", R_PERF_BIN_TURNS)]);
    $display("bin buffer: %0d rays entered a bin in %0d turns; STATUS read %0d times, at most %0d entries, full with ray_ready low %0d times",
             bin_rays, turns, status_reads, bin_entries_max, bin_full_seen);
    tb_bin_report();
    if (bin_rays > tb_accepted_good())
      fail($sformatf("PERF_BIN_RAYS %0d above the %0d good rays accepted", bin_rays,
                     tb_accepted_good()));
    if (bin_rays == 0 && turns != 0) fail($sformatf("PERF_BIN_TURNS %0d with no ray in a bin", turns));
    if (bin_rays > 0 && (turns < (bin_rays + 31) / 32 || turns > bin_rays))
      fail($sformatf("PERF_BIN_TURNS %0d for %0d rays in bins, %0d to %0d expected", turns,
                     bin_rays, (bin_rays + 31) / 32, bin_rays));
    if (tb_bins_used() < int'(tb_cfg("expect_min_bins", 0)) ||
        tb_bins_used() > int'(tb_cfg("expect_max_bins", 64)))
      fail($sformatf("the case rays fill %0d bins, %0.0f to %0.0f expected", tb_bins_used(),
                     tb_cfg("expect_min_bins", 0), tb_cfg("expect_max_bins", 64)));
    check_minimum("bin_full", bin_full_seen);
    check_minimum("bin_entries", longint'(bin_entries_max));
    check_minimum("bin_writes_in_flight", bin_writes_in_flight);
    if (order_mode)
      $display("bin order rounds: %0d cycles with a ray waiting on a full bin buffer, ray_ready checked high in %0d cycles, %0d STATUS probes",
               order_full_waits, order_ready_checks, probes_done);
    check_minimum("bin_order_full_waits", order_full_waits);
    check_minimum("bin_order_probes", probes_done);
    if (order_mode)
      $display("bin order turns: %0d by BIN_SKIP over the fullest bin, %0d of the fullest bin (%0d on a tie), %0d ended at a 32nd release with rays left, %0d with the bin empty",
               tb_order_rule(0), tb_order_rule(1), tb_order_rule(4), tb_order_rule(2),
               tb_order_rule(3));
    check_minimum("bin_turns_skip", tb_order_rule(0));
    check_minimum("bin_turns_fullest", tb_order_rule(1));
    check_minimum("bin_turns_epoch", tb_order_rule(2));
    check_minimum("bin_turns_tie", tb_order_rule(4));
    check_minimum("bin_order_ready_checks", order_ready_checks);
    if (bin_write_kind >= 0) fail($sformatf("bin write %0d of the case was never made", bin_write_next));
    if (window_trials && trials_refused != longint'(num_rays))
      fail($sformatf("%0d of %0d window writes after an acceptance refused", trials_refused, num_rays));
  endfunction

  function automatic void compare_final();
    longint box, tri_lines, xform, accepted;
    for (int c = 2; c <= int'(ST_BAD_TIME); c++) begin
      longint got, want, extra;
      got = longint'(final_values[$sformatf("%h", err_count_address(c))]);
      want = tb_expected_count(c);
      extra = tb_optional_count(c);
      if (got < want || got > want + extra)
        fail($sformatf("ERR_COUNT[%0d] is %0d, model expects %0d plus up to %0d", c, got, want,
                       extra));
    end
    if (dropped_seen < longint'(tb_events_left()) ||
        dropped_seen > longint'(tb_events_left() + tb_optional_left()))
      fail($sformatf("%0d expected events never logged, %0d dropped", tb_events_left(),
                     dropped_seen));
    if (tb_events_left() != 0 && dropped_seen == 0) tb_list_events(10);
    box = longint'(final_values[$sformatf("%h", R_PERF_BOX)]);
    tri_lines = longint'(final_values[$sformatf("%h", R_PERF_TRI)]);
    xform = longint'(final_values[$sformatf("%h", R_PERF_XFORM)]);
    accepted = longint'(final_values[$sformatf("%h", R_PERF_ACCEPTED)]);
    // rays ended early by a stack error make only the upper bound exact
    if (box > tb_expected_visits(0) || box < tb_expected_visits(0) - tb_visit_slack(0))
      fail($sformatf("PERF_VISITS_BOX %0d, model %0d less up to %0d", box, tb_expected_visits(0),
                     tb_visit_slack(0)));
    if (tri_lines > tb_expected_visits(1) + tb_expected_rereads() ||
        tri_lines < tb_expected_visits(1) + tb_expected_rereads() - tb_visit_slack(1) -
        tb_reread_slack())
      fail($sformatf("PERF_VISITS_TRI %0d, model %0d plus %0d re-reads less up to %0d", tri_lines,
                     tb_expected_visits(1), tb_expected_rereads(),
                     tb_visit_slack(1) + tb_reread_slack()));
    if (xform > tb_expected_visits(2) || xform < tb_expected_visits(2) - tb_visit_slack(2))
      fail($sformatf("PERF_VISITS_XFORM %0d, model %0d less up to %0d", xform,
                     tb_expected_visits(2), tb_visit_slack(2)));
    if (accepted != tb_accepted_good() && accepted != tb_accepted_all())
      fail($sformatf("PERF_RAYS_ACCEPTED %0d, model %0d good of %0d", accepted,
                     tb_accepted_good(), tb_accepted_all()));
    if (longint'(final_values[$sformatf("%h", R_PERF_RETIRED)]) != tb_finals())
      fail($sformatf("PERF_RAYS_RETIRED %0d, %0d final responses",
                     final_values[$sformatf("%h", R_PERF_RETIRED)], tb_finals()));
    if (longint'(final_values[$sformatf("%h", R_PERF_HITS)]) +
        longint'(final_values[$sformatf("%h", R_PERF_MISSES)]) < box + tri_lines + xform)
      fail("cache lookups fewer than delivered lines");
    if (longint'(final_values[$sformatf("%h", R_PERF_MISSES)]) < memory.node_reads - 0)
      fail($sformatf("PERF_CACHE_MISSES %0d below %0d node reads",
                     final_values[$sformatf("%h", R_PERF_MISSES)], memory.node_reads));
    if (irq !== 1'b0) fail("irq high with an empty error log");
    begin
      longint counted, elapsed;
      counted = longint'(final_values[$sformatf("%h", R_PERF_CYCLES)]);
      elapsed = perf_read_cycle - perf_clear_cycle;
      if (counted < elapsed - 4 || counted > elapsed + 4)
        fail($sformatf("PERF_CYCLES %0d, %0d cycles since its clear", counted, elapsed));
    end
    $display("visits box %0d tri %0d xform %0d, cache hits %0d misses %0d, node reads %0d, fills %0d, spills %0d",
             box, tri_lines, xform, final_values[$sformatf("%h", R_PERF_HITS)],
             final_values[$sformatf("%h", R_PERF_MISSES)], memory.node_reads, memory.fill_reads,
             memory.spill_writes);
    $display("triangle candidates resumed %0d, their line read again from memory %0d",
             tb_resumed_triangles(), tb_reread_after_resume());
    $display("stack errors: %0d spill writes, %0d fills; rays ended %0d and %0d, logged only %0d and %0d",
             memory.spill_errors, memory.fill_errors, tb_stack_outcome(0, 0),
             tb_stack_outcome(1, 0), tb_stack_outcome(0, 1), tb_stack_outcome(1, 1));
    check_minimum("write_end", tb_stack_outcome(0, 0));
    check_minimum("write_log", tb_stack_outcome(0, 1));
    check_minimum("fill_end", tb_stack_outcome(1, 0));
    check_minimum("fill_log", tb_stack_outcome(1, 1));
    $display("stack errors after the ray's final response: %0d writes, %0d fills; longest wait from an error logged in flight to its final response %0d cycles",
             tb_stack_after_end(0), tb_stack_after_end(1), tb_stack_gap_max());
    if (shader.resume_wait != 0 || memory.b_hold != 0 || memory.fill_hold)
      $display("held for hold_max cycles and then released: %0d candidate answers, %0d stack responses",
               shader.gave_up, memory.gave_up);
    check_minimum("write_after_end", tb_stack_after_end(0));
    check_minimum("fill_after_end", tb_stack_after_end(1));
    $display("spill blocks outside the window: %0d rays ended with WINDOW (%0d after spills inside it), %0d kept their own ending",
             tb_window_outcome(0), tb_window_after_spill(), tb_window_outcome(1));
    check_minimum("window_end", tb_window_outcome(0));
    check_minimum("window_after_spill", tb_window_after_spill());
    check_minimum("window_log", tb_window_outcome(1));
    $display("motion records: %0d rays entered one, %0d met one bad by interpolation alone, %0d one bad by a non-finite M1",
             tb_motion_rays(0), tb_motion_rays(1), tb_motion_rays(2));
    check_minimum("motion_entered", tb_motion_rays(0));
    check_minimum("motion_bad_interpolated", tb_motion_rays(1));
    check_minimum("motion_bad_m1", tb_motion_rays(2));
    check_minimum("spill_writes", memory.spill_writes);
    check_minimum("fill_reads", memory.fill_reads);
    if (tb_reread_after_resume() < longint'(tb_cfg("expect_min_reread", 0)))
      fail($sformatf("only %0d resumed candidates found their line evicted", tb_reread_after_resume()));
    if (reset_points.size() > 0) fail($sformatf("%0d resets of the case never made", reset_points.size()));
    compare_bins();
    if (measure) begin
      longint cycles, visits, lookups;
      real rays, hit_rate;
      cycles = shader.last_response - shader.first_request + 1;
      visits = box + tri_lines + xform;
      rays = real'(tb_accepted_case_good() > 0 ? tb_accepted_case_good() : 1);
      lookups = longint'(final_values[$sformatf("%h", R_PERF_HITS)]) +
          longint'(final_values[$sformatf("%h", R_PERF_MISSES)]);
      // lookups without a read of their own, as the cache model counts them
      hit_rate = real'(lookups - memory.node_reads) / real'(lookups > 0 ? lookups : 1);
      $display("MEASURE %s %s %s",
               $sformatf("visits %0d cycles %0d visits_per_cycle %0.3f good_rays %0d rays_per_kcycle %0.2f",
                         visits, cycles, real'(visits) / real'(cycles), tb_accepted_case_good(),
                         1000.0 * real'(tb_accepted_case_good()) / real'(cycles)),
               $sformatf("node_visits_per_ray %0.2f visits_per_ray %0.2f bytes_per_ray %0.1f",
                         real'(box) / rays, real'(visits) / rays, 32.0 * real'(memory.beats) / rays),
               $sformatf("lines_per_ray %0.2f hit_rate %0.4f", real'(memory.node_reads) / rays,
                         hit_rate));
      $display("FIGURE visits_per_cycle %0.3f", real'(visits) / real'(cycles));
      $display("FIGURE good_rays_per_kcycle %0.2f",
               1000.0 * real'(tb_accepted_case_good()) / real'(cycles));
      $display("FIGURE node_visits_per_ray %0.2f", real'(box) / rays);
      $display("FIGURE bytes_per_ray %0.1f", 32.0 * real'(memory.beats) / rays);
      $display("FIGURE lines_per_ray %0.2f", real'(memory.node_reads) / rays);
      $display("FIGURE hit_rate %0.4f", hit_rate);
    end
  endfunction

  // RESET

  task automatic do_reset(int hold);
    // assert between edges, released on a falling edge
    #0.4 rst_n = 0;
    tb_reset();
    shader.reset();
    memory.reset();
    apb.reset();
    setup_done = 0;
    ray_valid <= 0;
    resume_valid <= 0;
    resp_ready <= 0;
    axi_rsp <= '0;
    apb_req <= '0;
    repeat (hold) @(posedge clk);
    @(negedge clk);
    rst_n = 1;

    // first cycle after reset: every input port is used
    @(posedge clk);
    cycle++;
    shader.special_pending = tb_special_ray(special_salt++);
    shader.index = shader.special_pending;
    shader.valid = 1;
    ray <= make_ray(shader.index);
    ray_valid <= 1;
    begin
      shader_model::resume_entry_t bogus;
      bogus.due = cycle;
      bogus.handle = int'(tb_random(CONTROL_STREAM) % 4096);
      bogus.cmd = int'(tb_random(CONTROL_STREAM) % 4);
      bogus.t = 32'h3F80_0000;
      bogus.dup = 1;
      bogus.tag = -1;
      shader.current = bogus;
      shader.resume_valid = 1;
      resume.handle <= handle_t'(bogus.handle);
      resume.cmd <= resume_cmd_e'(bogus.cmd);
      resume.t <= bogus.t;
      resume_valid <= 1;
    end
    resp_ready <= 1;
    shader.resp_ready = 1;
    apb.push(OP_WRITE, R_IRQ_ENABLE, 32'h1);
    program_unit();
    apb.tick('0);
    apb_req <= apb.req;
    first_cycle_check = 1;
  endtask

  // MAIN LOOP

  initial begin
    string case_path;
    if (!$value$plusargs("case=%s", case_path)) begin
      $display("ERROR: no +case=FILE");
      $display("TEST FAILED");
      $finish;
    end
    // a real falling edge, so the asynchronous reset acts before the first clock
    #0.2 rst_n = 0;
    num_rays = tb_init(case_path);
    if (num_rays < 0) begin
      $display("TEST FAILED");
      $finish;
    end
    shader = new(num_rays);
    memory = new();
    shader.memory = memory;
    apb = new();
    watchdog = longint'(tb_cfg("watchdog", 40000));
    max_cycles = longint'(tb_cfg("max_cycles", 3000000));
    measure = tb_cfg("measure", 0) != 0;
    status_poll = longint'(tb_cfg("status_poll", 128));
    reset_bin_entries = int'(tb_cfg("reset_bin_entries", 0));
    window_trials = tb_cfg("window_after_accept", 0) != 0;
    shader.hold = window_trials;
    order_mode = tb_cfg("bin_rounds", 0) > 0;
    order_probes = tb_cfg("bin_probe", 0) != 0;
    order_ray_event = -1000;
    tb_order_reset();
    if (order_mode) begin
      shader.hold_case = 1;
      order_begin(1);
    end
    bin_write_next = 1;
    bin_write_kind = tb_bin_write_when(bin_write_next, bin_write_when);
    resets_left = int'(tb_cfg("resets", 0));
    for (int k = 1; k <= resets_left; k++) reset_points.push_back(num_rays * k / (resets_left + 2));

    ray_valid = 0;
    resume_valid = 0;
    resp_ready = 0;
    axi_rsp = '0;
    apb_req = '0;
    ray = '0;
    resume = '0;
    repeat (3) @(posedge clk);
    do_reset(4);
    last_progress = cycle;

    while (!final_done) begin
      bit ray_fire, resume_fire, resp_fire;
      int fired;
      resp_t resp_seen;
      @(posedge clk);
      cycle++;

      if (first_cycle_check) begin
        first_cycle_check = 0;
        if (!ray_ready || !resume_ready) fail("a port is not ready in the first cycle after reset");
      end

      tb_set_cycle(cycle);
      ready_before = ready_now;
      ready_now = ray_ready;
      bin_reset_due = 0;
      ray_fire = ray_valid && ray_ready;
      resume_fire = resume_valid && resume_ready;
      if (resume_fire) u_cover.sample_resume(shader.current.cmd, shader.current.dup);
      resp_fire = resp_valid && resp_ready;
      resp_seen = resp;
      if (ray_fire || resp_fire || (axi_rsp.r_valid && axi_req.r_ready)) last_progress = cycle;

      fired = shader.index;
      shader.ray_tick(ray_fire);
      shader.resume_tick(resume_fire);
      shader.resp_tick(resp_fire, resp_seen);
      memory.tick(axi_req);
      if (!memory.quiet()) memory_quiet_since = -1;
      else if (memory_quiet_since < 0) memory_quiet_since = cycle;
      u_cover.sample_events(tb_cover_take());
      apb.tick(apb_rsp);
      if (apb.done) apb_done();
      order_tick(ray_fire, fired, resp_fire, resp_seen);

      // reset in a bin order round, the next round starts after it
      if (order_reset_due) begin
        order_reset_due = 0;
        $display("reset at cycle %0d in bin order round %0d with %0d rays in the bin buffer",
                 cycle, order_round, tb_order_entries());
        do_reset(1 + int'(tb_random(CONTROL_STREAM) % 6));
        tb_order_reset();
        order_begin(order_round + 1);
        shader.next_ray = order_done ? num_rays : tb_bin_round(order_round, 0);
        last_progress = cycle;
        continue;
      end

      // mid-traffic reset, with rays in the bin buffer if the case asks for it
      if (reset_points.size() > 0 && shader.next_ray >= reset_points[0] && setup_done &&
          (reset_bin_entries == 0 || bin_reset_due)) begin
        void'(reset_points.pop_front());
        $display("reset at cycle %0d with %0d rays in flight", cycle, tb_in_flight());
        if (bin_reset_due) u_cover.sample_bin_reset();
        do_reset(1 + int'(tb_random(CONTROL_STREAM) % 6));
        last_progress = cycle;
        continue;
      end

      // log drain and a busy register write
      if (setup_done && !apb.busy() && cycle % 256 == 0) apb.push(OP_LOG_STATUS, R_LOG_STATUS);
      if (setup_done && !busy_check_done && tb_in_flight() > 16 && !apb.busy()) begin
        busy_check_done = 1;
        apb.push(OP_WRITE_ERR, R_WIN_BASE_LO, 32'h0);
        apb.push(OP_READ_CHECK, R_WIN_BASE_LO, 32'(tb_window_base()) & 32'hFFFF_FF80);
        apb.push(OP_WRITE_ERR, R_CTRL, 32'h3);
      end

      // bin buffer registers and STATUS
      if (setup_done) bin_write_step();
      if (setup_done && status_poll > 0 && !apb.busy() && cycle >= status_next) begin
        status_next = cycle + status_poll;
        apb.push(OP_STATUS, R_STATUS);
      end
      if (setup_done && window_trials) trial_step(ray_fire);

      // ENABLE low stops the intake, accepted rays still finish
      if (paused_at >= 0 && ray_fire && cycle > paused_at + 1)
        fail("a ray was accepted while CTRL.ENABLE was low");
      if (setup_done && !pause_done && tb_cfg("pause_intake", 0) != 0 &&
          shader.next_ray >= num_rays / 2 && !apb.busy()) begin
        pause_done = 1;
        apb.push(OP_PAUSE, R_CTRL, 32'h0);
      end
      if (paused_at >= 0 && cycle >= paused_at + 600 && !apb.busy())
        apb.push(OP_RESUME_INTAKE, R_CTRL, 32'h1);

      // end of run
      if (setup_done && shader.next_ray >= num_rays && !shader.valid && tb_in_flight() == 0 &&
          shader.queue.size() == 0 && !shader.resume_valid && !apb.busy() && final_values.size() == 0 &&
          (!order_mode || order_done))
        final_checks();

      if (cycle - last_progress > watchdog) begin
        fail($sformatf("no progress for %0d cycles, %0d rays in flight", watchdog, tb_in_flight()));
        break;
      end
      if (cycle > max_cycles) begin
        fail("cycle limit reached");
        break;
      end

      // drive
      ray_valid <= shader.valid;
      if (shader.valid) ray <= make_ray(shader.index);
      resume_valid <= shader.resume_valid;
      resume.handle <= handle_t'(shader.current.handle);
      resume.cmd <= resume_cmd_e'(shader.current.cmd);
      resume.t <= shader.current.t;
      resp_ready <= shader.resp_ready;
      apb_req <= apb.req;
      axi_rsp.ar_ready <= memory.ar_ready;
      axi_rsp.aw_ready <= memory.aw_ready;
      axi_rsp.w_ready <= memory.w_ready;
      axi_rsp.r_valid <= memory.r_valid;
      axi_rsp.r <= memory.r;
      axi_rsp.b_valid <= memory.b_valid;
      axi_rsp.b <= memory.b;
    end

    if (final_done) compare_final();
`ifndef XRT_GATE_NETLIST
    errors += u_latency.report(tb_cfg("latency_check", 0) != 0,
                               tb_cfg("latency_targets", 0) != 0);
    u_waits.report();
`endif
    tb_summary();
    errors += tb_errors();
    $display("cycles %0d, errors %0d", cycle, errors);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
