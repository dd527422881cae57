// Trellis tables, branch cost types and window buffer entry of the SISO lanes.

package htd_siso_pkg;

  import htd_pkg::*;

  // WIDTHS
  localparam int unsigned APRI_WIDTH = LLR_WIDTH + 1;  // A = sat(sys + La)
  localparam int unsigned COST_WIDTH = LLR_WIDTH + 2;  // radix-2 branch cost
  localparam int unsigned GAMMA_WIDTH = LLR_WIDTH + 3;  // radix-4 branch cost
  localparam int unsigned SUM_WIDTH = LAMBDA_WIDTH + 3;  // Lambda, Le and 3*Le + 2
  localparam int unsigned STATE_WIDTH = 3;
  localparam int unsigned NUM_COSTS = 4;  // index {u, c}
  localparam int unsigned NUM_GAMMAS = 16;  // index {u0, c0, u1, c1}
  localparam int unsigned NUM_CANDS = 4;  // index {u0, u1}
  localparam int unsigned NUM_WIN_BANKS = 3;
  localparam int unsigned WIN_BANK_WIDTH = 2;
  localparam int unsigned WIN_ADDR_WIDTH = WIN_BANK_WIDTH + WIN_STEP_WIDTH;  // bank and window step
  localparam int unsigned ACQ_IDX_WIDTH = $clog2(ACQ_STEPS);
  localparam int unsigned NII_CODE_ROWS = WIN_MAX + 3;  // BA(1 .. WIN_MAX-1), BA(0) and B0 twice
  localparam int unsigned NII_ROW_WIDTH = $clog2(NII_CODE_ROWS);
  localparam int signed SPREAD_MAX = 5 * DELTA;
  localparam int signed NII_METRIC_MAX = 3 * DELTA;  // stored boundary metric limit

  typedef logic signed [APRI_WIDTH-1:0] apri_t;
  typedef logic signed [COST_WIDTH-1:0] cost_t;
  typedef logic signed [GAMMA_WIDTH-1:0] gamma_t;
  typedef logic signed [SUM_WIDTH-1:0] sum_t;
  typedef logic [STATE_WIDTH-1:0] state_t;
  typedef logic [WIN_STEP_WIDTH-1:0] win_step_t;
  typedef logic [WIN_BANK_WIDTH-1:0] win_bank_t;
  typedef logic [WIN_ADDR_WIDTH-1:0] win_addr_t;
  typedef logic [ACQ_IDX_WIDTH-1:0] acq_idx_t;
  typedef logic [NII_ROW_WIDTH-1:0] nii_row_t;
  typedef metric_t [NUM_STATES-1:0] metric_vec_t;
  typedef cost_t [NUM_COSTS-1:0] cost_set_t;
  typedef gamma_t [NUM_GAMMAS-1:0] gamma_set_t;

  // WINDOW BUFFER ENTRY OF ONE STEP
  typedef struct packed {
    apri_t apri_even;
    apri_t apri_odd;
    llr_t  par_even;
    llr_t  par_odd;
    llr_t  sys_even;
    llr_t  sys_odd;
    logic  old_hard_even;
    logic  old_hard_odd;
  } win_entry_t;

  localparam int unsigned WIN_ENTRY_WIDTH = $bits(win_entry_t);

  // ACQUISITION ENTRY OF ONE STEP
  typedef struct packed {
    apri_t apri_even;
    apri_t apri_odd;
    llr_t  par_even;
    llr_t  par_odd;
  } acq_entry_t;

  typedef acq_entry_t [ACQ_STEPS-1:0] acq_buf_t;

  // LANE CONTROLS FROM THE SEQUENCER
  typedef struct packed {
    logic      in_valid;
    win_addr_t in_addr;
    logic      next_wr_en;
    logic      head_wr_en;
    logic      fwd_en_s1;
    logic      fwd_en_s2;
    logic      alpha_load;
    logic      fwd_en_s3;
    win_addr_t fwd_addr_s3;
    logic      acq_gamma_en;
    acq_idx_t  acq_idx;
    logic      acq_from_head;
    logic      acq_load;
    logic      acq_acs_en;
    logic      win_rd_en;
    win_addr_t win_rd_addr;
    logic      bwd_en_s1;
    logic      bwd_en_s2;
    logic      stack_rd_en;
    win_addr_t stack_rd_addr;
    logic      beta_load;
    logic      bwd_en_s3;
    logic      bwd_capture_s3;
    logic      bwd_en_s4;
    logic      bwd_en_s5;
    logic      bwd_en_s6;
  } lane_ctrl_t;
  localparam int unsigned METRIC_VEC_WIDTH = $bits(metric_vec_t);

  // TRELLIS
  // A state is {d1, d2, d3} with d1 the most recent register value.
  function automatic state_t next_state(state_t state, logic u);
    logic feedback;
    feedback = u ^ state[1] ^ state[0];
    return {feedback, state[2], state[1]};
  endfunction

  function automatic logic parity_bit(state_t state, logic u);
    logic feedback;
    feedback = u ^ state[1] ^ state[0];
    return feedback ^ state[2] ^ state[0];
  endfunction

  function automatic state_t prev_state(state_t state, logic u);
    return {state[1], state[0], u ^ state[0] ^ state[2]};
  endfunction

  // Radix-4 branch cost index of the path (u0, u1) leaving state.
  function automatic logic [3:0] gamma_index(state_t state, logic u0, logic u1);
    state_t middle;
    middle = next_state(state, u0);
    return {u0, parity_bit(state, u0), u1, parity_bit(middle, u1)};
  endfunction

  // Radix-2 costs {A + par, A, par, 0} of one trellis step.
  function automatic cost_set_t cost_set(apri_t apri, llr_t par);
    cost_set_t costs;
    costs[0] = '0;
    costs[1] = cost_t'(par);
    costs[2] = cost_t'(apri);
    costs[3] = cost_t'(apri) + cost_t'(par);
    return costs;
  endfunction

  // Radix-4 costs as the sum of the even and the odd step costs.
  function automatic gamma_set_t gamma_set(cost_set_t even, cost_set_t odd);
    gamma_set_t gammas;
    for (int unsigned index = 0; index < NUM_GAMMAS; index++) begin
      gammas[index] = gamma_t'(even[index>>2]) + gamma_t'(odd[index&3]);
    end
    return gammas;
  endfunction

  // Modular metric compare, true when a is not above b.
  function automatic logic metric_le(metric_t a, metric_t b);
    metric_t diff;
    diff = b - a;
    return !diff[METRIC_WIDTH-1];
  endfunction

  // Smallest metric of a vector by modular compare. The lowest state wins a tie, so exactly one
  // state is selected while the spread is below 2^(METRIC_WIDTH-1).
  function automatic metric_t min_metric(metric_vec_t metrics);
    logic [NUM_STATES-1:0] is_min;
    metric_t minimum;
    is_min = '1;
    for (int unsigned state = 0; state < NUM_STATES; state++) begin
      for (int unsigned other = 0; other < NUM_STATES; other++) begin
        if (other < state) begin
          is_min[state] &= !metric_le(metrics[other], metrics[state]);
        end else if (other > state) begin
          is_min[state] &= metric_le(metrics[state], metrics[other]);
        end
      end
    end

    minimum = '0;
    for (int unsigned state = 0; state < NUM_STATES; state++) begin
      minimum |= metrics[state] & {METRIC_WIDTH{is_min[state]}};
    end
    return minimum;
  endfunction

  // Start metrics of a known state 0, as at the block start and past the tail.
  function automatic metric_vec_t known_state_zero();
    metric_vec_t metrics;
    for (int unsigned state = 0; state < NUM_STATES; state++) begin
      metrics[state] = (state == 0) ? '0 : metric_t'(IMPOSSIBLE);
    end
    return metrics;
  endfunction

  // Distance of a metric above the vector minimum, held at NII_METRIC_MAX.
  function automatic metric_t nii_limit(metric_t metric, metric_t minimum);
    metric_t distance;
    distance = metric - minimum;
    return (distance > metric_t'(NII_METRIC_MAX)) ? metric_t'(NII_METRIC_MAX) : distance;
  endfunction

  // WINDOW STEPS
  function automatic logic win_top(win_step_t offset);
    return &offset;
  endfunction

  function automatic logic win_bottom(win_step_t offset);
    return (offset == '0);
  endfunction

  function automatic win_t win_index(step_t step);
    return win_t'(step >> WIN_STEP_WIDTH);
  endfunction

  // BOUNDARY STORE ROWS OF ONE CODE
  // BA(v) of window v >= 1 sits in row v. BA(0) of bank 0 takes row 0, which no BA(v) uses, and
  // that of bank 1 row WIN_MAX. B0 follows in rows WIN_MAX+1 and WIN_MAX+2.
  function automatic nii_row_t nii_ba_row(win_t win, logic bank);
    if (win == '0) begin
      return bank ? nii_row_t'(WIN_MAX) : '0;
    end
    return nii_row_t'(win);
  endfunction

  function automatic nii_row_t nii_b0_row(logic bank);
    return nii_row_t'(WIN_MAX + 1) + nii_row_t'(bank);
  endfunction

  function automatic logic spread_within(metric_t a, metric_t b);
    logic signed [METRIC_WIDTH-1:0] diff;
    logic signed [METRIC_WIDTH-1:0] limit;
    diff  = signed'(a - b);
    limit = METRIC_WIDTH'(SPREAD_MAX);
    return (diff <= limit) && (diff >= -limit);
  endfunction

endpackage
