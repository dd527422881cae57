// AXI4-Stream LLR input, placement by tag and the ping-pong channel buffer.

module htd_llr_loader
  import htd_pkg::*;
(
  input  logic                          clk,
  input  logic                          rst_n,

  // AXI4-STREAM INPUT
  input  logic                          llr_tvalid,
  output logic                          llr_tready,
  input  logic [IN_DATA_WIDTH-1:0]      llr_tdata,
  input  logic [IN_USER_WIDTH-1:0]      llr_tuser,
  input  logic                          llr_tlast,

  // JOB RING
  input  desc_t [QUEUE_DEPTH-1:0]       regs_slot_desc,
  input  logic  [QUEUE_DEPTH-1:0]       regs_slot_done,
  input  logic  [QUEUE_DEPTH-1:0]       regs_slot_abort,
  input  qptr_t                         regs_q_tail,
  output logic                          loader_regs_finish_valid,
  output finish_t                       loader_regs_finish,
  output logic                          loader_regs_reserve_valid,
  output tag_t                          loader_regs_reserve_tag,
  output logic                          loader_regs_reserve_clear,
  output logic                          loader_regs_unknown_packet,

  // LOADED JOB HAND-OVER
  output logic                          loader_ctrl_job_valid,
  output slot_t                         loader_ctrl_job_slot,
  output side_t                         loader_ctrl_job_side,
  input  logic                          ctrl_loader_job_ready,
  input  logic                          ctrl_loader_release_valid,
  input  side_t                         ctrl_loader_release_side,

  // CHANNEL READ
  input  job_cfg_t                      ctrl_job_cfg,
  input  half_cfg_t                     ctrl_half_cfg,
  input  logic                          ctrl_dp_flush,
  input  agu_issue_t                    agu_issue,
  output chan_pair_t [NUM_SISO-1:0]     loader_siso_chan,
  output llr_t [TAIL_LLRS-1:0]          loader_siso_tail
);

endmodule
