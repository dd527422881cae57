// Extrinsic RAMs, hard-decision buffers with their job records, and the agreement check.

module htd_ext_mem
  import htd_pkg::*;
(
  input  logic                          clk,
  input  logic                          rst_n,
  input  job_cfg_t                      ctrl_job_cfg,
  input  half_cfg_t                     ctrl_half_cfg,
  input  logic                          ctrl_half_start,
  input  logic                          ctrl_dp_flush,

  // READ AND WRITE-BACK
  input  agu_issue_t                    agu_issue,
  output ext_row_t                      ext_perm_rd_even,
  output ext_row_t                      ext_perm_rd_odd,
  input  ext_write_t                    perm_ext_wr,
  input  siso_out_t                     siso_out,
  output logic                          ext_ctrl_half_done,
  output logic                          ext_ctrl_agree,

  // BUFFER OWNERSHIP
  input  logic                          ctrl_ext_alloc_valid,
  input  hd_buf_t                       ctrl_ext_alloc_buf,
  input  job_rec_t                      ctrl_ext_alloc_rec,
  input  logic                          ctrl_ext_close_valid,
  input  hd_buf_t                       ctrl_ext_close_buf,
  input  job_rec_t                      ctrl_ext_close_rec,
  input  logic                          output_ext_release_valid,
  input  hd_buf_t                       output_ext_release_buf,
  output hd_state_e [NUM_HD_BUFS-1:0]   ext_buf_state,
  output job_rec_t [NUM_HD_BUFS-1:0]    ext_buf_rec,

  // HARD-DECISION READ PORT
  input  logic                          crc_ext_hd_rd_valid,
  input  hd_buf_t                       crc_ext_hd_rd_buf,
  input  hd_addr_t                      crc_ext_hd_rd_addr,
  input  logic                          output_ext_hd_rd_valid,
  input  hd_buf_t                       output_ext_hd_rd_buf,
  input  hd_addr_t                      output_ext_hd_rd_addr,
  output logic                          ext_output_hd_gnt,
  output logic [HD_WORD_WIDTH-1:0]      ext_hd_rd_even,
  output logic [HD_WORD_WIDTH-1:0]      ext_hd_rd_odd
);

endmodule
