// Random pushes and pops on many rays, checked against a queue per ray.
module tb_stack;
  import xrt_pkg::*;

  localparam xrt_cfg_t CFG = XRT_CFG_DEFAULT;
  localparam int SLOTS = CFG.num_slots;
  localparam int RING = CFG.ring_depth;
  localparam int LATENCY = 2;  // op to response, in cycles
  localparam int OPS = 200_000;
  localparam int ACTIVE_SLOTS = 24;  // few rays, so stacks grow deep

  logic clk;
  logic rst_n;
  logic op_valid;
  stack_op_t op;
  logic rsp_valid;
  stack_rsp_t rsp;
  logic [SLOTS-1:0] slot_axi_busy;
  logic err_valid;
  err_event_t err;

  xrt_stack #(
      .CFG(CFG)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .op_valid     (op_valid),
      .op           (op),
      .rsp_valid    (rsp_valid),
      .rsp          (rsp),
      .slot_axi_busy(slot_axi_busy),
      .err_valid    (err_valid),
      .err          (err)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // MODEL
  child_ref_t model[SLOTS][$];
  // expected response by cycles to go, checked before an operation is drawn
  stack_rsp_t expected[LATENCY];
  logic expected_valid[LATENCY];
  int last_slot;
  int unsigned errors = 0;
  int unsigned pops = 0;
  int unsigned max_depth = 0;

  task automatic fail(string text);
    errors++;
    if (errors <= 20) begin
      $display("ERROR at %0t: %s", $time, text);
    end
  endtask

  // Checks the response due this cycle and ages the rest.
  task automatic check_response();
    if (rsp_valid !== expected_valid[0]) begin
      fail($sformatf("rsp_valid %b, expected %b", rsp_valid, expected_valid[0]));
    end else if (rsp_valid && (rsp !== expected[0])) begin
      fail($sformatf("slot %0d popped %h, expected %h", rsp.slot, rsp.entry, expected[0].entry));
    end
    if (slot_axi_busy !== '0 || err_valid !== 1'b0) begin
      fail("spill outputs active without spill traffic");
    end
    for (int i = 0; i < LATENCY - 1; i++) begin
      expected[i] = expected[i+1];
      expected_valid[i] = expected_valid[i+1];
    end
    expected_valid[LATENCY-1] = 1'b0;
    expected[LATENCY-1] = '0;
  endtask

  // Draws one legal operation for a slot that has none in flight.
  task automatic draw_op(output stack_op_t drawn, output logic drawn_valid);
    int slot;
    int depth;
    int room;
    drawn = '0;
    drawn_valid = ($urandom_range(0, 9) != 0);
    if (!drawn_valid) begin
      return;
    end
    do begin
      slot = $urandom_range(0, ACTIVE_SLOTS - 1) * (SLOTS / ACTIVE_SLOTS);
    end while (slot == last_slot);
    depth = model[slot].size();
    room = RING - depth;
    drawn.slot = slot_t'(slot);
    drawn.depth = DEPTH_W'(depth);
    drawn.push_count = 2'($urandom_range(0, (room < 3) ? room : 3));
    // pops a little less often than pushes while shallow
    drawn.pop = ((depth + int'(drawn.push_count)) > 0) &&
        ($urandom_range(0, 99) < ((depth > RING / 2) ? 70 : 45));
    if ((drawn.push_count == 0) && !drawn.pop) begin
      drawn.push_count = (room > 0) ? 2'd1 : 2'd0;
      drawn.pop = (room == 0);
    end
    for (int k = 0; k < 3; k++) begin
      drawn.push[k] = $urandom();
    end
  endtask

  task automatic apply_model(stack_op_t applied);
    int slot;
    slot = int'(applied.slot);
    for (int k = 0; k < int'(applied.push_count); k++) begin
      model[slot].push_back(applied.push[k]);
    end
    if (model[slot].size() > max_depth) begin
      max_depth = model[slot].size();
    end
    if (applied.pop) begin
      expected_valid[LATENCY-1]  = 1'b1;
      expected[LATENCY-1].slot   = applied.slot;
      expected[LATENCY-1].popped = 1'b1;
      expected[LATENCY-1].entry  = model[slot].pop_back();
      pops++;
    end
  endtask

  initial begin
    stack_op_t drawn;
    logic drawn_valid;
    rst_n = 1'b0;
    op_valid = 1'b0;
    op = '0;
    last_slot = -1;
    for (int i = 0; i < LATENCY; i++) begin
      expected_valid[i] = 1'b0;
      expected[i] = '0;
    end
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;

    for (int n = 0; n < OPS; n++) begin
      @(negedge clk);
      check_response();
      draw_op(drawn, drawn_valid);
      op_valid = drawn_valid;
      op = drawn;
      if (drawn_valid) begin
        apply_model(drawn);
        last_slot = int'(drawn.slot);
      end else begin
        last_slot = -1;
      end
    end

    @(negedge clk);
    op_valid = 1'b0;
    repeat (LATENCY + 1) begin
      check_response();
      @(negedge clk);
    end

    if (pops < OPS / 4 || max_depth != RING) begin
      fail($sformatf("weak run: %0d pops, deepest stack %0d", pops, max_depth));
    end
    if (errors == 0) begin
      $display("PASS tb_stack: %0d operations, %0d pops, deepest stack %0d", OPS, pops, max_depth);
    end else begin
      $display("FAIL tb_stack: %0d errors", errors);
      $fatal(1);
    end
    $finish;
  end

endmodule
