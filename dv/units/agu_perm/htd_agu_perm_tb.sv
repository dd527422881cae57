// Address generator and permutation network with flat ports for the unit testbench.

module htd_agu_perm_tb
  import htd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // CONTROL
    input  logic     job_start,
    input  blk_len_t job_k,
    input  blk_len_t job_f1,
    input  blk_len_t job_f2,
    input  log2p_t   job_log2p,
    input  blk_len_t job_seg_len,
    input  step_t    job_last_step,
    input  logic     half_start,
    input  logic     half_interleaved,
    input  logic     dp_flush,
    output logic     agu_ready,

    // ISSUE
    output logic                                 issue_valid,
    output logic                                 issue_last,
    output step_t                                issue_step,
    output row_t                                 issue_row_even,
    output row_t                                 issue_row_odd,
    output logic  [NUM_SISO-1:0][LANE_WIDTH-1:0] issue_bank_even,
    output logic  [NUM_SISO-1:0][LANE_WIDTH-1:0] issue_bank_odd,

    // READ
    input  logic  [NUM_SISO-1:0][EXT_ENTRY_WIDTH-1:0] mem_row_even,
    input  logic  [NUM_SISO-1:0][EXT_ENTRY_WIDTH-1:0] mem_row_odd,
    output logic                                      read_valid,
    output logic                                      read_last,
    output step_t                                     read_step,
    output logic  [NUM_SISO-1:0][EXT_ENTRY_WIDTH-1:0] read_lane_even,
    output logic  [NUM_SISO-1:0][EXT_ENTRY_WIDTH-1:0] read_lane_odd,

    // WRITE-BACK
    input  logic                                      out_valid,
    input  logic                                      out_last,
    input  step_t                                     out_step,
    input  logic  [NUM_SISO-1:0][EXT_ENTRY_WIDTH-1:0] out_lane_even,
    input  logic  [NUM_SISO-1:0][EXT_ENTRY_WIDTH-1:0] out_lane_odd,
    output logic                                      write_valid,
    output logic                                      write_last,
    output row_t                                      write_row_even,
    output row_t                                      write_row_odd,
    output logic  [NUM_SISO-1:0][EXT_ENTRY_WIDTH-1:0] write_data_even,
    output logic  [NUM_SISO-1:0][EXT_ENTRY_WIDTH-1:0] write_data_odd
);

  job_cfg_t   job_cfg;
  half_cfg_t  half_cfg;
  agu_issue_t agu_issue;
  lane_read_t perm_siso_rd;
  siso_out_t  siso_out;
  ext_write_t perm_ext_wr;

  // CONFIGURATION
  always_comb begin
    job_cfg = '0;
    job_cfg.desc.k = job_k;
    job_cfg.desc.f1 = job_f1;
    job_cfg.desc.f2 = job_f2;
    job_cfg.log2p = job_log2p;
    job_cfg.seg_len = job_seg_len;
    job_cfg.last_step = job_last_step;
    half_cfg = '0;
    half_cfg.interleaved = half_interleaved;
  end

  // UNITS
  htd_qpp_agu u_qpp_agu (
      .clk            (clk),
      .rst_n          (rst_n),
      .ctrl_job_cfg   (job_cfg),
      .ctrl_job_start (job_start),
      .ctrl_half_cfg  (half_cfg),
      .ctrl_half_start(half_start),
      .ctrl_dp_flush  (dp_flush),
      .agu_ctrl_ready (agu_ready),
      .agu_issue      (agu_issue)
  );

  htd_perm_net u_perm_net (
      .clk             (clk),
      .rst_n           (rst_n),
      .ctrl_dp_flush   (dp_flush),
      .agu_issue       (agu_issue),
      .ext_perm_rd_even(ext_row_t'(mem_row_even)),
      .ext_perm_rd_odd (ext_row_t'(mem_row_odd)),
      .perm_siso_rd    (perm_siso_rd),
      .siso_out        (siso_out),
      .perm_ext_wr     (perm_ext_wr)
  );

  // FLAT VIEW
  always_comb begin
    issue_valid = agu_issue.valid;
    issue_last = agu_issue.last;
    issue_step = agu_issue.step;
    issue_row_even = agu_issue.row_even;
    issue_row_odd = agu_issue.row_odd;
    issue_bank_even = agu_issue.bank_even;
    issue_bank_odd = agu_issue.bank_odd;

    read_valid = perm_siso_rd.valid;
    read_last = perm_siso_rd.last;
    read_step = perm_siso_rd.step;
    for (int unsigned lane = 0; lane < NUM_SISO; lane++) begin
      read_lane_even[lane] = perm_siso_rd.lane[lane].even;
      read_lane_odd[lane]  = perm_siso_rd.lane[lane].odd;
    end

    siso_out = '0;
    siso_out.valid = out_valid;
    siso_out.last = out_last;
    siso_out.step = out_step;
    for (int unsigned lane = 0; lane < NUM_SISO; lane++) begin
      siso_out.lane[lane].even = out_lane_even[lane];
      siso_out.lane[lane].odd  = out_lane_odd[lane];
    end

    write_valid = perm_ext_wr.valid;
    write_last = perm_ext_wr.last;
    write_row_even = perm_ext_wr.row_even;
    write_row_odd = perm_ext_wr.row_odd;
    write_data_even = perm_ext_wr.data_even;
    write_data_odd = perm_ext_wr.data_odd;
  end

endmodule
