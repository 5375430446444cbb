[options]
mode bmc
depth 20

[engines]
smtbmc yices

[script]
read_slang -DSYNTHESIS sr_pkg.sv sr_output_port.sv fv_output_port.sv --top fv_output_port -G BufDepth=16
prep -top fv_output_port
async2sync

[files]
../../rtl/sr_pkg.sv
../../rtl/sr_output_port.sv
fv_output_port.sv
