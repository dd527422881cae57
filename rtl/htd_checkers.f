rtl/checkers/htd_iter_ctrl_checker.sv
rtl/checkers/htd_iter_ctrl_bind.sv
rtl/checkers/htd_ext_mem_checker.sv
rtl/checkers/htd_ext_mem_bind.sv
rtl/checkers/htd_output_checker.sv
rtl/checkers/htd_output_bind.sv
rtl/checkers/htd_llr_loader_checker.sv
rtl/checkers/htd_llr_loader_bind.sv
rtl/checkers/htd_crc_checker.sv
rtl/checkers/htd_crc_bind.sv
rtl/checkers/htd_qpp_agu_checker.sv
rtl/checkers/htd_qpp_agu_bind.sv
rtl/checkers/htd_perm_net_checker.sv
rtl/checkers/htd_perm_net_bind.sv
rtl/checkers/htd_siso_array_checker.sv
rtl/checkers/htd_siso_array_bind.sv
rtl/checkers/htd_regs_checker.sv
rtl/checkers/htd_regs_bind.sv
rtl/checkers/htd_job_ring_checker.sv
rtl/checkers/htd_job_ring_bind.sv
