// Segment CRCs in SISO output order, their combination and the second pass.

module htd_crc
  import htd_pkg::*;
(
  input  logic                          clk,
  input  logic                          rst_n,
  input  job_cfg_t                      ctrl_job_cfg,
  input  logic                          ctrl_job_start,
  input  half_cfg_t                     ctrl_half_cfg,
  input  logic                          ctrl_half_start,
  input  logic                          ctrl_dp_flush,
  output logic                          crc_ctrl_ready,

  // LIVE CRC OF NATURAL HALVES
  input  siso_out_t                     siso_out,
  output logic                          crc_ctrl_result_valid,
  output logic                          crc_ctrl_pass,

  // RESULT PER HARD-DECISION BUFFER
  input  logic                          ctrl_crc_final_valid,
  input  hd_buf_t                       ctrl_crc_final_buf,
  input  logic                          ctrl_crc_final_second_pass,
  input  job_rec_t [NUM_HD_BUFS-1:0]    ext_buf_rec,
  output logic                          crc_ext_hd_rd_valid,
  output hd_buf_t                       crc_ext_hd_rd_buf,
  output hd_addr_t                      crc_ext_hd_rd_addr,
  input  logic [HD_WORD_WIDTH-1:0]      ext_hd_rd_even,
  input  logic [HD_WORD_WIDTH-1:0]      ext_hd_rd_odd,
  output logic [NUM_HD_BUFS-1:0]        crc_out_valid,
  output logic [NUM_HD_BUFS-1:0]        crc_out_pass,
  input  logic                          output_ext_release_valid,
  input  hd_buf_t                       output_ext_release_buf
);

endmodule
