[tasks]
prove_3d dims3
prove_4d dims4

[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
dims3: read_slang -DSYNTHESIS sr_pkg.sv sr_arbiter.sv sr_vc_alloc.sv sr_sw_alloc.sv fv_alloc.sv --top fv_alloc -G NumDims=3
dims4: read_slang -DSYNTHESIS sr_pkg.sv sr_arbiter.sv sr_vc_alloc.sv sr_sw_alloc.sv fv_alloc.sv --top fv_alloc -G NumDims=4
prep -top fv_alloc
async2sync

[files]
../../rtl/sr_pkg.sv
../../rtl/sr_arbiter.sv
../../rtl/sr_vc_alloc.sv
../../rtl/sr_sw_alloc.sv
fv_alloc.sv
