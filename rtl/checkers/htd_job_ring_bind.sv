bind htd_job_ring htd_job_ring_checker u_job_ring_checker (
    .clk                  (clk),
    .rst_n                (rst_n),
    .apb_ring_push_valid  (apb_ring_push_valid),
    .apb_ring_push_desc   (apb_ring_push_desc),
    .loader_ring_read_slot(loader_ring_read_slot),
    .ring_loader_cur      (ring_loader_cur),
    .ring_loader_next     (ring_loader_next),
    .loader_ring_job_slot (loader_ring_job_slot),
    .ring_ctrl_next       (ring_ctrl_next),
    .head_q               (head_q),
    .tail_q               (tail_q),
    .slot_desc_q          (slot_desc_q),
    .slot_geom_q          (slot_geom_q)
);
