// Assertions on the extrinsic memory and the hard-decision buffer ownership.

// Assertions sample the reset that the unit uses asynchronously.
// verilator lint_off SYNCASYNCNET
module htd_ext_mem_checker
  import htd_pkg::*;
(
    // verilator lint_off UNUSEDSIGNAL
    // The ports mirror the unit and not every one is checked.
    input logic                           clk,
    input logic                           rst_n,
    input job_cfg_t                       ctrl_job_cfg,
    input half_cfg_t                      ctrl_half_cfg,
    input logic                           ctrl_half_start,
    input logic                           ctrl_dp_flush,
    input agu_issue_t                     agu_issue,
    input ext_row_t                       ext_perm_rd_even,
    input ext_row_t                       ext_perm_rd_odd,
    input ext_write_t                     perm_ext_wr,
    input siso_out_t                      siso_out,
    input logic                           ext_ctrl_half_done,
    input logic                           ext_ctrl_agree,
    input logic                           ctrl_ext_alloc_valid,
    input hd_buf_t                        ctrl_ext_alloc_buf,
    input job_rec_t                       ctrl_ext_alloc_rec,
    input logic                           ctrl_ext_close_valid,
    input hd_buf_t                        ctrl_ext_close_buf,
    input job_rec_t                       ctrl_ext_close_rec,
    input logic                           output_ext_release_valid,
    input hd_buf_t                        output_ext_release_buf,
    input hd_state_e  [  NUM_HD_BUFS-1:0] ext_buf_state,
    input job_rec_t   [  NUM_HD_BUFS-1:0] ext_buf_rec,
    input logic                           crc_ext_hd_rd_valid,
    input hd_buf_t                        crc_ext_hd_rd_buf,
    input hd_addr_t                       crc_ext_hd_rd_addr,
    input logic                           output_ext_hd_rd_valid,
    input hd_buf_t                        output_ext_hd_rd_buf,
    input hd_addr_t                       output_ext_hd_rd_addr,
    input logic                           ext_output_hd_gnt,
    input logic       [HD_WORD_WIDTH-1:0] ext_hd_rd_even,
    input logic       [HD_WORD_WIDTH-1:0] ext_hd_rd_odd
    // verilator lint_on UNUSEDSIGNAL
);

  localparam int unsigned HD_BIT_WIDTH = $clog2(HD_ROWS_PER_WORD);

  typedef logic [HD_WORD_WIDTH-1:0] hd_word_t;

  logic write_performed;
  hd_addr_t write_word_even;
  hd_addr_t write_word_odd;
  int unsigned write_bit_even;  // row within the lane's field of the word
  int unsigned write_bit_odd;
  blk_len_t half_writes_q;  // performed writes since the previous done pulse or flush
  blk_len_t half_writes_expected;

  // Written hard bits of each buffer, with a mask of the bits written since allocation
  hd_word_t [NUM_HD_BUFS-1:0][HD_WORDS-1:0] shadow_even_q;
  hd_word_t [NUM_HD_BUFS-1:0][HD_WORDS-1:0] shadow_odd_q;
  hd_word_t [NUM_HD_BUFS-1:0][HD_WORDS-1:0] known_even_q;
  hd_word_t [NUM_HD_BUFS-1:0][HD_WORDS-1:0] known_odd_q;

  logic crc_read_q;
  logic output_read_q;
  hd_word_t crc_expected_even_q;
  hd_word_t crc_expected_odd_q;
  hd_word_t crc_known_even_q;
  hd_word_t crc_known_odd_q;
  hd_word_t output_expected_even_q;
  hd_word_t output_expected_odd_q;
  hd_word_t output_known_even_q;
  hd_word_t output_known_odd_q;

  assign write_performed = perm_ext_wr.valid && !ctrl_dp_flush;
  assign write_word_even = hd_addr_t'(perm_ext_wr.row_even >> HD_BIT_WIDTH);
  assign write_word_odd = hd_addr_t'(perm_ext_wr.row_odd >> HD_BIT_WIDTH);
  assign write_bit_even = 32'(perm_ext_wr.row_even[HD_BIT_WIDTH-1:0]);
  assign write_bit_odd = 32'(perm_ext_wr.row_odd[HD_BIT_WIDTH-1:0]);
  assign half_writes_expected = ctrl_job_cfg.seg_len >> 1;

  // HALF WRITE COUNT
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      half_writes_q <= '0;
    end else if (ctrl_dp_flush) begin
      half_writes_q <= '0;
    end else if (ext_ctrl_half_done) begin
      half_writes_q <= blk_len_t'(write_performed);
    end else if (write_performed) begin
      half_writes_q <= half_writes_q + 1'b1;
    end
  end

  // HARD-BIT SHADOW
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_even_q <= '0;
      shadow_odd_q  <= '0;
      known_even_q  <= '0;
      known_odd_q   <= '0;
    end else begin
      if (ctrl_ext_alloc_valid) begin
        known_even_q[ctrl_ext_alloc_buf] <= '0;
        known_odd_q[ctrl_ext_alloc_buf]  <= '0;
      end
      if (write_performed) begin
        for (int unsigned lane = 0; lane < NUM_SISO; lane++) begin
          shadow_even_q[ctrl_job_cfg.hd_buf][write_word_even][lane*HD_ROWS_PER_WORD+write_bit_even]
              <= perm_ext_wr.data_even[lane].hard;
          known_even_q[ctrl_job_cfg.hd_buf][write_word_even][lane*HD_ROWS_PER_WORD+write_bit_even]
              <= 1'b1;
          shadow_odd_q[ctrl_job_cfg.hd_buf][write_word_odd][lane*HD_ROWS_PER_WORD+write_bit_odd]
              <= perm_ext_wr.data_odd[lane].hard;
          known_odd_q[ctrl_job_cfg.hd_buf][write_word_odd][lane*HD_ROWS_PER_WORD+write_bit_odd]
              <= 1'b1;
        end
      end
    end
  end

  // Expected read data, one stage per requester
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      crc_read_q    <= 1'b0;
      output_read_q <= 1'b0;
    end else begin
      crc_read_q    <= crc_ext_hd_rd_valid;
      output_read_q <= ext_output_hd_gnt;
    end
  end

  always_ff @(posedge clk) begin
    crc_expected_even_q <= shadow_even_q[crc_ext_hd_rd_buf][crc_ext_hd_rd_addr];
    crc_expected_odd_q <= shadow_odd_q[crc_ext_hd_rd_buf][crc_ext_hd_rd_addr];
    crc_known_even_q <= known_even_q[crc_ext_hd_rd_buf][crc_ext_hd_rd_addr];
    crc_known_odd_q <= known_odd_q[crc_ext_hd_rd_buf][crc_ext_hd_rd_addr];
    output_expected_even_q <= shadow_even_q[output_ext_hd_rd_buf][output_ext_hd_rd_addr];
    output_expected_odd_q <= shadow_odd_q[output_ext_hd_rd_buf][output_ext_hd_rd_addr];
    output_known_even_q <= known_even_q[output_ext_hd_rd_buf][output_ext_hd_rd_addr];
    output_known_odd_q <= known_odd_q[output_ext_hd_rd_buf][output_ext_hd_rd_addr];
  end

  // BUFFER LIFE CYCLE
  a_alloc_from_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctrl_ext_alloc_valid |-> ext_buf_state[ctrl_ext_alloc_buf] == HD_FREE);

  a_close_from_decode :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctrl_ext_close_valid |-> ext_buf_state[ctrl_ext_close_buf] == HD_DECODE);

  a_release_from_output :
  assert property (@(posedge clk) disable iff (!rst_n)
      output_ext_release_valid |-> ext_buf_state[output_ext_release_buf] == HD_OUTPUT);

  a_alloc_close_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctrl_ext_alloc_valid && ctrl_ext_close_valid |-> ctrl_ext_alloc_buf != ctrl_ext_close_buf);

  // WRITES AND READS
  // Only the decoding job's buffer is written, and the output unit reads only closed buffers.
  a_write_to_decode :
  assert property (@(posedge clk) disable iff (!rst_n)
      perm_ext_wr.valid && !ctrl_dp_flush |-> ext_buf_state[ctrl_job_cfg.hd_buf] == HD_DECODE);

  a_output_reads_closed :
  assert property (@(posedge clk) disable iff (!rst_n)
      output_ext_hd_rd_valid |-> ext_buf_state[output_ext_hd_rd_buf] == HD_OUTPUT);

  a_crc_reads_owned :
  assert property (@(posedge clk) disable iff (!rst_n)
      crc_ext_hd_rd_valid |-> ext_buf_state[crc_ext_hd_rd_buf] != HD_FREE);

  // The CRC request is served whenever it is raised, so its data must follow one cycle later.
  a_crc_read_data :
  assert property (@(posedge clk) disable iff (!rst_n)
      crc_read_q |-> ((ext_hd_rd_even ^ crc_expected_even_q) & crc_known_even_q) == '0
          && ((ext_hd_rd_odd ^ crc_expected_odd_q) & crc_known_odd_q) == '0);

  a_output_read_data :
  assert property (@(posedge clk) disable iff (!rst_n)
      output_read_q |-> ((ext_hd_rd_even ^ output_expected_even_q) & output_known_even_q) == '0
          && ((ext_hd_rd_odd ^ output_expected_odd_q) & output_known_odd_q) == '0);

  // HALF DONE
  a_half_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) ext_ctrl_half_done |=> !ext_ctrl_half_done);

  // A zero segment length means no job configuration is driven, and only the first check applies.
  a_half_done_after_writes :
  assert property (@(posedge clk) disable iff (!rst_n) ext_ctrl_half_done |-> half_writes_q != '0);

  a_half_done_after_every_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      ext_ctrl_half_done && ctrl_job_cfg.seg_len != '0 |-> half_writes_q == half_writes_expected);

endmodule
