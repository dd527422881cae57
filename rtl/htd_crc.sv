// Segment CRCs in SISO output order, their combination and the second pass.

module htd_crc
  import htd_pkg::*;
(
    input  logic      clk,
    input  logic      rst_n,
    // Only the CRC fields of the configurations and the hard bits of siso_out are used.
    // verilator lint_off UNUSEDSIGNAL
    input  job_cfg_t  ctrl_job_cfg,
    input  logic      ctrl_job_start,
    input  job_cfg_t  ctrl_next_cfg,
    input  logic      ctrl_next_setup,
    input  half_cfg_t ctrl_half_cfg,
    input  logic      ctrl_half_start,
    input  logic      ctrl_dp_flush,
    output logic      crc_ctrl_ready,

    // LIVE CRC OF NATURAL HALVES
    input  siso_out_t siso_out,
    output logic      crc_ctrl_result_valid,
    output logic      crc_ctrl_pass,

    // RESULT PER HARD-DECISION BUFFER
    input  logic                         ctrl_crc_final_valid,
    input  hd_buf_t                      ctrl_crc_final_buf,
    input  logic                         ctrl_crc_final_second_pass,
    input  job_rec_t [  NUM_HD_BUFS-1:0] ext_buf_rec,
    // verilator lint_on UNUSEDSIGNAL
    output logic                         crc_ext_hd_rd_valid,
    output hd_buf_t                      crc_ext_hd_rd_buf,
    output hd_addr_t                     crc_ext_hd_rd_addr,
    input  logic     [HD_WORD_WIDTH-1:0] ext_hd_rd_even,
    input  logic     [HD_WORD_WIDTH-1:0] ext_hd_rd_odd,
    output logic     [  NUM_HD_BUFS-1:0] crc_out_valid,
    output logic     [  NUM_HD_BUFS-1:0] crc_out_pass,
    input  logic                         output_ext_release_valid,
    input  hd_buf_t                      output_ext_release_buf
);

  logic setup_busy;
  crc_t next_poly;
  crc_t [NUM_SISO-1:0] next_weight;
  crc_t live_poly;
  crc_t [NUM_SISO-1:0] live_weight;

  logic live_step_valid;
  logic window_first_q;
  logic segment_first_q;
  crc_t [NUM_SISO-1:0] segment_next;
  crc_t remainder_next;
  crc_t remainder_q;
  logic remainder_valid_q;
  logic result_valid_q;
  logic result_pass_q;

  logic pass_done_valid;
  hd_buf_t pass_done_buf;
  logic pass_done_pass;
  // Read only by the checker bind
  // verilator lint_off UNUSEDSIGNAL
  logic pass_busy;
  logic [NUM_HD_BUFS-1:0] pass_pending;
  // verilator lint_on UNUSEDSIGNAL

  logic [NUM_HD_BUFS-1:0] live_set;
  logic [NUM_HD_BUFS-1:0] pass_set;
  logic [NUM_HD_BUFS-1:0] release_clear;
  logic [NUM_HD_BUFS-1:0] out_set;

  // NEXT JOB CONSTANTS
  // The next job's constants are prepared while the current job decodes and
  // taken over at its start, so the job switch does not wait for the setup.
  htd_crc_setup u_setup (
      .clk          (clk),
      .rst_n        (rst_n),
      .start        (ctrl_next_setup),
      .start_poly   (ctrl_next_cfg.desc.crc_poly),
      .start_seg_len(ctrl_next_cfg.seg_len),
      .start_log2p  (ctrl_next_cfg.log2p),
      .busy         (setup_busy),
      .crc_poly     (next_poly),
      .lane_weight  (next_weight)
  );

  assign crc_ctrl_ready = !setup_busy;

  // LIVE JOB CONSTANTS
  always_ff @(posedge clk) begin
    if (ctrl_job_start) begin
      live_poly   <= next_poly;
      live_weight <= next_weight;
    end
  end

  // WINDOW AND HALF TRACKING
  assign live_step_valid = siso_out.valid && !ctrl_half_cfg.interleaved;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_first_q  <= 1'b1;
      segment_first_q <= 1'b1;
    end else begin
      if (ctrl_dp_flush || ctrl_job_start || ctrl_half_start) begin
        window_first_q  <= 1'b1;
        segment_first_q <= 1'b1;
      end else if (live_step_valid) begin
        window_first_q  <= siso_out.win_end;
        segment_first_q <= siso_out.last;
      end
    end
  end

  // LANES
  for (genvar lane = 0; lane < NUM_SISO; lane++) begin : g_lane
    htd_crc_lane u_lane (
        .clk          (clk),
        .crc_poly     (live_poly),
        .lane_weight  (live_weight[lane]),
        .step_valid   (live_step_valid),
        .window_first (window_first_q),
        .segment_first(segment_first_q),
        .window_end   (siso_out.win_end),
        .hard_even    (siso_out.lane[lane].even.hard),
        .hard_odd     (siso_out.lane[lane].odd.hard),
        .segment_next (segment_next[lane])
    );
  end

  // COMBINATION
  // Lane weights already hold x^(M*(P-1-p)), so the block remainder is the sum of the lanes.
  always_comb begin
    remainder_next = '0;
    for (int unsigned lane = 0; lane < NUM_SISO; lane++) begin
      remainder_next ^= segment_next[lane];
    end
  end

  always_ff @(posedge clk) begin
    if (live_step_valid && siso_out.last) begin
      remainder_q <= remainder_next;
    end
  end

  // LIVE RESULT
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      remainder_valid_q <= 1'b0;
      result_valid_q <= 1'b0;
      result_pass_q <= 1'b0;
    end else begin
      remainder_valid_q <= live_step_valid && siso_out.last && !ctrl_dp_flush;
      result_valid_q <= remainder_valid_q && !ctrl_dp_flush;
      if (remainder_valid_q && !ctrl_dp_flush) begin
        result_pass_q <= (remainder_q == '0);
      end
    end
  end

  assign crc_ctrl_result_valid = result_valid_q;
  assign crc_ctrl_pass = result_pass_q;

  // SECOND PASS
  htd_crc_second_pass u_second_pass (
      .clk          (clk),
      .rst_n        (rst_n),
      .request_valid(ctrl_crc_final_valid && ctrl_crc_final_second_pass),
      .request_buf  (ctrl_crc_final_buf),
      .buf_rec      (ext_buf_rec),
      .hd_rd_valid  (crc_ext_hd_rd_valid),
      .hd_rd_buf    (crc_ext_hd_rd_buf),
      .hd_rd_addr   (crc_ext_hd_rd_addr),
      .hd_rd_even   (ext_hd_rd_even),
      .hd_rd_odd    (ext_hd_rd_odd),
      .done_valid   (pass_done_valid),
      .done_buf     (pass_done_buf),
      .done_pass    (pass_done_pass),
      .busy         (pass_busy),
      .pending      (pass_pending)
  );

  // RESULT PER BUFFER
  always_comb begin
    for (int unsigned b = 0; b < NUM_HD_BUFS; b++) begin
      live_set[b] = ctrl_crc_final_valid && !ctrl_crc_final_second_pass &&
          (ctrl_crc_final_buf == hd_buf_t'(b));
      pass_set[b] = pass_done_valid && (pass_done_buf == hd_buf_t'(b));
      release_clear[b] = output_ext_release_valid && (output_ext_release_buf == hd_buf_t'(b));
    end
  end

  assign out_set = live_set | pass_set;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      crc_out_valid <= '0;
      crc_out_pass  <= '0;
    end else begin
      for (int unsigned b = 0; b < NUM_HD_BUFS; b++) begin
        if (out_set[b]) begin
          crc_out_valid[b] <= 1'b1;
          crc_out_pass[b]  <= live_set[b] ? result_pass_q : pass_done_pass;
        end else if (release_clear[b]) begin
          crc_out_valid[b] <= 1'b0;
        end
      end
    end
  end

endmodule
