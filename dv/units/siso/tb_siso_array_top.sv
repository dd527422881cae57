// Flat-port testbench wrapper around the SISO array.

module tb_siso_array_top
  import htd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // JOB AND HALF
    input logic        job_start,
    input log2p_t      log2p,
    input step_t       last_step,
    input blk_len_t    seg_len,
    input blk_len_t    k,
    input logic        scale_off,
    input logic        half_start,
    input half_count_t half,
    input logic        interleaved,
    input logic        first_half,
    input logic        first_of_code,
    input logic        nii_sel,
    input logic        flush,

    // STEP INPUT
    input logic                                 rd_valid,
    input logic                                 rd_last,
    input step_t                                rd_step,
    input logic  [ NUM_SISO-1:0][LLR_WIDTH-1:0] rd_sys_even,
    input logic  [ NUM_SISO-1:0][LLR_WIDTH-1:0] rd_sys_odd,
    input logic  [ NUM_SISO-1:0][EXT_WIDTH-1:0] rd_ext_even,
    input logic  [ NUM_SISO-1:0][EXT_WIDTH-1:0] rd_ext_odd,
    input logic  [ NUM_SISO-1:0]                rd_hard_even,
    input logic  [ NUM_SISO-1:0]                rd_hard_odd,
    input logic  [ NUM_SISO-1:0][LLR_WIDTH-1:0] chan_sys_even,
    input logic  [ NUM_SISO-1:0][LLR_WIDTH-1:0] chan_sys_odd,
    input logic  [ NUM_SISO-1:0][LLR_WIDTH-1:0] chan_par_even,
    input logic  [ NUM_SISO-1:0][LLR_WIDTH-1:0] chan_par_odd,
    input logic  [TAIL_LLRS-1:0][LLR_WIDTH-1:0] tail,

    // OUTPUT
    output logic                                out_valid,
    output logic                                out_last,
    output step_t                               out_step,
    output logic                                out_win_end,
    output logic  [NUM_SISO-1:0][LLR_WIDTH-1:0] out_sys_even,
    output logic  [NUM_SISO-1:0][LLR_WIDTH-1:0] out_sys_odd,
    output logic  [NUM_SISO-1:0][EXT_WIDTH-1:0] out_ext_even,
    output logic  [NUM_SISO-1:0][EXT_WIDTH-1:0] out_ext_odd,
    output logic  [NUM_SISO-1:0]                out_hard_even,
    output logic  [NUM_SISO-1:0]                out_hard_odd,
    output logic  [NUM_SISO-1:0]                out_old_hard_even,
    output logic  [NUM_SISO-1:0]                out_old_hard_odd,
    output logic                                busy
);

  job_cfg_t ctrl_job_cfg;
  half_cfg_t ctrl_half_cfg;
  lane_read_t perm_siso_rd;
  chan_pair_t [NUM_SISO-1:0] loader_siso_chan;
  llr_t [TAIL_LLRS-1:0] loader_siso_tail;
  siso_out_t siso_out;

  // STRUCT ASSEMBLY
  always_comb begin
    ctrl_job_cfg = '0;
    ctrl_job_cfg.desc.k = k;
    ctrl_job_cfg.desc.scale_off = scale_off;
    ctrl_job_cfg.log2p = log2p;
    ctrl_job_cfg.seg_len = seg_len;
    ctrl_job_cfg.last_step = last_step;

    ctrl_half_cfg.half = half;
    ctrl_half_cfg.interleaved = interleaved;
    ctrl_half_cfg.first_half = first_half;
    ctrl_half_cfg.first_of_code = first_of_code;
    ctrl_half_cfg.nii_sel = nii_sel;

    perm_siso_rd.valid = rd_valid;
    perm_siso_rd.last = rd_last;
    perm_siso_rd.step = rd_step;
    for (int unsigned lane = 0; lane < NUM_SISO; lane++) begin
      perm_siso_rd.lane[lane].even.sys = rd_sys_even[lane];
      perm_siso_rd.lane[lane].even.ext = rd_ext_even[lane];
      perm_siso_rd.lane[lane].even.hard = rd_hard_even[lane];
      perm_siso_rd.lane[lane].odd.sys = rd_sys_odd[lane];
      perm_siso_rd.lane[lane].odd.ext = rd_ext_odd[lane];
      perm_siso_rd.lane[lane].odd.hard = rd_hard_odd[lane];
      loader_siso_chan[lane].sys_even = chan_sys_even[lane];
      loader_siso_chan[lane].sys_odd = chan_sys_odd[lane];
      loader_siso_chan[lane].par_even = chan_par_even[lane];
      loader_siso_chan[lane].par_odd = chan_par_odd[lane];
    end
    loader_siso_tail = tail;
  end

  htd_siso_array u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .ctrl_job_cfg    (ctrl_job_cfg),
      .ctrl_job_start  (job_start),
      .ctrl_half_cfg   (ctrl_half_cfg),
      .ctrl_half_start (half_start),
      .ctrl_dp_flush   (flush),
      .perm_siso_rd    (perm_siso_rd),
      .loader_siso_chan(loader_siso_chan),
      .loader_siso_tail(loader_siso_tail),
      .siso_out        (siso_out),
      .siso_busy       (busy)
  );

  // OUTPUT SPLIT
  always_comb begin
    out_valid = siso_out.valid;
    out_last = siso_out.last;
    out_step = siso_out.step;
    out_win_end = siso_out.win_end;
    for (int unsigned lane = 0; lane < NUM_SISO; lane++) begin
      out_sys_even[lane] = siso_out.lane[lane].even.sys;
      out_sys_odd[lane] = siso_out.lane[lane].odd.sys;
      out_ext_even[lane] = siso_out.lane[lane].even.ext;
      out_ext_odd[lane] = siso_out.lane[lane].odd.ext;
      out_hard_even[lane] = siso_out.lane[lane].even.hard;
      out_hard_odd[lane] = siso_out.lane[lane].odd.hard;
      out_old_hard_even[lane] = siso_out.lane[lane].old_hard_even;
      out_old_hard_odd[lane] = siso_out.lane[lane].old_hard_odd;
    end
  end

endmodule
