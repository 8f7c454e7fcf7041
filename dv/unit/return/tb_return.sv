// Checks xrt_return for responses, sequence numbers, resume checks, slot release and log events.
module tb_return;
  import xrt_pkg::*;

`ifdef RETURN_TB_DEFAULT
  localparam xrt_cfg_t CFG = XRT_CFG_DEFAULT;
`else
  localparam xrt_cfg_t CFG = XRT_CFG_SMALL;
`endif
  localparam int SLOTS = CFG.num_slots;
  localparam int RANDOM_CYCLES = SLOTS > 64 ? 30000 : 40000;
  localparam int RESET_CYCLE = RANDOM_CYCLES * 2 / 5;
  localparam int DRAIN_LIMIT = 20000;

  // Slot responses that can be picked before a new message arrives: the pick
  // and build registers, the response queue and the output register.
  localparam int PICKED_AHEAD = 8;

  // Cycles from a slot being ready for release to its free: one grant per
  // cycle over every other slot, plus the busy register and the output.
  localparam int FREE_BOUND = SLOTS + 6;

  // Cycles a logged event may wait behind resume commands that stall.
  localparam int EVENT_BOUND = 400;

  // Latest log entry of a dropped resume, counted from the edge that takes
  // it and from the edge that passes on or logs the resume before it
  localparam int DROP_AFTER_ACCEPT = 4;
  localparam int DROP_AFTER_PREVIOUS = 3;

  // DUT

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic retire_valid;
  logic retire_ready;
  retire_t retire;
  logic done_valid;
  done_t done;
  logic hit_rd_valid;
  slot_t hit_rd_slot;
  hit_rec_t hit_rd_data;
  logic [SLOTS-1:0] slot_axi_busy;
  logic resp_valid;
  logic resp_ready;
  resp_t resp;
  logic resume_valid;
  logic resume_ready;
  resume_t resume;
  logic cmd_valid;
  logic cmd_ready;
  resume_cmd_t cmd;
  logic free_valid;
  slot_t free_slot;
  logic err_valid;
  err_event_t err;
  logic perf_retired;

  always #5 clk = !clk;

  xrt_return #(
      .CFG(CFG)
  ) dut (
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
      .err_valid    (err_valid),
      .err          (err),
      .perf_retired (perf_retired)
  );

  // CHECK BOOKKEEPING

  int errors = 0;

  function automatic void check(input bit ok, input string what);
    if (!ok) begin
      errors++;
      $display("%0t ERROR %s", $time, what);
      if (errors > 20) $fatal(1, "too many errors");
    end
  endfunction

  // SLOT MODEL

  typedef enum {
    FREE,
    ACTIVE,   // ray in the walk, no message at the unit
    MESSAGE,  // message given to the unit, response not yet accepted
    WAITING,  // candidate accepted, resume expected
    RESUMED,  // good resume taken, command not yet out
    RELEASE   // final response accepted, slot not yet freed
  } state_e;

  state_e state[SLOTS];
  done_t message[SLOTS];
  tag_t ray_tag[SLOTS];
  hit_t hit_store[SLOTS];
  bit seq_known[SLOTS];
  seq_t last_seq[SLOTS];  // sequence number of the slot's last candidate
  bit busy[SLOTS];
  int busy_low[SLOTS];  // clock edges in a row with the busy flag low
  longint ready_since[SLOTS];  // first edge of a slot ready for release
  int unresolved[SLOTS];  // resumes taken but not yet answered
  longint outputs_at_done[SLOTS];

  status_e retire_expect[tag_t];
  resume_cmd_t cmd_expect[$];

  // Resumes in the order they were taken, until each is passed on or logged
  typedef struct {
    longint accepted;
    bit     good;
    longint resolved;  // edge of its command or log entry, -1 before
    bit     late;
  } resume_rec_t;

  resume_rec_t resume_line[$];
  longint line_previous;  // resolution of the last record removed, -1 for none
  err_event_t event_expect[$];
  longint event_time[$];

  tag_t next_tag;
  longint cycle;
  longint slot_outputs;
  int output_history[longint];  // slot of each slot response, by output count
  longint finals_accepted;
  longint perf_pulses;

  // Coverage of the cases that matter
  longint seen_candidates;
  longint seen_finals;
  longint seen_retires;
  longint seen_time_retires;  // BAD_TIME responses
  longint seen_time_events;  // BAD_TIME log entries
  longint seen_good_resumes;
  longint seen_bad_resumes;
  longint seen_early_resumes;
  longint seen_frees;
  longint seen_busy_holds;
  longint seen_stalls;
  longint seen_fairness_checks;
  longint seen_drop_waits;  // dropped resumes with none ahead that waited for the log port

  function automatic void model_reset();
    foreach (state[s]) begin
      state[s] = FREE;
      seq_known[s] = 1'b0;
      busy[s] = 1'b0;
      busy_low[s] = 0;
      ready_since[s] = -1;
      unresolved[s] = 0;
    end
    retire_expect.delete();
    cmd_expect.delete();
    event_expect.delete();
    event_time.delete();
    resume_line.delete();
    line_previous = -1;
    finals_accepted = 0;
    perf_pulses = 0;
  endfunction

  // Codes that end a ray and are logged with its final response
  function automatic logic is_error(status_e status);
    return (status >= ST_BAD_ORIGIN && status <= ST_STACK_OVERFLOW) || status == ST_BAD_TIME;
  endfunction

  // Code of a ray retired at intake
  function automatic status_e intake_code();
    if ($urandom_range(6) == 0) return ST_BAD_TIME;
    return status_e'($urandom_range(ST_BAD_ORIGIN, ST_MASK_ZERO));
  endfunction

  function automatic void expect_event(status_e code, slot_t slot, tag_t tag, logic [31:0] info);
    err_event_t expected;
    expected.code = code;
    expected.slot = slot;
    expected.tag  = tag;
    expected.info = info;
    event_expect.push_back(expected);
    event_time.push_back(cycle);
  endfunction

  function automatic hit_t random_hit();
    hit_t hit;
    hit = {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
    return hit;
  endfunction

  // RESPONSE CHECKS

  // No slot may be served twice while another message waits, once the
  // responses picked before it arrived have left.
  function automatic void check_fairness(int slot);
    bit seen[SLOTS];
    longint first;
    longint count;
    first = outputs_at_done[slot] + PICKED_AHEAD;
    count = 0;
    for (longint n = first; n < slot_outputs; n++) begin
      int other = output_history[n];
      check(!seen[other], $sformatf("slot %0d served twice while slot %0d waited", other, slot));
      seen[other] = 1'b1;
      count++;
    end
    check(count < SLOTS, $sformatf("slot %0d waited for %0d responses", slot, count));
    if (count > 0) seen_fairness_checks++;
  endfunction

  function automatic void check_response(resp_t r);
    hit_t zero_hit;
    int   slot;
    zero_hit = '0;
    if (r.kind == RESP_FINAL) finals_accepted++;

    if (retire_expect.exists(r.tag)) begin
      check(r.kind == RESP_FINAL, "retired ray answered with a candidate");
      check(r.status == retire_expect[r.tag], $sformatf(
            "retired ray tag %h status %0d, expected %0d", r.tag, r.status, retire_expect[r.tag]));
      check(r.handle == '0, "retired ray with a nonzero handle");
      check(!r.hit && r.fields == zero_hit, "retired ray with hit fields");
      expect_event(retire_expect[r.tag], '0, r.tag, '0);
      if (r.status == ST_BAD_TIME) seen_time_retires++;
      retire_expect.delete(r.tag);
      seen_retires++;
      return;
    end

    slot = int'(r.handle.slot);
    if (slot >= SLOTS || state[slot] != MESSAGE || message[slot].tag != r.tag) begin
      check(1'b0, $sformatf("response for slot %0d tag %h with no message", slot, r.tag));
      return;
    end
    check(r.kind == message[slot].kind, $sformatf("slot %0d response kind", slot));
    output_history[slot_outputs] = slot;
    check_fairness(slot);
    slot_outputs++;

    if (message[slot].kind == RESP_CANDIDATE) begin
      check(r.status == ST_HIT, $sformatf("slot %0d candidate status %0d", slot, r.status));
      check(r.hit, $sformatf("slot %0d candidate without hit", slot));
      check(r.fields == message[slot].cand, $sformatf("slot %0d candidate fields", slot));
      if (seq_known[slot]) begin
        check(r.handle.seq == seq_t'(last_seq[slot] + 1), $sformatf(
              "slot %0d sequence %0d after %0d", slot, r.handle.seq, last_seq[slot]));
      end
      seq_known[slot] = 1'b1;
      last_seq[slot] = r.handle.seq;
      state[slot] = WAITING;
      seen_candidates++;
    end else begin
      check(r.status == message[slot].status, $sformatf(
            "slot %0d final status %0d, expected %0d", slot, r.status, message[slot].status));
      if (message[slot].status == ST_HIT) begin
        check(r.hit && r.fields == hit_store[slot], $sformatf("slot %0d hit fields", slot));
      end else begin
        check(!r.hit && r.fields == zero_hit, $sformatf("slot %0d fields on a miss or error", slot
              ));
      end
      if (is_error(message[slot].status)) begin
        expect_event(message[slot].status, slot_t'(slot), r.tag, message[slot].info);
      end
      state[slot] = RELEASE;
      ready_since[slot] = -1;
      seen_finals++;
    end
  endfunction

  // A resume is judged by the state at the edge that takes it.
  function automatic void take_resume(resume_t r);
    int slot;
    resume_cmd_t expected;
    resume_rec_t record;
    slot = int'(r.handle.slot);
    record.accepted = cycle;
    record.resolved = -1;
    record.late = 1'b0;
    record.good = slot < SLOTS && state[slot] == WAITING && r.handle.seq == last_seq[slot];
    resume_line.push_back(record);
    if (record.good) begin
      expected.slot = r.handle.slot;
      expected.cmd = (r.cmd == CMD_ACCEPT || r.cmd == CMD_END) ? r.cmd : CMD_IGNORE;
      expected.t = r.t;
      cmd_expect.push_back(expected);
      state[slot] = RESUMED;
      seen_good_resumes++;
    end else begin
      expect_event(ST_BAD_RESUME, r.handle.slot, '0, 32'({r.handle, r.cmd}));
      seen_bad_resumes++;
    end
    if (slot < SLOTS) unresolved[slot]++;
  endfunction

  function automatic void take_event(err_event_t e);
    int index;
    index = -1;
    foreach (event_expect[i]) begin
      if (event_expect[i] == e) begin
        index = i;
        break;
      end
    end
    if (index < 0) begin
      check(1'b0, $sformatf(
            "unexpected log event code %0d slot %0d tag %h info %h", e.code, e.slot, e.tag, e.info
            ));
      return;
    end
    event_expect.delete(index);
    event_time.delete(index);
    if (e.code == ST_BAD_TIME) seen_time_events++;
    if (e.code == ST_BAD_RESUME) begin
      if (int'(e.slot) < SLOTS) unresolved[e.slot]--;
      resolve_resume(1'b0);
    end
  endfunction

  // RESUME ORDER CHECKS

  // Deadline of the dropped resume at position index, or -1 while the resume
  // before it is still outstanding
  function automatic longint drop_deadline(int index);
    longint previous;
    longint deadline;
    previous = index == 0 ? line_previous : resume_line[index-1].resolved;
    if (index > 0 && previous < 0) return -1;
    deadline = resume_line[index].accepted + DROP_AFTER_ACCEPT;
    if (previous >= 0 && previous + DROP_AFTER_PREVIOUS > deadline) begin
      deadline = previous + DROP_AFTER_PREVIOUS;
    end
    return deadline;
  endfunction

  function automatic void resolve_resume(bit good);
    int index;
    longint deadline;
    longint previous;
    index = -1;
    foreach (resume_line[i]) begin
      if (resume_line[i].good == good && resume_line[i].resolved < 0) begin
        index = i;
        break;
      end
    end
    if (index < 0) begin
      check(1'b0,
            good ? "resume command without a good resume in line" :
                         "BAD_RESUME entry without a dropped resume in line");
      return;
    end
    resume_line[index].resolved = cycle;
    if (!good) begin
      deadline = drop_deadline(index);
      check(deadline < 0 || cycle <= deadline, $sformatf(
            "dropped resume taken at %0d logged at %0d, deadline %0d",
            resume_line[index].accepted,
            cycle,
            deadline
            ));
      previous = index == 0 ? line_previous : resume_line[index-1].resolved;
      if ((index == 0 || previous >= 0) && previous < resume_line[index].accepted &&
          cycle > resume_line[index].accepted + 2) begin
        seen_drop_waits++;
      end
    end
    while (resume_line.size() > 0 && resume_line[0].resolved >= 0) begin
      line_previous = resume_line[0].resolved;
      void'(resume_line.pop_front());
    end
  endfunction

  // The oldest dropped resume still to be logged must not be past its deadline.
  function automatic void check_drop_deadline();
    longint deadline;
    foreach (resume_line[i]) begin
      if (!resume_line[i].good && resume_line[i].resolved < 0) begin
        deadline = drop_deadline(i);
        if (deadline >= 0 && cycle > deadline && !resume_line[i].late) begin
          check(1'b0, $sformatf(
                "dropped resume taken at %0d not logged by %0d", resume_line[i].accepted, deadline
                ));
          resume_line[i].late = 1'b1;
        end
        break;
      end
    end
  endfunction

  // MONITOR

  logic resp_stalled;
  resp_t resp_held;
  logic cmd_stalled;
  resume_cmd_t cmd_held;
  bit retire_taken;
  bit resume_taken;

  always @(posedge clk) begin
    cycle++;
    retire_taken = 1'b0;
    resume_taken = 1'b0;
    if (!rst_n) begin
      // The flops take the reset from the first clock edge on.
      check(
          cycle == 1 || !resp_valid && !cmd_valid && !free_valid && !err_valid && !hit_rd_valid &&
                !perf_retired,
          "outputs active in reset");
      resp_stalled = 1'b0;
      cmd_stalled  = 1'b0;
    end else begin
      // handshakes hold their payload
      if (resp_stalled) begin
        check(resp_valid && resp == resp_held, "response dropped or changed while stalled");
      end
      if (cmd_stalled) begin
        check(cmd_valid && cmd == cmd_held, "resume command dropped or changed while stalled");
      end
      resp_stalled = resp_valid && !resp_ready;
      resp_held = resp;
      cmd_stalled = cmd_valid && !cmd_ready;
      cmd_held = cmd;
      if (resp_stalled) seen_stalls++;

      if (perf_retired) perf_pulses++;
      if (err_valid) take_event(err);

      if (resp_valid && resp_ready) check_response(resp);

      if (cmd_valid && cmd_ready) begin
        if (cmd_expect.size() == 0) begin
          check(1'b0, $sformatf("resume command for slot %0d without a good resume", cmd.slot));
        end else begin
          resume_cmd_t expected;
          expected = cmd_expect.pop_front();
          check(cmd == expected, $sformatf(
                "resume command slot %0d cmd %0d t %h, expected slot %0d cmd %0d t %h",
                cmd.slot,
                cmd.cmd,
                cmd.t,
                expected.slot,
                expected.cmd,
                expected.t
                ));
          if (int'(expected.slot) < SLOTS) begin
            state[expected.slot] = ACTIVE;
            unresolved[expected.slot]--;
          end
        end
        resolve_resume(1'b1);
      end
      check_drop_deadline();

      if (free_valid) begin
        int slot;
        slot = int'(free_slot);
        check(slot < SLOTS && state[slot] == RELEASE, $sformatf(
              "free of slot %0d before its final response was accepted", slot));
        check(slot < SLOTS && !busy[slot] && busy_low[slot] >= 1, $sformatf(
              "free of slot %0d with an AXI transaction outstanding", slot));
        if (slot < SLOTS) state[slot] = FREE;
        seen_frees++;
      end

      if (retire_valid && retire_ready) begin
        retire_expect[retire.tag] = retire.status;
        retire_taken = 1'b1;
      end
      if (resume_valid && resume_ready) begin
        take_resume(resume);
        resume_taken = 1'b1;
      end
      if (done_valid) begin
        int slot;
        slot = int'(done.slot);
        check(state[slot] == ACTIVE, "testbench sent a message for a slot that is not active");
        state[slot] = MESSAGE;
        outputs_at_done[slot] = slot_outputs;
      end

      // release timing
      for (int s = 0; s < SLOTS; s++) begin
        busy_low[s] = busy[s] ? 0 : busy_low[s] + 1;
        if (state[s] == RELEASE) begin
          if (busy[s]) seen_busy_holds++;
          if (!busy[s] && ready_since[s] < 0) ready_since[s] = cycle;
          check(ready_since[s] < 0 || cycle - ready_since[s] <= FREE_BOUND, $sformatf(
                "slot %0d not freed %0d cycles after it could be", s, FREE_BOUND));
        end
      end
      if (event_time.size() > 0) begin
        check(cycle - event_time[0] <= EVENT_BOUND, $sformatf(
              "log event code %0d slot %0d not seen after %0d cycles",
              event_expect[0].code,
              event_expect[0].slot,
              EVENT_BOUND
              ));
      end
    end
  end

  // The hit record store answers one cycle after a read.
  always @(posedge clk) begin
    if (hit_rd_valid) begin
      hit_rd_data <= {1'b1, hit_store[hit_rd_slot[$clog2(SLOTS)-1:0]]};
    end else begin
      hit_rd_data <= {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
    end
  end

  // DRIVER

  int resp_ready_percent;
  int cmd_ready_percent;
  int done_percent;
  int retire_percent;
  int resume_percent;
  bit draining;
  resume_t last_good;

  function automatic int pick_slot(state_e wanted);
    int choices[$];
    for (int s = 0; s < SLOTS; s++) begin
      if (state[s] == wanted) choices.push_back(s);
    end
    if (choices.size() == 0) return -1;
    return choices[$urandom_range(choices.size()-1)];
  endfunction

  function automatic int pick_early_slot();
    int choices[$];
    for (int s = 0; s < SLOTS; s++) begin
      if (state[s] == MESSAGE && message[s].kind == RESP_CANDIDATE) choices.push_back(s);
    end
    if (choices.size() == 0) return -1;
    return choices[$urandom_range(choices.size()-1)];
  endfunction

  task automatic drive_idle();
    retire_valid = 1'b0;
    done_valid = 1'b0;
    resume_valid = 1'b0;
    resp_ready = 1'b0;
    cmd_ready = 1'b0;
    slot_axi_busy = '0;
    retire = '0;
    done = '0;
    resume = '0;
  endtask

  task automatic new_resume();
    int slot;
    int kind;
    slot = -1;
    resume.cmd = resume_cmd_e'($urandom_range(3));
    resume.t = $urandom;
    kind = draining ? 0 : $urandom_range(99);
    if (kind < 55) begin  // good
      slot = pick_slot(WAITING);
      if (slot >= 0) begin
        resume.handle.slot = slot_t'(slot);
        resume.handle.seq = last_seq[slot];
        last_good = resume;
      end
    end else if (kind < 70) begin  // stale sequence number
      slot = pick_slot(WAITING);
      if (slot >= 0) begin
        resume.handle.slot = slot_t'(slot);
        resume.handle.seq  = last_seq[slot] + seq_t'($urandom_range(1, 15));
      end
    end else if (kind < 80) begin  // before the candidate is accepted
      slot = pick_early_slot();
      if (slot >= 0) begin
        resume.handle.slot = slot_t'(slot);
        resume.handle.seq  = seq_known[slot] ? last_seq[slot] + 1 : seq_t'($urandom);
        seen_early_resumes++;
      end
    end else if (kind < 90) begin  // second command for one candidate
      resume = last_good;
      slot   = 0;
    end else begin
      resume.handle.slot = slot_t'($urandom_range(SLOTS - 1));
      resume.handle.seq = seq_t'($urandom);
      slot = 0;
    end
    resume_valid = slot >= 0;
  endtask

  task automatic new_done();
    int slot;
    slot = pick_slot(ACTIVE);
    done_valid = 1'b0;
    if (slot < 0) return;
    done.slot = slot_t'(slot);
    done.tag  = ray_tag[slot];
    done.info = $urandom;
    done.cand = random_hit();
    if (!draining && $urandom_range(99) < 45) begin
      done.kind   = RESP_CANDIDATE;
      done.status = ST_HIT;
    end else begin
      done.kind = RESP_FINAL;
      case ($urandom_range(
          2
      ))
        0: done.status = ST_HIT;
        1: done.status = ST_MISS;
        default: done.status = status_e'($urandom_range(ST_VISIT_LIMIT, ST_STACK_OVERFLOW));
      endcase
      if (done.status == ST_HIT) hit_store[slot] = random_hit();
    end
    message[slot] = done;
    done_valid = 1'b1;
  endtask

  task automatic drive();
    int head_slot;
    bit head_held;

    // new rays take free slots, and some issue spill writes
    if (!draining && $urandom_range(99) < 30) begin
      int slot;
      slot = pick_slot(FREE);
      if (slot >= 0) begin
        state[slot]   = ACTIVE;
        ray_tag[slot] = next_tag++;
      end
    end
    for (int s = 0; s < SLOTS; s++) begin
      if (busy[s] && $urandom_range(99) < 4) busy[s] = 1'b0;
      else if (state[s] == ACTIVE && !draining && $urandom_range(999) < 15) busy[s] = 1'b1;
      slot_axi_busy[s] = busy[s];
    end

    if ($urandom_range(99) < done_percent) new_done();
    else done_valid = 1'b0;

    if (!retire_valid || retire_taken) begin
      retire_valid = !draining && $urandom_range(99) < retire_percent;
      if (retire_valid) begin
        retire.tag = next_tag++;
        retire.status = intake_code();
      end
    end
    if (!resume_valid || resume_taken) begin
      resume_valid = 1'b0;
      if ($urandom_range(99) < resume_percent) new_resume();
    end

    // A candidate is held back while a resume for its slot is on its way, so
    // the unit and the model judge that resume by the same state.
    head_slot = int'(resp.handle.slot);
    head_held = head_slot < SLOTS && (unresolved[head_slot] > 0 ||
                                      (resume_valid && int'(resume.handle.slot) == head_slot));
    resp_ready = $urandom_range(99) < resp_ready_percent;
    if (resp_valid && resp.kind == RESP_CANDIDATE && head_held) begin
      resp_ready = 1'b0;
    end
    cmd_ready = $urandom_range(99) < cmd_ready_percent;
  endtask

  // DROPPED RESUME UNDER AN ERROR STREAM

  // Intake retires a bad ray every cycle, so a final error response is
  // accepted every cycle, while a stale resume and the good resumes behind
  // it arrive back to back.
  task automatic keep_retiring();
    if (!retire_valid || retire_taken) begin
      retire_valid = 1'b1;
      retire.tag = next_tag++;
      retire.status = intake_code();
    end
  endtask

  function automatic bit first_waiting(int count);
    for (int s = 0; s < count; s++) begin
      if (state[s] != WAITING) return 1'b0;
    end
    return 1'b1;
  endfunction

  task automatic drop_under_error_stream();
    localparam int STREAM_SLOTS = 4;
    localparam int STREAM_LIMIT = 200;
    resume_t sequence_list[$];
    resume_t next;
    longint waits_before;
    int cycles;

    drive_idle();
    resp_ready = 1'b1;
    cmd_ready  = 1'b1;

    // candidates of the first slots, accepted
    for (int s = 0; s < STREAM_SLOTS; s++) begin
      @(negedge clk);
      state[s] = ACTIVE;
      ray_tag[s] = next_tag++;
      done = '0;
      done.slot = slot_t'(s);
      done.tag = ray_tag[s];
      done.kind = RESP_CANDIDATE;
      done.status = ST_HIT;
      done.cand = random_hit();
      message[s] = done;
      done_valid = 1'b1;
    end
    @(negedge clk);
    done_valid = 1'b0;
    cycles = 0;
    while (!first_waiting(
        STREAM_SLOTS
    ) && cycles < STREAM_LIMIT) begin
      @(negedge clk);
      cycles++;
    end
    check(first_waiting(STREAM_SLOTS), "stream candidates not accepted");

    // a stale resume first, then good ones with a second stale one among them
    next = '0;
    next.cmd = CMD_IGNORE;
    next.handle.slot = slot_t'(0);
    next.handle.seq = last_seq[0] + seq_t'(3);
    sequence_list.push_back(next);
    for (int s = 1; s < STREAM_SLOTS; s++) begin
      next.handle.slot = slot_t'(s);
      next.handle.seq = last_seq[s];
      next.cmd = CMD_ACCEPT;
      next.t = $urandom;
      sequence_list.push_back(next);
      if (s == 1) begin
        next.handle.seq = last_seq[s] + seq_t'(9);
        next.cmd = CMD_END;
        sequence_list.push_back(next);
      end
    end
    next.handle.slot = slot_t'(0);
    next.handle.seq = last_seq[0];
    next.cmd = CMD_END;
    sequence_list.push_back(next);

    // the error stream runs before and after the resumes
    waits_before = seen_drop_waits;
    for (int c = 0; c < 8; c++) begin
      @(negedge clk);
      keep_retiring();
    end
    cycles = 0;
    while ((sequence_list.size() > 0 || resume_valid) && cycles < STREAM_LIMIT) begin
      @(negedge clk);
      keep_retiring();
      if (!resume_valid || resume_taken) begin
        resume_valid = sequence_list.size() > 0;
        if (resume_valid) resume = sequence_list.pop_front();
      end
      cycles++;
    end
    check(sequence_list.size() == 0 && !resume_valid, "stream resumes not taken");
    for (int c = 0; c < 12; c++) begin
      @(negedge clk);
      keep_retiring();
    end
    retire_valid = 1'b0;

    check(seen_drop_waits - waits_before >= 1, $sformatf(
          "only %0d dropped resumes met a final error response", seen_drop_waits - waits_before));
    check(resume_line.size() == 0, "stream resumes not passed on or logged");
  endtask

  // BAD_TIME RETIREMENT

  // One BAD_TIME retirement on a quiet unit, with the response and the log
  // entry checked here field by field as well as by the monitor.
  task automatic time_retirement();
    localparam int WAIT_LIMIT = 50;
    tag_t tag;
    bit   answered;
    bit   logged;
    int   cycles;
    hit_t zero_hit;
    zero_hit = '0;
    drive_idle();
    resp_ready = 1'b1;
    cmd_ready = 1'b1;
    tag = next_tag++;
    @(negedge clk);
    retire_valid = 1'b1;
    retire.tag = tag;
    retire.status = ST_BAD_TIME;
    answered = 1'b0;
    logged = 1'b0;
    cycles = 0;
    while (!(answered && logged) && cycles < WAIT_LIMIT) begin
      @(posedge clk);
      #1;
      if (resp_valid && resp_ready) begin
        check(
            resp.kind == RESP_FINAL && resp.tag == tag && resp.status == status_e'(5'd16) &&
                  resp.handle == '0 && !resp.hit && resp.fields == zero_hit,
            $sformatf(
            "BAD_TIME response kind %0d tag %h status %0d hit %0d",
            resp.kind,
            resp.tag,
            resp.status,
            resp.hit
            ));
        answered = 1'b1;
      end
      if (err_valid) begin
        check(err.code == status_e'(5'd16) && err.slot == '0 && err.tag == tag && err.info == '0,
              $sformatf(
              "BAD_TIME log entry code %0d slot %0d tag %h info %h",
              err.code,
              err.slot,
              err.tag,
              err.info
              ));
        logged = 1'b1;
      end
      @(negedge clk);
      if (retire_taken) retire_valid = 1'b0;
      cycles++;
    end
    retire_valid = 1'b0;
    check(answered && logged, $sformatf(
          "BAD_TIME retirement: response %0d, log entry %0d", answered, logged));
  endtask

  // TEST SEQUENCE

  // Every ray ends, and every slot comes back.
  task automatic drain();
    int drain_cycles;
    draining = 1'b1;
    resp_ready_percent = 90;
    cmd_ready_percent = 90;
    done_percent = 50;
    drain_cycles = 0;
    do begin
      @(negedge clk);
      drive();
      drain_cycles++;
    end while (!(all_settled() && pick_slot(
        ACTIVE
    ) < 0) && drain_cycles < DRAIN_LIMIT);
    done_valid = 1'b0;
    repeat (4) @(negedge clk);

    check(all_settled() && pick_slot(ACTIVE) < 0, $sformatf(
          "not drained: %0d events, %0d commands, %0d retires outstanding",
          event_expect.size(),
          cmd_expect.size(),
          retire_expect.size()
          ));
  endtask

  function automatic bit all_settled();
    for (int s = 0; s < SLOTS; s++) begin
      if (state[s] != FREE && state[s] != ACTIVE) return 1'b0;
      if (busy[s]) return 1'b0;
    end
    return retire_expect.size() == 0 && cmd_expect.size() == 0 && event_expect.size() == 0 &&
        !retire_valid && !resume_valid;
  endfunction

  initial begin
    drive_idle();
    model_reset();
    next_tag = '0;
    cycle = 0;
    slot_outputs = 0;
    draining = 1'b0;
    last_good = '0;
    done_percent = 40;
    retire_percent = 10;
    resume_percent = 60;
    resp_ready_percent = 80;
    cmd_ready_percent = 80;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    for (int c = 0; c < RANDOM_CYCLES; c++) begin
      @(negedge clk);
      // backpressure phases, with a long stall now and then
      if (c % 400 == 0) begin
        case ($urandom_range(
            4
        ))
          0: resp_ready_percent = 100;
          1: resp_ready_percent = 70;
          2: resp_ready_percent = 30;
          3: resp_ready_percent = 0;
          default: resp_ready_percent = 90;
        endcase
        cmd_ready_percent = $urandom_range(1) ? 100 : $urandom_range(20, 90);
        done_percent = $urandom_range(10, 80);
      end
      if (resp_ready_percent == 0 && c % 400 == 120) resp_ready_percent = 60;

      if (c == RESET_CYCLE) begin
        // reset in the middle of traffic
        rst_n = 1'b0;
        drive_idle();
        model_reset();
        repeat (3) @(negedge clk);
        rst_n = 1'b1;
      end else begin
        drive();
      end
    end

    drain();
    time_retirement();
    drain();
    drop_under_error_stream();
    drain();
    for (int s = 0; s < SLOTS; s++) begin
      check(state[s] == FREE, $sformatf("slot %0d not freed at the end", s));
    end
    check(perf_pulses == finals_accepted, $sformatf(
          "%0d retired pulses for %0d final responses", perf_pulses, finals_accepted));

    $display("candidates %0d, finals %0d, retires %0d, resumes %0d good %0d bad (%0d early)",
             seen_candidates, seen_finals, seen_retires, seen_good_resumes, seen_bad_resumes,
             seen_early_resumes);
    $display("frees %0d, busy holds %0d, stalls %0d, fairness windows %0d, dropped waits %0d",
             seen_frees, seen_busy_holds, seen_stalls, seen_fairness_checks, seen_drop_waits);
    $display("BAD_TIME retires %0d, log entries %0d", seen_time_retires, seen_time_events);
    if (errors != 0 || seen_candidates < 1000 || seen_finals < 1000 || seen_retires < 200 ||
        seen_good_resumes < 500 || seen_bad_resumes < 200 || seen_early_resumes < 20 ||
        seen_busy_holds < 100 || seen_fairness_checks < 1000 || seen_time_retires < 20 ||
        seen_time_events < 20) begin
      $fatal(1, "FAIL: %0d errors or too little traffic", errors);
    end
    $display("PASS");
    $finish;
  end

endmodule
