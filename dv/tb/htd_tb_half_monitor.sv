// Reports the job and half configuration broadcasts to the testbench.

module htd_tb_half_monitor
  import htd_pkg::*;
(
    input logic      clk,
    input logic      ctrl_job_start,
    input job_cfg_t  ctrl_job_cfg,
    input logic      ctrl_half_start,
    input half_cfg_t ctrl_half_cfg
);

  import "DPI-C" function void htd_tb_job_cfg(
    input int start,
    input int slot,
    input int tag,
    input int k,
    input int f1,
    input int f2,
    input int crc_poly,
    input int iter_m1,
    input int stop_crc_en,
    input int stop_agree_en,
    input int scale_off,
    input int log2p,
    input int seg_len,
    input int last_step,
    input int side,
    input int hd_buf
  );
  import "DPI-C" function void htd_tb_half_cfg(
    input int start,
    input int half,
    input int interleaved,
    input int first_half,
    input int first_of_code,
    input int nii_sel
  );

  job_cfg_t  job_cfg_q;
  half_cfg_t half_cfg_q;

  // Report on every start pulse and on every change.
  always_ff @(posedge clk) begin
    job_cfg_q  <= ctrl_job_cfg;
    half_cfg_q <= ctrl_half_cfg;
    if (ctrl_job_start || (ctrl_job_cfg != job_cfg_q)) begin
      htd_tb_job_cfg(
          int'(ctrl_job_start), int'(ctrl_job_cfg.slot), int'(ctrl_job_cfg.desc.tag),
          int'(ctrl_job_cfg.desc.k), int'(ctrl_job_cfg.desc.f1), int'(ctrl_job_cfg.desc.f2),
          int'(ctrl_job_cfg.desc.crc_poly), int'(ctrl_job_cfg.desc.iter_m1),
          int'(ctrl_job_cfg.desc.stop_crc_en), int'(ctrl_job_cfg.desc.stop_agree_en),
          int'(ctrl_job_cfg.desc.scale_off), int'(ctrl_job_cfg.log2p), int'(ctrl_job_cfg.seg_len),
          int'(ctrl_job_cfg.last_step), int'(ctrl_job_cfg.side), int'(ctrl_job_cfg.hd_buf));
    end
    if (ctrl_half_start || (ctrl_half_cfg != half_cfg_q)) begin
      htd_tb_half_cfg(int'(ctrl_half_start), int'(ctrl_half_cfg.half),
                      int'(ctrl_half_cfg.interleaved), int'(ctrl_half_cfg.first_half),
                      int'(ctrl_half_cfg.first_of_code), int'(ctrl_half_cfg.nii_sel));
    end
  end

endmodule
