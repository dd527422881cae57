// Soft output, extrinsic scaling and hard decision of one radix-4 step.

module htd_siso_llr
  import htd_pkg::*;
  import htd_siso_pkg::*;
(
    input  logic           clk,
    input  logic           s1_en,
    input  logic           s2_en,
    input  logic           s3_en,
    input  logic           out_en,
    input  logic           scale_off,
    input  metric_vec_t    alpha,      // alpha[2t]
    input  metric_vec_t    beta,       // beta[2t+2]
    input  cost_set_t      cost_even,
    input  cost_set_t      cost_odd,
    // verilator lint_off UNUSEDSIGNAL
    // Parity is already folded into the branch costs.
    input  win_entry_t     entry,
    // verilator lint_on UNUSEDSIGNAL
    output siso_lane_out_t lane_out
);

  localparam int unsigned NUM_INPUTS = 2;
  localparam int unsigned LEVEL1_SIZE = NUM_STATES / 2;  // minima of state pairs
  localparam int unsigned LEVEL2_SIZE = NUM_STATES / 4;  // minima of four states

  typedef lambda_t [NUM_INPUTS-1:0][NUM_STATES-1:0] partial_t;
  typedef lambda_t [NUM_INPUTS-1:0] lambda_pair_t;

  typedef struct packed {
    apri_t apri_even;
    apri_t apri_odd;
    llr_t  sys_even;
    llr_t  sys_odd;
    logic  old_hard_even;
    logic  old_hard_odd;
  } carry_t;

  // Metric relative to the state-0 metric, exact while the spread stays below half the modulus.
  function automatic lambda_t relative(metric_t metric, metric_t reference);
    logic signed [METRIC_WIDTH-1:0] diff;
    diff = signed'(metric - reference);
    return lambda_t'(diff);
  endfunction

  function automatic lambda_t lambda_min(lambda_t a, lambda_t b);
    return (b < a) ? b : a;
  endfunction

  function automatic lambda_t min_of_states(lambda_t [NUM_STATES-1:0] value);
    lambda_t level1[LEVEL1_SIZE];
    lambda_t level2[LEVEL2_SIZE];
    for (int unsigned index = 0; index < LEVEL1_SIZE; index++) begin
      level1[index] = lambda_min(value[2*index], value[2*index+1]);
    end
    for (int unsigned index = 0; index < LEVEL2_SIZE; index++) begin
      level2[index] = lambda_min(level1[2*index], level1[2*index+1]);
    end
    return lambda_min(level2[0], level2[1]);
  endfunction

  // Le = Lambda - A and 3*Le + 2 are each formed as one multi-operand sum from the minima, so
  // the last stage holds a single carry-propagate add ahead of the saturation.
  function automatic ext_t extrinsic(lambda_t min_one, lambda_t min_zero, apri_t apri,
                                     logic no_scale);
    sum_t one;
    sum_t zero;
    sum_t prior;
    sum_t le;
    sum_t scaled;
    sum_t chosen;
    one = sum_t'(min_one);
    zero = sum_t'(min_zero);
    prior = sum_t'(apri);
    le = one - zero - prior;
    scaled = ((one <<< 1) + one - (zero <<< 1) - zero - (prior <<< 1) - prior + sum_t'(2)) >>> 2;
    chosen = no_scale ? le : scaled;
    if (chosen > sum_t'(EXT_MAX)) begin
      return ext_t'(EXT_MAX);
    end else if (chosen < -sum_t'(EXT_MAX)) begin
      return ext_t'(-EXT_MAX);
    end
    return ext_t'(chosen);
  endfunction

  partial_t alpha_part_d;
  partial_t beta_part_d;
  partial_t alpha_part_s1;
  partial_t beta_part_s1;
  partial_t even_sum_d;
  partial_t odd_sum_d;
  partial_t even_sum_s2;
  partial_t odd_sum_s2;
  lambda_pair_t even_min_d;
  lambda_pair_t odd_min_d;
  lambda_pair_t even_min_s3;
  lambda_pair_t odd_min_s3;
  carry_t carry_s1;
  carry_t carry_s2;
  carry_t carry_s3;
  siso_lane_out_t lane_out_d;

  // STAGE 1, BRANCH PARTIAL SUMS
  // alpha_part[u][s1] enters middle state s1 with input u on the even step,
  // beta_part[u][s1] leaves s1 with input u on the odd step.
  for (genvar middle = 0; middle < NUM_STATES; middle++) begin : g_middle
    for (genvar u = 0; u < NUM_INPUTS; u++) begin : g_input
      localparam state_t SOURCE = prev_state(state_t'(middle), 1'(u));
      localparam state_t DEST = next_state(state_t'(middle), 1'(u));
      localparam logic [1:0] EVEN_INDEX = {1'(u), parity_bit(SOURCE, 1'(u))};
      localparam logic [1:0] ODD_INDEX = {1'(u), parity_bit(state_t'(middle), 1'(u))};

      assign alpha_part_d[u][middle] = relative(
          alpha[SOURCE], alpha[0]
      ) + lambda_t'(cost_even[EVEN_INDEX]);
      assign beta_part_d[u][middle] = relative(
          beta[DEST], beta[0]
      ) + lambda_t'(cost_odd[ODD_INDEX]);
    end
  end

  always_ff @(posedge clk) begin
    if (s1_en) begin
      alpha_part_s1 <= alpha_part_d;
      beta_part_s1 <= beta_part_d;
      carry_s1 <= '{
          apri_even: entry.apri_even,
          apri_odd: entry.apri_odd,
          sys_even: entry.sys_even,
          sys_odd: entry.sys_odd,
          old_hard_even: entry.old_hard_even,
          old_hard_odd: entry.old_hard_odd
      };
    end
  end

  // STAGE 2, PATH SUMS THROUGH EACH MIDDLE STATE
  always_comb begin
    for (int unsigned middle = 0; middle < NUM_STATES; middle++) begin
      lambda_t alpha_mid;
      lambda_t beta_mid;
      alpha_mid = lambda_min(alpha_part_s1[0][middle], alpha_part_s1[1][middle]);
      beta_mid  = lambda_min(beta_part_s1[0][middle], beta_part_s1[1][middle]);
      for (int unsigned u = 0; u < NUM_INPUTS; u++) begin
        even_sum_d[u][middle] = alpha_part_s1[u][middle] + beta_mid;
        odd_sum_d[u][middle]  = alpha_mid + beta_part_s1[u][middle];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (s2_en) begin
      even_sum_s2 <= even_sum_d;
      odd_sum_s2 <= odd_sum_d;
      carry_s2 <= carry_s1;
    end
  end

  // STAGE 3, MINIMA PER INPUT VALUE
  always_comb begin
    for (int unsigned u = 0; u < NUM_INPUTS; u++) begin
      even_min_d[u] = min_of_states(even_sum_s2[u]);
      odd_min_d[u]  = min_of_states(odd_sum_s2[u]);
    end
  end

  always_ff @(posedge clk) begin
    if (s3_en) begin
      even_min_s3 <= even_min_d;
      odd_min_s3 <= odd_min_d;
      carry_s3 <= carry_s2;
    end
  end

  // STAGE 4, SOFT OUTPUT AND EXTRINSIC
  always_comb begin
    lane_out_d.even.sys = carry_s3.sys_even;
    lane_out_d.even.ext = extrinsic(even_min_s3[1], even_min_s3[0], carry_s3.apri_even, scale_off);
    lane_out_d.even.hard = (even_min_s3[1] < even_min_s3[0]);
    lane_out_d.odd.sys = carry_s3.sys_odd;
    lane_out_d.odd.ext = extrinsic(odd_min_s3[1], odd_min_s3[0], carry_s3.apri_odd, scale_off);
    lane_out_d.odd.hard = (odd_min_s3[1] < odd_min_s3[0]);
    lane_out_d.old_hard_even = carry_s3.old_hard_even;
    lane_out_d.old_hard_odd = carry_s3.old_hard_odd;
  end

  always_ff @(posedge clk) begin
    if (out_en) begin
      lane_out <= lane_out_d;
    end
  end

endmodule
