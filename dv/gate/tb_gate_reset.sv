module tb_gate_reset;

  import xrt_pkg::*;

  localparam int RESET_CYCLES = 4;
  localparam int RUN_CYCLES = 32;
  localparam logic [APB_ADDR_W-1:0] ADDR_VERSION = 12'h008;
  localparam logic [31:0] VERSION = 32'h0001_0004;

  logic clk = 0;
  logic rst_n;
  logic ray_valid;
  logic ray_ready;
  ray_req_t ray;
  logic resume_valid;
  logic resume_ready;
  resume_t resume;
  logic resp_valid;
  logic resp_ready;
  resp_t resp;
  axi_req_t axi_req;
  axi_rsp_t axi_rsp;
  apb_req_t apb_req;
  apb_rsp_t apb_rsp;
  logic irq;

  int errors = 0;
  int cycle = 0;
  bit read_done = 0;

  always #1 clk = ~clk;

  xrt_top u_dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .ray_valid   (ray_valid),
      .ray_ready   (ray_ready),
      .ray         (ray),
      .resume_valid(resume_valid),
      .resume_ready(resume_ready),
      .resume      (resume),
      .resp_valid  (resp_valid),
      .resp_ready  (resp_ready),
      .resp        (resp),
      .axi_req     (axi_req),
      .axi_rsp     (axi_rsp),
      .apb_req     (apb_req),
      .apb_rsp     (apb_rsp),
      .irq         (irq)
  );

  // CONTROL OUTPUTS

  function automatic logic [10:0] controls();
    return {
      ray_ready,
      resume_ready,
      resp_valid,
      axi_req.aw_valid,
      axi_req.w_valid,
      axi_req.b_ready,
      axi_req.ar_valid,
      axi_req.r_ready,
      apb_rsp.pready,
      apb_rsp.pslverr,
      irq
    };
  endfunction

  localparam string NAMES[11] = '{
      "ray_ready",
      "resume_ready",
      "resp_valid",
      "aw_valid",
      "w_valid",
      "b_ready",
      "ar_valid",
      "r_ready",
      "PREADY",
      "PSLVERR",
      "irq"
  };

  function automatic void fail(string message);
    $display("ERROR: cycle %0d: %s", cycle, message);
    errors++;
  endfunction

  function automatic void check_known(string phase);
    logic [10:0] value = controls();
    for (int i = 0; i < 11; i++) begin
      if ($isunknown(value[10-i])) fail($sformatf("%s is unknown %s", NAMES[i], phase));
    end
  endfunction

  // Every valid and ready output and PREADY are low in reset. PSLVERR and
  // irq are only required to be known.
  function automatic void check_quiet();
    logic [10:0] value = controls();
    for (int i = 0; i < 9; i++) begin
      if (value[10-i] !== 1'b0) fail($sformatf("%s is %b in reset", NAMES[i], value[10-i]));
    end
  endfunction

  // STIMULUS
  // Every register starts unknown. Valid inputs are low and payloads are
  // unknown, so no output can be known by way of a payload.

  initial begin
    ray_valid = 0;
    ray = 'x;
    resume_valid = 0;
    resume = 'x;
    resp_ready = 1;
    axi_rsp = 'x;
    axi_rsp.aw_ready = 0;
    axi_rsp.w_ready = 0;
    axi_rsp.b_valid = 0;
    axi_rsp.ar_ready = 0;
    axi_rsp.r_valid = 0;
    apb_req = 'x;
    apb_req.psel = 0;
    apb_req.penable = 0;
    rst_n = 'x;

    #0.4 rst_n = 0;
    #0.2 check_quiet();
    check_known("as reset is asserted");

    repeat (RESET_CYCLES) begin
      @(negedge clk);
      cycle++;
      check_quiet();
      check_known("in reset");
    end

    rst_n = 1;

    // An APB read of VERSION, set up in the first cycle after reset
    apb_req.psel = 1;
    apb_req.penable = 0;
    apb_req.pwrite = 0;
    apb_req.paddr = ADDR_VERSION;
    apb_req.pstrb = '0;
    apb_req.pprot = '0;
    @(negedge clk);
    cycle++;
    check_known("in the first cycle after reset");
    apb_req.penable = 1;

    repeat (RUN_CYCLES) begin
      // sampled between the input change and the next rising edge
      #0.5;
      if (apb_req.penable && apb_rsp.pready === 1'b1) begin
        if (apb_rsp.pslverr !== 1'b0 || apb_rsp.prdata !== VERSION) begin
          fail($sformatf("VERSION read gave %h, PSLVERR %b", apb_rsp.prdata, apb_rsp.pslverr));
        end
        read_done = 1;
      end
      @(negedge clk);
      cycle++;
      check_known("after reset");
      if (read_done) begin
        apb_req.psel = 0;
        apb_req.penable = 0;
      end
    end
    if (!read_done) fail("the VERSION read was never completed");

    $display("cycles %0d, errors %0d", cycle, errors);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
