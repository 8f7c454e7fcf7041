// Checks xrt_tri line by line against the C model of the triangle test.
module tb_tri;
  import xrt_pkg::*;
  import xrt_fp_pkg::*;
  import xrt_tri_pkg::*;

  import "DPI-C" function int tri_layout();
  import "DPI-C" function void tri_init(longint unsigned seed);
  import "DPI-C" function int tri_directed_total();
  import "DPI-C" function void tri_load_directed(int index);
  import "DPI-C" function void tri_load_random();
  import "DPI-C" function longint unsigned tri_in_field(int id);
  import "DPI-C" function longint tri_ref_field(int id);
  import "DPI-C" function void tri_report();

  localparam int RANDOM_LINES = 120_000;
  localparam longint unsigned SEED = 64'h7472_6900_0001;
  localparam int MAX_MESSAGES = 20;

  // FIELD NUMBERS OF THE C MODEL

  localparam int IN_SLOT = 0;
  localparam int IN_TRI_MASK = 1;
  localparam int IN_ORIGIN = 2;
  localparam int IN_DIR = 5;
  localparam int IN_RCP = 8;
  localparam int IN_KX = 11;
  localparam int IN_KY = 12;
  localparam int IN_KZ = 13;
  localparam int IN_SHEAR_X = 14;
  localparam int IN_SHEAR_Y = 15;
  localparam int IN_SHEAR_Z = 16;
  localparam int IN_TMIN = 17;
  localparam int IN_FLAGS = 18;
  localparam int IN_RAY_MASK = 19;
  localparam int IN_INST_FLAGS = 20;
  localparam int IN_T_BEST = 21;
  localparam int IN_HAS_HIT = 22;
  localparam int IN_TRI = 23;
  localparam int IN_TRI_WORDS = 14;
  localparam int IN_COUNT = IN_TRI + 2 * IN_TRI_WORDS;

  localparam int REF_COMMIT = 0;
  localparam int REF_COMMIT_HIT = 1;
  localparam int REF_TERMINATE = 6;
  localparam int REF_CAND = 7;
  localparam int REF_CAND_INDEX = 8;
  localparam int REF_CAND_HIT = 9;
  localparam int REF_GROUP = 14;
  localparam int REF_GROUP_LAST = 15;
  localparam int REF_WANT_COMMIT = 16;
  localparam int REF_WANT_TERMINATE = 17;
  localparam int REF_WANT_CAND = 18;
  localparam int REF_WANT_CAND_INDEX = 19;
  localparam int REF_WANT_PRIM = 20;
  localparam int REF_WANT_T = 21;
  localparam int REF_COUNT = 22;

  typedef struct {
    int unsigned number;
    longint unsigned cycle;
    tri_out_t out;
    longint group;
    bit group_last;
    longint want_commit;
    longint want_terminate;
    longint want_cand;
    longint want_cand_index;
    longint want_prim;
    longint want_t;
  } expect_t;

  logic clk;
  logic rst_n;
  logic in_valid;
  tri_in_t in_data;
  logic out_valid;
  tri_out_t out_data;

  expect_t pending[$];
  longint unsigned cycle;
  int unsigned passed;
  int unsigned failed;
  int unsigned groups_checked;
  int unsigned groups_missed;
  bit group_hit;

  xrt_tri dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_data  (in_data),
      .out_valid(out_valid),
      .out_data (out_data)
  );

  // Cycles count at the rising edge, and both sides of the testbench act on
  // the falling edge.
  initial begin
    clk   = 1'b0;
    cycle = 0;
    forever begin
      #5 clk = 1'b1;
      cycle++;
      #5 clk = 1'b0;
    end
  end

  // STIMULUS FROM THE MODEL

  function automatic tri_in_t model_input();
    tri_in_t value;
    value.slot = slot_t'(tri_in_field(IN_SLOT));
    value.tri_mask = 2'(tri_in_field(IN_TRI_MASK));
    for (int axis = 0; axis < 3; axis++) begin
      value.ray.rec.origin[axis] = fp32_t'(tri_in_field(IN_ORIGIN + axis));
      value.ray.rec.dir[axis] = fp32_t'(tri_in_field(IN_DIR + axis));
      value.ray.rec.rcp[axis] = xf_t'(tri_in_field(IN_RCP + axis));
    end
    value.ray.rec.kx = 2'(tri_in_field(IN_KX));
    value.ray.rec.ky = 2'(tri_in_field(IN_KY));
    value.ray.rec.kz = 2'(tri_in_field(IN_KZ));
    value.ray.rec.shear_x = fp32_t'(tri_in_field(IN_SHEAR_X));
    value.ray.rec.shear_y = fp32_t'(tri_in_field(IN_SHEAR_Y));
    value.ray.rec.shear_z = xf_t'(tri_in_field(IN_SHEAR_Z));
    value.ray.rec.tmin = fp32_t'(tri_in_field(IN_TMIN));
    value.ray.rec.flags = ray_flags_t'(tri_in_field(IN_FLAGS));
    value.ray.rec.mask = 8'(tri_in_field(IN_RAY_MASK));
    value.ray.rec.inst_flags = 8'(tri_in_field(IN_INST_FLAGS));
    value.ray.t_best = fp32_t'(tri_in_field(IN_T_BEST));
    value.ray.has_hit = 1'(tri_in_field(IN_HAS_HIT));
    for (int i = 0; i < 2; i++) begin
      int base = IN_TRI + i * IN_TRI_WORDS;
      for (int axis = 0; axis < 3; axis++) begin
        value.tris[i].v0[axis] = fp32_t'(tri_in_field(base + axis));
        value.tris[i].v1[axis] = fp32_t'(tri_in_field(base + 3 + axis));
        value.tris[i].v2[axis] = fp32_t'(tri_in_field(base + 6 + axis));
      end
      value.tris[i].prim_id = 32'(tri_in_field(base + 9));
      value.tris[i].geom_flags = 32'(tri_in_field(base + 10));
      value.tris[i].reserved = {
        32'(tri_in_field(base + 11)),
        32'(tri_in_field(base + 12)),
        32'(tri_in_field(base + 13)),
        32'(tri_in_field(base + 11)),
        32'(tri_in_field(base + 12))
      };
    end
    return value;
  endfunction

  function automatic tri_hit_t model_hit(int base);
    tri_hit_t hit;
    hit.t = fp32_t'(tri_ref_field(base));
    hit.u = fp32_t'(tri_ref_field(base + 1));
    hit.v = fp32_t'(tri_ref_field(base + 2));
    hit.prim_id = 32'(tri_ref_field(base + 3));
    hit.front_face = 1'(tri_ref_field(base + 4));
    return hit;
  endfunction

  function automatic expect_t model_result(int unsigned number, tri_in_t sent);
    expect_t result;
    result.number = number;
    result.cycle = cycle;
    result.out.slot = sent.slot;
    result.out.commit = 1'(tri_ref_field(REF_COMMIT));
    result.out.commit_hit = model_hit(REF_COMMIT_HIT);
    result.out.terminate = 1'(tri_ref_field(REF_TERMINATE));
    result.out.cand = 1'(tri_ref_field(REF_CAND));
    result.out.cand_index = 1'(tri_ref_field(REF_CAND_INDEX));
    result.out.cand_hit = model_hit(REF_CAND_HIT);
    result.group = tri_ref_field(REF_GROUP);
    result.group_last = 1'(tri_ref_field(REF_GROUP_LAST));
    result.want_commit = tri_ref_field(REF_WANT_COMMIT);
    result.want_terminate = tri_ref_field(REF_WANT_TERMINATE);
    result.want_cand = tri_ref_field(REF_WANT_CAND);
    result.want_cand_index = tri_ref_field(REF_WANT_CAND_INDEX);
    result.want_prim = tri_ref_field(REF_WANT_PRIM);
    result.want_t = tri_ref_field(REF_WANT_T);
    return result;
  endfunction

  // A few idle cycles now and then keep the valid pipe honest.
  task automatic send_line(int unsigned number);
    tri_in_t sent;
    if ($urandom_range(0, 7) == 0) begin
      in_valid = 1'b0;
      repeat ($urandom_range(1, 3)) @(negedge clk);
    end
    sent = model_input();
    in_valid = 1'b1;
    in_data = sent;
    pending.push_back(model_result(number, sent));
    @(negedge clk);
  endtask

  // CHECKING

  function automatic void report_failure(expect_t expected, string what);
    failed++;
    if (failed <= MAX_MESSAGES) begin
      $display("MISMATCH line %0d: %s", expected.number, what);
      $display("  got      commit=%0b %h term=%0b cand=%0b idx=%0b %h", out_data.commit,
               out_data.commit_hit, out_data.terminate, out_data.cand, out_data.cand_index,
               out_data.cand_hit);
      $display("  expected commit=%0b %h term=%0b cand=%0b idx=%0b %h", expected.out.commit,
               expected.out.commit_hit, expected.out.terminate, expected.out.cand,
               expected.out.cand_index, expected.out.cand_hit);
    end
  endfunction

  function automatic bit wanted(longint want, logic value);
    return want < 0 || want == longint'(value);
  endfunction

  function automatic void check_line(expect_t expected);
    int unsigned failed_before = failed;
    bit wanted_flags;
    wanted_flags = wanted(expected.want_commit, out_data.commit);
    wanted_flags &= wanted(expected.want_terminate, out_data.terminate);
    wanted_flags &= wanted(expected.want_cand, out_data.cand);
    if (out_data.cand) begin
      wanted_flags &= wanted(expected.want_cand_index, out_data.cand_index);
    end

    if (cycle - expected.cycle != longint'(TRI_LAT)) begin
      report_failure(expected, $sformatf("latency %0d", cycle - expected.cycle));
    end else if (out_data.slot != expected.out.slot) begin
      report_failure(expected, "slot");
    end else if (out_data.commit != expected.out.commit ||
                 (expected.out.commit && out_data.commit_hit != expected.out.commit_hit)) begin
      report_failure(expected, "commit against the model");
    end else if (out_data.terminate != expected.out.terminate) begin
      report_failure(expected, "terminate against the model");
    end else if (out_data.cand != expected.out.cand || (expected.out.cand &&
        (out_data.cand_index != expected.out.cand_index ||
         out_data.cand_hit != expected.out.cand_hit))) begin
      report_failure(expected, "candidate against the model");
    end else if (!wanted_flags) begin
      report_failure(expected, "directed expectation");
    end else if (expected.want_prim >= 0 &&
                 (!out_data.commit || longint'(out_data.commit_hit.prim_id) != expected.want_prim)) begin
      report_failure(expected, "directed primitive");
    end else if (expected.want_t >= 0 &&
                 (!out_data.commit || longint'(out_data.commit_hit.t) != expected.want_t)) begin
      report_failure(expected, $sformatf("directed t %h", expected.want_t));
    end

    // every edge or vertex of a closed mesh is hit by one of its triangles
    if (expected.group >= 0) begin
      group_hit = group_hit || out_data.commit;
      if (expected.group_last) begin
        groups_checked++;
        if (!group_hit) begin
          groups_missed++;
          report_failure(expected, $sformatf("watertight group %0d has no hit", expected.group));
        end
        group_hit = 1'b0;
      end
    end

    if (failed == failed_before) begin
      passed++;
    end
  endfunction

  initial begin
    forever begin
      @(negedge clk);
      if (rst_n && out_valid) begin
        if (pending.size() == 0) begin
          failed++;
          $display("MISMATCH output with no line in flight at cycle %0d", cycle);
        end else begin
          check_line(pending.pop_front());
        end
      end
    end
  end

  // SEQUENCE

  initial begin
    longint unsigned seed;
    int unsigned random_lines;
    int unsigned directed;
    seed = SEED;
    random_lines = RANDOM_LINES;
    passed = 0;
    failed = 0;
    groups_checked = 0;
    groups_missed = 0;
    group_hit = 1'b0;
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("lines=%d", random_lines));

    if (tri_layout() != IN_COUNT * 1000 + REF_COUNT) begin
      $fatal(1, "C model field layout %0d does not match the testbench", tri_layout());
    end
    tri_init(seed);
    directed = tri_directed_total();

    rst_n = 1'b0;
    in_valid = 1'b0;
    in_data = '0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    for (int unsigned i = 0; i < directed; i++) begin
      tri_load_directed(int'(i));
      send_line(i);
    end
    for (int unsigned i = 0; i < random_lines; i++) begin
      tri_load_random();
      send_line(directed + i);
    end
    in_valid = 1'b0;
    repeat (TRI_LAT + 4) @(negedge clk);

    if (pending.size() != 0) begin
      failed += pending.size();
      $display("MISMATCH %0d lines never came out", pending.size());
    end
    if (passed + failed != directed + random_lines) begin
      failed++;
      $display("MISMATCH %0d results for %0d lines", passed + failed, directed + random_lines);
    end
    tri_report();
    $display("tb_tri: %0d directed and %0d random lines, seed %0d, latency %0d", directed,
             random_lines, seed, TRI_LAT);
    $display("tb_tri: %0d watertight groups, %0d without a hit", groups_checked, groups_missed);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0 || passed == 0) begin
      $fatal(1, "tb_tri failed");
    end
    $finish;
  end

endmodule
