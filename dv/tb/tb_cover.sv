module tb_cover
  import xrt_pkg::*;
(
    input logic     clk,
    input logic     rst_n,
    input logic     ray_valid,
    input logic     ray_ready,
    input ray_req_t ray,
    input logic     resp_valid,
    input logic     resp_ready,
    input resp_t    resp,
    input axi_req_t axi_req,
    input axi_rsp_t axi_rsp,
    // fetch S1 and miss register allocation
    input logic lookup_valid,
    input fetch_req_t lookup,
    input logic lookup_hit,
    input logic alloc_valid,
    input logic [MSHR_W-1:0] alloc_index
);

  // MODEL EVENTS

  // Bit numbers of the cover events reported by the DPI side
  typedef enum int {
    EV_PLANE_POS_ZERO        = 0,
    EV_PLANE_NEG_ZERO        = 1,
    EV_ANCESTOR_REF          = 2,
    EV_ANCESTOR_VISIT_LIMIT  = 3,
    EV_RESUME_REREAD         = 4,
    EV_RESUME_REREAD_BLAS    = 5,
    EV_INST_FORCE_OPAQUE     = 6,
    EV_INST_FORCE_NON_OPAQUE = 7,
    EV_INST_DISABLE_CULL     = 8,
    EV_INST_FLIP_FACING      = 9,
    EV_INST_BOTH_FORCE       = 10,
    EV_INST_MASKED_OUT       = 11,
    EV_WRITE_ERROR_END       = 12,
    EV_WRITE_ERROR_LOG       = 13,
    EV_FILL_ERROR_END        = 14,
    EV_FILL_ERROR_LOG        = 15,
    EV_BAD_MATRIX            = 16,
    EV_WRITE_ERROR_AFTER_END = 17,
    EV_FILL_ERROR_AFTER_END  = 18,
    EV_DROP_VISIT_LIMIT      = 19,
    EV_DROP_STACK_OVERFLOW   = 20,
    EV_WINDOW_SPILL_END      = 21,
    EV_WINDOW_AFTER_SPILL    = 22,
    EV_WINDOW_BLAS_ENTRY     = 23,
    EV_WINDOW_SPILL_LOG      = 24,
    EV_WINDOW_NEAR_ERROR     = 25,
    EV_WINDOW_SPILL_OPEN     = 26,
    EV_WIDE_ENTERED_0        = 27,  // up to 35, a wide node entered 0 to 8 children
    EV_WIDE_EXP_MIN          = 36,
    EV_WIDE_EXP_MAX          = 37,
    EV_WIDE_VALID_NONE       = 38,
    EV_WIDE_VALID_ALL        = 39,
    EV_WIDE_ORIGIN_NAN       = 40,
    EV_WIDE_ORIGIN_INF       = 41,
    EV_WIDE_LO_ROUNDED       = 42,
    EV_WIDE_HI_ROUNDED       = 43,
    EV_WIDE_INVERTED_ENTERED = 44,
    EV_WIDE_FP32_PARENT      = 45,
    EV_WIDE_WIDE_PARENT      = 46,
    EV_WIDE_TLAS_ROOT        = 47,
    EV_WIDE_BLAS_ROOT        = 48,
    EV_WIDE_PUSH7_CROSS      = 49,
    EV_WIDE_PUSH7_REFILL     = 50,
    EV_MOTION_ENTERED        = 51,
    EV_MOTION_BAD_INTERP     = 52,
    EV_MOTION_BAD_M1         = 53,
    EV_MOTION_TIME_NEG_ZERO  = 54,
    EV_MOTION_TIME_ONE       = 55,
    EV_ORIENTED_SLOPES_POS   = 56,
    EV_ORIENTED_SLOPES_NEG   = 57,
    EV_ORIENTED_SLOPES_OPP   = 58,
    EV_ORIENTED_SLOPE_POS_0  = 59,
    EV_ORIENTED_SLOPE_NEG_0  = 60,
    EV_ORIENTED_ENTERED      = 61,
    EV_ORIENTED_REJECTED     = 62,
    EV_ORIENTED_NONE_VALID   = 63,
    EV_MOTION_CACHED         = 64,  // from here on sampled by this module
    EV_MOTION_MEETS_HALF     = 65,
    EV_MOTION_MEETS_LINE     = 66,
    EV_MOTION_READ_ERROR     = 67
  } event_e;

  localparam int EVENTS = 64;  // bits reported by the DPI side, the whole word

  covergroup cg_model with function sample (int event_index);
    cp_event: coverpoint event_index {
      bins plane_pos_zero = {EV_PLANE_POS_ZERO};
      bins plane_neg_zero = {EV_PLANE_NEG_ZERO};
      bins ancestor_ref = {EV_ANCESTOR_REF};
      bins ancestor_visit_limit = {EV_ANCESTOR_VISIT_LIMIT};
      bins resume_reread = {EV_RESUME_REREAD};
      bins resume_reread_blas = {EV_RESUME_REREAD_BLAS};
      bins inst_force_opaque = {EV_INST_FORCE_OPAQUE};
      bins inst_force_non_opaque = {EV_INST_FORCE_NON_OPAQUE};
      bins inst_disable_cull = {EV_INST_DISABLE_CULL};
      bins inst_flip_facing = {EV_INST_FLIP_FACING};
      bins inst_both_force = {EV_INST_BOTH_FORCE};
      bins inst_masked_out = {EV_INST_MASKED_OUT};
      bins write_error_end = {EV_WRITE_ERROR_END};
      bins write_error_log = {EV_WRITE_ERROR_LOG};
      bins fill_error_end = {EV_FILL_ERROR_END};
      bins fill_error_log = {EV_FILL_ERROR_LOG};
      bins bad_matrix = {EV_BAD_MATRIX};
      bins write_error_after_end = {EV_WRITE_ERROR_AFTER_END};
      bins fill_error_after_end = {EV_FILL_ERROR_AFTER_END};
      bins drop_visit_limit = {EV_DROP_VISIT_LIMIT};
      bins drop_stack_overflow = {EV_DROP_STACK_OVERFLOW};
      bins window_spill_end = {EV_WINDOW_SPILL_END};
      bins window_after_spill = {EV_WINDOW_AFTER_SPILL};
      bins window_blas_entry = {EV_WINDOW_BLAS_ENTRY};
      bins window_spill_log = {EV_WINDOW_SPILL_LOG};
      bins window_near_error = {EV_WINDOW_NEAR_ERROR};
      bins window_spill_open = {EV_WINDOW_SPILL_OPEN};
    }
  endgroup

  // WIDE NODES

  covergroup cg_wide with function sample (int event_index);
    cp_entered: coverpoint event_index {
      bins count_0 = {EV_WIDE_ENTERED_0};
      bins count_1 = {EV_WIDE_ENTERED_0 + 1};
      bins count_2 = {EV_WIDE_ENTERED_0 + 2};
      bins count_3 = {EV_WIDE_ENTERED_0 + 3};
      bins count_4 = {EV_WIDE_ENTERED_0 + 4};
      bins count_5 = {EV_WIDE_ENTERED_0 + 5};
      bins count_6 = {EV_WIDE_ENTERED_0 + 6};
      bins count_7 = {EV_WIDE_ENTERED_0 + 7};
      bins count_8 = {EV_WIDE_ENTERED_0 + 8};
    }
    cp_event: coverpoint event_index {
      bins exponent_min = {EV_WIDE_EXP_MIN};
      bins exponent_max = {EV_WIDE_EXP_MAX};
      bins valid_none = {EV_WIDE_VALID_NONE};
      bins valid_all = {EV_WIDE_VALID_ALL};
      bins origin_nan = {EV_WIDE_ORIGIN_NAN};
      bins origin_inf = {EV_WIDE_ORIGIN_INF};
      bins lo_plane_rounded = {EV_WIDE_LO_ROUNDED};
      bins hi_plane_rounded = {EV_WIDE_HI_ROUNDED};
      bins inverted_entered = {EV_WIDE_INVERTED_ENTERED};
      bins fp32_parent = {EV_WIDE_FP32_PARENT};
      bins wide_parent = {EV_WIDE_WIDE_PARENT};
      bins tlas_root = {EV_WIDE_TLAS_ROOT};
      bins blas_root = {EV_WIDE_BLAS_ROOT};
      bins seven_push_cross = {EV_WIDE_PUSH7_CROSS};
      bins seven_push_refill = {EV_WIDE_PUSH7_REFILL};
    }
    cp_oriented: coverpoint event_index {
      bins slopes_positive = {EV_ORIENTED_SLOPES_POS};
      bins slopes_negative = {EV_ORIENTED_SLOPES_NEG};
      bins slopes_opposite = {EV_ORIENTED_SLOPES_OPP};
      bins slope_pos_zero = {EV_ORIENTED_SLOPE_POS_0};
      bins slope_neg_zero = {EV_ORIENTED_SLOPE_NEG_0};
      bins child_entered = {EV_ORIENTED_ENTERED};
      bins child_rejected = {EV_ORIENTED_REJECTED};
      bins no_valid_child = {EV_ORIENTED_NONE_VALID};
    }
  endgroup

  // MOTION RECORDS

  covergroup cg_motion with function sample (int event_index);
    cp_event: coverpoint event_index {
      bins entered = {EV_MOTION_ENTERED};
      bins bad_interpolated = {EV_MOTION_BAD_INTERP};
      bins bad_m1 = {EV_MOTION_BAD_M1};
      bins time_neg_zero = {EV_MOTION_TIME_NEG_ZERO};
      bins time_one = {EV_MOTION_TIME_ONE};
      bins cached = {EV_MOTION_CACHED};
      bins meets_half = {EV_MOTION_MEETS_HALF};
      bins meets_line = {EV_MOTION_MEETS_LINE};
      bins read_error = {EV_MOTION_READ_ERROR};
    }
  endgroup

  // STATUS CODES AND LOG EVENTS

  covergroup cg_status with function sample (int status);
    cp_status: coverpoint status {
      bins hit = {ST_HIT};
      bins miss = {ST_MISS};
      bins bad_origin = {ST_BAD_ORIGIN};
      bins bad_direction = {ST_BAD_DIRECTION};
      bins zero_direction = {ST_ZERO_DIRECTION};
      bins bad_interval = {ST_BAD_INTERVAL};
      bins bad_flags = {ST_BAD_FLAGS};
      bins mask_zero = {ST_MASK_ZERO};
      bins visit_limit = {ST_VISIT_LIMIT};
      bins window = {ST_WINDOW};
      bins nested_instance = {ST_NESTED_INSTANCE};
      bins axi_read = {ST_AXI_READ};
      bins axi_write = {ST_AXI_WRITE};
      bins stack_overflow = {ST_STACK_OVERFLOW};
      bins bad_time = {ST_BAD_TIME};
    }
  endgroup

  covergroup cg_log with function sample (int code);
    cp_code: coverpoint code {
      bins bad_origin = {ST_BAD_ORIGIN};
      bins bad_direction = {ST_BAD_DIRECTION};
      bins zero_direction = {ST_ZERO_DIRECTION};
      bins bad_interval = {ST_BAD_INTERVAL};
      bins bad_flags = {ST_BAD_FLAGS};
      bins mask_zero = {ST_MASK_ZERO};
      bins visit_limit = {ST_VISIT_LIMIT};
      bins window = {ST_WINDOW};
      bins nested_instance = {ST_NESTED_INSTANCE};
      bins axi_read = {ST_AXI_READ};
      bins axi_write = {ST_AXI_WRITE};
      bins stack_overflow = {ST_STACK_OVERFLOW};
      bins bad_matrix = {ST_BAD_MATRIX};
      bins bad_resume = {ST_BAD_RESUME};
      bins bad_time = {ST_BAD_TIME};
    }
  endgroup

  // RESUME COMMANDS

  covergroup cg_resume with function sample (int cmd, bit stale);
    cp_cmd: coverpoint cmd {
      bins accept = {CMD_ACCEPT};
      bins ignore = {CMD_IGNORE};
      bins finish = {CMD_END};
      bins reserved = {3};
    }
    cp_stale: coverpoint stale {bins current = {0}; bins stale = {1};}
    x_cmd_stale: cross cp_cmd, cp_stale;
  endgroup

  // READ ERROR BEATS

  // Node reads by beat position, and the single beat of a stack fill
  covergroup cg_read_error with function sample (int position);
    cp_position: coverpoint position {
      bins node_beat_0 = {0};
      bins node_beat_1 = {1};
      bins node_beat_2 = {2};
      bins node_beat_3 = {3};
      bins fill_beat = {4};
    }
  endgroup

  // BIN BUFFER

  typedef enum int {
    BIN_FULL           = 0,
    BIN_CTRL_WRITE     = 1,
    BIN_SKIP_WRITE     = 2,
    BIN_MODE_OFF       = 3,
    BIN_MODE_CELL      = 4,
    BIN_MODE_OCTANT    = 5,
    BIN_MODE_RESERVED  = 6,
    BIN_SKIP_ZERO      = 7,
    BIN_SKIP_MAX       = 8,
    BIN_WINDOW_REFUSED = 9,
    BIN_RESET_ENTRIES  = 10
  } bin_event_e;

  covergroup cg_bin with function sample (int event_index);
    cp_event: coverpoint event_index {
      bins buffer_full = {BIN_FULL};
      bins ctrl_write = {BIN_CTRL_WRITE};
      bins skip_write = {BIN_SKIP_WRITE};
      bins mode_off = {BIN_MODE_OFF};
      bins mode_cell = {BIN_MODE_CELL};
      bins mode_cell_octant = {BIN_MODE_OCTANT};
      bins mode_reserved = {BIN_MODE_RESERVED};
      bins skip_zero = {BIN_SKIP_ZERO};
      bins skip_max = {BIN_SKIP_MAX};
      bins window_refused = {BIN_WINDOW_REFUSED};
      bins reset_with_entries = {BIN_RESET_ENTRIES};
    }
  endgroup

  cg_model model_cov = new();
  cg_wide wide_cov = new();
  cg_motion motion_cov = new();
  cg_status status_cov = new();
  cg_log log_cov = new();
  cg_resume resume_cov = new();
  cg_read_error read_error_cov = new();
  cg_bin bin_cov = new();

  function automatic void sample_events(longint unsigned bits);
    for (int k = 0; k < EVENTS; k++)
      if (bits[k]) begin
        if (k < EV_WIDE_ENTERED_0) model_cov.sample(k);
        else if (k < EV_MOTION_ENTERED || k >= EV_ORIENTED_SLOPES_POS) wide_cov.sample(k);
        else motion_cov.sample(k);
      end
  endfunction

  // A spill fault ended a ray while a spill write of its slot was open
  function automatic void sample_window_open();
    model_cov.sample(EV_WINDOW_SPILL_OPEN);
  endfunction

  function automatic void sample_log(int code);
    log_cov.sample(code);
  endfunction

  function automatic void sample_resume(int cmd, bit stale);
    resume_cov.sample(cmd, stale);
  endfunction

  function automatic void sample_read_error(bit fill, int beat);
    read_error_cov.sample(fill ? 4 : beat);
  endfunction

  // STATUS read 256 entries while ray_ready was low
  function automatic void sample_bin_full();
    bin_cov.sample(BIN_FULL);
  endfunction

  // BIN_CTRL (skip = 0) or BIN_SKIP written while rays were in flight
  function automatic void sample_bin_write(bit skip, int value);
    if (skip) begin
      bin_cov.sample(BIN_SKIP_WRITE);
      if (value == 0) bin_cov.sample(BIN_SKIP_ZERO);
      if (value == 15) bin_cov.sample(BIN_SKIP_MAX);
    end else begin
      bin_cov.sample(BIN_CTRL_WRITE);
      bin_cov.sample(BIN_MODE_OFF + (value & 3));
    end
  endfunction

  function automatic void sample_window_refused();
    bin_cov.sample(BIN_WINDOW_REFUSED);
  endfunction

  function automatic void sample_bin_reset();
    bin_cov.sample(BIN_RESET_ENTRIES);
  endfunction

  // PORT EVENTS

  logic ray_fire;
  logic resp_final;
  logic aw_fire;
  logic b_fire;
  logic node_error_beat;
  logic b_error;
  int   spill_writes_open;  // AW accepted, B not yet seen

  assign ray_fire = ray_valid && ray_ready;
  assign resp_final = resp_valid && resp_ready && resp.kind == RESP_FINAL;
  assign aw_fire = axi_req.aw_valid && axi_rsp.aw_ready;
  assign b_fire = axi_rsp.b_valid && axi_req.b_ready;
  assign node_error_beat = axi_rsp.r_valid && axi_req.r_ready && axi_rsp.r.id != AXI_ID_FILL &&
      axi_rsp.r.resp != AXI_RESP_OKAY;
  assign b_error = b_fire && axi_rsp.b.resp != AXI_RESP_OKAY;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) spill_writes_open <= 0;
    else spill_writes_open <= spill_writes_open + int'(aw_fire) - int'(b_fire);
  end

  always @(posedge clk) if (rst_n && resp_final) status_cov.sample(int'(resp.status));

  // MOTION RECORD READS
  // Each miss register takes the kind of the lookup that allocated it. Its
  // read at the port then shows which reads of one line are open together.

  typedef enum logic [1:0] {
    READ_UNKNOWN,
    READ_LINE,
    READ_HALF,
    READ_MOTION
  } read_kind_e;

  localparam int REGS = 128;

  read_kind_e reg_kind[REGS];
  logic read_open[REGS];
  logic [ADDR_W-8:0] read_line[REGS];

  function automatic bit kinds_meet(read_kind_e a, read_kind_e b, read_kind_e other);
    return a == READ_MOTION && b == other || b == READ_MOTION && a == other;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      foreach (read_open[m]) begin
        read_open[m] = 1'b0;
        reg_kind[m]  = READ_UNKNOWN;
      end
    end else begin
      if (lookup_valid && lookup.kind == FETCH_INST && lookup.motion && lookup_hit)
        motion_cov.sample(EV_MOTION_CACHED);
      if (alloc_valid)
        reg_kind[alloc_index] = lookup.kind != FETCH_INST ? READ_LINE :
            lookup.motion ? READ_MOTION : READ_HALF;

      if (axi_req.ar_valid && axi_rsp.ar_ready && axi_req.ar.id != AXI_ID_FILL) begin
        int id;
        id = int'(axi_req.ar.id[MSHR_W-1:0]);
        if (reg_kind[id] == READ_MOTION && (axi_req.ar.len != 8'd3 || axi_req.ar.addr[6:0] != 0) ||
            reg_kind[id] == READ_HALF && axi_req.ar.len != 8'd1)
          $error("record read of kind %s at %h with length %0d", reg_kind[id].name(),
                 axi_req.ar.addr, axi_req.ar.len + 1);
        foreach (read_open[m]) begin
          if (read_open[m] && read_line[m] == axi_req.ar.addr[ADDR_W-1:7]) begin
            if (kinds_meet(reg_kind[m], reg_kind[id], READ_HALF))
              motion_cov.sample(EV_MOTION_MEETS_HALF);
            if (kinds_meet(reg_kind[m], reg_kind[id], READ_LINE))
              motion_cov.sample(EV_MOTION_MEETS_LINE);
          end
        end
        read_open[id] = 1'b1;
        read_line[id] = axi_req.ar.addr[ADDR_W-1:7];
      end

      if (axi_rsp.r_valid && axi_req.r_ready && axi_rsp.r.id != AXI_ID_FILL) begin
        int id;
        id = int'(axi_rsp.r.id[MSHR_W-1:0]);
        if (axi_rsp.r.resp != AXI_RESP_OKAY && reg_kind[id] == READ_MOTION)
          motion_cov.sample(EV_MOTION_READ_ERROR);
        if (axi_rsp.r.last) read_open[id] = 1'b0;
      end
    end
  end

  // CORNER CASES AT THE PORTS

  c_ray_mask_zero :
  cover property (@(posedge clk) disable iff (!rst_n) ray_fire && ray.mask == 8'h00);

  c_ray_dir_pos_zero :
  cover property (@(posedge clk) disable iff (!rst_n)
      ray_fire && (ray.dir[0] == 32'h0000_0000 || ray.dir[1] == 32'h0000_0000 ||
                   ray.dir[2] == 32'h0000_0000));

  c_ray_dir_neg_zero :
  cover property (@(posedge clk) disable iff (!rst_n)
      ray_fire && (ray.dir[0] == 32'h8000_0000 || ray.dir[1] == 32'h8000_0000 ||
                   ray.dir[2] == 32'h8000_0000));

  c_ray_wide_root :
  cover property (@(posedge clk) disable iff (!rst_n)
      ray_fire && ray.tlas_root[31:29] == 3'b001);

  c_spill_open_at_read_error :
  cover property (@(posedge clk) disable iff (!rst_n) node_error_beat && spill_writes_open > 0);

  c_write_error :
  cover property (@(posedge clk) disable iff (!rst_n) b_error);

endmodule
