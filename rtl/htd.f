rtl/htd_pkg.sv
rtl/htd_regs_pkg.sv
rtl/htd_siso_pkg.sv
rtl/htd_reset_sync.sv
rtl/htd_ram_1rw.sv
rtl/htd_ram_1r1w.sv
rtl/htd_fifo.sv
rtl/htd_job_ring.sv
rtl/htd_regs.sv
rtl/htd_llr_walker.sv
rtl/htd_llr_place.sv
rtl/htd_llr_rows.sv
rtl/htd_chan_buf.sv
rtl/htd_llr_loader.sv
rtl/htd_iter_ctrl.sv
rtl/htd_qpp_agu.sv
rtl/htd_xbar.sv
rtl/htd_perm_net.sv
rtl/htd_siso_acs.sv
rtl/htd_siso_llr.sv
rtl/htd_tail_metric.sv
rtl/htd_nii_store.sv
rtl/htd_siso.sv
rtl/htd_siso_seq.sv
rtl/htd_siso_array.sv
rtl/htd_ext_mem.sv
rtl/htd_crc_mul_x.sv
rtl/htd_crc_gf_mul.sv
rtl/htd_crc_setup.sv
rtl/htd_crc_lane.sv
rtl/htd_crc_second_pass.sv
rtl/htd_crc.sv
rtl/htd_output.sv
rtl/htd_turbo_decoder.sv
