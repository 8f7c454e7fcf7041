// Checks xrt_bin cycle by cycle against a model of the bin key, the bin lists and the turn choice.
module tb_bin;
  import xrt_pkg::*;

  // The proof size: the small configuration with four entries
  function automatic xrt_cfg_t tiny_config();
    xrt_cfg_t config_value;
    config_value = XRT_CFG_SMALL;
    config_value.bin_depth = 4;
    return config_value;
  endfunction

`ifdef BIN_TB_TINY
  localparam xrt_cfg_t CFG = tiny_config();
`elsif BIN_TB_SMALL
  localparam xrt_cfg_t CFG = XRT_CFG_SMALL;
`else
  localparam xrt_cfg_t CFG = XRT_CFG_DEFAULT;
`endif
`ifdef BIN_TB_BINS
  localparam int BINS = `BIN_TB_BINS;
`else
  localparam int BINS = BIN_COUNT;
`endif
  localparam int DEPTH = int'(CFG.bin_depth);
  localparam int EPOCH = int'(CFG.epoch_rays);
  localparam int SKIP_TOP = 2 ** BIN_SKIP_W - 1;
  localparam int TRACE_DEPTH = 24;
  localparam int DRAIN_LIMIT = 20 * DEPTH + 2000;
  localparam int RANDOM_PHASES = DEPTH > 64 ? 12 : 40;
  localparam int RANDOM_CYCLES = DEPTH > 64 ? 6000 : 2500;

  // DUT

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  bin_regs_t regs;
  logic in_valid = 1'b0;
  ray_req_t in_entry;
  logic slot_ready = 1'b0;
  logic claim;
  logic out_valid;
  ray_req_t out_entry;
  logic perf_written;
  logic perf_turn;

  always #5 clk = !clk;

  xrt_bin #(
      .CFG    (CFG),
      .BINS   (BINS),
      .entry_t(ray_req_t)
  ) dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .regs        (regs),
      .in_valid    (in_valid),
      .in_entry    (in_entry),
      .slot_ready  (slot_ready),
      .claim       (claim),
      .out_valid   (out_valid),
      .out_entry   (out_entry),
      .perf_written(perf_written),
      .perf_turn   (perf_turn)
  );

  // BOOKKEEPING

  string phase_name;
  bit abort;  // the phase met its first mismatch and stops
  bit reported;
  bit keep_going;  // +keep_going: report every mismatch and run on
  int failures;
  int trace_after;  // cycles shown after a mismatch, from +trace_after=N
  int phase_failures;
  longint cycle;
  longint checks;
  string trace[$];
  string failed_phases[$];

  function automatic void fail(string what);
    failures++;
    phase_failures++;
    $display("ERROR %s, cycle %0d: %s", phase_name, cycle, what);
    if (!reported) begin
      $display("  last cycles (inputs | dut claim out tag written turn | model):");
      foreach (trace[i]) $display("  %s", trace[i]);
      failed_phases.push_back(phase_name);
    end
    reported = 1'b1;
    abort = !keep_going;
  endfunction

  function automatic void check(bit ok, string what);
    checks++;
    if (!ok && !abort) fail(what);
  endfunction

  // EVENTS
  // Counted on the model. Each directed phase requires the events it is
  // written for, so a phase that no longer reaches its case fails.

  typedef enum int {
    EV_BYPASS,
    EV_BYPASS_AFTER_CLAIM,  // empty buffer and a free slot, refused after a claim
    EV_WRITE_NO_SLOT,  // empty buffer, no slot
    EV_FIRST_AFTER_RESET,
    EV_END_EMPTY,
    EV_END_EPOCH,
    EV_END_EPOCH_BYPASS,  // epoch end with a bypassed ray in the epoch
    EV_APPEND_KEEPS_TURN,
    EV_MULTI_RELEASE,  // a turn with more than one release
    EV_TIE,
    EV_OVERRIDE,  // override choice other than the fullest bin
    EV_OVERRIDE_WRAP,  // override choice at or below the current bin
    EV_ROUND_ROBIN,  // override choice with BIN_SKIP 0
    EV_SKIP_SATURATED,  // override choice at a counter of 15 with BIN_SKIP 15
    EV_CONSECUTIVE_SINGLE,  // releases in consecutive cycles with one ray in the bin
    EV_FULL,
    EV_REGS_IN_TURN,
    EV_RESET_TRAFFIC,
    EV_PASSED_PAST_SKIP,  // a bin passed over more than BIN_SKIP times
    EV_COUNT
  } event_e;

  longint events[EV_COUNT];
  longint phase_start_events[EV_COUNT];

  function automatic void note(event_e e);
    events[e]++;
  endfunction

  function automatic void require(event_e e);
    if (!abort && events[e] == phase_start_events[e]) begin
      fail($sformatf("phase did not reach event %s", e.name()));
    end
  endfunction

  // KEY REFERENCE
  // Low two bits of floor(o x 2^-cell_exp), exact for every finite o

  function automatic logic [1:0] cell_low(logic [31:0] f, int cell_exp);
    int exponent;
    longint sig;
    longint whole;
    int shift;
    bit fraction;

    exponent = int'(f[30:23]);
    sig = longint'({exponent != 0, f[22:0]});
    shift = (exponent > 1 ? exponent : 1) - 150 - cell_exp;
    fraction = 1'b0;
    if (shift >= 2) begin
      whole = 0;
    end else if (shift >= 0) begin
      whole = (sig << shift) & 3;
    end else if (-shift >= 24) begin
      whole = 0;
      fraction = sig != 0;
    end else begin
      whole = sig >> -shift;
      fraction = (sig & ((64'd1 << -shift) - 1)) != 0;
    end
    if (f[31]) whole = -(whole + longint'(fraction));
    return whole[1:0];
  endfunction

  function automatic int full_key(ray_req_t ray, bin_regs_t bin_regs);
    logic [1:0] cx, cy, cz;
    int exponent;
    exponent = int'(bin_regs.cell_exp);
    cx = cell_low(ray.origin[0], exponent);
    cy = cell_low(ray.origin[1], exponent);
    cz = cell_low(ray.origin[2], exponent);
    case (bin_regs.mode)
      2'd1: return int'({cz, cy, cx});
      2'd2: return int'({ray.dir[2][31], ray.dir[1][31], ray.dir[0][31], cz[0], cy[0], cx[0]});
      default: return 0;
    endcase
  endfunction

  function automatic int bin_of(ray_req_t ray, bin_regs_t bin_regs);
    return full_key(ray, bin_regs) % BINS;
  endfunction

  // k x 2^e in FP32, when it is exact
  function automatic bit fp_exact(bit negative, longint k, int e, output logic [31:0] f);
    int top;
    int biased;
    longint fraction;
    f = {negative, 31'd0};
    if (k == 0) return 1'b1;
    top = 0;
    while ((k >> (top + 1)) != 0) top++;
    if (top > 23) return 1'b0;
    biased = e + top + 127;
    if (biased >= 255) return 1'b0;
    if (biased >= 1) begin
      fraction = (k << (23 - top)) & 64'h7F_FFFF;
      f = {negative, biased[7:0], fraction[22:0]};
      return 1'b1;
    end
    if (e + 149 < 0) return 1'b0;
    fraction = k << (e + 149);
    f = {negative, 8'd0, fraction[22:0]};
    return 1'b1;
  endfunction

  // Hand-computed cells: value, cell exponent, low two bits of the cell
  typedef struct {
    logic [31:0] value;
    int cell_exp;
    logic [1:0] low_bits;
  } key_case_t;

  key_case_t key_cases[] = '{
      '{32'h0000_0000, 0, 2'b00},  // +0
      '{32'h8000_0000, 0, 2'b00},  // -0
      '{32'h8000_0000, -128, 2'b00},
      '{32'h3F80_0000, 0, 2'b01},  // 1.0
      '{32'hBF80_0000, 0, 2'b11},  // -1.0
      '{32'hBF00_0000, 0, 2'b11},  // -0.5
      '{32'h4020_0000, 0, 2'b10},  // 2.5
      '{32'hC020_0000, 0, 2'b01},  // -2.5 gives -3
      '{32'h4040_0000, 0, 2'b11},  // 3.0
      '{32'h4080_0000, 0, 2'b00},  // 4.0
      '{32'hC080_0000, 0, 2'b00},  // -4.0
      '{32'h40A0_0000, 0, 2'b01},  // 5.0
      '{32'h0000_0001, 0, 2'b00},  // smallest subnormal
      '{32'h8000_0001, 0, 2'b11},
      '{32'h0000_0001, -128, 2'b00},  // 2^-21
      '{32'h8000_0001, -128, 2'b11},
      '{32'h0040_0000, -128, 2'b10},  // 2^-127 x 2^128 = 2
      '{32'h0020_0000, -128, 2'b01},  // 2^-128 x 2^128 = 1
      '{32'h0030_0000, -128, 2'b01},  // 1.5
      '{32'h8030_0000, -128, 2'b10},  // -1.5 gives -2
      '{32'h0070_0000, -128, 2'b11},  // 3.5
      '{32'h0080_0000, -128, 2'b00},  // 2^-126 x 2^128 = 4
      '{32'h3F80_0000, -128, 2'b00},  // 2^128
      '{32'h7F7F_FFFF, 127, 2'b01},  // largest finite, 1.99..
      '{32'hFF7F_FFFF, 127, 2'b10},  // gives -2
      '{32'h7F00_0000, 127, 2'b01},  // 2^127
      '{32'hFF00_0000, 127, 2'b11},  // -2^127
      '{32'h7F7F_FFFF, 0, 2'b00},
      '{32'hFF7F_FFFF, 0, 2'b00},
      '{32'h7F7F_FFFF, 103, 2'b10},  // (2^24 - 1) x 2 = ...10
      '{32'h7F7F_FFFF, 104, 2'b11},  // 2^24 - 1
      '{32'hFF7F_FFFF, 104, 2'b01},  // -(2^24 - 1)
      '{32'hFF7F_FFFF, 105, 2'b00},  // -(2^23 - 0.5) gives -2^23
      '{32'h4040_0000, 1, 2'b01},  // 3.0 / 2
      '{32'hC040_0000, 1, 2'b10},  // -1.5 gives -2
      '{32'h3FC0_0000, -1, 2'b11},  // 1.5 x 2
      '{32'hBFC0_0000, -1, 2'b01},  // -3
      '{32'hBF00_0000, -1, 2'b11},  // -1
      '{32'h3F00_0000, 1, 2'b00},  // 0.25
      '{32'hBF00_0000, 1, 2'b11},  // -0.25 gives -1
      '{32'hC100_0000, 2, 2'b10},  // -8 / 4 = -2
      '{32'hC080_0000, 2, 2'b11},  // -1
      '{32'hC140_0000, 2, 2'b01},  // -3
      '{32'hC180_0000, 2, 2'b00},  // -4
      '{32'h4100_0000, 2, 2'b10},
      '{32'h4140_0000, 2, 2'b11},
      '{32'hC0FF_FFFF, 2, 2'b10},  // -7.99.. / 4 gives -2
      '{32'h40FF_FFFF, 2, 2'b01},  // 7.99.. / 4 gives 1
      '{32'h3F80_0000, 127, 2'b00},
      '{32'hBF80_0000, 127, 2'b11},
      '{32'h3F7F_FFFF, 0, 2'b00},
      '{32'hBF7F_FFFF, 0, 2'b11},
      '{32'h4B80_0001, 0, 2'b10}  // 2^24 + 2
  };

  // Whole keys with a BIN_CTRL value: origin x, y, z, direction signs, key
  typedef struct {
    logic [31:0] x, y, z;
    logic [2:0] signs;  // z, y, x
    logic [1:0] mode;
    int cell_exp;
    int key;
  } whole_key_t;

  whole_key_t whole_keys[] = '{
      '{32'h3F80_0000, 32'h4000_0000, 32'h4040_0000, 3'b000, 2'd1, 0, 6'b11_10_01},
      '{32'hBF80_0000, 32'hC000_0000, 32'hC040_0000, 3'b000, 2'd1, 0, 6'b01_10_11},
      '{32'h3F80_0000, 32'h4000_0000, 32'h4040_0000, 3'b101, 2'd2, 0, 6'b101_101},
      '{32'h8000_0000, 32'h0000_0000, 32'hBF80_0000, 3'b010, 2'd2, 0, 6'b010_100},
      '{32'h3F80_0000, 32'h4000_0000, 32'h4040_0000, 3'b111, 2'd0, 0, 0},
      '{32'h3F80_0000, 32'h4000_0000, 32'h4040_0000, 3'b111, 2'd3, 0, 0},
      '{32'h4080_0000, 32'h4100_0000, 32'h4140_0000, 3'b000, 2'd1, 2, 6'b11_10_01},
      '{32'h3FC0_0000, 32'hBFC0_0000, 32'h3E80_0000, 3'b000, 2'd1, -1, 6'b00_01_11},
      '{32'h3FC0_0000, 32'hBFC0_0000, 32'h3E80_0000, 3'b110, 2'd2, -1, 6'b110_011}
  };

  function automatic void check_key_reference();
    ray_req_t ray;
    bin_regs_t bin_regs;
    int bad;
    bad = 0;
    foreach (key_cases[i]) begin
      if (cell_low(key_cases[i].value, key_cases[i].cell_exp) !== key_cases[i].low_bits) begin
        $display("ERROR key reference: %h at CELL_EXP %0d gives %b, expected %b", key_cases[i].value,
                 key_cases[i].cell_exp, cell_low(key_cases[i].value, key_cases[i].cell_exp),
                 key_cases[i].low_bits);
        bad++;
      end
    end
    foreach (whole_keys[i]) begin
      ray = '0;
      ray.origin[0] = whole_keys[i].x;
      ray.origin[1] = whole_keys[i].y;
      ray.origin[2] = whole_keys[i].z;
      ray.dir[0] = {whole_keys[i].signs[0], 31'h3F80_0000};
      ray.dir[1] = {whole_keys[i].signs[1], 31'h0000_0000};
      ray.dir[2] = {whole_keys[i].signs[2], 31'h3F00_0000};
      bin_regs.mode = whole_keys[i].mode;
      bin_regs.cell_exp = 8'(whole_keys[i].cell_exp);
      bin_regs.skip = '0;
      if (full_key(ray, bin_regs) != whole_keys[i].key) begin
        $display("ERROR key reference: whole key %0d gives %b, expected %b", i,
                 6'(full_key(ray, bin_regs)), 6'(whole_keys[i].key));
        bad++;
      end
    end
    if (bad != 0) begin
      failures += bad;
      failed_phases.push_back("key reference");
    end
  endfunction

  // MODEL STATE

  ray_req_t bin_list[BINS][$];
  int held;
  bit stage_valid;
  ray_req_t stage_entry;
  int stage_bin;
  bit turn_active;
  int current_bin;
  int skip_count[BINS];
  longint released_total;
  int bypass_in_epoch;
  bit claim_before;
  bit choice_valid;
  int choice_bin;
  bit pipe_valid;
  ray_req_t pipe_entry;
  bit model_out_valid;
  ray_req_t model_out_entry;
  longint last_release_cycle;

  // Decisions of the cycle
  bit do_bypass;
  bit do_continue;
  bit do_start;
  bit do_claim;
  bit do_write;
  int release_bin;
  bit next_choice_valid;
  int next_choice_bin;
  bit next_choice_override;
  int fullest_bin;

  // Bound in turns
  int passed[BINS];  // turns of other bins since this bin's last turn or first ray
  int skip_high[BINS];  // largest BIN_SKIP over that time
  typedef struct {
    int position;
    int own_turns;
    int all_turns;
    int skip_high;
  } wait_t;
  wait_t waits[tag_t];
  int worst_passed;
  int worst_turns;
  bin_regs_t regs_before;

  // Properties of the registered choice, kept for the events
  bit next_choice_override_used;
  int choice_fullest;
  int choice_skip;
  bit choice_tie;
  int turn_releases;
  int since_reset;  // index of the cycle after reset ends
  int reset_cycles;
  bit event_after_claim;
  bit event_no_slot;

  // Event cycles of performance pulses not yet seen
  longint written_due[$];
  longint turn_due[$];

  // Caller state
  int claimed;  // offered and not yet claimed for release
  bit outstanding[tag_t];
  tag_t next_tag;

  function automatic void model_reset();
    foreach (bin_list[b]) bin_list[b].delete();
    held = 0;
    stage_valid = 1'b0;
    turn_active = 1'b0;
    current_bin = BINS - 1;
    foreach (skip_count[b]) skip_count[b] = 0;
    released_total = 0;
    bypass_in_epoch = 0;
    claim_before = 1'b0;
    choice_valid = 1'b0;
    choice_bin = 0;
    pipe_valid = 1'b0;
    model_out_valid = 1'b0;
    last_release_cycle = -10;
    foreach (passed[b]) begin
      passed[b] = 0;
      skip_high[b] = 0;
    end
    waits.delete();
    written_due.delete();
    turn_due.delete();
    claimed = 0;
    outstanding.delete();
  endfunction

  function automatic int max_int(int a, int b);
    return a > b ? a : b;
  endfunction

  // Choice from the registered state of this cycle
  function automatic void choose();
    int best;
    next_choice_valid = 1'b0;
    next_choice_override = 1'b0;
    next_choice_bin = 0;
    fullest_bin = -1;
    best = 0;
    for (int b = 0; b < BINS; b++) begin
      if (bin_list[b].size() > best) begin
        best = bin_list[b].size();
        fullest_bin = b;
      end
    end
    for (int offset = 1; offset <= BINS; offset++) begin
      int b;
      b = (current_bin + offset) % BINS;
      if (bin_list[b].size() != 0 && skip_count[b] >= int'(regs.skip)) begin
        next_choice_valid = 1'b1;
        next_choice_override = 1'b1;
        next_choice_bin = b;
        return;
      end
    end
    if (fullest_bin >= 0) begin
      next_choice_valid = 1'b1;
      next_choice_bin = fullest_bin;
    end
  endfunction

  function automatic string entry_text(bit valid, ray_req_t entry);
    return valid ? $sformatf("%4h", entry.tag) : "----";
  endfunction

  // CYCLE CHECK
  // Inputs are set after a rising edge and checked at the falling edge.

  bit dut_claim;

  function automatic void evaluate();
    string line;

    do_bypass = 1'b0;
    do_continue = 1'b0;
    do_start = 1'b0;
    do_write = 1'b0;
    if (rst_n) begin
      do_bypass = stage_valid && held == 0 && !turn_active && !claim_before && slot_ready;
      do_continue = turn_active && slot_ready;
      do_start = !turn_active && !claim_before && slot_ready && choice_valid;
      do_write = stage_valid && !do_bypass;
    end
    do_claim = do_bypass || do_continue || do_start;
    release_bin = do_continue ? current_bin : choice_bin;
    choose();

    event_after_claim = rst_n && stage_valid && held == 0 && !turn_active && claim_before &&
        slot_ready;
    event_no_slot = rst_n && stage_valid && held == 0 && !turn_active && !claim_before &&
        !slot_ready;

    // The rule itself: a start on a held ray, one output a cycle
    if (!abort) begin
      if (do_start && bin_list[choice_bin].size() == 0) fail("model: turn on an empty bin");
      if (do_bypass && (do_start || pipe_valid)) fail("model: bypass beside a buffered release");
      if (do_continue && bin_list[current_bin].size() == 0) fail("model: turn on an empty bin");
    end

    dut_claim = claim === 1'b1;
    line = $sformatf(
        "%6d rst %b in %b %s bin %2d slot %b regs %0d/%4d/%2d | %b %b %s %b %b | %b %b %s %b %b held %0d turn %b/%0d choice %b/%0d",
        cycle, rst_n, in_valid, entry_text(in_valid, in_entry),
        in_valid ? bin_of(in_entry, regs) : 0, slot_ready, regs.mode, int'(regs.cell_exp), regs.skip,
        claim, out_valid, entry_text(out_valid === 1'b1, out_entry), perf_written, perf_turn,
        do_claim, model_out_valid, entry_text(model_out_valid, model_out_entry), do_write,
        do_start, held, turn_active, current_bin, choice_valid, choice_bin);
    trace.push_back(line);
    if (trace.size() > TRACE_DEPTH) void'(trace.pop_front());
    if (reported && trace_after > 0) begin
      $display("  %s", line);
      trace_after--;
    end

    if (abort) return;
    if (!rst_n) begin
      if (reset_cycles > 1) begin
        check(claim === 1'b0, "claim in reset");
        check(out_valid === 1'b0, "out_valid in reset");
      end
      return;
    end
    check(claim === do_claim, $sformatf("claim %b, model %b", claim, do_claim));
    check(out_valid === model_out_valid, $sformatf("out_valid %b, model %b", out_valid,
                                                   model_out_valid));
    if (model_out_valid && out_valid === 1'b1) begin
      check(out_entry === model_out_entry, $sformatf("out_entry tag %h, model %h", out_entry.tag,
                                                     model_out_entry.tag));
    end
    perf_check(written_due, do_write, perf_written, "perf_written");
    perf_check(turn_due, do_start, perf_turn, "perf_turn");

    // Ledger of the caller, from the ports alone
    if (out_valid === 1'b1) begin
      if (!outstanding.exists(out_entry.tag)) begin
        fail($sformatf("tag %h released twice or never offered", out_entry.tag));
      end else begin
        outstanding.delete(out_entry.tag);
      end
    end
  endfunction

  // The interface does not fix the cycle of a performance pulse, so a pulse
  // may come in the cycle of its event or in the next one, once per event.
  function automatic void perf_check(ref longint due[$], input bit event_now, input logic pulse,
                                     input string name);
    if (event_now) due.push_back(cycle);
    if (pulse === 1'b1) begin
      checks++;
      if (due.size() == 0) fail($sformatf("%s with no event", name));
      else void'(due.pop_front());
    end else if (pulse !== 1'b0) begin
      fail($sformatf("%s is %b", name, pulse));
    end
    if (due.size() != 0 && due[0] < cycle - 1) begin
      fail($sformatf("%s missing for the event of cycle %0d", name, due[0]));
      void'(due.pop_front());
    end
  endfunction

  function automatic void bound_on_start(int bin);
    for (int b = 0; b < BINS; b++) begin
      for (int i = 0; i < bin_list[b].size(); i++) begin
        tag_t tag;
        tag = bin_list[b][i].tag;
        waits[tag].all_turns++;
        if (b == bin) waits[tag].own_turns++;
      end
      if (b == bin) begin
        passed[b] = 0;
        skip_high[b] = max_int(int'(regs.skip), int'(regs_before.skip));
      end else if (bin_list[b].size() != 0) begin
        passed[b]++;
        worst_passed = max_int(worst_passed, passed[b]);
        if (passed[b] > skip_high[b]) note(EV_PASSED_PAST_SKIP);
        if (passed[b] > skip_high[b] + BINS - 1) begin
          fail($sformatf("bin %0d passed over %0d times, bound %0d", b, passed[b],
                         skip_high[b] + BINS - 1));
        end
      end
    end
  endfunction

  function automatic void bound_on_release(ray_req_t ray);
    wait_t w;
    if (!waits.exists(ray.tag)) return;
    w = waits[ray.tag];
    worst_turns = max_int(worst_turns, w.all_turns);
    if (w.own_turns > w.position) begin
      fail($sformatf("tag %h, %0d-th in its bin, released after %0d turns of its bin", ray.tag,
                     w.position, w.own_turns));
    end
    if (w.all_turns > w.position * (w.skip_high + BINS)) begin
      fail($sformatf("tag %h, %0d-th in its bin, released after %0d turns, bound %0d", ray.tag,
                     w.position, w.all_turns, w.position * (w.skip_high + BINS)));
    end
    waits.delete(ray.tag);
  endfunction

  function automatic void advance();
    ray_req_t released;
    bit next_pipe_valid;
    ray_req_t next_pipe_entry;
    bit epoch_end;
    bit empty_end;

    if (!rst_n) begin
      model_reset();
      return;
    end

    // Caller: claims and offers
    if (in_valid) begin
      claimed++;
      outstanding[in_entry.tag] = 1'b1;
    end
    if (dut_claim) claimed--;

    for (int b = 0; b < BINS; b++) skip_high[b] = max_int(skip_high[b], int'(regs.skip));
    foreach (waits[tag]) waits[tag].skip_high = max_int(waits[tag].skip_high, int'(regs.skip));

    // Turn start
    if (do_start) begin
      if (next_choice_override_used) begin
        if (choice_bin != choice_fullest) note(EV_OVERRIDE);
        if (choice_bin <= current_bin) note(EV_OVERRIDE_WRAP);
        if (choice_skip == 0) note(EV_ROUND_ROBIN);
        if (choice_skip == SKIP_TOP && skip_count[choice_bin] == SKIP_TOP) note(EV_SKIP_SATURATED);
      end else if (choice_tie) begin
        note(EV_TIE);
      end
      bound_on_start(choice_bin);
      for (int b = 0; b < BINS; b++) begin
        if (b == choice_bin) skip_count[b] = 0;
        else if (bin_list[b].size() != 0 && skip_count[b] < SKIP_TOP) skip_count[b]++;
      end
      current_bin = choice_bin;
      turn_releases = 0;
    end

    // Release from the turn's bin
    next_pipe_valid = 1'b0;
    next_pipe_entry = '0;
    if (do_continue || do_start) begin
      if (bin_list[release_bin].size() == 1 && last_release_cycle == cycle - 1) begin
        note(EV_CONSECUTIVE_SINGLE);
      end
      released = bin_list[release_bin].pop_front();
      held--;
      released_total++;
      turn_releases++;
      if (turn_releases == 2) note(EV_MULTI_RELEASE);
      bound_on_release(released);
      next_pipe_valid = 1'b1;
      next_pipe_entry = released;
      epoch_end = released_total % EPOCH == 0;
      empty_end = bin_list[release_bin].size() == 0 && !(do_write && stage_bin == release_bin);
      if (bin_list[release_bin].size() == 0 && !empty_end && !epoch_end) note(EV_APPEND_KEEPS_TURN);
      if (epoch_end) begin
        note(EV_END_EPOCH);
        if (bypass_in_epoch != 0 && !empty_end) note(EV_END_EPOCH_BYPASS);
      end else if (empty_end) begin
        note(EV_END_EMPTY);
      end
      turn_active = !(epoch_end || empty_end);
      last_release_cycle = cycle;
    end
    if (do_bypass) begin
      note(EV_BYPASS);
      if (since_reset == 1) note(EV_FIRST_AFTER_RESET);
      released_total++;
      last_release_cycle = cycle;
    end
    if (do_claim && released_total % EPOCH == 0) bypass_in_epoch = 0;
    else if (do_bypass) bypass_in_epoch++;
    if (event_after_claim) note(EV_BYPASS_AFTER_CLAIM);
    if (event_no_slot) note(EV_WRITE_NO_SLOT);

    // Output register
    model_out_valid = do_bypass || pipe_valid;
    model_out_entry = do_bypass ? stage_entry : pipe_entry;
    pipe_valid = next_pipe_valid;
    pipe_entry = next_pipe_entry;

    // Write into the buffer
    if (do_write) begin
      if (bin_list[stage_bin].size() == 0) begin
        passed[stage_bin] = 0;
        skip_high[stage_bin] = max_int(int'(regs.skip), int'(regs_before.skip));
      end
      bin_list[stage_bin].push_back(stage_entry);
      held++;
      waits[stage_entry.tag] = '{
          position: bin_list[stage_bin].size(),
          own_turns: 0,
          all_turns: 0,
          skip_high: max_int(int'(regs.skip), int'(regs_before.skip))
      };
      if (held == DEPTH) note(EV_FULL);
    end

    // Keying
    stage_valid = in_valid;
    stage_entry = in_entry;
    stage_bin = in_valid ? bin_of(in_entry, regs) : 0;

    claim_before = do_claim;
    choice_valid = next_choice_valid;
    choice_bin = next_choice_bin;
    next_choice_override_used = next_choice_override;
    choice_fullest = fullest_bin;
    choice_skip = int'(regs.skip);
    choice_tie = tie_of_fullest();
    regs_before = regs;
  endfunction

  function automatic bit tie_of_fullest();
    int ties;
    if (fullest_bin < 0) return 1'b0;
    ties = 0;
    for (int b = 0; b < BINS; b++) begin
      if (bin_list[b].size() == bin_list[fullest_bin].size()) ties++;
    end
    return ties > 1;
  endfunction

  // The model runs once a cycle in these two processes, so its code is not
  // copied into every caller of tick.
  always @(negedge clk) evaluate();

  always @(posedge clk) begin
    advance();
    cycle++;
    reset_cycles = rst_n ? 0 : reset_cycles + 1;
    since_reset = rst_n ? since_reset + 1 : 0;
  end

  task automatic tick();
    @(posedge clk);
    #1;
  endtask

  // STIMULUS

  typedef enum int {
    SLOT_HIGH,
    SLOT_LOW,
    SLOT_RANDOM,
    SLOT_STRETCH,  // long low stretches between short high ones
    SLOT_POOL  // slots held for a while after each claim
  } slot_mode_e;

  slot_mode_e slot_mode;
  int slot_percent;
  int stretch_left;
  bit stretch_high;
  int pool_free;
  int pool_hold[$];
  int pool_size;
  int hold_max;

  function automatic void set_slots(slot_mode_e mode, int value = 0);
    slot_mode = mode;
    if (mode == SLOT_RANDOM) slot_percent = value;
    if (mode == SLOT_POOL) begin
      pool_size = value;
      pool_free = value;
      pool_hold.delete();
    end
    stretch_left = 0;
  endfunction

  function automatic logic slot_value();
    case (slot_mode)
      SLOT_HIGH: return 1'b1;
      SLOT_LOW: return 1'b0;
      SLOT_RANDOM: return $urandom_range(99) < slot_percent;
      SLOT_STRETCH: begin
        if (stretch_left == 0) begin
          stretch_high = !stretch_high;
          stretch_left = stretch_high ? $urandom_range(40, 1) : $urandom_range(300, 20);
        end
        stretch_left--;
        return stretch_high;
      end
      default: return pool_free > 0;
    endcase
  endfunction

  // Slots taken by claims come back after a while
  function automatic void pool_step();
    if (slot_mode != SLOT_POOL) return;
    foreach (pool_hold[i]) pool_hold[i]--;
    while (pool_hold.size() != 0 && pool_hold[0] <= 0) begin
      void'(pool_hold.pop_front());
      pool_free++;
    end
    if (dut_claim && pool_free > 0) begin
      pool_free--;
      pool_hold.push_back($urandom_range(hold_max, 1));
      pool_hold.sort();
    end
  endfunction

  function automatic ray_req_t random_payload();
    ray_req_t ray;
    ray = '0;
    ray.origin[0] = $urandom;
    ray.origin[1] = $urandom;
    ray.origin[2] = $urandom;
    ray.dir[0] = $urandom;
    ray.dir[1] = $urandom;
    ray.dir[2] = $urandom;
    ray.tmin = $urandom;
    ray.tmax = $urandom;
    ray.ray_time = $urandom;
    ray.flags = 16'($urandom);
    ray.mask = 8'($urandom);
    ray.tlas_root = $urandom;
    ray.tag = 16'($urandom);
    return ray;
  endfunction

  function automatic logic [31:0] finite(logic [31:0] f);
    if (f[30:23] == 8'hFF) f[30] = 1'b0;
    return f;
  endfunction

  // Origin component with its cell at a given residue: (2c + 1) x 2^(e - 1)
  // for cells 0, 1, -2, -1, so every cell exponent reaches every residue.
  function automatic logic [31:0] origin_at(int residue, int cell_exp);
    logic [31:0] f;
    case (residue & 3)
      0: void'(fp_exact(1'b0, 1, cell_exp - 1, f));
      1: void'(fp_exact(1'b0, 3, cell_exp - 1, f));
      2: void'(fp_exact(1'b1, 3, cell_exp - 1, f));
      default: void'(fp_exact(1'b1, 1, cell_exp - 1, f));
    endcase
    return f;
  endfunction

  function automatic logic [31:0] direction_with_sign(bit negative);
    case ($urandom_range(3))
      0: return {negative, 31'd0};
      1: return {negative, 31'h3F80_0000};
      default: return {negative, finite($urandom) & 32'h7FFF_FFFF};
    endcase
  endfunction

  // A ray whose whole key under the given registers is key
  function automatic ray_req_t ray_for_key(int key, bin_regs_t bin_regs);
    ray_req_t ray;
    int exponent;
    exponent = int'(bin_regs.cell_exp);
    ray = random_payload();
    if (bin_regs.mode == 2'd2) begin
      for (int a = 0; a < 3; a++) begin
        int residue;
        residue = ((key >> a) & 1) + 2 * int'($urandom_range(1));
        ray.origin[a] = origin_at(residue, exponent);
        ray.dir[a] = direction_with_sign(((key >> (3 + a)) & 1) != 0);
      end
    end else begin
      for (int a = 0; a < 3; a++) begin
        ray.origin[a] = origin_at((key >> (2 * a)) & 3, exponent);
        ray.dir[a] = direction_with_sign($urandom_range(1) != 0);
      end
    end
    return ray;
  endfunction

  // Corner origin components at a cell exponent
  function automatic logic [31:0] corner_origin(int cell_exp);
    logic [31:0] f;
    bit negative;
    negative = $urandom_range(1) != 0;
    case ($urandom_range(13))
      0: return {negative, 31'd0};
      1: return {negative, 31'd1};
      2: return {negative, 8'd0, 23'($urandom)};
      3: return {negative, 31'h7F7F_FFFF};
      4: return {negative, 31'h0080_0000};
      5, 6: begin
        // exact multiples of the cell size
        if (fp_exact(negative, $urandom_range(8, 1), cell_exp, f)) return f;
        return {negative, 31'd0};
      end
      7: begin
        // just below a multiple of the cell size, or just below 0
        if (fp_exact(negative, $urandom_range(8, 1), cell_exp, f) && f[30:0] != 0) return f - 1;
        return {1'b1, 31'd1};
      end
      8: begin
        // a small part of a cell, so a negative value gives cell -1
        if (fp_exact(negative, 1, cell_exp - int'($urandom_range(40, 1)), f)) return f;
        return {negative, 31'd1};
      end
      9, 10: return origin_at(int'($urandom_range(3)), cell_exp);
      11: begin
        if (fp_exact(negative, $urandom_range(255, 1), cell_exp - 5, f)) return f;
        return {negative, 31'd0};
      end
      default: return finite($urandom);
    endcase
  endfunction

  function automatic ray_req_t corner_ray(int cell_exp);
    ray_req_t ray;
    ray = random_payload();
    for (int a = 0; a < 3; a++) begin
      ray.origin[a] = corner_origin(cell_exp);
      ray.dir[a] = direction_with_sign($urandom_range(1) != 0);
    end
    return ray;
  endfunction

  // Origins in a few cells around zero, so bins fill unevenly
  function automatic ray_req_t cluster_ray(int spread, int cell_exp);
    ray_req_t ray;
    logic [31:0] f;
    ray = random_payload();
    for (int a = 0; a < 3; a++) begin
      int n;
      n = int'($urandom_range(16 * spread - 1)) - 8 * spread;
      if (!fp_exact(n < 0, longint'(n < 0 ? -n : n), cell_exp - 3, f)) f = origin_at(n, cell_exp);
      ray.origin[a] = f;
    end
    return ray;
  endfunction

  // One cycle. The caller offers a ray only while fewer than DEPTH are
  // claimed, and reports whether it offered one.
  task automatic step(input bit want, input ray_req_t ray, output bit offered);
    offered = want && claimed < DEPTH && rst_n;
    in_valid = offered;
    if (offered) begin
      in_entry = ray;
      in_entry.tag = next_tag;
      next_tag++;
    end else begin
      in_entry = random_payload();
    end
    slot_ready = slot_value();
    tick();
    pool_step();
  endtask

  task automatic idle(int cycles);
    bit offered;
    for (int i = 0; i < cycles && !abort; i++) step(1'b0, '0, offered);
  endtask

  // Offers one ray, waiting while the buffer is claimed up
  task automatic offer(ray_req_t ray);
    bit offered;
    int tries;
    offered = 1'b0;
    tries = 0;
    while (!offered && !abort) begin
      step(1'b1, ray, offered);
      tries++;
      if (tries > DRAIN_LIMIT) fail("caller could not offer a ray");
    end
  endtask

  function automatic bit model_empty();
    return held == 0 && !stage_valid && !pipe_valid && !model_out_valid;
  endfunction

  task automatic drain();
    int waited;
    set_slots(SLOT_HIGH);
    waited = 0;
    while (!abort && (!model_empty() || outstanding.size() != 0)) begin
      idle(1);
      waited++;
      if (waited > DRAIN_LIMIT) begin
        fail($sformatf("%0d rays never released", outstanding.size()));
      end
    end
  endtask

  task automatic reset_unit(int cycles);
    rst_n = 1'b0;
    for (int i = 0; i < cycles; i++) begin
      in_valid = 1'b0;
      in_entry = random_payload();
      slot_ready = $urandom_range(1);
      tick();
    end
    rst_n = 1'b1;
  endtask

  function automatic bin_regs_t make_regs(int mode, int cell_exp, int skip);
    bin_regs_t value;
    value.mode = 2'(mode);
    value.cell_exp = 8'(cell_exp);
    value.skip = 4'(skip);
    return value;
  endfunction

  // A ray of a given bin under the registers in force
  function automatic ray_req_t ray_in_bin(int bin);
    return ray_for_key(bin, regs);
  endfunction

  // PHASES

  task automatic begin_phase(string name);
    phase_name = name;
    abort = 1'b0;
    reported = 1'b0;
    phase_failures = 0;
    trace.delete();
    foreach (events[e]) phase_start_events[e] = events[e];
    regs = make_regs(1, 0, 8);
    set_slots(SLOT_HIGH);
    hold_max = 12;
    reset_unit(2);
  endtask

  task automatic end_phase();
    string verdict;
    if (!abort) drain();
    verdict = phase_failures == 0 ? "pass" : "FAIL";
    $display("phase %s: %s (cycle %0d)", phase_name, verdict, cycle);
  endtask

  // Keys: one ray in every bin, then rays with corner origins. The bins are
  // released round robin, so each corner ray's place in the release order
  // shows its bin.
  task automatic phase_key();
    int cell_exps[$] = '{-128, -127, -1, 0, 1, 2, 126, 127};
    int rounds;
    rounds = DEPTH > 64 ? 2 : 6;
    for (int extra = 0; extra < 6; extra++) cell_exps.push_back(int'($urandom_range(255)) - 128);
    begin_phase("key");
    for (int mode = 0; mode < 4 && !abort; mode++) begin
      foreach (cell_exps[i]) begin
        for (int round = 0; round < rounds && !abort; round++) begin
          int probes;
          regs = make_regs(mode, cell_exps[i], 0);
          set_slots(SLOT_LOW);
          probes = DEPTH - 1;
          if (mode == 1 || mode == 2) begin
            for (int b = 0; b < BINS && !abort; b++) offer(ray_in_bin(b));
            probes = DEPTH - BINS - 1;
          end
          if (probes > 40) probes = 40;
          for (int p = 0; p < probes && !abort; p++) offer(corner_ray(cell_exps[i]));
          drain();
        end
      end
    end
    end_phase();
  endtask

  // Rays of a few bins interleaved, with slots coming and going
  task automatic phase_fifo();
    bit offered;
    begin_phase("fifo order");
    regs = make_regs(1, 0, 3);
    set_slots(SLOT_RANDOM, 35);
    for (int i = 0; i < 40 * DEPTH && !abort; i++) begin
      int pick;
      pick = $urandom_range(2);
      step($urandom_range(99) < 60, ray_in_bin((pick * 5 + 1) % BINS), offered);
    end
    require(EV_MULTI_RELEASE);
    end_phase();
  endtask

  // A turn ends at an empty bin, and at the epoch boundary with a bypassed
  // ray counted in the release count
  task automatic phase_turn_end();
    begin_phase("turn end");
    regs = make_regs(1, 0, 15);

    set_slots(SLOT_LOW);
    for (int i = 0; i < 2; i++) offer(ray_in_bin(1));
    for (int i = 0; i < 3 && i < DEPTH - 2; i++) offer(ray_in_bin(2));
    drain();

    for (int round = 0; round < 3 && !abort; round++) begin
      reset_unit(1);
      set_slots(SLOT_HIGH);
      for (int b = 0; b <= round; b++) begin
        offer(ray_in_bin(3 % BINS));
        idle(3);
      end
      set_slots(SLOT_LOW);
      for (int i = 0; i < EPOCH + 2 && i < DEPTH; i++) offer(ray_in_bin(1));
      drain();
    end
    require(EV_END_EMPTY);
    require(EV_END_EPOCH);
    require(EV_END_EPOCH_BYPASS);
    require(EV_BYPASS);
    end_phase();
  endtask

  // The fullest bin first, ties to the lower index
  task automatic phase_fullest();
    int counts[$];
    begin_phase("fullest first");
    for (int round = 0; round < 8 && !abort; round++) begin
      int total;
      reset_unit(1);
      regs = make_regs(1, 0, 15);
      set_slots(SLOT_LOW);
      total = 0;
      for (int b = 0; b < BINS && total < DEPTH - 1; b++) begin
        int count;
        count = round < 2 ? (b % 3 == 2 ? 3 : b % 2) : int'($urandom_range(3));
        for (int i = 0; i < count && total < DEPTH - 1; i++) begin
          offer(ray_in_bin(round % 2 == 0 ? b : BINS - 1 - b));
          total++;
        end
      end
      set_slots(round % 2 == 0 ? SLOT_HIGH : SLOT_RANDOM, 50);
      drain();
    end
    require(EV_TIE);
    end_phase();
  endtask

  // Single rays in a few bins and one large bin that keeps filling
  function automatic int adversarial_bin(int big_bin, int singles);
    int others;
    others = 0;
    for (int b = 0; b < BINS; b++) if (b != big_bin) others += bin_list[b].size();
    if (stage_valid && stage_bin != big_bin) others++;
    if (others >= singles) return big_bin;
    return (big_bin + 1 + int'($urandom_range(BINS - 2))) % BINS;
  endfunction

  function automatic int singles_for_size();
    return BINS - 1 < DEPTH / 2 ? BINS - 1 : DEPTH / 2;
  endfunction

  // One large bin and many single-ray bins: the skip override passes the
  // large bin over
  task automatic phase_override();
    bit offered;
    begin_phase("skip override");
    for (int round = 0; round < 6 && !abort; round++) begin
      int big_bin;
      int singles;
      reset_unit(1);
      regs = make_regs(1, 0, round % 3 + 1);
      big_bin = round % BINS;
      set_slots(SLOT_LOW);
      singles = singles_for_size();
      for (int i = 0; i < DEPTH - singles - 1; i++) offer(ray_in_bin(big_bin));
      for (int i = 1; i <= singles; i++) offer(ray_in_bin((big_bin + i) % BINS));
      set_slots(round < 3 ? SLOT_HIGH : SLOT_POOL, 3);
      for (int i = 0; i < 20 * DEPTH && !abort; i++) begin
        step($urandom_range(99) < 60, ray_in_bin(big_bin), offered);
      end
      drain();
    end
    require(EV_OVERRIDE);
    require(EV_OVERRIDE_WRAP);
    end_phase();
  endtask

  // BIN_SKIP 0 gives round robin, BIN_SKIP 15 lets a bin wait 15 turns
  task automatic phase_skip_limits();
    bit offered;
    begin_phase("skip 0 and 15");
    for (int round = 0; round < 2 && !abort; round++) begin
      int big_bin;
      regs = make_regs(1, 0, round == 0 ? 0 : 15);
      set_slots(SLOT_RANDOM, 70);
      big_bin = 0;
      for (int i = 0; i < 60 * DEPTH + 2000 && !abort; i++) begin
        int bin;
        if (round == 0) bin = $urandom_range(99) < 40 ? big_bin : int'($urandom_range(BINS - 1));
        else bin = adversarial_bin(big_bin, singles_for_size());
        step($urandom_range(99) < 75, ray_in_bin(bin), offered);
      end
      drain();
    end
    require(EV_ROUND_ROBIN);
    require(EV_SKIP_SATURATED);
    end_phase();
  endtask

  // A ray enters the turn's bin in the cycle its last ray is released
  task automatic phase_append();
    bit offered;
    begin_phase("append in last release");
    regs = make_regs(1, 0, 15);
    for (int round = 0; round < 12 && !abort; round++) begin
      int bin;
      bin = int'($urandom_range(BINS - 1));
      set_slots(SLOT_LOW);
      for (int i = 0; i < 2 + round % 3; i++) offer(ray_in_bin(bin));
      set_slots(SLOT_HIGH);
      for (int i = 0; i < 40 && !abort; i++) begin
        bit hit;
        hit = turn_active && bin_list[current_bin].size() == 2 && claimed < DEPTH;
        step(hit, ray_in_bin(current_bin), offered);
      end
      drain();
    end
    require(EV_APPEND_KEEPS_TURN);
    end_phase();
  endtask

  // Single-ray bins released back to back, with a ray entering the turn's
  // bin in every cycle, and turn changes with no cycle to spare
  task automatic phase_consecutive();
    bit offered;
    begin_phase("consecutive releases");
    regs = make_regs(1, 0, 0);
    for (int round = 0; round < 6 && !abort; round++) begin
      set_slots(SLOT_LOW);
      for (int b = 0; b < BINS && b < DEPTH - 2; b++) offer(ray_in_bin(b));
      set_slots(SLOT_HIGH);
      for (int i = 0; i < 6 * BINS && !abort; i++) begin
        if (round % 2 == 0) step(1'b1, ray_in_bin(turn_bin_ahead()), offered);
        else step($urandom_range(1) != 0, ray_in_bin(int'($urandom_range(BINS - 1))), offered);
      end
      drain();
    end
    require(EV_CONSECUTIVE_SINGLE);
    end_phase();
  endtask

  // BIN_CTRL and BIN_SKIP written while turns run
  task automatic phase_regs();
    bit offered;
    begin_phase("register writes");
    set_slots(SLOT_RANDOM, 60);
    for (int i = 0; i < 60 * DEPTH && !abort; i++) begin
      if ($urandom_range(99) < 5) begin
        if (turn_active) note(EV_REGS_IN_TURN);
        case ($urandom_range(2))
          0: regs.mode = 2'($urandom_range(3));
          1: regs.cell_exp = 8'($urandom_range(6)) - 8'sd3;
          default: regs.skip = 4'($urandom_range(15));
        endcase
      end
      step($urandom_range(99) < 70, cluster_ray(2, int'(regs.cell_exp)), offered);
    end
    require(EV_REGS_IN_TURN);
    end_phase();
  endtask

  // A full buffer: the caller stops offering
  task automatic phase_full();
    bit offered;
    begin_phase("full buffer");
    for (int round = 0; round < 3 && !abort; round++) begin
      regs = make_regs(1, 0, 4);
      set_slots(SLOT_LOW);
      for (int i = 0; i < DEPTH + 20 && !abort; i++) begin
        step(1'b1, cluster_ray(1, 0), offered);
      end
      set_slots(SLOT_RANDOM, 20);
      for (int i = 0; i < 8 * DEPTH && !abort; i++) begin
        step(1'b1, cluster_ray(1, 0), offered);
      end
      drain();
    end
    require(EV_FULL);
    end_phase();
  endtask

  // An empty buffer with and without a free slot, and the bypass refused
  // after a buffered claim
  task automatic phase_empty();
    bit offered;
    begin_phase("empty buffer");
    regs = make_regs(1, 0, 8);
    for (int round = 0; round < 10 && !abort; round++) begin
      set_slots(SLOT_HIGH);
      offer(ray_in_bin(round % BINS));
      idle(round % 4);
      set_slots(SLOT_LOW);
      offer(ray_in_bin(round % BINS));
      idle(2);
      set_slots(SLOT_HIGH);
      for (int i = 0; i < 12 && !abort; i++) begin
        bit last;
        last = do_claim_next() && held == 1 && !stage_valid;
        step(last, ray_in_bin(int'($urandom_range(BINS - 1))), offered);
      end
      drain();
    end
    require(EV_BYPASS);
    require(EV_WRITE_NO_SLOT);
    require(EV_BYPASS_AFTER_CLAIM);
    end_phase();
  endtask

  // Bin of the turn that runs now or may start in the next cycle
  function automatic int turn_bin_ahead();
    if (turn_active) return current_bin;
    choose();
    return next_choice_valid ? next_choice_bin : int'($urandom_range(BINS - 1));
  endfunction

  // The model's claim for this cycle, with slot_ready high
  function automatic bit do_claim_next();
    return turn_active || (!claim_before && choice_valid);
  endfunction

  // Many single-ray bins against one large bin, with the longest skip
  task automatic phase_bound();
    bit offered;
    begin_phase("bound in turns");
    for (int round = 0; round < 4 && !abort; round++) begin
      regs = make_regs(1, 0, round == 3 ? 7 : 15);
      set_slots(round % 2 == 0 ? SLOT_HIGH : SLOT_POOL, 2);
      for (int i = 0; i < 80 * DEPTH + 2000 && !abort; i++) begin
        int bin;
        // Keep the large bin full and put single rays everywhere else
        if (round < 2) bin = adversarial_bin(0, singles_for_size());
        else if ($urandom_range(99) < 50) bin = 0;
        else bin = 1 + int'($urandom_range(BINS - 2));
        step(1'b1, ray_in_bin(bin), offered);
      end
      drain();
    end
    require(EV_PASSED_PAST_SKIP);
    require(EV_SKIP_SATURATED);
    end_phase();
  endtask

  // Slot patterns: always high, random, long low stretches, one slot at a time
  task automatic phase_slots();
    bit offered;
    begin_phase("slot patterns");
    for (int pattern = 0; pattern < 5 && !abort; pattern++) begin
      regs = make_regs(1, 0, 6);
      case (pattern)
        0: set_slots(SLOT_HIGH);
        1: set_slots(SLOT_RANDOM, 40);
        2: set_slots(SLOT_STRETCH);
        3: begin
          set_slots(SLOT_POOL, 1);
          hold_max = 6;
        end
        default: begin
          set_slots(SLOT_POOL, 4);
          hold_max = 30;
        end
      endcase
      for (int i = 0; i < 30 * DEPTH && !abort; i++) begin
        step($urandom_range(99) < 50, cluster_ray(2, 0), offered);
      end
      drain();
    end
    end_phase();
  endtask

  // Reset with rays held and a turn running, then a ray and a free slot in
  // the first cycle after reset
  task automatic phase_reset();
    bit offered;
    begin_phase("reset under traffic");
    for (int round = 0; round < 10 && !abort; round++) begin
      int waited;
      regs = make_regs(1, 0, int'($urandom_range(15)));
      set_slots(SLOT_RANDOM, 50);
      waited = 0;
      while (!abort && !(turn_active && held > 2) && waited < 50 * DEPTH) begin
        step($urandom_range(99) < 80, cluster_ray(2, 0), offered);
        waited++;
      end
      if (turn_active && held > 2) note(EV_RESET_TRAFFIC);
      reset_unit(1 + round % 3);
      set_slots(SLOT_HIGH);
      step(1'b1, cluster_ray(2, 0), offered);
      for (int i = 0; i < 20 && !abort; i++) step($urandom_range(1) != 0, cluster_ray(2, 0), offered);
    end
    require(EV_RESET_TRAFFIC);
    require(EV_FIRST_AFTER_RESET);
    end_phase();
  endtask

  // Random traffic of every kind
  task automatic phase_random(int index);
    bit offered;
    int spread;
    int rate;
    int kind;
    begin_phase($sformatf("random %0d", index));
    regs = make_regs($urandom_range(3), int'($urandom_range(8)) - 4, $urandom_range(15));
    if ($urandom_range(3) == 0) regs.skip = $urandom_range(1) ? 4'd0 : 4'd15;
    case ($urandom_range(4))
      0: set_slots(SLOT_HIGH);
      1: set_slots(SLOT_RANDOM, $urandom_range(90, 10));
      2: set_slots(SLOT_STRETCH);
      default: begin
        set_slots(SLOT_POOL, $urandom_range(8, 1));
        hold_max = $urandom_range(60, 2);
      end
    endcase
    spread = $urandom_range(4, 1);
    rate = $urandom_range(100, 20);
    kind = $urandom_range(3);
    for (int i = 0; i < RANDOM_CYCLES && !abort; i++) begin
      ray_req_t ray;
      if ($urandom_range(999) < 3) begin
        case ($urandom_range(2))
          0: regs.mode = 2'($urandom_range(3));
          1: regs.cell_exp = 8'($urandom_range(255));
          default: regs.skip = 4'($urandom_range(15));
        endcase
      end
      if ($urandom_range(4999) == 0) reset_unit($urandom_range(3, 1));
      case (kind)
        0: ray = cluster_ray(spread, int'(regs.cell_exp));
        1: ray = corner_ray(int'(regs.cell_exp));
        2: ray = ray_in_bin(int'($urandom_range(spread * 2 - 1)));
        default: ray = random_payload();
      endcase
      step($urandom_range(99) < rate, ray, offered);
    end
    end_phase();
  endtask

  // RUN

  initial begin
    failures = 0;
    cycle = 0;
    checks = 0;
    next_tag = '0;
    reset_cycles = 0;
    since_reset = 0;
    worst_passed = 0;
    worst_turns = 0;
    regs = make_regs(1, 0, 8);
    regs_before = regs;
    model_reset();
    if (!$value$plusargs("trace_after=%d", trace_after)) trace_after = 0;
    keep_going = $test$plusargs("keep_going");
    check_key_reference();

    phase_key();
    phase_fifo();
    phase_turn_end();
    phase_fullest();
    phase_override();
    phase_skip_limits();
    phase_append();
    phase_consecutive();
    phase_regs();
    phase_full();
    phase_empty();
    phase_bound();
    phase_slots();
    phase_reset();
    for (int i = 0; i < RANDOM_PHASES; i++) phase_random(i);

    $display("bin %0d entries, %0d bins, epoch %0d: %0d cycles, %0d checks", DEPTH, BINS, EPOCH,
             cycle, checks);
    $display("most turns a bin was passed over: %0d (bound with BIN_SKIP 15: %0d)", worst_passed,
             SKIP_TOP + BINS - 1);
    $display("most turns a ray waited: %0d", worst_turns);
    for (int e = 0; e < EV_COUNT; e++) begin
      event_e name;
      name = event_e'(e);
      $display("event %s: %0d", name.name(), events[e]);
    end
    if (failures != 0) begin
      $display("failed phases:");
      foreach (failed_phases[i]) $display("  %s", failed_phases[i]);
      $display("FAIL tb_bin: %0d errors", failures);
      $fatal(1, "tb_bin failed");
    end
    $display("PASS tb_bin");
    $finish;
  end

endmodule
