// Assertions on the extrinsic memory and the hard-decision buffer ownership.

// Assertions sample the reset that the unit uses asynchronously.
// verilator lint_off SYNCASYNCNET
module htd_ext_mem_checker
  import htd_pkg::*;
(
    // verilator lint_off UNUSEDSIGNAL
    // The ports mirror the unit and not every one is checked.
    input logic                           clk,
    input logic                           rst_n,
    input job_cfg_t                       ctrl_job_cfg,
    input half_cfg_t                      ctrl_half_cfg,
    input logic                           ctrl_half_start,
    input logic                           ctrl_dp_flush,
    input agu_issue_t                     agu_issue,
    input ext_row_t                       ext_perm_rd_even,
    input ext_row_t                       ext_perm_rd_odd,
    input ext_write_t                     perm_ext_wr,
    input siso_out_t                      siso_out,
    input logic                           ext_ctrl_half_done,
    input logic                           ext_ctrl_agree,
    input logic                           ctrl_ext_alloc_valid,
    input hd_buf_t                        ctrl_ext_alloc_buf,
    input job_rec_t                       ctrl_ext_alloc_rec,
    input logic                           ctrl_ext_close_valid,
    input hd_buf_t                        ctrl_ext_close_buf,
    input job_rec_t                       ctrl_ext_close_rec,
    input logic                           output_ext_release_valid,
    input hd_buf_t                        output_ext_release_buf,
    input hd_state_e  [  NUM_HD_BUFS-1:0] ext_buf_state,
    input job_rec_t   [  NUM_HD_BUFS-1:0] ext_buf_rec,
    input logic                           crc_ext_hd_rd_valid,
    input hd_buf_t                        crc_ext_hd_rd_buf,
    input hd_addr_t                       crc_ext_hd_rd_addr,
    input logic                           output_ext_hd_rd_valid,
    input hd_buf_t                        output_ext_hd_rd_buf,
    input hd_addr_t                       output_ext_hd_rd_addr,
    input logic                           ext_output_hd_gnt,
    input logic       [HD_WORD_WIDTH-1:0] ext_hd_rd_even,
    input logic       [HD_WORD_WIDTH-1:0] ext_hd_rd_odd
    // verilator lint_on UNUSEDSIGNAL
);

  // BUFFER LIFE CYCLE
  a_alloc_from_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctrl_ext_alloc_valid |-> ext_buf_state[ctrl_ext_alloc_buf] == HD_FREE);

  a_close_from_decode :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctrl_ext_close_valid |-> ext_buf_state[ctrl_ext_close_buf] == HD_DECODE);

  a_release_from_output :
  assert property (@(posedge clk) disable iff (!rst_n)
      output_ext_release_valid |-> ext_buf_state[output_ext_release_buf] == HD_OUTPUT);

  a_alloc_close_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctrl_ext_alloc_valid && ctrl_ext_close_valid |-> ctrl_ext_alloc_buf != ctrl_ext_close_buf);

  // WRITES AND READS
  // Only the decoding job's buffer is written, and the output unit reads only closed buffers.
  a_write_to_decode :
  assert property (@(posedge clk) disable iff (!rst_n)
      perm_ext_wr.valid && !ctrl_dp_flush |-> ext_buf_state[ctrl_job_cfg.hd_buf] == HD_DECODE);

  a_output_reads_closed :
  assert property (@(posedge clk) disable iff (!rst_n)
      output_ext_hd_rd_valid |-> ext_buf_state[output_ext_hd_rd_buf] == HD_OUTPUT);

  a_crc_reads_owned :
  assert property (@(posedge clk) disable iff (!rst_n)
      crc_ext_hd_rd_valid |-> ext_buf_state[crc_ext_hd_rd_buf] != HD_FREE);

  a_crc_priority :
  assert property (@(posedge clk) disable iff (!rst_n)
      ext_output_hd_gnt |-> output_ext_hd_rd_valid && !crc_ext_hd_rd_valid);

  a_output_not_starved :
  assert property (@(posedge clk) disable iff (!rst_n)
      output_ext_hd_rd_valid && !crc_ext_hd_rd_valid |-> ext_output_hd_gnt);

  // HALF DONE
  a_half_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) ext_ctrl_half_done |=> !ext_ctrl_half_done);

  a_half_done_after_last :
  assert property (@(posedge clk) disable iff (!rst_n) ext_ctrl_half_done |-> $past(
      perm_ext_wr.valid && perm_ext_wr.last && !ctrl_dp_flush
  ));

endmodule
