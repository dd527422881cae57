// SISO lanes with the boundary metric store and the tail metric unit.

module htd_siso_array
  import htd_pkg::*;
(
  input  logic                          clk,
  input  logic                          rst_n,
  input  job_cfg_t                      ctrl_job_cfg,
  input  logic                          ctrl_job_start,
  input  half_cfg_t                     ctrl_half_cfg,
  input  logic                          ctrl_half_start,
  input  logic                          ctrl_dp_flush,
  input  lane_read_t                    perm_siso_rd,
  input  chan_pair_t [NUM_SISO-1:0]     loader_siso_chan,
  input  llr_t [TAIL_LLRS-1:0]          loader_siso_tail,
  output siso_out_t                     siso_out,
  output logic                          siso_busy
);

endmodule
