// Read and write-back crossbars between the banked extrinsic RAMs and the lanes.

module htd_perm_net
  import htd_pkg::*;
(
  input  logic                          clk,
  input  logic                          rst_n,
  input  logic                          ctrl_dp_flush,
  input  agu_issue_t                    agu_issue,
  input  ext_row_t                      ext_perm_rd_even,
  input  ext_row_t                      ext_perm_rd_odd,
  output lane_read_t                    perm_siso_rd,
  input  siso_out_t                     siso_out,
  output ext_write_t                    perm_ext_wr
);

endmodule
