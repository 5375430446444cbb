// Register block of the 3D build as a layout top.
module sr_pnr_regs
  import sr_pkg::*;
#(
    localparam sr_cfg_t     Cfg         = SrCfg3d,
    localparam int unsigned NumNetPorts = 2 * Cfg.NumDims
) (
    input logic clk_i,
    input logic rst_ni,

    input  sr_apb_req_t apb_req_i,
    output sr_apb_rsp_t apb_rsp_o,
    output logic        irq_o,

    input sr_coords_t                   node_i,
    input sr_coords_t                   extent_i,
    input logic       [NumNetPorts-1:0] link_up_i,
    input logic       [NumNetPorts-1:0] flit_in_i,
    input logic       [NumNetPorts-1:0] flit_out_i,

    output sr_ctrl_cmd_t    cmd_o,
    input  sr_ctrl_status_t status_i
);

  sr_regs #(
      .Cfg      (Cfg),
      .apb_req_t(sr_apb_req_t),
      .apb_rsp_t(sr_apb_rsp_t)
  ) u_regs (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .apb_req_i (apb_req_i),
      .apb_rsp_o (apb_rsp_o),
      .irq_o     (irq_o),
      .node_i    (node_i),
      .extent_i  (extent_i),
      .link_up_i (link_up_i),
      .flit_in_i (flit_in_i),
      .flit_out_i(flit_out_i),
      .cmd_o     (cmd_o),
      .status_i  (status_i)
  );

endmodule
