[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DSYNTHESIS sr_pkg.sv sr_fifo.sv sr_arbiter.sv sr_reconfig.sv fv_reconfig.sv --top fv_reconfig
prep -top fv_reconfig
async2sync

[files]
../../rtl/sr_pkg.sv
../../rtl/sr_fifo.sv
../../rtl/sr_arbiter.sv
../../rtl/sr_reconfig.sv
fv_reconfig.sv
