`verilator_config

// One model per unit, shared by every node of the mesh, keeps the build small
no_inline -module "sr_label_engine"
no_inline -module "sr_reconfig"
