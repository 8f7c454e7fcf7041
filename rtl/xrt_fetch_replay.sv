// Waiter lists, overflow list and the replay walk of the node fetch unit.
module xrt_fetch_replay
  import xrt_pkg::*;
#(
    parameter xrt_cfg_t CFG = XRT_CFG_DEFAULT
) (
    input  logic                            clk,
    input  logic                            rst_n,
    // append of a missed lookup, one cycle after S1
    input  logic                            append_valid,
    input  fetch_req_t                      append_req,
    input  logic                            append_overflow,
    input  logic                            append_alloc,
    input  logic       [        MSHR_W-1:0] append_index,
    // walk start
    input  logic                            start_valid,
    input  logic       [        MSHR_W-1:0] start_index,
    input  line_t                           start_line,
    input  logic                            start_error,
    input  logic                            start_record,
    output logic                            start_take,
    input  logic                            data_busy,        // S2 still writes the line
    input  logic                            advance,          // the pipeline moves this cycle
    // fill buffer read
    output logic       [        MSHR_W-1:0] fill_row,
    output logic       [BEATS_PER_LINE-1:0] fill_want,
    input  logic       [BEATS_PER_LINE-1:0] fill_issued,
    input  beat_data_t [BEATS_PER_LINE-1:0] fill_data,
    output line_data_t [               1:0] replay_data,
    // delivery into S2
    output logic                            deliver_valid,
    output logic                            deliver_urgent,
    output fetch_req_t                      deliver,
    output logic                            deliver_first,
    output logic                            deliver_buffer,
    output logic                            deliver_error,
    output logic                            deliver_bypass,   // every delivery from the line buffer
    input  logic                            deliver_take,
    output logic                            walk_mark_valid,
    output logic       [        MSHR_W-1:0] walk_mark_index,
    output logic                            release_valid,
    output logic       [        MSHR_W-1:0] release_index,
    // overflow list
    output logic                            overflow_valid,
    output fetch_req_t                      overflow_req,
    input  logic                            overflow_take,
    output logic                            busy
);

  localparam int Slots = CFG.num_slots;
  localparam int Regs = CFG.num_mshr;
  localparam int SlotW = (Slots > 1) ? $clog2(Slots) : 1;
  localparam int RegW = (Regs > 1) ? $clog2(Regs) : 1;
  // Every register that is busy holds a waiter of its own, so the list never
  // holds more than the slots left over.
  localparam int OverflowDepth = (Slots > Regs) ? Slots - Regs : 1;
  localparam int OverflowW = (OverflowDepth > 1) ? $clog2(OverflowDepth) : 1;
  localparam int StealWait = 4;

  typedef logic [SlotW-1:0] slot_index_t;
  typedef logic [RegW-1:0] reg_index_t;
  typedef logic [OverflowW-1:0] overflow_index_t;

  typedef struct packed {
    mode_e mode;
    fetch_kind_e kind;
    logic wide;
    logic half;
    logic motion;
    logic [1:0] tri_mask;
  } waiter_t;

  // WAITER LISTS

  slot_t next_slot[Slots];
  waiter_t waiter[Slots];
  slot_t head[Regs];
  slot_t tail[Regs];
  logic list_append;

  assign list_append = append_valid && !append_overflow;

  always_ff @(posedge clk) begin
    if (append_valid) begin
      waiter[slot_index_t'(append_req.slot)] <= '{
          mode: append_req.mode,
          kind: append_req.kind,
          wide: append_req.wide,
          half: append_req.half,
          motion: append_req.motion,
          tri_mask: append_req.tri_mask
      };
    end
    if (list_append) begin
      tail[reg_index_t'(append_index)] <= append_req.slot;
      if (append_alloc) head[reg_index_t'(append_index)] <= append_req.slot;
      else next_slot[slot_index_t'(tail[reg_index_t'(append_index)])] <= append_req.slot;
    end
  end

  // WALK AND PENDING WALK
  // The next complete register's row is read into the other line buffer
  // while the walk delivers, so a walk can follow the last delivery of the
  // one before it directly. That read starts once the walk's own row has been
  // read, and it lands no earlier than the cycle in which the first delivery
  // of the walk before leaves S3, or its last one if that walk was a record's.

  logic walk_valid;
  logic [MSHR_W-1:0] walk_index;
  slot_t walk_slot;  // next waiter to deliver
  line_t walk_line;
  logic walk_error;
  logic walk_record;
  logic walk_first;
  logic walk_buffer;
  logic pending_valid;
  logic [MSHR_W-1:0] pending_index;
  line_t pending_line;
  logic pending_error;
  logic pending_record;
  logic [BEATS_PER_LINE-1:0] issued;  // row read of the pending walk, else of the walk
  logic [BEATS_PER_LINE-1:0] landing;
  logic landing_buffer;
  logic read_buffer;
  logic [2:0] wait_count;
  logic append_here;
  logic walk_last;
  logic walk_end;
  slot_t walk_next;
  logic start_walk;
  logic start_pending;
  logic walk_load;

  assign start_walk = !walk_valid && !pending_valid && start_valid && !data_busy;
  assign start_pending = walk_valid && (!walk_first || issued == '1) && !pending_valid && start_valid
      && !data_busy;
  assign start_take = start_walk || start_pending;
  assign walk_end = deliver_take && walk_last;
  assign walk_load = pending_valid && (!walk_valid || walk_end);
  assign read_buffer = (start_take || pending_valid) ? !walk_buffer : walk_buffer;

  // An append landing this cycle extends the list behind the waiter being
  // selected, so it is forwarded rather than read back next cycle.
  assign append_here = list_append && !append_alloc && (append_index == walk_index);
  assign walk_last = (walk_slot == tail[reg_index_t'(walk_index)]) && !append_here;
  assign walk_next = (append_here && walk_slot == tail[reg_index_t'(walk_index)])
      ? append_req.slot : next_slot[slot_index_t'(walk_slot)];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_valid     <= 1'b0;
      walk_first     <= 1'b0;
      walk_buffer    <= 1'b0;
      pending_valid  <= 1'b0;
      issued         <= '0;
      landing        <= '0;
      landing_buffer <= 1'b0;
      wait_count     <= '0;
    end else begin
      landing        <= fill_issued;
      landing_buffer <= read_buffer;
      issued         <= start_take ? fill_issued : (issued | fill_issued);
      pending_valid  <= start_pending || (pending_valid && !walk_load);
      if (start_walk || walk_load) begin
        walk_valid  <= 1'b1;
        walk_first  <= 1'b1;
        walk_buffer <= !walk_buffer;
        wait_count  <= '0;
      end else if (deliver_take) begin
        walk_first <= 1'b0;
        wait_count <= '0;
        if (walk_last) walk_valid <= 1'b0;
      end else if (deliver_valid && advance && wait_count != 3'(StealWait)) begin
        wait_count <= wait_count + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (start_walk) begin
      walk_index  <= start_index;
      walk_slot   <= head[reg_index_t'(start_index)];
      walk_line   <= start_line;
      walk_error  <= start_error;
      walk_record <= start_record;
    end else if (walk_load) begin
      walk_index  <= pending_index;
      walk_slot   <= head[reg_index_t'(pending_index)];
      walk_line   <= pending_line;
      walk_error  <= pending_error;
      walk_record <= pending_record;
    end else if (deliver_take) begin
      walk_slot <= walk_next;
    end
    if (start_pending) begin
      pending_index  <= start_index;
      pending_line   <= start_line;
      pending_error  <= start_error;
      pending_record <= start_record;
    end
  end

  // LINE BUFFERS

  // The row read starts in the cycle the register is taken.
  assign fill_row = start_take ? start_index : (pending_valid ? pending_index : walk_index);
  assign fill_want = start_take ? '1 :
      ((pending_valid || (walk_valid && walk_first)) ? ~issued : '0);

  always_ff @(posedge clk) begin
    for (int c = 0; c < BEATS_PER_LINE; c++) begin
      if (landing[c]) replay_data[landing_buffer][c*BEAT_BITS+:BEAT_BITS] <= fill_data[c];
    end
  end

  // DELIVERY
  // The first delivery needs every column read, the last one landing now.

  waiter_t current;

  assign current = waiter[slot_index_t'(walk_slot)];
  assign deliver_valid = walk_valid && (!walk_first || walk_error || pending_valid || issued == '1);
  // A walk with an instance waiter is started first, but its deliveries steal
  // a pick only after four cycles like any other walk. Every record lookup
  // misses, and urgent record deliveries held S1 often enough to cost more
  // visits per cycle than the transition latency gained.
  assign deliver_urgent = deliver_valid && wait_count == 3'(StealWait);
  assign deliver = '{
          slot: walk_slot,
          mode: current.mode,
          kind: current.kind,
          wide: current.wide,
          line: walk_line,
          half: current.half,
          motion: current.motion,
          tri_mask: current.tri_mask
      };
  assign deliver_first = walk_first;
  assign deliver_error = walk_error;
  assign deliver_bypass = walk_record;
  assign deliver_buffer = walk_buffer;

  assign walk_mark_valid = deliver_take && walk_first;
  assign walk_mark_index = walk_index;
  assign release_valid = walk_end;
  assign release_index = walk_index;

  // OVERFLOW LIST

  slot_t overflow_slots[OverflowDepth];
  line_t overflow_lines[OverflowDepth];
  overflow_index_t overflow_head;
  overflow_index_t overflow_tail;
  logic [SlotW:0] overflow_count;
  logic overflow_push;
  waiter_t released;

  function automatic overflow_index_t overflow_step(overflow_index_t pointer);
    return (pointer == overflow_index_t'(OverflowDepth - 1)) ? '0 : pointer + 1'b1;
  endfunction

  assign overflow_push = append_valid && append_overflow;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      overflow_head  <= '0;
      overflow_tail  <= '0;
      overflow_count <= '0;
    end else begin
      if (overflow_push) overflow_tail <= overflow_step(overflow_tail);
      if (overflow_take) overflow_head <= overflow_step(overflow_head);
      overflow_count <= overflow_count + (SlotW + 1)'(overflow_push) - (SlotW + 1)'(overflow_take);
    end
  end

  always_ff @(posedge clk) begin
    if (overflow_push) begin
      overflow_slots[overflow_tail] <= append_req.slot;
      overflow_lines[overflow_tail] <= append_req.line;
    end
  end

  assign overflow_valid = overflow_count != '0;
  assign released = waiter[slot_index_t'(overflow_slots[overflow_head])];
  assign overflow_req = '{
          slot: overflow_slots[overflow_head],
          mode: released.mode,
          kind: released.kind,
          wide: released.wide,
          line: overflow_lines[overflow_head],
          half: released.half,
          motion: released.motion,
          tri_mask: released.tri_mask
      };

  assign busy = walk_valid || pending_valid || overflow_valid;

`ifndef SYNTHESIS
  // ASSERTIONS
  // The checks sample rst_n in their disable condition, which is harmless.
  /* verilator lint_off SYNCASYNCNET */

  overflow_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
    overflow_count <= (SlotW + 1)'(OverflowDepth)
        && !(overflow_push && !overflow_take && overflow_count == (SlotW + 1)'(OverflowDepth)));
  overflow_take_valid :
  assert property (@(posedge clk) disable iff (!rst_n) overflow_take |-> overflow_valid);
  deliver_take_valid :
  assert property (@(posedge clk) disable iff (!rst_n) deliver_take |-> deliver_valid);
  append_after_first :
  assert property (@(posedge clk) disable iff (!rst_n)
    walk_valid && !walk_first |-> !(list_append && append_index == walk_index));
  slots_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    append_valid |-> int'(append_req.slot) < Slots);
  fill_row_idle :
  assert property (@(posedge clk) disable iff (!rst_n) fill_want != '0 |-> int'(fill_row) < Regs);

  // Waiters
  // A slot is parked on a register from its append to its delivery, and each
  // register counts its parked slots. The checks below are single
  // expressions, so the proofs read them as they are.
  logic [Slots-1:0] parked;
  logic [MSHR_W-1:0] parked_on[Slots];
  logic [SlotW:0] parked_count[Regs];
  slot_index_t append_slot;
  slot_index_t deliver_slot;

  assign append_slot  = slot_index_t'(append_req.slot);
  assign deliver_slot = slot_index_t'(walk_slot);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      parked <= '0;
      for (int m = 0; m < Regs; m++) parked_count[m] <= '0;
    end else begin
      if (deliver_take) parked[deliver_slot] <= 1'b0;
      if (list_append) parked[append_slot] <= 1'b1;
      if (list_append && !(deliver_take && append_index == walk_index))
        parked_count[reg_index_t'(append_index)] <= parked_count[reg_index_t'(append_index)] + 1'b1;
      if (deliver_take && !(list_append && append_index == walk_index))
        parked_count[reg_index_t'(walk_index)] <= parked_count[reg_index_t'(walk_index)] - 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (list_append) parked_on[append_slot] <= append_index;
  end

  waiter_appended_once :
  assert property (@(posedge clk) disable iff (!rst_n) !list_append || !parked[append_slot]);
  waiter_delivered_once :
  assert property (@(posedge clk) disable iff (!rst_n)
    !deliver_take || (parked[deliver_slot] && parked_on[deliver_slot] == walk_index));
  waiter_joins_empty_register :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(list_append && append_alloc) || parked_count[reg_index_t'(append_index)] == '0);
  waiters_delivered_before_release :
  assert property (@(posedge clk) disable iff (!rst_n)
    !release_valid || (parked_count[reg_index_t'(release_index)] == (SlotW + 1)'(1)
        && !(list_append && append_index == release_index)));

  // COVER POINTS

  c_record_second_delivery :
  cover property (@(posedge clk) disable iff (!rst_n)
    deliver_take && deliver_bypass && !deliver_first);
  c_record_append_at_last :
  cover property (@(posedge clk) disable iff (!rst_n) deliver_take && walk_record && append_here);
`endif

endmodule
