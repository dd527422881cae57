// Job hand-over, job setup, half-iteration sequencing, early stop and abort in decode.

module htd_iter_ctrl
  import htd_pkg::*;
(
  input  logic                          clk,
  input  logic                          rst_n,

  // JOB RING
  input  desc_t [QUEUE_DEPTH-1:0]       regs_slot_desc,
  input  logic  [QUEUE_DEPTH-1:0]       regs_slot_abort,
  output logic                          ctrl_regs_finish_valid,
  output finish_t                       ctrl_regs_finish,
  output logic                          ctrl_regs_decide_valid,
  output slot_t                         ctrl_regs_decide_slot,
  output logic                          ctrl_regs_half_done,

  // LOADER
  input  logic                          loader_ctrl_job_valid,
  input  slot_t                         loader_ctrl_job_slot,
  input  side_t                         loader_ctrl_job_side,
  output logic                          ctrl_loader_job_ready,
  output logic                          ctrl_loader_release_valid,
  output side_t                         ctrl_loader_release_side,

  // BROADCAST
  output job_cfg_t                      ctrl_job_cfg,
  output logic                          ctrl_job_start,
  output half_cfg_t                     ctrl_half_cfg,
  output logic                          ctrl_half_start,
  output logic                          ctrl_dp_flush,

  // UNIT STATUS
  input  logic                          agu_ctrl_ready,
  input  logic                          crc_ctrl_ready,
  input  logic                          ext_ctrl_half_done,
  input  logic                          ext_ctrl_agree,
  input  logic                          crc_ctrl_result_valid,
  input  logic                          crc_ctrl_pass,

  // HARD-DECISION BUFFERS
  input  hd_state_e [NUM_HD_BUFS-1:0]   ext_buf_state,
  output logic                          ctrl_ext_alloc_valid,
  output hd_buf_t                       ctrl_ext_alloc_buf,
  output job_rec_t                      ctrl_ext_alloc_rec,
  output logic                          ctrl_ext_close_valid,
  output hd_buf_t                       ctrl_ext_close_buf,
  output job_rec_t                      ctrl_ext_close_rec,
  output logic                          ctrl_crc_final_valid,
  output hd_buf_t                       ctrl_crc_final_buf,
  output logic                          ctrl_crc_final_second_pass
);

endmodule
