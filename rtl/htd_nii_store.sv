// Backward metrics at window boundaries from the previous half of each code.

module htd_nii_store
  import htd_pkg::*;
  import htd_siso_pkg::*;
(
    input  logic                       clk,
    input  logic                       read_en,
    input  logic                       read_code,
    input  logic                       read_last_win,  // step-0 row of the other bank
    input  win_t                       read_win,
    input  logic                       read_bank,
    input  logic                       write_en,
    input  logic                       write_code,
    input  win_t                       write_win,
    input  logic                       write_bank,
    input  metric_vec_t [NUM_SISO-1:0] write_data,
    output metric_vec_t [NUM_SISO-1:0] read_data
);

  // Row 0 of bank 1 sits at WIN_MAX, which no window uses.
  localparam int unsigned CODE_ROWS = 1 << WIN_WIDTH;
  localparam int unsigned DEPTH = CODE_ROWS + WIN_MAX + 1;
  localparam int unsigned ADDR_WIDTH = WIN_WIDTH + 1;
  localparam int unsigned ROW_DATA_WIDTH = NUM_SISO * METRIC_VEC_WIDTH;

  function automatic win_t step_zero_row(logic bank);
    return bank ? win_t'(WIN_MAX) : '0;
  endfunction

  win_t read_row;
  win_t write_row;

  assign read_row  = read_last_win ? step_zero_row(read_bank) : read_win + 1'b1;
  assign write_row = (write_win == '0) ? step_zero_row(write_bank) : write_win;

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
