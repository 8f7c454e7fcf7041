// Object-space origin and direction from the instance matrix, in fixed operation order.
module xrt_xform_apply
  import xrt_fp_pkg::*;
(
    input  logic         clk,
    input  fp32_t [11:0] matrix,
    input  fp32_t [ 2:0] origin,
    input  fp32_t [ 2:0] dir,
    output fp32_t [ 2:0] object_dir,    // FP_MUL_LAT + 2 * FP_ADD_LAT after the input
    output fp32_t [ 2:0] object_origin  // FP_MUL_LAT + 3 * FP_ADD_LAT after the input
);

  localparam int ROWS = 3;
  localparam int COLUMNS = 3;
  localparam int OFFSET_DELAY = FP_MUL_LAT + 2 * FP_ADD_LAT;

  // PRODUCTS
  fp32_t [ROWS-1:0][COLUMNS-1:0] origin_product;
  fp32_t [ROWS-1:0][COLUMNS-1:0] dir_product;
  fp_exact_t [ROWS-1:0][COLUMNS-1:0][1:0] unused_exact;

  for (genvar i = 0; i < ROWS; i++) begin : g_row
    for (genvar j = 0; j < COLUMNS; j++) begin : g_column
      xrt_fp_mul u_origin (
          .clk  (clk),
          .a    (matrix[4*i+j]),
          .b    (origin[j]),
          .y    (origin_product[i][j]),
          .exact(unused_exact[i][j][0])
      );

      xrt_fp_mul u_dir (
          .clk  (clk),
          .a    (matrix[4*i+j]),
          .b    (dir[j]),
          .y    (dir_product[i][j]),
          .exact(unused_exact[i][j][1])
      );
    end
  end

  // FIRST SUMS
  fp32_t [ROWS-1:0] origin_first;
  fp32_t [ROWS-1:0] dir_first;
  fp32_t [FP_ADD_LAT-1:0][ROWS-1:0] origin_third_pipe;
  fp32_t [FP_ADD_LAT-1:0][ROWS-1:0] dir_third_pipe;

  always_ff @(posedge clk) begin
    for (int i = 0; i < ROWS; i++) begin
      origin_third_pipe[0][i] <= origin_product[i][2];
      dir_third_pipe[0][i] <= dir_product[i][2];
    end
    for (int s = 1; s < FP_ADD_LAT; s++) begin
      origin_third_pipe[s] <= origin_third_pipe[s-1];
      dir_third_pipe[s] <= dir_third_pipe[s-1];
    end
  end

  for (genvar i = 0; i < ROWS; i++) begin : g_first
    xrt_fp_add u_origin (
        .clk(clk),
        .a  (origin_product[i][0]),
        .b  (origin_product[i][1]),
        .y  (origin_first[i])
    );

    xrt_fp_add u_dir (
        .clk(clk),
        .a  (dir_product[i][0]),
        .b  (dir_product[i][1]),
        .y  (dir_first[i])
    );
  end

  // SECOND SUMS
  fp32_t [ROWS-1:0] origin_second;

  for (genvar i = 0; i < ROWS; i++) begin : g_second
    xrt_fp_add u_origin (
        .clk(clk),
        .a  (origin_first[i]),
        .b  (origin_third_pipe[FP_ADD_LAT-1][i]),
        .y  (origin_second[i])
    );

    xrt_fp_add u_dir (
        .clk(clk),
        .a  (dir_first[i]),
        .b  (dir_third_pipe[FP_ADD_LAT-1][i]),
        .y  (object_dir[i])
    );
  end

  // TRANSLATION
  fp32_t [OFFSET_DELAY-1:0][ROWS-1:0] offset_pipe;

  always_ff @(posedge clk) begin
    offset_pipe <= {offset_pipe[OFFSET_DELAY-2:0], {matrix[11], matrix[7], matrix[3]}};
  end

  for (genvar i = 0; i < ROWS; i++) begin : g_offset
    xrt_fp_add u_origin (
        .clk(clk),
        .a  (origin_second[i]),
        .b  (offset_pipe[OFFSET_DELAY-1][i]),
        .y  (object_origin[i])
    );
  end

endmodule
