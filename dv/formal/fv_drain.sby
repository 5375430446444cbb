[tasks]
grant16 g16
grant64 g64

[options]
mode prove
g16: depth 32
g64: depth 80

[engines]
smtbmc yices

[script]
g16: read_slang -DSYNTHESIS sr_pkg.sv sr_input_vc.sv fv_drain.sv --top fv_drain -G GrantBound=16
g64: read_slang -DSYNTHESIS sr_pkg.sv sr_input_vc.sv fv_drain.sv --top fv_drain -G GrantBound=64
prep -top fv_drain
async2sync

[files]
../../rtl/sr_pkg.sv
../../rtl/sr_input_vc.sv
fv_drain.sv
