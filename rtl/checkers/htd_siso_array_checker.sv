// Assertions on the SISO array step streams, window order and metric bounds.

module htd_siso_array_checker
  import htd_pkg::*;
  import htd_siso_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic ctrl_job_start,
    // verilator lint_off UNUSEDSIGNAL
    // Only a few configuration fields are checked, and lane data only by the testbench.
    input job_cfg_t ctrl_job_cfg,
    input half_cfg_t ctrl_half_cfg,
    input lane_read_t perm_siso_rd,
    input chan_pair_t [NUM_SISO-1:0] loader_siso_chan,
    input llr_t [TAIL_LLRS-1:0] loader_siso_tail,
    // verilator lint_on UNUSEDSIGNAL
    input logic ctrl_half_start,
    input logic ctrl_dp_flush,
    input siso_out_t siso_out,
    input logic siso_busy,
    input logic [NUM_SISO-1:0] lane_active,
    input logic [NUM_SISO-1:0] lane_tail,
    // verilator lint_off UNUSEDSIGNAL
    // Only some of the lane controls are checked.
    input lane_ctrl_t lane_ctrl,
    // verilator lint_on UNUSEDSIGNAL
    input step_t fwd_step,  // forward step written to the alpha stack
    input logic rd_req,  // acquisition asks for the reader
    input step_t rd_req_top,  // top step of that window
    input logic rd_active,
    input logic rd_first,  // first reader cycle of a window
    input step_t rd_window_step,  // step the reader is at
    input logic pend_valid,
    input logic acq_dispatch,
    input logic acq_queue_overflow,
    input logic acq_busy,
    input step_t acq_top,  // top step of the window of the running acquisition
    input logic acq_acs_last,
    input logic acq_acs_head,  // last-window acquisition over the head of the lane above
    input logic [NUM_WIN_BANKS-1:0] win_bank_held,
    input logic fwd_valid,  // forward recursion step
    input logic bwd_valid,  // backward recursion step
    input logic fwd_final,  // lane end metrics written
    input logic [NUM_SISO-1:0] fwd_spread_ok,
    input logic [NUM_SISO-1:0] fwd_select_ok,
    input logic [NUM_SISO-1:0] bwd_spread_ok,
    input logic [NUM_SISO-1:0] bwd_select_ok,
    input logic [NUM_SISO-1:0] acq_spread_ok,
    input logic [NUM_SISO-1:0] acq_select_ok,
    input metric_vec_t [NUM_SISO-1:0] beta_end,  // captured metrics before the limit
    input logic nii_end_valid,  // boundary metrics in the limit stage
    input logic nii_wr_valid,  // boundary metric store write
    input logic nii_wr_code,
    input nii_row_t nii_wr_row,
    input metric_vec_t [NUM_SISO-1:0] nii_wr_data,
    input logic nii_rd_en,
    input logic nii_rd_code,
    input nii_row_t nii_rd_row,
    input logic alpha_init_code,  // alpha_init select, a cycle behind the configuration
    input logic alpha_init_zero
);

  // verilator lint_off SYNCASYNCNET
  // The assertions sample the asynchronous reset of the unit synchronously.

  localparam int unsigned OUTPUT_LATENCY = 7;  // first reader cycle to the window's first output
  localparam int unsigned BACKWARD_LATENCY = 4;  // backward step to its output
  localparam int unsigned STACK_READ_DELAY = 3;  // reader request to the earliest stack read
  localparam int unsigned NUM_CODES = 2;
  localparam int unsigned NII_ROWS = 1 << NII_ROW_WIDTH;

  function automatic step_t win_top_step(win_t win, step_t last_step);
    logic [STEP_WIDTH:0] top;
    top = ((STEP_WIDTH + 1)'(win) << WIN_STEP_WIDTH) + (STEP_WIDTH + 1)'(WIN_STEPS - 1);
    return (top > (STEP_WIDTH + 1)'(last_step)) ? last_step : step_t'(top);
  endfunction

  function automatic logic inactive_lanes_zero(siso_lane_out_t [NUM_SISO-1:0] out,
                                               logic [NUM_SISO-1:0] active);
    for (int unsigned lane = 0; lane < NUM_SISO; lane++) begin
      if (!active[lane] && (out[lane] != '0)) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  function automatic logic nii_within_limit(metric_vec_t [NUM_SISO-1:0] rows);
    for (int unsigned lane = 0; lane < NUM_SISO; lane++) begin
      for (int unsigned state = 0; state < NUM_STATES; state++) begin
        if (rows[lane][state] > metric_t'(NII_METRIC_MAX)) begin
          return 1'b0;
        end
      end
    end
    return 1'b1;
  endfunction

  // The stored rule recomputed from signed distances to state 0, which are exact while the
  // spread of an active lane is below 2^(METRIC_WIDTH-1).
  function automatic logic nii_rule_kept(metric_vec_t [NUM_SISO-1:0] ends,
                                         metric_vec_t [NUM_SISO-1:0] rows,
                                         logic [NUM_SISO-1:0] active);
    for (int unsigned lane = 0; lane < NUM_SISO; lane++) begin
      int distance[NUM_STATES];
      int lowest;
      if (!active[lane]) begin
        continue;
      end
      lowest = 0;
      for (int unsigned state = 0; state < NUM_STATES; state++) begin
        distance[state] = int'(signed'(metric_t'(ends[lane][state] - ends[lane][0])));
        lowest = (distance[state] < lowest) ? distance[state] : lowest;
      end
      for (int unsigned state = 0; state < NUM_STATES; state++) begin
        int expected;
        expected = distance[state] - lowest;
        expected = (expected > NII_METRIC_MAX) ? NII_METRIC_MAX : expected;
        if (int'(rows[lane][state]) != expected) begin
          return 1'b0;
        end
      end
    end
    return 1'b1;
  endfunction

  // OUTPUT WINDOW TRACKING
  logic out_in_window_q;
  win_t out_next_win_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_in_window_q <= 1'b0;
      out_next_win_q  <= '0;
    end else if (ctrl_dp_flush) begin
      out_in_window_q <= 1'b0;
      out_next_win_q  <= '0;
    end else if (siso_out.valid) begin
      out_in_window_q <= !siso_out.win_end;
      if (siso_out.last) begin
        out_next_win_q <= '0;
      end else if (siso_out.win_end) begin
        out_next_win_q <= out_next_win_q + 1'b1;
      end
    end
  end

  // FORWARD STEPS OF THE HALF IN THE ALPHA STACK
  logic  fwd_written_q;
  step_t fwd_written_step_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fwd_written_q <= 1'b0;
      fwd_written_step_q <= '0;
    end else if (ctrl_half_start || ctrl_dp_flush) begin
      fwd_written_q <= 1'b0;
    end else if (lane_ctrl.fwd_en_s3) begin
      fwd_written_q <= 1'b1;
      fwd_written_step_q <= fwd_step;
    end
  end

  // ACQUISITION BUFFERS WRITTEN IN THE HALF
  logic [ACQ_STEPS-1:0] next_written_q;
  win_t [ACQ_STEPS-1:0] next_win_q;
  logic [ACQ_STEPS-1:0] head_written_q;
  acq_idx_t in_idx;

  assign in_idx = acq_idx_t'(perm_siso_rd.step);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_written_q <= '0;
      next_win_q <= '0;
      head_written_q <= '0;
    end else if (ctrl_half_start) begin
      next_written_q <= '0;
      head_written_q <= '0;
    end else begin
      if (lane_ctrl.next_wr_en) begin
        next_written_q[in_idx] <= 1'b1;
        next_win_q[in_idx] <= win_index(perm_siso_rd.step);
      end
      if (lane_ctrl.head_wr_en) begin
        head_written_q[in_idx] <= 1'b1;
      end
    end
  end

  // ACQUISITION RESULT WAITING FOR ITS WINDOW
  logic acq_ready_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acq_ready_q <= 1'b0;
    end else if (ctrl_dp_flush) begin
      acq_ready_q <= 1'b0;
    end else if (lane_ctrl.acq_acs_en && acq_acs_last) begin
      acq_ready_q <= 1'b1;
    end else if (lane_ctrl.beta_load) begin
      acq_ready_q <= 1'b0;
    end
  end

  // BOUNDARY STORE ROWS OF EACH CODE
  // Rows written in the code's running or latest half, and those written in the half of the same
  // code before it. The first half of a code reads nothing and starts with no stored row.
  logic [NUM_CODES-1:0][NII_ROWS-1:0] nii_written_q;
  logic [NUM_CODES-1:0][NII_ROWS-1:0] nii_stored_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nii_written_q <= '0;
      nii_stored_q  <= '0;
    end else begin
      if (ctrl_half_start) begin
        nii_written_q[ctrl_half_cfg.interleaved] <= '0;
        nii_stored_q[ctrl_half_cfg.interleaved] <=
            ctrl_half_cfg.first_of_code ? '0 : nii_written_q[ctrl_half_cfg.interleaved];
      end
      if (nii_wr_valid) begin
        nii_written_q[nii_wr_code][nii_wr_row] <= 1'b1;
      end
    end
  end

  // STEP INPUT
  a_in_contiguous :
  assert property (@(posedge clk) disable iff (!rst_n || ctrl_dp_flush)
    perm_siso_rd.valid && !perm_siso_rd.last |=>
      perm_siso_rd.valid && (perm_siso_rd.step == $past(
      perm_siso_rd.step
  ) + 1'b1))
  else $error("siso input steps not contiguous");

  a_in_last_step :
  assert property (@(posedge clk) disable iff (!rst_n)
    perm_siso_rd.valid && perm_siso_rd.last |-> perm_siso_rd.step == ctrl_job_cfg.last_step)
  else $error("siso input last flag off the last step");

  // WINDOW BUFFER AND READER
  a_win_buf_not_in_read :
  assert property (@(posedge clk) disable iff (!rst_n)
    lane_ctrl.in_valid |-> !win_bank_held[lane_ctrl.in_addr[WIN_ADDR_WIDTH-1:WIN_STEP_WIDTH]])
  else $error("siso window buffer bank written while a window in it waits or is read");

  a_single_pending :
  assert property (@(posedge clk) disable iff (!rst_n) rd_req |-> !pend_valid)
  else $error("siso second window waiting for the backward unit");

  a_window_latency :
  assert property (@(posedge clk) disable iff (!rst_n || ctrl_dp_flush)
    rd_active && rd_first |-> ##OUTPUT_LATENCY
      siso_out.valid && (siso_out.step == $past(
      rd_window_step, OUTPUT_LATENCY
  )))
  else $error("siso first output of a window late");

  // The alpha of a window's top step is read from the stack, so it must be there by then.
  a_stack_top_written :
  assert property (@(posedge clk) disable iff (!rst_n || ctrl_dp_flush)
    rd_req |-> ##STACK_READ_DELAY
      fwd_written_q && (fwd_written_step_q >= $past(
      rd_req_top, STACK_READ_DELAY
  )))
  else $error("siso window read back before its top step reached the alpha stack");

  // FORWARD START
  // The select of alpha_init follows the half configuration a cycle late, which the lanes never
  // see because they load it long after the half starts.
  a_alpha_init_select :
  assert property (@(posedge clk) disable iff (!rst_n)
    lane_ctrl.alpha_load |-> (alpha_init_code == ctrl_half_cfg.interleaved)
      && (alpha_init_zero == ctrl_half_cfg.first_of_code))
  else $error("siso alpha_init loaded before its select followed the half configuration");

  // ACQUISITION
  a_acq_queue_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) !acq_queue_overflow)
  else $error("siso acquisition queue overflow");

  a_acq_one_at_a_time :
  assert property (@(posedge clk) disable iff (!rst_n) acq_dispatch |-> !lane_ctrl.acq_gamma_en)
  else $error("siso acquisition started while another one runs");

  a_acq_next_written :
  assert property (@(posedge clk) disable iff (!rst_n)
    lane_ctrl.acq_gamma_en && !lane_ctrl.acq_from_head |->
      next_written_q[lane_ctrl.acq_idx] && (next_win_q[lane_ctrl.acq_idx] == win_index(
      acq_top
  ) + 1'b1))
  else $error("siso acquisition read a next entry not written by the window after");

  a_acq_head_written :
  assert property (@(posedge clk) disable iff (!rst_n)
    lane_ctrl.acq_gamma_en && lane_ctrl.acq_from_head |-> head_written_q[lane_ctrl.acq_idx])
  else $error("siso acquisition read a head entry not written in the half");

  a_acq_result_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
    (lane_ctrl.acq_load || lane_ctrl.acq_acs_en) && acq_ready_q |-> lane_ctrl.beta_load)
  else $error("siso acquisition result overwritten while its window waits for it");

  a_beta_after_acq :
  assert property (@(posedge clk) disable iff (!rst_n) lane_ctrl.beta_load |-> acq_ready_q)
  else $error("siso backward pass started before its acquisition finished");

  // OUTPUT ORDER
  a_out_descending :
  assert property (@(posedge clk) disable iff (!rst_n || ctrl_dp_flush)
    siso_out.valid && !siso_out.win_end |=>
      siso_out.valid && (siso_out.step == $past(
      siso_out.step
  ) - 1'b1))
  else $error("siso outputs of a window not in descending order");

  a_out_win_end :
  assert property (@(posedge clk) disable iff (!rst_n)
    siso_out.valid |-> siso_out.win_end == win_bottom(
      win_step_t'(siso_out.step)
  ))
  else $error("siso window end flag wrong");

  a_out_last :
  assert property (@(posedge clk) disable iff (!rst_n)
    siso_out.valid && siso_out.last |-> siso_out.win_end
      && (win_index(
      siso_out.step
  ) == win_index(
      ctrl_job_cfg.last_step
  )))
  else $error("siso last flag off the last window end");

  a_out_window_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    siso_out.valid && !out_in_window_q |->
      siso_out.step == win_top_step(
      out_next_win_q, ctrl_job_cfg.last_step
  ))
  else $error("siso windows not in ascending order");

  a_out_after_backward :
  assert property (@(posedge clk) disable iff (!rst_n) siso_out.valid |-> $past(
      bwd_valid, BACKWARD_LATENCY
  ))
  else $error("siso output without a backward step");

  a_inactive_lanes_zero :
  assert property (@(posedge clk) disable iff (!rst_n) siso_out.valid |-> inactive_lanes_zero(
      siso_out.lane, lane_active
  ))
  else $error("siso inactive lane output not zero");

  // ACS INVARIANTS
  a_fwd_select_onehot :
  assert property (@(posedge clk) disable iff (!rst_n)
    fwd_valid |-> &(fwd_select_ok | ~lane_active))
  else $error("siso forward compare selected not exactly one candidate");

  a_bwd_select_onehot :
  assert property (@(posedge clk) disable iff (!rst_n)
    bwd_valid |-> &(bwd_select_ok | ~lane_active))
  else $error("siso backward compare selected not exactly one candidate");

  a_fwd_spread :
  assert property (@(posedge clk) disable iff (!rst_n)
    fwd_valid |-> &(fwd_spread_ok | ~lane_active))
  else $error("siso forward candidate spread above 5*DELTA");

  a_bwd_spread :
  assert property (@(posedge clk) disable iff (!rst_n)
    bwd_valid |-> &(bwd_spread_ok | ~lane_active))
  else $error("siso backward candidate spread above 5*DELTA");

  // The tail lane discards its last-window acquisition, and idle lanes everything.
  logic [NUM_SISO-1:0] acq_used;

  assign acq_used = lane_active & ~(acq_acs_head ? lane_tail : '0);

  a_acq_select_onehot :
  assert property (@(posedge clk) disable iff (!rst_n)
    lane_ctrl.acq_acs_en |-> &(acq_select_ok | ~acq_used))
  else $error("siso acquisition compare selected not exactly one candidate");

  a_acq_spread :
  assert property (@(posedge clk) disable iff (!rst_n)
    lane_ctrl.acq_acs_en |-> &(acq_spread_ok | ~acq_used))
  else $error("siso acquisition candidate spread above 5*DELTA");

  // BOUNDARY METRIC STORE
  // BA(v) of v >= 1 is single-buffered, so the acquisition must read it before the window's own
  // backward pass rewrites it. Every other read goes to the bank the running half does not write.
  a_nii_read_before_write :
  assert property (@(posedge clk) disable iff (!rst_n)
    nii_rd_en |-> !nii_written_q[nii_rd_code][nii_rd_row])
  else $error("siso boundary metric row read after the running half rewrote it");

  a_nii_read_stored :
  assert property (@(posedge clk) disable iff (!rst_n)
    nii_rd_en |-> nii_stored_q[nii_rd_code][nii_rd_row])
  else $error("siso boundary metric row read but not written by the previous half of its code");

  a_nii_write_limit :
  assert property (@(posedge clk) disable iff (!rst_n) nii_wr_valid |-> nii_within_limit(
      nii_wr_data
  ))
  else $error("siso boundary metric written above 3*DELTA");

  a_nii_write_rule :
  assert property (@(posedge clk) disable iff (!rst_n) nii_wr_valid |-> nii_rule_kept(
      $past(beta_end), nii_wr_data, lane_active
  ))
  else $error("siso boundary metric not normalized and limited from the window end metrics");

  // HALF AND JOB BOUNDARIES
  logic pipeline_idle;

  assign pipeline_idle = !siso_busy && !lane_ctrl.fwd_en_s1 && !lane_ctrl.fwd_en_s2 && !fwd_final &&
      !lane_ctrl.bwd_en_s1 && !lane_ctrl.bwd_en_s2 && !lane_ctrl.bwd_en_s4 &&
      !lane_ctrl.bwd_en_s5 && !lane_ctrl.bwd_en_s6 && !nii_end_valid && !nii_wr_valid &&
      !rd_active && !pend_valid && !acq_busy && !siso_out.valid;

  a_quiet_half_start :
  assert property (@(posedge clk) disable iff (!rst_n) ctrl_half_start |-> pipeline_idle)
  else $error("siso half started while the previous one is in flight");

  a_quiet_job_start :
  assert property (@(posedge clk) disable iff (!rst_n) ctrl_job_start |-> pipeline_idle)
  else $error("siso job started while a half is in flight");

endmodule
