// Test-plan cover points on the top ports and the unit interfaces.

// The points sample the synchronized reset, which the units use asynchronously.
// verilator lint_off SYNCASYNCNET
module htd_cover_points
  import htd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // APB4 SLAVE
    // verilator lint_off UNUSEDSIGNAL
    // Only the word address and the read fields sampled below are used.
    input logic                      apb_psel,
    input logic                      apb_penable,
    input logic                      apb_pwrite,
    input logic [APB_ADDR_WIDTH-1:0] apb_paddr,
    input logic                      apb_pready,
    input logic [APB_DATA_WIDTH-1:0] apb_prdata,
    input logic                      apb_pslverr,
    // verilator lint_on UNUSEDSIGNAL

    // STREAMS
    input logic llr_tvalid,
    input logic llr_tready,
    input logic hard_tvalid,
    input logic hard_tready,

    // JOB RING
    input qptr_t ring_head_q,
    input qptr_t ring_loader_tail,

    // CONTROLLER BROADCASTS
    // verilator lint_off UNUSEDSIGNAL
    // Only a few fields of the shared structs are sampled.
    input job_cfg_t  ctrl_job_cfg,
    input logic      ctrl_job_start,
    input half_cfg_t ctrl_half_cfg,
    // verilator lint_on UNUSEDSIGNAL
    input logic      ctrl_dp_flush,

    // HALF RESULTS
    input logic ext_ctrl_half_done,
    input logic ext_ctrl_agree,

    // HARD-DECISION BUFFERS AND CRC
    input hd_state_e [NUM_HD_BUFS-1:0] ext_buf_state,
    input logic                        ctrl_crc_final_valid,
    input hd_buf_t                     ctrl_crc_final_buf,
    input logic                        ctrl_crc_final_second_pass,
    input logic      [NUM_HD_BUFS-1:0] crc_out_valid,

    // SISO ACQUISITION
    input logic siso_acq_load,
    input logic siso_acq_start_zero,
    input logic siso_acq_start_own,
    input logic siso_acq_start_lane_end,
    input logic siso_acq_running,
    input logic siso_acq_hold,
    input logic siso_acq_queued,
    input logic siso_pend_valid
);

  import "DPI-C" function void htd_cover_write();

  localparam logic [APB_ADDR_WIDTH-3:0] WORD_LEVEL = 10'h008;
  localparam logic [APB_ADDR_WIDTH-3:0] WORD_COMPLETION = 10'h009;

  logic apb_read;
  logic completion_read;
  logic completion_ok;
  job_status_e completion_status;
  stop_reason_e completion_stop;
  half_count_t completion_halves;
  logic [HALF_WIDTH-1:0] completion_iterations;
  logic [4:0] level_completions;
  logic [NUM_HD_BUFS-1:0] pass_waiting_q;  // second pass requested, result not out yet

  // APB READS
  assign apb_read = apb_psel && apb_penable && !apb_pwrite && apb_pready && !apb_pslverr;
  assign completion_read = apb_read && (apb_paddr[APB_ADDR_WIDTH-1:2] == WORD_COMPLETION);
  assign completion_status = job_status_e'(apb_prdata[9:8]);
  assign completion_ok = completion_read && (completion_status == STATUS_OK);
  assign completion_halves = apb_prdata[14:10];
  assign completion_stop = stop_reason_e'(apb_prdata[17:16]);
  assign completion_iterations = (completion_halves + 1'b1) >> 1;
  assign level_completions = apb_prdata[12:8];

  // SECOND-PASS REQUESTS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_waiting_q <= '0;
    end else begin
      for (int unsigned b = 0; b < NUM_HD_BUFS; b++) begin
        if (ctrl_crc_final_valid && ctrl_crc_final_second_pass &&
            (ctrl_crc_final_buf == hd_buf_t'(b))) begin
          pass_waiting_q[b] <= 1'b1;
        end else if (crc_out_valid[b]) begin
          pass_waiting_q[b] <= 1'b0;
        end
      end
    end
  end

  // JOB STATUS
  cp_status_ok :
  cover property (@(posedge clk) disable iff (!rst_n) completion_ok);

  cp_status_rejected :
  cover property (@(posedge clk) disable iff (!rst_n)
      completion_read && (completion_status == STATUS_REJECTED));

  cp_status_input_error :
  cover property (@(posedge clk) disable iff (!rst_n)
      completion_read && (completion_status == STATUS_INPUT_ERROR));

  cp_status_aborted :
  cover property (@(posedge clk) disable iff (!rst_n)
      completion_read && (completion_status == STATUS_ABORTED));

  // STOP REASON
  cp_stop_limit :
  cover property (@(posedge clk) disable iff (!rst_n)
      completion_ok && (completion_stop == STOP_LIMIT));

  cp_stop_crc :
  cover property (@(posedge clk) disable iff (!rst_n)
      completion_ok && (completion_stop == STOP_CRC));

  cp_stop_agree :
  cover property (@(posedge clk) disable iff (!rst_n)
      completion_ok && (completion_stop == STOP_AGREE));

  // ITERATIONS EXECUTED
  cp_iterations_1 :
  cover property (@(posedge clk) disable iff (!rst_n)
      completion_ok && (completion_iterations == 5'd1));

  cp_iterations_2 :
  cover property (@(posedge clk) disable iff (!rst_n)
      completion_ok && (completion_iterations == 5'd2));

  cp_iterations_3 :
  cover property (@(posedge clk) disable iff (!rst_n)
      completion_ok && (completion_iterations == 5'd3));

  cp_iterations_4 :
  cover property (@(posedge clk) disable iff (!rst_n)
      completion_ok && (completion_iterations == 5'd4));

  cp_iterations_5 :
  cover property (@(posedge clk) disable iff (!rst_n)
      completion_ok && (completion_iterations == 5'd5));

  cp_iterations_6 :
  cover property (@(posedge clk) disable iff (!rst_n)
      completion_ok && (completion_iterations == 5'd6));

  cp_iterations_7 :
  cover property (@(posedge clk) disable iff (!rst_n)
      completion_ok && (completion_iterations == 5'd7));

  cp_iterations_8 :
  cover property (@(posedge clk) disable iff (!rst_n)
      completion_ok && (completion_iterations == 5'd8));

  // PARALLELISM
  cp_parallel_1 :
  cover property (@(posedge clk) disable iff (!rst_n)
      ctrl_job_start && (ctrl_job_cfg.log2p == 3'd0));

  cp_parallel_2 :
  cover property (@(posedge clk) disable iff (!rst_n)
      ctrl_job_start && (ctrl_job_cfg.log2p == 3'd1));

  cp_parallel_4 :
  cover property (@(posedge clk) disable iff (!rst_n)
      ctrl_job_start && (ctrl_job_cfg.log2p == 3'd2));

  if (LANE_WIDTH >= 3) begin : g_parallel_8
    cp_parallel_8 :
    cover property (@(posedge clk) disable iff (!rst_n)
        ctrl_job_start && (ctrl_job_cfg.log2p == 3'd3));
  end

  if (LANE_WIDTH >= 4) begin : g_parallel_16
    cp_parallel_16 :
    cover property (@(posedge clk) disable iff (!rst_n)
        ctrl_job_start && (ctrl_job_cfg.log2p == 3'd4));
  end

  // JOB FLOW
  cp_start_beside_output :
  cover property (@(posedge clk) disable iff (!rst_n)
      ctrl_job_start && (ext_buf_state[!ctrl_job_cfg.hd_buf] == HD_OUTPUT));

  cp_second_pass_queued :
  cover property (@(posedge clk) disable iff (!rst_n)
      ctrl_crc_final_valid && ctrl_crc_final_second_pass &&
      pass_waiting_q[!ctrl_crc_final_buf]);

  cp_abort_decoding :
  cover property (@(posedge clk) disable iff (!rst_n) ctrl_dp_flush);

  cp_ring_full :
  cover property (@(posedge clk) disable iff (!rst_n)
      (ring_loader_tail - ring_head_q) == qptr_t'(QUEUE_DEPTH));

  cp_completion_fifo_full :
  cover property (@(posedge clk) disable iff (!rst_n)
      apb_read && (apb_paddr[APB_ADDR_WIDTH-1:2] == WORD_LEVEL) &&
      (level_completions == 5'(QUEUE_DEPTH)));

  // STREAM STALLS
  cp_output_backpressure :
  cover property (@(posedge clk) disable iff (!rst_n) hard_tvalid && !hard_tready);

  cp_input_held :
  cover property (@(posedge clk) disable iff (!rst_n) llr_tvalid && !llr_tready);

  // DECODER
  cp_agree_true :
  cover property (@(posedge clk) disable iff (!rst_n)
      ext_ctrl_half_done && (ctrl_half_cfg.half != '0) && ext_ctrl_agree);

  cp_agree_false :
  cover property (@(posedge clk) disable iff (!rst_n)
      ext_ctrl_half_done && (ctrl_half_cfg.half != '0) && !ext_ctrl_agree);

  cp_short_last_window :
  cover property (@(posedge clk) disable iff (!rst_n)
      ctrl_job_start && (ctrl_job_cfg.seg_len[$clog2(
      WINDOW_LEN
  )-1:0] != '0));

  // SISO ACQUISITION
  cp_acq_from_stored :
  cover property (@(posedge clk) disable iff (!rst_n)
      siso_acq_load && siso_acq_start_own && !siso_acq_start_zero);

  cp_acq_from_zero :
  cover property (@(posedge clk) disable iff (!rst_n) siso_acq_load && siso_acq_start_zero);

  cp_acq_from_tail :
  cover property (@(posedge clk) disable iff (!rst_n) siso_acq_load && siso_acq_start_lane_end);

  cp_acq_held :
  cover property (@(posedge clk) disable iff (!rst_n)
      siso_acq_queued && siso_acq_hold && siso_pend_valid);

  cp_acq_flush :
  cover property (@(posedge clk) disable iff (!rst_n)
      ctrl_dp_flush && (siso_acq_running || siso_acq_queued));

  // COVERAGE DATA
  // The testbench deletes its simulation context right after the final blocks, so the counts
  // are written from here while the model still exists.
  final htd_cover_write();

endmodule
// verilator lint_on SYNCASYNCNET
