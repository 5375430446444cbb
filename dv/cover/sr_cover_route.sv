// Route steps offered by a route computation, classified from its ports.
module sr_cover_route
  import sr_pkg::*;
#(
    parameter sr_cfg_t Cfg = SrCfg3d
) (
    input sr_coords_t node_i,
    input sr_coords_t extent_i,
    input sr_port_t   arrive_port_i,
    input logic       arrival_vc_i,
    input sr_coords_t dst_i,
    input sr_route_t  route_o
);

  localparam int unsigned NumDims = Cfg.NumDims;
  localparam int unsigned LastPlane = NumDims - 2;
  localparam int unsigned LastLd = plane_ld_dim(NumDims, 2'(LastPlane));
  localparam int unsigned LastHd = plane_hd_dim(NumDims, 2'(LastPlane));
  localparam int unsigned DimX = 0;
  localparam int unsigned DimY = 1;

  // OFFSETS

  int offset[NumDims];
  logic at_dst;

  always_comb begin
    at_dst = 1'b1;
    for (int unsigned d = 0; d < NumDims; d++) begin
      offset[d] = int'(dst_i[d]) - int'(node_i[d]);
      if (offset[d] != 0) at_dst = 1'b0;
    end
  end

  // STEP OF EACH CANDIDATE

  logic ld_hop;
  logic hd_hop;
  logic escape_first;  // E1, in a plane before the last
  logic escape_second;  // E2, hd+ in the last plane's inc network
  logic deroute_plus;
  logic deroute_minus;
  logic turn_back;  // deroute back up the arrival link at the ld = 0 face
  logic detour;  // top row detour, hd- in the plane before the last
  logic detour_return;  // hd+ back up the arrival link in the last plane
  logic hold;  // 4D, y- held back after an x hop on VC0
  logic sink;

  always_comb begin
    int unsigned plane_ld;
    int unsigned plane_hd;
    int unsigned dim;
    int          step;
    logic        last;

    plane_ld      = plane_ld_dim(NumDims, route_o.plane);
    plane_hd      = plane_hd_dim(NumDims, route_o.plane);
    last          = route_o.plane == 2'(LastPlane);
    ld_hop        = 1'b0;
    hd_hop        = 1'b0;
    escape_first  = 1'b0;
    escape_second = 1'b0;
    deroute_plus  = 1'b0;
    deroute_minus = 1'b0;
    turn_back     = 1'b0;
    detour        = 1'b0;
    detour_return = 1'b0;
    for (int unsigned i = 0; i < 2; i++) begin
      if (route_o.cand_valid[i] && route_o.cand_port[i] != PortLocal &&
          int'(route_o.cand_port[i]) <= 2 * int'(NumDims)) begin
        dim  = port_dim(route_o.cand_port[i]);
        step = port_is_minus(route_o.cand_port[i]) ? -1 : 1;

        if (dim == plane_ld && offset[dim] * step > 0) ld_hop = 1'b1;
        if (dim == plane_hd && offset[dim] * step > 0) hd_hop = 1'b1;

        if (dim == plane_hd && offset[dim] == 0 && offset[plane_ld] != 0) begin
          if (!last) escape_first = 1'b1;
          else if (route_o.net == NetInc && step > 0) escape_second = 1'b1;
        end

        if (last && dim == plane_ld && offset[plane_ld] == 0 && offset[plane_hd] != 0) begin
          if (step > 0) deroute_plus = 1'b1;
          else deroute_minus = 1'b1;
          if (step > 0 && node_i[dim] == '0 && route_o.cand_port[i] == arrive_port_i)
            turn_back = 1'b1;
        end

        if (route_o.plane == 2'(LastPlane - 1) && route_o.net == NetDec && dim == LastHd &&
            step < 0 && offset[LastHd] == 0 && offset[plane_ld] == 0 &&
            node_i[LastHd] == extent_i[LastHd] && offset[LastLd] != 0)
          detour = 1'b1;

        if (last && route_o.net == NetInc && dim == LastHd && step > 0 &&
            route_o.cand_port[i] == arrive_port_i)
          detour_return = 1'b1;
      end
    end

    hold = (NumDims == 4) && (arrive_port_i == dim_port(DimX, 1'b0) ||
        arrive_port_i == dim_port(DimX, 1'b1)) && !arrival_vc_i && offset[DimY] < 0 &&
        route_o.plane == 2'd1 && route_o.net == NetInc && route_o.cand_valid[0];
    sink = route_o.sink && !at_dst;
  end

  // COVER POINTS

  always_comb begin
    RouteLdHop : cover (ld_hop);
    RouteHdHop : cover (hd_hop);
    RouteDeroutePlus : cover (deroute_plus);
    RouteDerouteMinus : cover (deroute_minus);
    RouteTurnBack : cover (turn_back);
    RouteEscapeFirst : cover (escape_first);
    RouteEscapeSecond : cover (escape_second);
    RouteDetour : cover (detour);
    RouteDetourReturn : cover (detour_return);
    if (NumDims == 4) begin
      RouteHold4d : cover (hold);
    end
    RouteSink : cover (sink);
  end

endmodule

bind sr_route_compute sr_cover_route #(
    .Cfg(Cfg)
) u_cover_route (
    .node_i       (node_i),
    .extent_i     (extent_i),
    .arrive_port_i(arrive_port_i),
    .arrival_vc_i (arrival_vc_i),
    .dst_i        (dst_i),
    .route_o      (route_o)
);
