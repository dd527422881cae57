// Assertions on the QPP address generator issue stream.

module htd_qpp_agu_checker
  import htd_pkg::*;
(
    input logic       clk,
    input logic       rst_n,
    // verilator lint_off UNUSEDSIGNAL
    // Only the fields that shape the issue stream are checked.
    input job_cfg_t   ctrl_job_cfg,
    input logic       ctrl_job_start,
    input half_cfg_t  ctrl_half_cfg,
    // verilator lint_on UNUSEDSIGNAL
    input logic       ctrl_half_start,
    input logic       ctrl_dp_flush,
    input logic       agu_ctrl_ready,
    input agu_issue_t agu_issue
);

  // verilator lint_off SYNCASYNCNET
  // The assertions sample the asynchronous reset of the unit synchronously.

  localparam int unsigned SETUP_LIMIT = 32;  // cycles with agu_ctrl_ready low
  localparam int unsigned SETUP_COUNT_WIDTH = $clog2(SETUP_LIMIT + 1);

  typedef logic [NUM_SISO-1:0][LANE_WIDTH-1:0] bank_vector_t;

  // Lanes below P use banks below P, the others keep their own bank, and
  // together they cover every bank once.
  function automatic logic banks_legal(bank_vector_t bank, log2p_t log2p);
    logic [NUM_SISO-1:0] covered;
    logic legal;
    covered = '0;
    legal   = 1'b1;
    for (int unsigned lane = 0; lane < NUM_SISO; lane++) begin
      covered[bank[lane]] = 1'b1;
      if ((lane >> log2p) == 0) begin
        legal &= ((int'(bank[lane]) >> log2p) == 0);
      end else begin
        legal &= (bank[lane] == lane_t'(lane));
      end
    end
    return legal && (&covered);
  endfunction

  function automatic logic banks_natural(bank_vector_t bank);
    logic natural;
    natural = 1'b1;
    for (int unsigned lane = 0; lane < NUM_SISO; lane++) begin
      natural &= (bank[lane] == lane_t'(lane));
    end
    return natural;
  endfunction

  // HALF TRACKING
  logic half_open_q;
  logic half_interleaved_q;
  step_t expected_step_q;
  logic [SETUP_COUNT_WIDTH-1:0] setup_count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      half_open_q <= 1'b0;
      half_interleaved_q <= 1'b0;
      expected_step_q <= '0;
    end else if (ctrl_half_start) begin
      half_open_q <= 1'b1;
      half_interleaved_q <= ctrl_half_cfg.interleaved;
      expected_step_q <= '0;
    end else if (ctrl_dp_flush || ctrl_job_start) begin
      half_open_q <= 1'b0;
    end else if (agu_issue.valid) begin
      half_open_q <= !agu_issue.last;
      expected_step_q <= expected_step_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      setup_count_q <= '0;
    end else if (agu_ctrl_ready) begin
      setup_count_q <= '0;
    end else if (setup_count_q != SETUP_COUNT_WIDTH'(SETUP_LIMIT)) begin
      setup_count_q <= setup_count_q + 1'b1;
    end
  end

  // BANKS
  a_bank_even_legal :
  assert property (@(posedge clk) disable iff (!rst_n) agu_issue.valid |-> banks_legal(
      agu_issue.bank_even, ctrl_job_cfg.log2p
  ));

  a_bank_odd_legal :
  assert property (@(posedge clk) disable iff (!rst_n) agu_issue.valid |-> banks_legal(
      agu_issue.bank_odd, ctrl_job_cfg.log2p
  ));

  a_natural_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    agu_issue.valid && !half_interleaved_q |->
      banks_natural(
      agu_issue.bank_even
  ) && banks_natural(
      agu_issue.bank_odd
  ) && (agu_issue.row_even == row_t'(agu_issue.step)) &&
      (agu_issue.row_odd == row_t'(agu_issue.step)));

  a_rows_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    agu_issue.valid |->
      (agu_issue.row_even <= row_t'(ctrl_job_cfg.last_step))
      && (agu_issue.row_odd <= row_t'(ctrl_job_cfg.last_step)));

  // STEP SEQUENCE
  a_issue_in_half :
  assert property (@(posedge clk) disable iff (!rst_n) agu_issue.valid |-> half_open_q);

  a_step_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    agu_issue.valid |-> agu_issue.step == expected_step_q);

  a_last_step :
  assert property (@(posedge clk) disable iff (!rst_n)
    agu_issue.valid |-> agu_issue.last == (agu_issue.step == ctrl_job_cfg.last_step));

  a_no_gap :
  assert property (@(posedge clk) disable iff (!rst_n)
    agu_issue.valid && !agu_issue.last && !ctrl_dp_flush && !ctrl_job_start |=> agu_issue.valid);

  a_flush_stops :
  assert property (@(posedge clk) disable iff (!rst_n) ctrl_dp_flush |=> !agu_issue.valid);

  // JOB SETUP
  a_ready_falls :
  assert property (@(posedge clk) disable iff (!rst_n) ctrl_job_start |=> !agu_ctrl_ready);

  a_setup_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
    setup_count_q < SETUP_COUNT_WIDTH'(SETUP_LIMIT));

  a_half_start_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
    ctrl_half_start |-> (agu_ctrl_ready || !ctrl_half_cfg.interleaved));

  a_half_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
    ctrl_half_start |-> !half_open_q || (agu_issue.valid && agu_issue.last));

endmodule
