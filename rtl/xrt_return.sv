// Shader return unit: final responses, candidates, resume commands and slot release.
module xrt_return
  import xrt_pkg::*;
#(
    parameter xrt_cfg_t CFG = XRT_CFG_DEFAULT,
    parameter type resume_t = xrt_pkg::resume_t,
    parameter type resp_t = xrt_pkg::resp_t
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            retire_valid,
    output logic                            retire_ready,
    input  retire_t                         retire,
    input  logic                            done_valid,
    input  done_t                           done,
    output logic                            hit_rd_valid,
    output slot_t                           hit_rd_slot,
    input  hit_rec_t                        hit_rd_data,
    input  logic        [CFG.num_slots-1:0] slot_axi_busy,
    output logic                            resp_valid,
    input  logic                            resp_ready,
    output resp_t                           resp,
    input  logic                            resume_valid,
    output logic                            resume_ready,
    input  resume_t                         resume,
    output logic                            cmd_valid,
    input  logic                            cmd_ready,
    output resume_cmd_t                     cmd,
    output logic                            free_valid,
    output slot_t                           free_slot,
    output logic                            err_valid,
    output err_event_t                      err,
    output logic                            perf_retired
);

  localparam int NUM_SLOTS = CFG.num_slots;
  localparam int INDEX_W = $clog2(NUM_SLOTS);
  localparam int RETIRE_DEPTH = 4;
  localparam int QUEUE_DEPTH = 4;  // three in flight plus one for full rate
  localparam int RETIRE_COUNT_W = $clog2(RETIRE_DEPTH + 1);
  localparam int QUEUE_COUNT_W = $clog2(QUEUE_DEPTH + 1);

  typedef logic [INDEX_W-1:0] index_t;
  typedef logic [NUM_SLOTS-1:0] slot_vec_t;

  // Message of one slot as held in the RAM
  typedef struct packed {
    tag_t        tag;
    resp_kind_e  kind;
    status_e     status;
    logic [31:0] info;
    hit_t        cand;
  } message_t;

  // Response built from a slot message, with its log detail
  typedef struct packed {
    resp_t       resp;
    logic [31:0] info;
  } slot_resp_t;

  // A reduced configuration leaves the upper slot bits unused.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic index_t slot_index(slot_t slot);
    return slot[INDEX_W-1:0];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Error codes that end a ray, from intake or after a walk. BAD_MATRIX and
  // BAD_RESUME are only logged and never reach a response.
  function automatic logic is_error(status_e status);
    return (status >= ST_BAD_ORIGIN && status <= ST_STACK_OVERFLOW) || status == ST_BAD_TIME;
  endfunction

  // Bit i is set when any bit below i is set. The decrement borrows up to the
  // lowest set bit, and the synthesis sizes its borrow chain to the slack.
  function automatic slot_vec_t any_below(slot_vec_t vector);
    return ~(vector ^ (vector - slot_vec_t'(1)));
  endfunction

  function automatic index_t onehot_index(slot_vec_t onehot);
    index_t index;
    index = '0;
    for (int position = 0; position < NUM_SLOTS; position++) begin
      if (onehot[position]) begin
        index = index | index_t'(position);
      end
    end
    return index;
  endfunction

  function automatic slot_vec_t slot_bit(slot_t slot);
    return slot_vec_t'(1) << slot_index(slot);
  endfunction

  // Round-robin pick: the first request above the last grant, else the first
  // request. The mask holds the slots above the last grant, and both searches
  // run side by side, so no slot index is decoded on the way to the grant.
  typedef struct packed {
    slot_vec_t grant;
    slot_vec_t next_mask;
  } pick_t;

  function automatic pick_t round_robin(slot_vec_t request, slot_vec_t mask);
    pick_t pick;
    slot_vec_t upper;
    slot_vec_t upper_below;
    slot_vec_t request_below;
    upper = request & mask;
    upper_below = any_below(upper);
    request_below = any_below(request);
    if (upper != '0) begin
      pick.grant = upper & ~upper_below;
      pick.next_mask = upper_below;
    end else begin
      pick.grant = request & ~request_below;
      pick.next_mask = request_below;
    end
    return pick;
  endfunction

  // SLOT STATE

  slot_vec_t pending_q;  // message stored, not yet read
  slot_vec_t final_q;  // stored message is a final response
  slot_vec_t waiting_q;  // candidate accepted, resume expected
  slot_vec_t release_q;  // final accepted, free not yet sent
  seq_t [NUM_SLOTS-1:0] seq_q;

  // MESSAGE PICK

  logic queue_in_ready;
  logic queue_out_valid;
  logic queue_out_ready;
  slot_resp_t queue_in;
  slot_resp_t queue_out;
  logic [QUEUE_COUNT_W-1:0] queue_count;
  logic credit_ok;
  slot_vec_t pending_mask_q;
  pick_t pending_pick;
  slot_vec_t pending_grant;
  index_t pending_index;
  logic take;

  logic sel_valid_q;
  index_t sel_slot_q;
  logic sel_final_q;
  logic build_valid_q;
  index_t build_slot_q;

  assign credit_ok = (32'(queue_count) + 32'(sel_valid_q) + 32'(build_valid_q)) < QUEUE_DEPTH;
  assign take = credit_ok && (|pending_q);

  assign pending_pick = round_robin(pending_q, pending_mask_q);
  assign pending_grant = pending_pick.grant;
  assign pending_index = onehot_index(pending_grant);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_mask_q <= '1;
    end else if (take) begin
      pending_mask_q <= pending_pick.next_mask;
    end
  end

  // MESSAGE STORE

  message_t write_message;
  message_t read_message;

  assign write_message = '{
          tag: done.tag,
          kind: done.kind,
          status: done.status,
          info: done.info,
          cand: done.cand
      };

  xrt_ram_1r1w #(
      .WORDS(NUM_SLOTS),
      .BITS ($bits(message_t))
  ) u_message_ram (
      .clk  (clk),
      .ren  (sel_valid_q),
      .raddr(sel_slot_q),
      .rdata(read_message),
      .wen  (done_valid),
      .waddr(slot_index(done.slot)),
      .wdata(write_message)
  );

  assign hit_rd_valid = sel_valid_q && sel_final_q;
  assign hit_rd_slot  = slot_t'(sel_slot_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sel_valid_q <= 1'b0;
      sel_slot_q <= '0;
      sel_final_q <= 1'b0;
      build_valid_q <= 1'b0;
      build_slot_q <= '0;
    end else begin
      sel_valid_q <= take;
      if (take) begin
        sel_slot_q  <= pending_index;
        sel_final_q <= |(final_q & pending_grant);
      end
      build_valid_q <= sel_valid_q;
      if (sel_valid_q) begin
        build_slot_q <= sel_slot_q;
      end
    end
  end

  // RESPONSE BUILD

  seq_t build_seq;
  logic build_candidate;

  assign build_candidate = read_message.kind == RESP_CANDIDATE;
  assign build_seq = seq_q[build_slot_q] + seq_t'(build_candidate);

  always_comb begin
    queue_in = '0;
    queue_in.resp.kind = read_message.kind;
    queue_in.resp.tag = read_message.tag;
    queue_in.resp.handle.slot = slot_t'(build_slot_q);
    queue_in.resp.handle.seq = build_seq;
    queue_in.resp.status = read_message.status;
    if (build_candidate) begin
      queue_in.resp.hit = 1'b1;
      queue_in.resp.fields = read_message.cand;
    end else if (read_message.status == ST_HIT) begin
      queue_in.resp.hit = 1'b1;
      queue_in.resp.fields = hit_rd_data.hit;
    end
    queue_in.info = read_message.info;
  end

  xrt_fifo #(
      .T    (slot_resp_t),
      .DEPTH(QUEUE_DEPTH)
  ) u_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (build_valid_q),
      .in_ready (queue_in_ready),
      .in_data  (queue_in),
      .out_valid(queue_out_valid),
      .out_ready(queue_out_ready),
      .out_data (queue_out),
      .count    (queue_count)
  );

  // RETIRED RAYS

  logic retire_in_ready;
  logic retire_out_valid;
  logic retire_out_ready;
  retire_t retire_out;
  logic [RETIRE_COUNT_W-1:0] retire_count;

  assign retire_ready = retire_in_ready;

  xrt_fifo #(
      .T    (retire_t),
      .DEPTH(RETIRE_DEPTH)
  ) u_retire_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (retire_valid),
      .in_ready (retire_in_ready),
      .in_data  (retire),
      .out_valid(retire_out_valid),
      .out_ready(retire_out_ready),
      .out_data (retire_out),
      .count    (retire_count)
  );

  // RESPONSE PORT

  logic resp_valid_q;
  resp_t resp_q;
  logic resp_from_slot_q;
  logic [31:0] resp_info_q;
  logic prefer_retire_q;
  logic out_free;
  logic load_retire;
  logic load_slot;
  logic accept;
  logic candidate_taken;  // the shader accepts a candidate of a slot
  logic accept_final;
  logic final_event;
  logic drop_refused;  // a resume to be dropped yields the log port
  logic load_hold_q;  // load no response this cycle
  resp_t retire_resp;

  assign resp_valid = resp_valid_q;
  assign resp = resp_q;

  assign out_free = !resp_valid_q || resp_ready;
  assign load_retire = out_free && !load_hold_q && retire_out_valid
      && (prefer_retire_q || !queue_out_valid);
  assign load_slot = out_free && !load_hold_q && queue_out_valid && !load_retire;
  assign retire_out_ready = load_retire;
  assign queue_out_ready = load_slot;

  always_comb begin
    retire_resp = '0;
    retire_resp.kind = RESP_FINAL;
    retire_resp.tag = retire_out.tag;
    retire_resp.status = retire_out.status;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      resp_valid_q <= 1'b0;
      prefer_retire_q <= 1'b0;
      load_hold_q <= 1'b0;
    end else begin
      load_hold_q <= drop_refused && !load_hold_q;
      if (out_free) begin
        resp_valid_q <= load_retire || load_slot;
      end
      if (load_retire) begin
        prefer_retire_q <= 1'b0;
      end else if (load_slot) begin
        prefer_retire_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (load_retire) begin
      resp_q <= retire_resp;
      resp_from_slot_q <= 1'b0;
      resp_info_q <= '0;
    end else if (load_slot) begin
      resp_q <= queue_out.resp;
      resp_from_slot_q <= 1'b1;
      resp_info_q <= queue_out.info;
    end
  end

  assign accept = resp_valid_q && resp_ready;
  assign accept_final = accept && resp_q.kind == RESP_FINAL;
  assign candidate_taken = accept && resp_from_slot_q && resp_q.kind == RESP_CANDIDATE;
  assign final_event = accept_final && is_error(resp_q.status);

  // RESUME CHECK

  // A resume is judged against the slot's state in the cycle it is accepted,
  // because it can wait in the skid buffer while its candidate is accepted,
  // and a command sent before that must be dropped. The check stage then
  // only drops a second command for one candidate.
  typedef struct packed {
    resume_t resume;
    logic    quoted;  // slot waiting or accepting its candidate, sequence matches
  } resume_entry_t;

  logic resume_in_ready;
  logic check_valid;
  logic check_ready;
  resume_entry_t resume_in;
  resume_entry_t check_entry;
  resume_t check;
  index_t port_index;
  index_t check_index;
  logic resume_waiting;
  logic check_good;
  logic bad_go;
  logic cmd_in_ready;
  resume_cmd_t cmd_in;

  assign resume_ready = resume_in_ready;
  assign port_index = slot_index(resume.handle.slot);
  assign resume_waiting = waiting_q[port_index]
      || (candidate_taken && resp_q.handle.slot == resume.handle.slot);
  assign resume_in.resume = resume;
  assign resume_in.quoted = int'(resume.handle.slot) < NUM_SLOTS && resume_waiting
      && seq_q[port_index] == resume.handle.seq;

  xrt_skid #(
      .T(resume_entry_t)
  ) u_resume_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (resume_valid),
      .in_ready (resume_in_ready),
      .in_data  (resume_in),
      .out_valid(check_valid),
      .out_ready(check_ready),
      .out_data (check_entry)
  );

  assign check = check_entry.resume;
  assign check_index = slot_index(check.handle.slot);
  assign check_good = check_entry.quoted && waiting_q[check_index]
      && seq_q[check_index] == check.handle.seq;

  // Command 3 is not defined and acts as ignore.
  always_comb begin
    cmd_in.slot = check.handle.slot;
    cmd_in.t = check.t;
    if (check.cmd == CMD_ACCEPT || check.cmd == CMD_END) begin
      cmd_in.cmd = check.cmd;
    end else begin
      cmd_in.cmd = CMD_IGNORE;
    end
  end

  // A dropped resume yields the log port to a final response event, which
  // has no buffer. After the first refusal the response register loads
  // nothing for a cycle, so the resume is refused at most twice and waits at
  // most two cycles, even under a stream of final error responses.
  assign drop_refused = check_valid && !check_good && final_event;
  assign bad_go = check_valid && !check_good && !final_event;
  assign check_ready = check_good ? cmd_in_ready : !final_event;

  xrt_skid #(
      .T(resume_cmd_t)
  ) u_cmd_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (check_valid && check_good),
      .in_ready (cmd_in_ready),
      .in_data  (cmd_in),
      .out_valid(cmd_valid),
      .out_ready(cmd_ready),
      .out_data (cmd)
  );

  // SLOT STATE UPDATES

  logic cmd_taken;
  slot_vec_t pending_clear;
  slot_vec_t pending_set;

  assign cmd_taken = check_valid && check_good && cmd_in_ready;
  assign pending_clear = take ? pending_grant : '0;
  assign pending_set = done_valid ? slot_bit(done.slot) : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= '0;
      final_q <= '0;
      waiting_q <= '0;
      seq_q <= '0;
    end else begin
      pending_q <= (pending_q & ~pending_clear) | pending_set;
      if (done_valid) begin
        final_q[slot_index(done.slot)] <= done.kind == RESP_FINAL;
      end
      if (build_valid_q) begin
        seq_q[build_slot_q] <= build_seq;
      end
      if (cmd_taken) begin
        waiting_q[check_index] <= 1'b0;
      end
      if (candidate_taken) begin
        waiting_q[slot_index(resp_q.handle.slot)] <= 1'b1;
      end
    end
  end

  // SLOT RELEASE

  // The busy flags are registered here. A slot raises its flag with its
  // spill writes, which are issued before its done message, and at least
  // four cycles pass from done to the acceptance that sets release_q.
  slot_vec_t axi_busy_q;
  slot_vec_t release_set;
  slot_vec_t release_ready;
  slot_vec_t release_mask_q;
  pick_t release_pick;
  slot_vec_t release_grant;
  index_t release_index;
  logic release_take;
  logic free_valid_q;
  slot_t free_slot_q;

  assign release_set   = accept_final && resp_from_slot_q ? slot_bit(resp_q.handle.slot) : '0;
  assign release_ready = release_q & ~axi_busy_q;
  assign release_take  = |release_ready;
  assign release_pick  = round_robin(release_ready, release_mask_q);
  assign release_grant = release_pick.grant;
  assign release_index = onehot_index(release_grant);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      axi_busy_q <= '0;
      release_mask_q <= '1;
      release_q <= '0;
      free_valid_q <= 1'b0;
      free_slot_q <= '0;
    end else begin
      axi_busy_q <= slot_axi_busy;
      if (release_take) begin
        release_mask_q <= release_pick.next_mask;
      end
      release_q <= (release_q & ~release_grant) | release_set;
      free_valid_q <= release_take;
      if (release_take) begin
        free_slot_q <= slot_t'(release_index);
      end
    end
  end

  assign free_valid = free_valid_q;
  assign free_slot  = free_slot_q;

  // LOG EVENTS AND PERFORMANCE

  logic err_valid_q;
  err_event_t err_q;
  logic perf_retired_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_valid_q <= 1'b0;
      err_q <= '0;
      perf_retired_q <= 1'b0;
    end else begin
      err_valid_q <= final_event || bad_go;
      if (final_event) begin
        err_q.code <= resp_q.status;
        err_q.slot <= resp_from_slot_q ? resp_q.handle.slot : '0;
        err_q.tag  <= resp_q.tag;
        err_q.info <= resp_info_q;
      end else if (bad_go) begin
        err_q.code <= ST_BAD_RESUME;
        err_q.slot <= check.handle.slot;
        err_q.tag  <= '0;
        err_q.info <= 32'({check.handle, check.cmd});
      end
      perf_retired_q <= accept_final;
    end
  end

  assign err_valid = err_valid_q;
  assign err = err_q;
  assign perf_retired = perf_retired_q;

