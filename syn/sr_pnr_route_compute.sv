// Route computation of the 3D build as a layout top.
module sr_pnr_route_compute
  import sr_pkg::*;
#(
    localparam sr_cfg_t Cfg = SrCfg3d
) (
    input  sr_coords_t                        node_i,
    input  sr_coords_t                        extent_i,
    input  sr_port_t                          arrive_port_i,
    input  logic                              arrival_vc_i,
    input  logic                              fresh_i,
    input  sr_coords_t                        dst_i,
    input  logic       [            1:0]      plane_i,
    input  sr_net_e                           net_i,
    input  logic                              ordered_i,
    input  logic                              suspect_i,
    input  logic       [ MaxSubnets-1:0][3:0] usable_i,
    input  logic       [MaxNetPorts-1:0]      alive_i,
    output sr_route_t                         route_o
);

  sr_route_compute #(
      .Cfg(Cfg)
  ) u_route_compute (
      .node_i       (node_i),
      .extent_i     (extent_i),
      .arrive_port_i(arrive_port_i),
      .arrival_vc_i (arrival_vc_i),
      .fresh_i      (fresh_i),
      .dst_i        (dst_i),
      .plane_i      (plane_i),
      .net_i        (net_i),
      .ordered_i    (ordered_i),
      .suspect_i    (suspect_i),
      .usable_i     (usable_i),
      .alive_i      (alive_i),
      .route_o      (route_o)
  );

endmodule
