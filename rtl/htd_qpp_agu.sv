// Row and per-lane bank of every radix-4 step, in natural or QPP order.

module htd_qpp_agu
  import htd_pkg::*;
(
    input  logic       clk,
    input  logic       rst_n,
    // verilator lint_off UNUSEDSIGNAL
    // The configurations carry fields for other units.
    input  job_cfg_t   ctrl_job_cfg,
    input  logic       ctrl_job_start,
    input  half_cfg_t  ctrl_half_cfg,
    // verilator lint_on UNUSEDSIGNAL
    input  logic       ctrl_half_start,
    input  logic       ctrl_dp_flush,
    output logic       agu_ctrl_ready,
    output agu_issue_t agu_issue
);

  localparam int unsigned REM_WIDTH = $clog2(SEG_MAX + 1);  // r and M
  localparam int unsigned DIV_WIDTH = K_WIDTH + LANE_WIDTH;
  localparam int unsigned DIV_BIT_WIDTH = (LANE_WIDTH > 1) ? $clog2(LANE_WIDTH) : 1;

  typedef logic [REM_WIDTH-1:0] rem_t;

  // Position or distance modulo K written as q*M + r
  typedef struct packed {
    lane_t q;
    rem_t  r;
  } mixed_t;

  typedef enum logic [2:0] {
    SETUP_IDLE,
    SETUP_DIVIDE,
    SETUP_DOUBLE,
    SETUP_QUAD,
    SETUP_OCT,
    SETUP_ODD
  } setup_state_e;

  // Sum modulo K in mixed radix. Both r inputs are below M, so one subtraction
  // of M is enough, and q wraps modulo P through the mask.
  function automatic mixed_t mixed_add(mixed_t a, mixed_t b, rem_t seg_len, lane_t q_mask);
    logic [REM_WIDTH:0] r_sum;
    rem_t r_wrapped;
    logic carry;
    mixed_t result;
    r_sum = {1'b0, a.r} + {1'b0, b.r};
    r_wrapped = rem_t'(r_sum - {1'b0, seg_len});
    carry = (r_sum >= {1'b0, seg_len});
    result.r = carry ? r_wrapped : rem_t'(r_sum);
    result.q = (a.q + b.q + lane_t'(carry)) & q_mask;
    return result;
  endfunction

  // Product with a constant, modulo 2^LANE_WIDTH, from shifted copies
  function automatic lane_t lane_scale(lane_t value, int unsigned factor);
    lane_t result;
    result = '0;
    for (int unsigned bit_index = 0; bit_index < LANE_WIDTH; bit_index++) begin
      if (factor[bit_index]) begin
        result = result + lane_t'(value << bit_index);
      end
    end
    return result;
  endfunction

  // JOB REGISTERS
  setup_state_e setup_state_q;
  logic [DIV_BIT_WIDTH-1:0] div_bit_q;
  logic agu_ready_q;
  rem_t seg_len_q;
  lane_t q_mask_q;
  logic [NUM_SISO-1:0] lane_active_q;  // lanes below P
  step_t last_step_q;
  lane_t f1_low_q;  // f1 mod 2^LANE_WIDTH
  lane_t f2_low_q;

  // long division of f1 and f2 by M
  logic [K_WIDTH-1:0] f1_rem_q;
  logic [K_WIDTH-1:0] f2_rem_q;
  lane_t f1_quot_q;
  lane_t f2_quot_q;
  lane_t f2_seg_q;  // f2*M mod 2^LANE_WIDTH

  // mixed-radix constants
  mixed_t f1_mult_q;  // f1, then 2*f1
  mixed_t f2_mult_q;  // f2, 2*f2, 4*f2
  mixed_t odd_start_q;  // pi(1)
  mixed_t even_delta_start_q;  // d(0)
  mixed_t odd_delta_start_q;  // d(1)
  mixed_t delta_step_q;  // 8*f2

  // per-lane bank offsets c_p
  lane_t [NUM_SISO-1:0] lane_even_start_q;
  lane_t [NUM_SISO-1:0] lane_odd_start_q;
  lane_t [NUM_SISO-1:0] lane_inc_q;
  lane_t [NUM_SISO-1:0] lane_square_q;

  // ISSUE STATE
  logic issue_active_q;
  logic issue_interleaved_q;
  step_t issue_step_q;
  mixed_t even_pos_q;
  mixed_t even_delta_q;
  mixed_t odd_pos_q;
  mixed_t odd_delta_q;
  lane_t [NUM_SISO-1:0] lane_even_shift_q;
  lane_t [NUM_SISO-1:0] lane_odd_shift_q;

  logic [DIV_WIDTH-1:0] div_divisor;
  lane_t seg_len_low;
  logic f1_sub;
  logic f2_sub;
  logic issue_final;
  mixed_t f1_whole;
  mixed_t f2_whole;

  // SETUP SEQUENCE
  assign div_divisor = DIV_WIDTH'(seg_len_q) << div_bit_q;
  assign seg_len_low = lane_t'(seg_len_q);
  assign f1_sub = (DIV_WIDTH'(f1_rem_q) >= div_divisor);
  assign f2_sub = (DIV_WIDTH'(f2_rem_q) >= div_divisor);
  assign f1_whole = '{q: f1_quot_q, r: rem_t'(f1_rem_q)};
  assign f2_whole = '{q: f2_quot_q, r: rem_t'(f2_rem_q)};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      setup_state_q <= SETUP_IDLE;
      div_bit_q <= '0;
      agu_ready_q <= 1'b1;
      q_mask_q <= '0;
      lane_active_q <= '0;
      last_step_q <= '0;
    end else if (ctrl_job_start) begin
      setup_state_q <= SETUP_DIVIDE;
      div_bit_q <= DIV_BIT_WIDTH'(LANE_WIDTH - 1);
      agu_ready_q <= 1'b0;
      q_mask_q <= lane_t'((1 << ctrl_job_cfg.log2p) - 1);
      for (int unsigned lane = 0; lane < NUM_SISO; lane++) begin
        lane_active_q[lane] <= ((lane >> ctrl_job_cfg.log2p) == 0);
      end
      last_step_q <= ctrl_job_cfg.last_step;
    end else begin
      unique case (setup_state_q)
        SETUP_DIVIDE: begin
          if (div_bit_q == '0) begin
            setup_state_q <= SETUP_DOUBLE;
          end else begin
            div_bit_q <= div_bit_q - 1'b1;
          end
        end
        SETUP_DOUBLE: setup_state_q <= SETUP_QUAD;
        SETUP_QUAD:   setup_state_q <= SETUP_OCT;
        SETUP_OCT:    setup_state_q <= SETUP_ODD;
        SETUP_ODD: begin
          setup_state_q <= SETUP_IDLE;
          agu_ready_q <= 1'b1;
        end
        default: ;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (ctrl_job_start) begin
      seg_len_q <= rem_t'(ctrl_job_cfg.seg_len);
      f1_low_q  <= lane_t'(ctrl_job_cfg.desc.f1);
      f2_low_q  <= lane_t'(ctrl_job_cfg.desc.f2);
      f1_rem_q  <= ctrl_job_cfg.desc.f1;
      f2_rem_q  <= ctrl_job_cfg.desc.f2;
      f1_quot_q <= '0;
      f2_quot_q <= '0;
      f2_seg_q  <= '0;
    end else if (setup_state_q == SETUP_DIVIDE) begin
      if (f1_sub) begin
        f1_rem_q <= K_WIDTH'(DIV_WIDTH'(f1_rem_q) - div_divisor);
        f1_quot_q[div_bit_q] <= 1'b1;
      end
      if (f2_sub) begin
        f2_rem_q <= K_WIDTH'(DIV_WIDTH'(f2_rem_q) - div_divisor);
        f2_quot_q[div_bit_q] <= 1'b1;
      end
      if (seg_len_low[div_bit_q]) begin
        f2_seg_q <= f2_seg_q + lane_t'(f2_low_q << div_bit_q);
      end
    end
  end

  // MIXED-RADIX CONSTANTS
  always_ff @(posedge clk) begin
    unique case (setup_state_q)
      SETUP_DOUBLE: begin
        f1_mult_q   <= mixed_add(f1_whole, f1_whole, seg_len_q, q_mask_q);
        f2_mult_q   <= mixed_add(f2_whole, f2_whole, seg_len_q, q_mask_q);
        odd_start_q <= mixed_add(f1_whole, f2_whole, seg_len_q, q_mask_q);
      end
      SETUP_QUAD: begin
        f2_mult_q <= mixed_add(f2_mult_q, f2_mult_q, seg_len_q, q_mask_q);
      end
      SETUP_OCT: begin
        delta_step_q <= mixed_add(f2_mult_q, f2_mult_q, seg_len_q, q_mask_q);
        even_delta_start_q <= mixed_add(f1_mult_q, f2_mult_q, seg_len_q, q_mask_q);
      end
      SETUP_ODD: begin
        odd_delta_start_q <= mixed_add(f1_mult_q, delta_step_q, seg_len_q, q_mask_q);
      end
      default: ;
    endcase
  end

  // LANE OFFSETS
  // c_p(0) = p*f1 + p^2*(f2*M), c_p(1) = c_p(0) + 2p*f2, step 4p*f2, all
  // modulo 2^LANE_WIDTH. The final mask reduces them modulo P.
  for (genvar lane = 0; lane < NUM_SISO; lane++) begin : g_lane_setup
    always_ff @(posedge clk) begin
      unique case (setup_state_q)
        SETUP_DOUBLE: begin
          lane_even_start_q[lane] <= lane_scale(f1_low_q, lane);
          lane_square_q[lane] <= lane_scale(f2_seg_q, lane * lane);
          lane_odd_start_q[lane] <= lane_scale(f2_low_q, 2 * lane);
          lane_inc_q[lane] <= lane_scale(f2_low_q, 4 * lane);
        end
        SETUP_QUAD: begin
          lane_even_start_q[lane] <= lane_even_start_q[lane] + lane_square_q[lane];
        end
        SETUP_OCT: begin
          lane_odd_start_q[lane] <= lane_odd_start_q[lane] + lane_even_start_q[lane];
        end
        default: ;
      endcase
    end
  end

  // STEP SEQUENCE
  // ctrl_half_start in cycle n loads the step-0 state in n+1, and the issue of
  // step 0 is registered in n+2. Every later step follows one cycle apart.
  assign issue_final = (issue_step_q == last_step_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_active_q <= 1'b0;
      issue_interleaved_q <= 1'b0;
      issue_step_q <= '0;
    end else if (ctrl_half_start) begin
      issue_active_q <= 1'b1;
      issue_interleaved_q <= ctrl_half_cfg.interleaved;
      issue_step_q <= '0;
    end else if (ctrl_dp_flush || ctrl_job_start) begin
      issue_active_q <= 1'b0;
    end else if (issue_active_q) begin
      issue_active_q <= !issue_final;
      issue_step_q   <= issue_step_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (ctrl_half_start) begin
      even_pos_q <= '0;
      even_delta_q <= even_delta_start_q;
      odd_pos_q <= odd_start_q;
      odd_delta_q <= odd_delta_start_q;
      lane_even_shift_q <= lane_even_start_q;
      lane_odd_shift_q <= lane_odd_start_q;
    end else if (issue_active_q) begin
      even_pos_q <= mixed_add(even_pos_q, even_delta_q, seg_len_q, q_mask_q);
      even_delta_q <= mixed_add(even_delta_q, delta_step_q, seg_len_q, q_mask_q);
      odd_pos_q <= mixed_add(odd_pos_q, odd_delta_q, seg_len_q, q_mask_q);
      odd_delta_q <= mixed_add(odd_delta_q, delta_step_q, seg_len_q, q_mask_q);
      for (int unsigned lane = 0; lane < NUM_SISO; lane++) begin
        lane_even_shift_q[lane] <= lane_even_shift_q[lane] + lane_inc_q[lane];
        lane_odd_shift_q[lane]  <= lane_odd_shift_q[lane] + lane_inc_q[lane];
      end
    end
  end

  // ISSUE REGISTER
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      agu_issue <= '0;
    end else begin
      agu_issue.valid <= issue_active_q && !ctrl_dp_flush && !ctrl_job_start;
      if (issue_active_q) begin
        agu_issue.last <= issue_final;
        agu_issue.step <= issue_step_q;
        if (issue_interleaved_q) begin
          agu_issue.row_even <= row_t'(even_pos_q.r >> 1);
          agu_issue.row_odd  <= row_t'(odd_pos_q.r >> 1);
        end else begin
          agu_issue.row_even <= row_t'(issue_step_q);
          agu_issue.row_odd  <= row_t'(issue_step_q);
        end
        for (int unsigned lane = 0; lane < NUM_SISO; lane++) begin
          if (issue_interleaved_q && lane_active_q[lane]) begin
            agu_issue.bank_even[lane] <= (even_pos_q.q + lane_even_shift_q[lane]) & q_mask_q;
            agu_issue.bank_odd[lane]  <= (odd_pos_q.q + lane_odd_shift_q[lane]) & q_mask_q;
          end else begin
            agu_issue.bank_even[lane] <= lane_t'(lane);
            agu_issue.bank_odd[lane]  <= lane_t'(lane);
          end
        end
      end
    end
  end

  assign agu_ctrl_ready = agu_ready_q;

endmodule
