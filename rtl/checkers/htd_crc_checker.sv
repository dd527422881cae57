// Assertions on the CRC unit's live input order, result pulses, buffer results and second-pass reads.

module htd_crc_checker
  import htd_pkg::*;
(
    input logic                          clk,
    input logic                          rst_n,
    // verilator lint_off UNUSEDSIGNAL
    input job_cfg_t                      ctrl_job_cfg,
    input logic                          ctrl_job_start,
    input half_cfg_t                     ctrl_half_cfg,
    input logic                          ctrl_half_start,
    input logic                          ctrl_dp_flush,
    input logic                          crc_ctrl_ready,
    input siso_out_t                     siso_out,
    input logic                          crc_ctrl_result_valid,
    input logic                          crc_ctrl_pass,
    input logic                          ctrl_crc_final_valid,
    input hd_buf_t                       ctrl_crc_final_buf,
    input logic                          ctrl_crc_final_second_pass,
    input job_rec_t  [  NUM_HD_BUFS-1:0] ext_buf_rec,
    input logic                          crc_ext_hd_rd_valid,
    input hd_buf_t                       crc_ext_hd_rd_buf,
    input hd_addr_t                      crc_ext_hd_rd_addr,
    input logic      [HD_WORD_WIDTH-1:0] ext_hd_rd_even,
    input logic      [HD_WORD_WIDTH-1:0] ext_hd_rd_odd,
    input logic      [  NUM_HD_BUFS-1:0] crc_out_valid,
    input logic      [  NUM_HD_BUFS-1:0] crc_out_pass,
    input logic                          output_ext_release_valid,
    input hd_buf_t                       output_ext_release_buf,
    // verilator lint_on UNUSEDSIGNAL

    // INTERNAL
    input logic                   pass_busy,
    input logic [NUM_HD_BUFS-1:0] pass_pending,
    input logic [NUM_HD_BUFS-1:0] out_set
);

  localparam int unsigned WORD_ROW_BITS = $clog2(HD_ROWS_PER_WORD);

  logic live_step;
  logic window_open_q;
  step_t previous_step_q;
  step_t window_base_q;  // lowest step of the window in progress or the next one
  step_t window_top;
  logic half_restart;
  blk_len_t read_rows;  // rows per lane of the buffer being read
  blk_len_t live_steps_q;  // natural-half steps taken since the previous result or flush

  // LIVE ORDER MODEL
  assign live_step = siso_out.valid && !ctrl_half_cfg.interleaved;
  assign half_restart = ctrl_dp_flush || ctrl_job_start || ctrl_half_start;
  assign read_rows = ext_buf_rec[crc_ext_hd_rd_buf].seg_len >> 1;
  assign window_top = ((32'(window_base_q) + WIN_STEPS - 1) > 32'(ctrl_job_cfg.last_step)) ?
      ctrl_job_cfg.last_step : step_t'(32'(window_base_q) + WIN_STEPS - 1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_open_q   <= 1'b0;
      previous_step_q <= '0;
      window_base_q   <= '0;
    end else begin
      if (half_restart) begin
        window_open_q <= 1'b0;
        window_base_q <= '0;
      end else if (live_step) begin
        previous_step_q <= siso_out.step;
        window_open_q   <= !siso_out.win_end;
        if (siso_out.last) begin
          window_base_q <= '0;
        end else if (siso_out.win_end) begin
          window_base_q <= step_t'(32'(window_base_q) + WIN_STEPS);
        end
      end
    end
  end

  // Every step carries one output of each lane, so a natural half is complete after L steps.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_steps_q <= '0;
    end else if (ctrl_dp_flush) begin
      live_steps_q <= '0;
    end else if (crc_ctrl_result_valid) begin
      live_steps_q <= blk_len_t'(live_step);
    end else if (live_step) begin
      live_steps_q <= live_steps_q + 1'b1;
    end
  end

  // Assertions sample the asynchronous reset as their disable condition.
  // verilator lint_off SYNCASYNCNET

  // SETUP
  a_start_after_setup :
  assert property (@(posedge clk) disable iff (!rst_n) ctrl_job_start |-> crc_ctrl_ready);

  // LIVE INPUT ORDER
  a_live_window_top :
  assert property (@(posedge clk) disable iff (!rst_n)
    (live_step && !window_open_q) |-> (siso_out.step == window_top));

  a_live_steps_descend :
  assert property (@(posedge clk) disable iff (!rst_n)
    (live_step && window_open_q) |-> (siso_out.step == previous_step_q - 1'b1));

  a_live_window_end :
  assert property (@(posedge clk) disable iff (!rst_n)
    live_step |-> (siso_out.win_end == (siso_out.step == window_base_q)));

  a_live_last :
  assert property (@(posedge clk) disable iff (!rst_n)
    (live_step && siso_out.win_end) |->
      (siso_out.last == ((32'(window_base_q) + WIN_STEPS) > 32'(ctrl_job_cfg.last_step))));

  a_live_last_ends_window :
  assert property (@(posedge clk) disable iff (!rst_n)
    (live_step && siso_out.last) |-> siso_out.win_end);

  // LIVE RESULT
  a_result_pulse :
  assert property (@(posedge clk) disable iff (!rst_n)
    crc_ctrl_result_valid |=> !crc_ctrl_result_valid);

  a_result_once_after_half :
  assert property (@(posedge clk) disable iff (!rst_n)
    crc_ctrl_result_valid |-> live_steps_q == (ctrl_job_cfg.seg_len >> 1));

  a_result_latency :
  assert property (@(posedge clk) disable iff (!rst_n) ($past(
      live_step && siso_out.last && !ctrl_dp_flush, 2
  ) && !$past(
      ctrl_dp_flush, 1
  )) |-> crc_ctrl_result_valid);

  // BUFFER RESULTS
  a_final_buffer_free :
  assert property (@(posedge clk) disable iff (!rst_n)
    ctrl_crc_final_valid |->
      (!crc_out_valid[ctrl_crc_final_buf] && !pass_pending[ctrl_crc_final_buf]));

  a_release_after_result :
  assert property (@(posedge clk) disable iff (!rst_n)
    output_ext_release_valid |-> !pass_pending[output_ext_release_buf]);

  for (genvar b = 0; b < NUM_HD_BUFS; b++) begin : g_buf
    a_set_once :
    assert property (@(posedge clk) disable iff (!rst_n) out_set[b] |-> !crc_out_valid[b]);
  end

  // SECOND-PASS READS
  a_read_in_pass :
  assert property (@(posedge clk) disable iff (!rst_n)
    crc_ext_hd_rd_valid |-> (pass_busy && pass_pending[crc_ext_hd_rd_buf]));

  a_read_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    crc_ext_hd_rd_valid |->
      ((32'(crc_ext_hd_rd_addr) << WORD_ROW_BITS) < 32'(read_rows)));

  // verilator lint_on SYNCASYNCNET

endmodule
