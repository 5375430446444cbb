rtl/sr_pkg.sv
rtl/sr_ram_1r1w.sv
rtl/sr_fifo.sv
rtl/sr_arbiter.sv
rtl/sr_route_compute.sv
rtl/sr_input_buffer.sv
rtl/sr_input_vc.sv
rtl/sr_input_port.sv
rtl/sr_local_input.sv
rtl/sr_vc_alloc.sv
rtl/sr_sw_alloc.sv
rtl/sr_crossbar.sv
rtl/sr_output_port.sv
rtl/sr_local_output.sv
rtl/sr_label_engine.sv
rtl/sr_reconfig.sv
rtl/sr_regs.sv
rtl/sr_router.sv
