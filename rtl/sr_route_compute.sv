// Planar-adaptive route of a packet at one router, computed combinationally.
module sr_route_compute
  import sr_pkg::*;
#(
    parameter sr_cfg_t Cfg = SrCfg3d
) (
    input sr_coords_t node_i,  // router the route is for
    input sr_coords_t extent_i,  // highest coordinate per dimension
    input sr_port_t arrive_port_i,  // PortLocal when injected
    input logic fresh_i,  // plane and network chosen from scratch
    input sr_coords_t dst_i,
    input logic [1:0] plane_i,  // plane and network before node_i
    input sr_net_e net_i,
    input logic ordered_i,
    input logic suspect_i,  // suspect flag before node_i, 0 when fresh
    input logic [MaxSubnets-1:0][3:0] usable_i,  // node_i's advertised usable masks
    input logic [MaxNetPorts-1:0] alive_i,  // node_i's advertised alive mask
    output sr_route_t route_o
);

  localparam int unsigned NumDims = Cfg.NumDims;
  localparam int unsigned NumNetPorts = 2 * NumDims;
  localparam int unsigned NumPlanes = NumDims - 1;
  localparam int unsigned NumSubnets = 2 * NumPlanes;
  localparam int unsigned LastPlane = NumPlanes - 1;
  localparam int unsigned OffsetWidth = CoordWidth + 1;

  localparam int unsigned DimX = 0;
  localparam int unsigned DimY = 1;
  localparam int unsigned DimZ = 2;

  // OFFSETS AND EDGES

  logic [NumDims-1:0][OffsetWidth-1:0] offset;
  logic [NumDims-1:0]                  off_pos;
  logic [NumDims-1:0]                  off_neg;
  logic [NumDims-1:0]                  off_zero;
  logic [NumDims-1:0]                  off_unit;  // offset is +1 or -1
  logic [NumDims-1:0]                  others_zero;  // every other offset is zero
  logic [NumDims-1:0]                  has_plus;  // neighbor inside the mesh
  logic [NumDims-1:0]                  has_minus;
  logic                                at_dst;

  for (genvar d = 0; d < NumDims; d++) begin : g_dim
    assign offset[d]      = {1'b0, dst_i[d]} - {1'b0, node_i[d]};
    assign off_zero[d]    = dst_i[d] == node_i[d];
    assign off_pos[d]     = dst_i[d] > node_i[d];
    assign off_neg[d]     = dst_i[d] < node_i[d];
    assign off_unit[d]    = (offset[d] == OffsetWidth'(1)) || (offset[d] == '1);
    assign others_zero[d] = &(off_zero | (NumDims'(1) << d));
    assign has_plus[d]    = node_i[d] < extent_i[d];
    assign has_minus[d]   = node_i[d] != '0;
  end

  assign at_dst = &off_zero;

  // NETWORK PORTS

  logic [NumNetPorts-1:0] port_open;  // exists and is not the arrival port
  logic [NumNetPorts-1:0] port_dst;  // neighbor on the port is the destination
  logic [NumNetPorts-1:0] reach_dst;
  logic                   dst_dead;

  for (genvar n = 0; n < NumNetPorts; n++) begin : g_port
    localparam int unsigned Dim = n / 2;
    localparam bit Minus = (n % 2) == 1;

    logic in_mesh;
    logic toward;

    assign in_mesh      = Minus ? has_minus[Dim] : has_plus[Dim];
    assign toward       = Minus ? off_neg[Dim] : off_pos[Dim];
    assign port_open[n] = in_mesh & (arrive_port_i != sr_port_t'(n + 1));
    assign port_dst[n]  = others_zero[Dim] & off_unit[Dim] & toward;
  end

  assign reach_dst = port_dst & alive_i[NumNetPorts-1:0];
  assign dst_dead  = |(port_dst & ~alive_i[NumNetPorts-1:0]);

  // USABLE HOPS PER SUBNETWORK

  logic [NumSubnets-1:0][3:0] hop_ok;

  for (genvar s = 0; s < NumSubnets; s++) begin : g_hop
    localparam int unsigned Ld = plane_ld_dim(NumDims, 2'(s / 2));
    localparam int unsigned Hd = plane_hd_dim(NumDims, 2'(s / 2));
    localparam int unsigned LdPlusIndex = 2 * Ld;
    localparam int unsigned LdMinusIndex = 2 * Ld + 1;
    localparam int unsigned HdPlusIndex = 2 * Hd;
    localparam int unsigned HdMinusIndex = 2 * Hd + 1;

    assign hop_ok[s][UsableLdPlus] = port_open[LdPlusIndex] &
        (usable_i[s][UsableLdPlus] | reach_dst[LdPlusIndex]);
    assign hop_ok[s][UsableLdMinus] = port_open[LdMinusIndex] &
        (usable_i[s][UsableLdMinus] | reach_dst[LdMinusIndex]);
    assign hop_ok[s][UsableHdPlus] = port_open[HdPlusIndex] &
        (usable_i[s][UsableHdPlus] | reach_dst[HdPlusIndex]);
    assign hop_ok[s][UsableHdMinus] = port_open[HdMinusIndex] &
        (usable_i[s][UsableHdMinus] | reach_dst[HdMinusIndex]);
  end

  // PLANE

  logic                 first_plane_start;
  logic                 y_remainder;
  logic                 stay_first;
  logic [NumPlanes-1:0] in_plane;

  assign first_plane_start = fresh_i | (plane_i == 2'd0);

  // A y-only remainder finishes in P0 when it runs with the network and its y hop is usable
  assign y_remainder = others_zero[DimY] & ~off_zero[DimY] &
      ((off_pos[DimY] & hop_ok[0][UsableHdPlus] & (fresh_i | (net_i == NetInc))) |
       (off_neg[DimY] & hop_ok[1][UsableHdMinus] & (fresh_i | (net_i == NetDec))));

  assign stay_first = ~off_zero[DimX] | y_remainder;
  assign in_plane[0] = first_plane_start & stay_first;

  if (NumDims == 3) begin : g_plane_3d
    assign in_plane[1] = ~in_plane[0];
  end else begin : g_plane_4d
    assign in_plane[1] = ~in_plane[0] & (fresh_i | (plane_i <= 2'd1)) & ~off_zero[DimY];
    assign in_plane[2] = ~in_plane[0] & ~in_plane[1];
  end

  // NETWORK

  logic [ NumPlanes-1:0] net_dec;
  logic [NumSubnets-1:0] subnet_sel;

  for (genvar p = 0; p < NumPlanes; p++) begin : g_net
    localparam int unsigned Hd = plane_hd_dim(NumDims, 2'(p));
    localparam bit Last = p == LastPlane;

    logic entering;
    logic enter_dec;
    logic stay_dec;
    logic from_escape;

    if (p == 0) begin : g_first
      assign entering = fresh_i;
    end else begin : g_later
      assign entering = fresh_i | (plane_i < 2'(p));
    end

    // With no hd offset, take the network whose escape exists here
    assign enter_dec = off_neg[Hd] | from_escape |
        (off_zero[Hd] & (Last ? ~has_plus[Hd] : has_minus[Hd]));

    // A 4D packet leaving P0 inc with a negative y offset came through escape E1
    if (NumDims == 4 && p == 1) begin : g_e1
      assign from_escape = ~fresh_i & (plane_i == 2'd0) & (net_i == NetInc) & off_neg[DimY];
    end else begin : g_no_e1
      assign from_escape = 1'b0;
    end

    // The last plane's inc network with a negative hd offset came through escape E2
    assign stay_dec = (net_i == NetDec) | (Last & off_neg[Hd]);

    assign net_dec[p] = entering ? enter_dec : stay_dec;
    assign subnet_sel[2*p] = in_plane[p] & ~net_dec[p];
    assign subnet_sel[2*p+1] = in_plane[p] & net_dec[p];
  end

  // CANDIDATES PER SUBNETWORK

  logic     [NumSubnets-1:0][1:0] sub_valid;
  sr_port_t [NumSubnets-1:0][1:0] sub_port;
  logic     [NumSubnets-1:0]      sub_equal;

  for (genvar s = 0; s < NumSubnets; s++) begin : g_subnet
    localparam int unsigned Plane = s / 2;
    localparam bit Dec = (s % 2) == 1;
    localparam bit Last = Plane == LastPlane;
    localparam int unsigned Ld = plane_ld_dim(NumDims, 2'(Plane));
    localparam int unsigned Hd = plane_hd_dim(NumDims, 2'(Plane));
    localparam sr_port_t LdPlus = dim_port(Ld, 1'b0);
    localparam sr_port_t LdMinus = dim_port(Ld, 1'b1);
    localparam sr_port_t HdPort = dim_port(Hd, Dec);
    localparam int unsigned HdBit = Dec ? UsableHdMinus : UsableHdPlus;
    localparam bit ZGate = (NumDims == 4) && (Plane == 0) && !Dec;  // inc needs off[z] <= 0

    logic     ld_hop;
    logic     hd_hop;
    logic     ld_ok;
    logic     hd_ok;
    logic     escape_allowed;
    logic     escape_next;
    logic     hd_offer;
    logic     escape_ok;
    logic     deroute;
    logic     deroute_plus;
    logic     deroute_minus;
    sr_port_t ld_port;

    // Minimal hops
    assign ld_hop = ~off_zero[Ld];
    assign hd_hop = Dec ? off_neg[Hd] : off_pos[Hd];
    assign ld_port = off_neg[Ld] ? LdMinus : LdPlus;
    assign ld_ok = (off_pos[Ld] & hop_ok[s][UsableLdPlus]) |
        (off_neg[Ld] & hop_ok[s][UsableLdMinus]);
    assign hd_ok = hd_hop & hop_ok[s][HdBit];

    // Escape in this plane and network, here or at the node the hd hop leads to
    if (Dec) begin : g_dec_escape
      assign escape_allowed = !Last;
      assign escape_next    = !Last && (dst_i[Hd] != '0);
    end else if (ZGate) begin : g_inc_escape_z
      assign escape_allowed = ~off_pos[DimZ];
      assign escape_next    = (dst_i[Hd] < extent_i[Hd]) & ~off_pos[DimZ];
    end else begin : g_inc_escape
      assign escape_allowed = 1'b1;
      assign escape_next    = dst_i[Hd] < extent_i[Hd];
    end

    // Guard and the last plane's dec rule, both hops present
    assign hd_offer = hd_ok & (~off_unit[Hd] | ~ld_ok | escape_next) & ~(Last & Dec & ld_ok);

    assign escape_ok = ld_hop & ~hd_hop & ~ld_ok & off_zero[Hd] & escape_allowed & hop_ok[s][HdBit];

    // Deroute in the last plane when only a blocked hd hop remains
    assign deroute_plus = Last & ~ld_hop & hd_hop & ~hd_ok & hop_ok[s][UsableLdPlus];
    assign deroute_minus = Last & ~ld_hop & hd_hop & ~hd_ok & hop_ok[s][UsableLdMinus];
    assign deroute = deroute_plus | deroute_minus;

    // Selection
    assign sub_valid[s][0] = ld_ok | hd_ok | escape_ok | deroute;
    assign sub_valid[s][1] = (ld_ok & hd_offer) | (deroute_plus & deroute_minus);
    assign sub_port[s][0] = ld_ok ? ld_port : deroute ? (deroute_plus ? LdPlus : LdMinus) : HdPort;
    assign sub_port[s][1] = ld_ok ? HdPort : LdMinus;
    assign sub_equal[s] = (Last && !Dec) | deroute;
  end

  // SUBNETWORK SELECT

  logic     [1:0] pick_valid;
  sr_port_t [1:0] pick_port;
  logic           pick_equal;
  logic     [1:0] pick_plane;
  logic           pick_dec;

  always_comb begin
    pick_valid = '0;
    pick_port  = '0;
    pick_equal = 1'b0;
    pick_plane = '0;
    pick_dec   = 1'b0;
    for (int unsigned s = 0; s < NumSubnets; s++) begin
      pick_valid |= sub_valid[s] & {2{subnet_sel[s]}};
      pick_port[0] |= sub_port[s][0] & {PortWidth{subnet_sel[s]}};
      pick_port[1] |= sub_port[s][1] & {PortWidth{subnet_sel[s]}};
      pick_equal |= sub_equal[s] & subnet_sel[s];
    end
    for (int unsigned p = 1; p < NumPlanes; p++) begin
      pick_plane |= 2'(p) & {2{in_plane[p]}};
    end
    for (int unsigned p = 0; p < NumPlanes; p++) begin
      pick_dec |= net_dec[p] & in_plane[p];
    end
  end

  // SUSPECT DESTINATION

  logic suspect_before;
  logic dst_failed;

  assign suspect_before = suspect_i & ~fresh_i;

  // The first dead sighting of the destination only marks the packet, the second sinks it
  assign dst_failed = dst_dead & suspect_before;

  // ROUTE

  logic second;

  assign second = pick_valid[1] & ~ordered_i;

  always_comb begin
    route_o         = '0;
    route_o.suspect = suspect_before | dst_dead;
    if (at_dst) begin
      route_o.plane      = fresh_i ? 2'd0 : plane_i;
      route_o.net        = fresh_i ? NetInc : net_i;
      route_o.cand_valid = 2'b01;
    end else begin
      route_o.plane = pick_plane;
      route_o.net   = sr_net_e'(pick_dec);
      if (dst_failed || !pick_valid[0]) begin
        route_o.sink = 1'b1;
      end else begin
        route_o.cand_valid   = {second, 1'b1};
        route_o.cand_port[0] = pick_port[0];
        route_o.cand_port[1] = second ? pick_port[1] : PortLocal;
        route_o.equal        = second & pick_equal;
      end
    end
  end

  // UNUSED INPUTS

  if (NumDims < MaxDims) begin : g_unused
    logic unused_bits;
    assign unused_bits = ^{node_i[MaxDims-1:NumDims], extent_i[MaxDims-1:NumDims],
        dst_i[MaxDims-1:NumDims], usable_i[MaxSubnets-1:NumSubnets],
        alive_i[MaxNetPorts-1:NumNetPorts]};
  end

  // ASSERTIONS

`ifndef SYNTHESIS
  always_comb begin
    assert (route_o.cand_valid != 2'b10);
    assert (route_o.sink == (route_o.cand_valid == 2'b00));
    assert (!(ordered_i && (route_o.cand_valid[1] || route_o.equal)));
    assert (!route_o.equal || route_o.cand_valid[1]);
    assert (!(route_o.cand_valid[1] && route_o.cand_port[0] == route_o.cand_port[1]));
    assert (!suspect_before || route_o.suspect);
    assert (!dst_failed || route_o.sink);
    for (int unsigned i = 0; i < 2; i++) begin
      assert (route_o.cand_valid[i] || route_o.cand_port[i] == PortLocal);
      assert (!route_o.cand_valid[i] || route_o.cand_port[i] <= sr_port_t'(NumNetPorts));
      assert (!route_o.cand_valid[i] || route_o.cand_port[i] == PortLocal ||
              route_o.cand_port[i] != arrive_port_i);
    end
    assert ($onehot0(subnet_sel));
  end
`endif

endmodule
