[tasks]
prove
reach

[options]
prove: mode bmc
reach: mode cover
depth 34

[engines]
smtbmc yices

[script]
read_slang -D HTD_NUM_SISO=4 --top htd_perm_net_formal htd_pkg.sv htd_ram_1r1w.sv htd_xbar.sv htd_qpp_agu.sv htd_perm_net.sv htd_perm_net_formal.sv
prep -top htd_perm_net_formal

[files]
../../../rtl/htd_pkg.sv
../../../rtl/htd_ram_1r1w.sv
../../../rtl/htd_xbar.sv
../../../rtl/htd_qpp_agu.sv
../../../rtl/htd_perm_net.sv
htd_perm_net_formal.sv
