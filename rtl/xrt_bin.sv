// Bin buffer of ray coherence binning: rays wait in per-cell lists and leave a bin at a time.
module xrt_bin
  import xrt_pkg::*;
  import xrt_fp_pkg::*;
#(
    parameter xrt_cfg_t CFG = XRT_CFG_DEFAULT,
    parameter int BINS = BIN_COUNT,
    parameter type entry_t = xrt_pkg::ray_req_t
) (
    input  logic      clk,
    input  logic      rst_n,
    input  bin_regs_t regs,
    input  logic      in_valid,
    input  entry_t    in_entry,
    input  logic      slot_ready,
    output logic      claim,
    output logic      out_valid,
    output entry_t    out_entry,
    output logic      perf_written,
    output logic      perf_turn
);

  localparam int DEPTH = int'(CFG.bin_depth);
  localparam int EPOCH_RAYS = int'(CFG.epoch_rays);
  localparam int INDEX_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int COUNT_W = $clog2(DEPTH + 1);
  localparam int BIN_W = $clog2(BINS);
  localparam int EPOCH_W = (EPOCH_RAYS > 1) ? $clog2(EPOCH_RAYS) : 1;
  localparam int SHIFT_W = 10;  // key shift, -230..278

  typedef logic [BIN_W-1:0] bin_t;
  typedef logic [INDEX_W-1:0] index_t;
  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [BIN_SKIP_W-1:0] skip_t;
  typedef logic [EPOCH_W-1:0] epoch_t;

  // KEY
  // Low two bits of floor(o x 2^-CELL_EXP). The significand, scaled by 4, is
  // shifted right by 2 - s, where s is the weight of its lowest bit against
  // the cell size. The bits shifted out turn floor into ceiling for a
  // negative origin. A shift of 26 or more keeps no significand bit, so
  // shifts up to 31 need no clamp.
  function automatic logic [1:0] cell_bits(fp32_t value, logic signed [CELL_EXP_W-1:0] cell_exp);
    logic [FP32_EXP_W-1:0] exponent;
    logic [31:0] scaled;
    logic [31:0] below;
    logic signed [SHIFT_W-1:0] shift;
    logic [4:0] position;
    logic [1:0] whole;
    logic fraction;
    exponent = value[30:23];
    scaled = {6'b0, exponent != '0, value[22:0], 2'b00};
    shift = SHIFT_W'(FP32_BIAS + FRAC_W + 2) + SHIFT_W'(cell_exp) -
        SHIFT_W'({exponent[7:1], exponent[0] || (exponent == '0)});
    position = shift[4:0];
    below = (32'(1) << position) - 32'(1);
    if (shift < 0) begin
      whole = '0;
      fraction = 1'b0;
    end else if (shift >= 32) begin
      whole = '0;
      fraction = scaled != '0;
    end else begin
      whole = 2'(scaled >> position);
      fraction = (scaled & below) != '0;
    end
    return value[31] ? 2'(-(whole + 2'(fraction))) : whole;
  endfunction

  function automatic logic [BIN_KEY_W-1:0] bin_key(fp32_t [2:0] origin, logic [2:0] dir_sign,
                                                   logic [1:0] mode,
                                                   logic signed [CELL_EXP_W-1:0] cell_exp);
    logic [2:0][1:0] cells;
    logic [BIN_KEY_W-1:0] key;
    for (int a = 0; a < 3; a++) begin
      cells[a] = cell_bits(origin[a], cell_exp);
    end
    case (mode)
      BIN_CELL: key = {cells[2], cells[1], cells[0]};
      BIN_CELL_OCTANT: key = {dir_sign, cells[2][0], cells[1][0], cells[0][0]};
      default: key = '0;
    endcase
    return key;
  endfunction

  // INPUT STAGE
  logic stage_valid;
  entry_t stage_entry;
  bin_t stage_key;
  logic [2:0] in_dir_sign;
  // With fewer bins than keys the key is taken mod BINS, its low bits.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [BIN_KEY_W-1:0] in_key;
  /* verilator lint_on UNUSEDSIGNAL */

  assign in_dir_sign = {in_entry.dir[2][31], in_entry.dir[1][31], in_entry.dir[0][31]};
  assign in_key = bin_key(in_entry.origin, in_dir_sign, regs.mode, regs.cell_exp);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid <= 1'b0;
    end else begin
      stage_valid <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      stage_entry <= in_entry;
      stage_key   <= in_key[BIN_W-1:0];
    end
  end

  // BIN STATE
  logic [BINS-1:0] filled;  // the bin holds a ray
  count_t [BINS-1:0] count;
  index_t [BINS-1:0] head;
  index_t [BINS-1:0] tail;
  skip_t [BINS-1:0] skip;
  index_t [DEPTH-1:0] next;
  count_t held;  // rays in the buffer
  bin_t current;  // bin of the last turn started

  // TURN STATE
  logic turn_active;
  bin_t turn_bin;
  index_t turn_head;
  epoch_t epoch;  // releases since reset, mod EPOCH_RAYS
  logic claimed;  // a release was claimed in the last cycle
  logic choice_valid;
  bin_t choice_bin;
  index_t choice_head;  // head of the chosen bin, which holds until its turn starts
  logic choice_override;

  // RELEASE
  // Everything up to the final gating by slot_ready comes from registers.
  logic start_ready;
  logic bypass_ready;
  logic start;
  logic release_now;  // a release from the buffer
  logic bypass;
  bin_t release_bin;
  index_t release_index;
  logic release_single;  // the released ray is the last of its bin
  logic release_appended;  // the input stage appends to the released bin
  logic release_empties;
  logic epoch_last;
  logic turn_goes_on;
  index_t head_next;

  // WRITE
  logic write;
  index_t write_index;

  assign start_ready = !turn_active && !claimed && choice_valid;
  assign bypass_ready = stage_valid && (held == '0) && !turn_active && !claimed;
  assign start = start_ready && slot_ready;
  assign bypass = bypass_ready && slot_ready;
  assign release_now = (turn_active || start_ready) && slot_ready;
  assign claim = release_now || bypass;

  logic [BINS-1:0] single;

  always_comb begin
    for (int b = 0; b < BINS; b++) begin
      single[b] = count[b] == count_t'(1);
    end
  end

  assign release_bin = turn_active ? turn_bin : choice_bin;
  assign release_index = turn_active ? turn_head : choice_head;
  assign release_single = turn_active ? single[turn_bin] : single[choice_bin];
  assign release_appended = write && (stage_key == release_bin);
  assign release_empties = release_single && !release_appended;
  assign epoch_last = epoch == epoch_t'(EPOCH_RAYS - 1);
  assign turn_goes_on = !epoch_last && !release_empties;

  // A last ray whose successor arrives in the same cycle hands over to the
  // new entry, because its next pointer is written only at this edge.
  assign head_next = release_single ? write_index : next[release_index];

  assign write = stage_valid && !bypass;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      turn_active <= 1'b0;
      turn_bin <= '0;
      turn_head <= '0;
      epoch <= '0;
      claimed <= 1'b0;
      current <= bin_t'(BINS - 1);
    end else begin
      claimed <= claim;
      if (claim) begin
        epoch <= epoch_last ? '0 : epoch + 1'b1;
      end
      if (release_now) begin
        turn_active <= turn_goes_on;
        turn_bin <= release_bin;
        turn_head <= head_next;
      end
      if (start) begin
        current <= choice_bin;
      end
    end
  end

  // FREE ENTRIES
  logic [DEPTH-1:0] free;

  xrt_alloc #(
      .ENTRIES(DEPTH),
      .INDEX_W(INDEX_W)
  ) u_alloc (
      .clk       (clk),
      .rst_n     (rst_n),
      .take      (write),
      .take_index(write_index),
      .give      (release_now),
      .give_index(release_index),
      .free      (free)
  );

  // LISTS
  // A ray is appended at the tail of its bin and leaves from the head. The
  // tail of an empty bin is stale and its next pointer is left alone.
  logic   [BINS-1:0] appended;
  logic   [BINS-1:0] released;
  count_t [BINS-1:0] count_up;
  count_t [BINS-1:0] count_down;

  always_comb begin
    for (int b = 0; b < BINS; b++) begin
      appended[b]   = write && (stage_key == bin_t'(b));
      released[b]   = release_now && (release_bin == bin_t'(b));
      count_up[b]   = count[b] + 1'b1;
      count_down[b] = count[b] - 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      filled <= '0;
      count  <= '0;
      head   <= '0;
      tail   <= '0;
      skip   <= '0;
      next   <= '0;
      held   <= '0;
    end else begin
      held <= held + count_t'(write) - count_t'(release_now);
      if (write && filled[stage_key]) begin
        next[tail[stage_key]] <= write_index;
      end
      for (int b = 0; b < BINS; b++) begin
        if (released[b] != appended[b]) begin
          count[b] <= released[b] ? count_down[b] : count_up[b];
        end
        if (released[b]) begin
          filled[b] <= !release_empties;
          head[b]   <= head_next;
        end else if (appended[b] && !filled[b]) begin
          filled[b] <= 1'b1;
          head[b]   <= write_index;
        end
        if (appended[b]) begin
          tail[b] <= write_index;
        end

        // The chosen bin restarts its count, and every other bin that holds
        // a ray counts one more turn passed over.
        if (start) begin
          if (choice_bin == bin_t'(b)) begin
            skip[b] <= '0;
          end else if (filled[b] && skip[b] != '1) begin
            skip[b] <= skip[b] + 1'b1;
          end
        end
      end
    end
  end

  // CHOICE
  // A turn starts only after a cycle without release, and the head of a
  // bin that holds a ray changes only by a release, so the head chosen with
  // the bin is still its head when the turn starts.
  logic   choice_valid_next;
  bin_t   choice_bin_next;
  index_t choice_head_next;
  logic   choice_override_next;

  xrt_bin_choice #(
      .BINS   (BINS),
      .COUNT_W(COUNT_W),
      .INDEX_W(INDEX_W)
  ) u_choice (
      .filled     (filled),
      .count      (count),
      .head       (head),
      .skip       (skip),
      .current    (current),
      .skip_limit (regs.skip),
      .valid      (choice_valid_next),
      .bin        (choice_bin_next),
      .bin_head   (choice_head_next),
      .by_override(choice_override_next)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      choice_valid <= 1'b0;
      choice_bin <= '0;
      choice_head <= '0;
      choice_override <= 1'b0;
    end else begin
      choice_valid <= choice_valid_next;
      choice_bin <= choice_bin_next;
      choice_head <= choice_head_next;
      choice_override <= choice_override_next;
    end
  end

  // STORAGE
  entry_t read_entry;

  xrt_ram_1r1w #(
      .WORDS(DEPTH),
      .BITS ($bits(entry_t))
  ) u_ram (
      .clk  (clk),
      .ren  (release_now),
      .raddr(release_index),
      .rdata(read_entry),
      .wen  (write),
      .waddr(write_index),
      .wdata(stage_entry)
  );

  // OUTPUT
  logic read_pending;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_pending <= 1'b0;
      out_valid <= 1'b0;
      perf_written <= 1'b0;
      perf_turn <= 1'b0;
    end else begin
      read_pending <= release_now;
      out_valid <= bypass || read_pending;
      perf_written <= write;
      perf_turn <= start;
    end
  end

  always_ff @(posedge clk) begin
    if (bypass) begin
      out_entry <= stage_entry;
    end else if (read_pending) begin
      out_entry <= read_entry;
    end
  end

`ifndef SYNTHESIS
  // ASSERTIONS
  // Every property is one expression over this cycle and the shadow state
  // below, the form that the proof flow reads. The disable condition reads
  // rst_n as data, which is harmless in checks.
  /* verilator lint_off SYNCASYNCNET */
  initial begin
    assert (DEPTH >= 2 && EPOCH_RAYS >= 1)
    else $error("bin buffer configuration out of range");
  end

  logic [DEPTH-1:0] listed_q;  // entry holds a ray
  bin_t [DEPTH-1:0] owner_q;
  logic release_q;
  logic release_q2;
  logic bypass_q;
  logic idle_q;
  logic [1:0] mode_q;
  logic [DEPTH-1:0] write_bit;
  logic [DEPTH-1:0] release_bit;
  logic idle;
  logic choice_cycle;

  assign write_bit = write ? DEPTH'(1) << write_index : '0;
  assign release_bit = release_now ? DEPTH'(1) << release_index : '0;
  assign choice_cycle = !turn_active && (claimed || !choice_valid);
  assign idle = slot_ready && (held != '0) && !claim;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      listed_q <= '0;
      owner_q <= '0;
      release_q <= 1'b0;
      release_q2 <= 1'b0;
      bypass_q <= 1'b0;
      idle_q <= 1'b0;
      mode_q <= BIN_MODE_RESET;
    end else begin
      listed_q <= (listed_q & ~release_bit) | write_bit;
      for (int e = 0; e < DEPTH; e++) begin
        if (write_bit[e]) begin
          owner_q[e] <= stage_key;
        end
      end
      release_q <= release_now;
      release_q2 <= release_q;
      bypass_q <= bypass;
      idle_q <= idle;
      mode_q <= regs.mode;
    end
  end

  // Totals over entries and bins
  count_t free_total;
  count_t listed_total;
  count_t count_total;
  count_t [BINS-1:0] owned;

  always_comb begin
    free_total = '0;
    listed_total = '0;
    owned = '0;
    for (int e = 0; e < DEPTH; e++) begin
      free_total += count_t'(free[e]);
      listed_total += count_t'(listed_q[e]);
      if (listed_q[e]) begin
        owned[owner_q[e]] += 1'b1;
      end
    end
    count_total = '0;
    for (int b = 0; b < BINS; b++) begin
      count_total += count[b];
    end
  end

  // List walk: from each head, count[b] entries along the next pointers, each
  // owned by the bin and seen once, the last one the tail.
  logic [ BINS-1:0] walk_ok;
  logic [DEPTH-1:0] walked;

  always_comb begin
    walked = '0;
    for (int b = 0; b < BINS; b++) begin
      index_t entry;
      walk_ok[b] = 1'b1;
      entry = head[b];
      for (int step = 0; step < DEPTH && count_t'(step) < count[b]; step++) begin
        walk_ok[b] &= listed_q[entry] && (owner_q[entry] == bin_t'(b)) && !walked[entry];
        walked[entry] = 1'b1;
        if (count_t'(step + 1) == count[b]) begin
          walk_ok[b] &= entry == tail[b];
        end
        entry = next[entry];
      end
    end
  end

  // Choice by the rule: the overdue bin nearest after the current one in
  // the search order, else the first bin of the largest count. A turn can
  // start only on a choice made outside a turn, so only those are checked.
  logic ref_valid;
  bin_t ref_bin;
  logic ref_checked_q;
  logic ref_valid_q;
  bin_t ref_bin_q;

  always_comb begin
    bin_t   nearest;
    bin_t   distance;
    logic   found;
    count_t best;
    found    = 1'b0;
    nearest  = '1;
    distance = '0;
    ref_bin  = '0;
    best     = '0;
    if (!turn_active) begin
      for (int b = 0; b < BINS; b++) begin
        distance = bin_t'(b - 32'(current) - 1);
        if (count[b] != '0 && skip[b] >= regs.skip && (!found || distance < nearest)) begin
          found   = 1'b1;
          nearest = distance;
          ref_bin = bin_t'(b);
        end
      end
      for (int b = 0; b < BINS; b++) begin
        if (!found && count[b] > best) begin
          best = count[b];
          ref_bin = bin_t'(b);
        end
      end
    end
    ref_valid = count_total != '0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_checked_q <= 1'b0;
      ref_valid_q   <= 1'b0;
      ref_bin_q     <= '0;
    end else begin
      ref_checked_q <= !turn_active;
      ref_valid_q   <= ref_valid;
      ref_bin_q     <= ref_bin;
    end
  end

  // entries and lists
  assert property (@(posedge clk) disable iff (!rst_n) count_total + free_total == count_t'(DEPTH))
  else $error("%0d rays in bins and %0d free entries", count_total, free_total);

  assert property (@(posedge clk) disable iff (!rst_n) listed_q == ~free)
  else $error("an entry is both free and in a list, or neither");

  assert property (@(posedge clk) disable iff (!rst_n) held == count_total && held == listed_total)
  else $error("buffer holds %0d rays, bins count %0d", held, count_total);

  assert property (@(posedge clk) disable iff (!rst_n) walked == listed_q)
  else $error("an entry in use is in no list");

  // Checks of each bin, gathered into one vector each to keep the
  // simulation fast at full size. The allocator checks its own free groups.
  logic [BINS-1:0] count_ok;
  logic [BINS-1:0] single_ok;
  logic [BINS-1:0] list_ok;

  always_comb begin
    for (int b = 0; b < BINS; b++) begin
      count_ok[b]  = filled[b] == (count[b] != '0);
      single_ok[b] = count[b] != count_t'(1) || head[b] == tail[b];
      list_ok[b]   = owned[b] == count[b] && walk_ok[b];
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) count_ok == '1)
  else $error("bins %h: count and head valid disagree", ~count_ok);

  assert property (@(posedge clk) disable iff (!rst_n) single_ok == '1)
  else $error("bins %h hold one ray, head and tail differ", ~single_ok);

  assert property (@(posedge clk) disable iff (!rst_n) list_ok == '1)
  else $error("bins %h: count, entries owned and list walk disagree", ~list_ok);

  // writes and releases
  assert property (@(posedge clk) disable iff (!rst_n) !in_valid || free_total > count_t'(stage_valid))
  else $error("ray offered with no free entry");

  assert property (@(posedge clk) disable iff (!rst_n) !write || free[write_index])
  else $error("write to entry %0d, which is in use", write_index);

  assert property (@(posedge clk) disable iff (!rst_n)
      !release_now || (!free[release_index] && listed_q[release_index] &&
                       owner_q[release_index] == release_bin))
  else $error("release of entry %0d, which holds no ray of bin %0d", release_index, release_bin);

  assert property (@(posedge clk) disable iff (!rst_n) !release_now || filled[release_bin])
  else $error("release from the empty bin %0d", release_bin);

  assert property (@(posedge clk) disable iff (!rst_n) !start || count[choice_bin] != '0)
  else $error("turn started on the empty bin %0d", choice_bin);

  assert property (@(posedge clk) disable iff (!rst_n) !release_now || release_index == head[release_bin])
  else
    $error(
        "release of entry %0d, the head of bin %0d is %0d",
        release_index,
        release_bin,
        head[release_bin]
    );

  assert property (@(posedge clk) disable iff (!rst_n) !turn_active || filled[turn_bin])
  else $error("turn goes on in the empty bin %0d", turn_bin);

  assert property (@(posedge clk) disable iff (!rst_n) !turn_active || epoch != '0)
  else $error("turn goes on past the epoch boundary");

  assert property (@(posedge clk) disable iff (!rst_n) !(start_ready && bypass_ready))
  else $error("turn start and bypass offered together");

  // claims and output timing
  assert property (@(posedge clk) disable iff (!rst_n) !claim || slot_ready)
  else $error("claim without a free slot");

  assert property (@(posedge clk) disable iff (!rst_n) !turn_active || !slot_ready || claim)
  else $error("free slot left idle during a turn");

  assert property (@(posedge clk) disable iff (!rst_n) !idle || choice_cycle)
  else $error("free slot left idle while the buffer holds a ray");

  assert property (@(posedge clk) disable iff (!rst_n) !(idle && idle_q))
  else $error("free slot left idle for two cycles while the buffer holds a ray");

  assert property (@(posedge clk) disable iff (!rst_n) out_valid == (release_q2 || bypass_q))
  else $error("out_valid does not follow its claim");

  assert property (@(posedge clk) disable iff (!rst_n) !(release_q2 && bypass_q))
  else $error("two releases reach the output together");

  // choice
  assert property (@(posedge clk) disable iff (!rst_n)
      !ref_checked_q || (choice_valid == ref_valid_q && (!choice_valid || choice_bin == ref_bin_q)))
  else $error("choice %0d, the rule gives %0d", choice_bin, ref_bin_q);

  // COVER POINTS

  c_bin_epoch_end :
  cover property (@(posedge clk) disable iff (!rst_n) release_now && epoch_last && !release_empties);

  c_bin_empty_end :
  cover property (@(posedge clk) disable iff (!rst_n) release_now && release_empties && !epoch_last);

  c_bin_skip_override :
  cover property (@(posedge clk) disable iff (!rst_n) start && choice_override);

  c_bin_full :
  cover property (@(posedge clk) disable iff (!rst_n) free_total == '0);

  c_bin_bypass :
  cover property (@(posedge clk) disable iff (!rst_n) bypass);

  c_bin_mode_mid_turn :
  cover property (@(posedge clk) disable iff (!rst_n) turn_active && regs.mode != mode_q);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
