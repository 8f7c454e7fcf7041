// Checks xrt_ctrl against a register model written from the register map.
module tb_ctrl;
  import xrt_pkg::*;

  localparam xrt_cfg_t CFG = XRT_CFG_DEFAULT;
  localparam int LOG_DEPTH = 32;  // error log entries in the register map
  localparam int NUM_PERF = 10;
  localparam int NUM_CODES = 17;
  localparam int CODE_BAD_TIME = 16;
  localparam logic [31:0] VERSION_VALUE = 32'h0001_0004;
  localparam int BIN_CLAIM_W = $clog2(CFG.bin_depth + 1);
  localparam logic [31:0] BIN_CTRL_RESET = 32'h0000_0401;  // MODE CELL, CELL_EXP 4
  localparam logic [31:0] BIN_SKIP_RESET_VALUE = 32'h0000_000F;

  // REGISTER MAP

  localparam logic [11:0] CTRL = 12'h000;
  localparam logic [11:0] STATUS = 12'h004;
  localparam logic [11:0] VERSION = 12'h008;
  localparam logic [11:0] WINDOW_BASE_LO = 12'h010;
  localparam logic [11:0] WINDOW_BASE_HI = 12'h014;
  localparam logic [11:0] WINDOW_LIMIT_LO = 12'h018;
  localparam logic [11:0] WINDOW_LIMIT_HI = 12'h01C;
  localparam logic [11:0] SPILL_BASE_LO = 12'h020;
  localparam logic [11:0] SPILL_BASE_HI = 12'h024;
  localparam logic [11:0] VISIT_LIMIT = 12'h028;
  localparam logic [11:0] IRQ_ENABLE = 12'h030;
  localparam logic [11:0] IRQ_STATUS = 12'h034;
  localparam logic [11:0] ERR_COUNT = 12'h040;
  localparam logic [11:0] LOG_STATUS = 12'h080;
  localparam logic [11:0] LOG_HEAD0 = 12'h084;
  localparam logic [11:0] LOG_HEAD1 = 12'h088;
  localparam logic [11:0] ERR_COUNT_TIME = 12'h090;
  localparam logic [11:0] BIN_CTRL = 12'h0A0;
  localparam logic [11:0] BIN_SKIP = 12'h0A4;
  localparam logic [11:0] PERF = 12'h0C0;
  localparam logic [11:0] PERF_BIN_RAYS = 12'h0E0;
  localparam logic [11:0] PERF_BIN_TURNS = 12'h0E4;
  localparam logic [11:0] GAP_ADDRESSES[7] = '{
      12'h08C,
      12'h094,
      12'h098,
      12'h09C,
      12'h0A8,
      12'h0BC,
      12'h0E8
  };

  logic [11:0] mapped[$];

  initial begin
    mapped = '{
        CTRL,
        STATUS,
        VERSION,
        WINDOW_BASE_LO,
        WINDOW_BASE_HI,
        WINDOW_LIMIT_LO,
        WINDOW_LIMIT_HI,
        SPILL_BASE_LO,
        SPILL_BASE_HI,
        VISIT_LIMIT,
        IRQ_ENABLE,
        IRQ_STATUS,
        LOG_STATUS,
        LOG_HEAD0,
        LOG_HEAD1,
        ERR_COUNT_TIME,
        BIN_CTRL,
        BIN_SKIP
    };
    for (int c = 0; c < 16; c++) mapped.push_back(ERR_COUNT + 12'(4 * c));
    for (int p = 0; p < NUM_PERF; p++) mapped.push_back(PERF + 12'(4 * p));
  end

  // DUT

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  apb_req_t apb_req;
  apb_rsp_t apb_rsp;
  regs_t regs;
  bin_regs_t bin_regs;
  logic invalidate;
  logic idle;
  logic ray_accept;
  logic [SLOT_W:0] slots_in_use;
  logic [BIN_CLAIM_W-1:0] bin_claimed;
  logic [2:0] err_valid;
  err_event_t [2:0] err;
  perf_t perf;
  logic irq;

  always #5 clk = !clk;

  xrt_ctrl #(
      .CFG(CFG)
  ) dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .apb_req     (apb_req),
      .apb_rsp     (apb_rsp),
      .regs        (regs),
      .bin_regs    (bin_regs),
      .invalidate  (invalidate),
      .idle        (idle),
      .ray_accept  (ray_accept),
      .slots_in_use(slots_in_use),
      .bin_claimed (bin_claimed),
      .err_valid   (err_valid),
      .err         (err),
      .perf        (perf),
      .irq         (irq)
  );

  // CHECK BOOKKEEPING

  int errors = 0;
  int checks = 0;
  int reads_checked = 0;
  int errors_seen = 0;

  task automatic check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      $display("%0t ERROR %s", $time, what);
      if (errors > 20) $fatal(1, "too many errors");
    end
  endtask

  // REGISTER MODEL

  bit m_enable;
  logic [31:0] m_rw[logic [11:0]];  // read values of the read-write registers
  bit m_irq_enable;
  longint unsigned m_err_count[NUM_CODES];
  int unsigned m_perf[NUM_PERF];
  int unsigned m_dropped;
  err_event_t m_log[$];
  logic [LINE_W:0] m_lines;
  logic [LINE_W:0] m_lines_next;  // the window size follows the registers two cycles later
  bit m_invalidate;
  bit m_irq;
  logic [31:0] m_exp_rdata;
  bit m_exp_err;
  bit m_pop_ok;

  function automatic logic [31:0] rw_mask(logic [11:0] addr);
    case (addr)
      CTRL: return 32'h1;
      WINDOW_BASE_LO, WINDOW_LIMIT_LO: return 32'hFFFF_FF80;
      SPILL_BASE_LO: return 32'hFFFF_FC00;
      WINDOW_BASE_HI, WINDOW_LIMIT_HI, SPILL_BASE_HI: return 32'h0000_FFFF;
      VISIT_LIMIT: return 32'h00FF_FFFF;
      BIN_CTRL: return 32'h0000_FF03;
      BIN_SKIP: return 32'h0000_000F;
      IRQ_ENABLE: return 32'h1;
      default: return 32'h0;
    endcase
  endfunction

  function automatic bit is_mapped(logic [11:0] addr);
    foreach (mapped[i]) if (mapped[i] == addr) return 1'b1;
    return 1'b0;
  endfunction

  // Code of an error counter address, or -1
  function automatic int counter_code(logic [11:0] addr);
    if (addr == ERR_COUNT_TIME) return CODE_BAD_TIME;
    if (addr >= ERR_COUNT && addr < ERR_COUNT + 64 && addr[1:0] == 2'b00)
      return (int'(addr) - int'(ERR_COUNT)) / 4;
    return -1;
  endfunction

  function automatic bit is_idle_only(logic [11:0] addr);
    return addr inside {WINDOW_BASE_LO, WINDOW_BASE_HI, WINDOW_LIMIT_LO, WINDOW_LIMIT_HI,
                        SPILL_BASE_LO, SPILL_BASE_HI};
  endfunction

  function automatic logic [47:0] address_of(logic [11:0] lo, logic [11:0] hi);
    return {m_rw[hi][15:0], m_rw[lo]};
  endfunction

  function automatic logic [LINE_W:0] lines_of(logic [47:0] base, logic [47:0] limit);
    longint unsigned lines;
    if (limit <= base) return '0;
    lines = (64'(limit) - 64'(base)) / 128;
    if (lines > (64'd1 << LINE_W)) lines = 64'd1 << LINE_W;
    return (LINE_W + 1)'(lines);
  endfunction

  function automatic void model_reset();
    m_enable = 1'b1;
    foreach (mapped[i]) m_rw[mapped[i]] = '0;
    m_rw[CTRL] = 32'h1;
    m_rw[VISIT_LIMIT] = 32'd4096;
    m_rw[BIN_CTRL] = BIN_CTRL_RESET;
    m_rw[BIN_SKIP] = BIN_SKIP_RESET_VALUE;
    m_irq_enable = 1'b0;
    foreach (m_err_count[c]) m_err_count[c] = 0;
    foreach (m_perf[p]) m_perf[p] = 0;
    m_dropped = 0;
    m_log.delete();
    m_lines = '0;
    m_lines_next = '0;
    m_invalidate = 1'b0;
    m_irq = 1'b0;
    m_pop_ok = 1'b0;
  endfunction

  function automatic logic [31:0] model_read(logic [11:0] addr);
    if (!is_mapped(addr)) return '0;
    if (rw_mask(addr) != 0) return m_rw[addr];
    if (counter_code(addr) >= 0) begin
      int code = counter_code(addr);
      return code < 2 ? 32'd0 : 32'(m_err_count[code]);
    end
    if (addr >= PERF && addr < PERF + 4 * NUM_PERF) return m_perf[(int'(addr)-int'(PERF))/4];
    case (addr)
      STATUS: return {7'b0, slots_in_use, 2'b0, 10'(bin_claimed), 3'b0, unit_idle()};
      VERSION: return VERSION_VALUE;
      IRQ_STATUS: return {31'b0, m_log.size() != 0};
      LOG_STATUS: return {16'(m_dropped), 10'b0, 6'(m_log.size())};
      LOG_HEAD0:
      return m_log.size() == 0 ? 32'd0 :
          {1'b1, 2'b0, 5'(m_log[0].code), m_log[0].slot, m_log[0].tag};
      LOG_HEAD1: return m_log.size() == 0 ? 32'd0 : m_log[0].info;
      default: return '0;
    endcase
  endfunction

  function automatic bit unit_idle();
    return idle && bin_claimed == 0;
  endfunction

  // One clock edge of the model, from the inputs the DUT samples at that edge.
  function automatic void model_step();
    bit setup = apb_req.psel && !apb_req.penable;
    bit access = apb_req.psel && apb_req.penable;
    bit write = access && apb_req.pwrite && !m_exp_err;
    logic [11:0] addr = apb_req.paddr;
    logic [31:0] data = apb_req.pwdata;
    logic [3:0] strb = apb_req.pstrb;
    bit pop = access && !apb_req.pwrite && m_pop_ok;
    int space = LOG_DEPTH - m_log.size();
    int taken = 0;
    logic [47:0] base = address_of(WINDOW_BASE_LO, WINDOW_BASE_HI);
    logic [47:0] limit = address_of(WINDOW_LIMIT_LO, WINDOW_LIMIT_HI);

    // registered outputs computed from the state before the edge
    m_irq = m_irq_enable && m_log.size() != 0;
    m_lines = m_lines_next;
    m_lines_next = lines_of(base, limit);
    m_invalidate = write && addr == CTRL && strb[0] && data[1];

    if (setup) begin
      m_exp_rdata = apb_req.pwrite ? 32'd0 : model_read(addr);
      m_exp_err = !is_mapped(addr) || (apb_req.pwrite && (!unit_idle() || ray_accept) && (
                                       is_idle_only(addr) || (addr == CTRL && strb[0] && data[1])));
      m_pop_ok = !apb_req.pwrite && addr == LOG_HEAD1 && m_log.size() != 0;
    end

    // writes
    if (write) begin
      if (rw_mask(addr) != 0) begin
        logic [31:0] value = m_rw[addr];
        for (int b = 0; b < 4; b++) if (strb[b]) value[8*b+:8] = data[8*b+:8];
        m_rw[addr] = value & rw_mask(addr);
        if (addr == CTRL) m_enable = m_rw[CTRL][0];
        if (addr == IRQ_ENABLE) m_irq_enable = m_rw[IRQ_ENABLE][0];
      end
      if (counter_code(addr) >= 0) m_err_count[counter_code(addr)] = 0;
      if (addr >= PERF && addr < PERF + 4 * NUM_PERF) m_perf[(int'(addr)-int'(PERF))/4] = 0;
      if (addr == LOG_STATUS) m_dropped = 0;
    end

    // events
    for (int i = 0; i < 3; i++) begin
      if (err_valid[i]) begin
        int code = int'(err[i].code);
        if (code >= 2 && m_err_count[code] < 64'hFFFF_FFFF) m_err_count[code]++;
        if (taken < space) begin
          m_log.push_back(err[i]);
          taken++;
        end else if (m_dropped < 16'hFFFF) begin
          m_dropped++;
        end
      end
    end
    if (pop) void'(m_log.pop_front());

    // performance counters
    m_perf[0]++;
    if (perf.ray_accepted) m_perf[1]++;
    if (perf.ray_retired) m_perf[2]++;
    if (perf.visit_box) m_perf[3]++;
    if (perf.visit_tri) m_perf[4]++;
    if (perf.visit_xform) m_perf[5]++;
    if (perf.cache_hit) m_perf[6]++;
    if (perf.cache_miss) m_perf[7]++;
    if (perf.bin_written) m_perf[8]++;
    if (perf.bin_turn) m_perf[9]++;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) model_reset();
    else model_step();
  end

  // OUTPUT CHECKS

  bit running = 1'b0;

  always @(posedge clk or negedge rst_n) running <= rst_n;

  always @(negedge clk) begin
    if (!running) begin
      check(!apb_rsp.pready && !irq && !invalidate, "outputs active in reset");
    end else begin
      check(apb_rsp.pready, "PREADY low out of reset");
      check(regs.enable == m_enable, "regs.enable");
      check(regs.window_base == address_of(WINDOW_BASE_LO, WINDOW_BASE_HI), "regs.window_base");
      check(regs.spill_base == address_of(SPILL_BASE_LO, SPILL_BASE_HI), "regs.spill_base");
      check(regs.visit_limit == m_rw[VISIT_LIMIT][VISIT_W-1:0], "regs.visit_limit");
      check(
          bin_regs.mode == m_rw[BIN_CTRL][1:0] && bin_regs.cell_exp == m_rw[BIN_CTRL][15:8] &&
                bin_regs.skip == m_rw[BIN_SKIP][3:0],
          $sformatf(
          "bin_regs %p, expected BIN_CTRL %08h BIN_SKIP %08h",
          bin_regs,
          m_rw[BIN_CTRL],
          m_rw[BIN_SKIP]
          ));
      check(regs.window_lines == m_lines, $sformatf(
            "regs.window_lines %0h, expected %0h", regs.window_lines, m_lines));
      check(invalidate == m_invalidate, "invalidate pulse");
      check(irq == m_irq, "irq");
    end
  end

  // APB DRIVER

  task automatic apb_idle();
    @(negedge clk);
    apb_req.psel = 1'b0;
    apb_req.penable = 1'b0;
  endtask

  task automatic apb_xfer(input bit write, input logic [11:0] addr, input logic [31:0] data,
                          input logic [3:0] strb, output logic [31:0] rdata, output bit slverr);
    @(negedge clk);
    apb_req.psel = 1'b1;
    apb_req.penable = 1'b0;
    apb_req.pwrite = write;
    apb_req.paddr = addr;
    apb_req.pwdata = data;
    apb_req.pstrb = write ? strb : 4'b0;
    apb_req.pprot = 3'($urandom);
    @(negedge clk);
    apb_req.penable = 1'b1;
    #1;
    rdata  = apb_rsp.prdata;
    slverr = apb_rsp.pslverr;
    check(apb_rsp.pready, "PREADY low in the access phase");
    check(slverr == m_exp_err, $sformatf(
          "PSLVERR at %03h is %0d, expected %0d", addr, slverr, m_exp_err));
    if (!write) begin
      check(rdata == m_exp_rdata, $sformatf(
            "read %03h = %08h, expected %08h", addr, rdata, m_exp_rdata));
      reads_checked++;
    end
    if (slverr) errors_seen++;
    @(posedge clk);
    #1;
    apb_req.psel = 1'b0;
    apb_req.penable = 1'b0;
  endtask

  task automatic apb_write(input logic [11:0] addr, input logic [31:0] data,
                           input logic [3:0] strb = 4'hF);
    logic [31:0] rdata;
    bit slverr;
    apb_xfer(1'b1, addr, data, strb, rdata, slverr);
  endtask

  task automatic apb_read(input logic [11:0] addr, output logic [31:0] rdata);
    bit slverr;
    apb_xfer(1'b0, addr, '0, '0, rdata, slverr);
  endtask

  task automatic read_all();
    logic [31:0] rdata;
    foreach (mapped[i]) if (mapped[i] != LOG_HEAD1) apb_read(mapped[i], rdata);
  endtask

  // EVENT AND PERFORMANCE STIMULUS

  int event_percent = 0;  // chance of each event slot per cycle
  int perf_percent = 0;
  int busy_percent = 0;
  int accept_percent = 0;
  int bin_percent = 0;  // chance of claimed bin buffer entries in a cycle
  int bin_force = -1;  // claimed entries of every cycle when set
  perf_t perf_inject[$];  // events of single cycles, ahead of random ones
  int event_code = -1;  // every event has this code when set
  err_event_t inject[$];  // single events on port 0, one a cycle, ahead of random ones

  always @(negedge clk) begin
    for (int i = 0; i < 3; i++) begin
      err_valid[i] = ($urandom % 100) < event_percent;
      err[i].code  = status_e'(event_code >= 0 ? event_code : 2 + $urandom % (NUM_CODES - 2));
      err[i].slot  = 8'($urandom);
      err[i].tag   = 16'($urandom);
      err[i].info  = $urandom;
    end
    if (inject.size() != 0) begin
      err_valid = 3'b001;
      err[0] = inject.pop_front();
    end
    perf = perf_t'($urandom) & {$bits(perf_t) {($urandom % 100) < perf_percent}};
    idle = ($urandom % 100) >= busy_percent;
    slots_in_use = idle ? '0 : 9'(1 + $urandom % 256);
    // mostly up to the buffer depth, sometimes any value of the port
    if (($urandom % 100) >= bin_percent) bin_claimed = '0;
    else if ($urandom % 4 == 0) bin_claimed = BIN_CLAIM_W'($urandom) | BIN_CLAIM_W'(1);
    else bin_claimed = BIN_CLAIM_W'(1 + $urandom % CFG.bin_depth);
    if (bin_force >= 0) bin_claimed = BIN_CLAIM_W'(bin_force);
    if (perf_inject.size() != 0) perf = perf_inject.pop_front();
    ray_accept = ($urandom % 100) < accept_percent;
  end

  task automatic cycles(input int count);
    repeat (count) @(negedge clk);
  endtask

  // TEST SEQUENCES

  task automatic test_reset_values();
    logic [31:0] rdata;
    $display("reset values");
    apb_read(CTRL, rdata);
    check(rdata == 32'h1, "CTRL reset value");
    apb_read(VERSION, rdata);
    check(rdata == 32'h0001_0004, "VERSION value");
    apb_read(VISIT_LIMIT, rdata);
    check(rdata == 32'd4096, "VISIT_LIMIT reset value");
    apb_read(BIN_CTRL, rdata);
    check(rdata == BIN_CTRL_RESET, $sformatf("BIN_CTRL reset value %08h", rdata));
    apb_read(BIN_SKIP, rdata);
    check(rdata == BIN_SKIP_RESET_VALUE, $sformatf("BIN_SKIP reset value %08h", rdata));
    foreach (mapped[i]) begin
      if (!(mapped[i] inside {CTRL, VERSION, VISIT_LIMIT, STATUS, PERF, BIN_CTRL, BIN_SKIP})) begin
        apb_read(mapped[i], rdata);
        check(rdata == 32'd0, $sformatf("reset value of %03h", mapped[i]));
      end
    end
  endtask

  task automatic test_access_types();
    logic [31:0] rdata;
    $display("access types and byte strobes");
    idle_hold(1'b1);
    foreach (mapped[i]) begin
      apb_write(mapped[i], 32'hFFFF_FFFD);
      apb_read(mapped[i], rdata);
      apb_write(mapped[i], 32'h0000_0000);
      apb_read(mapped[i], rdata);
    end
    repeat (300) begin
      logic [11:0] addr = mapped[$urandom%mapped.size()];
      apb_write(addr, $urandom, 4'($urandom));
      apb_read(addr, rdata);
    end
    apb_write(CTRL, 32'h1);
  endtask

  task automatic test_unmapped();
    logic [31:0] rdata;
    int tried = 0;
    $display("unmapped addresses");
    while (tried < 200) begin
      logic [11:0] addr = 12'($urandom);
      if (tried < 40) addr = 12'(tried * 4 + 12'h0E8);
      if (is_mapped(addr)) continue;
      tried++;
      if ($urandom % 2 == 1) apb_write(addr, $urandom);
      else apb_read(addr, rdata);
    end
    apb_read(12'h001, rdata);
    apb_read(12'h00C, rdata);
    apb_read(12'h02C, rdata);

    // the gaps around ERR_COUNT_TIME
    foreach (GAP_ADDRESSES[i]) begin
      bit slverr;
      apb_xfer(1'b0, GAP_ADDRESSES[i], '0, '0, rdata, slverr);
      check(slverr && rdata == 32'd0, $sformatf("%03h is unmapped", GAP_ADDRESSES[i]));
      apb_xfer(1'b1, GAP_ADDRESSES[i], 32'hFFFF_FFFF, 4'hF, rdata, slverr);
      check(slverr, $sformatf("write to %03h is refused", GAP_ADDRESSES[i]));
    end
    apb_read(12'h091, rdata);
  endtask

  task automatic idle_hold(input bit value);
    busy_percent = value ? 0 : 100;
    cycles(2);
  endtask

  task automatic test_idle_only();
    logic [31:0] rdata;
    $display("idle-only registers");
    idle_hold(1'b1);
    apb_write(WINDOW_BASE_LO, 32'h1234_5680);
    apb_write(WINDOW_LIMIT_LO, 32'h2234_5680);
    apb_write(SPILL_BASE_LO, 32'h0000_4400);
    idle_hold(1'b0);
    foreach (mapped[i]) begin
      if (is_idle_only(mapped[i])) begin
        apb_write(mapped[i], 32'hDEAD_BEEF);
        apb_read(mapped[i], rdata);
      end
    end
    apb_write(CTRL, 32'h2);  // invalidate while busy: refused, ENABLE kept
    apb_read(CTRL, rdata);
    check(rdata == 32'h1, "CTRL changed by a refused write");
    apb_write(CTRL, 32'h2, 4'b0010);  // strobe excludes the bit
    apb_write(CTRL, 32'h0);  // ENABLE is not idle-only
    apb_write(CTRL, 32'h1);
    apb_write(VISIT_LIMIT, 32'h0000_0100);
    idle_hold(1'b1);
    apb_write(CTRL, 32'h3);
    apb_write(CTRL, 32'h2);
    apb_write(CTRL, 32'h1);
    repeat (100) begin
      logic [11:0] addr = mapped[$urandom%mapped.size()];
      busy_percent = 50;
      bin_percent  = 30;
      if ($urandom % 3 == 0) addr = CTRL;
      apb_write(addr, $urandom, 4'($urandom));
    end
    bin_percent = 0;

    // idle, but a ray is accepted in the setup cycle
    busy_percent = 0;
    accept_percent = 50;
    repeat (100) begin
      logic [11:0] addr = mapped[$urandom%mapped.size()];
      if ($urandom % 3 == 0) addr = CTRL;
      apb_write(addr, $urandom, 4'($urandom));
    end
    accept_percent = 0;
    idle_hold(1'b1);
    apb_write(CTRL, 32'h1);
  endtask

  task automatic test_window_lines();
    logic [47:0] base;
    logic [47:0] limit;
    $display("window size");
    idle_hold(1'b1);
    repeat (200) begin
      case ($urandom % 5)
        0: begin  // limit below or at the base
          base  = {16'($urandom), $urandom};
          limit = base - 48'($urandom % 4096);
        end
        1: begin  // huge window
          base  = 48'($urandom);
          limit = {16'hFFFF, $urandom};
        end
        2: begin  // difference crossing the 32-bit boundary
          base  = {16'h0001, 32'hFFFF_FF80};
          limit = {16'h0002, 32'($urandom)};
        end
        default: begin
          base  = {16'($urandom), $urandom};
          limit = base + 48'($urandom % (1 << 20));
        end
      endcase
      apb_write(WINDOW_BASE_LO, base[31:0], 4'($urandom) | 4'h1);
      apb_write(WINDOW_BASE_HI, 32'(base[47:32]));
      apb_write(WINDOW_LIMIT_LO, limit[31:0]);
      apb_write(WINDOW_LIMIT_HI, 32'(limit[47:32]), 4'($urandom));
      cycles(2);
    end
    apb_write(WINDOW_BASE_LO, 0);
    apb_write(WINDOW_BASE_HI, 0);
    apb_write(WINDOW_LIMIT_LO, 32'h8000_0000);
    apb_write(WINDOW_LIMIT_HI, 32'h0000_0020);
    cycles(3);
    check(m_lines == {1'b1, 30'b0}, "window of 2^45 bytes is clamped to 2^30 lines");
  endtask

  task automatic test_log();
    logic [31:0] rdata;
    $display("error log, counters and irq");
    apb_write(IRQ_ENABLE, 32'h1);
    event_percent = 30;
    cycles(40);
    event_percent = 0;
    read_all();
    // pop in order, interleaved with new events
    event_percent = 5;
    repeat (60) begin
      apb_read(LOG_HEAD0, rdata);
      apb_read(LOG_HEAD1, rdata);
    end
    event_percent = 0;
    cycles(2);
    while (m_log.size() != 0) apb_read(LOG_HEAD1, rdata);
    apb_read(LOG_HEAD1, rdata);
    apb_read(LOG_HEAD0, rdata);
    apb_read(IRQ_STATUS, rdata);
    // overflow with three events a cycle, then clear the dropped count
    event_percent = 100;
    cycles(50);
    event_percent = 0;
    apb_read(LOG_STATUS, rdata);
    check(rdata[31:16] != 0 && rdata[5:0] == 6'(LOG_DEPTH), "log overflow counted");
    apb_write(LOG_STATUS, 32'h0, 4'h0);
    apb_read(LOG_STATUS, rdata);
    apb_write(IRQ_ENABLE, 32'h0);
    cycles(3);
    apb_write(IRQ_ENABLE, 32'h1);
    repeat (20) apb_read(LOG_HEAD1, rdata);
    event_percent = 40;
    repeat (40) begin
      logic [11:0] addr = mapped[$urandom%mapped.size()];
      if ($urandom % 2 == 1) apb_read(addr, rdata);
      else apb_write(addr, $urandom, 4'($urandom));
    end
    event_percent = 0;
    read_all();
  endtask

  // Counter and log entry of BAD_TIME, with expected values written out here
  // rather than taken from the model.
  task automatic test_time_code();
    logic [31:0] rdata;
    bit slverr;
    err_event_t first;
    $display("BAD_TIME counter and log entry");
    event_percent = 0;
    cycles(2);
    while (m_log.size() != 0) apb_read(LOG_HEAD1, rdata);
    apb_write(ERR_COUNT_TIME, 32'h0);
    apb_write(ERR_COUNT + 12'(4 * 15), 32'h0);
    apb_write(LOG_STATUS, 32'h0);

    for (int n = 0; n < 5; n++) begin
      err_event_t entry;
      entry.code = status_e'(CODE_BAD_TIME);
      entry.slot = 8'(n);
      entry.tag  = 16'hA500 + 16'(n);
      entry.info = 32'h0;
      inject.push_back(entry);
    end
    first = inject[0];
    cycles(8);
    apb_read(ERR_COUNT_TIME, rdata);
    check(rdata == 32'd5, $sformatf("ERR_COUNT_TIME %0d after five events", rdata));
    apb_read(ERR_COUNT + 12'(4 * 15), rdata);
    check(rdata == 32'd0, "BAD_TIME counted as BAD_RESUME");
    apb_read(ERR_COUNT, rdata);
    check(rdata == 32'd0, "BAD_TIME counted at code 0");
    apb_read(LOG_STATUS, rdata);
    check(rdata == 32'd5, "five BAD_TIME entries in the log");
    apb_read(LOG_HEAD0, rdata);
    check(rdata == {1'b1, 2'b00, 5'd16, first.slot, first.tag}, $sformatf(
          "LOG_HEAD0 %08h with code 16", rdata));
    check(rdata[28:24] == 5'd16, "code field of LOG_HEAD0");

    // a write clears it whatever the strobes, a write to a neighbour does not
    apb_write(LOG_STATUS, 32'h0);
    apb_write(ERR_COUNT + 12'(4 * 15), 32'h0);
    apb_read(ERR_COUNT_TIME, rdata);
    check(rdata == 32'd5, "ERR_COUNT_TIME cleared by another address");
    apb_xfer(1'b1, ERR_COUNT_TIME, 32'h1234_5678, 4'h0, rdata, slverr);
    check(!slverr, "ERR_COUNT_TIME write refused");
    apb_read(ERR_COUNT_TIME, rdata);
    check(rdata == 32'd0, "ERR_COUNT_TIME not cleared by a write");

    // three events a cycle of code 16 alone
    event_code = CODE_BAD_TIME;
    event_percent = 100;
    cycles(10);
    event_percent = 0;
    event_code = -1;
    cycles(2);
    apb_read(ERR_COUNT_TIME, rdata);
    check(rdata >= 32'd27 && rdata <= 32'd33, $sformatf(
          "ERR_COUNT_TIME %0d after about ten cycles of three events", rdata));
    while (m_log.size() != 0) apb_read(LOG_HEAD1, rdata);
  endtask

  task automatic test_saturation();
    logic [31:0] rdata;
    $display("counter saturation");
    // Preload counters near their limit, in the DUT and the model alike.
    for (int c = 2; c < NUM_CODES; c++) begin
      @(negedge clk);
      dut.err_count_q[c-2] = 32'hFFFF_FFF8 + 32'(c % 4);
      m_err_count[c] = 64'hFFFF_FFF8 + 64'(c % 4);
    end
    event_percent = 100;
    cycles(100);
    event_percent = 0;
    read_all();
    for (int c = 2; c < NUM_CODES; c++) begin
      apb_read(c == CODE_BAD_TIME ? ERR_COUNT_TIME : ERR_COUNT + 12'(4 * c), rdata);
      check(rdata == 32'hFFFF_FFFF, $sformatf("ERR_COUNT[%0d] saturated", c));
    end
    apb_write(ERR_COUNT + 12'(4 * 9), 32'h0);
    apb_read(ERR_COUNT + 12'(4 * 9), rdata);
    apb_write(ERR_COUNT_TIME, 32'h0);
    apb_read(ERR_COUNT_TIME, rdata);
    check(rdata == 32'd0, "ERR_COUNT_TIME cleared after saturation");
    // dropped count saturates at 16 bits
    event_percent = 100;
    cycles(22000);
    event_percent = 0;
    apb_read(LOG_STATUS, rdata);
    check(rdata[31:16] == 16'hFFFF, "dropped count saturated");
    apb_write(LOG_STATUS, 32'h0);
    apb_read(LOG_STATUS, rdata);
  endtask

  task automatic test_perf();
    logic [31:0] rdata;
    $display("performance counters");
    perf_percent = 70;
    repeat (100) begin
      logic [11:0] addr = PERF + 12'(4 * ($urandom % NUM_PERF));
      if ($urandom % 4 == 0) apb_write(addr, $urandom, 4'($urandom));
      else apb_read(addr, rdata);
      if ($urandom % 3 == 0) apb_idle();
    end
    perf_percent = 0;
  endtask

  // Binning registers, the idle rule with claimed buffer entries and the bin
  // counters, with expected values written out here.
  task automatic test_bin();
    logic [31:0] rdata;
    bit slverr;
    perf_t pulse;
    $display("binning registers and counters");
    idle_hold(1'b1);

    // byte strobes, MODE 3 and signed CELL_EXP
    apb_write(BIN_CTRL, 32'h0000_0000);
    apb_write(BIN_CTRL, 32'hFFFF_FF03, 4'b0001);
    apb_read(BIN_CTRL, rdata);
    check(rdata == 32'h0000_0003 && bin_regs.mode == 2'd3 && bin_regs.cell_exp == 8'sd0, $sformatf(
          "BIN_CTRL %08h after MODE 3 alone", rdata));
    apb_write(BIN_CTRL, 32'h0000_FD00, 4'b0010);
    apb_read(BIN_CTRL, rdata);
    check(rdata == 32'h0000_FD03 && bin_regs.mode == 2'd3 && bin_regs.cell_exp == -8'sd3, $sformatf(
          "BIN_CTRL %08h, cell_exp %0d after CELL_EXP -3", rdata, bin_regs.cell_exp));
    apb_write(BIN_CTRL, 32'hFFFF_80FC);
    apb_read(BIN_CTRL, rdata);
    check(rdata == 32'h0000_8000 && bin_regs.mode == 2'd0 && bin_regs.cell_exp == -8'sd128,
          $sformatf("BIN_CTRL %08h after CELL_EXP -128", rdata));
    apb_write(BIN_CTRL, 32'h0000_7F02, 4'b1100);
    apb_read(BIN_CTRL, rdata);
    check(rdata == 32'h0000_8000, "BIN_CTRL written without its byte strobes");
    apb_write(BIN_CTRL, 32'h0000_7F02);
    apb_read(BIN_CTRL, rdata);
    check(rdata == 32'h0000_7F02 && bin_regs.mode == 2'd2 && bin_regs.cell_exp == 8'sd127,
          $sformatf("BIN_CTRL %08h after CELL_EXP 127", rdata));
    apb_write(BIN_SKIP, 32'h0000_0009);
    apb_write(BIN_SKIP, 32'hFFFF_FFF5, 4'b1110);
    apb_read(BIN_SKIP, rdata);
    check(rdata == 32'h0000_0009, "BIN_SKIP written without byte 0");
    apb_write(BIN_SKIP, 32'hFFFF_FFF5, 4'b0001);
    apb_read(BIN_SKIP, rdata);
    check(rdata == 32'h0000_0005 && bin_regs.skip == 4'd5, $sformatf("BIN_SKIP %08h", rdata));

    // writable while busy and with claimed entries
    busy_percent = 100;
    bin_force = 3;
    apb_xfer(1'b1, BIN_SKIP, 32'h0000_000C, 4'hF, rdata, slverr);
    check(!slverr, "BIN_SKIP write refused while busy");
    apb_xfer(1'b1, BIN_CTRL, 32'h0000_0101, 4'hF, rdata, slverr);
    check(!slverr, "BIN_CTRL write refused while busy");
    apb_read(BIN_SKIP, rdata);
    check(rdata == 32'h0000_000C, "BIN_SKIP written while busy");
    apb_read(BIN_CTRL, rdata);
    check(rdata == 32'h0000_0101, "BIN_CTRL written while busy");

    // claimed entries keep the unit busy
    busy_percent = 0;
    bin_force = 37;
    cycles(2);
    apb_read(STATUS, rdata);
    check(rdata == 32'h0000_0250, $sformatf("STATUS %08h with 37 claimed entries", rdata));
    apb_xfer(1'b1, WINDOW_BASE_LO, 32'h0000_4480, 4'hF, rdata, slverr);
    check(slverr, "window write accepted with claimed bin entries");
    apb_xfer(1'b1, CTRL, 32'h0000_0003, 4'hF, rdata, slverr);
    check(slverr, "invalidate accepted with claimed bin entries");
    bin_force = CFG.bin_depth;
    cycles(2);
    apb_read(STATUS, rdata);
    check(rdata == 32'(CFG.bin_depth) << 4, $sformatf("STATUS %08h with a full buffer", rdata));
    bin_force = 2 ** BIN_CLAIM_W - 1;
    cycles(2);
    apb_read(STATUS, rdata);
    check(rdata == (32'(2 ** BIN_CLAIM_W - 1) << 4), $sformatf(
          "STATUS %08h with every BIN_ENTRIES bit", rdata));
    bin_force = 0;
    cycles(2);
    apb_read(STATUS, rdata);
    check(rdata == 32'h0000_0001, $sformatf("STATUS %08h idle", rdata));
    apb_xfer(1'b1, WINDOW_BASE_LO, 32'h0000_4480, 4'hF, rdata, slverr);
    check(!slverr, "window write refused while idle");
    apb_read(WINDOW_BASE_LO, rdata);
    check(rdata == 32'h0000_4480, "window written while idle");
    bin_force = -1;

    // counters count, clear and wrap
    apb_write(PERF_BIN_RAYS, 32'h0, 4'h0);
    apb_write(PERF_BIN_TURNS, 32'h0);
    apb_write(PERF + 12'(4 * 7), 32'h0);
    pulse = '0;
    pulse.bin_written = 1'b1;
    repeat (7) perf_inject.push_back(pulse);
    pulse = '0;
    perf_inject.push_back(pulse);
    pulse.bin_turn = 1'b1;
    repeat (3) perf_inject.push_back(pulse);
    pulse.bin_written = 1'b1;
    repeat (2) perf_inject.push_back(pulse);
    cycles(16);
    apb_read(PERF_BIN_RAYS, rdata);
    check(rdata == 32'd9, $sformatf("PERF_BIN_RAYS %0d after nine rays", rdata));
    apb_read(PERF_BIN_TURNS, rdata);
    check(rdata == 32'd5, $sformatf("PERF_BIN_TURNS %0d after five turns", rdata));
    apb_read(PERF + 12'(4 * 7), rdata);
    check(rdata == 32'd0, "bin events counted as cache misses");
    apb_write(PERF_BIN_RAYS, 32'hFFFF_FFFF);
    apb_read(PERF_BIN_RAYS, rdata);
    check(rdata == 32'd0, "PERF_BIN_RAYS not cleared by a write");
    apb_read(PERF_BIN_TURNS, rdata);
    check(rdata == 32'd5, "PERF_BIN_TURNS cleared by another address");
    @(negedge clk);
    dut.perf_count_q[9] = 32'hFFFF_FFFE;
    m_perf[9] = 32'hFFFF_FFFE;
    pulse = '0;
    pulse.bin_turn = 1'b1;
    repeat (3) perf_inject.push_back(pulse);
    cycles(6);
    apb_read(PERF_BIN_TURNS, rdata);
    check(rdata == 32'd1, $sformatf("PERF_BIN_TURNS %0d after wrapping", rdata));
    apb_write(BIN_CTRL, BIN_CTRL_RESET);
    apb_write(BIN_SKIP, BIN_SKIP_RESET_VALUE);
  endtask

  task automatic test_traffic();
    logic [31:0] rdata;
    $display("random traffic");
    event_percent  = 10;
    perf_percent   = 50;
    busy_percent   = 30;
    accept_percent = 10;
    bin_percent    = 20;
    repeat (2000) begin
      logic [11:0] addr = mapped[$urandom%mapped.size()];
      if ($urandom % 8 == 0) addr = 12'($urandom);
      if ($urandom % 2 == 1) apb_read(addr, rdata);
      else apb_write(addr, $urandom, 4'($urandom));
      if ($urandom % 4 == 0) apb_idle();
    end
  endtask

  // Reset in the middle of traffic, then a transfer in the first cycle.
  task automatic test_reset_in_traffic();
    logic [31:0] rdata;
    $display("reset under traffic");
    event_percent = 50;
    perf_percent  = 50;
    fork
      begin
        repeat (50) begin
          apb_read(mapped[$urandom%mapped.size()], rdata);
          apb_write(mapped[$urandom%mapped.size()], $urandom, 4'($urandom));
        end
      end
      begin
        cycles(17);
        #3;
        rst_n = 1'b0;
      end
    join_any
    disable fork;
    apb_req = '0;
    event_percent = 0;
    perf_percent = 0;
    cycles(3);
    check(!apb_rsp.pready && !apb_rsp.pslverr && apb_rsp.prdata == 0,
          "PREADY and PSLVERR low and PRDATA zero in reset");
    // release reset just after a falling edge and start a setup phase at once
    rst_n = 1'b1;
    apb_req.psel = 1'b1;
    apb_req.penable = 1'b0;
    apb_req.pwrite = 1'b0;
    apb_req.paddr = VISIT_LIMIT;
    @(negedge clk);
    apb_req.penable = 1'b1;
    #1;
    check(apb_rsp.pready && apb_rsp.prdata == 32'd4096 && !apb_rsp.pslverr,
          "read in the first cycle after reset");
    apb_idle();
    test_reset_values();
  endtask

  initial begin
    apb_req = '0;
    err_valid = '0;
    err = '0;
    perf = '0;
    idle = 1'b1;
    slots_in_use = '0;
    bin_claimed = '0;
    cycles(3);
    check(!apb_rsp.pready && !apb_rsp.pslverr && apb_rsp.prdata == 0,
          "PREADY and PSLVERR low and PRDATA zero in reset");
    rst_n = 1'b1;
    test_reset_values();
    test_access_types();
    test_unmapped();
    test_idle_only();
    test_window_lines();
    test_log();
    test_time_code();
    test_perf();
    test_bin();
    test_saturation();
    test_traffic();
    test_reset_in_traffic();
    apb_idle();
    cycles(5);
    if (errors != 0 || reads_checked < 1000 || errors_seen < 100) begin
      $fatal(1, "FAIL: %0d errors, %0d reads, %0d error responses", errors, reads_checked,
             errors_seen);
    end
    $display("PASS: %0d checks, %0d reads, %0d error responses", checks, reads_checked,
             errors_seen);
    $finish;
  end

endmodule
