// APB4 register block with error counters, error log, performance counters and irq.
module xrt_ctrl
  import xrt_pkg::*;
#(
    parameter xrt_cfg_t CFG = XRT_CFG_DEFAULT,
    parameter type apb_req_t = xrt_pkg::apb_req_t,
    parameter type apb_rsp_t = xrt_pkg::apb_rsp_t,
    localparam int BIN_CLAIM_W = bin_claim_w(CFG.bin_depth)
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  apb_req_t                     apb_req,
    output apb_rsp_t                     apb_rsp,
    output regs_t                        regs,
    output bin_regs_t                    bin_regs,
    output logic                         invalidate,
    input  logic                         idle,
    input  logic                         ray_accept,
    input  logic       [       SLOT_W:0] slots_in_use,
    input  logic       [BIN_CLAIM_W-1:0] bin_claimed,
    input  logic       [            2:0] err_valid,
    input  err_event_t [            2:0] err,
    input  perf_t                        perf,
    output logic                         irq
);

  localparam int NUM_EVENTS = 3;
  localparam int NUM_CODES = NUM_STATUS;
  localparam int FIRST_COUNTED = 2;  // codes 0 and 1 are not events
  localparam int NUM_COUNTERS = NUM_CODES - FIRST_COUNTED;
  localparam int ERR_BLOCK_CODES = 16;  // codes with a counter at 0x040 + 4c
  localparam int BLOCK_INDEX_W = $clog2(ERR_BLOCK_CODES);
  localparam int NUM_PERF = 10;
  localparam int PERF_INDEX_W = $clog2(NUM_PERF);
  localparam int LOG_DEPTH = CFG.errlog_depth;
  localparam int LOG_PTR_W = $clog2(LOG_DEPTH);
  localparam int LOG_COUNT_W = $clog2(LOG_DEPTH + 1);
  localparam int LOG_ENTRIES_W = 6;  // LOG_STATUS entries field
  localparam int DROPPED_W = 16;
  localparam int WINDOW_SHIFT = 7;
  localparam int SPILL_SHIFT = 10;
  localparam int HI_W = ADDR_W - 32;
  localparam int LINE_DIFF_W = ADDR_W - WINDOW_SHIFT;

  localparam logic [31:0] VERSION = 32'h0001_0004;
  localparam logic [VISIT_W-1:0] VISIT_LIMIT_RESET = VISIT_W'(4096);

  // REGISTER ADDRESSES

  typedef logic [APB_ADDR_W-1:0] addr12_t;

  localparam addr12_t ADDR_CTRL = 12'h000;
  localparam addr12_t ADDR_STATUS = 12'h004;
  localparam addr12_t ADDR_VERSION = 12'h008;
  localparam addr12_t ADDR_WINDOW_BASE_LO = 12'h010;
  localparam addr12_t ADDR_WINDOW_BASE_HI = 12'h014;
  localparam addr12_t ADDR_WINDOW_LIMIT_LO = 12'h018;
  localparam addr12_t ADDR_WINDOW_LIMIT_HI = 12'h01C;
  localparam addr12_t ADDR_SPILL_BASE_LO = 12'h020;
  localparam addr12_t ADDR_SPILL_BASE_HI = 12'h024;
  localparam addr12_t ADDR_VISIT_LIMIT = 12'h028;
  localparam addr12_t ADDR_IRQ_ENABLE = 12'h030;
  localparam addr12_t ADDR_IRQ_STATUS = 12'h034;
  localparam addr12_t ADDR_ERR_COUNT = 12'h040;
  localparam addr12_t ADDR_LOG_STATUS = 12'h080;
  localparam addr12_t ADDR_LOG_HEAD0 = 12'h084;
  localparam addr12_t ADDR_LOG_HEAD1 = 12'h088;
  localparam addr12_t ADDR_ERR_COUNT_TIME = 12'h090;
  localparam addr12_t ADDR_BIN_CTRL = 12'h0A0;
  localparam addr12_t ADDR_BIN_SKIP = 12'h0A4;
  localparam addr12_t ADDR_PERF = 12'h0C0;

  localparam int CTRL_ENABLE = 0;
  localparam int CTRL_INVALIDATE = 1;
  localparam int BIN_MODE_LSB = 0;
  localparam int BIN_CELL_EXP_LSB = 8;
  localparam int BIN_SKIP_LSB = 0;
  localparam int STATUS_IDLE = 0;
  localparam int STATUS_BIN_LSB = 4;
  localparam int STATUS_BIN_W = 10;
  localparam int STATUS_SLOTS_LSB = 16;

  // Performance counter order in the register map
  localparam int PERF_CYCLES = 0;
  localparam int PERF_RAYS_ACCEPTED = 1;
  localparam int PERF_RAYS_RETIRED = 2;
  localparam int PERF_VISITS_BOX = 3;
  localparam int PERF_VISITS_TRI = 4;
  localparam int PERF_VISITS_XFORM = 5;
  localparam int PERF_CACHE_HITS = 6;
  localparam int PERF_CACHE_MISSES = 7;
  localparam int PERF_BIN_RAYS = 8;
  localparam int PERF_BIN_TURNS = 9;

  // HELPERS

  function automatic logic [31:0] merge_bytes(logic [31:0] old, logic [31:0] data,
                                              logic [3:0] strobe);
    logic [31:0] merged;
    for (int b = 0; b < 4; b++) begin
      merged[8*b+:8] = strobe[b] ? data[8*b+:8] : old[8*b+:8];
    end
    return merged;
  endfunction

  function automatic logic is_err_count(addr12_t addr);
    return addr >= ADDR_ERR_COUNT && addr < ADDR_ERR_COUNT + addr12_t'(4 * ERR_BLOCK_CODES);
  endfunction

  // Codes past the block have their counters elsewhere in the map.
  function automatic addr12_t err_count_addr(int code);
    if (code == int'(ST_BAD_TIME)) begin
      return ADDR_ERR_COUNT_TIME;
    end
    return ADDR_ERR_COUNT + addr12_t'(4 * code);
  endfunction

  function automatic logic is_perf(addr12_t addr);
    return addr >= ADDR_PERF && addr < ADDR_PERF + addr12_t'(4 * NUM_PERF);
  endfunction

  function automatic logic is_mapped(addr12_t addr);
    if (addr[1:0] != 2'b00) begin
      return 1'b0;
    end
    case (addr)
      ADDR_CTRL, ADDR_STATUS, ADDR_VERSION, ADDR_WINDOW_BASE_LO, ADDR_WINDOW_BASE_HI,
      ADDR_WINDOW_LIMIT_LO, ADDR_WINDOW_LIMIT_HI, ADDR_SPILL_BASE_LO, ADDR_SPILL_BASE_HI,
      ADDR_VISIT_LIMIT, ADDR_IRQ_ENABLE, ADDR_IRQ_STATUS, ADDR_LOG_STATUS, ADDR_LOG_HEAD0,
      ADDR_LOG_HEAD1, ADDR_ERR_COUNT_TIME, ADDR_BIN_CTRL, ADDR_BIN_SKIP:
      return 1'b1;
      default: return is_err_count(addr) || is_perf(addr);
    endcase
  endfunction

  function automatic logic is_idle_only(addr12_t addr);
    case (addr)
      ADDR_WINDOW_BASE_LO, ADDR_WINDOW_BASE_HI, ADDR_WINDOW_LIMIT_LO, ADDR_WINDOW_LIMIT_HI,
      ADDR_SPILL_BASE_LO, ADDR_SPILL_BASE_HI:
      return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  // RESET RELEASE

  logic running_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running_q <= 1'b0;
    end else begin
      running_q <= 1'b1;
    end
  end

  // APB PHASES

  logic setup;
  logic access;
  logic write_access;
  logic read_access;
  addr12_t addr;
  logic [31:0] wdata;
  logic [3:0] strobe;

  // Every register accepts any protection type, so PPROT is not decoded.
  logic [2:0] unused_pprot;

  assign unused_pprot = apb_req.pprot;
  assign addr = apb_req.paddr;
  assign wdata = apb_req.pwdata;
  assign strobe = apb_req.pstrb;
  assign setup = apb_req.psel && !apb_req.penable;
  assign access = apb_req.psel && apb_req.penable && running_q;

  // REGISTER STATE

  logic enable_q;
  logic [31:WINDOW_SHIFT] window_base_lo_q;
  logic [HI_W-1:0] window_base_hi_q;
  logic [31:WINDOW_SHIFT] window_limit_lo_q;
  logic [HI_W-1:0] window_limit_hi_q;
  logic [31:SPILL_SHIFT] spill_base_lo_q;
  logic [HI_W-1:0] spill_base_hi_q;
  logic [VISIT_W-1:0] visit_limit_q;
  logic [1:0] bin_mode_q;
  logic signed [CELL_EXP_W-1:0] bin_cell_exp_q;
  logic [BIN_SKIP_W-1:0] bin_skip_q;
  logic irq_enable_q;
  logic [NUM_COUNTERS-1:0][31:0] err_count_q;
  logic [NUM_PERF-1:0][31:0] perf_count_q;
  logic [DROPPED_W-1:0] dropped_q;
  err_event_t [LOG_DEPTH-1:0] log_q;
  logic [LOG_PTR_W-1:0] log_head_q;
  logic [LOG_PTR_W-1:0] log_tail_q;
  logic [LOG_COUNT_W-1:0] log_count_q;
  logic [LINE_W:0] window_lines_q;
  logic invalidate_q;
  logic irq_q;

  logic log_valid;
  err_event_t log_head;

  assign log_valid = log_count_q != '0;
  assign log_head  = log_q[log_head_q];

  // SETUP PHASE: DECODE AND READ

  // Read data, the error response and the pop decision are registered in the
  // setup phase, so the access phase drives PRDATA and PSLVERR from flops.
  logic [31:0] rdata_q;
  logic slverr_q;
  logic pop_ok_q;
  logic [31:0] read_value;
  logic setup_error;
  logic invalidate_request;
  logic idle_refused;

  // The unit is idle only with every bin buffer entry unclaimed as well.
  logic unit_idle;

  assign unit_idle = idle && bin_claimed == '0;
  assign invalidate_request = addr == ADDR_CTRL && strobe[0] && wdata[CTRL_INVALIDATE];
  // A ray accepted in the setup cycle is in the intake when the write lands,
  // so it makes the unit busy for that write although idle is still high.
  assign idle_refused = apb_req.pwrite && (!unit_idle || ray_accept) && (is_idle_only(
      addr
  ) || invalidate_request);
  assign setup_error = !is_mapped(addr) || idle_refused;

  // Codes 0 and 1 have no counter and read zero.
  logic [NUM_CODES-1:0][31:0] err_count_view;

  assign err_count_view = {err_count_q, {FIRST_COUNTED{32'd0}}};

  always_comb begin
    read_value = '0;
    if (is_err_count(addr)) begin
      read_value = err_count_view[addr[BLOCK_INDEX_W+1:2]];
    end else if (is_perf(addr)) begin
      // The index has values past the last counter, which select nothing.
      for (int p = 0; p < NUM_PERF; p++) begin
        if (addr[PERF_INDEX_W+1:2] == PERF_INDEX_W'(p)) begin
          read_value = perf_count_q[p];
        end
      end
    end else begin
      case (addr)
        ADDR_CTRL: read_value[CTRL_ENABLE] = enable_q;
        ADDR_VERSION: read_value = VERSION;
        ADDR_ERR_COUNT_TIME: read_value = err_count_view[ST_BAD_TIME];
        ADDR_WINDOW_BASE_LO: read_value[31:WINDOW_SHIFT] = window_base_lo_q;
        ADDR_WINDOW_BASE_HI: read_value[HI_W-1:0] = window_base_hi_q;
        ADDR_WINDOW_LIMIT_LO: read_value[31:WINDOW_SHIFT] = window_limit_lo_q;
        ADDR_WINDOW_LIMIT_HI: read_value[HI_W-1:0] = window_limit_hi_q;
        ADDR_SPILL_BASE_LO: read_value[31:SPILL_SHIFT] = spill_base_lo_q;
        ADDR_SPILL_BASE_HI: read_value[HI_W-1:0] = spill_base_hi_q;
        ADDR_VISIT_LIMIT: read_value[VISIT_W-1:0] = visit_limit_q;
        ADDR_BIN_CTRL: begin
          read_value[BIN_MODE_LSB+:2] = bin_mode_q;
          read_value[BIN_CELL_EXP_LSB+:CELL_EXP_W] = bin_cell_exp_q;
        end
        ADDR_BIN_SKIP: read_value[BIN_SKIP_LSB+:BIN_SKIP_W] = bin_skip_q;
        ADDR_IRQ_ENABLE: read_value[0] = irq_enable_q;
        ADDR_IRQ_STATUS: read_value[0] = log_valid;
        ADDR_LOG_STATUS: begin
          read_value[LOG_ENTRIES_W-1:0] = LOG_ENTRIES_W'(log_count_q);
          read_value[31:16] = dropped_q;
        end
        ADDR_LOG_HEAD0: begin
          if (log_valid) begin
            read_value[31] = 1'b1;
            read_value[24+:STATUS_W] = log_head.code;
            read_value[23:16] = log_head.slot;
            read_value[15:0] = log_head.tag;
          end
        end
        ADDR_LOG_HEAD1: begin
          if (log_valid) begin
            read_value = log_head.info;
          end
        end
        default: read_value = '0;
      endcase
    end
  end

  // The status bits come from other units late in the cycle. They join the
  // read data after the register mux and stay out of the write merge.
  logic [31:0] status_value;

  always_comb begin
    status_value = '0;
    if (addr == ADDR_STATUS) begin
      status_value[STATUS_IDLE] = unit_idle;
      status_value[STATUS_BIN_LSB+:STATUS_BIN_W] = STATUS_BIN_W'(bin_claimed);
      status_value[STATUS_SLOTS_LSB+:SLOT_W+1] = slots_in_use;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rdata_q  <= '0;
      slverr_q <= 1'b0;
      pop_ok_q <= 1'b0;
    end else if (setup) begin
      rdata_q  <= apb_req.pwrite || !is_mapped(addr) ? '0 : read_value | status_value;
      slverr_q <= setup_error;
      pop_ok_q <= !apb_req.pwrite && addr == ADDR_LOG_HEAD1 && log_valid;
    end
  end

  assign apb_rsp.pready  = running_q;
  assign apb_rsp.prdata  = rdata_q;
  assign apb_rsp.pslverr = slverr_q;

  // ACCESS PHASE: WRITES

  logic log_pop;
  logic [31:0] merged;

  // The read value of a writable register is its current content.
  assign merged = merge_bytes(read_value, wdata, strobe);
  assign write_access = access && apb_req.pwrite && !slverr_q;
  assign read_access = access && !apb_req.pwrite;
  assign log_pop = read_access && pop_ok_q;

  function automatic logic writes(addr12_t target);
    return write_access && addr == target;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_q <= 1'b1;
      window_base_lo_q <= '0;
      window_base_hi_q <= '0;
      window_limit_lo_q <= '0;
      window_limit_hi_q <= '0;
      spill_base_lo_q <= '0;
      spill_base_hi_q <= '0;
      visit_limit_q <= VISIT_LIMIT_RESET;
      bin_mode_q <= BIN_MODE_RESET;
      bin_cell_exp_q <= BIN_CELL_EXP_RESET;
      bin_skip_q <= BIN_SKIP_RESET;
      irq_enable_q <= 1'b0;
      invalidate_q <= 1'b0;
    end else begin
      invalidate_q <= writes(ADDR_CTRL) && invalidate_request;
      if (writes(ADDR_CTRL) && strobe[0]) begin
        enable_q <= wdata[CTRL_ENABLE];
      end
      if (writes(ADDR_WINDOW_BASE_LO)) begin
        window_base_lo_q <= merged[31:WINDOW_SHIFT];
      end
      if (writes(ADDR_WINDOW_BASE_HI)) begin
        window_base_hi_q <= merged[HI_W-1:0];
      end
      if (writes(ADDR_WINDOW_LIMIT_LO)) begin
        window_limit_lo_q <= merged[31:WINDOW_SHIFT];
      end
      if (writes(ADDR_WINDOW_LIMIT_HI)) begin
        window_limit_hi_q <= merged[HI_W-1:0];
      end
      if (writes(ADDR_SPILL_BASE_LO)) begin
        spill_base_lo_q <= merged[31:SPILL_SHIFT];
      end
      if (writes(ADDR_SPILL_BASE_HI)) begin
        spill_base_hi_q <= merged[HI_W-1:0];
      end
      if (writes(ADDR_VISIT_LIMIT)) begin
        visit_limit_q <= merged[VISIT_W-1:0];
      end
      if (writes(ADDR_BIN_CTRL)) begin
        bin_mode_q <= merged[BIN_MODE_LSB+:2];
        bin_cell_exp_q <= merged[BIN_CELL_EXP_LSB+:CELL_EXP_W];
      end
      if (writes(ADDR_BIN_SKIP)) begin
        bin_skip_q <= merged[BIN_SKIP_LSB+:BIN_SKIP_W];
      end
      if (writes(ADDR_IRQ_ENABLE) && strobe[0]) begin
        irq_enable_q <= wdata[0];
      end
    end
  end

  // WINDOW SIZE

  // The subtract runs from the registers in two halves over two cycles, so
  // window_lines follows a write two cycles later and never combines into
  // the units. The window is written only while the unit is idle, and a ray
  // accepted with the write spends more than ten cycles in the intake
  // before its first window check, so it sees the new size.
  localparam int DIFF_LOW_W = LINE_DIFF_W / 2;
  localparam int DIFF_HIGH_W = LINE_DIFF_W - DIFF_LOW_W;

  logic [LINE_DIFF_W-1:0] window_base_line;
  logic [LINE_DIFF_W-1:0] window_limit_line;
  logic [DIFF_LOW_W:0] diff_low_q;  // the top bit is the borrow into the upper half
  logic [DIFF_HIGH_W:0] diff_high_q;  // the top bit is the borrow out
  logic [DIFF_HIGH_W:0] diff_high_borrow_q;
  logic [LINE_DIFF_W:0] line_diff;

  assign window_base_line  = {window_base_hi_q, window_base_lo_q};
  assign window_limit_line = {window_limit_hi_q, window_limit_lo_q};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      diff_low_q <= '0;
      diff_high_q <= '0;
      diff_high_borrow_q <= '0;
    end else begin
      diff_low_q <= {1'b0, window_limit_line[DIFF_LOW_W-1:0]} -
          {1'b0, window_base_line[DIFF_LOW_W-1:0]};
      diff_high_q <= {1'b0, window_limit_line[LINE_DIFF_W-1:DIFF_LOW_W]} -
          {1'b0, window_base_line[LINE_DIFF_W-1:DIFF_LOW_W]};
      diff_high_borrow_q <= {1'b0, window_limit_line[LINE_DIFF_W-1:DIFF_LOW_W]} -
          {1'b0, window_base_line[LINE_DIFF_W-1:DIFF_LOW_W]} - (DIFF_HIGH_W + 1)'(1);
    end
  end

  assign line_diff = {
    diff_low_q[DIFF_LOW_W] ? diff_high_borrow_q : diff_high_q, diff_low_q[DIFF_LOW_W-1:0]
  };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_lines_q <= '0;
    end else if (line_diff[LINE_DIFF_W] || line_diff == '0) begin
      window_lines_q <= '0;
    end else if (line_diff[LINE_DIFF_W-1:LINE_W] != '0) begin
      // Every 30-bit line number is inside a window this large.
      window_lines_q <= {1'b1, {LINE_W{1'b0}}};
    end else begin
      window_lines_q <= {1'b0, line_diff[LINE_W-1:0]};
    end
  end

  assign regs.enable = enable_q;
  assign regs.window_base = {window_base_hi_q, window_base_lo_q, 7'b0};
  assign regs.window_lines = window_lines_q;
  assign regs.spill_base = {spill_base_hi_q, spill_base_lo_q, 10'b0};
  assign regs.visit_limit = visit_limit_q;
  assign bin_regs.mode = bin_mode_q;
  assign bin_regs.cell_exp = bin_cell_exp_q;
  assign bin_regs.skip = bin_skip_q;
  assign invalidate = invalidate_q;

  // ERROR COUNTERS

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_count_q <= '0;
    end else begin
      for (int c = 0; c < NUM_COUNTERS; c++) begin
        logic [ 1:0] events;
        logic [32:0] sum;
        events = '0;
        for (int i = 0; i < NUM_EVENTS; i++) begin
          events = events + 2'(err_valid[i] && err[i].code == status_e'(c + FIRST_COUNTED));
        end
        // A write clears the counter, and the events of that cycle count
        // from zero. The add does not wait for the address decode.
        sum = {1'b0, err_count_q[c]} + 33'(events);
        if (writes(err_count_addr(c + FIRST_COUNTED))) begin
          err_count_q[c] <= 32'(events);
        end else begin
          err_count_q[c] <= sum[32] ? '1 : sum[31:0];
        end
      end
    end
  end

  // PERFORMANCE COUNTERS

  logic [NUM_PERF-1:0] perf_event;

  assign perf_event[PERF_CYCLES] = 1'b1;
  assign perf_event[PERF_RAYS_ACCEPTED] = perf.ray_accepted;
  assign perf_event[PERF_RAYS_RETIRED] = perf.ray_retired;
  assign perf_event[PERF_VISITS_BOX] = perf.visit_box;
  assign perf_event[PERF_VISITS_TRI] = perf.visit_tri;
  assign perf_event[PERF_VISITS_XFORM] = perf.visit_xform;
  assign perf_event[PERF_CACHE_HITS] = perf.cache_hit;
  assign perf_event[PERF_CACHE_MISSES] = perf.cache_miss;
  assign perf_event[PERF_BIN_RAYS] = perf.bin_written;
  assign perf_event[PERF_BIN_TURNS] = perf.bin_turn;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      perf_count_q <= '0;
    end else begin
      for (int p = 0; p < NUM_PERF; p++) begin
        perf_count_q[p] <= (writes(ADDR_PERF + addr12_t'(4 * p)) ? 32'd0 : perf_count_q[p]) +
            32'(perf_event[p]);
      end
    end
  end

  // ERROR LOG

  // Events enter in index order while there is room at the start of the
  // cycle. A pop in the same cycle frees its entry for the next cycle only.
  logic [LOG_COUNT_W-1:0] log_space;
  logic [NUM_EVENTS-1:0] log_take;
  logic [NUM_EVENTS-1:0][LOG_PTR_W-1:0] log_target;
  logic [1:0] taken_count;
  logic [1:0] dropped_count;

  assign log_space = LOG_COUNT_W'(LOG_DEPTH) - log_count_q;

  always_comb begin
    logic [1:0] position;
    position = '0;
    taken_count = '0;
    dropped_count = '0;
    for (int i = 0; i < NUM_EVENTS; i++) begin
      logic [LOG_PTR_W:0] target;
      log_take[i] = err_valid[i] && 32'(position) < 32'(log_space);
      target = {1'b0, log_tail_q} + (LOG_PTR_W + 1)'(position);
      if (target >= (LOG_PTR_W + 1)'(LOG_DEPTH)) begin
        target = target - (LOG_PTR_W + 1)'(LOG_DEPTH);
      end
      log_target[i] = target[LOG_PTR_W-1:0];
      position = position + 2'(err_valid[i]);
      taken_count = taken_count + 2'(log_take[i]);
      dropped_count = dropped_count + 2'(err_valid[i] && !log_take[i]);
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < NUM_EVENTS; i++) begin
      if (log_take[i]) begin
        log_q[log_target[i]] <= err[i];
      end
    end
  end

  function automatic logic [LOG_PTR_W-1:0] log_advance(logic [LOG_PTR_W-1:0] pointer,
                                                       logic [1:0] step);
    logic [LOG_PTR_W:0] next;
    next = {1'b0, pointer} + (LOG_PTR_W + 1)'(step);
    if (next >= (LOG_PTR_W + 1)'(LOG_DEPTH)) begin
      next = next - (LOG_PTR_W + 1)'(LOG_DEPTH);
    end
    return next[LOG_PTR_W-1:0];
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      log_head_q  <= '0;
      log_tail_q  <= '0;
      log_count_q <= '0;
      dropped_q   <= '0;
    end else begin
      log_tail_q  <= log_advance(log_tail_q, taken_count);
      log_head_q  <= log_advance(log_head_q, 2'(log_pop));
      log_count_q <= log_count_q + LOG_COUNT_W'(taken_count) - LOG_COUNT_W'(log_pop);
      begin
        logic [DROPPED_W:0] dropped_sum;
        dropped_sum = (writes(ADDR_LOG_STATUS) ? '0 : {1'b0, dropped_q}) +
            (DROPPED_W + 1)'(dropped_count);
        dropped_q <= dropped_sum[DROPPED_W] ? '1 : dropped_sum[DROPPED_W-1:0];
      end
    end
  end

  // INTERRUPT

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_q <= 1'b0;
    end else begin
      irq_q <= irq_enable_q && log_valid;
    end
  end

  assign irq = irq_q;

`ifndef SYNTHESIS
  // ASSERTIONS
  // The disable condition reads rst_n as data, which is harmless in checks.
  /* verilator lint_off SYNCASYNCNET */

  initial begin
    assert (LOG_DEPTH >= NUM_EVENTS && LOG_COUNT_W <= LOG_ENTRIES_W)
    else $error("error log depth out of range");
    assert (NUM_CODES == ERR_BLOCK_CODES + 1 && int'(ST_BAD_TIME) == ERR_BLOCK_CODES)
    else $error("error counters beyond the block do not match the status codes");
    assert (BIN_CLAIM_W <= STATUS_BIN_W)
    else $error("bin buffer depth does not fit the STATUS field");
    assert (ADDR_PERF[PERF_INDEX_W+1:0] == '0)
    else $error("performance counter block not aligned for its index");
  end

  assert property (@(posedge clk) disable iff (!rst_n) apb_req.psel && apb_req.penable |-> $past(
      apb_req.psel && !apb_req.penable
  ))
  else $error("APB access phase without a setup phase");

  assert property (@(posedge clk) disable iff (!rst_n)
      apb_req.psel && !apb_req.penable && running_q |=> apb_req.psel && apb_req.penable)
  else $error("APB setup phase not followed by an access phase");

  assert property (@(posedge clk) disable iff (!rst_n) apb_req.psel && apb_req.penable |-> $stable(
      apb_req.paddr
  ) && $stable(
      apb_req.pwrite
  ) && $stable(
      apb_req.pwdata
  ) && $stable(
      apb_req.pstrb
  ))
  else $error("APB request changed during the access phase");

  assert property (@(posedge clk) disable iff (!rst_n) apb_req.psel && apb_req.penable |->
      apb_rsp.pready)
  else $error("APB access phase with PREADY low");

  for (genvar c = 0; c < NUM_COUNTERS; c++) begin : gen_counter_checks
    assert property (@(posedge clk) disable iff (!rst_n) err_count_q[c] == '1 && !writes(
        err_count_addr(c + FIRST_COUNTED)
    ) |=> err_count_q[c] == '1)
    else $error("error counter wrapped");
  end

  assert property (@(posedge clk) disable iff (!rst_n) dropped_q == '1 && !writes(
      ADDR_LOG_STATUS
  ) |=> dropped_q == '1)
  else $error("dropped count wrapped");

  assert property (@(posedge clk) disable iff (!rst_n) 32'(log_count_q) <= LOG_DEPTH)
  else $error("error log count above its depth");

  assert property (@(posedge clk) disable iff (!rst_n) log_pop |-> log_valid)
  else $error("error log pop while empty");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
