// Checks xrt_box on FP32, wide and oriented nodes against the C box test and the float64 slab test.
module tb_box;
  import xrt_pkg::*;
  import xrt_fp_pkg::*;

  import "DPI-C" function void box_seed(longint unsigned seed);
  import "DPI-C" function int box_self_check(int nodes);
  import "DPI-C" function int box_directed_count();
  import "DPI-C" function int box_make_directed(int index);
  import "DPI-C" function int box_make_random();
  import "DPI-C" function int box_wide_directed_count();
  import "DPI-C" function int box_make_wide_directed(int index);
  import "DPI-C" function int box_make_random_wide();
  import "DPI-C" function int box_oriented_directed_count();
  import "DPI-C" function int box_make_oriented_directed(int index);
  import "DPI-C" function int box_make_random_oriented();
  import "DPI-C" function int box_is_wide(int id);
  import "DPI-C" function int box_kind(int id);
  import "DPI-C" function int box_oriented(int id);
  import "DPI-C" function int box_rot(
    int id,
    int index
  );
  import "DPI-C" function int unsigned box_reserved_mask(
    int id,
    int word
  );
  import "DPI-C" function int unsigned box_line_word(
    int id,
    int word
  );
  import "DPI-C" function int unsigned box_lo(
    int id,
    int child,
    int axis
  );
  import "DPI-C" function int unsigned box_hi(
    int id,
    int child,
    int axis
  );
  import "DPI-C" function int unsigned box_child(
    int id,
    int child
  );
  import "DPI-C" function int unsigned box_grid(
    int id,
    int axis
  );
  import "DPI-C" function int box_exponent(
    int id,
    int axis
  );
  import "DPI-C" function int unsigned box_valid(int id);
  import "DPI-C" function int unsigned box_q(
    int id,
    int plane,
    int child
  );
  import "DPI-C" function int unsigned box_origin(
    int id,
    int axis
  );
  import "DPI-C" function int unsigned box_dir(
    int id,
    int axis
  );
  import "DPI-C" function longint unsigned box_rcp(
    int id,
    int axis
  );
  import "DPI-C" function int unsigned box_tmin(int id);
  import "DPI-C" function int unsigned box_t_best(int id);
  import "DPI-C" function int unsigned box_slot(int id);
  import "DPI-C" function int box_check(
    int id,
    int slot,
    int count,
    int unsigned out0,
    int unsigned out1,
    int unsigned out2,
    int unsigned out3,
    int unsigned out4,
    int unsigned out5,
    int unsigned out6,
    int unsigned out7
  );
  import "DPI-C" function int box_violations();
  import "DPI-C" function int box_report();

  localparam int RANDOM_NODES = 120_000;  // of each format
  localparam int MIXED_ORIENTED_NODES = 120_000;
  localparam int MIXED_ALIGNED_NODES = 40_000;  // of each format
  localparam int RESET_AT = 120_000;  // random node index of the mid-traffic reset
  localparam int SELF_CHECK_NODES = 200_000;
  localparam longint unsigned SEED = 64'h0B0C_5EED_0000_0001;
  localparam int DRAIN_LIMIT = 100;
  localparam int LINE_WORDS = LINE_BITS / 32;
  localparam int FP32_RESERVED_WORD = 28;  // bytes 112-127
  localparam int WIDE_RESERVED_WORD = 24;  // bytes 96-127 before the rotation
  localparam int KINDS = 3;  // FP32, wide, oriented
  localparam int FLAG_BIT = 114 * 8;

  logic clk;
  logic rst_n;
  logic in_valid;
  box_in_t in_data;
  logic out_valid;
  box_out_t out_data;

  int pending[$];
  longint issued_at[$];
  longint cycles = 0;
  int latency = -1;
  int unsigned passed = 0;
  int unsigned failed = 0;
  int unsigned kind_passed[KINDS] = '{default: 0};
  int unsigned kind_failed[KINDS] = '{default: 0};

  // format changes between nodes of consecutive cycles
  logic last_issued = 1'b0;
  logic last_wide = 1'b0;
  int last_kind = 0;
  int unsigned wide_after_fp32 = 0;
  int unsigned fp32_after_wide = 0;
  int unsigned after[KINDS][KINDS] = '{default: '{default: 0}};
  int unsigned layouts = 0;
  int unsigned fp32_flag_noise = 0;
  int unsigned wide_flag_noise = 0;
  int kinds[$];

  xrt_box #(
      .CFG(XRT_CFG_DEFAULT)
  ) dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_data  (in_data),
      .out_valid(out_valid),
      .out_data (out_data)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  function automatic box_in_t noise();
    logic [$bits(box_in_t)+31:0] bits;
    for (int b = 0; b < $bits(box_in_t); b += 32) begin
      bits[b+:32] = $urandom();
    end
    return box_in_t'(bits[$bits(box_in_t)-1:0]);
  endfunction

  // The line comes from the byte tables of the node formats. The package
  // structs must read the same fields from it.
  function automatic int layout_errors(int id, line_data_t line);
    int errors = 0;
    if (box_is_wide(id) != 0) begin
      wide_node_t node = wide_node_t'(line);
      errors += int'(node.valid != 8'(box_valid(id)));
      errors += int'(node.oriented != (box_oriented(id) != 0));
      for (int i = 0; i < 9; i++) begin
        errors += int'(32'($signed(node.rot[i])) != box_rot(id, i));
      end
      for (int a = 0; a < 3; a++) begin
        errors += int'(node.origin[a] != box_grid(id, a));
        errors += int'(32'($signed(node.exponent[a])) != box_exponent(id, a));
      end
      for (int c = 0; c < BOX_LANES; c++) begin
        errors += int'(node.qlo_x[c] != 8'(box_q(id, 0, c)));
        errors += int'(node.qlo_y[c] != 8'(box_q(id, 1, c)));
        errors += int'(node.qlo_z[c] != 8'(box_q(id, 2, c)));
        errors += int'(node.qhi_x[c] != 8'(box_q(id, 3, c)));
        errors += int'(node.qhi_y[c] != 8'(box_q(id, 4, c)));
        errors += int'(node.qhi_z[c] != 8'(box_q(id, 5, c)));
        errors += int'(node.child[c] != box_child(id, c));
      end
    end else begin
      node_t node = node_t'(line);
      for (int c = 0; c < 4; c++) begin
        errors += int'(node.lo_x[c] != box_lo(id, c, 0));
        errors += int'(node.lo_y[c] != box_lo(id, c, 1));
        errors += int'(node.lo_z[c] != box_lo(id, c, 2));
        errors += int'(node.hi_x[c] != box_hi(id, c, 0));
        errors += int'(node.hi_y[c] != box_hi(id, c, 1));
        errors += int'(node.hi_z[c] != box_hi(id, c, 2));
        errors += int'(node.child[c] != box_child(id, c));
      end
    end
    return errors;
  endfunction

  function automatic box_in_t case_input(int id);
    box_in_t value;
    int reserved;
    value.slot = slot_t'(box_slot(id));
    value.wide = box_is_wide(id) != 0;
    reserved   = value.wide ? WIDE_RESERVED_WORD : FP32_RESERVED_WORD;
    for (int w = 0; w < LINE_WORDS; w++) begin
      logic [31:0] mask;
      logic [31:0] word;
      word = box_line_word(id, w);
      if (w >= reserved) begin
        mask = box_reserved_mask(id, w);
        word = (word & ~mask) | ($urandom() & mask);
      end
      value.node[32*w+:32] = word;
    end
    for (int a = 0; a < 3; a++) begin
      value.origin[a] = box_origin(id, a);
      value.dir[a] = box_dir(id, a);
      value.rcp[a] = xf_t'(box_rcp(id, a));
    end
    value.tmin   = box_tmin(id);
    value.t_best = box_t_best(id);
    return value;
  endfunction

  // Runs on the falling edge: checks the output of the last rising edge.
  task automatic check_output();
    int id;
    int kind;
    longint age;
    if (!out_valid) begin
      return;
    end
    if (pending.size() == 0) begin
      failed++;
      $display("UNEXPECTED output, slot %0d", out_data.slot);
      return;
    end
    id   = pending.pop_front();
    kind = kinds.pop_front();
    age  = cycles - issued_at.pop_front();
    if (latency < 0) begin
      latency = int'(age);
    end
    if (age != longint'(latency) || age != longint'(xrt_box_pkg::BOX_LAT)) begin
      failed++;
      kind_failed[kind]++;
      $display("LATENCY case %0d: result after %0d cycles, first result after %0d, BOX_LAT %0d",
               id, age, latency, xrt_box_pkg::BOX_LAT);
    end else if (box_check(
            id,
            int'(out_data.slot),
            int'(out_data.count),
            out_data.child[0],
            out_data.child[1],
            out_data.child[2],
            out_data.child[3],
            out_data.child[4],
            out_data.child[5],
            out_data.child[6],
            out_data.child[7]
        ) == 0) begin
      passed++;
      kind_passed[kind]++;
    end else begin
      failed++;
      kind_failed[kind]++;
    end
  endtask

  task automatic cycle(logic issue, int id);
    @(negedge clk);
    cycles++;
    check_output();
    in_valid = issue;
    if (issue) begin
      int kind = box_kind(id);
      in_data = case_input(id);
      pending.push_back(id);
      kinds.push_back(kind);
      issued_at.push_back(cycles);
      if (layout_errors(id, in_data.node) != 0) begin
        failed++;
        $display("LAYOUT case %0d: the package struct disagrees with the node byte table", id);
      end
      layouts++;
      if (last_issued && last_wide && !in_data.wide) fp32_after_wide++;
      if (last_issued && !last_wide && in_data.wide) wide_after_fp32++;
      if (last_issued) after[last_kind][kind]++;
      if (!in_data.wide && in_data.node[FLAG_BIT]) fp32_flag_noise++;
      if (kind == 1 && in_data.node[FLAG_BIT+1+:7] != 0) wide_flag_noise++;
      last_wide = in_data.wide;
      last_kind = kind;
    end else begin
      in_data = noise();
    end
    last_issued = issue;
  endtask

  task automatic reset_unit(int cycles_low);
    @(negedge clk);
    cycles++;
    in_valid = 1'b0;
    last_issued = 1'b0;
    rst_n = 1'b0;
    repeat (cycles_low) begin
      @(negedge clk);
      cycles++;
      if (out_valid) begin
        failed++;
        $display("out_valid asserted in reset");
      end
    end
    pending.delete();
    kinds.delete();
    issued_at.delete();
    rst_n = 1'b1;
  endtask

  initial begin
    int drain;
    int fp32_left;
    int wide_left;
    int issued;
    int missing;
    int violations;
    int oriented_left;
    int aligned_left  [2];
    box_seed(SEED);
    in_valid = 1'b0;
    in_data  = '0;
    rst_n    = 1'b0;

    // REFERENCE SELF-CHECK
    violations = box_self_check(SELF_CHECK_NODES);
    if (violations != 0) begin
      failed++;
      $display("reference self-check found %0d violations", violations);
    end

    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // DIRECTED CASES
    // FP32 cases back to back in the first cycle after reset, then wide cases
    for (int i = 0; i < box_directed_count(); i++) begin
      cycle(1'b1, box_make_directed(i));
    end
    for (int i = 0; i < box_wide_directed_count(); i++) begin
      cycle(1'b1, box_make_wide_directed(i));
    end

    // RANDOM NODES
    // Both formats mixed, with idle cycles and a reset while the pipe is full
    fp32_left = RANDOM_NODES;
    wide_left = RANDOM_NODES;
    issued = 0;
    while (fp32_left + wide_left > 0) begin
      logic wide;
      if (issued == RESET_AT) begin
        reset_unit(2);
      end
      while ($urandom_range(
          9
      ) == 0) begin
        cycle(1'b0, 0);
      end
      wide = $urandom_range(fp32_left + wide_left - 1) < wide_left;
      if (wide) begin
        cycle(1'b1, box_make_random_wide());
        wide_left--;
      end else begin
        cycle(1'b1, box_make_random());
        fp32_left--;
      end
      issued++;
    end

    // FORMATS ALTERNATING
    // Repeats the FP32 directed cases after the random phase, so the random
    // FP32 nodes stay the release 1.0 sequence.
    for (int i = 0; i < box_wide_directed_count(); i++) begin
      cycle(1'b1, box_make_wide_directed(i));
      cycle(1'b1, box_make_directed(i % box_directed_count()));
    end

    // ORIENTED DIRECTED CASES
    // Each case between axis-aligned nodes of both formats and after itself
    for (int i = 0; i < box_oriented_directed_count(); i++) begin
      cycle(1'b1, box_make_directed(i % box_directed_count()));
      cycle(1'b1, box_make_oriented_directed(i));
      cycle(1'b1, box_make_wide_directed(i % box_wide_directed_count()));
      cycle(1'b1, box_make_oriented_directed(i));
      cycle(1'b1, box_make_oriented_directed(i));
    end
    cycle(1'b1, box_make_directed(0));

    // MIXED RANDOM NODES
    oriented_left   = MIXED_ORIENTED_NODES;
    aligned_left[0] = MIXED_ALIGNED_NODES;
    aligned_left[1] = MIXED_ALIGNED_NODES;
    while (oriented_left + aligned_left[0] + aligned_left[1] > 0) begin
      int pick;
      while ($urandom_range(
          15
      ) == 0) begin
        cycle(1'b0, 0);
      end
      pick = $urandom_range(oriented_left + aligned_left[0] + aligned_left[1] - 1);
      if (pick < oriented_left) begin
        cycle(1'b1, box_make_random_oriented());
        oriented_left--;
      end else if (pick < oriented_left + aligned_left[0]) begin
        cycle(1'b1, box_make_random());
        aligned_left[0]--;
      end else begin
        cycle(1'b1, box_make_random_wide());
        aligned_left[1]--;
      end
    end

    drain = 0;
    while (pending.size() != 0 && drain < DRAIN_LIMIT) begin
      cycle(1'b0, 0);
      drain++;
    end
    repeat (3) cycle(1'b0, 0);
    if (pending.size() != 0) begin
      failed += pending.size();
      $display("%0d results never arrived", pending.size());
    end

    // CATEGORIES
    missing = box_report();
    $display("  %-46s %8d", "wide node right after FP32 node", wide_after_fp32);
    $display("  %-46s %8d", "FP32 node right after wide node", fp32_after_wide);
    $display("  %-46s %8d", "FP32 node with byte 114 bit 0 set", fp32_flag_noise);
    $display("  %-46s %8d", "flag-clear wide node, byte 114 bits 7:1 set", wide_flag_noise);
    $display("node kinds in consecutive cycles (rows first, columns second):");
    $display("  %-10s %10s %10s %10s", "", "FP32", "wide", "oriented");
    for (int k = 0; k < KINDS; k++) begin
      $display("  %-10s %10d %10d %10d", k == 0 ? "FP32" : k == 1 ? "wide" : "oriented",
               after[k][0], after[k][1], after[k][2]);
      for (int j = 0; j < KINDS; j++) begin
        if (after[k][j] == 0) missing++;
      end
    end
    $display("node layouts checked %0d, box latency %0d cycles, BOX_LAT %0d", layouts, latency,
             xrt_box_pkg::BOX_LAT);
    $display("results of FP32 nodes %0d passed and %0d failed", kind_passed[0], kind_failed[0]);
    $display("results of flag-clear wide nodes %0d passed and %0d failed", kind_passed[1],
             kind_failed[1]);
    $display("results of oriented nodes %0d passed and %0d failed", kind_passed[2], kind_failed[2]);
    if (wide_after_fp32 == 0) missing++;
    if (fp32_after_wide == 0) missing++;
    if (fp32_flag_noise == 0) missing++;
    if (wide_flag_noise == 0) missing++;
    if (missing != 0) begin
      failed++;
      $display("%0d categories never occurred", missing);
    end
    if (latency < 0) begin
      failed++;
      $display("no result arrived");
    end
    violations = box_violations();
    if (violations != 0) begin
      failed++;
      $display("reference planes: %0d violations in total", violations);
    end

    $display("box: %0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "box pipeline mismatches");
    end
    $finish;
  end

endmodule
