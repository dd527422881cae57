// End metrics of the last lane from the three tail steps of the half's code.

module htd_tail_metric
  import htd_pkg::*;
  import htd_siso_pkg::*;
(
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        ctrl_half_start,
    input  logic                        interleaved,
    input  llr_t        [TAIL_LLRS-1:0] loader_siso_tail,
    output metric_vec_t                 tail_metric
);

  localparam int unsigned TAIL_STEPS = 3;
  localparam int unsigned LLRS_PER_CODE = TAIL_LLRS / 2;
  localparam int unsigned RUN_WIDTH = 2;

  typedef logic signed [LLR_WIDTH:0] tail_cost_t;

  // One radix-2 backward step with branch cost u*x + c*z.
  function automatic metric_vec_t backward_step(metric_vec_t beta, llr_t sys, llr_t par);
    metric_vec_t result;
    for (int unsigned state = 0; state < NUM_STATES; state++) begin
      metric_t cand[2];
      for (int unsigned u = 0; u < 2; u++) begin
        tail_cost_t cost;
        cost = '0;
        if (u == 1) begin
          cost += tail_cost_t'(sys);
        end
        if (parity_bit(state_t'(state), 1'(u))) begin
          cost += tail_cost_t'(par);
        end
        cand[u] = beta[next_state(state_t'(state), 1'(u))] + metric_t'(cost);
      end
      result[state] = metric_le(cand[0], cand[1]) ? cand[0] : cand[1];
    end
    return result;
  endfunction

  logic [RUN_WIDTH-1:0] run_count_q;
  logic run;
  llr_t [LLRS_PER_CODE-1:0] code_tail;
  metric_vec_t [TAIL_STEPS-1:0] step_metric_d;
  metric_vec_t [TAIL_STEPS-1:0] step_metric_q;

  // RUN COUNTER
  // The stages run for the three cycles after the half start. The loader registers its tail
  // output from the job's side, which changes with the job's first half start, so the first stage
  // already reads the new side.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_count_q <= '0;
    end else if (ctrl_half_start) begin
      run_count_q <= RUN_WIDTH'(TAIL_STEPS);
    end else if (run) begin
      run_count_q <= run_count_q - 1'b1;
    end
  end

  assign run = (run_count_q != '0);

  // BACKWARD STEPS K+2, K+1, K
  assign code_tail = interleaved ? loader_siso_tail[TAIL_LLRS-1:LLRS_PER_CODE]
                                 : loader_siso_tail[LLRS_PER_CODE-1:0];

  assign step_metric_d[0] = backward_step(known_state_zero(), code_tail[4], code_tail[5]);
  assign step_metric_d[1] = backward_step(step_metric_q[0], code_tail[2], code_tail[3]);
  assign step_metric_d[2] = backward_step(step_metric_q[1], code_tail[0], code_tail[1]);

  always_ff @(posedge clk) begin
    if (run) begin
      step_metric_q <= step_metric_d;
    end
  end

  assign tail_metric = step_metric_q[TAIL_STEPS-1];

endmodule
