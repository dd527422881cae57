[tasks]
prove
fifo
cover

[options]
prove: mode prove
prove: depth 6
fifo: mode prove
fifo: depth 6
cover: mode cover
cover: depth 20

[engines]
smtbmc yices

[script]
prove: read_slang --top htd_regs htd_pkg.sv htd_regs_pkg.sv htd_fifo.sv htd_job_ring.sv htd_regs.sv htd_regs_queue_props.sv htd_regs_queue_bind.sv
fifo: read_slang -D HTD_QUEUE_THROUGH_FIFO --top htd_regs htd_pkg.sv htd_regs_pkg.sv htd_fifo.sv htd_job_ring.sv htd_regs.sv htd_regs_queue_props.sv htd_regs_queue_bind.sv
cover: read_slang -D HTD_QUEUE_THROUGH_FIFO --top htd_regs htd_pkg.sv htd_regs_pkg.sv htd_fifo.sv htd_job_ring.sv htd_regs.sv htd_regs_queue_props.sv htd_regs_queue_bind.sv
prep -top htd_regs
setundef -undriven -anyseq

[files]
../../../rtl/htd_pkg.sv
../../../rtl/htd_regs_pkg.sv
../../../rtl/htd_fifo.sv
../../../rtl/htd_job_ring.sv
../../../rtl/htd_regs.sv
htd_regs_queue_props.sv
htd_regs_queue_bind.sv
