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

  localparam int RANDOM_CASES = 50_000;
  localparam int RESET_AT = 25_000;
  localparam longint unsigned SEED = 64'h0F0F_5EED_0000_0003;
  localparam int DRAIN_LIMIT = 100;

  logic clk;
  logic rst_n;
  logic in_valid;
  xform_in_t in_data;
  logic out_valid;
  xform_out_t out_data;
  logic obj_wr_valid;
  ray_wr_t obj_wr;

  int pending[$];
  int unsigned passed = 0;
  int unsigned failed = 0;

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
    forever #5 clk = ~clk;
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

  task automatic check_output();
    int id;
    int expected;
    ray_rec_t rec;
    bit ok;
    if (!out_valid) begin
      if (obj_wr_valid) begin
        fail(0, "object record without a result");
      end
      return;
    end
    if (pending.size() == 0) begin
      failed++;
      $display("UNEXPECTED output, slot %0d", out_data.slot);
      return;
    end
    id = pending.pop_front();
    expected = xf_case_result(id);
    ok = 1'b1;
    if (int'(out_data.result) != expected) begin
      fail(id, $sformatf("result %0d, expected %0d", out_data.result, expected));
      ok = 1'b0;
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
      ok = 1'b0;
    end
    if (obj_wr_valid !== (expected == int'(XF_ENTER))) begin
      fail(id, $sformatf("obj_wr_valid %0b", obj_wr_valid));
      ok = 1'b0;
    end
    if (expected == int'(XF_ENTER) && obj_wr_valid) begin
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
      if (obj_wr.slot !== out_data.slot || rec.tmin !== xf_case_tmin(
              id
          ) || rec.flags !== ray_flags_t'(xf_case_ray_flags(
              id
          )) || rec.mask !== 8'(xf_case_ray_mask(
              id
          )) || rec.inst_flags !== out_data.inst_flags) begin
        fail(id, "record fields differ");
        ok = 1'b0;
      end
    end
    if (ok) begin
      passed++;
    end
  endtask

  task automatic cycle(logic issue, int id);
    @(negedge clk);
    check_output();
    in_valid = issue;
    if (issue) begin
      in_data = case_input(id);
      pending.push_back(id);
    end else begin
      in_data = xform_in_t'({$urandom(), $urandom(), $urandom()});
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

    xform_report();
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
