// AXI4-Stream hard-decision output and completion of decoded jobs.

module htd_output
  import htd_pkg::*;
(
  input  logic                          clk,
  input  logic                          rst_n,

  // AXI4-STREAM OUTPUT
  output logic                          hard_tvalid,
  input  logic                          hard_tready,
  output logic [OUT_DATA_WIDTH-1:0]     hard_tdata,
  output logic [OUT_USER_WIDTH-1:0]     hard_tuser,
  output logic                          hard_tlast,

  // HARD-DECISION BUFFERS
  input  hd_state_e [NUM_HD_BUFS-1:0]   ext_buf_state,
  input  job_rec_t [NUM_HD_BUFS-1:0]    ext_buf_rec,
  output logic                          output_ext_hd_rd_valid,
  output hd_buf_t                       output_ext_hd_rd_buf,
  output hd_addr_t                      output_ext_hd_rd_addr,
  input  logic                          ext_output_hd_gnt,
  input  logic [HD_WORD_WIDTH-1:0]      ext_hd_rd_even,
  input  logic [HD_WORD_WIDTH-1:0]      ext_hd_rd_odd,
  input  logic [NUM_HD_BUFS-1:0]        crc_out_valid,
  input  logic [NUM_HD_BUFS-1:0]        crc_out_pass,
  output logic                          output_ext_release_valid,
  output hd_buf_t                       output_ext_release_buf,

  // COMPLETION
  output logic                          output_regs_finish_valid,
  output finish_t                       output_regs_finish
);

endmodule
