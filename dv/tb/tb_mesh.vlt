`verilator_config

// One model per router build, shared by every instance of the mesh
hier_block -module "sr_router_3d"
hier_block -module "sr_router_4d"
