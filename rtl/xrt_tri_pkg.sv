// Stage timing and internal payloads of the triangle pipeline.
package xrt_tri_pkg;

  import xrt_fp_pkg::*;
  import xrt_pkg::*;

  // STAGE TIMING
  // Cycle, counted from the input edge, at which each value leaves a register.

  localparam int EDGE_SUB_LAT = (FP_ADD_LAT > FP_WSUB_LAT) ? FP_ADD_LAT : FP_WSUB_LAT;

  localparam int AT_PERM = 1;  // axes permuted to kx, ky, kz
  localparam int AT_REL = AT_PERM + FP_ADD_LAT;  // vertex minus origin
  localparam int AT_SHEAR = AT_REL + FP_MUL_LAT;  // shear products
  localparam int AT_PROJ = AT_SHEAR + FP_ADD_LAT;  // projected x and y
  localparam int AT_EDGE_PROD = AT_PROJ + FP_MUL_LAT;
  localparam int AT_EDGE_RAW = AT_EDGE_PROD + EDGE_SUB_LAT;
  localparam int AT_EDGE = AT_EDGE_RAW + 1;  // U, V, W after the zero recompute
  localparam int AT_EDGE_XF = AT_EDGE + 1;
  localparam int AT_DET = AT_EDGE + 2 * FP_ADD_LAT;
  localparam int AT_RCP = AT_DET + FP_RCP_LAT;
  localparam int AT_REL_XF = AT_REL + 1;
  localparam int AT_DEPTH_SCALE = AT_REL_XF + XF_MUL_LAT;  // Az, Bz, Cz
  localparam int AT_DEPTH = AT_EDGE_XF + XF_MUL_LAT + 2 * XF_ADD_LAT;  // T
  localparam int AT_SCALE = (AT_RCP > AT_DEPTH) ? AT_RCP : AT_DEPTH;
  localparam int AT_SCALED = AT_SCALE + XF_MUL_LAT;

  localparam int TESTER_LAT = AT_SCALED + 1;
  localparam int COMBINE_LAT = 2;

  // Input to output of xrt_tri: the library latencies along the longest path
  // and the pipe's own register stages.
  localparam int TRI_LAT = TESTER_LAT + COMBINE_LAT;

  // PAYLOADS

  // Ray and line fields that travel beside the testers
  typedef struct packed {
    slot_t slot;
    fp32_t tmin;
    fp32_t t_best;
    logic  has_hit;
    logic  terminate;   // TERMINATE_ON_FIRST_HIT
    logic  cull_back;   // facing culls after the instance override
    logic  cull_front;
    logic  flip;
  } line_side_t;

  // Per-triangle fields that travel beside the testers
  typedef struct packed {
    logic live;  // in the mask and not culled by opacity
    logic opaque;  // final opacity
    logic [31:0] prim_id;
  } tri_side_t;

  // One triangle at the combine input
  typedef struct packed {
    tri_side_t side;
    logic pass;  // edge signs agree and det is nonzero
    logic det_positive;
    fp32_t t;
    fp32_t u;
    fp32_t v;
  } tri_result_t;

endpackage
