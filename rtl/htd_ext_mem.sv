// Extrinsic RAMs, hard-decision buffers with their job records, and the agreement check.

module htd_ext_mem
  import htd_pkg::*;
(
    input logic      clk,
    input logic      rst_n,
    // verilator lint_off UNUSEDSIGNAL
    // Only a few fields of the shared structs are used here.
    input job_cfg_t  ctrl_job_cfg,
    input half_cfg_t ctrl_half_cfg,
    input logic      ctrl_half_start,
    input logic      ctrl_dp_flush,

    // READ AND WRITE-BACK
    input  agu_issue_t agu_issue,
    output ext_row_t   ext_perm_rd_even,
    output ext_row_t   ext_perm_rd_odd,
    input  ext_write_t perm_ext_wr,
    input  siso_out_t  siso_out,
    // verilator lint_on UNUSEDSIGNAL
    output logic       ext_ctrl_half_done,
    output logic       ext_ctrl_last_write,
    output logic       ext_ctrl_agree,

    // BUFFER OWNERSHIP
    input  logic                        ctrl_ext_alloc_valid,
    input  hd_buf_t                     ctrl_ext_alloc_buf,
    input  job_rec_t                    ctrl_ext_alloc_rec,
    input  logic                        ctrl_ext_close_valid,
    input  hd_buf_t                     ctrl_ext_close_buf,
    input  job_rec_t                    ctrl_ext_close_rec,
    input  logic                        output_ext_release_valid,
    input  hd_buf_t                     output_ext_release_buf,
    output hd_state_e [NUM_HD_BUFS-1:0] ext_buf_state,
    output job_rec_t  [NUM_HD_BUFS-1:0] ext_buf_rec,

    // HARD-DECISION READ PORT
    input  logic                         crc_ext_hd_rd_valid,
    input  hd_buf_t                      crc_ext_hd_rd_buf,
    input  hd_addr_t                     crc_ext_hd_rd_addr,
    input  logic                         output_ext_hd_rd_valid,
    input  hd_buf_t                      output_ext_hd_rd_buf,
    input  hd_addr_t                     output_ext_hd_rd_addr,
    output logic                         ext_output_hd_gnt,
    output logic     [HD_WORD_WIDTH-1:0] ext_hd_rd_even,
    output logic     [HD_WORD_WIDTH-1:0] ext_hd_rd_odd
);

  localparam int unsigned EXT_ROW_WIDTH = $bits(ext_row_t);
  localparam int unsigned HD_BIT_WIDTH = $clog2(HD_ROWS_PER_WORD);

  logic ext_read_en;
  logic ext_write_en;
  logic write_last;

  logic [HD_ADDR_WIDTH-1:0] hd_write_addr_even;
  logic [HD_ADDR_WIDTH-1:0] hd_write_addr_odd;
  logic [HD_WORD_WIDTH-1:0] hd_write_data_even;
  logic [HD_WORD_WIDTH-1:0] hd_write_data_odd;
  logic [HD_WORD_WIDTH-1:0] hd_write_mask_even;
  logic [HD_WORD_WIDTH-1:0] hd_write_mask_odd;
  logic [HD_ROWS_PER_WORD-1:0] hd_bit_even;  // one-hot row within a lane's 32 bits
  logic [HD_ROWS_PER_WORD-1:0] hd_bit_odd;

  logic hd_read_valid;
  hd_buf_t hd_read_buf;
  hd_addr_t hd_read_addr;
  hd_buf_t hd_read_buf_q;
  logic [NUM_HD_BUFS-1:0][HD_WORD_WIDTH-1:0] hd_data_even;
  logic [NUM_HD_BUFS-1:0][HD_WORD_WIDTH-1:0] hd_data_odd;

  logic [NUM_SISO-1:0] lane_active;
  logic [NUM_SISO-1:0] lane_mismatch;
  logic step_mismatch;
  logic mismatch_q;
  logic half_done_q;
  logic agree_q;

  // EXTRINSIC RAMS
  assign ext_read_en  = agu_issue.valid && !ctrl_half_cfg.first_half;
  assign ext_write_en = perm_ext_wr.valid && !ctrl_dp_flush;

  htd_ram_1r1w #(
      .DEPTH(ROWS_MAX),
      .WIDTH(EXT_ROW_WIDTH)
  ) u_ext_ram_even (
      .clk       (clk),
      .write_en  (ext_write_en),
      .write_addr(perm_ext_wr.row_even),
      .write_data(perm_ext_wr.data_even),
      .write_mask({EXT_ROW_WIDTH{1'b1}}),
      .read_en   (ext_read_en),
      .read_addr (agu_issue.row_even),
      .read_data (ext_perm_rd_even)
  );

  htd_ram_1r1w #(
      .DEPTH(ROWS_MAX),
      .WIDTH(EXT_ROW_WIDTH)
  ) u_ext_ram_odd (
      .clk       (clk),
      .write_en  (ext_write_en),
      .write_addr(perm_ext_wr.row_odd),
      .write_data(perm_ext_wr.data_odd),
      .write_mask({EXT_ROW_WIDTH{1'b1}}),
      .read_en   (ext_read_en),
      .read_addr (agu_issue.row_odd),
      .read_data (ext_perm_rd_odd)
  );

  // HARD-BIT WRITE
  // Every lane's bit is replicated across its 32-bit field and the row's one-hot mask selects it.
  assign hd_write_addr_even = perm_ext_wr.row_even[ROW_WIDTH-1:HD_BIT_WIDTH];
  assign hd_write_addr_odd = perm_ext_wr.row_odd[ROW_WIDTH-1:HD_BIT_WIDTH];
  assign hd_bit_even = HD_ROWS_PER_WORD'(1) << perm_ext_wr.row_even[HD_BIT_WIDTH-1:0];
  assign hd_bit_odd = HD_ROWS_PER_WORD'(1) << perm_ext_wr.row_odd[HD_BIT_WIDTH-1:0];
  assign hd_write_mask_even = {NUM_SISO{hd_bit_even}};
  assign hd_write_mask_odd = {NUM_SISO{hd_bit_odd}};

  for (genvar lane = 0; lane < NUM_SISO; lane++) begin : g_hd_data
    assign hd_write_data_even[lane*HD_ROWS_PER_WORD+:HD_ROWS_PER_WORD] =
        {HD_ROWS_PER_WORD{perm_ext_wr.data_even[lane].hard}};
    assign hd_write_data_odd[lane*HD_ROWS_PER_WORD+:HD_ROWS_PER_WORD] =
        {HD_ROWS_PER_WORD{perm_ext_wr.data_odd[lane].hard}};
  end

  // HARD-DECISION READ ARBITER
  assign ext_output_hd_gnt = output_ext_hd_rd_valid && !crc_ext_hd_rd_valid;
  assign hd_read_valid = crc_ext_hd_rd_valid || output_ext_hd_rd_valid;
  assign hd_read_buf = crc_ext_hd_rd_valid ? crc_ext_hd_rd_buf : output_ext_hd_rd_buf;
  assign hd_read_addr = crc_ext_hd_rd_valid ? crc_ext_hd_rd_addr : output_ext_hd_rd_addr;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hd_read_buf_q <= '0;
    end else if (hd_read_valid) begin
      hd_read_buf_q <= hd_read_buf;
    end
  end

  assign ext_hd_rd_even = hd_data_even[hd_read_buf_q];
  assign ext_hd_rd_odd  = hd_data_odd[hd_read_buf_q];

  // HARD-DECISION BUFFERS
  for (genvar buffer = 0; buffer < NUM_HD_BUFS; buffer++) begin : g_hd_buf
    logic write_en;
    logic read_en;
    logic alloc_hit;
    logic close_hit;
    logic release_hit;
    hd_state_e state_q;
    job_rec_t rec_q;

    assign write_en = ext_write_en && (ctrl_job_cfg.hd_buf == hd_buf_t'(buffer));
    assign read_en  = hd_read_valid && (hd_read_buf == hd_buf_t'(buffer));

    htd_ram_1r1w #(
        .DEPTH(HD_WORDS),
        .WIDTH(HD_WORD_WIDTH)
    ) u_hd_ram_even (
        .clk       (clk),
        .write_en  (write_en),
        .write_addr(hd_write_addr_even),
        .write_data(hd_write_data_even),
        .write_mask(hd_write_mask_even),
        .read_en   (read_en),
        .read_addr (hd_read_addr),
        .read_data (hd_data_even[buffer])
    );

    htd_ram_1r1w #(
        .DEPTH(HD_WORDS),
        .WIDTH(HD_WORD_WIDTH)
    ) u_hd_ram_odd (
        .clk       (clk),
        .write_en  (write_en),
        .write_addr(hd_write_addr_odd),
        .write_data(hd_write_data_odd),
        .write_mask(hd_write_mask_odd),
        .read_en   (read_en),
        .read_addr (hd_read_addr),
        .read_data (hd_data_odd[buffer])
    );

    // State and job record
    assign alloc_hit   = ctrl_ext_alloc_valid && (ctrl_ext_alloc_buf == hd_buf_t'(buffer));
    assign close_hit   = ctrl_ext_close_valid && (ctrl_ext_close_buf == hd_buf_t'(buffer));
    assign release_hit = output_ext_release_valid && (output_ext_release_buf == hd_buf_t'(buffer));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        state_q <= HD_FREE;
        rec_q   <= '0;
      end else begin
        if (alloc_hit) begin
          state_q <= HD_DECODE;
          rec_q   <= ctrl_ext_alloc_rec;
        end else if (close_hit) begin
          state_q <= HD_OUTPUT;
          rec_q   <= ctrl_ext_close_rec;
        end else if (release_hit) begin
          state_q <= HD_FREE;
        end
      end
    end

    assign ext_buf_state[buffer] = state_q;
    assign ext_buf_rec[buffer]   = rec_q;
  end

  // AGREEMENT CHECK
  for (genvar lane = 0; lane < NUM_SISO; lane++) begin : g_agree
    assign lane_active[lane] = (lane >> ctrl_job_cfg.log2p) == 0;
    assign lane_mismatch[lane] = lane_active[lane]
        && ((siso_out.lane[lane].even.hard != siso_out.lane[lane].old_hard_even)
            || (siso_out.lane[lane].odd.hard != siso_out.lane[lane].old_hard_odd));
  end

  assign step_mismatch = siso_out.valid && (|lane_mismatch);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mismatch_q <= 1'b0;
    end else if (ctrl_half_start || ctrl_dp_flush) begin
      mismatch_q <= 1'b0;
    end else if (step_mismatch) begin
      mismatch_q <= 1'b1;
    end
  end

  // HALF DONE
  // The pulse follows the edge that stores the last write, and its agree flag
  // includes a mismatch seen in that same cycle.
  assign write_last = ext_write_en && perm_ext_wr.last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      half_done_q <= 1'b0;
      agree_q <= 1'b0;
    end else begin
      half_done_q <= write_last;
      if (write_last) begin
        agree_q <= !(mismatch_q || step_mismatch);
      end
    end
  end

  assign ext_ctrl_half_done = half_done_q;
  assign ext_ctrl_last_write = write_last;
  assign ext_ctrl_agree = agree_q;

endmodule
