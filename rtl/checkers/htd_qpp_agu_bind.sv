bind htd_qpp_agu htd_qpp_agu_checker u_qpp_agu_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .ctrl_job_cfg   (ctrl_job_cfg),
    .ctrl_job_start (ctrl_job_start),
    .ctrl_half_cfg  (ctrl_half_cfg),
    .ctrl_half_start(ctrl_half_start),
    .ctrl_dp_flush  (ctrl_dp_flush),
    .agu_ctrl_ready (agu_ctrl_ready),
    .agu_issue      (agu_issue)
);
