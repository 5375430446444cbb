`verilator_config

// One model per router build, shared by every instance of the mesh, and
// the netlist as one more block
hier_block -module "sr_router_3d"
hier_block -module "sr_router_4d"
hier_block -module "sr_router_3d_gate"
