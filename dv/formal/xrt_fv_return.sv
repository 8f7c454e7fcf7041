// Proof harness of the return unit with a shadow of each slot's life.
module xrt_fv_return
  import xrt_pkg::*;
#(
    parameter  int NUM_SLOTS = 2,
    localparam int INDEX_W   = $clog2(NUM_SLOTS)
) (
    input logic clk,
    input logic retire_valid,
    input logic retire_error,  // status of the retired ray, bad direction or none
    input logic done_valid,
    input logic [INDEX_W-1:0] done_index,
    input resp_kind_e done_kind,
    input logic done_error,  // final status, AXI read error or hit
    input logic [NUM_SLOTS-1:0] slot_axi_busy,
    input logic resp_ready,
    input logic resume_valid,
    input logic [INDEX_W:0] resume_index,  // the upper half is out of range
    input seq_t resume_seq,
    input resume_cmd_e resume_cmd,
    input logic cmd_ready
);

  localparam xrt_cfg_t CFG = '{
      num_slots: NUM_SLOTS,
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
  localparam int RETIRE_SEQ_W = 3;
  localparam int AGE_W = 6;

  // Responses of retired rays are told apart by the top tag bit
  localparam int RETIRE_MARK = TAG_W - 1;

  // Response bound of the progress task, in cycles with every ready held high
  localparam int AGE_LIMIT = 24;

  typedef enum logic [2:0] {
    SLOT_ACTIVE,     // traversal owns the ray, a done message may come
    SLOT_CAND_DUE,   // candidate stored, response not yet accepted
    SLOT_WAITING,    // candidate accepted, resume expected
    SLOT_FINAL_DUE,  // final message stored, response not yet accepted
    SLOT_RELEASING   // final accepted, free not yet sent
  } slot_state_e;

  // PAYLOADS

  // Hit fields, candidate fields, log detail and resume distance only pass
  // through the unit, so they are held at zero to keep the state small. One
  // error code stands for all, because the unit only tells errors from hits.
  retire_t  retire;
  done_t    done;
  hit_rec_t hit_rd_data;
  resume_t  resume;
  logic [RETIRE_SEQ_W-1:0] retire_in_h;  // number of the next retired ray
  logic [RETIRE_SEQ_W-1:0] retire_out_h;
  logic [RETIRE_SEQ_W:0] retire_open_h;
  logic [AGE_W-1:0] retire_age_h;

  always_comb begin
    retire = '0;
    retire.status = retire_error ? ST_BAD_DIRECTION : ST_HIT;
    retire.tag = {1'b1, (TAG_W - RETIRE_SEQ_W - 1)'(0), retire_in_h};
    done = '0;
    done.slot = slot_t'(done_index);
    done.kind = done_kind;
    done.status = done_error ? ST_AXI_READ : ST_HIT;
    done.tag = tag_t'(done_index);
    hit_rd_data = '0;
    resume = '0;
    resume.handle.slot = slot_t'(resume_index);
    resume.handle.seq = resume_seq;
    resume.cmd = resume_cmd;
  end

  // RESET

  logic rst_n;
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  assign rst_n = started;

  // UNIT

  logic        retire_ready;
  logic        hit_rd_valid;
  slot_t       hit_rd_slot;
  logic        resp_valid;
  resp_t       resp;
  logic        resume_ready;
  logic        cmd_valid;
  resume_cmd_t cmd;
  logic        free_valid;
  slot_t       free_slot;
  logic        err_valid;
  err_event_t  err;
  logic        perf_retired;

  xrt_return #(
      .CFG(CFG)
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
      .err_valid    (err_valid),
      .err          (err),
      .perf_retired (perf_retired)
  );

  // PORT EVENTS

  logic               resp_take;
  logic               resp_of_slot;
  logic [INDEX_W-1:0] resp_slot;
  logic               resume_take;
  logic [INDEX_W-1:0] resume_slot;
  logic               resume_in_range;
  logic               cmd_take;
  logic [INDEX_W-1:0] cmd_slot;
  logic [INDEX_W-1:0] free_index;
  logic [INDEX_W-1:0] done_slot;
  logic               retire_push;

  assign resp_take = resp_valid && resp_ready;
  assign resp_of_slot = !resp.tag[RETIRE_MARK];
  assign resp_slot = resp.tag[INDEX_W-1:0];
  assign resume_take = resume_valid && resume_ready;
  assign resume_slot = resume.handle.slot[INDEX_W-1:0];
  assign resume_in_range = int'(resume.handle.slot) < NUM_SLOTS;
  assign cmd_take = cmd_valid && cmd_ready;
  assign cmd_slot = cmd.slot[INDEX_W-1:0];
  assign free_index = free_slot[INDEX_W-1:0];
  assign done_slot = done.slot[INDEX_W-1:0];
  assign retire_push = retire_valid && retire_ready;

  // SLOT SHADOW

  slot_state_e [NUM_SLOTS-1:0] state_h;
  seq_t [NUM_SLOTS-1:0] seq_h;  // sequence number of the last accepted candidate
  logic [NUM_SLOTS-1:0] good_h;  // matching resume accepted, command not yet out
  resume_cmd_e [NUM_SLOTS-1:0] good_cmd_h;
  logic [NUM_SLOTS-1:0] good_now;
  logic [NUM_SLOTS-1:0] waiting_now;  // the ray waits from the cycle its candidate is accepted
  seq_t [NUM_SLOTS-1:0] wait_seq_now;
  logic [AGE_W-1:0] age_h[NUM_SLOTS];
  logic [AGE_W-1:0] good_age_h[NUM_SLOTS];

  always_comb begin
    for (int s = 0; s < NUM_SLOTS; s++) begin
      waiting_now[s] = state_h[s] == SLOT_WAITING || (resp_take && resp_of_slot
          && resp_slot == INDEX_W'(s) && resp.kind == RESP_CANDIDATE);
      wait_seq_now[s] = state_h[s] == SLOT_WAITING ? seq_h[s] : resp.handle.seq;
      good_now[s] = resume_take && resume_in_range && resume_slot == INDEX_W'(s)
          && waiting_now[s] && !good_h[s] && resume.handle.seq == wait_seq_now[s];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int s = 0; s < NUM_SLOTS; s++) begin
        state_h[s] <= SLOT_ACTIVE;
        seq_h[s] <= '0;
        good_h[s] <= 1'b0;
        good_cmd_h[s] <= CMD_IGNORE;
        age_h[s] <= '0;
        good_age_h[s] <= '0;
      end
    end else begin
      for (int s = 0; s < NUM_SLOTS; s++) begin
        if (done_valid && done_slot == INDEX_W'(s)) begin
          state_h[s] <= done.kind == RESP_CANDIDATE ? SLOT_CAND_DUE : SLOT_FINAL_DUE;
        end
        if (resp_take && resp_of_slot && resp_slot == INDEX_W'(s)) begin
          if (resp.kind == RESP_CANDIDATE) begin
            state_h[s] <= SLOT_WAITING;
            seq_h[s]   <= resp.handle.seq;
          end else begin
            state_h[s] <= SLOT_RELEASING;
          end
        end
        if (cmd_take && cmd_slot == INDEX_W'(s)) begin
          state_h[s] <= SLOT_ACTIVE;
          good_h[s]  <= 1'b0;
        end else if (good_now[s]) begin
          good_h[s] <= 1'b1;
          good_cmd_h[s] <= (resume.cmd == CMD_ACCEPT || resume.cmd == CMD_END) ?
              resume.cmd : CMD_IGNORE;
        end
        if (free_valid && free_index == INDEX_W'(s)) begin
          state_h[s] <= SLOT_ACTIVE;
        end

        // Ages of the outstanding response, free or command
        if (state_h[s] == SLOT_ACTIVE || state_h[s] == SLOT_WAITING) begin
          age_h[s] <= '0;
        end else if (age_h[s] != '1) begin
          age_h[s] <= age_h[s] + AGE_W'(1);
        end
        if (!good_h[s]) begin
          good_age_h[s] <= '0;
        end else if (good_age_h[s] != '1) begin
          good_age_h[s] <= good_age_h[s] + AGE_W'(1);
        end
      end
    end
  end

  // RETIRE SHADOW


  always_ff @(posedge clk) begin
    if (!rst_n) begin
      retire_in_h   <= '0;
      retire_out_h  <= '0;
      retire_open_h <= '0;
      retire_age_h  <= '0;
    end else begin
      if (retire_push) begin
        retire_in_h <= retire_in_h + RETIRE_SEQ_W'(1);
      end
      if (resp_take && !resp_of_slot) begin
        retire_out_h <= retire_out_h + RETIRE_SEQ_W'(1);
      end
      retire_open_h <= retire_open_h + (RETIRE_SEQ_W + 1)'(retire_push)
          - (RETIRE_SEQ_W + 1)'(resp_take && !resp_of_slot);
      if (retire_open_h == '0 || (resp_take && !resp_of_slot)) begin
        retire_age_h <= '0;
      end else if (retire_age_h != '1) begin
        retire_age_h <= retire_age_h + AGE_W'(1);
      end
    end
  end

  // ENVIRONMENT

  // Traversal sends a message only for a ray it owns, tagged with its slot.
  // Intake numbers its retired rays in order.
  logic env_done_ok;

  assign env_done_ok = !done_valid || state_h[done_slot] == SLOT_ACTIVE;
  assume property (@(posedge clk) env_done_ok);

  // A resume that quotes the number of the slot's next candidate, before
  // that candidate is accepted, is early. The stale task leaves it out.
  logic env_resume_ok;
  assign env_resume_ok = !resume_take || !resume_in_range || good_now[resume_slot]
      || resume.handle.seq != seq_h[resume_slot] + seq_t'(1);
`ifdef FV_NO_EARLY_RESUME
  assume property (@(posedge clk) env_resume_ok);

  // Retired rays add nothing to this task but state.
  assume property (@(posedge clk) !retire_valid);
`endif

`ifdef FV_PROGRESS
  assume property (@(posedge clk) resp_ready);
  assume property (@(posedge clk) cmd_ready);
  assume property (@(posedge clk) slot_axi_busy == '0);
`endif

  // PROPERTIES

  // A response of a ray answers the one message outstanding for its slot
  logic resp_slot_ok;
  assign resp_slot_ok = !rst_n || !resp_take || !resp_of_slot || (
      resp.handle.slot == slot_t'(resp_slot)
      && state_h[resp_slot] == (resp.kind == RESP_CANDIDATE ? SLOT_CAND_DUE : SLOT_FINAL_DUE));
  assert property (@(posedge clk) resp_slot_ok);

  // A retired ray gets one final response, in order
  logic resp_retire_ok;
  assign resp_retire_ok = !rst_n || !resp_take || resp_of_slot || (
      resp.kind == RESP_FINAL && retire_open_h != '0
      && resp.tag[RETIRE_SEQ_W-1:0] == retire_out_h && resp.handle == '0);
  assert property (@(posedge clk) resp_retire_ok);

  // A slot is freed once, after its final response
  logic free_ok;
  assign free_ok = !rst_n || !free_valid
      || (int'(free_slot) < NUM_SLOTS && state_h[free_index] == SLOT_RELEASING);
  assert property (@(posedge clk) free_ok);

  // A command goes out only for the resume that quoted the waiting handle
  logic cmd_ok;
  assign cmd_ok = !rst_n || !cmd_take || (int'(cmd.slot) < NUM_SLOTS
      && good_h[cmd_slot] && cmd.cmd == good_cmd_h[cmd_slot]);
`ifdef FV_RESUME
  assert property (@(posedge clk) cmd_ok);
`endif

  // A resume to be dropped is held at the check stage at most two cycles in
  // a row, whatever the shader, intake and traversal do. The stage is read
  // inside the unit because no port shows it.
  logic drop_held;
  logic [1:0] drop_wait_h;
  logic drop_wait_ok;

  assign drop_held = u_return.check_valid && !u_return.check_good && !u_return.check_ready;
  assign drop_wait_ok = !rst_n || !drop_held || drop_wait_h < 2'd2;

  always_ff @(posedge clk) begin
    if (!rst_n || !drop_held) begin
      drop_wait_h <= '0;
    end else if (drop_wait_h != '1) begin
      drop_wait_h <= drop_wait_h + 2'd1;
    end
  end

  assert property (@(posedge clk) drop_wait_ok);

`ifdef FV_PROGRESS
  // Every response, free and command within the bound
  logic progress_ok;
  always_comb begin
    progress_ok = 32'(retire_age_h) < AGE_LIMIT;
    for (int s = 0; s < NUM_SLOTS; s++) begin
      progress_ok = progress_ok && 32'(age_h[s]) < AGE_LIMIT && 32'(good_age_h[s]) < AGE_LIMIT;
    end
    progress_ok = progress_ok || !rst_n;
  end
  assert property (@(posedge clk) progress_ok);
`endif

`ifdef FV_COVER
  // REACHABILITY
  logic stale_dropped;
  assign stale_dropped = resume_take && resume_in_range && state_h[resume_slot] == SLOT_WAITING
      && !good_now[resume_slot];

  cover property (@(posedge clk) rst_n && cmd_take);
  cover property (@(posedge clk) rst_n && resp_take && !resp_of_slot);
  cover property (@(posedge clk) rst_n && free_valid);
  cover property (@(posedge clk) rst_n && stale_dropped);
  cover property (@(posedge clk) rst_n && retire_open_h == (RETIRE_SEQ_W + 1)'(5));
  cover property (@(posedge clk) rst_n && drop_held && drop_wait_h == 2'd1);
`endif

endmodule
