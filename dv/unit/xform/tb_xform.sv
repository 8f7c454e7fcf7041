// Checks xrt_xform results and object records against the C transform reference.
module tb_xform;
  import xrt_pkg::*;
  import xrt_fp_pkg::*;

  import "DPI-C" function void xform_seed(longint unsigned seed);
  import "DPI-C" function int xform_directed_count();
  import "DPI-C" function int xform_make_directed(int index);
  import "DPI-C" function int xform_make_random();
  import "DPI-C" function int unsigned xf_case_matrix(
    int id,
    int element
  );
  import "DPI-C" function int xf_case_motion(int id);
  import "DPI-C" function int unsigned xf_case_matrix1(
    int id,
    int element
  );
  import "DPI-C" function int unsigned xf_case_time(int id);
  import "DPI-C" function int unsigned xf_case_w0(int id);
  import "DPI-C" function int unsigned xf_case_root(int id);
  import "DPI-C" function int unsigned xf_case_inst_mask(int id);
  import "DPI-C" function int unsigned xf_case_inst_flags(int id);
  import "DPI-C" function int unsigned xf_case_user_id(int id);
  import "DPI-C" function int unsigned xf_case_inst_id(int id);
  import "DPI-C" function int unsigned xf_case_slot(int id);
  import "DPI-C" function int unsigned xf_case_origin(
    int id,
    int axis
  );
  import "DPI-C" function int unsigned xf_case_dir(
    int id,
    int axis
  );
  import "DPI-C" function int unsigned xf_case_tmin(int id);
  import "DPI-C" function int unsigned xf_case_ray_flags(int id);
  import "DPI-C" function int unsigned xf_case_ray_mask(int id);
  import "DPI-C" function int xf_case_result(int id);
  import "DPI-C" function string xf_case_name(int id);
  import "DPI-C" function int unsigned xf_case_object_origin(
    int id,
    int axis
  );
  import "DPI-C" function int unsigned xf_case_object_dir(
    int id,
    int axis
  );
  import "DPI-C" function longint unsigned xf_case_rcp(
    int id,
    int axis
  );
  import "DPI-C" function int xf_case_axes(int id);
  import "DPI-C" function int unsigned xf_case_shear_x(int id);
  import "DPI-C" function int unsigned xf_case_shear_y(int id);
  import "DPI-C" function longint unsigned xf_case_shear_z(int id);
  import "DPI-C" function void xform_report();
  import "DPI-C" function int xform_tie_count(int pattern);
  import "DPI-C" function int xform_motion_count(int result);

  localparam int RANDOM_CASES = 50_000;
  localparam int RESET_AT = 25_000;
  localparam longint unsigned SEED = 64'h0F0F_5EED_0000_0003;
  localparam int DRAIN_LIMIT = 100;
  localparam int PIPE_LATENCY = 25;  // in_valid to out_valid, motion and static alike
  localparam int RECORD_GAP = 2;  // out_valid to obj_wr_valid of an entered instance

  logic clk;
  logic rst_n;
  logic in_valid;
  xform_in_t in_data;
  logic out_valid;
  xform_out_t out_data;
  logic obj_wr_valid;
  ray_wr_t obj_wr;

  int pending[$];
  longint issued_at[$];
  longint now;
  int unsigned passed = 0;
  int unsigned failed = 0;
  int unsigned latency_checked[2] = '{0, 0};  // static, motion

  xrt_xform #(
      .CFG(XRT_CFG_DEFAULT)
  ) dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (in_valid),
      .in_data     (in_data),
      .out_valid   (out_valid),
      .out_data    (out_data),
      .obj_wr_valid(obj_wr_valid),
      .obj_wr      (obj_wr)
  );

  initial begin
    clk = 1'b0;
    now = 0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    now <= now + 1;
  end

  function automatic xform_in_t case_input(int id);
    xform_in_t value;
    value = '0;
    value.slot = slot_t'(xf_case_slot(id));
    for (int e = 0; e < 12; e++) begin
      value.inst.matrix[e] = xf_case_matrix(id, e);
    end
    value.inst.blas_root = xf_case_root(id);
    value.inst.mask = 8'(xf_case_inst_mask(id));
    value.inst.flags = 8'(xf_case_inst_flags(id));
    value.inst.user_id = USER_W'(xf_case_user_id(id));
    value.motion = xf_case_motion(id) != 0;
    for (int e = 0; e < 12; e++) begin
      value.matrix1[e] = xf_case_matrix1(id, e);
    end
    value.ray_time.ray_time = xf_case_time(id);
    value.ray_time.w0 = xf_case_w0(id);
    value.inst.reserved1 = 16'($urandom());
    value.inst.reserved2 = 8'($urandom());
    value.inst.reserved3 = $urandom();
    value.inst_id = INST_W'(xf_case_inst_id(id));
    for (int a = 0; a < 3; a++) begin
      value.origin[a] = xf_case_origin(id, a);
      value.dir[a] = xf_case_dir(id, a);
    end
    value.tmin  = xf_case_tmin(id);
    value.flags = ray_flags_t'(xf_case_ray_flags(id));
    value.mask  = 8'(xf_case_ray_mask(id));
    return value;
  endfunction

  task automatic fail(int id, string message);
    failed++;
    if (failed <= 20) begin
      $display("MISMATCH case %0d (%s): %s", id, xf_case_name(id), message);
    end
  endtask

  // The object record follows its result by RECORD_GAP cycles, so a result
  // leaves its case here and the record is checked when it is due.
  int record_ids[$];
  longint record_due[$];
  bit record_result_ok[$];

  task automatic check_record();
    int id;
    ray_rec_t rec;
    bit ok;
    if (record_due.size() == 0 || record_due[0] != now) begin
      if (obj_wr_valid) begin
        failed++;
        $display("UNEXPECTED object record, slot %0d", obj_wr.slot);
      end
      return;
    end
    id = record_ids.pop_front();
    ok = record_result_ok.pop_front();
    void'(record_due.pop_front());
    if (obj_wr_valid !== (xf_case_result(id) == int'(XF_ENTER))) begin
      fail(id, $sformatf("obj_wr_valid %0b", obj_wr_valid));
      ok = 1'b0;
    end
    if (xf_case_result(id) == int'(XF_ENTER) && obj_wr_valid) begin
      rec = obj_wr.rec;
      for (int a = 0; a < 3; a++) begin
        if (rec.origin[a] !== xf_case_object_origin(
                id, a
            ) || rec.dir[a] !== xf_case_object_dir(
                id, a
            ) || rec.rcp[a] !== xf_t'(xf_case_rcp(
                id, a
            ))) begin
          fail(id, $sformatf(
               "axis %0d origin %h dir %h rcp %h, expected %h %h %h",
               a,
               rec.origin[a],
               rec.dir[a],
               rec.rcp[a],
               xf_case_object_origin(
                   id, a
               ),
               xf_case_object_dir(
                   id, a
               ),
               xf_case_rcp(
                   id, a
               )
               ));
          ok = 1'b0;
        end
      end
      if (int'({rec.kz, rec.ky, rec.kx}) != xf_case_axes(
              id
          ) || rec.shear_x !== xf_case_shear_x(
              id
          ) || rec.shear_y !== xf_case_shear_y(
              id
          ) || rec.shear_z !== xf_t'(xf_case_shear_z(
              id
          ))) begin
        fail(id, $sformatf("axes or shear differ: %h %h %h", rec.shear_x, rec.shear_y, rec.shear_z
             ));
        ok = 1'b0;
      end
      if (obj_wr.slot !== slot_t'(xf_case_slot(
              id
          )) || rec.tmin !== xf_case_tmin(
              id
          ) || rec.flags !== ray_flags_t'(xf_case_ray_flags(
              id
          )) || rec.mask !== 8'(xf_case_ray_mask(
              id
          )) || rec.inst_flags !== 8'(xf_case_inst_flags(
              id
          ))) begin
        fail(id, "record fields differ");
        ok = 1'b0;
      end
    end
    if (ok) begin
      passed++;
    end
  endtask

  task automatic check_result();
    int id;
    int expected;
    longint latency;
    bit result_ok;
    if (!out_valid) begin
      return;
    end
    if (pending.size() == 0) begin
      failed++;
      $display("UNEXPECTED output, slot %0d", out_data.slot);
      return;
    end
    id = pending.pop_front();
    latency = now - issued_at.pop_front();
    expected = xf_case_result(id);
    result_ok = 1'b1;
    if (latency != longint'(PIPE_LATENCY)) begin
      fail(id, $sformatf(
           "%s record out after %0d cycles, expected %0d",
           xf_case_motion(
               id
           ) != 0 ? "motion" : "static",
           latency,
           PIPE_LATENCY
           ));
      result_ok = 1'b0;
    end else begin
      latency_checked[xf_case_motion(id)!=0]++;
    end
    if (int'(out_data.result) != expected) begin
      fail(id, $sformatf("result %0d, expected %0d", out_data.result, expected));
      result_ok = 1'b0;
    end
    if (out_data.slot !== slot_t'(xf_case_slot(
            id
        )) || out_data.blas_root !== xf_case_root(
            id
        ) || out_data.inst_id !== INST_W'(xf_case_inst_id(
            id
        )) || out_data.user_id !== USER_W'(xf_case_user_id(
            id
        )) || out_data.inst_flags !== 8'(xf_case_inst_flags(
            id
        ))) begin
      fail(id, "result fields differ");
      result_ok = 1'b0;
    end
    record_ids.push_back(id);
    record_due.push_back(now + longint'(RECORD_GAP));
    record_result_ok.push_back(result_ok);
  endtask

  task automatic cycle(logic issue, int id);
    logic [$bits(xform_in_t)+31:0] noise;
    @(negedge clk);
    check_record();
    check_result();
    in_valid = issue;
    if (issue) begin
      in_data = case_input(id);
      pending.push_back(id);
      issued_at.push_back(now);
    end else begin
      for (int b = 0; b < $bits(xform_in_t); b += 32) begin
        noise[b+:32] = $urandom();
      end
      in_data = xform_in_t'(noise[$bits(xform_in_t)-1:0]);
    end
  endtask

  initial begin
    int drain;
    xform_seed(SEED);
    in_valid = 1'b0;
    in_data  = '0;
    rst_n    = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    for (int i = 0; i < xform_directed_count(); i++) begin
      cycle(1'b1, xform_make_directed(i));
    end

    for (int i = 0; i < RANDOM_CASES; i++) begin
      if (i == RESET_AT) begin
        @(negedge clk);
        in_valid = 1'b0;
        rst_n = 1'b0;
        repeat (2) begin
          @(negedge clk);
          if (out_valid || obj_wr_valid) begin
            failed++;
            $display("output valid in reset");
          end
        end
        pending.delete();
        issued_at.delete();
        record_ids.delete();
        record_due.delete();
        record_result_ok.delete();
        rst_n = 1'b1;
      end
      while ($urandom_range(
          7
      ) == 0) begin
        cycle(1'b0, 0);
      end
      cycle(1'b1, xform_make_random());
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
    if (record_ids.size() != 0) begin
      failed += record_ids.size();
      $display("%0d object records never checked", record_ids.size());
    end

    xform_report();
    $display("latency %0d cycles checked on %0d static and %0d motion records", PIPE_LATENCY,
             latency_checked[0], latency_checked[1]);
    if (latency_checked[0] < 1000 || latency_checked[1] < 1000) begin
      failed++;
      $display("too few records of one kind");
    end
    for (int result = 0; result < 3; result++) begin
      if (xform_motion_count(result) < 100) begin
        failed++;
        $display("too few motion records with result %0d", result);
      end
    end
    for (int pattern = 0; pattern < 4; pattern++) begin
      if (xform_tie_count(pattern) < 10) begin
        failed++;
        $display("too few major axis ties of pattern %0d", pattern);
      end
    end
    $display("xform: %0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "transform mismatches");
    end
    $finish;
  end

endmodule
