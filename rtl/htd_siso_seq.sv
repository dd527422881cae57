// Window, acquisition and backward reader sequencing common to all SISO lanes.

module htd_siso_seq
  import htd_pkg::*;
  import htd_siso_pkg::*;
(
    input logic  clk,
    input logic  rst_n,
    input logic  first_of_code,
    input logic  nii_sel,
    input logic  ctrl_dp_flush,
    input logic  rd_valid,
    input logic  rd_last,
    input step_t rd_step,

    // LANE CONTROLS
    output lane_ctrl_t lane_ctrl,
    output logic       fwd_final_s4,
    output logic       bwd_last_win_s2,

    // ACQUISITION START, WITH THE LOAD
    output logic     nii_rd_en,
    output nii_row_t nii_rd_row,
    output logic     acq_start_zero,
    output logic     acq_start_own,      // BA(v) of the own lane
    output logic     acq_start_lane_end, // tail metrics or B0 of the lane above

    // BOUNDARY STORE CAPTURE
    output logic     nii_ba_capture,
    output logic     nii_b0_capture,
    output nii_row_t nii_capture_row,

    // OUTPUT STEP
    output logic  out_valid,
    output logic  out_last_win,
    output step_t out_step,
    output logic  busy,

    // STATE FOR THE CHECKER AND COVER POINTS
    output step_t                     fwd_step,
    output logic                      rd_req,
    output step_t                     rd_req_top,
    output logic                      rd_active,
    output logic                      rd_first,
    output step_t                     rd_window_step,
    output logic                      pend_valid,
    output logic                      acq_dispatch,
    output logic                      acq_hold,
    output logic                      acq_queue_overflow,
    output logic                      acq_busy,
    output logic                      acq_queued,
    output step_t                     acq_top,
    output logic                      acq_acs_last,
    output logic                      acq_acs_head,
    output logic  [NUM_WIN_BANKS-1:0] win_bank_held
);

  localparam int unsigned ACQ_QUEUE_DEPTH = 2;
  localparam int unsigned LIST_SIZE = ACQ_QUEUE_DEPTH + 2;
  localparam int unsigned COUNT_WIDTH = $clog2(LIST_SIZE + 1);

  typedef logic [COUNT_WIDTH-1:0] count_t;

  typedef enum logic [1:0] {
    START_STORED   = 2'd0,  // BA(v) of the window after
    START_LANE_END = 2'd1,  // end of the lane after a short next window
    START_HEAD     = 2'd2   // BA(0) of the lane above, last window
  } acq_start_e;

  typedef struct packed {
    step_t     top;
    win_bank_t bank;
    logic      last;
  } win_desc_t;

  typedef struct packed {
    acq_start_e start;
    win_t       store_win;
    acq_idx_t   last_idx;   // steps minus one
    win_desc_t  win;
  } acq_req_t;

  function automatic win_addr_t win_addr(win_bank_t bank, win_step_t offset);
    return {bank, offset};
  endfunction

  function automatic win_bank_t bank_after(win_bank_t bank);
    return (bank == win_bank_t'(NUM_WIN_BANKS - 1)) ? '0 : bank + 1'b1;
  endfunction

  function automatic win_bank_t bank_before(win_bank_t bank);
    return (bank == '0) ? win_bank_t'(NUM_WIN_BANKS - 1) : bank - 1'b1;
  endfunction

  function automatic logic [NUM_WIN_BANKS-1:0] bank_bit(logic valid, win_bank_t bank);
    return valid ? (NUM_WIN_BANKS)'(1 << bank) : '0;
  endfunction

  // Step input
  logic in_valid;
  win_step_t in_offset;
  win_t in_win;
  win_bank_t in_bank;
  win_bank_t in_bank_q;

  // Forward pipeline
  logic fwd_valid_s1;
  step_t fwd_step_s1;
  win_bank_t fwd_bank_s1;
  logic fwd_last_s1;
  logic fwd_valid_s2;
  step_t fwd_step_s2;
  win_bank_t fwd_bank_s2;
  logic fwd_last_s2;
  logic fwd_valid_s3;
  step_t fwd_step_s3;
  win_bank_t fwd_bank_s3;
  logic fwd_last_s3;

  // Acquisition queue and recursion
  logic t1_valid;
  logic t2_valid;
  acq_req_t t1_req;
  acq_req_t t2_req;
  acq_req_t [LIST_SIZE-1:0] acq_list;
  count_t acq_list_count;
  acq_req_t [ACQ_QUEUE_DEPTH-1:0] acq_queue_d;
  acq_req_t [ACQ_QUEUE_DEPTH-1:0] acq_queue_q;
  count_t acq_count_d;
  count_t acq_count_q;
  acq_req_t acq_req;
  logic acq_hold_q;
  logic acq_run_q;
  acq_idx_t acq_idx_q;
  logic acq_head_q;
  win_desc_t acq_win_q;
  logic acq_load_q;
  logic acq_start_zero_q;
  logic acq_start_own_q;
  logic acq_start_lane_end_q;
  logic acq_acs_q;
  logic acq_acs_last_q;
  logic acq_acs_head_q;

  // Window reader
  win_desc_t rd_req_win;
  logic rd_active_q;
  step_t rd_step_q;
  win_bank_t rd_bank_q;
  logic rd_first_q;
  logic rd_last_win_q;
  logic pend_valid_q;
  win_desc_t pend_win_q;
  logic rd_done;
  logic rd_free;
  logic start_pend;
  logic start_event;

  // Backward pipeline
  logic bwd_valid_s1;
  step_t bwd_step_s1;
  win_bank_t bwd_bank_s1;
  logic bwd_first_s1;
  logic bwd_last_win_s1;
  logic bwd_valid_s2;
  step_t bwd_step_s2;
  win_bank_t bwd_bank_s2;
  logic bwd_first_s2;
  logic bwd_last_win_s2_q;
  logic bwd_valid_s3;
  step_t bwd_step_s3;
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

  // STEP INPUT
  // Window banks rotate over three, from bank 0 at the half's first window.
  assign in_valid  = rd_valid && !ctrl_dp_flush;
  assign in_offset = win_step_t'(rd_step);
  assign in_win    = win_index(rd_step);
  assign in_bank   = (in_win == '0) ? '0 : in_bank_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_bank_q <= '0;
    end else if (in_valid) begin
      in_bank_q <= win_top(in_offset) ? bank_after(in_bank) : in_bank;
    end
  end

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
      fwd_bank_s1 <= '0;
      fwd_last_s1 <= 1'b0;
      fwd_step_s2 <= '0;
      fwd_bank_s2 <= '0;
      fwd_last_s2 <= 1'b0;
      fwd_step_s3 <= '0;
      fwd_bank_s3 <= '0;
      fwd_last_s3 <= 1'b0;
    end else begin
      if (in_valid) begin
        fwd_step_s1 <= rd_step;
        fwd_bank_s1 <= in_bank;
        fwd_last_s1 <= rd_last;
      end
      if (fwd_valid_s1) begin
        fwd_step_s2 <= fwd_step_s1;
        fwd_bank_s2 <= fwd_bank_s1;
        fwd_last_s2 <= fwd_last_s1;
      end
      if (fwd_valid_s2) begin
        fwd_step_s3 <= fwd_step_s2;
        fwd_bank_s3 <= fwd_bank_s2;
        fwd_last_s3 <= fwd_last_s2;
      end
    end
  end

  // ACQUISITION TRIGGERS
  // T1 queues the acquisition of the window before over the first steps of the arriving one, at
  // its step ACQ_STEPS-1 or at a shorter last step. T2 queues that of the last window over the
  // head of the lane above.
  assign t1_valid = in_valid && (in_win != '0) &&
      ((in_offset == win_step_t'(ACQ_STEPS - 1)) ||
       (rd_last && (in_offset < win_step_t'(ACQ_STEPS - 1))));
  assign t2_valid = in_valid && rd_last;

  always_comb begin
    t1_req = '{
        start: rd_last ? START_LANE_END : START_STORED,
        store_win: in_win,
        last_idx: acq_idx_t'(in_offset),
        win: '{
            top: step_t'(rd_step & ~step_t'(WIN_STEPS - 1)) - 1'b1,
            bank: bank_before(in_bank),
            last: 1'b0
        }
    };
    t2_req = '{
        start: START_HEAD,
        store_win: '0,
        last_idx: acq_idx_t'(ACQ_STEPS - 1),
        win: '{top: rd_step, bank: in_bank, last: 1'b1}
    };
  end

  // ACQUISITION QUEUE
  // Requests run in order, T1 before T2 of the same cycle, and the oldest one starts at once
  // when the recursion is free.
  always_comb begin
    acq_list = '0;
    acq_list_count = '0;
    for (int unsigned entry = 0; entry < ACQ_QUEUE_DEPTH; entry++) begin
      if (count_t'(entry) < acq_count_q) begin
        acq_list[acq_list_count] = acq_queue_q[entry];
        acq_list_count += 1'b1;
      end
    end
    if (t1_valid) begin
      acq_list[acq_list_count] = t1_req;
      acq_list_count += 1'b1;
    end
    if (t2_valid) begin
      acq_list[acq_list_count] = t2_req;
      acq_list_count += 1'b1;
    end

    acq_dispatch = (acq_list_count != '0) && !acq_hold_q && !ctrl_dp_flush;
    acq_req = acq_list[0];
    acq_count_d = acq_list_count - count_t'(acq_dispatch);
    for (int unsigned entry = 0; entry < ACQ_QUEUE_DEPTH; entry++) begin
      acq_queue_d[entry] = acq_dispatch ? acq_list[entry+1] : acq_list[entry];
    end
  end

  assign acq_queue_overflow = (acq_count_d > count_t'(ACQ_QUEUE_DEPTH));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acq_count_q <= '0;
    end else if (ctrl_dp_flush) begin
      acq_count_q <= '0;
    end else begin
      acq_count_q <= acq_count_d;
    end
  end

  // The queue loads only when a request arrives or starts. Entries past the count are never read.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acq_queue_q <= '0;
    end else if (acq_dispatch || t1_valid || t2_valid) begin
      acq_queue_q <= acq_queue_d;
    end
  end

  // ACQUISITION RECURSION
  // A new acquisition waits until the window of the one before has started its reader, which
  // loads acq_q two cycles later. Its own start vector then reaches acq_q in the cycle of that
  // load at the earliest.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acq_hold_q <= 1'b0;
      acq_run_q  <= 1'b0;
      acq_load_q <= 1'b0;
      acq_acs_q  <= 1'b0;
    end else if (ctrl_dp_flush) begin
      acq_hold_q <= 1'b0;
      acq_run_q  <= 1'b0;
      acq_load_q <= 1'b0;
      acq_acs_q  <= 1'b0;
    end else begin
      if (acq_dispatch) begin
        acq_hold_q <= 1'b1;
      end else if (rd_active_q && rd_first_q) begin
        acq_hold_q <= 1'b0;
      end
      if (acq_dispatch) begin
        acq_run_q <= 1'b1;
      end else if (acq_idx_q == '0) begin
        acq_run_q <= 1'b0;
      end
      acq_load_q <= acq_dispatch;
      acq_acs_q  <= acq_run_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acq_idx_q <= '0;
      acq_head_q <= 1'b0;
      acq_win_q <= '0;
      acq_start_zero_q <= 1'b0;
      acq_start_own_q <= 1'b0;
      acq_start_lane_end_q <= 1'b0;
      acq_acs_last_q <= 1'b0;
      acq_acs_head_q <= 1'b0;
    end else begin
      if (acq_dispatch) begin
        acq_idx_q <= acq_req.last_idx;
        acq_head_q <= (acq_req.start == START_HEAD);
        acq_win_q <= acq_req.win;
        acq_start_zero_q <= first_of_code;
        acq_start_own_q <= (acq_req.start == START_STORED);
        acq_start_lane_end_q <= (acq_req.start == START_LANE_END);
      end else if (acq_run_q) begin
        acq_idx_q <= acq_idx_q - 1'b1;
      end
      if (acq_run_q) begin
        acq_acs_last_q <= (acq_idx_q == '0);
        acq_acs_head_q <= acq_head_q;
      end
    end
  end

  // Start vectors come from the previous half of the same code, from the bank not written now.
  assign nii_rd_en = acq_dispatch && !first_of_code;

  always_comb begin
    unique case (acq_req.start)
      START_LANE_END: nii_rd_row = nii_b0_row(!nii_sel);
      START_HEAD: nii_rd_row = nii_ba_row('0, !nii_sel);
      default: nii_rd_row = nii_ba_row(acq_req.store_win, !nii_sel);
    endcase
  end

  assign acq_start_zero = acq_start_zero_q;
  assign acq_start_own = acq_start_own_q;
  assign acq_start_lane_end = acq_start_lane_end_q;

  // WINDOW READER
  // The reader starts with the second-last gamma of the window's acquisition, so that the first
  // backward step loads acq_q right after its last ACS step. A window whose reader is still busy
  // waits in a single pending entry.
  assign rd_req = (acq_run_q && (acq_idx_q == acq_idx_t'(1))) ||
      (acq_dispatch && (acq_req.last_idx == '0));
  assign rd_req_win = acq_run_q ? acq_win_q : acq_req.win;

  assign rd_done = rd_active_q && win_bottom(win_step_t'(rd_step_q));
  assign rd_free = !rd_active_q || rd_done;
  assign start_pend = rd_free && pend_valid_q;
  assign start_event = rd_free && !pend_valid_q && rd_req;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_active_q <= 1'b0;
      rd_step_q <= '0;
      rd_bank_q <= '0;
      rd_first_q <= 1'b0;
      rd_last_win_q <= 1'b0;
    end else if (ctrl_dp_flush) begin
      rd_active_q <= 1'b0;
      rd_first_q  <= 1'b0;
    end else if (start_pend) begin
      rd_active_q <= 1'b1;
      rd_step_q <= pend_win_q.top;
      rd_bank_q <= pend_win_q.bank;
      rd_first_q <= 1'b1;
      rd_last_win_q <= pend_win_q.last;
    end else if (start_event) begin
      rd_active_q <= 1'b1;
      rd_step_q <= rd_req_win.top;
      rd_bank_q <= rd_req_win.bank;
      rd_first_q <= 1'b1;
      rd_last_win_q <= rd_req_win.last;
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
      pend_win_q   <= '0;
    end else if (ctrl_dp_flush) begin
      pend_valid_q <= 1'b0;
    end else if (rd_req && !start_event) begin
      pend_valid_q <= 1'b1;
      pend_win_q   <= rd_req_win;
    end else if (start_pend) begin
      pend_valid_q <= 1'b0;
    end
  end

  // BACKWARD PIPELINE
  // s1 window buffer data, s2 branch costs and alpha stack read, s3 backward step and first soft
  // output stage, s4 to s6 soft output, then the output step.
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
      bwd_bank_s1 <= '0;
      bwd_first_s1 <= 1'b0;
      bwd_last_win_s1 <= 1'b0;
      bwd_step_s2 <= '0;
      bwd_bank_s2 <= '0;
      bwd_first_s2 <= 1'b0;
      bwd_last_win_s2_q <= 1'b0;
      bwd_step_s3 <= '0;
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
        bwd_bank_s1 <= rd_bank_q;
        bwd_first_s1 <= rd_first_q;
        bwd_last_win_s1 <= rd_last_win_q;
      end
      if (bwd_valid_s1) begin
        bwd_step_s2 <= bwd_step_s1;
        bwd_bank_s2 <= bwd_bank_s1;
        bwd_first_s2 <= bwd_first_s1;
        bwd_last_win_s2_q <= bwd_last_win_s1;
      end
      if (bwd_valid_s2) begin
        bwd_step_s3 <= bwd_step_s2;
        bwd_last_win_s3 <= bwd_last_win_s2_q;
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

  assign bwd_last_win_s2 = bwd_last_win_s2_q;

  // BOUNDARY STORE CAPTURE
  // BA(v) is beta at offset ACQ_STEPS of window v, B0 beta at step 0 of the lane.
  assign nii_ba_capture = bwd_valid_s3 && (win_step_t'(bwd_step_s3) == win_step_t'(ACQ_STEPS));
  assign nii_b0_capture = bwd_valid_s3 && (bwd_step_s3 == '0);
  assign nii_capture_row = nii_b0_capture ? nii_b0_row(
      nii_sel
  ) : nii_ba_row(
      win_index(bwd_step_s3), nii_sel
  );

  // LANE CONTROLS
  always_comb begin
    lane_ctrl = '{
        in_valid: in_valid,
        in_addr: win_addr(in_bank, in_offset),
        next_wr_en: in_valid && (in_offset < win_step_t'(ACQ_STEPS)),
        head_wr_en: in_valid && (rd_step < step_t'(ACQ_STEPS)),
        fwd_en_s1: fwd_valid_s1,
        fwd_en_s2: fwd_valid_s2,
        alpha_load: fwd_valid_s2 && (fwd_step_s2 == '0),
        fwd_en_s3: fwd_valid_s3,
        fwd_addr_s3: win_addr(fwd_bank_s3, win_step_t'(fwd_step_s3)),
        acq_gamma_en: acq_run_q,
        acq_idx: acq_idx_q,
        acq_from_head: acq_head_q,
        acq_load: acq_load_q,
        acq_acs_en: acq_acs_q,
        win_rd_en: rd_active_q,
        win_rd_addr: win_addr(rd_bank_q, win_step_t'(rd_step_q)),
        bwd_en_s1: bwd_valid_s1,
        bwd_en_s2: bwd_valid_s2,
        stack_rd_en: bwd_valid_s2,
        stack_rd_addr: win_addr(bwd_bank_s2, win_step_t'(bwd_step_s2)),
        beta_load: bwd_valid_s2 && bwd_first_s2,
        bwd_en_s3: bwd_valid_s3,
        bwd_capture_s3: nii_ba_capture || nii_b0_capture,
        bwd_en_s4: bwd_valid_s4,
        bwd_en_s5: bwd_valid_s5,
        bwd_en_s6: bwd_valid_s6
    };
  end

  // OUTPUT STEP
  assign out_valid = out_valid_q;
  assign out_last_win = out_last_win_q;
  assign out_step = out_step_q;
  assign busy = fwd_valid_s3 || bwd_valid_s3;

  // STATE FOR THE CHECKER AND COVER POINTS
  assign fwd_step = fwd_step_s3;
  assign rd_req_top = rd_req_win.top;
  assign rd_active = rd_active_q;
  assign rd_first = rd_first_q;
  assign rd_window_step = rd_step_q;
  assign pend_valid = pend_valid_q;
  assign acq_hold = acq_hold_q;
  assign acq_busy = (acq_count_q != '0) || acq_run_q || acq_load_q || acq_acs_q || acq_hold_q;
  assign acq_queued = (acq_count_q != '0);
  assign acq_top = acq_win_q.top;
  assign acq_acs_last = acq_acs_last_q;
  assign acq_acs_head = acq_acs_head_q;

  always_comb begin
    win_bank_held = bank_bit(rd_active_q, rd_bank_q) | bank_bit(pend_valid_q, pend_win_q.bank) |
        bank_bit(acq_run_q, acq_win_q.bank);
    for (int unsigned entry = 0; entry < ACQ_QUEUE_DEPTH; entry++) begin
      win_bank_held |= bank_bit(count_t'(entry) < acq_count_q, acq_queue_q[entry].win.bank);
    end
  end

endmodule
