bind htd_job_ring htd_job_ring_checker u_job_ring_checker (
    .clk                  (clk),
    .rst_n                (rst_n),
    .apb_ring_push_valid  (apb_ring_push_valid),
    .apb_ring_push_desc   (apb_ring_push_desc),
    .loader_regs_read_slot(loader_regs_read_slot),
    .regs_loader_cur      (regs_loader_cur),
    .regs_loader_next     (regs_loader_next),
    .loader_regs_job_slot (loader_regs_job_slot),
    .regs_ctrl_next       (regs_ctrl_next),
    .head_q               (head_q),
    .tail_q               (tail_q),
    .slot_desc_q          (slot_desc_q),
    .slot_geom_q          (slot_geom_q)
);
