// Formal harness of the address generator and the permutation network at K=64 and P=4.

module htd_perm_net_formal
  import htd_pkg::*;
(
    input logic       clk,
    input logic [5:0] f1_choice,         // forced odd
    input logic [5:0] f2_choice,         // forced even
    input logic       half_request,
    input logic       half_interleaved,
    input logic       flush_request
);

  localparam int unsigned CODE_K = 64;
  localparam int unsigned CODE_LOG2P = 2;
  localparam int unsigned CODE_SEG = 16;
  localparam int unsigned CODE_STEPS = 8;
  localparam int unsigned LOOP_DELAY = 2 * READ_LATENCY + 1;  // issue to write-back
  localparam int unsigned SETUP_CYCLES = LANE_WIDTH + 4;  // agu_ctrl_ready low after the job start

  typedef logic [5:0] position_t;

  typedef enum logic [1:0] {
    PHASE_RESET,
    PHASE_LATCH,
    PHASE_START,
    PHASE_RUN
  } phase_e;

  function automatic position_t qpp(position_t index, position_t f1, position_t f2);
    logic [17:0] product;
    product = 18'(f1) * 18'(index) + 18'(f2) * 18'(index) * 18'(index);
    return position_t'(product);
  endfunction

  function automatic position_t lane_position(int unsigned lane, logic [2:0] step, logic parity,
                                              logic interleaved, position_t f1, position_t f2);
    position_t index;
    index = position_t'(lane * CODE_SEG) + {2'b00, step, parity};
    return interleaved ? qpp(index, f1, f2) : index;
  endfunction

  function automatic ext_entry_t tag(position_t position);
    return ext_entry_t'(position);
  endfunction

  // JOB SEQUENCE
  phase_e phase_q = PHASE_RESET;
  logic rst_n;
  position_t f1_q;
  position_t f2_q;

  assign rst_n = (phase_q != PHASE_RESET);

  always_ff @(posedge clk) begin
    unique case (phase_q)
      PHASE_RESET: phase_q <= PHASE_LATCH;
      PHASE_LATCH: begin
        phase_q <= PHASE_START;
        f1_q <= {f1_choice[5:1], 1'b1};
        f2_q <= {f2_choice[5:1], 1'b0};
      end
      PHASE_START: phase_q <= PHASE_RUN;
      default: ;
    endcase
  end

  job_cfg_t job_cfg;
  half_cfg_t half_cfg;
  logic job_start;
  logic half_start;
  logic flush;
  logic agu_ready;
  agu_issue_t agu_issue;
  ext_row_t rows_even;
  ext_row_t rows_odd;
  lane_read_t lanes_read;
  siso_out_t siso_out;
  ext_write_t write_back;

  always_comb begin
    job_cfg = '0;
    job_cfg.desc.k = blk_len_t'(CODE_K);
    job_cfg.desc.f1 = blk_len_t'(f1_q);
    job_cfg.desc.f2 = blk_len_t'(f2_q);
    job_cfg.log2p = log2p_t'(CODE_LOG2P);
    job_cfg.seg_len = blk_len_t'(CODE_SEG);
    job_cfg.last_step = step_t'(CODE_STEPS - 1);
    half_cfg = '0;
    half_cfg.interleaved = half_interleaved;
  end

  // HALF SEQUENCE
  // A half starts only when the loop is empty, as the controller guarantees.
  logic half_busy_q;
  logic half_interleaved_q;
  logic [2:0] step_q;
  logic [LOOP_DELAY:0] loop_valid;
  logic [LOOP_DELAY:1] loop_valid_q;
  logic [LOOP_DELAY:1][2:0] loop_step_q;
  logic [LOOP_DELAY:1] loop_interleaved_q;

  assign job_start = (phase_q == PHASE_START);
  assign flush = flush_request && (phase_q == PHASE_RUN);
  assign half_start = half_request && (phase_q == PHASE_RUN) && agu_ready && !half_busy_q
                      && (loop_valid_q == '0);
  assign loop_valid = {loop_valid_q, agu_issue.valid};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      half_busy_q <= 1'b0;
      half_interleaved_q <= 1'b0;
      step_q <= '0;
      loop_valid_q <= '0;
    end else begin
      if (half_start) begin
        half_busy_q <= 1'b1;
        half_interleaved_q <= half_interleaved;
        step_q <= '0;
      end else if (flush) begin
        half_busy_q <= 1'b0;
      end else if (agu_issue.valid) begin
        half_busy_q <= !agu_issue.last;
        step_q <= step_q + 1'b1;
      end
      loop_valid_q <= flush ? '0 : loop_valid[LOOP_DELAY-1:0];
    end
    loop_step_q <= {loop_step_q[LOOP_DELAY-1:1], step_q};
    loop_interleaved_q <= {loop_interleaved_q[LOOP_DELAY-1:1], half_interleaved_q};
  end

  // TIMING REFERENCE
  // Ready, issue and write-back times follow from the control inputs alone, which makes the
  // cover traces below valid for every (f1, f2).
  logic [2:0] setup_left_q;
  logic [3:0] issue_left_q;  // start delay and steps still to issue
  logic issue_expected;
  logic flushed_q;
  logic flushed_mid_q;  // an interleaved half was flushed with half of its steps issued

  assign issue_expected = (issue_left_q != '0) && (issue_left_q <= 4'(CODE_STEPS));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      setup_left_q <= '0;
      issue_left_q <= '0;
      flushed_q <= 1'b0;
      flushed_mid_q <= 1'b0;
    end else begin
      if (job_start) begin
        setup_left_q <= 3'(SETUP_CYCLES);
      end else if (setup_left_q != '0) begin
        setup_left_q <= setup_left_q - 1'b1;
      end
      if (half_start) begin
        issue_left_q <= 4'(CODE_STEPS + 1);
      end else if (flush) begin
        issue_left_q <= '0;
      end else if (issue_left_q != '0) begin
        issue_left_q <= issue_left_q - 1'b1;
      end
      if (flush) begin
        flushed_q <= 1'b1;
      end
      if (flush && half_busy_q && half_interleaved_q && (step_q == 3'(CODE_STEPS / 2))) begin
        flushed_mid_q <= 1'b1;
      end
    end
  end

  // UNITS
  htd_qpp_agu u_qpp_agu (
      .clk            (clk),
      .rst_n          (rst_n),
      .ctrl_job_cfg   (job_cfg),
      .ctrl_job_start (job_start),
      .ctrl_half_cfg  (half_cfg),
      .ctrl_half_start(half_start),
      .ctrl_dp_flush  (flush),
      .agu_ctrl_ready (agu_ready),
      .agu_issue      (agu_issue)
  );

  htd_perm_net u_perm_net (
      .clk             (clk),
      .rst_n           (rst_n),
      .ctrl_dp_flush   (flush),
      .agu_issue       (agu_issue),
      .ext_perm_rd_even(rows_even),
      .ext_perm_rd_odd (rows_odd),
      .perm_siso_rd    (lanes_read),
      .siso_out        (siso_out),
      .perm_ext_wr     (write_back)
  );

  // MEMORY AND SISO MODELS
  // Every position holds its own index, and the SISOs return what they read.
  row_t row_even_q;
  row_t row_odd_q;

  always_ff @(posedge clk) begin
    if (agu_issue.valid) begin
      row_even_q <= agu_issue.row_even;
      row_odd_q  <= agu_issue.row_odd;
    end
  end

  always_comb begin
    for (int unsigned bank = 0; bank < NUM_SISO; bank++) begin
      rows_even[bank] = tag(position_t'(bank * CODE_SEG) + position_t'({row_even_q, 1'b0}));
      rows_odd[bank]  = tag(position_t'(bank * CODE_SEG) + position_t'({row_odd_q, 1'b1}));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      siso_out <= '0;
    end else begin
      siso_out.valid <= lanes_read.valid && !flush;
      siso_out.last  <= lanes_read.last;
      siso_out.step  <= lanes_read.step;
      for (int unsigned lane = 0; lane < NUM_SISO; lane++) begin
        siso_out.lane[lane].even <= lanes_read.lane[lane].even;
        siso_out.lane[lane].odd  <= lanes_read.lane[lane].odd;
      end
    end
  end

  // TIMING PROPERTIES
  always_ff @(posedge clk) begin
    if (rst_n) begin
      assert (agu_ready == (setup_left_q == '0));
      assert (agu_issue.valid == issue_expected);
    end
  end

  // ISSUE PROPERTIES
  always_ff @(posedge clk) begin
    if (rst_n && agu_issue.valid) begin
      assert (half_busy_q);
      assert (agu_issue.step == step_t'(step_q));
      assert (agu_issue.last == (step_q == 3'(CODE_STEPS - 1)));
      assert (agu_issue.row_even < row_t'(CODE_STEPS));
      assert (agu_issue.row_odd < row_t'(CODE_STEPS));
      for (int unsigned lane = 0; lane < NUM_SISO; lane++) begin
        for (int unsigned other = lane + 1; other < NUM_SISO; other++) begin
          assert (agu_issue.bank_even[lane] != agu_issue.bank_even[other]);
          assert (agu_issue.bank_odd[lane] != agu_issue.bank_odd[other]);
        end
        assert ({agu_issue.bank_even[lane], agu_issue.row_even[2:0], 1'b0} == lane_position(
            lane, step_q, 1'b0, half_interleaved_q, f1_q, f2_q
        ));
        assert ({agu_issue.bank_odd[lane], agu_issue.row_odd[2:0], 1'b1} == lane_position(
            lane, step_q, 1'b1, half_interleaved_q, f1_q, f2_q
        ));
      end
    end
  end

  // READ PROPERTIES
  always_ff @(posedge clk) begin
    if (rst_n) begin
      assert (lanes_read.valid == loop_valid_q[READ_LATENCY]);
      if (lanes_read.valid) begin
        assert (lanes_read.step == step_t'(loop_step_q[READ_LATENCY]));
        for (int unsigned lane = 0; lane < NUM_SISO; lane++) begin
          assert (lanes_read.lane[lane].even == tag(
              lane_position(
                  lane,
                  loop_step_q[READ_LATENCY],
                  1'b0,
                  loop_interleaved_q[READ_LATENCY],
                  f1_q,
                  f2_q)
          ));
          assert (lanes_read.lane[lane].odd == tag(
              lane_position(
                  lane,
                  loop_step_q[READ_LATENCY],
                  1'b1,
                  loop_interleaved_q[READ_LATENCY],
                  f1_q,
                  f2_q)
          ));
        end
      end
    end
  end

  // WRITE-BACK PROPERTIES
  // Each bank must get back the entry it gave, at the step's own rows.
  always_ff @(posedge clk) begin
    if (rst_n) begin
      assert (write_back.valid == loop_valid_q[LOOP_DELAY]);
      if (write_back.valid) begin
        assert (write_back.last == (loop_step_q[LOOP_DELAY] == 3'(CODE_STEPS - 1)));
        assert (write_back.row_even < row_t'(CODE_STEPS));
        assert (write_back.row_odd < row_t'(CODE_STEPS));
        assert ({write_back.row_even[2:0], 1'b0} == (lane_position(
            0, loop_step_q[LOOP_DELAY], 1'b0, loop_interleaved_q[LOOP_DELAY], f1_q, f2_q
        ) & position_t'(CODE_SEG - 1)));
        assert ({write_back.row_odd[2:0], 1'b1} == (lane_position(
            0, loop_step_q[LOOP_DELAY], 1'b1, loop_interleaved_q[LOOP_DELAY], f1_q, f2_q
        ) & position_t'(CODE_SEG - 1)));
        for (int unsigned bank = 0; bank < NUM_SISO; bank++) begin
          assert (write_back.data_even[bank] == tag(
              position_t'(bank * CODE_SEG) + position_t'({write_back.row_even, 1'b0})
          ));
          assert (write_back.data_odd[bank] == tag(
              position_t'(bank * CODE_SEG) + position_t'({write_back.row_odd, 1'b1})
          ));
        end
      end
    end
  end

  // REACHABILITY
  // Last write-back of a complete interleaved half, first straight after the job setup, then
  // after a flush in the middle of an interleaved half.
  always_ff @(posedge clk) begin
    if (rst_n) begin
      cover (write_back.valid && write_back.last && loop_interleaved_q[LOOP_DELAY] && !flushed_q);
      cover (write_back.valid && write_back.last && loop_interleaved_q[LOOP_DELAY] && flushed_mid_q);
    end
  end

endmodule