`ifndef SYNTHESIS
  // ASSERTIONS
  // The disable condition reads rst_n as data, which is harmless in checks.
  /* verilator lint_off SYNCASYNCNET */

  initial begin
    assert (NUM_SLOTS == (1 << INDEX_W))
    else $error("slot count must be a power of two");
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      resp_valid && !resp_ready |=> resp_valid && $stable(
      resp
  ))
  else $error("response changed while stalled");

  assert property (@(posedge clk) disable iff (!rst_n) done_valid |-> !pending_q[slot_index(
      done.slot
  )])
  else $error("message for a slot that already has one pending");

  assert property (@(posedge clk) disable iff (!rst_n) done_valid |-> !waiting_q[slot_index(
      done.slot
  )] && !release_q[slot_index(
      done.slot
  )])
  else $error("message for a slot that waits for a resume or a free");

  assert property (@(posedge clk) disable iff (!rst_n) free_valid |-> !pending_q[slot_index(
      free_slot
  )] && !waiting_q[slot_index(
      free_slot
  )])
  else $error("free of a slot that still has a message");

  assert property (@(posedge clk) disable iff (!rst_n)
      build_valid_q && !build_candidate && read_message.status == ST_HIT |-> hit_rd_data.has_hit)
  else $error("final hit response without a committed hit");

  assert property (@(posedge clk) disable iff (!rst_n) build_valid_q |-> queue_in_ready)
  else $error("response queue overflow");

  assert property (@(posedge clk) disable iff (!rst_n)
      retire_ready |-> 32'(retire_count) < RETIRE_DEPTH)
  else $error("retire FIFO ready while full");

  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_valid && !cmd_ready |=> cmd_valid && $stable(
      cmd
  ))
  else $error("resume command changed while stalled");

  assert property (@(posedge clk) disable iff (!rst_n) take |-> $onehot(
      pending_grant
  ) && pending_grant[pending_index])
  else $error("message pick without a single grant");

  assert property (@(posedge clk) disable iff (!rst_n) release_take |-> $onehot(release_grant))
  else $error("release pick without a single grant");

  assert property (@(posedge clk) disable iff (!rst_n)
      release_take |-> release_grant[release_index])
  else $error("release index differs from the grant");

  assert property (@(posedge clk) disable iff (!rst_n) (pending_grant & ~pending_q) == '0)
  else $error("message grant without a request");

  assert property (@(posedge clk) disable iff (!rst_n) (release_grant & ~release_ready) == '0)
  else $error("release grant without a request");

  assert property (@(posedge clk) disable iff (!rst_n)
      drop_refused ##1 drop_refused |=> !drop_refused)
  else $error("resume to be dropped refused the log port three cycles in a row");
  /* verilator lint_on SYNCASYNCNET */
`endif

