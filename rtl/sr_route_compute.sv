// Planar-adaptive route of a packet at one router, computed combinationally.
module sr_route_compute
  import sr_pkg::*;
#(
    parameter sr_cfg_t Cfg = SrCfg3d
) (
    input sr_coords_t node_i,  // router the route is for
    input sr_coords_t extent_i,  // highest coordinate per dimension
    input sr_port_t arrive_port_i,  // PortLocal when injected
    input logic arrival_vc_i,  // VC within the class at node_i, VC0 when injected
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

  // The plane before the last shares the last plane's hd dimension
  localparam int unsigned LastLd = plane_ld_dim(NumDims, 2'(LastPlane));
  localparam int unsigned LastHd = plane_hd_dim(NumDims, 2'(LastPlane));
  localparam int unsigned DetourSubnet = 2 * LastPlane - 1;  // dec network of the plane before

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

  // LAST PLANE FACES

  logic far_face;  // destination on the last plane's ld = extent face
  logic far_corner;  // and in its top hd row
  logic corner_near;  // hd offset of 1 or 2 to the far top corner
  logic far_turn_row;  // two rows below the top

  assign far_face = dst_i[LastLd] == extent_i[LastLd];
  assign far_corner = far_face & (dst_i[LastHd] == extent_i[LastHd]);
  assign corner_near = far_corner &
      ((offset[LastHd] == OffsetWidth'(1)) | (offset[LastHd] == OffsetWidth'(2)));
  assign far_turn_row = ({1'b0, node_i[LastHd]} + OffsetWidth'(2)) == {1'b0, extent_i[LastHd]};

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

  // Arrival over an x link, which carries P0 only
  localparam sr_port_t XPlus = dim_port(DimX, 1'b0);
  localparam sr_port_t XMinus = dim_port(DimX, 1'b1);

  logic arrive_x;

  assign arrive_x  = (arrive_port_i == XPlus) | (arrive_port_i == XMinus);

  assign reach_dst = port_dst & alive_i[NumNetPorts-1:0];
  assign dst_dead  = |(port_dst & ~alive_i[NumNetPorts-1:0]);

  // USABLE HOPS PER SUBNETWORK

  logic [NumSubnets-1:0][3:0] hop_free;  // usable, arrival port included
  logic [NumSubnets-1:0][3:0] hop_ok;

  for (genvar s = 0; s < NumSubnets; s++) begin : g_hop
    localparam int unsigned Ld = plane_ld_dim(NumDims, 2'(s / 2));
    localparam int unsigned Hd = plane_hd_dim(NumDims, 2'(s / 2));
    localparam int unsigned LdPlusIndex = 2 * Ld;
    localparam int unsigned LdMinusIndex = 2 * Ld + 1;
    localparam int unsigned HdPlusIndex = 2 * Hd;
    localparam int unsigned HdMinusIndex = 2 * Hd + 1;

    assign hop_free[s][UsableLdPlus] = has_plus[Ld] &
        (usable_i[s][UsableLdPlus] | reach_dst[LdPlusIndex]);
    assign hop_free[s][UsableLdMinus] = has_minus[Ld] &
        (usable_i[s][UsableLdMinus] | reach_dst[LdMinusIndex]);
    assign hop_free[s][UsableHdPlus] = has_plus[Hd] &
        (usable_i[s][UsableHdPlus] | reach_dst[HdPlusIndex]);
    assign hop_free[s][UsableHdMinus] = has_minus[Hd] &
        (usable_i[s][UsableHdMinus] | reach_dst[HdMinusIndex]);

    assign hop_ok[s][UsableLdPlus] = hop_free[s][UsableLdPlus] & port_open[LdPlusIndex];
    assign hop_ok[s][UsableLdMinus] = hop_free[s][UsableLdMinus] & port_open[LdMinusIndex];
    assign hop_ok[s][UsableHdPlus] = hop_free[s][UsableHdPlus] & port_open[HdPlusIndex];
    assign hop_ok[s][UsableHdMinus] = hop_free[s][UsableHdMinus] & port_open[HdMinusIndex];
  end

  // PLANE

  logic                 first_plane_start;
  logic                 y_remainder;
  logic                 stay_first;
  logic                 top_row_turn;
  logic                 far_run;  // hd- hops for the far face before the last plane
  logic                 detour;  // top row detour, one hd- hop in the plane before the last
  logic [NumPlanes-1:0] in_plane;

  assign first_plane_start = fresh_i | (plane_i == 2'd0);

  // A y-only remainder finishes in P0 when it runs with the network and its y hop is usable
  assign y_remainder = others_zero[DimY] & ~off_zero[DimY] &
      ((off_pos[DimY] & hop_ok[0][UsableHdPlus] & (fresh_i | (net_i == NetInc))) |
       (off_neg[DimY] & hop_ok[1][UsableHdMinus] & (fresh_i | (net_i == NetDec))));

  // A packet for the far face makes its hd- hops in the plane before the last, so it meets
  // that face along its own row, where escape E2 covers a dead ld link
  assign far_run = far_face & off_neg[LastHd] & hop_ok[DetourSubnet][UsableHdMinus];

  if (NumDims == 3) begin : g_stay_3d
    assign stay_first = ~off_zero[DimX] | y_remainder | (far_run & (fresh_i | (net_i == NetDec)));
  end else begin : g_stay_4d
    assign stay_first = ~off_zero[DimX] | y_remainder;
  end

  // The last plane has no escape in its top row, so a packet that would enter it there with
  // only ld offset left steps down first. One for the far top corner steps down to two rows
  // below the top.
  assign top_row_turn = ((~has_plus[LastHd] & off_zero[LastHd]) |
      (far_corner & off_pos[LastHd] & off_unit[LastHd])) & ~off_zero[LastLd] &
      hop_ok[DetourSubnet][UsableHdMinus];

  if (NumDims == 3) begin : g_plane_3d
    assign in_plane[0] = first_plane_start & (stay_first | top_row_turn);
    assign in_plane[1] = ~in_plane[0];
    assign detour      = first_plane_start & ~stay_first & top_row_turn;
  end else begin : g_plane_4d
    logic reach_second;
    logic second_run;

    assign second_run   = far_run & (fresh_i | (plane_i == 2'd0) | (net_i == NetDec));
    assign reach_second = ~in_plane[0] & (fresh_i | (plane_i <= 2'd1));
    assign in_plane[0]  = first_plane_start & stay_first;
    assign in_plane[1]  = reach_second & (~off_zero[DimY] | second_run | top_row_turn);
    assign in_plane[2]  = ~in_plane[0] & ~in_plane[1];
    assign detour       = reach_second & off_zero[DimY] & top_row_turn;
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
    logic turn_dec;

    if (p == 0) begin : g_first
      assign entering = fresh_i;
    end else begin : g_later
      assign entering = fresh_i | (plane_i < 2'(p));
    end

    // With no hd offset, take the network whose escape exists here
    assign enter_dec = off_neg[Hd] | (off_zero[Hd] & (Last ? ~has_plus[Hd] : has_minus[Hd]));

    // The last plane's inc network with a negative hd offset came through escape E2
    assign stay_dec  = (net_i == NetDec) | (Last & off_neg[Hd]);

    if (p + 1 == LastPlane) begin : g_detour_net
      assign turn_dec = detour;
    end else begin : g_no_detour_net
      assign turn_dec = 1'b0;
    end

    assign net_dec[p] = turn_dec | (entering ? enter_dec : stay_dec);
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
    localparam bit Return = Last && !Dec;  // hd+ may go back up the arrival link
    localparam bit Hold = (NumDims == 4) && (Plane == 1) && !Dec;
    localparam bit Detour = s == DetourSubnet;
    localparam bit Climb = !Dec && Plane + 1 >= LastPlane;  // hd is the last plane's hd

    logic     ld_hop;
    logic     hd_hop;
    logic     ld_hold;
    logic     ld_ok;
    logic     hd_ok;
    logic     face_step;
    logic     hd_refused;
    logic     ld_use;
    logic     escape_allowed;
    logic     escape_next;
    logic     hd_offer;
    logic     escape_ok;
    logic     turn_ok;
    logic     deroute;
    logic     deroute_plus;
    logic     deroute_minus;
    logic     turn_down;
    logic     corner_hold;
    logic     far_turn;
    logic     turn_minus;  // ld- back on the arrival link at the far face
    sr_port_t ld_port;

    // Minimal hops
    assign ld_hop = ~off_zero[Ld];
    assign hd_hop = Dec ? off_neg[Hd] : off_pos[Hd];
    assign ld_port = off_neg[Ld] ? LdMinus : LdPlus;
    assign ld_ok = ~ld_hold & ((off_pos[Ld] & hop_ok[s][UsableLdPlus]) |
        (off_neg[Ld] & hop_ok[s][UsableLdMinus]));
    assign hd_ok = hd_hop & (Return ? hop_free[s][HdBit] : hop_ok[s][HdBit]);

    // A y- hop on VC0 right after an x hop on VC0 would close the cycle x VC0, y- VC0,
    // x VC1, y+ VC0, so a packet in from escape E1 of P0 inc leaves by z+ first. The hold
    // follows the arrival link and VC rather than the carried route, so a re-route keeps it.
    if (Hold) begin : g_hold
      assign ld_hold = arrive_x & ~arrival_vc_i & off_neg[DimY];
    end else begin : g_no_hold
      assign ld_hold = 1'b0;
    end

    if (Climb) begin : g_climb
      assign corner_hold = corner_near;
    end else begin : g_no_climb
      assign corner_hold = 1'b0;
    end

    // Face rule, the ld hop onto an ld face waits for the hd offset unless the guard needs it
    assign face_step = off_unit[Ld] & ((dst_i[Ld] == '0) | (dst_i[Ld] == extent_i[Ld]));
    assign hd_refused = (off_unit[Hd] & (Dec | (dst_i[Hd] == extent_i[Hd]))) | corner_hold;
    assign ld_use = ld_ok & ~(Last & hd_ok & face_step & ~hd_refused);

    // Escape in this plane and network, here or at the node the hd hop leads to
    if (Dec) begin : g_dec_escape
      assign escape_allowed = !Last;
      assign escape_next    = !Last && (dst_i[Hd] != '0);
    end else begin : g_inc_escape
      assign escape_allowed = 1'b1;
      assign escape_next    = dst_i[Hd] < extent_i[Hd];
    end

    // Guard and the last plane's dec rule, both hops present. A packet for the far top
    // corner climbs no higher than two rows below the top while ld hops remain.
    assign hd_offer = hd_ok & (~off_unit[Hd] | ~ld_use | escape_next) & ~(Last & Dec & ld_use) &
        ~(corner_hold & ld_use);

    // Escape E2 may go back up the arrival link like the return, after a far face run
    assign escape_ok = ld_hop & ~hd_hop & ~ld_use & off_zero[Hd] & escape_allowed &
        (Return ? hop_free[s][HdBit] : hop_ok[s][HdBit]);

    // Deroute in the last plane when only a blocked hd hop remains. It may turn back on the
    // arrival link at the ld = 0 face, or in the inc network's row two below the top at the
    // other face instead, so the ld channels of each row turn at one face only.
    assign far_turn = !Dec & far_turn_row;
    assign turn_ok = (has_minus[Ld] | far_turn) ? hop_ok[s][UsableLdPlus] :
        hop_free[s][UsableLdPlus];
    assign deroute_plus = Last & ~ld_hop & hd_hop & ~hd_ok & turn_ok;
    assign deroute_minus = Last & ~ld_hop & hd_hop & ~hd_ok & hop_ok[s][UsableLdMinus];
    assign turn_minus = Last & ~ld_hop & hd_hop & ~hd_ok & far_turn & ~has_plus[Ld] &
        hop_free[s][UsableLdMinus];
    assign deroute = deroute_plus | deroute_minus | turn_minus;

    // Only the detour subnetwork can be chosen with neither hop, and then it offers hd-
    if (Detour) begin : g_detour
      assign turn_down = detour;
    end else begin : g_no_detour
      assign turn_down = 1'b0;
    end

    // Selection
    assign sub_valid[s][0] = ld_use | hd_ok | escape_ok | deroute | turn_down;
    assign sub_valid[s][1] = (ld_use & hd_offer) | (deroute_plus & deroute_minus);
    assign sub_port[s][0] = ld_use ? ld_port : deroute ? (deroute_plus ? LdPlus : LdMinus) : HdPort;
    assign sub_port[s][1] = ld_use ? HdPort : LdMinus;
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
        alive_i[MaxNetPorts-1:NumNetPorts], arrival_vc_i, arrive_x};
  end

  // ASSERTIONS

`ifndef SYNTHESIS
  localparam sr_port_t LastHdPlus = dim_port(LastHd, 1'b0);
  localparam sr_port_t LastHdMinus = dim_port(LastHd, 1'b1);
  localparam sr_port_t LastLdPlus = dim_port(LastLd, 1'b0);
  localparam sr_port_t LastLdMinus = dim_port(LastLd, 1'b1);

  // Only the return after a hd- hop in the plane before and the deroute turns reverse a hop
  logic [1:0] reverse_ok;
  logic [1:0] on_plane;  // candidate moves along the route plane's ld or hd

  for (genvar i = 0; i < 2; i++) begin : g_check
    logic [NumPlanes-1:0] plane_match;

    assign reverse_ok[i] = (route_o.plane == 2'(LastPlane)) &&
        (((route_o.net == NetInc) && (route_o.cand_port[i] == LastHdPlus)) ||
         (!has_minus[LastLd] && !((route_o.net == NetInc) && far_turn_row) &&
          (route_o.cand_port[i] == LastLdPlus)) ||
         (!has_plus[LastLd] && (route_o.net == NetInc) && far_turn_row &&
          (route_o.cand_port[i] == LastLdMinus)));

    for (genvar p = 0; p < NumPlanes; p++) begin : g_plane
      localparam int unsigned Ld = plane_ld_dim(NumDims, 2'(p));
      localparam int unsigned Hd = plane_hd_dim(NumDims, 2'(p));
      localparam sr_port_t LdPlus = dim_port(Ld, 1'b0);
      localparam sr_port_t LdMinus = dim_port(Ld, 1'b1);
      localparam sr_port_t HdPlus = dim_port(Hd, 1'b0);
      localparam sr_port_t HdMinus = dim_port(Hd, 1'b1);

      assign plane_match[p] = (route_o.plane == 2'(p)) &&
          ((route_o.cand_port[i] == LdPlus) || (route_o.cand_port[i] == LdMinus) ||
           (route_o.cand_port[i] == HdPlus) || (route_o.cand_port[i] == HdMinus));
    end

    assign on_plane[i] = |plane_match;
  end

  // A 4D packet in from an x link on VC0 never leaves P1 inc by y- at this router
  localparam sr_port_t YMinus = dim_port(DimY, 1'b1);

  logic held_off_y;

  assign held_off_y = (NumDims == 4) && arrive_x && !arrival_vc_i && off_neg[DimY] &&
      (route_o.plane == 2'd1) && (route_o.net == NetInc);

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
              route_o.cand_port[i] != arrive_port_i || reverse_ok[i]);
      assert (!route_o.cand_valid[i] || route_o.cand_port[i] == PortLocal || on_plane[i]);
      assert (!held_off_y || !route_o.cand_valid[i] || route_o.cand_port[i] != YMinus);
    end
    assert ($onehot0(subnet_sel));
    assert ($onehot(in_plane));
    assert (!detour || route_o.sink || (route_o.cand_valid == 2'b01 &&
            route_o.cand_port[0] == LastHdMinus && route_o.plane == 2'(LastPlane - 1) &&
            route_o.net == NetDec));
  end
`endif

endmodule
