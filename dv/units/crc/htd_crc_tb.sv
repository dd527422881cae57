// Flat-port wrapper around htd_crc for the C++ testbench.

module htd_crc_tb
  import htd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // JOB AND HALF
    input  logic                   job_start,
    input  logic                   next_setup,
    input  logic [    K_WIDTH-1:0] job_k,
    input  logic [    K_WIDTH-1:0] job_seg_len,
    input  logic [LOG2P_WIDTH-1:0] job_log2p,
    input  logic [  CRC_WIDTH-1:0] job_poly,
    input  logic [ STEP_WIDTH-1:0] job_last_step,
    input  logic                   half_start,
    input  logic                   half_interleaved,
    input  logic                   dp_flush,
    output logic                   ready,

    // SISO OUTPUT
    input  logic                  out_valid,
    input  logic                  out_last,
    input  logic                  out_win_end,
    input  logic [STEP_WIDTH-1:0] out_step,
    input  logic [  NUM_SISO-1:0] out_hard_even,
    input  logic [  NUM_SISO-1:0] out_hard_odd,
    input  logic [  NUM_SISO-1:0] out_noise,
    output logic                  result_valid,
    output logic                  result_pass,

    // BUFFERS
    input  logic                                      final_valid,
    input  logic                                      final_buf,
    input  logic                                      final_second_pass,
    input  logic [  NUM_HD_BUFS-1:0][    K_WIDTH-1:0] rec_k,
    input  logic [  NUM_HD_BUFS-1:0][    K_WIDTH-1:0] rec_seg_len,
    input  logic [  NUM_HD_BUFS-1:0][LOG2P_WIDTH-1:0] rec_log2p,
    input  logic [  NUM_HD_BUFS-1:0][  CRC_WIDTH-1:0] rec_poly,
    output logic                                      rd_valid,
    output logic                                      rd_buf,
    output logic [HD_ADDR_WIDTH-1:0]                  rd_addr,
    input  logic [HD_WORD_WIDTH-1:0]                  rd_even,
    input  logic [HD_WORD_WIDTH-1:0]                  rd_odd,
    output logic [  NUM_HD_BUFS-1:0]                  crc_valid,
    output logic [  NUM_HD_BUFS-1:0]                  crc_pass,
    input  logic                                      release_valid,
    input  logic                                      release_buf
);

  job_cfg_t job_cfg;
  half_cfg_t half_cfg;
  siso_out_t siso_out;
  job_rec_t [NUM_HD_BUFS-1:0] buf_rec;

  // Fields the unit must ignore carry noise.
  always_comb begin
    job_cfg = '0;
    job_cfg.desc.k = job_k;
    job_cfg.desc.crc_poly = job_poly;
    job_cfg.desc.f1 = job_k;
    job_cfg.desc.tag = job_poly[TAG_WIDTH-1:0];
    job_cfg.log2p = job_log2p;
    job_cfg.seg_len = job_seg_len;
    job_cfg.last_step = job_last_step;

    half_cfg = '0;
    half_cfg.interleaved = half_interleaved;
    half_cfg.nii_sel = out_noise[0];

    siso_out = '0;
    siso_out.valid = out_valid;
    siso_out.last = out_last;
    siso_out.win_end = out_win_end;
    siso_out.step = out_step;
    for (int unsigned lane = 0; lane < NUM_SISO; lane++) begin
      siso_out.lane[lane].even.hard = out_hard_even[lane];
      siso_out.lane[lane].odd.hard = out_hard_odd[lane];
      siso_out.lane[lane].even.ext = {EXT_WIDTH{out_noise[lane]}};
      siso_out.lane[lane].odd.sys = {LLR_WIDTH{out_noise[lane]}};
      siso_out.lane[lane].old_hard_even = !out_noise[lane];
      siso_out.lane[lane].old_hard_odd = out_noise[lane];
    end

    for (int unsigned b = 0; b < NUM_HD_BUFS; b++) begin
      buf_rec[b] = '0;
      buf_rec[b].k = rec_k[b];
      buf_rec[b].seg_len = rec_seg_len[b];
      buf_rec[b].log2p = rec_log2p[b];
      buf_rec[b].crc_poly = rec_poly[b];
      buf_rec[b].tag = rec_k[b][TAG_WIDTH-1:0];
      buf_rec[b].last_interleaved = 1'b1;
    end
  end

  htd_crc u_crc (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .ctrl_job_cfg              (job_cfg),
      .ctrl_job_start            (job_start),
      .ctrl_next_cfg             (job_cfg),
      .ctrl_next_setup           (next_setup),
      .ctrl_half_cfg             (half_cfg),
      .ctrl_half_start           (half_start),
      .ctrl_dp_flush             (dp_flush),
      .crc_ctrl_ready            (ready),
      .siso_out                  (siso_out),
      .crc_ctrl_result_valid     (result_valid),
      .crc_ctrl_pass             (result_pass),
      .ctrl_crc_final_valid      (final_valid),
      .ctrl_crc_final_buf        (final_buf),
      .ctrl_crc_final_second_pass(final_second_pass),
      .ext_buf_rec               (buf_rec),
      .crc_ext_hd_rd_valid       (rd_valid),
      .crc_ext_hd_rd_buf         (rd_buf),
      .crc_ext_hd_rd_addr        (rd_addr),
      .ext_hd_rd_even            (rd_even),
      .ext_hd_rd_odd             (rd_odd),
      .crc_out_valid             (crc_valid),
      .crc_out_pass              (crc_pass),
      .output_ext_release_valid  (release_valid),
      .output_ext_release_buf    (release_buf)
  );

endmodule