`ifndef SYNTHESIS
  // DELIVERY CHECKS
  // Each accepted ray gets one response, and a resume acts only when it
  // quoted the waiting handle at the port, not later at the check stage.
  /* verilator lint_off SYNCASYNCNET */

  slot_vec_t owed_q;  // message stored, response not yet accepted
  slot_vec_t quoted_q;  // resume quoted the waiting handle when it was accepted
  logic [RETIRE_COUNT_W:0] retire_owed_q;
  logic resume_take;
  index_t resume_index;
  index_t answer_index;
  index_t message_index;
  logic candidate_accept;
  logic resume_quotes;
  logic retire_push;
  logic retire_answer;

  assign resume_take = resume_valid && resume_ready;
  assign resume_index = slot_index(resume.handle.slot);
  assign answer_index = slot_index(resp_q.handle.slot);
  assign message_index = slot_index(done.slot);
  assign candidate_accept = accept && resp_from_slot_q && resp_q.kind == RESP_CANDIDATE;
  assign resume_quotes = resume_take && int'(resume.handle.slot) < NUM_SLOTS
      && resume.handle.seq == seq_q[resume_index] && !quoted_q[resume_index]
      && !(cmd_taken && check_index == resume_index) && (waiting_q[resume_index]
      || (candidate_accept && answer_index == resume_index));
  assign retire_push = retire_valid && retire_ready;
  assign retire_answer = accept && !resp_from_slot_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owed_q <= '0;
      quoted_q <= '0;
      retire_owed_q <= '0;
    end else begin
      if (accept && resp_from_slot_q) begin
        owed_q[answer_index] <= 1'b0;
      end
      if (done_valid) begin
        owed_q[message_index] <= 1'b1;
      end
      if (cmd_taken) begin
        quoted_q[check_index] <= 1'b0;
      end
      if (resume_quotes) begin
        quoted_q[resume_index] <= 1'b1;
      end
      retire_owed_q <= retire_owed_q + (RETIRE_COUNT_W + 1)'(retire_push)
          - (RETIRE_COUNT_W + 1)'(retire_answer);
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      done_valid |-> int'(done.slot) < NUM_SLOTS && !owed_q[message_index])
  else $error("message for a slot whose response is still owed");

  assert property (@(posedge clk) disable iff (!rst_n)
      accept && resp_from_slot_q |-> owed_q[answer_index])
  else $error("response of a slot without a message");

  assert property (@(posedge clk) disable iff (!rst_n) retire_answer |-> retire_owed_q != '0)
  else $error("response of a retired ray that was never pushed");

  assert property (@(posedge clk) disable iff (!rst_n) 32'(retire_owed_q) <= RETIRE_DEPTH + 1)
  else $error("more retired rays owed than the FIFO and the port hold");

  assert property (@(posedge clk) disable iff (!rst_n) cmd_taken |-> quoted_q[check_index])
  else $error("resume acted on without quoting the waiting handle when accepted");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
