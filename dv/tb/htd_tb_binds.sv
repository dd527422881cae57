bind htd_ext_mem htd_tb_ext_monitor u_tb_ext_monitor (
    .clk        (clk),
    .perm_ext_wr(perm_ext_wr)
);

bind htd_iter_ctrl htd_tb_half_monitor u_tb_half_monitor (
    .clk            (clk),
    .ctrl_job_start (ctrl_job_start),
    .ctrl_job_cfg   (ctrl_job_cfg),
    .ctrl_half_start(ctrl_half_start),
    .ctrl_half_cfg  (ctrl_half_cfg)
);
