// 3D build of the router with the stock link, credit and APB types.
module sr_router_3d
  import sr_pkg::*;
#(
    localparam sr_cfg_t Cfg = SrCfg3d,
    localparam int unsigned NumNetPorts = 2 * Cfg.NumDims
) (
    input logic clk_i,
    input logic rst_ni,

    input sr_coords_t node_i,
    input sr_coords_t extent_i,

    input  logic         [NumNetPorts-1:0] link_up_i,
    input  sr_flit_t     [NumNetPorts-1:0] flit_i,
    output sr_flit_t     [NumNetPorts-1:0] flit_o,
    input  sr_credit_t   [NumNetPorts-1:0] credit_i,
    output sr_credit_t   [NumNetPorts-1:0] credit_o,
    input  sr_sideband_t [NumNetPorts-1:0] sideband_i,
    output sr_sideband_t [NumNetPorts-1:0] sideband_o,

    input  logic           [NumClasses-1:0] inject_valid_i,
    output logic           [NumClasses-1:0] inject_ready_o,
    input  sr_local_flit_t [NumClasses-1:0] inject_flit_i,
    output logic           [NumClasses-1:0] eject_valid_o,
    input  logic           [NumClasses-1:0] eject_ready_i,
    output sr_local_flit_t [NumClasses-1:0] eject_flit_o,
    output logic                            epoch_change_o,

    input  sr_apb_req_t apb_req_i,
    output sr_apb_rsp_t apb_rsp_o,
    output logic        irq_o
);

  sr_router #(
      .Cfg(Cfg)
  ) u_router (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .node_i        (node_i),
      .extent_i      (extent_i),
      .link_up_i     (link_up_i),
      .flit_i        (flit_i),
      .flit_o        (flit_o),
      .credit_i      (credit_i),
      .credit_o      (credit_o),
      .sideband_i    (sideband_i),
      .sideband_o    (sideband_o),
      .inject_valid_i(inject_valid_i),
      .inject_ready_o(inject_ready_o),
      .inject_flit_i (inject_flit_i),
      .eject_valid_o (eject_valid_o),
      .eject_ready_i (eject_ready_i),
      .eject_flit_o  (eject_flit_o),
      .epoch_change_o(epoch_change_o),
      .apb_req_i     (apb_req_i),
      .apb_rsp_o     (apb_rsp_o),
      .irq_o         (irq_o)
  );

endmodule
