// CRC of a closed hard-decision buffer read in natural order, with a two-entry request queue.

module htd_crc_second_pass
  import htd_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         request_valid,
    input  hd_buf_t                      request_buf,
    input  job_rec_t [  NUM_HD_BUFS-1:0] buf_rec,
    output logic                         hd_rd_valid,
    output hd_buf_t                      hd_rd_buf,
    output hd_addr_t                     hd_rd_addr,
    input  logic     [HD_WORD_WIDTH-1:0] hd_rd_even,
    input  logic     [HD_WORD_WIDTH-1:0] hd_rd_odd,
    output logic                         done_valid,
    output hd_buf_t                      done_buf,
    output logic                         done_pass,
    output logic                         busy,
    output logic     [  NUM_HD_BUFS-1:0] pending
);

  localparam int unsigned WORD_ROW_BITS = $clog2(HD_ROWS_PER_WORD);

  typedef enum logic [2:0] {
    PASS_IDLE,
    PASS_SETUP,
    PASS_FETCH,
    PASS_LOAD,
    PASS_RUN,
    PASS_SUM
  } pass_state_e;

  pass_state_e state_q;
  hd_buf_t active_buf_q;
  logic wait_valid_q;  // request queued behind the active pass
  hd_buf_t wait_buf_q;
  row_t row_q;
  row_t last_row_q;
  hd_addr_t word_q;

  logic pass_start;
  logic request_direct;  // request starts without queueing
  hd_buf_t start_buf;
  // The pass takes only the geometry and polynomial from the job record.
  // verilator lint_off UNUSEDSIGNAL
  job_rec_t start_rec;
  // verilator lint_on UNUSEDSIGNAL
  logic word_last_row;
  logic segment_last_row;

  logic setup_busy;
  crc_t crc_poly;
  crc_t [NUM_SISO-1:0] lane_weight;

  logic [HD_WORD_WIDTH-1:0] hold_even_q;
  logic [HD_WORD_WIDTH-1:0] hold_odd_q;
  crc_t [NUM_SISO-1:0] segment_q;
  crc_t remainder;

  // REQUEST QUEUE
  // The queued request is older than one arriving in the same cycle, so it starts first.
  assign pass_start = (state_q == PASS_IDLE) && (wait_valid_q || request_valid);
  assign request_direct = pass_start && !wait_valid_q;
  assign start_buf = wait_valid_q ? wait_buf_q : request_buf;
  assign start_rec = buf_rec[start_buf];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_valid_q <= 1'b0;
      wait_buf_q   <= '0;
    end else begin
      if (request_valid && !request_direct) begin
        wait_valid_q <= 1'b1;
        wait_buf_q   <= request_buf;
      end else if (pass_start) begin
        wait_valid_q <= 1'b0;
      end
    end
  end

  always_comb begin
    for (int unsigned b = 0; b < NUM_HD_BUFS; b++) begin
      pending[b] = ((state_q != PASS_IDLE) && (active_buf_q == hd_buf_t'(b))) ||
          (wait_valid_q && (wait_buf_q == hd_buf_t'(b)));
    end
  end

  assign busy = (state_q != PASS_IDLE);

  // SEQUENCE
  assign word_last_row = &row_q[WORD_ROW_BITS-1:0];
  assign segment_last_row = (row_q == last_row_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= PASS_IDLE;
      active_buf_q <= '0;
      row_q <= '0;
      last_row_q <= '0;
      word_q <= '0;
    end else begin
      case (state_q)
        PASS_IDLE: begin
          if (pass_start) begin
            state_q <= PASS_SETUP;
            active_buf_q <= start_buf;
            row_q <= '0;
            last_row_q <= row_t'((start_rec.seg_len >> 1) - 1'b1);
            word_q <= '0;
          end
        end
        PASS_SETUP: begin
          if (!setup_busy) begin
            state_q <= PASS_FETCH;
          end
        end
        PASS_FETCH: begin
          state_q <= PASS_LOAD;
          word_q  <= word_q + 1'b1;
        end
        PASS_LOAD: begin
          state_q <= PASS_RUN;
        end
        PASS_RUN: begin
          row_q <= row_q + 1'b1;
          if (segment_last_row) begin
            state_q <= PASS_SUM;
          end else if (word_last_row) begin
            state_q <= PASS_LOAD;
            word_q  <= word_q + 1'b1;
          end
        end
        PASS_SUM: begin
          state_q <= PASS_IDLE;
        end
        default: begin
          state_q <= PASS_IDLE;
        end
      endcase
    end
  end

  // HARD-DECISION READS
  // The next word is requested in the last row of the current one and is captured in the load cycle.
  assign hd_rd_valid = (state_q == PASS_FETCH) ||
      ((state_q == PASS_RUN) && word_last_row && !segment_last_row);
  assign hd_rd_buf = active_buf_q;
  assign hd_rd_addr = word_q;

  // Every lane's current row sits at bit lane*32 of the shifted words.
  always_ff @(posedge clk) begin
    if (state_q == PASS_LOAD) begin
      hold_even_q <= hd_rd_even;
      hold_odd_q  <= hd_rd_odd;
    end else if (state_q == PASS_RUN) begin
      hold_even_q <= hold_even_q >> 1;
      hold_odd_q  <= hold_odd_q >> 1;
    end
  end

  // CONSTANTS OF THE BUFFER'S JOB
  htd_crc_setup u_setup (
      .clk          (clk),
      .rst_n        (rst_n),
      .start        (pass_start),
      .start_poly   (start_rec.crc_poly),
      .start_seg_len(start_rec.seg_len),
      .start_log2p  (start_rec.log2p),
      .busy         (setup_busy),
      .crc_poly     (crc_poly),
      .lane_weight  (lane_weight)
  );

  // LANE REMAINDERS
  for (genvar lane = 0; lane < NUM_SISO; lane++) begin : g_lane
    crc_t weight_x;
    crc_t segment_x2;
    crc_t row_term;

    htd_crc_mul_x #(
        .POWER(1)
    ) u_weight_x (
        .value   (lane_weight[lane]),
        .crc_poly(crc_poly),
        .product (weight_x)
    );

    htd_crc_mul_x #(
        .POWER(2)
    ) u_segment_x2 (
        .value   (segment_q[lane]),
        .crc_poly(crc_poly),
        .product (segment_x2)
    );

    assign row_term = ({CRC_WIDTH{hold_even_q[lane*HD_ROWS_PER_WORD]}} & weight_x) ^
        ({CRC_WIDTH{hold_odd_q[lane*HD_ROWS_PER_WORD]}} & lane_weight[lane]);

    always_ff @(posedge clk) begin
      if (state_q == PASS_SETUP) begin
        segment_q[lane] <= '0;
      end else if (state_q == PASS_RUN) begin
        segment_q[lane] <= segment_x2 ^ row_term;
      end
    end
  end

  // RESULT
  always_comb begin
    remainder = '0;
    for (int unsigned lane = 0; lane < NUM_SISO; lane++) begin
      remainder ^= segment_q[lane];
    end
  end

  assign done_valid = (state_q == PASS_SUM);
  assign done_buf   = active_buf_q;
  assign done_pass  = (remainder == '0);

endmodule
