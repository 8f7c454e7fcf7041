// Stage timing of the box pipeline.
package xrt_box_pkg;

  import xrt_fp_pkg::*;

  localparam int AXES = 3;
  localparam int SIDES = 2;  // lower and upper plane of an axis
  localparam int LOWER = 0;
  localparam int UPPER = 1;
  localparam int ROT_ENTRIES = AXES * AXES;

  // STAGE TIMING
  localparam int PLANE_LAT = 3;  // dequantization adder
  localparam int SORT_LAT = 2;  // pair compare, rank and place

  // Rotation front end: input stage, products, two sums, directed sums, then
  // the reciprocals of the slopes.
  localparam int ROTATE_ORIGIN_LAT = 1 + XF_ROT_MUL_LAT + 3 * XF_ADD_LAT;
  localparam int ROTATE_LAT = ROTATE_ORIGIN_LAT + XF_RCP_LAT;

  // The line waits until its planes, dequantized, meet the rotated origins at
  // the subtract. The slab multiply starts one copy stage after the
  // reciprocals.
  localparam int LINE_DELAY = ROTATE_LAT - XF_ADD_LAT - PLANE_LAT;
  localparam int ORIGIN_DELAY = ROTATE_LAT + 1 - XF_ADD_LAT - ROTATE_ORIGIN_LAT;

  // Input to output of xrt_box: line delay, input stage, dequantization,
  // subtract, slab multiply, reduce, widening multiply, sort.
  localparam int BOX_LAT = LINE_DELAY + 1 + PLANE_LAT + XF_ADD_LAT + XF_MUL_LAT + 1 + XF_MUL_LAT +
      SORT_LAT;

endpackage
