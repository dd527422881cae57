// One radix-4 sliding-window Max-Log-MAP lane, sequenced by the array.

module htd_siso
  import htd_pkg::*;
  import htd_siso_pkg::*;
(
    input logic clk,
    input logic first_half,
    input logic scale_off,

    // STEP INPUT
    input logic       in_valid,
    input win_addr_t  in_addr,
    input ext_pair_t  rd_pair,
    input chan_pair_t chan,

    // FORWARD RECURSION
    input  logic        fwd_en_s1,
    input  logic        fwd_en_s2,
    input  logic        alpha_load,
    input  metric_vec_t alpha_init,
    input  logic        fwd_en_s3,
    input  win_addr_t   fwd_addr_s3,
    output metric_vec_t alpha_final,

    // BACKWARD ACQUISITION
    input  logic        next_wr_en,      // step among the first ACQ_STEPS of its window
    input  logic        head_wr_en,      // step among the first ACQ_STEPS of the lane
    output acq_buf_t    head,
    input  acq_buf_t    neighbour_head,  // head of the lane above
    input  logic        acq_gamma_en,
    input  acq_idx_t    acq_idx,
    input  logic        acq_from_head,
    input  logic        acq_load,
    input  metric_vec_t acq_start,
    input  logic        acq_acs_en,
    output metric_vec_t acq_metric,

    // BACKWARD RECURSION
    input  logic        win_rd_en,
    input  win_addr_t   win_rd_addr,
    input  logic        bwd_en_s1,
    input  logic        bwd_en_s2,
    input  logic        stack_rd_en,
    input  win_addr_t   stack_rd_addr,
    input  logic        beta_load,
    input  metric_vec_t beta_init,
    input  logic        bwd_en_s3,
    input  logic        bwd_capture_s3,
    output metric_vec_t beta_end,

    // SOFT OUTPUT
    input  logic           bwd_en_s4,
    input  logic           bwd_en_s5,
    input  logic           bwd_en_s6,
    output siso_lane_out_t lane_out,

    // BOUND CHECK FLAGS
    output logic fwd_spread_ok,
    output logic fwd_select_ok,
    output logic bwd_spread_ok,
    output logic bwd_select_ok,
    output logic acq_spread_ok,
    output logic acq_select_ok
);

  localparam int unsigned WIN_DEPTH = NUM_WIN_BANKS * WIN_STEPS;
  localparam int unsigned RAW_SUM_WIDTH = ((EXT_WIDTH > LLR_WIDTH) ? EXT_WIDTH : LLR_WIDTH) + 1;

  typedef logic signed [RAW_SUM_WIDTH-1:0] raw_sum_t;

  function automatic apri_t apri_sum(llr_t sys, ext_t apriori);
    raw_sum_t sum;
    sum = raw_sum_t'(sys) + raw_sum_t'(apriori);
    if (sum > raw_sum_t'(APRI_SUM_MAX)) begin
      return apri_t'(APRI_SUM_MAX);
    end else if (sum < -raw_sum_t'(APRI_SUM_MAX)) begin
      return apri_t'(-APRI_SUM_MAX);
    end
    return apri_t'(sum);
  endfunction

  llr_t sys_even;
  llr_t sys_odd;
  ext_t apriori_even;
  ext_t apriori_odd;
  win_entry_t entry_d;
  apri_t fwd_apri_even_s1;
  apri_t fwd_apri_odd_s1;
  llr_t fwd_par_even_s1;
  llr_t fwd_par_odd_s1;
  cost_set_t fwd_cost_even_s2;
  cost_set_t fwd_cost_odd_s2;
  gamma_set_t fwd_gamma_s3;
  metric_vec_t alpha_q;
  metric_vec_t alpha_next;
  acq_entry_t acq_entry_d;
  acq_buf_t next_q;
  acq_buf_t head_q;
  acq_entry_t acq_entry;
  cost_set_t acq_cost_even;
  cost_set_t acq_cost_odd;
  gamma_set_t acq_gamma_q;
  metric_vec_t acq_q;
  metric_vec_t acq_next;
  win_entry_t win_rd_entry;
  cost_set_t bwd_cost_even_s2;
  cost_set_t bwd_cost_odd_s2;
  win_entry_t bwd_entry_s2;
  cost_set_t bwd_cost_even_s3;
  cost_set_t bwd_cost_odd_s3;
  gamma_set_t bwd_gamma_s3;
  win_entry_t bwd_entry_s3;
  metric_vec_t beta_q;
  metric_vec_t beta_next;
  metric_vec_t beta_end_q;
  metric_vec_t stack_rd_alpha;

  // A PRIORI SUM
  // Half 0 takes the systematic LLRs from the channel buffer and no a priori value.
  assign sys_even = first_half ? chan.sys_even : rd_pair.even.sys;
  assign sys_odd = first_half ? chan.sys_odd : rd_pair.odd.sys;
  assign apriori_even = first_half ? '0 : rd_pair.even.ext;
  assign apriori_odd = first_half ? '0 : rd_pair.odd.ext;

  assign entry_d = '{
          apri_even: apri_sum(sys_even, apriori_even),
          apri_odd: apri_sum(sys_odd, apriori_odd),
          par_even: chan.par_even,
          par_odd: chan.par_odd,
          sys_even: sys_even,
          sys_odd: sys_odd,
          old_hard_even: rd_pair.even.hard,
          old_hard_odd: rd_pair.odd.hard
      };

  // WINDOW BUFFER
  htd_ram_1r1w #(
      .DEPTH       (WIN_DEPTH),
      .WIDTH       (WIN_ENTRY_WIDTH),
      .PREFER_MACRO(1'b1)
  ) u_win_buf (
      .clk       (clk),
      .write_en  (in_valid),
      .write_addr(in_addr),
      .write_data(entry_d),
      .write_mask({WIN_ENTRY_WIDTH{1'b1}}),
      .read_en   (win_rd_en),
      .read_addr (win_rd_addr),
      .read_data (win_rd_entry)
  );

  // FORWARD BRANCH COSTS
  always_ff @(posedge clk) begin
    if (in_valid) begin
      fwd_apri_even_s1 <= entry_d.apri_even;
      fwd_apri_odd_s1  <= entry_d.apri_odd;
      fwd_par_even_s1  <= entry_d.par_even;
      fwd_par_odd_s1   <= entry_d.par_odd;
    end
  end

  always_ff @(posedge clk) begin
    if (fwd_en_s1) begin
      fwd_cost_even_s2 <= cost_set(fwd_apri_even_s1, fwd_par_even_s1);
      fwd_cost_odd_s2  <= cost_set(fwd_apri_odd_s1, fwd_par_odd_s1);
    end
  end

  always_ff @(posedge clk) begin
    if (fwd_en_s2) begin
      fwd_gamma_s3 <= gamma_set(fwd_cost_even_s2, fwd_cost_odd_s2);
    end
  end

  // FORWARD RECURSION
  htd_siso_acs #(
      .BACKWARD(1'b0)
  ) u_fwd_acs (
      .metric_in (alpha_q),
      .gamma     (fwd_gamma_s3),
      .metric_out(alpha_next),
      .spread_ok (fwd_spread_ok),
      .select_ok (fwd_select_ok)
  );

  always_ff @(posedge clk) begin
    if (alpha_load) begin
      alpha_q <= alpha_init;
    end else if (fwd_en_s3) begin
      alpha_q <= alpha_next;
    end
  end

  assign alpha_final = alpha_q;

  // ALPHA STACK
  htd_ram_1r1w #(
      .DEPTH       (WIN_DEPTH),
      .WIDTH       (METRIC_VEC_WIDTH),
      .PREFER_MACRO(1'b1)
  ) u_alpha_stack (
      .clk       (clk),
      .write_en  (fwd_en_s3),
      .write_addr(fwd_addr_s3),
      .write_data(alpha_q),
      .write_mask({METRIC_VEC_WIDTH{1'b1}}),
      .read_en   (stack_rd_en),
      .read_addr (stack_rd_addr),
      .read_data (stack_rd_alpha)
  );

  // ACQUISITION BUFFERS
  assign acq_entry_d = '{
          apri_even: entry_d.apri_even,
          apri_odd: entry_d.apri_odd,
          par_even: entry_d.par_even,
          par_odd: entry_d.par_odd
      };

  always_ff @(posedge clk) begin
    if (next_wr_en) begin
      next_q[acq_idx_t'(in_addr)] <= acq_entry_d;
    end
    if (head_wr_en) begin
      head_q[acq_idx_t'(in_addr)] <= acq_entry_d;
    end
  end

  assign head = head_q;

  // ACQUISITION BRANCH COSTS
  assign acq_entry = acq_from_head ? neighbour_head[acq_idx] : next_q[acq_idx];

  assign acq_cost_even = cost_set(acq_entry.apri_even, acq_entry.par_even);
  assign acq_cost_odd = cost_set(acq_entry.apri_odd, acq_entry.par_odd);

  always_ff @(posedge clk) begin
    if (acq_gamma_en) begin
      acq_gamma_q <= gamma_set(acq_cost_even, acq_cost_odd);
    end
  end

  // ACQUISITION RECURSION
  htd_siso_acs #(
      .BACKWARD(1'b1)
  ) u_acq_acs (
      .metric_in (acq_q),
      .gamma     (acq_gamma_q),
      .metric_out(acq_next),
      .spread_ok (acq_spread_ok),
      .select_ok (acq_select_ok)
  );

  always_ff @(posedge clk) begin
    if (acq_load) begin
      acq_q <= acq_start;
    end else if (acq_acs_en) begin
      acq_q <= acq_next;
    end
  end

  assign acq_metric = acq_q;

  // BACKWARD BRANCH COSTS
  always_ff @(posedge clk) begin
    if (bwd_en_s1) begin
      bwd_cost_even_s2 <= cost_set(win_rd_entry.apri_even, win_rd_entry.par_even);
      bwd_cost_odd_s2 <= cost_set(win_rd_entry.apri_odd, win_rd_entry.par_odd);
      bwd_entry_s2 <= win_rd_entry;
    end
  end

  always_ff @(posedge clk) begin
    if (bwd_en_s2) begin
      bwd_gamma_s3 <= gamma_set(bwd_cost_even_s2, bwd_cost_odd_s2);
      bwd_cost_even_s3 <= bwd_cost_even_s2;
      bwd_cost_odd_s3 <= bwd_cost_odd_s2;
      bwd_entry_s3 <= bwd_entry_s2;
    end
  end

  // BACKWARD RECURSION
  // A window start loads its acquisition result over the last step of the window before, whose
  // result is no longer needed.
  htd_siso_acs #(
      .BACKWARD(1'b1)
  ) u_bwd_acs (
      .metric_in (beta_q),
      .gamma     (bwd_gamma_s3),
      .metric_out(beta_next),
      .spread_ok (bwd_spread_ok),
      .select_ok (bwd_select_ok)
  );

  always_ff @(posedge clk) begin
    if (beta_load) begin
      beta_q <= beta_init;
    end else if (bwd_en_s3) begin
      beta_q <= beta_next;
    end
  end

  always_ff @(posedge clk) begin
    if (bwd_en_s3 && bwd_capture_s3) begin
      beta_end_q <= beta_next;
    end
  end

  assign beta_end = beta_end_q;

  // SOFT OUTPUT
  htd_siso_llr u_llr (
      .clk      (clk),
      .s1_en    (bwd_en_s3),
      .s2_en    (bwd_en_s4),
      .s3_en    (bwd_en_s5),
      .out_en   (bwd_en_s6),
      .scale_off(scale_off),
      .alpha    (stack_rd_alpha),
      .beta     (beta_q),
      .cost_even(bwd_cost_even_s3),
      .cost_odd (bwd_cost_odd_s3),
      .entry    (bwd_entry_s3),
      .lane_out (lane_out)
  );

endmodule
