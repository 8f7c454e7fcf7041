// Self-checking testbench of the AXI4 memory port with node, fill and spill clients.
module tb_mem_port;
  import xrt_pkg::*;

  localparam int NodeIds = 1 << MSHR_W;
  localparam int WindowLines = 1 << 16;
  localparam int SpillLines = 2048;  // 256 slots of 1 KB
  localparam logic [3:0] Cache = 4'b0011;
  localparam int DrainLimit = 20000;
  // Open fills and spills stay within what the ray slots can have in flight.
  localparam int FillLimit = 256;
  localparam int SpillLimit = 512;

  // CLOCK AND RESET

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = !clk;

  // DUT

  addr_t window_base;
  logic [LINE_W:0] window_lines;
  addr_t spill_base;
  logic node_ar_valid;
  logic node_ar_ready;
  logic [MSHR_W-1:0] node_ar_id;
  line_t node_ar_line;
  logic node_r_valid;
  logic [MSHR_W-1:0] node_r_id;
  beat_data_t node_r_data;
  logic node_r_error;
  logic node_r_last;
  logic fill_ar_valid;
  logic fill_ar_ready;
  slot_t fill_ar_slot;
  logic [4:0] fill_ar_block;
  logic fill_r_valid;
  beat_data_t fill_r_data;
  logic fill_r_error;
  logic spill_valid;
  logic spill_ready;
  slot_t spill_slot;
  logic [4:0] spill_block;
  beat_data_t spill_data;
  logic spill_b_valid;
  logic spill_b_error;
  logic outstanding;
  axi_req_t axi_req;
  axi_rsp_t axi_rsp;

  xrt_mem_port #(
      .CFG(XRT_CFG_DEFAULT)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .window_base  (window_base),
      .window_lines (window_lines),
      .spill_base   (spill_base),
      .node_ar_valid(node_ar_valid),
      .node_ar_ready(node_ar_ready),
      .node_ar_id   (node_ar_id),
      .node_ar_line (node_ar_line),
      .node_ar_record(1'b0),
      .node_ar_half  (1'b0),
      .node_r_valid (node_r_valid),
      .node_r_id    (node_r_id),
      .node_r_data  (node_r_data),
      .node_r_error (node_r_error),
      .node_r_last  (node_r_last),
      .fill_ar_valid(fill_ar_valid),
      .fill_ar_ready(fill_ar_ready),
      .fill_ar_slot (fill_ar_slot),
      .fill_ar_block(fill_ar_block),
      .fill_r_valid (fill_r_valid),
      .fill_r_data  (fill_r_data),
      .fill_r_error (fill_r_error),
      .spill_valid  (spill_valid),
      .spill_ready  (spill_ready),
      .spill_slot   (spill_slot),
      .spill_block  (spill_block),
      .spill_data   (spill_data),
      .spill_b_valid(spill_b_valid),
      .spill_b_error(spill_b_error),
      .outstanding  (outstanding),
      .axi_req      (axi_req),
      .axi_rsp      (axi_rsp)
  );

  // CHECK BOOKKEEPING

  int errors = 0;

  function automatic void check(input bit ok, input string what);
    if (!ok) begin
      errors++;
      $display("%0t MISMATCH %s", $time, what);
      if (errors > 20) $fatal(1, "FAIL: too many errors");
    end
  endfunction

  // Counters that show the traffic reached the corners it is meant to
  longint node_reads;
  longint fill_reads;
  longint spills;
  longint responses_with_error;
  longint spill_waits;  // spill presented while the stage was full
  longint interleaved_beats;
  longint first_cycle_accepts;
  longint resets_in_traffic;

  // Data of a read beat, made from the address the slave saw
  function automatic beat_data_t beat_pattern(addr_t addr, int beat);
    beat_data_t data;
    for (int k = 0; k < 8; k++) begin
      logic [63:0] x;
      x = {addr[31:0] ^ {16'b0, addr[47:32]}, 32'(beat * 8 + k)};
      x = x ^ (x >> 33);
      x = x * 64'hff51_afd7_ed55_8ccd;
      x = x ^ (x >> 29);
      data[k*32+:32] = x[31:0] ^ x[63:32];
    end
    return data;
  endfunction

  function automatic addr_t node_address(line_t line);
    return window_base + addr_t'(line) * 128;
  endfunction

  function automatic addr_t stack_address(slot_t slot, logic [4:0] block);
    return spill_base + addr_t'(slot) * 1024 + addr_t'(block) * 32;
  endfunction

  function automatic logic [1:0] random_resp(int error_percent);
    if ($urandom % 100 < error_percent) return 2'(1 + $urandom % 3);
    return 2'b00;
  endfunction

  // CLIENT MODEL

  typedef struct {
    addr_t addr;
    int beats_seen;
    bit issued;  // its AR has left the port
  } node_read_t;

  node_read_t node_open[NodeIds];
  bit node_busy[NodeIds];
  addr_t fill_expected[$];  // accepted fills waiting for their AR
  addr_t fill_waiting[$];  // fills waiting for their response
  addr_t aw_expected[$];
  beat_data_t w_expected[$];
  int spills_waiting;  // spills waiting for their B
  int open_transfers;  // what the outstanding output must reflect

  // SLAVE MODEL

  typedef struct {
    logic [AXI_ID_W-1:0] id;
    addr_t addr;
    int beats;
    int next_beat;
    longint due;
  } read_job_t;

  read_job_t read_jobs[$];
  longint b_due[$];
  int aw_done;
  int w_done;
  int b_created;

  // What the slave sent, in the order each client must see it
  typedef struct {
    beat_data_t data;
    logic [1:0] resp;
    bit last;
  } beat_t;

  beat_t node_sent[NodeIds][$];
  beat_t fill_sent[$];
  logic [1:0] b_sent[$];

  // Knobs of the current phase
  int node_percent;
  int fill_percent;
  int spill_percent;
  int ar_ready_percent;
  int aw_ready_percent;
  int w_ready_percent;
  int r_percent;
  int b_percent;
  int latency_max;
  int error_percent;
  bit traffic;

  longint cycle;

  task automatic model_reset();
    foreach (node_busy[i]) node_busy[i] = 1'b0;
    foreach (node_sent[i]) node_sent[i].delete();
    fill_expected.delete();
    fill_waiting.delete();
    aw_expected.delete();
    w_expected.delete();
    spills_waiting = 0;
    open_transfers = 0;
    read_jobs.delete();
    b_due.delete();
    aw_done = 0;
    w_done = 0;
    b_created = 0;
    fill_sent.delete();
    b_sent.delete();
  endtask

  // MONITOR

  // Payloads and valids seen at the previous edge, for the stability checks
  axi_req_t last_req;
  axi_rsp_t last_rsp;
  logic last_node_valid;
  logic last_fill_valid;
  logic last_spill_valid;

  int edges_after_reset;

  always @(posedge clk) begin
    if (rst_n) begin
      bit r_fire;
      bit b_fire;
      cycle++;

      // AXI requests hold still while they wait
      if (last_req.ar_valid && !last_rsp.ar_ready) begin
        check(axi_req.ar_valid && axi_req.ar == last_req.ar, "AR changed while waiting");
      end
      if (last_req.aw_valid && !last_rsp.aw_ready) begin
        check(axi_req.aw_valid && axi_req.aw == last_req.aw, "AW changed while waiting");
      end
      if (last_req.w_valid && !last_rsp.w_ready) begin
        check(axi_req.w_valid && axi_req.w == last_req.w, "W changed while waiting");
      end

      check(outstanding == (open_transfers != 0), $sformatf(
            "outstanding %0b with %0d transfers open", outstanding, open_transfers));
      // RREADY and BREADY rise at the first edge after reset
      if (edges_after_reset == 0) begin
        check(!axi_req.r_ready && !axi_req.b_ready, "RREADY or BREADY high before the first edge");
      end else begin
        check(axi_req.r_ready && axi_req.b_ready, "RREADY or BREADY low out of reset");
      end
      edges_after_reset++;

      // AR
      if (axi_req.ar_valid && axi_rsp.ar_ready) begin
        automatic axi_ax_t ar = axi_req.ar;
        automatic read_job_t job;
        check(ar.size == 3'd5 && ar.burst == AXI_BURST_INCR && ar.cache == Cache &&
              ar.prot == 3'b000, $sformatf("AR attributes %p", ar));
        if (ar.id[AXI_ID_W-1]) begin
          check(ar.id == AXI_ID_FILL && ar.len == 8'd0, $sformatf("fill AR id %h len %0d", ar.id,
                                                                   ar.len));
          check(fill_expected.size() != 0, "fill AR with no fill accepted");
          if (fill_expected.size() != 0) begin
            check(ar.addr == fill_expected[0], $sformatf(
                  "fill AR address %h, expected %h", ar.addr, fill_expected[0]));
            void'(fill_expected.pop_front());
          end
          job.beats = 1;
        end else begin
          automatic int id = int'(ar.id);
          check(ar.len == 8'd3, $sformatf("node AR len %0d", ar.len));
          check(node_busy[id] && !node_open[id].issued, $sformatf("node AR id %0d not expected",
                                                                  id));
          if (node_busy[id]) begin
            check(ar.addr == node_open[id].addr, $sformatf(
                  "node AR id %0d address %h, expected %h", id, ar.addr, node_open[id].addr));
            node_open[id].issued = 1'b1;
          end
          job.beats = 4;
        end
        job.id = ar.id;
        job.addr = ar.addr;
        job.next_beat = 0;
        job.due = cycle + $urandom_range(latency_max);
        read_jobs.push_back(job);
      end

      // AW and W
      if (axi_req.aw_valid && axi_rsp.aw_ready) begin
        automatic axi_ax_t aw = axi_req.aw;
        check(aw.id == AXI_ID_SPILL && aw.len == 8'd0 && aw.size == 3'd5 &&
              aw.burst == AXI_BURST_INCR && aw.cache == Cache && aw.prot == 3'b000, $sformatf(
              "AW attributes %p", aw));
        check(aw_expected.size() != 0, "AW with no spill accepted");
        if (aw_expected.size() != 0) begin
          check(aw.addr == aw_expected[0], $sformatf(
                "AW address %h, expected %h", aw.addr, aw_expected[0]));
          void'(aw_expected.pop_front());
        end
        aw_done++;
      end
      if (axi_req.w_valid && axi_rsp.w_ready) begin
        check(axi_req.w.strb == '1 && axi_req.w.last, "WSTRB or WLAST");
        check(w_expected.size() != 0, "W with no spill accepted");
        if (w_expected.size() != 0) begin
          check(axi_req.w.data == w_expected[0], "W data differs from the spill");
          void'(w_expected.pop_front());
        end
        w_done++;
      end
      while (b_created < aw_done && b_created < w_done) begin
        b_due.push_back(cycle + $urandom_range(latency_max));
        b_created++;
      end

      // R routing
      r_fire = axi_rsp.r_valid && axi_req.r_ready;
      check(node_r_valid == (r_fire && !axi_rsp.r.id[AXI_ID_W-1]), "node_r_valid");
      check(fill_r_valid == (r_fire && axi_rsp.r.id[AXI_ID_W-1]), "fill_r_valid");
      if (node_r_valid) begin
        automatic int id = int'(node_r_id);
        check(node_r_id == axi_rsp.r.id[MSHR_W-1:0], "node_r_id differs from RID");
        check(node_busy[id] && node_open[id].issued && node_sent[id].size() != 0, $sformatf(
              "node response for idle id %0d", id));
        if (node_busy[id] && node_sent[id].size() != 0) begin
          automatic beat_t sent = node_sent[id].pop_front();
          automatic int beat = node_open[id].beats_seen;
          check(node_r_data == sent.data && node_r_error == (sent.resp != 2'b00) &&
                node_r_last == sent.last, $sformatf("node beat of id %0d differs from RDATA",
                                                    id));
          check(node_r_data == beat_pattern(node_open[id].addr, beat), $sformatf(
                "node beat %0d of id %0d is not the data of its line", beat, id));
          check(node_r_last == (beat == 3), $sformatf("node_r_last on beat %0d", beat));
          if (node_r_error) responses_with_error++;
          node_open[id].beats_seen++;
          if (node_r_last) begin
            node_busy[id] = 1'b0;
            open_transfers--;
          end
        end
      end
      if (fill_r_valid) begin
        check(fill_waiting.size() != 0 && fill_sent.size() != 0, "fill response with no fill");
        if (fill_waiting.size() != 0 && fill_sent.size() != 0) begin
          automatic beat_t sent = fill_sent.pop_front();
          automatic addr_t addr = fill_waiting.pop_front();
          check(fill_r_data == sent.data && fill_r_error == (sent.resp != 2'b00),
                "fill response differs from RDATA");
          check(fill_r_data == beat_pattern(addr, 0), $sformatf(
                "fill response is not the data of block %h", addr));
          if (fill_r_error) responses_with_error++;
          open_transfers--;
        end
      end

      // B routing
      b_fire = axi_rsp.b_valid && axi_req.b_ready;
      check(spill_b_valid == b_fire, "spill_b_valid");
      if (spill_b_valid) begin
        check(spills_waiting != 0 && b_sent.size() != 0, "B with no spill open");
        if (b_sent.size() != 0) begin
          check(spill_b_error == (b_sent.pop_front() != 2'b00), "spill_b_error");
        end
        if (spill_b_error) responses_with_error++;
        spills_waiting--;
        open_transfers--;
      end

      // client requests
      if (spill_valid && !spill_ready) spill_waits++;
      if (node_ar_valid && node_ar_ready) begin
        automatic int id = int'(node_ar_id);
        check(!node_busy[id], $sformatf("testbench reused node id %0d", id));
        node_busy[id] = 1'b1;
        node_open[id].addr = node_address(node_ar_line);
        node_open[id].beats_seen = 0;
        node_open[id].issued = 1'b0;
        node_reads++;
        open_transfers++;
      end
      if (fill_ar_valid && fill_ar_ready) begin
        fill_expected.push_back(stack_address(fill_ar_slot, fill_ar_block));
        fill_waiting.push_back(stack_address(fill_ar_slot, fill_ar_block));
        fill_reads++;
        open_transfers++;
      end
      if (spill_valid && spill_ready) begin
        aw_expected.push_back(stack_address(spill_slot, spill_block));
        w_expected.push_back(spill_data);
        spills_waiting++;
        spills++;
        open_transfers++;
      end

      last_req = axi_req;
      last_rsp = axi_rsp;
      last_node_valid = node_ar_valid && !node_ar_ready;
      last_fill_valid = fill_ar_valid && !fill_ar_ready;
      last_spill_valid = spill_valid && !spill_ready;
    end else begin
      edges_after_reset = 0;
      last_req = '0;
      last_rsp = '0;
      last_node_valid = 1'b0;
      last_fill_valid = 1'b0;
      last_spill_valid = 1'b0;
    end
  end

  // CLIENT DRIVERS

  function automatic int free_node_id();
    int choices[$];
    foreach (node_busy[i]) if (!node_busy[i]) choices.push_back(i);
    if (choices.size() == 0) return -1;
    return choices[$urandom%choices.size()];
  endfunction

  // A request that was not taken stays on its port unchanged.
  always @(negedge clk) begin
    if (traffic && rst_n) begin
      if (!last_node_valid) begin
        automatic int id = free_node_id();
        node_ar_valid = 1'b0;
        if (id >= 0 && $urandom % 100 < node_percent) begin
          node_ar_valid = 1'b1;
          node_ar_id = MSHR_W'(id);
          node_ar_line = line_t'($urandom % WindowLines);
        end else begin
          node_ar_id = MSHR_W'($urandom);
          node_ar_line = line_t'($urandom);
        end
      end
      if (!last_fill_valid) begin
        fill_ar_valid = fill_waiting.size() < FillLimit && $urandom % 100 < fill_percent;
        fill_ar_slot  = slot_t'($urandom);
        fill_ar_block = 5'($urandom);
      end
      if (!last_spill_valid) begin
        spill_valid = spills_waiting < SpillLimit && $urandom % 100 < spill_percent;
        spill_slot  = slot_t'($urandom);
        spill_block = 5'($urandom);
        spill_data  = {$urandom, $urandom, $urandom, $urandom,
                       $urandom, $urandom, $urandom, $urandom};
      end
    end
  end

  // SLAVE DRIVER

  bit burst_open;  // the last beat sent did not end its burst
  logic [AXI_ID_W-1:0] last_beat_id;

  always @(negedge clk) begin
    if (rst_n) begin
      axi_rsp.ar_ready = $urandom % 100 < ar_ready_percent;
      axi_rsp.aw_ready = $urandom % 100 < aw_ready_percent;
      axi_rsp.w_ready  = $urandom % 100 < w_ready_percent;

      // A beat driven last cycle was taken, because RREADY is high
      axi_rsp.r_valid  = 1'b0;
      if ($urandom % 100 < r_percent) begin
        automatic int eligible[$];
        automatic bit fill_seen = 1'b0;
        foreach (read_jobs[j]) begin
          automatic bit is_fill = read_jobs[j].id[AXI_ID_W-1];
          if (read_jobs[j].due <= cycle && !(is_fill && fill_seen)) eligible.push_back(j);
          if (is_fill) fill_seen = 1'b1;
        end
        if (eligible.size() != 0) begin
          automatic int j = eligible[$urandom%eligible.size()];
          automatic beat_t beat;
          beat.data = beat_pattern(read_jobs[j].addr, read_jobs[j].next_beat);
          beat.resp = random_resp(error_percent);
          beat.last = read_jobs[j].next_beat == read_jobs[j].beats - 1;
          axi_rsp.r_valid = 1'b1;
          axi_rsp.r.id = read_jobs[j].id;
          axi_rsp.r.data = beat.data;
          axi_rsp.r.resp = beat.resp;
          axi_rsp.r.last = beat.last;
          if (read_jobs[j].id[AXI_ID_W-1]) fill_sent.push_back(beat);
          else node_sent[read_jobs[j].id[MSHR_W-1:0]].push_back(beat);
          if (burst_open && beat.data != '0 && last_beat_id != read_jobs[j].id) begin
            interleaved_beats++;
          end
          burst_open = !beat.last;
          last_beat_id = read_jobs[j].id;
          read_jobs[j].next_beat++;
          if (beat.last) read_jobs.delete(j);
        end
      end
      if (!axi_rsp.r_valid) begin
        axi_rsp.r = axi_r_t'({$urandom, $urandom, $urandom, $urandom, $urandom, $urandom,
                              $urandom, $urandom, $urandom});
      end

      axi_rsp.b_valid = 1'b0;
      axi_rsp.b.id = AXI_ID_W'($urandom);
      axi_rsp.b.resp = 2'($urandom);
      if (b_due.size() != 0 && b_due[0] <= cycle && $urandom % 100 < b_percent) begin
        void'(b_due.pop_front());
        axi_rsp.b_valid = 1'b1;
        axi_rsp.b.id = AXI_ID_SPILL;
        axi_rsp.b.resp = random_resp(error_percent);
        b_sent.push_back(axi_rsp.b.resp);
      end
    end
  end

  // RESET

  task automatic random_window();
    window_base  = addr_t'({$urandom, $urandom}) & 48'h7FFF_FFFF_FF80;
    window_lines = (LINE_W + 1)'(WindowLines);
    spill_base   = ((window_base + 1023) & ~addr_t'(1023)) +
        addr_t'($urandom % ((WindowLines - SpillLines) / 8)) * 1024;
  endtask

  task automatic quiet_inputs();
    node_ar_valid = 1'b0;
    fill_ar_valid = 1'b0;
    spill_valid = 1'b0;
    axi_rsp = '0;
  endtask

  // Every valid and ready output is low in reset.
  task automatic check_reset_outputs(input string where);
    check(!node_ar_ready && !fill_ar_ready && !spill_ready && !node_r_valid && !fill_r_valid &&
          !spill_b_valid && !outstanding, $sformatf("%s: port output high in reset", where));
    check(!axi_req.ar_valid && !axi_req.aw_valid && !axi_req.w_valid && !axi_req.r_ready &&
          !axi_req.b_ready, $sformatf("%s: AXI output high in reset", where));
  endtask

  // Reset at a time off the clock edge, with the slave reset alongside.
  // Requests are then presented in the first cycle after reset, where the
  // readies are still low, and must be taken at the second edge.
  task automatic reset_with_first_cycle_requests(input string where);
    #2;
    rst_n = 1'b0;
    traffic = 1'b0;
    #1;
    check_reset_outputs(where);
    quiet_inputs();
    repeat (2) @(negedge clk);
    check_reset_outputs(where);
    model_reset();
    burst_open = 1'b0;
    random_window();
    rst_n = 1'b1;
    node_ar_valid = 1'b1;
    node_ar_id = MSHR_W'($urandom);
    node_ar_line = line_t'($urandom % WindowLines);
    fill_ar_valid = 1'b1;
    fill_ar_slot = slot_t'($urandom);
    fill_ar_block = 5'($urandom);
    spill_valid = 1'b1;
    spill_slot = slot_t'($urandom);
    spill_block = 5'($urandom);
    spill_data = {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
    #1;
    check(!node_ar_ready && !fill_ar_ready && !spill_ready, $sformatf(
          "%s: ready before the first edge", where));
    @(posedge clk);
    #1;
    check(node_ar_ready && fill_ar_ready && spill_ready, $sformatf(
          "%s: request of the first cycle not taken at the second edge", where));
    if (node_ar_ready && fill_ar_ready && spill_ready) first_cycle_accepts++;
    @(posedge clk);
    @(negedge clk);
    node_ar_valid = 1'b0;
    fill_ar_valid = 1'b0;
    spill_valid = 1'b0;
    traffic = 1'b1;
  endtask

  // TEST PHASES

  task automatic drain(input string phase);
    int waited = 0;
    // Called at a falling edge, where the driver may already have run
    traffic = 1'b0;
    forever begin
      if (!last_node_valid) node_ar_valid = 1'b0;
      if (!last_fill_valid) fill_ar_valid = 1'b0;
      if (!last_spill_valid) spill_valid = 1'b0;
      if (!(node_ar_valid || fill_ar_valid || spill_valid) || waited >= DrainLimit) break;
      @(negedge clk);
      waited++;
    end
    ar_ready_percent = 70;
    aw_ready_percent = 70;
    w_ready_percent = 70;
    r_percent = 80;
    b_percent = 80;
    while (open_transfers != 0 && waited < DrainLimit) begin
      @(negedge clk);
      waited++;
    end
    repeat (3) @(negedge clk);
    check(open_transfers == 0, $sformatf("%s: %0d transfers never completed", phase,
                                         open_transfers));
    check(!outstanding, $sformatf("%s: outstanding high when idle", phase));
    check(aw_expected.size() == 0 && w_expected.size() == 0 && fill_expected.size() == 0,
          $sformatf("%s: requests never reached AXI", phase));
  endtask

  task automatic run_phase(input string name, input int length, input int node, input int fill,
                           input int spill, input int ar, input int aw, input int w, input int r,
                           input int b, input int latency, input int error);
    $display("%s", name);
    node_percent = node;
    fill_percent = fill;
    spill_percent = spill;
    ar_ready_percent = ar;
    aw_ready_percent = aw;
    w_ready_percent = w;
    r_percent = r;
    b_percent = b;
    latency_max = latency;
    error_percent = error;
    traffic = 1'b1;
    repeat (length) @(negedge clk);
    drain(name);
  endtask

  initial begin
    quiet_inputs();
    traffic = 1'b0;
    cycle = 0;
    node_reads = 0;
    fill_reads = 0;
    spills = 0;
    responses_with_error = 0;
    spill_waits = 0;
    interleaved_beats = 0;
    first_cycle_accepts = 0;
    resets_in_traffic = 0;
    model_reset();
    random_window();
    repeat (3) @(negedge clk);
    reset_with_first_cycle_requests("power-on");
    drain("first cycle");

    //        name                          cycles node fill spill ar  aw  w   r   b  lat err
    run_phase("balanced traffic", 20000, 40, 20, 20, 60, 60, 60, 60, 60, 12, 10);
    run_phase("spills against AW and W backpressure", 20000, 10, 10, 90, 60, 25, 40, 50, 50, 8, 10);
    run_phase("spills with W ahead of AW", 10000, 0, 0, 80, 50, 10, 90, 50, 50, 4, 10);
    run_phase("reads against AR backpressure", 20000, 80, 40, 10, 20, 80, 80, 70, 70, 30, 10);
    run_phase("full rate", 10000, 100, 100, 100, 100, 100, 100, 100, 100, 0, 5);
    run_phase("long latency", 10000, 50, 30, 30, 80, 80, 80, 30, 30, 200, 20);

    $display("reset in traffic");
    node_percent = 50;
    fill_percent = 30;
    spill_percent = 60;
    ar_ready_percent = 50;
    aw_ready_percent = 40;
    w_ready_percent = 40;
    r_percent = 60;
    b_percent = 60;
    latency_max = 16;
    error_percent = 10;
    traffic = 1'b1;
    repeat (20) begin
      repeat (200 + $urandom % 300) @(negedge clk);
      if (open_transfers != 0) resets_in_traffic++;
      reset_with_first_cycle_requests("reset in traffic");
    end
    drain("reset in traffic");

    $display("%0d node reads, %0d fills, %0d spills, %0d error responses", node_reads, fill_reads,
             spills, responses_with_error);
    $display("%0d spills waited on a full stage, %0d interleaved beats, %0d first-cycle accepts",
             spill_waits, interleaved_beats, first_cycle_accepts);
    $display("%0d resets with transfers open", resets_in_traffic);
    if (errors != 0 || node_reads < 10000 || fill_reads < 5000 || spills < 10000 ||
        spill_waits < 1000 || interleaved_beats < 1000 || responses_with_error < 1000 ||
        first_cycle_accepts != 21 || resets_in_traffic < 10) begin
      $fatal(1, "FAIL: %0d errors", errors);
    end
    $display("PASS");
    $finish;
  end

endmodule
