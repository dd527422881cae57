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

  typedef logic [WIN_STEP_WIDTH-1:0] win_step_t;

  function automatic logic win_top(win_step_t offset);
    return &offset;
  endfunction

  function automatic logic win_bottom(win_step_t offset);
    return (offset == '0);
  endfunction

  function automatic win_t win_index(step_t step);
    return win_t'(step >> WIN_STEP_WIDTH);
  endfunction

  function automatic metric_vec_t known_state_zero();
    metric_vec_t metrics;
    for (int unsigned state = 0; state < NUM_STATES; state++) begin
      metrics[state] = (state == 0) ? '0 : metric_t'(IMPOSSIBLE);
    end
    return metrics;
  endfunction

  typedef struct packed {
    logic code;
    logic bank;
    win_t win;
  } nii_addr_t;

  logic code;
  logic [NUM_SISO-1:0] lane_active;
  logic [NUM_SISO-1:0] lane_tail;

  // Step input
  logic in_valid;
  logic in_win_end;

  // Forward pipeline
  logic fwd_valid_s1;
  step_t fwd_step_s1;
  logic fwd_last_s1;
  logic fwd_valid_s2;
  step_t fwd_step_s2;
  logic fwd_last_s2;
  logic fwd_valid_s3;
  // verilator lint_off UNUSEDSIGNAL
  // The upper bits are read only by the bound checker.
  step_t fwd_step_s3;
  // verilator lint_on UNUSEDSIGNAL
  logic fwd_last_s3;
  logic fwd_final_s4;
  logic alpha_load;

  // Window reader
  logic rd_active_q;
  step_t rd_step_q;
  logic rd_first_q;
  logic rd_last_win_q;
  logic pend_valid_q;
  step_t pend_step_q;
  logic pend_last_win_q;
  logic rd_done;
  logic rd_free;
  logic start_pend;
  logic start_event;

  // Backward pipeline
  logic bwd_valid_s1;
  step_t bwd_step_s1;
  logic bwd_first_s1;
  logic bwd_last_win_s1;
  logic bwd_valid_s2;
  step_t bwd_step_s2;
  logic bwd_first_s2;
  logic bwd_last_win_s2;
  logic bwd_valid_s3;
  step_t bwd_step_s3;
  logic bwd_first_s3;
  logic bwd_last_win_s3;
  logic bwd_valid_s4;
  step_t bwd_step_s4;
  logic bwd_last_win_s4;
  logic bwd_valid_s5;
  step_t bwd_step_s5;
  logic bwd_last_win_s5;
  logic bwd_valid_s6;
  step_t bwd_step_s6;
  logic bwd_last_win_s6;
  logic out_valid_q;
  step_t out_step_q;
  logic out_last_win_q;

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
  metric_vec_t [NUM_SISO-1:0] alpha_init;
  metric_vec_t [NUM_SISO-1:0] alpha_final;
  metric_vec_t [NUM_SISO-1:0] beta_init;
  metric_vec_t [NUM_SISO-1:0] beta_end;

  // Lane outputs and check flags
  siso_lane_out_t [NUM_SISO-1:0] lane_out;
  // verilator lint_off UNUSEDSIGNAL
  // Read only by the bound checker.
  logic [NUM_SISO-1:0] fwd_spread_ok;
  logic [NUM_SISO-1:0] fwd_select_ok;
  logic [NUM_SISO-1:0] bwd_spread_ok;
  logic [NUM_SISO-1:0] bwd_select_ok;
  // verilator lint_on UNUSEDSIGNAL

  assign code = ctrl_half_cfg.interleaved;

  for (genvar lane = 0; lane < NUM_SISO; lane++) begin : g_lane_role
    assign lane_active[lane] = ((lane >> ctrl_job_cfg.log2p) == 0);
    assign lane_tail[lane]   = (lane == (1 << ctrl_job_cfg.log2p) - 1);
  end

  // STEP INPUT
  assign in_valid   = perm_siso_rd.valid && !ctrl_dp_flush;
  assign in_win_end = in_valid && (win_top(win_step_t'(perm_siso_rd.step)) || perm_siso_rd.last);

  // FORWARD PIPELINE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fwd_valid_s1 <= 1'b0;
      fwd_valid_s2 <= 1'b0;
      fwd_valid_s3 <= 1'b0;
      fwd_final_s4 <= 1'b0;
    end else if (ctrl_dp_flush) begin
      fwd_valid_s1 <= 1'b0;
      fwd_valid_s2 <= 1'b0;
      fwd_valid_s3 <= 1'b0;
      fwd_final_s4 <= 1'b0;
    end else begin
      fwd_valid_s1 <= in_valid;
      fwd_valid_s2 <= fwd_valid_s1;
      fwd_valid_s3 <= fwd_valid_s2;
      fwd_final_s4 <= fwd_valid_s3 && fwd_last_s3;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fwd_step_s1 <= '0;
      fwd_last_s1 <= 1'b0;
      fwd_step_s2 <= '0;
      fwd_last_s2 <= 1'b0;
      fwd_step_s3 <= '0;
      fwd_last_s3 <= 1'b0;
    end else begin
      if (in_valid) begin
        fwd_step_s1 <= perm_siso_rd.step;
        fwd_last_s1 <= perm_siso_rd.last;
      end
      if (fwd_valid_s1) begin
        fwd_step_s2 <= fwd_step_s1;
        fwd_last_s2 <= fwd_last_s1;
      end
      if (fwd_valid_s2) begin
        fwd_step_s3 <= fwd_step_s2;
        fwd_last_s3 <= fwd_last_s2;
      end
    end
  end

  assign alpha_load = fwd_valid_s2 && (fwd_step_s2 == '0);

  // WINDOW READER
  // A complete window is read back in descending step order from the cycle after its top step
  // was written. Only a last window shorter than the one before it has to wait, so a single
  // pending entry is enough.
  assign rd_done = rd_active_q && win_bottom(win_step_t'(rd_step_q));
  assign rd_free = !rd_active_q || rd_done;
  assign start_pend = rd_free && pend_valid_q;
  assign start_event = rd_free && !pend_valid_q && in_win_end;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_active_q <= 1'b0;
      rd_step_q <= '0;
      rd_first_q <= 1'b0;
      rd_last_win_q <= 1'b0;
    end else if (ctrl_dp_flush) begin
      rd_active_q <= 1'b0;
      rd_first_q  <= 1'b0;
    end else if (start_pend) begin
      rd_active_q <= 1'b1;
      rd_step_q <= pend_step_q;
      rd_first_q <= 1'b1;
      rd_last_win_q <= pend_last_win_q;
    end else if (start_event) begin
      rd_active_q <= 1'b1;
      rd_step_q <= perm_siso_rd.step;
      rd_first_q <= 1'b1;
      rd_last_win_q <= perm_siso_rd.last;
    end else if (rd_done) begin
      rd_active_q <= 1'b0;
      rd_first_q  <= 1'b0;
    end else if (rd_active_q) begin
      rd_step_q  <= rd_step_q - 1'b1;
      rd_first_q <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_valid_q <= 1'b0;
      pend_step_q <= '0;
      pend_last_win_q <= 1'b0;
    end else if (ctrl_dp_flush) begin
      pend_valid_q <= 1'b0;
    end else if (in_win_end && !start_event) begin
      pend_valid_q <= 1'b1;
      pend_step_q <= perm_siso_rd.step;
      pend_last_win_q <= perm_siso_rd.last;
    end else if (start_pend) begin
      pend_valid_q <= 1'b0;
    end
  end

  // BACKWARD PIPELINE
  // s1 window buffer data, s2 branch costs, s3 backward step and first soft output stage,
  // s4 to s6 soft output, then siso_out.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bwd_valid_s1 <= 1'b0;
      bwd_valid_s2 <= 1'b0;
      bwd_valid_s3 <= 1'b0;
      bwd_valid_s4 <= 1'b0;
      bwd_valid_s5 <= 1'b0;
      bwd_valid_s6 <= 1'b0;
      out_valid_q  <= 1'b0;
    end else if (ctrl_dp_flush) begin
      bwd_valid_s1 <= 1'b0;
      bwd_valid_s2 <= 1'b0;
      bwd_valid_s3 <= 1'b0;
      bwd_valid_s4 <= 1'b0;
      bwd_valid_s5 <= 1'b0;
      bwd_valid_s6 <= 1'b0;
      out_valid_q  <= 1'b0;
    end else begin
      bwd_valid_s1 <= rd_active_q;
      bwd_valid_s2 <= bwd_valid_s1;
      bwd_valid_s3 <= bwd_valid_s2;
      bwd_valid_s4 <= bwd_valid_s3;
      bwd_valid_s5 <= bwd_valid_s4;
      bwd_valid_s6 <= bwd_valid_s5;
      out_valid_q  <= bwd_valid_s6;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bwd_step_s1 <= '0;
      bwd_first_s1 <= 1'b0;
      bwd_last_win_s1 <= 1'b0;
      bwd_step_s2 <= '0;
      bwd_first_s2 <= 1'b0;
      bwd_last_win_s2 <= 1'b0;
      bwd_step_s3 <= '0;
      bwd_first_s3 <= 1'b0;
      bwd_last_win_s3 <= 1'b0;
      bwd_step_s4 <= '0;
      bwd_last_win_s4 <= 1'b0;
      bwd_step_s5 <= '0;
      bwd_last_win_s5 <= 1'b0;
      bwd_step_s6 <= '0;
      bwd_last_win_s6 <= 1'b0;
      out_step_q <= '0;
      out_last_win_q <= 1'b0;
    end else begin
      if (rd_active_q) begin
        bwd_step_s1 <= rd_step_q;
        bwd_first_s1 <= rd_first_q;
        bwd_last_win_s1 <= rd_last_win_q;
      end
      if (bwd_valid_s1) begin
        bwd_step_s2 <= bwd_step_s1;
        bwd_first_s2 <= bwd_first_s1;
        bwd_last_win_s2 <= bwd_last_win_s1;
      end
      if (bwd_valid_s2) begin
        bwd_step_s3 <= bwd_step_s2;
        bwd_first_s3 <= bwd_first_s2;
        bwd_last_win_s3 <= bwd_last_win_s2;
      end
      if (bwd_valid_s3) begin
        bwd_step_s4 <= bwd_step_s3;
        bwd_last_win_s4 <= bwd_last_win_s3;
      end
      if (bwd_valid_s4) begin
        bwd_step_s5 <= bwd_step_s4;
        bwd_last_win_s5 <= bwd_last_win_s4;
      end
      if (bwd_valid_s5) begin
        bwd_step_s6 <= bwd_step_s5;
        bwd_last_win_s6 <= bwd_last_win_s5;
      end
      if (bwd_valid_s6) begin
        out_step_q <= bwd_step_s6;
        out_last_win_q <= bwd_last_win_s6;
      end
    end
  end

  // TAIL METRICS
  htd_tail_metric u_tail_metric (
      .clk             (clk),
      .rst_n           (rst_n),
      .ctrl_half_start (ctrl_half_start),
      .interleaved     (code),
      .loader_siso_tail(loader_siso_tail),
      .tail_metric     (tail_metric)
  );

  // WINDOW BOUNDARY STORE
  // beta_end holds a window's end metrics in the cycle after its last backward step. They are
  // normalized and limited in that cycle and written in the next, which is long before the next
  // half of the same code reads them. Code and bank travel with the metrics so that the write
  // never depends on the half configuration of its cycle. The minimum search, subtract and limit
  // came to about 1.1 ns at the slow corner when synthesized on their own, so one stage is enough.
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
      nii_end_valid_q <= bwd_valid_s3 && win_bottom(win_step_t'(bwd_step_s3));
      if (bwd_valid_s3) begin
        nii_end_addr_q <= '{
            code: code,
            bank: ctrl_half_cfg.nii_sel,
            win: win_index(bwd_step_s3)
        };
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
      .clk          (clk),
      .read_en      (bwd_valid_s1 && bwd_first_s1),
      .read_code    (code),
      .read_last_win(bwd_last_win_s1),
      .read_win     (win_index(bwd_step_s1)),
      .read_bank    (!ctrl_half_cfg.nii_sel),
      .write_en     (nii_wr_valid_q),
      .write_code   (nii_wr_addr_q.code),
      .write_win    (nii_wr_addr_q.win),
      .write_bank   (nii_wr_addr_q.bank),
      .write_data   (nii_wr_data_q),
      .read_data    (nii_rd_data)
  );

  // LANE BOUNDARY METRICS
  // Each code keeps the final forward metrics of every lane for its next half.
  always_ff @(posedge clk) begin
    if (fwd_final_s4) begin
      alpha_bound_q[code] <= alpha_final;
    end
  end

  for (genvar lane = 0; lane < NUM_SISO; lane++) begin : g_boundary
    if (lane == 0) begin : g_first
      assign alpha_init[lane] = known_state_zero();
    end else begin : g_next
      assign alpha_init[lane] = ctrl_half_cfg.first_of_code ? '0 : alpha_bound_q[code][lane-1];
    end

    metric_vec_t last_win_init;
    if (lane == NUM_SISO - 1) begin : g_top
      assign last_win_init = '0;
    end else begin : g_below
      assign last_win_init = nii_rd_data[lane+1];
    end

    always_comb begin
      if (bwd_last_win_s2 && lane_tail[lane]) begin
        beta_init[lane] = tail_metric;
      end else if (ctrl_half_cfg.first_of_code) begin
        beta_init[lane] = '0;
      end else if (bwd_last_win_s2) begin
        beta_init[lane] = last_win_init;
      end else begin
        beta_init[lane] = nii_rd_data[lane];
      end
    end
  end

  // LANES
  for (genvar lane = 0; lane < NUM_SISO; lane++) begin : g_lane
    htd_siso u_siso (
        .clk           (clk),
        .first_half    (ctrl_half_cfg.first_half),
        .scale_off     (ctrl_job_cfg.desc.scale_off),
        .in_valid      (in_valid),
        .in_addr       (win_addr_t'(perm_siso_rd.step)),
        .rd_pair       (perm_siso_rd.lane[lane]),
        .chan          (loader_siso_chan[lane]),
        .fwd_en_s1     (fwd_valid_s1),
        .fwd_en_s2     (fwd_valid_s2),
        .alpha_load    (alpha_load),
        .alpha_init    (alpha_init[lane]),
        .fwd_en_s3     (fwd_valid_s3),
        .fwd_addr_s3   (win_addr_t'(fwd_step_s3)),
        .fwd_win_end_s3(win_top(win_step_t'(fwd_step_s3)) || fwd_last_s3),
        .alpha_final   (alpha_final[lane]),
        .win_rd_en     (rd_active_q),
        .win_rd_addr   (win_addr_t'(rd_step_q)),
        .bwd_en_s1     (bwd_valid_s1),
        .bwd_en_s2     (bwd_valid_s2),
        .stack_rd_en   (bwd_valid_s2 && !bwd_first_s2),
        .stack_rd_addr (win_addr_t'(bwd_step_s2)),
        .beta_load     (bwd_valid_s2 && bwd_first_s2),
        .beta_init     (beta_init[lane]),
        .bwd_en_s3     (bwd_valid_s3),
        .bwd_first_s3  (bwd_first_s3),
        .bwd_win_end_s3(win_bottom(win_step_t'(bwd_step_s3))),
        .beta_end      (beta_end[lane]),
        .bwd_en_s4     (bwd_valid_s4),
        .bwd_en_s5     (bwd_valid_s5),
        .bwd_en_s6     (bwd_valid_s6),
        .lane_out      (lane_out[lane]),
        .fwd_spread_ok (fwd_spread_ok[lane]),
        .fwd_select_ok (fwd_select_ok[lane]),
        .bwd_spread_ok (bwd_spread_ok[lane]),
        .bwd_select_ok (bwd_select_ok[lane])
    );
  end

  // OUTPUT
  always_comb begin
    siso_out.valid = out_valid_q;
    siso_out.last = out_valid_q && out_last_win_q && win_bottom(win_step_t'(out_step_q));
    siso_out.step = out_step_q;
    siso_out.win_end = out_valid_q && win_bottom(win_step_t'(out_step_q));
    for (int unsigned lane = 0; lane < NUM_SISO; lane++) begin
      siso_out.lane[lane] = lane_active[lane] ? lane_out[lane] : '0;
    end
  end

  assign siso_busy = fwd_valid_s3 || bwd_valid_s3;

endmodule
