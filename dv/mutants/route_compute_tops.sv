// Build tops of the route computation for the equivalence proofs of mutants.
module route_compute_3d
  import sr_pkg::*;
(
    input  sr_coords_t                 node_i,
    input  sr_coords_t                 extent_i,
    input  sr_port_t                   arrive_port_i,
    input  logic                       arrival_vc_i,
    input  logic                       fresh_i,
    input  sr_coords_t                 dst_i,
    input  logic       [1:0]           plane_i,
    input  sr_net_e                    net_i,
    input  logic                       ordered_i,
    input  logic                       suspect_i,
    input  logic [MaxSubnets-1:0][3:0] usable_i,
    input  logic [MaxNetPorts-1:0]     alive_i,
    output sr_route_t                  route_o
);

  sr_route_compute #(
      .Cfg(SrCfg3d)
  ) u_route_compute (.*);

endmodule

module route_compute_4d
  import sr_pkg::*;
(
    input  sr_coords_t                 node_i,
    input  sr_coords_t                 extent_i,
    input  sr_port_t                   arrive_port_i,
    input  logic                       arrival_vc_i,
    input  logic                       fresh_i,
    input  sr_coords_t                 dst_i,
    input  logic       [1:0]           plane_i,
    input  sr_net_e                    net_i,
    input  logic                       ordered_i,
    input  logic                       suspect_i,
    input  logic [MaxSubnets-1:0][3:0] usable_i,
    input  logic [MaxNetPorts-1:0]     alive_i,
    output sr_route_t                  route_o
);

  sr_route_compute #(
      .Cfg(SrCfg4d)
  ) u_route_compute (.*);

endmodule
