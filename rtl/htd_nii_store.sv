// Backward start vectors of the acquisitions from the previous half of each code.

module htd_nii_store
  import htd_pkg::*;
  import htd_siso_pkg::*;
(
    input  logic                       clk,
    input  logic                       read_en,
    input  logic                       read_code,
    input  nii_row_t                   read_row,
    input  logic                       write_en,
    input  logic                       write_code,
    input  nii_row_t                   write_row,
    input  metric_vec_t [NUM_SISO-1:0] write_data,
    output metric_vec_t [NUM_SISO-1:0] read_data
);

  // Code 1 starts at the next power of two, so the address is a plain concatenation.
  localparam int unsigned CODE_ROWS = 1 << NII_ROW_WIDTH;
  localparam int unsigned DEPTH = CODE_ROWS + NII_CODE_ROWS;
  localparam int unsigned ADDR_WIDTH = NII_ROW_WIDTH + 1;
  localparam int unsigned ROW_DATA_WIDTH = NUM_SISO * METRIC_VEC_WIDTH;

  htd_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(ROW_DATA_WIDTH)
  ) u_ram (
      .clk       (clk),
      .write_en  (write_en),
      .write_addr(ADDR_WIDTH'({write_code, write_row})),
      .write_data(write_data),
      .write_mask({ROW_DATA_WIDTH{1'b1}}),
      .read_en   (read_en),
      .read_addr (ADDR_WIDTH'({read_code, read_row})),
      .read_data (read_data)
  );

endmodule
