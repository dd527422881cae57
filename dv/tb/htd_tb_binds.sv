bind htd_ext_mem htd_tb_ext_monitor u_tb_ext_monitor (
    .clk          (clk),
    .ctrl_dp_flush(ctrl_dp_flush),
    .perm_ext_wr  (perm_ext_wr)
);

bind htd_iter_ctrl htd_tb_half_monitor u_tb_half_monitor (
    .clk            (clk),
    .ctrl_job_start (ctrl_job_start),
    .ctrl_job_cfg   (ctrl_job_cfg),
    .ctrl_half_start(ctrl_half_start),
    .ctrl_half_cfg  (ctrl_half_cfg)
);

bind htd_perm_net htd_tb_siso_monitor u_tb_siso_monitor (
    .clk           (clk),
    .ctrl_dp_flush (ctrl_dp_flush),
    .issue_valid   (agu_issue.valid),
    .input_valid   (perm_siso_rd.valid),
    .input_last    (perm_siso_rd.last),
    .output_valid  (siso_out.valid),
    .output_last   (siso_out.last),
    .output_win_end(siso_out.win_end)
);
