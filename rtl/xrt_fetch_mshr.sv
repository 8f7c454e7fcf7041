// Node miss registers: line CAM, allocation, AR queue, R beats and fill buffer.
module xrt_fetch_mshr
  import xrt_pkg::*;
#(
    parameter xrt_cfg_t CFG = XRT_CFG_DEFAULT
) (
    input  logic                            clk,
    input  logic                            rst_n,
    // S1 lookup and allocation
    input  line_t                           lookup_line,
    input  logic                            lookup_record,  // instance record of either kind
    input  logic                            lookup_half,
    input  logic                            lookup_motion,  // motion record, read as its line
    output logic                            cam_hit,
    output logic       [        MSHR_W-1:0] cam_index,
    output logic                            free_any,
    output logic       [        MSHR_W-1:0] free_index,
    output logic       [          MSHR_W:0] free_count,
    input  logic                            alloc_valid,
    input  logic                            join_valid,     // checks only
    // waiter bookkeeping
    input  logic                            inst_valid,
    input  logic       [        MSHR_W-1:0] inst_index,
    // replay
    output logic                            start_valid,
    output logic       [        MSHR_W-1:0] start_index,
    output line_t                           start_line,
    output logic                            start_error,
    output logic                            start_record,
    input  logic                            start_take,
    input  logic                            walk_valid,     // first delivery selected
    input  logic       [        MSHR_W-1:0] walk_index,
    input  logic                            release_valid,  // last delivery selected
    input  logic       [        MSHR_W-1:0] release_index,
    // fill buffer read
    input  logic       [        MSHR_W-1:0] fill_row,
    input  logic       [BEATS_PER_LINE-1:0] fill_want,
    output logic       [BEATS_PER_LINE-1:0] fill_issued,
    output beat_data_t [BEATS_PER_LINE-1:0] fill_data,
    // memory port
    output logic                            ar_valid,
    input  logic                            ar_ready,
    output logic       [        MSHR_W-1:0] ar_id,
    output line_t                           ar_line,
    output logic                            ar_record,      // one 64-byte record half
    output logic                            ar_half,
    input  logic                            r_valid,
    input  logic       [        MSHR_W-1:0] r_id,
    input  beat_data_t                      r_data,
    input  logic                            r_error,
    input  logic                            r_last,
    output logic                            busy
);

  localparam int Regs = CFG.num_mshr;
  localparam int RegW = (Regs > 1) ? $clog2(Regs) : 1;
  localparam int BeatW = $clog2(BEATS_PER_LINE);

  typedef logic [MSHR_W-1:0] index_t;
  typedef logic [RegW-1:0] row_t;

  // REGISTER STATE

  logic [Regs-1:0] valid;
  logic [Regs-1:0] walking;  // first delivery taken, no longer matches
  logic [Regs-1:0] due;  // beats of the burst still to come
  logic [Regs-1:0] queued;  // burst complete, walk not started
  logic [Regs-1:0] error;
  logic [Regs-1:0] has_inst;
  logic [Regs-1:0] record;  // instance record, never installed
  logic [Regs-1:0] record_half;
  logic [Regs-1:0] motion;  // motion record, read as the whole line
  line_t lines[Regs];
  logic [BeatW-1:0] beat[Regs];

  // CAM

  logic [Regs-1:0] match;

  always_comb begin
    for (int m = 0; m < Regs; m++) begin
      match[m] = valid[m] && !walking[m] && (lines[m] == lookup_line)
          && (record[m] == lookup_record) && (motion[m] == lookup_motion)
          && (!lookup_record || record_half[m] == lookup_half);
    end
  end

  always_comb begin
    cam_index = '0;
    for (int m = 0; m < Regs; m++) begin
      if (match[m]) cam_index = cam_index | index_t'(m);
    end
  end

  assign cam_hit = |match;

  // FREE REGISTER

  always_comb begin
    free_index = '0;
    for (int m = Regs - 1; m >= 0; m--) begin
      if (!valid[m]) free_index = index_t'(m);
    end
  end

  assign free_any = free_count != '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) free_count <= (MSHR_W + 1)'(Regs);
    else free_count <= free_count - (MSHR_W + 1)'(alloc_valid) + (MSHR_W + 1)'(release_valid);
  end

  // R STAGE

  logic r_stage_valid;
  index_t r_stage_id;
  beat_data_t r_stage_data;
  logic r_stage_error;
  logic r_stage_last;
  logic [BeatW-1:0] r_stage_beat;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) r_stage_valid <= 1'b0;
    else r_stage_valid <= r_valid;
  end

  always_ff @(posedge clk) begin
    if (r_valid) begin
      r_stage_id    <= r_id;
      r_stage_data  <= r_data;
      r_stage_error <= r_error;
      r_stage_last  <= r_last;
    end
  end

  assign r_stage_beat = beat[r_stage_id];

  // A record half read fills the two columns of its half, so its count
  // starts there. A motion record is read as a whole line.
  function automatic logic [BeatW-1:0] first_beat(logic half_read, logic half);
    return half_read ? BeatW'({half, 1'b0}) : '0;
  endfunction

  function automatic logic [BeatW-1:0] last_beat(logic half_read, logic half);
    return half_read ? BeatW'({half, 1'b1}) : BeatW'(BEATS_PER_LINE - 1);
  endfunction

  logic [Regs-1:0] half_read;

  assign half_read = record & ~motion;

  // TABLE UPDATE

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid    <= '0;
      walking  <= '0;
      due      <= '0;
      queued   <= '0;
      error    <= '0;
      has_inst <= '0;
      for (int m = 0; m < Regs; m++) beat[m] <= '0;
    end else begin
      if (alloc_valid) begin
        valid[free_index]    <= 1'b1;
        walking[free_index]  <= 1'b0;
        due[free_index]      <= 1'b1;
        error[free_index]    <= 1'b0;
        has_inst[free_index] <= 1'b0;
        beat[free_index]     <= first_beat(lookup_record && !lookup_motion, lookup_half);
      end
      if (inst_valid) has_inst[inst_index] <= 1'b1;
      if (r_stage_valid) begin
        beat[r_stage_id] <= r_stage_last ? '0 : r_stage_beat + 1'b1;
        if (r_stage_error) error[r_stage_id] <= 1'b1;
        if (r_stage_last) begin
          due[r_stage_id]    <= 1'b0;
          queued[r_stage_id] <= 1'b1;
        end
      end
      if (start_take) queued[start_index] <= 1'b0;
      if (walk_valid) walking[walk_index] <= 1'b1;
      if (release_valid) valid[release_index] <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (alloc_valid) begin
      lines[free_index]       <= lookup_line;
      record[free_index]      <= lookup_record;
      record_half[free_index] <= lookup_half;
      motion[free_index]      <= lookup_motion;
    end
  end

  // REPLAY START
  // Registers with an instance waiter go first, round robin within each class.

  logic [Regs-1:0] start_request;
  logic [Regs-1:0] start_priority;
  index_t start_pointer;

  function automatic index_t round_robin(logic [Regs-1:0] request, index_t pointer);
    index_t low;
    index_t high;
    logic   high_found;
    low = '0;
    high = '0;
    high_found = 1'b0;
    for (int m = Regs - 1; m >= 0; m--) begin
      if (request[m]) begin
        low = index_t'(m);
        if (index_t'(m) >= pointer) begin
          high = index_t'(m);
          high_found = 1'b1;
        end
      end
    end
    return high_found ? high : low;
  endfunction

  assign start_priority = queued & has_inst;
  assign start_request = (start_priority != '0) ? start_priority : queued;
  assign start_valid = queued != '0;
  assign start_index = round_robin(start_request, start_pointer);
  assign start_line = lines[start_index];
  assign start_error = error[start_index];
  assign start_record = record[start_index];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) start_pointer <= '0;
    else if (start_take)
      start_pointer <= (start_index == index_t'(Regs - 1)) ? '0 : start_index + 1'b1;
  end

  // AR QUEUE

  index_t ar_queue[Regs];
  row_t ar_head;
  row_t ar_tail;
  logic [MSHR_W:0] ar_count;
  logic ar_load;
  logic ar_pop;

  assign ar_load = !ar_valid || ar_ready;
  assign ar_pop  = ar_load && (ar_count != '0);

  function automatic row_t ring_next(row_t pointer);
    return (pointer == row_t'(Regs - 1)) ? '0 : pointer + 1'b1;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_head  <= '0;
      ar_tail  <= '0;
      ar_count <= '0;
      ar_valid <= 1'b0;
    end else begin
      if (alloc_valid) ar_tail <= ring_next(ar_tail);
      if (ar_pop) ar_head <= ring_next(ar_head);
      ar_count <= ar_count + (MSHR_W + 1)'(alloc_valid) - (MSHR_W + 1)'(ar_pop);
      if (ar_load) ar_valid <= ar_pop;
    end
  end

  always_ff @(posedge clk) begin
    if (alloc_valid) ar_queue[ar_tail] <= free_index;
    if (ar_pop) begin
      ar_id     <= ar_queue[ar_head];
      ar_line   <= lines[ar_queue[ar_head]];
      ar_record <= half_read[ar_queue[ar_head]];
      ar_half   <= record_half[ar_queue[ar_head]];
    end
  end

  // FILL BUFFER
  // Each beat column is its own single-port RAM. An R beat always writes, so a
  // replay read of that column waits for a cycle without a beat for it.

  for (genvar c = 0; c < BEATS_PER_LINE; c++) begin : g_fill
    logic write;
    logic read;

    assign write = r_stage_valid && (r_stage_beat == BeatW'(c));
    assign read = fill_want[c] && !write;
    assign fill_issued[c] = read;

    xrt_ram_1p #(
        .WORDS(Regs),
        .BITS (BEAT_BITS)
    ) u_ram (
        .clk  (clk),
        .en   (write || read),
        .we   (write),
        .addr (write ? row_t'(r_stage_id) : row_t'(fill_row)),
        .wdata(r_stage_data),
        .rdata(fill_data[c])
    );
  end

  assign busy = (valid != '0) || r_stage_valid;

`ifndef SYNTHESIS
  // ASSERTIONS
  // The checks sample rst_n in their disable condition, which is harmless.
  /* verilator lint_off SYNCASYNCNET */

  cam_one_hot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(match));
  alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n)
    alloc_valid |-> free_any && !valid[free_index] && !cam_hit);
  free_count_exact :
  assert property (@(posedge clk) disable iff (!rst_n)
    free_count == (MSHR_W + 1)'(Regs - $countones(
      valid
  )));
  beat_for_live_burst :
  assert property (@(posedge clk) disable iff (!rst_n)
    r_stage_valid |-> valid[r_stage_id] && due[r_stage_id]);
  last_on_last_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
    r_stage_valid |-> r_stage_last == (r_stage_beat == last_beat(
      half_read[r_stage_id], record_half[r_stage_id]
  )));
  release_without_beats_due :
  assert property (@(posedge clk) disable iff (!rst_n)
    release_valid |-> valid[release_index] && !due[release_index] && !queued[release_index]
        && (walking[release_index] || (walk_valid && walk_index == release_index)));
  start_when_complete :
  assert property (@(posedge clk) disable iff (!rst_n)
    start_take |-> start_valid && valid[start_index] && !due[start_index]);
  walk_once :
  assert property (@(posedge clk) disable iff (!rst_n)
    walk_valid |-> valid[walk_index] && !walking[walk_index] && !due[walk_index]);
  ar_queue_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) ar_count <= (MSHR_W + 1)'(Regs));
  ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    ar_valid && !ar_ready |=> ar_valid && $stable(
      ar_id
  ) && $stable(
      ar_line
  ));
  beat_id_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) r_valid |-> int'(r_id) < Regs);
  inst_on_live_register :
  assert property (@(posedge clk) disable iff (!rst_n) inst_valid |-> valid[inst_index]);

  // Bursts
  // A burst, with or without an error beat, ends at its last beat before its
  // register walks, is freed or is allocated again. Single expressions, so
  // the proofs read them as they are.
  burst_only_on_live_register :
  assert property (@(posedge clk) disable iff (!rst_n) (due & ~valid) == '0);
  burst_done_before_alloc :
  assert property (@(posedge clk) disable iff (!rst_n) !alloc_valid || !due[free_index]);
  error_burst_done_before_walk :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(start_take && error[start_index]) || !due[start_index]);
  error_burst_done_before_release :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(release_valid && error[release_index]) || (!due[release_index] && beat[release_index] == '0));
  error_burst_ends_at_last_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(r_stage_valid && r_stage_last) || (valid[r_stage_id] && due[r_stage_id]
        && r_stage_beat == last_beat(
      half_read[r_stage_id], record_half[r_stage_id]
  )));

  // COVER POINTS

  logic [Regs-1:0] requested;  // AR accepted since allocation
  logic join_fresh;  // the joined register has no beat yet
  logic beat_record;
  logic beat_motion;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      requested <= '0;
    end else begin
      if (alloc_valid) requested[free_index] <= 1'b0;
      if (ar_valid && ar_ready) requested[ar_id] <= 1'b1;
    end
  end

  assign join_fresh  = beat[cam_index] == first_beat(half_read[cam_index], record_half[cam_index]);
  assign beat_record = half_read[r_stage_id];
  assign beat_motion = motion[r_stage_id];

  c_merge_waiting_ar :
  cover property (@(posedge clk) disable iff (!rst_n) join_valid && !requested[cam_index]);
  c_merge_read_outstanding :
  cover property (@(posedge clk) disable iff (!rst_n)
    join_valid && requested[cam_index] && due[cam_index] && join_fresh);
  c_merge_beats_arrived :
  cover property (@(posedge clk) disable iff (!rst_n) join_valid && due[cam_index] && !join_fresh);
  c_merge_queued :
  cover property (@(posedge clk) disable iff (!rst_n) join_valid && queued[cam_index]);
  c_merge_walk_starting :
  cover property (@(posedge clk) disable iff (!rst_n)
    join_valid && !due[cam_index] && !queued[cam_index]);
  c_record_merge :
  cover property (@(posedge clk) disable iff (!rst_n) join_valid && half_read[cam_index]);
  c_motion_merge :
  cover property (@(posedge clk) disable iff (!rst_n) join_valid && motion[cam_index]);

  c_error_beat_0 :
  cover property (@(posedge clk) disable iff (!rst_n)
    r_stage_valid && r_stage_error && !beat_record && !beat_motion && r_stage_beat == BeatW'(0));
  c_error_beat_1 :
  cover property (@(posedge clk) disable iff (!rst_n)
    r_stage_valid && r_stage_error && !beat_record && !beat_motion && r_stage_beat == BeatW'(1));
  c_error_beat_2 :
  cover property (@(posedge clk) disable iff (!rst_n)
    r_stage_valid && r_stage_error && !beat_record && !beat_motion && r_stage_beat == BeatW'(2));
  c_error_beat_3 :
  cover property (@(posedge clk) disable iff (!rst_n)
    r_stage_valid && r_stage_error && !beat_record && !beat_motion && r_stage_beat == BeatW'(3));
  c_record_error_beat_0 :
  cover property (@(posedge clk) disable iff (!rst_n)
    r_stage_valid && r_stage_error && beat_record && !r_stage_beat[0]);
  c_record_error_beat_1 :
  cover property (@(posedge clk) disable iff (!rst_n)
    r_stage_valid && r_stage_error && beat_record && r_stage_beat[0]);
  c_motion_error_beat_0 :
  cover property (@(posedge clk) disable iff (!rst_n)
    r_stage_valid && r_stage_error && beat_motion && r_stage_beat == BeatW'(0));
  c_motion_error_beat_1 :
  cover property (@(posedge clk) disable iff (!rst_n)
    r_stage_valid && r_stage_error && beat_motion && r_stage_beat == BeatW'(1));
  c_motion_error_beat_2 :
  cover property (@(posedge clk) disable iff (!rst_n)
    r_stage_valid && r_stage_error && beat_motion && r_stage_beat == BeatW'(2));
  c_motion_error_beat_3 :
  cover property (@(posedge clk) disable iff (!rst_n)
    r_stage_valid && r_stage_error && beat_motion && r_stage_beat == BeatW'(3));
`endif

endmodule
