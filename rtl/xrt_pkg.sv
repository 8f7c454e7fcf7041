// Configuration, payload types, codes and memory formats of the traversal unit.
package xrt_pkg;

  import xrt_fp_pkg::*;

  // CONFIGURATION

  typedef struct packed {
    int unsigned num_slots;         // ray slots
    int unsigned num_mshr;          // node miss registers
    int unsigned cache_sets;
    int unsigned cache_ways;
    int unsigned ring_depth;        // on-chip stack entries per ray
    int unsigned stack_limit;       // entries per ray, on chip plus spilled
    int unsigned express_depth;
    int unsigned starve_period;     // every Nth pick is the starvation slot
    int unsigned epoch_rays;        // rays that take a slot per age epoch
    int unsigned errlog_depth;
    int unsigned box_fifo_depth;
    int unsigned tri_fifo_depth;
    int unsigned xform_fifo_depth;
    int unsigned bin_depth;         // bin buffer entries
  } xrt_cfg_t;

  localparam xrt_cfg_t XRT_CFG_DEFAULT = '{
      num_slots: 256,
      num_mshr: 128,
      cache_sets: 64,
      cache_ways: 4,
      ring_depth: 16,
      stack_limit: 256,
      express_depth: 8,
      starve_period: 16,
      epoch_rays: 32,
      errlog_depth: 32,
      box_fifo_depth: 52,
      tri_fifo_depth: 64,
      xform_fifo_depth: 50,
      bin_depth: 256
  };

  // Small sizes for proofs, layout trials and fast unit tests. The shipped
  // build does not use it.
  /* verilator lint_off UNUSEDPARAM */
  localparam xrt_cfg_t XRT_CFG_SMALL = '{
      num_slots: 16,
      num_mshr: 8,
      cache_sets: 4,
      cache_ways: 4,
      ring_depth: 16,
      stack_limit: 256,
      express_depth: 4,
      starve_period: 16,
      epoch_rays: 4,
      errlog_depth: 8,
      box_fifo_depth: 52,
      tri_fifo_depth: 64,
      xform_fifo_depth: 50,
      bin_depth: 16
  };
  /* verilator lint_on UNUSEDPARAM */

  // FIELD WIDTHS

  // Field widths are fixed at the default sizes, so a reduced configuration
  // only leaves upper index values unused.
  localparam int SLOT_W = 8;
  localparam int SEQ_W = 4;
  localparam int MSHR_W = 7;
  localparam int TAG_W = 16;
  localparam int LINE_W = 30;  // window-relative 128-byte line number
  localparam int ADDR_W = 48;
  localparam int DEPTH_W = 9;  // stack depth 0..256
  localparam int BLOCK_W = 5;  // spill block of eight entries within a slot's 1 KB
  localparam int VISIT_W = 24;
  localparam int INST_W = 30;  // instance index, window offset in 64-byte units
  localparam int USER_W = 24;
  localparam int LINE_BITS = 1024;
  localparam int BEAT_BITS = 256;
  localparam int BEATS_PER_LINE = LINE_BITS / BEAT_BITS;
  localparam int AXI_ID_W = 8;
  localparam int AXI_DATA_W = 256;
  localparam int APB_ADDR_W = 12;
  localparam int NODE_LINE_W = 29;  // node offset of a type 0 reference
  localparam int BOX_LANES = 8;  // children of a wide node
  localparam int PUSH_MAX = BOX_LANES - 1;
  localparam int RING_ENTRIES = 16;  // on-chip stack ring, two halves

  typedef logic [SLOT_W-1:0] slot_t;
  typedef logic [SEQ_W-1:0] seq_t;
  typedef logic [TAG_W-1:0] tag_t;
  typedef logic [LINE_W-1:0] line_t;
  typedef logic [ADDR_W-1:0] addr_t;

  // AXI IDs: node reads carry the miss register index, stack fills one shared ID
  localparam logic [AXI_ID_W-1:0] AXI_ID_FILL = 8'h80;
  localparam logic [AXI_ID_W-1:0] AXI_ID_SPILL = 8'h00;

  // CHILD REFERENCES AND MEMORY FORMATS

  typedef enum logic [1:0] {
    REF_NODE = 2'd0,
    REF_TRI  = 2'd1,
    REF_PROC = 2'd2,
    REF_INST = 2'd3
  } ref_type_e;

  typedef logic [31:0] child_ref_t;

  // Each helper reads only its own field of the reference.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic ref_type_e ref_type(child_ref_t child);
    return ref_type_e'(child[31:30]);
  endfunction

  // Format bit of a type 0 reference: set for a wide node
  function automatic logic ref_wide(child_ref_t child);
    return child[29];
  endfunction

  // Line of a type 0 reference, without the format bit
  function automatic logic [LINE_W-1:0] ref_node_line(child_ref_t child);
    return LINE_W'(child[NODE_LINE_W-1:0]);
  endfunction

  // Kind bit of a type 3 reference: set for a whole-line motion record
  function automatic logic ref_motion(child_ref_t child);
    return child[29];
  endfunction

  // Triangle count of a triangle leaf, 1..4
  function automatic logic [2:0] ref_tri_count(child_ref_t child);
    return {1'b0, child[29:28]} + 3'd1;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  typedef struct packed {
    logic [127:0] reserved;
    child_ref_t [3:0] child;
    fp32_t [3:0] hi_z;
    fp32_t [3:0] hi_y;
    fp32_t [3:0] hi_x;
    fp32_t [3:0] lo_z;
    fp32_t [3:0] lo_y;
    fp32_t [3:0] lo_x;
  } node_t;

  // Wide node: eight children quantized against the node's own grid. Plane
  // bytes are q[child] of one plane, qlo x first.
  typedef logic [7:0] qbyte_t;

  // Rotation entry of an oriented wide node: k / 16384, range [-2, 2)
  typedef logic signed [15:0] rot_t;

  typedef struct packed {
    logic [103:0] reserved;
    logic [6:0] flags_reserved;
    logic oriented;  // the child boxes are boxes in the frame of rot
    rot_t [8:0] rot;  // row-major, element 0 is r00 at byte 96
    child_ref_t [7:0] child;
    qbyte_t [7:0] qhi_z;
    qbyte_t [7:0] qhi_y;
    qbyte_t [7:0] qhi_x;
    qbyte_t [7:0] qlo_z;
    qbyte_t [7:0] qlo_y;
    qbyte_t [7:0] qlo_x;
    logic [7:0] valid;
    logic [2:0][7:0] exponent;  // two's complement, element 0 is x
    fp32_t [2:0] origin;
  } wide_node_t;

  localparam int GEOM_OPAQUE = 0;

  typedef struct packed {
    logic [159:0] reserved;
    logic [31:0] geom_flags;
    logic [31:0] prim_id;
    fp32_t [2:0] v2;
    fp32_t [2:0] v1;
    fp32_t [2:0] v0;
  } tri_t;

  typedef tri_t [1:0] tri_line_t;

  // Instance flag bits
  localparam int INST_FORCE_OPAQUE = 0;
  localparam int INST_FORCE_NON_OPAQUE = 1;
  localparam int INST_DISABLE_CULL = 2;
  localparam int INST_FLIP_FACING = 3;

  typedef struct packed {
    logic [31:0] reserved3;
    logic [7:0] reserved2;
    logic [USER_W-1:0] user_id;
    logic [15:0] reserved1;
    logic [7:0] flags;
    logic [7:0] mask;
    child_ref_t blas_root;
    fp32_t [11:0] matrix;  // row-major 3x4, element [4*row+column]
  } inst_t;

  // Motion record: a static record with M0, then M1 and reserved bytes
  typedef struct packed {
    logic [127:0] reserved;
    fp32_t [11:0] matrix1;  // row-major 3x4, as the static matrix
    inst_t inst;
  } motion_inst_t;

  typedef logic [LINE_BITS-1:0] line_data_t;
  typedef logic [BEAT_BITS-1:0] beat_data_t;

  // RAY FLAGS

  localparam int RAY_FLAGS_W = 16;
  localparam int RF_FORCE_OPAQUE = 0;
  localparam int RF_FORCE_NON_OPAQUE = 1;
  localparam int RF_TERMINATE_ON_FIRST_HIT = 2;
  localparam int RF_CULL_BACK_FACING = 3;
  localparam int RF_CULL_FRONT_FACING = 4;
  localparam int RF_CULL_OPAQUE = 5;
  localparam int RF_CULL_NON_OPAQUE = 6;
  localparam int RF_SKIP_TRIANGLES = 7;
  localparam int RF_SKIP_PROCEDURAL = 8;
  localparam logic [RAY_FLAGS_W-1:0] RF_DEFINED = 16'h01FF;

  typedef logic [RAY_FLAGS_W-1:0] ray_flags_t;

  // STATUS AND ERROR CODES

  localparam int STATUS_W = 5;

  typedef enum logic [STATUS_W-1:0] {
    ST_HIT             = 5'd0,
    ST_MISS            = 5'd1,
    ST_BAD_ORIGIN      = 5'd2,
    ST_BAD_DIRECTION   = 5'd3,
    ST_ZERO_DIRECTION  = 5'd4,
    ST_BAD_INTERVAL    = 5'd5,
    ST_BAD_FLAGS       = 5'd6,
    ST_MASK_ZERO       = 5'd7,
    ST_VISIT_LIMIT     = 5'd8,
    ST_WINDOW          = 5'd9,
    ST_NESTED_INSTANCE = 5'd10,
    ST_AXI_READ        = 5'd11,
    ST_AXI_WRITE       = 5'd12,
    ST_STACK_OVERFLOW  = 5'd13,
    ST_BAD_MATRIX      = 5'd14,
    ST_BAD_RESUME      = 5'd15,
    ST_BAD_TIME        = 5'd16
  } status_e;

  localparam int NUM_STATUS = 17;

  // TOP-LEVEL PAYLOADS

  typedef struct packed {
    fp32_t [2:0] origin;
    fp32_t [2:0] dir;
    fp32_t tmin;
    fp32_t tmax;
    fp32_t ray_time;  // 0..1, for motion instances
    ray_flags_t flags;
    logic [7:0] mask;
    child_ref_t tlas_root;
    tag_t tag;
  } ray_req_t;

  typedef struct packed {
    slot_t slot;
    seq_t seq;
  } handle_t;

  typedef enum logic [1:0] {
    CMD_ACCEPT = 2'd0,
    CMD_IGNORE = 2'd1,
    CMD_END    = 2'd2
  } resume_cmd_e;

  typedef struct packed {
    handle_t handle;
    resume_cmd_e cmd;
    fp32_t t;  // procedural accept only
  } resume_t;

  typedef enum logic {
    RESP_FINAL     = 1'b0,
    RESP_CANDIDATE = 1'b1
  } resp_kind_e;

  typedef enum logic {
    PRIM_TRIANGLE   = 1'b0,
    PRIM_PROCEDURAL = 1'b1
  } prim_kind_e;

  // Hit or candidate fields, also the stored hit record
  typedef struct packed {
    fp32_t t;
    fp32_t u;
    fp32_t v;
    logic [31:0] prim_id;
    prim_kind_e prim_kind;
    logic front_face;
    logic inst_valid;
    logic [INST_W-1:0] inst_id;
    logic [USER_W-1:0] user_id;
  } hit_t;

  typedef struct packed {
    resp_kind_e kind;
    tag_t tag;
    handle_t handle;
    status_e status;
    logic hit;
    hit_t fields;
  } resp_t;

  // AXI4 MASTER BUNDLES

  typedef struct packed {
    logic [AXI_ID_W-1:0] id;
    addr_t addr;
    logic [7:0] len;
    logic [2:0] size;
    logic [1:0] burst;
    logic [3:0] cache;
    logic [2:0] prot;
  } axi_ax_t;

  typedef struct packed {
    beat_data_t data;
    logic [AXI_DATA_W/8-1:0] strb;
    logic last;
  } axi_w_t;

  typedef struct packed {
    logic [AXI_ID_W-1:0] id;
    logic [1:0] resp;
  } axi_b_t;

  typedef struct packed {
    logic [AXI_ID_W-1:0] id;
    beat_data_t data;
    logic [1:0] resp;
    logic last;
  } axi_r_t;

  typedef struct packed {
    logic aw_valid;
    axi_ax_t aw;
    logic w_valid;
    axi_w_t w;
    logic b_ready;
    logic ar_valid;
    axi_ax_t ar;
    logic r_ready;
  } axi_req_t;

  typedef struct packed {
    logic aw_ready;
    logic w_ready;
    logic b_valid;
    axi_b_t b;
    logic ar_ready;
    logic r_valid;
    axi_r_t r;
  } axi_rsp_t;

  localparam logic [1:0] AXI_BURST_INCR = 2'b01;
  localparam logic [1:0] AXI_RESP_OKAY = 2'b00;

  // APB4 BUNDLES

  typedef struct packed {
    logic psel;
    logic penable;
    logic pwrite;
    logic [APB_ADDR_W-1:0] paddr;
    logic [31:0] pwdata;
    logic [3:0] pstrb;
    logic [2:0] pprot;
  } apb_req_t;

  typedef struct packed {
    logic pready;
    logic [31:0] prdata;
    logic pslverr;
  } apb_rsp_t;

  // INTERNAL PAYLOADS

  typedef enum logic {
    MODE_TLAS = 1'b0,
    MODE_BLAS = 1'b1
  } mode_e;

  typedef enum logic [1:0] {
    FETCH_NODE = 2'd0,
    FETCH_TRI  = 2'd1,
    FETCH_INST = 2'd2
  } fetch_kind_e;

  // One line visit, formed by traversal control and held by the scheduler
  typedef struct packed {
    slot_t slot;
    mode_e mode;
    fetch_kind_e kind;
    logic wide;  // node line in the wide format
    line_t line;
    logic half;  // static instance record in the upper 64 bytes
    logic motion;  // motion instance record, the whole line
    logic [1:0] tri_mask;  // live triangles of a triangle line
  } fetch_req_t;

  // Per-ray constants of one ray (world or object space)
  typedef struct packed {
    fp32_t [2:0] origin;
    fp32_t [2:0] dir;
    xf_t [2:0] rcp;  // reciprocal direction in the extended format
    logic [1:0] kx;
    logic [1:0] ky;
    logic [1:0] kz;
    fp32_t shear_x;
    fp32_t shear_y;
    xf_t shear_z;
    fp32_t tmin;
    ray_flags_t flags;
    logic [7:0] mask;
    logic [7:0] inst_flags;  // zero in the world record
  } ray_rec_t;

  // Ray time and its complement w0 = 1 - ray_time, kept with the world ray
  typedef struct packed {
    fp32_t ray_time;
    fp32_t w0;
  } ray_time_t;

  // Ray view handed to the pipes with a line
  typedef struct packed {
    ray_rec_t rec;
    fp32_t t_best;
    logic has_hit;
  } pipe_ray_t;

  // Hit state written by traversal control
  typedef struct packed {
    logic has_hit;
    hit_t hit;
  } hit_rec_t;

  // The line is a node_t or, with wide set, a wide_node_t.
  typedef struct packed {
    slot_t slot;
    logic wide;
    line_data_t node;
    fp32_t [2:0] origin;
    fp32_t [2:0] dir;  // rotated with the origin by an oriented node
    xf_t [2:0] rcp;
    fp32_t tmin;
    fp32_t t_best;
  } box_in_t;

  typedef struct packed {
    slot_t slot;
    logic [3:0] count;  // entered children, 0..8
    child_ref_t [BOX_LANES-1:0] child;  // nearest first
  } box_out_t;

  typedef struct packed {
    slot_t slot;
    tri_line_t tris;
    logic [1:0] tri_mask;
    pipe_ray_t ray;
  } tri_in_t;

  typedef struct packed {
    fp32_t t;
    fp32_t u;
    fp32_t v;
    logic [31:0] prim_id;
    logic front_face;
  } tri_hit_t;

  // Line result after in-order resolution of its two triangles
  typedef struct packed {
    slot_t slot;
    logic commit;  // an opaque hit to commit (the last closer one in line order)
    tri_hit_t commit_hit;
    logic terminate;  // first-hit ray ends at the commit
    logic cand;  // a closer non-opaque hit stopped the line
    logic cand_index;  // triangle that stopped the line
    tri_hit_t cand_hit;
  } tri_out_t;

  typedef struct packed {
    slot_t slot;
    inst_t inst;  // M0 of a motion record
    logic motion;
    fp32_t [11:0] matrix1;  // M1 of a motion record
    ray_time_t ray_time;
    logic [INST_W-1:0] inst_id;
    fp32_t [2:0] origin;  // world ray
    fp32_t [2:0] dir;
    fp32_t tmin;
    ray_flags_t flags;
    logic [7:0] mask;
  } xform_in_t;

  typedef enum logic [1:0] {
    XF_ENTER  = 2'd0,  // object ray written, enter the BLAS
    XF_MASKED = 2'd1,  // mask test failed, a miss
    XF_BAD    = 2'd2   // bad matrix or object ray, a miss and a log event
  } xform_result_e;

  typedef struct packed {
    slot_t slot;
    xform_result_e result;
    child_ref_t blas_root;
    logic [INST_W-1:0] inst_id;
    logic [USER_W-1:0] user_id;
    logic [7:0] inst_flags;
  } xform_out_t;

  typedef struct packed {
    slot_t slot;
    ray_rec_t rec;
  } ray_wr_t;

  // World record write from intake, with the ray's time
  typedef struct packed {
    slot_t slot;
    ray_rec_t rec;
    ray_time_t ray_time;
  } world_wr_t;

  // New ray from intake to traversal control
  typedef struct packed {
    slot_t slot;
    tag_t tag;
    child_ref_t root;
    ray_flags_t flags;
    fp32_t tmin;
    fp32_t tmax;
  } new_ray_t;

  // Bad ray retired by intake without a slot
  typedef struct packed {
    tag_t tag;
    status_e status;
  } retire_t;

  // Ray ending or candidate from the fetch unit
  typedef struct packed {
    slot_t slot;
    status_e status;  // ST_WINDOW or ST_AXI_READ
    line_t line;
  } fetch_err_t;

  typedef struct packed {
    fetch_req_t req;
    logic express;
    logic first;  // first visit of a new ray, assigns its age
  } sched_push_t;

  // Stack operation on one ray: pushes in order from depth up, then the pop.
  // Traversal control owns depth and boundary and checks room. The pushes
  // arrive aligned to the ring: push k lands at ring entry (depth + k) mod 16,
  // with its bit set in push_mask.
  typedef struct packed {
    slot_t slot;
    logic [DEPTH_W-1:0] depth;  // depth before the operation
    logic start;  // new ray, clears the slot's stack
    logic enter;  // BLAS entry, the pop takes the continuation
    logic leave;  // BLAS exit, the pop takes a continuation the stack holds
    logic retry;  // pop again after a wake
    logic pop;
    logic [2:0] push_count;  // 0..7
    logic [RING_ENTRIES-1:0] push_mask;
    child_ref_t [RING_ENTRIES-1:0] push_ring;
    tag_t tag;  // with start
  } stack_op_t;

  typedef struct packed {
    slot_t slot;
    logic popped;  // entry is valid
    logic parked;  // entry is off chip, a wake follows
    child_ref_t entry;
  } stack_rsp_t;

  // A parked ray may pop again, or end on a recorded fault
  typedef struct packed {
    slot_t slot;
    logic leave;  // the parked pop was a BLAS exit
  } stack_wake_t;

  // Final response of a ray, as the stack sees it
  typedef struct packed {
    slot_t slot;
    tag_t tag;
    logic fault_taken;  // the response reports the stack's recorded fault
  } stack_end_t;

  // Error recorded by the stack for a live ray, acted on at its next step
  typedef enum logic [1:0] {
    FAULT_NONE   = 2'd0,
    FAULT_WINDOW = 2'd1,
    FAULT_READ   = 2'd2,
    FAULT_WRITE  = 2'd3
  } stack_fault_e;

  // Final response or candidate handed to the return unit
  typedef struct packed {
    slot_t slot;
    tag_t tag;
    resp_kind_e kind;
    status_e status;
    logic [31:0] info;  // log detail of an error ending
    hit_t cand;  // candidate fields
  } done_t;

  typedef struct packed {
    slot_t slot;
    resume_cmd_e cmd;
    fp32_t t;
  } resume_cmd_t;

  // Error and log event
  typedef struct packed {
    status_e code;
    slot_t slot;
    tag_t tag;
    logic [31:0] info;
  } err_event_t;

  // Register values used by the units
  typedef struct packed {
    logic enable;
    addr_t window_base;
    logic [LINE_W:0] window_lines;  // window size in lines
    addr_t spill_base;
    logic [VISIT_W-1:0] visit_limit;
  } regs_t;

  // Performance events, one bit each per cycle
  typedef struct packed {
    logic ray_accepted;
    logic ray_retired;
    logic visit_box;
    logic visit_tri;
    logic visit_xform;
    logic cache_hit;
    logic cache_miss;
    logic bin_written;  // a ray entered the bin buffer
    logic bin_turn;  // a bin turn started
  } perf_t;

  // RAY COHERENCE BINNING

  localparam int BIN_COUNT = 64;
  localparam int BIN_KEY_W = $clog2(BIN_COUNT);
  localparam int BIN_SKIP_W = 4;
  localparam int CELL_EXP_W = 8;

  // Width of the count of claimed bin buffer entries, 0 to the depth
  function automatic int bin_claim_w(int unsigned depth);
    return $clog2(depth + 1);
  endfunction

  typedef enum logic [1:0] {
    BIN_OFF = 2'd0,
    BIN_CELL = 2'd1,
    BIN_CELL_OCTANT = 2'd2
  } bin_mode_e;

  // MODE 3 is stored as written and keys like OFF.
  typedef struct packed {
    logic [1:0] mode;
    logic signed [CELL_EXP_W-1:0] cell_exp;
    logic [BIN_SKIP_W-1:0] skip;
  } bin_regs_t;

  // Register reset values, set from the binning study
  localparam logic [1:0] BIN_MODE_RESET = BIN_CELL;
  localparam logic signed [CELL_EXP_W-1:0] BIN_CELL_EXP_RESET = 8'sd4;
  localparam logic [BIN_SKIP_W-1:0] BIN_SKIP_RESET = 4'd15;

endpackage
