// Checker bind for the output unit.

bind htd_output htd_output_checker u_output_checker (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .hard_tvalid             (hard_tvalid),
    .hard_tready             (hard_tready),
    .hard_tdata              (hard_tdata),
    .hard_tuser              (hard_tuser),
    .hard_tlast              (hard_tlast),
    .ext_buf_state           (ext_buf_state),
    .ext_buf_rec             (ext_buf_rec),
    .output_ext_hd_rd_valid  (output_ext_hd_rd_valid),
    .output_ext_hd_rd_buf    (output_ext_hd_rd_buf),
    .output_ext_hd_rd_addr   (output_ext_hd_rd_addr),
    .ext_output_hd_gnt       (ext_output_hd_gnt),
    .ext_hd_rd_even          (ext_hd_rd_even),
    .ext_hd_rd_odd           (ext_hd_rd_odd),
    .crc_out_valid           (crc_out_valid),
    .crc_out_pass            (crc_out_pass),
    .output_ext_release_valid(output_ext_release_valid),
    .output_ext_release_buf  (output_ext_release_buf),
    .output_ring_finish_valid(output_ring_finish_valid),
    .output_ring_finish      (output_ring_finish),
    .chunk_push_valid        (chunk_valid_q),
    .chunk_push_ready        (fifo_push_ready)
);
