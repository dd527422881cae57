// Row and per-lane bank of every radix-4 step, in natural or QPP order.

module htd_qpp_agu
  import htd_pkg::*;
(
  input  logic                          clk,
  input  logic                          rst_n,
  input  job_cfg_t                      ctrl_job_cfg,
  input  logic                          ctrl_job_start,
  input  half_cfg_t                     ctrl_half_cfg,
  input  logic                          ctrl_half_start,
  input  logic                          ctrl_dp_flush,
  output logic                          agu_ctrl_ready,
  output agu_issue_t                    agu_issue
);

endmodule
