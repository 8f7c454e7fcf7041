// Proof harness of the node miss registers with an AXI read model.
module xrt_fv_mshr
  import xrt_pkg::*;
#(
    parameter int REGS = 2
) (
    input logic       clk,
    input logic [1:0] lookup_code,    // line number, four lines are enough to collide
    input logic       lookup_record,  // instance record of either kind
    input logic       lookup_half,
    input logic       lookup_motion,  // motion record, the whole line
    input logic       alloc_want,
    input logic       inst_valid,
    input logic [1:0] inst_code,
    input logic       start_take,
    input logic       walk_valid,
    input logic [1:0] walk_code,
    input logic       release_valid,
    input logic [1:0] release_code,
    input logic [1:0] fill_code,
    input logic [3:0] fill_want,
    input logic       ar_ready,
    input logic       r_valid,
    input logic [1:0] r_code,
    input logic       r_error
);

  localparam xrt_cfg_t CFG = '{
      num_slots: 4,
      num_mshr: REGS,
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
  localparam int AGE_W = 5;

  // Cycles from allocation to the read request, and from the last beat to
  // the replay start, when the memory and the replay never stall
  localparam int AR_LIMIT = 8;
  localparam int START_LIMIT = 8;

  typedef enum logic [2:0] {
    REG_FREE,
    REG_FILLING,  // beats of the burst still to come
    REG_QUEUED,   // burst complete, replay not started
    REG_STARTED,  // replay started, first delivery not yet selected
    REG_WALKING   // first delivery selected, release pending
  } reg_state_e;

  // RESET

  logic rst_n;
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  assign rst_n = started;

  // UNIT

  line_t                           lookup_line;
  logic                            cam_hit;
  logic       [        MSHR_W-1:0] cam_index;
  logic                            free_any;
  logic       [        MSHR_W-1:0] free_index;
  logic       [          MSHR_W:0] free_count;
  logic                            alloc_valid;
  logic                            start_valid;
  logic       [        MSHR_W-1:0] start_index;
  line_t                           start_line;
  logic                            start_error;
  logic                            start_record;
  logic       [BEATS_PER_LINE-1:0] fill_issued;
  beat_data_t [BEATS_PER_LINE-1:0] fill_data;
  logic                            ar_valid;
  logic       [        MSHR_W-1:0] ar_id;
  line_t                           ar_line;
  logic                            ar_record;
  logic                            ar_half;
  logic                            r_last;
  logic                            busy;

  assign lookup_line = line_t'(lookup_code);
  assign alloc_valid = alloc_want && free_any && !cam_hit;

  xrt_fetch_mshr #(
      .CFG(CFG)
  ) u_mshr (
      .clk          (clk),
      .rst_n        (rst_n),
      .lookup_line  (lookup_line),
      .lookup_record(lookup_record),
      .lookup_half  (lookup_half),
      .lookup_motion(lookup_motion),
      .cam_hit      (cam_hit),
      .cam_index    (cam_index),
      .free_any     (free_any),
      .free_index   (free_index),
      .free_count   (free_count),
      .alloc_valid  (alloc_valid),
      .join_valid   (1'b0),
      .inst_valid   (inst_valid),
      .inst_index   (MSHR_W'(inst_code)),
      .start_valid  (start_valid),
      .start_index  (start_index),
      .start_line   (start_line),
      .start_error  (start_error),
      .start_record (start_record),
      .start_take   (start_take),
      .walk_valid   (walk_valid),
      .walk_index   (MSHR_W'(walk_code)),
      .release_valid(release_valid),
      .release_index(MSHR_W'(release_code)),
      .fill_row     (MSHR_W'(fill_code)),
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
      .r_id         (MSHR_W'(r_code)),
      .r_data       ('0),
      .r_error      (r_error),
      .r_last       (r_last),
      .busy         (busy)
  );

  // REGISTER SHADOW

  logic [1:0] free_code;
  logic [1:0] cam_code;
  logic [1:0] start_code;
  logic [1:0] ar_code;
  logic ar_take;

  reg_state_e [REGS-1:0] state_h;
  logic [REGS-1:0][1:0] line_h;
  logic [REGS-1:0] ar_due_h;  // read request not yet accepted
  logic [REGS-1:0][2:0] beats_h;  // beats still to come once the request is out
  logic [REGS-1:0] error_h;
  logic [REGS-1:0] inst_h;
  logic [REGS-1:0] record_h;  // an instance record, never installed
  logic [REGS-1:0] half_h;
  logic [REGS-1:0] motion_h;  // a motion record, four beats, else a record half of two
  logic [AGE_W-1:0] ar_age_h[REGS];
  logic [AGE_W-1:0] start_age_h[REGS];

  assign free_code = free_index[1:0];
  assign cam_code = cam_index[1:0];
  assign start_code = start_index[1:0];
  assign ar_code = ar_id[1:0];
  assign ar_take = ar_valid && ar_ready;
  assign r_last = beats_h[r_code] == 3'd1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int m = 0; m < REGS; m++) begin
        state_h[m] <= REG_FREE;
        line_h[m] <= '0;
        ar_due_h[m] <= 1'b0;
        beats_h[m] <= '0;
        error_h[m] <= 1'b0;
        inst_h[m] <= 1'b0;
        record_h[m] <= 1'b0;
        half_h[m] <= 1'b0;
        motion_h[m] <= 1'b0;
        ar_age_h[m] <= '0;
        start_age_h[m] <= '0;
      end
    end else begin
      for (int m = 0; m < REGS; m++) begin
        if (alloc_valid && free_code == 2'(m)) begin
          state_h[m]  <= REG_FILLING;
          line_h[m]   <= lookup_code;
          ar_due_h[m] <= 1'b1;
          error_h[m]  <= 1'b0;
          inst_h[m]   <= 1'b0;
          record_h[m] <= lookup_record;
          half_h[m]   <= lookup_half;
          motion_h[m] <= lookup_motion;
        end
        if (inst_valid && inst_code == 2'(m)) begin
          inst_h[m] <= 1'b1;
        end
        if (ar_take && ar_code == 2'(m)) begin
          ar_due_h[m] <= 1'b0;
          beats_h[m] <= (record_h[m] && !motion_h[m]) ? 3'(BEATS_PER_LINE / 2) : 3'(BEATS_PER_LINE);
        end
        if (r_valid && r_code == 2'(m)) begin
          beats_h[m] <= beats_h[m] - 3'd1;
          if (r_error) begin
            error_h[m] <= 1'b1;
          end
          if (r_last) begin
            state_h[m] <= REG_QUEUED;
          end
        end
        if (start_take && start_code == 2'(m)) begin
          state_h[m] <= REG_STARTED;
        end
        if (walk_valid && walk_code == 2'(m)) begin
          state_h[m] <= REG_WALKING;
        end
        if (release_valid && release_code == 2'(m)) begin
          state_h[m] <= REG_FREE;
        end

        if (!ar_due_h[m]) begin
          ar_age_h[m] <= '0;
        end else if (ar_age_h[m] != '1) begin
          ar_age_h[m] <= ar_age_h[m] + AGE_W'(1);
        end
        if (state_h[m] != REG_QUEUED) begin
          start_age_h[m] <= '0;
        end else if (start_age_h[m] != '1) begin
          start_age_h[m] <= start_age_h[m] + AGE_W'(1);
        end
      end
    end
  end

  // The R stage registers a beat for one cycle before the table sees it, so
  // the shadow state of a register whose last beat just arrived leads the unit
  // by a cycle. The replay side only acts on what the unit offers.
  logic [REGS-1:0] matching_h;  // a lookup of the line can still join the register
  always_comb begin
    for (int m = 0; m < REGS; m++) begin
      matching_h[m] = state_h[m] == REG_FILLING || state_h[m] == REG_QUEUED
          || state_h[m] == REG_STARTED;
    end
  end

  // ENVIRONMENT

  // The fetch unit adds waiters to live registers, starts a replay only when
  // one is offered, selects the first delivery of a started register, and
  // releases it with or after that selection. The memory returns four beats
  // for each accepted request, bursts of different IDs interleaved freely.
  logic env_inst_ok;
  logic env_start_ok;
  logic env_walk_ok;
  logic env_release_ok;
  logic env_beat_ok;
  logic env_fill_ok;

  assign env_inst_ok = !inst_valid || (int'(inst_code) < REGS && (state_h[inst_code] != REG_FREE
      || (alloc_valid && free_code == inst_code)) && !(release_valid && release_code == inst_code));
  assign env_start_ok = !start_take || start_valid;
  assign env_fill_ok = int'(fill_code) < REGS;
  assign env_walk_ok = !walk_valid || (int'(walk_code) < REGS && state_h[walk_code] == REG_STARTED);
  assign env_release_ok = !release_valid || (int'(release_code) < REGS
      && (state_h[release_code] == REG_WALKING || (walk_valid && walk_code == release_code)));
  assign env_beat_ok = !r_valid || (int'(r_code) < REGS && !ar_due_h[r_code]
      && beats_h[r_code] != '0);

  assume property (@(posedge clk) env_inst_ok);
  assume property (@(posedge clk) env_start_ok);
  assume property (@(posedge clk) env_walk_ok);
  assume property (@(posedge clk) env_release_ok);
  assume property (@(posedge clk) env_beat_ok);
  assume property (@(posedge clk) env_fill_ok);

  // A motion record lookup is an instance lookup with the half bit clear
  assume property (@(posedge clk) !lookup_motion || (lookup_record && !lookup_half));

`ifdef FV_PROGRESS
  assume property (@(posedge clk) ar_ready);
  assume property (@(posedge clk) start_take == start_valid);
`endif

  // PROPERTIES

  // The CAM finds the one register that still holds the line
  logic cam_ok;
  always_comb begin
    cam_ok = 1'b1;
    for (int m = 0; m < REGS; m++) begin
      if (matching_h[m] && line_h[m] == lookup_code && record_h[m] == lookup_record
          && motion_h[m] == lookup_motion && (!lookup_record || half_h[m] == lookup_half)) begin
        cam_ok = cam_ok && cam_hit && cam_code == 2'(m);
      end
    end
    if (cam_hit) begin
      cam_ok = cam_ok && int'(cam_index) < REGS && matching_h[cam_code]
          && line_h[cam_code] == lookup_code && record_h[cam_code] == lookup_record
          && motion_h[cam_code] == lookup_motion && (!lookup_record || half_h[cam_code] == lookup_half);
    end
    cam_ok = cam_ok || !rst_n;
  end
  assert property (@(posedge clk) cam_ok);

  // A register is reused only after its burst, error or not, has completed
  // and its replay has released it
  logic alloc_ok;
  assign alloc_ok = !rst_n || !alloc_valid
      || (int'(free_index) < REGS && state_h[free_code] == REG_FREE);
  assert property (@(posedge clk) alloc_ok);

  // The free count is the number of free registers
  logic count_ok;
  always_comb begin
    int free_registers;
    free_registers = 0;
    for (int m = 0; m < REGS; m++) begin
      free_registers += int'(state_h[m] == REG_FREE);
    end
    count_ok = !rst_n || int'(free_count) == free_registers;
  end
  assert property (@(posedge clk) count_ok);

  // One read request for each allocation, with its line
  logic ar_ok;
  assign ar_ok = !rst_n || !ar_take
      || (int'(ar_id) < REGS && ar_due_h[ar_code] && ar_line == line_t'(line_h[ar_code])
      && ar_record == (record_h[ar_code] && !motion_h[ar_code])
      && (!ar_record || ar_half == half_h[ar_code]));
  assert property (@(posedge clk) ar_ok);

  // A replay starts once per fill, after the last beat, with the burst's
  // error flag
  logic start_ok;
  assign start_ok = !rst_n || !start_take || (int'(start_index) < REGS
      && state_h[start_code] == REG_QUEUED && start_line == line_t'(line_h[start_code])
      && start_record == record_h[start_code]
      && start_error == error_h[start_code]);
  assert property (@(posedge clk) start_ok);

`ifdef FV_PROGRESS
  logic progress_ok;
  always_comb begin
    progress_ok = 1'b1;
    for (int m = 0; m < REGS; m++) begin
      progress_ok = progress_ok && 32'(ar_age_h[m]) < AR_LIMIT && 32'(start_age_h[m]) < START_LIMIT;
    end
    progress_ok = progress_ok || !rst_n;
  end
  assert property (@(posedge clk) progress_ok);
`endif

`ifdef FV_COVER
  // REACHABILITY
  cover property (@(posedge clk) rst_n && start_take && start_error && inst_h[start_code]);
  cover property (@(posedge clk) rst_n && cam_hit && state_h[cam_code] == REG_STARTED);
  cover property (@(posedge clk) rst_n && r_valid && r_error && !r_last);
  cover property (@(posedge clk) rst_n && free_count == '0);
  cover property (@(posedge clk) rst_n && cam_hit && lookup_motion && state_h[cam_code] == REG_FILLING);
  cover property (@(posedge clk) rst_n && r_valid && r_error && r_last && motion_h[r_code]);
  cover property (@(posedge clk) rst_n && start_take && motion_h[start_code] && error_h[start_code]);
`endif

endmodule
