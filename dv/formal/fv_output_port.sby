[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
read_slang -DSYNTHESIS sr_pkg.sv sr_output_port.sv fv_output_port.sv --top fv_output_port
prep -top fv_output_port
async2sync

[files]
../../rtl/sr_pkg.sv
../../rtl/sr_output_port.sv
fv_output_port.sv
