// SISO lanes with the boundary metric store and the tail metric unit.

module htd_siso_array
  import htd_pkg::*;
  import htd_siso_pkg::*;
(
    input  logic                       clk,
    input  logic                       rst_n,
    // verilator lint_off UNUSEDSIGNAL
    // Windows follow from the step numbers, no state lives across jobs and the half index is
    // not needed.
    input  job_cfg_t                   ctrl_job_cfg,
    input  logic                       ctrl_job_start,
    input  half_cfg_t                  ctrl_half_cfg,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                       ctrl_half_start,
    input  logic                       ctrl_dp_flush,
    input  lane_read_t                 perm_siso_rd,
    input  chan_pair_t [ NUM_SISO-1:0] loader_siso_chan,
    input  llr_t       [TAIL_LLRS-1:0] loader_siso_tail,
    output siso_out_t                  siso_out,
    output logic                       siso_busy
);

  localparam int unsigned NUM_CODES = 2;

  typedef struct packed {
    logic     code;
    nii_row_t row;
  } nii_addr_t;

  logic code;
  logic [NUM_SISO-1:0] lane_active;
  logic [NUM_SISO-1:0] lane_tail;

  // Sequencer
  lane_ctrl_t lane_ctrl;
  logic fwd_final_s4;
  logic bwd_last_win_s2;
  logic nii_rd_en;
  nii_row_t nii_rd_row;
  logic acq_start_zero;
  logic acq_start_own;
  logic acq_start_lane_end;
  logic nii_ba_capture;
  logic nii_b0_capture;
  nii_row_t nii_capture_row;
  logic out_valid;
  logic out_last_win;
  step_t out_step;
  // verilator lint_off UNUSEDSIGNAL
  // Read only by the checker and the cover points.
  step_t fwd_step;
  logic rd_req;
  step_t rd_req_top;
  logic rd_active;
  logic rd_first;
  step_t rd_window_step;
  logic pend_valid;
  logic acq_dispatch;
  logic acq_hold;
  logic acq_queue_overflow;
  logic acq_busy;
  logic acq_queued;
  step_t acq_top;
  logic acq_acs_last;
  logic acq_acs_head;
  logic [NUM_WIN_BANKS-1:0] win_bank_held;
  // verilator lint_on UNUSEDSIGNAL

  // Boundary metrics
  logic nii_end_valid_q;
  nii_addr_t nii_end_addr_q;
  metric_vec_t [NUM_SISO-1:0] nii_limit_d;
  logic nii_wr_valid_q;
  nii_addr_t nii_wr_addr_q;
  metric_vec_t [NUM_SISO-1:0] nii_wr_data_q;
  metric_vec_t tail_metric;
  metric_vec_t [NUM_SISO-1:0] nii_rd_data;
  metric_vec_t [NUM_CODES-1:0][NUM_SISO-1:0] alpha_bound_q;
  logic alpha_init_code_q;
  logic alpha_init_zero_q;
  metric_vec_t [NUM_SISO-1:0] alpha_init;
  metric_vec_t [NUM_SISO-1:0] alpha_final;
  metric_vec_t [NUM_SISO-1:0] acq_start;
  metric_vec_t [NUM_SISO-1:0] acq_metric;
  metric_vec_t [NUM_SISO-1:0] beta_init;
  metric_vec_t [NUM_SISO-1:0] beta_end;
  // verilator lint_off UNUSEDSIGNAL
  // No lane reads the head of lane 0.
  acq_buf_t [NUM_SISO-1:0] head;
  // verilator lint_on UNUSEDSIGNAL
  acq_buf_t [NUM_SISO-1:0] neighbour_head;

  // Lane outputs and check flags
  siso_lane_out_t [NUM_SISO-1:0] lane_out;
  // verilator lint_off UNUSEDSIGNAL
  // Read only by the bound checker.
  logic [NUM_SISO-1:0] fwd_spread_ok;
  logic [NUM_SISO-1:0] fwd_select_ok;
  logic [NUM_SISO-1:0] bwd_spread_ok;
  logic [NUM_SISO-1:0] bwd_select_ok;
  logic [NUM_SISO-1:0] acq_spread_ok;
  logic [NUM_SISO-1:0] acq_select_ok;
  // verilator lint_on UNUSEDSIGNAL

  assign code = ctrl_half_cfg.interleaved;

  for (genvar lane = 0; lane < NUM_SISO; lane++) begin : g_lane_role
    assign lane_active[lane] = ((lane >> ctrl_job_cfg.log2p) == 0);
    assign lane_tail[lane]   = (lane == (1 << ctrl_job_cfg.log2p) - 1);
  end

  // SEQUENCER
  htd_siso_seq u_seq (
      .clk               (clk),
      .rst_n             (rst_n),
      .first_of_code     (ctrl_half_cfg.first_of_code),
      .nii_sel           (ctrl_half_cfg.nii_sel),
      .ctrl_dp_flush     (ctrl_dp_flush),
      .rd_valid          (perm_siso_rd.valid),
      .rd_last           (perm_siso_rd.last),
      .rd_step           (perm_siso_rd.step),
      .lane_ctrl         (lane_ctrl),
      .fwd_final_s4      (fwd_final_s4),
      .bwd_last_win_s2   (bwd_last_win_s2),
      .nii_rd_en         (nii_rd_en),
      .nii_rd_row        (nii_rd_row),
      .acq_start_zero    (acq_start_zero),
      .acq_start_own     (acq_start_own),
      .acq_start_lane_end(acq_start_lane_end),
      .nii_ba_capture    (nii_ba_capture),
      .nii_b0_capture    (nii_b0_capture),
      .nii_capture_row   (nii_capture_row),
      .out_valid         (out_valid),
      .out_last_win      (out_last_win),
      .out_step          (out_step),
      .busy              (siso_busy),
      .fwd_step          (fwd_step),
      .rd_req            (rd_req),
      .rd_req_top        (rd_req_top),
      .rd_active         (rd_active),
      .rd_first          (rd_first),
      .rd_window_step    (rd_window_step),
      .pend_valid        (pend_valid),
      .acq_dispatch      (acq_dispatch),
      .acq_hold          (acq_hold),
      .acq_queue_overflow(acq_queue_overflow),
      .acq_busy          (acq_busy),
      .acq_queued        (acq_queued),
      .acq_top           (acq_top),
      .acq_acs_last      (acq_acs_last),
      .acq_acs_head      (acq_acs_head),
      .win_bank_held     (win_bank_held)
  );

  // TAIL METRICS
  htd_tail_metric u_tail_metric (
      .clk             (clk),
      .rst_n           (rst_n),
      .ctrl_half_start (ctrl_half_start),
      .interleaved     (code),
      .loader_siso_tail(loader_siso_tail),
      .tail_metric     (tail_metric)
  );

  // BOUNDARY STORE
  // The captured metrics are normalized and limited in the cycle after the capture and written in
  // the next, which is long before the next half of the same code reads them. Code and row travel
  // with the metrics so that the write never depends on the half configuration of its cycle. The
  // minimum search, subtract and limit came to about 1.1 ns at the slow corner when synthesized on
  // their own, so one stage is enough.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nii_end_valid_q <= 1'b0;
      nii_end_addr_q  <= '0;
      nii_wr_valid_q  <= 1'b0;
      nii_wr_addr_q   <= '0;
    end else if (ctrl_dp_flush) begin
      nii_end_valid_q <= 1'b0;
      nii_wr_valid_q  <= 1'b0;
    end else begin
      nii_end_valid_q <= nii_ba_capture || nii_b0_capture;
      if (nii_ba_capture || nii_b0_capture) begin
        nii_end_addr_q <= '{code: code, row: nii_capture_row};
      end
      nii_wr_valid_q <= nii_end_valid_q;
      if (nii_end_valid_q) begin
        nii_wr_addr_q <= nii_end_addr_q;
      end
    end
  end

  // Normalize and limit
  for (genvar lane = 0; lane < NUM_SISO; lane++) begin : g_nii_limit
    metric_t minimum;

    assign minimum = min_metric(beta_end[lane]);

    for (genvar state = 0; state < NUM_STATES; state++) begin : g_state
      assign nii_limit_d[lane][state] = nii_limit(beta_end[lane][state], minimum);
    end
  end

  always_ff @(posedge clk) begin
    if (nii_end_valid_q) begin
      nii_wr_data_q <= nii_limit_d;
    end
  end

  htd_nii_store u_nii_store (
      .clk       (clk),
      .read_en   (nii_rd_en),
      .read_code (code),
      .read_row  (nii_rd_row),
      .write_en  (nii_wr_valid_q),
      .write_code(nii_wr_addr_q.code),
      .write_row (nii_wr_addr_q.row),
      .write_data(nii_wr_data_q),
      .read_data (nii_rd_data)
  );

  // LANE BOUNDARY METRICS
  // Each code keeps the final forward metrics of every lane for its next half.
  always_ff @(posedge clk) begin
    if (fwd_final_s4) begin
      alpha_bound_q[code] <= alpha_final;
    end
  end

  // The lanes load alpha_init many cycles after the half configuration changes, so its select
  // is taken from flops. Where the lanes are laid out on their own, the select from the
  // configuration port would be a path from an input port to an output port.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alpha_init_code_q <= 1'b0;
      alpha_init_zero_q <= 1'b0;
    end else begin
      alpha_init_code_q <= code;
      alpha_init_zero_q <= ctrl_half_cfg.first_of_code;
    end
  end

  for (genvar lane = 0; lane < NUM_SISO; lane++) begin : g_boundary
    if (lane == 0) begin : g_first
      assign alpha_init[lane] = known_state_zero();
    end else begin : g_next
      assign alpha_init[lane] = alpha_init_zero_q ? '0 : alpha_bound_q[alpha_init_code_q][lane-1];
    end

    // The top lane has no neighbour, and its results past the lane end are never used.
    metric_vec_t above_start;
    if (lane == NUM_SISO - 1) begin : g_top
      assign above_start = '0;
      assign neighbour_head[lane] = '0;
    end else begin : g_below
      assign above_start = nii_rd_data[lane+1];
      assign neighbour_head[lane] = head[lane+1];
    end

    // ACQUISITION START
    always_comb begin
      if (acq_start_lane_end && lane_tail[lane]) begin
        acq_start[lane] = tail_metric;
      end else if (acq_start_zero) begin
        acq_start[lane] = '0;
      end else if (acq_start_own) begin
        acq_start[lane] = nii_rd_data[lane];
      end else begin
        acq_start[lane] = above_start;
      end
    end

    assign beta_init[lane] = (bwd_last_win_s2 && lane_tail[lane]) ? tail_metric : acq_metric[lane];
  end

  // LANES
  for (genvar lane = 0; lane < NUM_SISO; lane++) begin : g_lane
    htd_siso u_siso (
        .clk           (clk),
        .first_half    (ctrl_half_cfg.first_half),
        .scale_off     (ctrl_job_cfg.desc.scale_off),
        .in_valid      (lane_ctrl.in_valid),
        .in_addr       (lane_ctrl.in_addr),
        .rd_pair       (perm_siso_rd.lane[lane]),
        .chan          (loader_siso_chan[lane]),
        .fwd_en_s1     (lane_ctrl.fwd_en_s1),
        .fwd_en_s2     (lane_ctrl.fwd_en_s2),
        .alpha_load    (lane_ctrl.alpha_load),
        .alpha_init    (alpha_init[lane]),
        .fwd_en_s3     (lane_ctrl.fwd_en_s3),
        .fwd_addr_s3   (lane_ctrl.fwd_addr_s3),
        .alpha_final   (alpha_final[lane]),
        .next_wr_en    (lane_ctrl.next_wr_en),
        .head_wr_en    (lane_ctrl.head_wr_en),
        .head          (head[lane]),
        .neighbour_head(neighbour_head[lane]),
        .acq_gamma_en  (lane_ctrl.acq_gamma_en),
        .acq_idx       (lane_ctrl.acq_idx),
        .acq_from_head (lane_ctrl.acq_from_head),
        .acq_load      (lane_ctrl.acq_load),
        .acq_start     (acq_start[lane]),
        .acq_acs_en    (lane_ctrl.acq_acs_en),
        .acq_metric    (acq_metric[lane]),
        .win_rd_en     (lane_ctrl.win_rd_en),
        .win_rd_addr   (lane_ctrl.win_rd_addr),
        .bwd_en_s1     (lane_ctrl.bwd_en_s1),
        .bwd_en_s2     (lane_ctrl.bwd_en_s2),
        .stack_rd_en   (lane_ctrl.stack_rd_en),
        .stack_rd_addr (lane_ctrl.stack_rd_addr),
        .beta_load     (lane_ctrl.beta_load),
        .beta_init     (beta_init[lane]),
        .bwd_en_s3     (lane_ctrl.bwd_en_s3),
        .bwd_capture_s3(lane_ctrl.bwd_capture_s3),
        .beta_end      (beta_end[lane]),
        .bwd_en_s4     (lane_ctrl.bwd_en_s4),
        .bwd_en_s5     (lane_ctrl.bwd_en_s5),
        .bwd_en_s6     (lane_ctrl.bwd_en_s6),
        .lane_out      (lane_out[lane]),
        .fwd_spread_ok (fwd_spread_ok[lane]),
        .fwd_select_ok (fwd_select_ok[lane]),
        .bwd_spread_ok (bwd_spread_ok[lane]),
        .bwd_select_ok (bwd_select_ok[lane]),
        .acq_spread_ok (acq_spread_ok[lane]),
        .acq_select_ok (acq_select_ok[lane])
    );
  end

  // OUTPUT
  always_comb begin
    siso_out.valid = out_valid;
    siso_out.last = out_valid && out_last_win && win_bottom(win_step_t'(out_step));
    siso_out.step = out_step;
    siso_out.win_end = out_valid && win_bottom(win_step_t'(out_step));
    for (int unsigned lane = 0; lane < NUM_SISO; lane++) begin
      siso_out.lane[lane] = lane_active[lane] ? lane_out[lane] : '0;
    end
  end

endmodule
