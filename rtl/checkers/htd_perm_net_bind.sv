bind htd_perm_net htd_perm_net_checker u_perm_net_checker (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .ctrl_dp_flush         (ctrl_dp_flush),
    .agu_issue             (agu_issue),
    .ext_perm_rd_even      (ext_perm_rd_even),
    .ext_perm_rd_odd       (ext_perm_rd_odd),
    .perm_siso_rd          (perm_siso_rd),
    .siso_out              (siso_out),
    .perm_ext_wr           (perm_ext_wr),
    .route_rd_valid        (wb_valid_s1),
    .route_rd_step         (route_rd_entry.step),
    .route_rd_expected_step(wb_step_s1)
);
