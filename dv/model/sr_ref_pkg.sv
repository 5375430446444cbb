package sr_ref_pkg;
  import sr_pkg::*;

  // Port numbering, planes and VCs are derived afresh rather than taken from
  // sr_pkg, so the model shares no helper with the RTL it checks.

  // PORTS

  function automatic int unsigned ref_port_dim(sr_port_t port);
    return (int'(port) - 1) / 2;
  endfunction

  function automatic bit ref_port_minus(sr_port_t port);
    return (int'(port) % 2) == 0;
  endfunction

  function automatic sr_port_t ref_dim_port(int unsigned dim, bit minus);
    return sr_port_t'(1 + 2 * dim + (minus ? 1 : 0));
  endfunction

  function automatic sr_port_t ref_reverse(sr_port_t port);
    return ref_dim_port(ref_port_dim(port), !ref_port_minus(port));
  endfunction

  function automatic bit ref_port_exists(int unsigned num_dims, sr_coords_t node,
                                         sr_coords_t extent, sr_port_t port);
    int unsigned dim;
    if (port == 0 || int'(port) > 2 * int'(num_dims)) return 0;
    dim = ref_port_dim(port);
    if (ref_port_minus(port)) return node[dim] != 0;
    return node[dim] < extent[dim];
  endfunction

  function automatic sr_coords_t ref_step(sr_coords_t node, sr_port_t port);
    sr_coords_t next;
    int unsigned dim;
    next = node;
    dim = ref_port_dim(port);
    if (ref_port_minus(port)) next[dim] = node[dim] - 1'b1;
    else next[dim] = node[dim] + 1'b1;
    return next;
  endfunction

  // PLANES

  function automatic int unsigned ref_last_plane(int unsigned num_dims);
    return num_dims - 2;
  endfunction

  function automatic int unsigned ref_num_subnets(int unsigned num_dims);
    return 2 * (num_dims - 1);
  endfunction

  // 3D: P0 (x, y), P1 (z, y).  4D: P0 (x, y), P1 (y, z), P2 (w, z)
  function automatic int unsigned ref_ld(int unsigned num_dims, int unsigned plane);
    if (plane == 0) return 0;
    if (num_dims == 3) return 2;
    return (plane == 1) ? 1 : 3;
  endfunction

  function automatic int unsigned ref_hd(int unsigned num_dims, int unsigned plane);
    if (num_dims == 3 || plane == 0) return 1;
    return 2;
  endfunction

  // Bit of a usable nibble for a hop on the given port, -1 when off the plane
  function automatic int ref_usable_bit(int unsigned num_dims, int unsigned plane, sr_port_t port);
    int unsigned dim;
    if (port == 0) return -1;
    dim = ref_port_dim(port);
    if (dim == ref_ld(num_dims, plane)) return ref_port_minus(port) ? 1 : 0;
    if (dim == ref_hd(num_dims, plane)) return ref_port_minus(port) ? 3 : 2;
    return -1;
  endfunction

  // VC TABLES

  // Ports off the plane are not in the tables and give 0
  function automatic bit ref_vc(int unsigned num_dims, logic [1:0] plane, sr_net_e net,
                                sr_port_t port);
    int unsigned dim;
    if (port == 0) return 0;
    dim = ref_port_dim(port);
    if (dim == ref_ld(num_dims, int'(plane))) return net == NetDec;
    if (dim == ref_hd(num_dims, int'(plane))) begin
      if (num_dims == 3) return plane == 2'd1;
      return plane == 2'd2;
    end
    return 0;
  endfunction

  // ROUTE FUNCTION

  // Default arrival VC, taken from the VC tables for the carried plane and
  // network on the arrival port. That is the VC of every lookahead hop, but not
  // of a re-route, whose callers must pass the VC the head arrived on.
  localparam int ArriveVcOfHop = -1;

  function automatic bit ref_hop_usable(int unsigned num_dims, sr_coords_t node,
                                        sr_coords_t extent, sr_port_t arrive, sr_coords_t dst,
                                        int unsigned subnet, sr_port_t port,
                                        logic [MaxSubnets-1:0][3:0] usable,
                                        logic [MaxNetPorts-1:0] alive);
    int bit_index;
    if (!ref_port_exists(num_dims, node, extent, port)) return 0;
    if (port == arrive) return 0;
    bit_index = ref_usable_bit(num_dims, subnet / 2, port);
    if (bit_index >= 0 && usable[subnet][bit_index]) return 1;
    return ref_step(node, port) == dst && alive[int'(port) - 1];
  endfunction

  // Far top corner: a destination in the top hd row on the last plane's
  // ld = extent face, which a packet reaches up that face from two rows below
  function automatic bit ref_far_corner(int unsigned num_dims, sr_coords_t extent, sr_coords_t dst);
    int unsigned last;
    last = ref_last_plane(num_dims);
    return dst[ref_hd(num_dims, last)] == extent[ref_hd(num_dims, last)] &&
           dst[ref_ld(num_dims, last)] == extent[ref_ld(num_dims, last)];
  endfunction

  // Top hd row detour: a packet that would enter the last plane in the top hd
  // row with hd offset zero and ld offset left there takes one hd- hop in the
  // earlier plane first, because the last plane has no escape in that row. One
  // for the far top corner also takes it from the row below the top.
  function automatic bit ref_top_detour(int unsigned num_dims, int unsigned plane,
                                        sr_coords_t node, sr_coords_t extent, sr_port_t arrive,
                                        sr_coords_t dst, int off[MaxDims],
                                        logic [MaxSubnets-1:0][3:0] usable,
                                        logic [MaxNetPorts-1:0] alive);
    int unsigned last;
    int unsigned hd;
    last = ref_last_plane(num_dims);
    hd = ref_hd(num_dims, last);
    if (off[ref_ld(num_dims, last)] == 0) return 0;
    if (!(off[hd] == 0 && node[hd] == extent[hd]) &&
        !(ref_far_corner(num_dims, extent, dst) && int'(node[hd]) + 1 == int'(extent[hd])))
      return 0;
    return ref_hop_usable(num_dims, node, extent, arrive, dst, 2 * plane + 1,
                          ref_dim_port(hd, 1'b1), usable, alive);
  endfunction

  // A packet for the last plane's ld = extent face makes its hd- hops in the
  // plane before the last, so it reaches that face along its own hd row, where
  // escape E2 covers a dead ld link
  function automatic bit ref_far_face_run(int unsigned num_dims, int unsigned plane,
                                          sr_coords_t node, sr_coords_t extent, sr_port_t arrive,
                                          sr_coords_t dst, int off[MaxDims], bit entering,
                                          bit dec, logic [MaxSubnets-1:0][3:0] usable,
                                          logic [MaxNetPorts-1:0] alive);
    int unsigned last;
    int unsigned hd;
    last = ref_last_plane(num_dims);
    hd = ref_hd(num_dims, last);
    if (off[hd] >= 0 || !(entering || dec)) return 0;
    if (dst[ref_ld(num_dims, last)] != extent[ref_ld(num_dims, last)]) return 0;
    return ref_hop_usable(num_dims, node, extent, arrive, dst, 2 * plane + 1,
                          ref_dim_port(hd, 1'b1), usable, alive);
  endfunction

  function automatic sr_route_t ref_route(int unsigned num_dims, sr_coords_t node,
                                          sr_coords_t extent, sr_port_t arrive, bit fresh,
                                          sr_coords_t dst, logic [1:0] plane, sr_net_e net,
                                          bit ordered, bit suspect,
                                          logic [MaxSubnets-1:0][3:0] usable,
                                          logic [MaxNetPorts-1:0] alive,
                                          int arrive_vc = ArriveVcOfHop);
    sr_route_t route;
    int off[MaxDims];
    int distance;
    int unsigned last;
    int unsigned cur_plane;
    bit dec;
    bit entering;
    bit arrival_vc;
    bit was_suspect;
    bit deroute;
    bit detour;
    bit returning;
    bit hold_ld;
    int unsigned ld;
    int unsigned hd;
    int unsigned subnet;
    bit has_ld;
    bit has_hd;
    bit use_ld;
    bit use_hd;
    bit guard;
    bit corner_climb;
    sr_port_t ld_port;
    sr_port_t hd_port;
    sr_port_t cands[2];
    int count;

    route = '0;
    last = ref_last_plane(num_dims);
    was_suspect = fresh ? 1'b0 : suspect;
    if (arrive_vc >= 0) arrival_vc = arrive_vc[0];
    else arrival_vc = !fresh && arrive != PortLocal && ref_vc(num_dims, plane, net, arrive);
    distance = 0;
    for (int d = 0; d < MaxDims; d++) begin
      off[d] = (d < int'(num_dims)) ? int'(dst[d]) - int'(node[d]) : 0;
      distance += (off[d] < 0) ? -off[d] : off[d];
    end

    // ARRIVAL
    if (distance == 0) begin
      route.plane = fresh ? 2'd0 : plane;
      route.net = fresh ? NetInc : net;
      route.suspect = was_suspect;
      route.cand_valid = 2'b01;
      return route;
    end

    // PLANE
    cur_plane = fresh ? 0 : int'(plane);
    dec = fresh ? 1'b0 : (net == NetDec);
    entering = fresh;
    detour = 0;
    hold_ld = 0;
    forever begin
      if (cur_plane == 0) begin
        bit y_only;
        bit in_direction;
        bit y_dec;
        if (off[0] != 0) break;
        y_only = off[1] != 0;
        for (int d = 2; d < int'(num_dims); d++) if (off[d] != 0) y_only = 0;
        y_dec = off[1] < 0;
        in_direction = entering || (y_dec == dec);

        // In direction, so the subnetwork of the sign is also the packet's own
        if (y_only && in_direction &&
            ref_hop_usable(num_dims, node, extent, arrive, dst, y_dec ? 1 : 0,
                           ref_dim_port(1, y_dec), usable, alive))
          break;
        if (num_dims == 3 && ref_far_face_run(num_dims, 0, node, extent, arrive, dst, off,
                                              entering, dec, usable, alive))
          break;
        if (num_dims == 3 && ref_top_detour(num_dims, 0, node, extent, arrive, dst, off, usable,
                                           alive)) begin
          detour = 1;
          break;
        end
        cur_plane = 1;
        entering = 1;
      end else if (num_dims == 4 && cur_plane == 1) begin
        if (off[1] != 0) break;
        if (ref_far_face_run(num_dims, 1, node, extent, arrive, dst, off, entering, dec, usable,
                             alive))
          break;
        if (ref_top_detour(num_dims, 1, node, extent, arrive, dst, off, usable, alive)) begin
          detour = 1;
          break;
        end
        cur_plane = 2;
        entering = 1;
      end else begin
        break;
      end
    end

    // NETWORK
    ld = ref_ld(num_dims, cur_plane);
    hd = ref_hd(num_dims, cur_plane);
    if (detour) begin
      dec = 1;
    end else if (entering) begin
      if (off[hd] > 0) dec = 0;
      else if (off[hd] < 0) dec = 1;
      else if (cur_plane != last) dec = node[hd] > 0;
      else dec = !(node[hd] < extent[hd]);
    end else if (cur_plane == last && !dec && off[hd] < 0) begin
      dec = 1;
    end

    // An x hop on VC0 leads in only from P0's inc network. The hold goes by that
    // arrival and not by the route carried, so a re-route here keeps it.
    hold_ld = num_dims == 4 && cur_plane == 1 && !dec && !detour && off[1] < 0 &&
              arrive != PortLocal && ref_port_dim(arrive) == 0 && !arrival_vc;
    subnet = 2 * cur_plane + (dec ? 1 : 0);
    route.plane = 2'(cur_plane);
    route.net = dec ? NetDec : NetInc;
    route.suspect = was_suspect;

    // DESTINATION CHECK
    if (distance == 1) begin
      for (int d = 0; d < int'(num_dims); d++) begin
        if (off[d] != 0 && !alive[int'(ref_dim_port(d, off[d] < 0)) - 1]) begin
          if (was_suspect) begin
            route.sink = 1'b1;
            return route;
          end
          route.suspect = 1'b1;
        end
      end
    end

    // HOPS
    has_ld = off[ld] != 0;
    ld_port = ref_dim_port(ld, off[ld] < 0);
    has_hd = dec ? (off[hd] < 0) : (off[hd] > 0);
    hd_port = ref_dim_port(hd, dec);
    use_ld = has_ld && !hold_ld &&
             ref_hop_usable(num_dims, node, extent, arrive, dst, subnet, ld_port, usable, alive);
    // Right after the top row detour the hd hop may go back up the arrival link,
    // on the last plane's VC, when the ld hop below the top row is cut. Only that
    // detour brings a packet of the last plane's inc network in from hd+.
    returning = cur_plane == last && !dec && arrive == ref_dim_port(hd, 1'b0);
    use_hd = has_hd && ref_hop_usable(num_dims, node, extent, returning ? PortLocal : arrive, dst,
                                      subnet, hd_port, usable, alive);

    // GUARD
    // A packet for the far top corner climbs no higher than two rows below the
    // top while it has ld hops left, in the last plane and the plane before it
    corner_climb = !dec && cur_plane + 1 >= last && ref_far_corner(num_dims, extent, dst) &&
                   int'(node[hd]) + 2 >= int'(extent[hd]);
    guard = 1;
    if (has_ld && has_hd && (off[hd] == 1 || off[hd] == -1) && use_ld) begin
      int next_hd;
      next_hd = int'(node[hd]) + (dec ? -1 : 1);
      if (dec) guard = (cur_plane != last) && next_hd > 0;
      else guard = next_hd < int'(extent[hd]);
    end
    if (has_ld && has_hd && use_ld && corner_climb) guard = 0;

    // FACE RULE
    // In the last plane the ld hop that zeroes the ld offset onto a mesh face is
    // not taken while the hd offset remains and the hd hop is usable, because a
    // packet on the face whose next hd link dies can only deroute back the way
    // it came. The guard above keeps precedence where the hd hop would zero the
    // hd offset into a node without an escape.
    if (cur_plane == last && has_ld && has_hd && use_ld && use_hd &&
        (off[ld] == 1 || off[ld] == -1)) begin
      int next_ld;
      bit hd_allowed;
      next_ld = int'(node[ld]) + (off[ld] > 0 ? 1 : -1);
      if (off[hd] == 1 || off[hd] == -1)
        hd_allowed = !dec && int'(node[hd]) + 1 < int'(extent[hd]);
      else
        hd_allowed = !corner_climb;
      if ((next_ld == 0 || next_ld == int'(extent[ld])) && hd_allowed) use_ld = 0;
    end

    // CANDIDATES
    count = 0;
    cands[0] = '0;
    cands[1] = '0;
    deroute = 0;
    if (detour) begin
      cands[count++] = hd_port;
    end else if (has_ld && has_hd) begin
      if (use_ld) cands[count++] = ld_port;
      if (use_hd && guard && !(cur_plane == last && dec && use_ld)) cands[count++] = hd_port;
    end else if (has_hd) begin
      if (use_hd) begin
        cands[count++] = hd_port;
      end else if (cur_plane == last) begin
        // The deroute may turn back on the arrival link at the ld = 0 face, and
        // in the inc network's row two below the top at the other face instead.
        // The ld channels of one row then turn at one face only, so they still
        // form no cycle.
        bit far_turn_row;
        bit turn;
        far_turn_row = !dec && int'(node[hd]) + 2 == int'(extent[hd]);
        turn = far_turn_row ? node[ld] == extent[ld] : node[ld] == 0;
        deroute = 1;
        for (int minus = 0; minus < 2; minus++) begin
          sr_port_t port;
          port = ref_dim_port(ld, minus != 0);
          if (ref_hop_usable(num_dims, node, extent, turn ? PortLocal : arrive, dst, subnet, port,
                             usable, alive))
            cands[count++] = port;
        end
      end
    end else if (has_ld) begin
      if (use_ld) begin
        cands[count++] = ld_port;
      end else if (off[hd] == 0) begin
        bit allowed;
        sr_port_t escape;
        if (cur_plane != last) begin
          escape = hd_port;
          allowed = 1;
        end else begin
          escape = ref_dim_port(hd, 0);
          allowed = !dec;
        end
        // Escape E2 may go back up like the return, after a far face run
        if (allowed && ref_hop_usable(num_dims, node, extent, returning ? PortLocal : arrive, dst,
                                      subnet, escape, usable, alive))
          cands[count++] = escape;
      end
    end
    route.equal = count == 2 && (deroute || (cur_plane == last && !dec));

    // ORDERED AND FAILURE
    if (ordered) begin
      if (count > 1) count = 1;
      route.equal = 1'b0;
    end
    if (count == 0) route.sink = 1'b1;
    for (int i = 0; i < count; i++) begin
      route.cand_port[i] = cands[i];
      route.cand_valid[i] = 1'b1;
    end
    return route;
  endfunction

  // WALK RESULT

  typedef struct {
    bit          failure;    // some path reaches a sink
    bit          loop;       // some path returns to a state it has left
    bit          over_bound; // some path is longer than the hop bound
    bit          dead_hop;   // a candidate names a missing port, a down link or a faulty node
    int          min_hops;   // over the paths that arrive, -1 when none does
    int          max_hops;
    longint      paths;      // paths that arrive
    int unsigned routes;     // route computations made by the walk
  } sr_walk_t;

  localparam int WalkFailure = 1;
  localparam int WalkLoop = 2;
  localparam int WalkOverBound = 4;
  localparam int WalkDeadHop = 8;

  // GRID

  // Node numbering, PN labels and the advertised masks, shared by the mesh
  // used for routing and the label map, which differ only in how a neighbor
  // comes to count as faulty
  virtual class sr_ref_grid;
    int unsigned num_dims;
    sr_coords_t  extent;
    int unsigned num_nodes;
    int unsigned diameter;
    sr_label_e   labels[];    // node * MaxSubnets + subnet

    function new(int unsigned num_dims, sr_coords_t extent);
      this.num_dims = num_dims;
      this.extent = extent;
      for (int d = int'(num_dims); d < MaxDims; d++) this.extent[d] = '0;
      num_nodes = 1;
      diameter = 0;
      for (int d = 0; d < int'(num_dims); d++) begin
        num_nodes *= int'(this.extent[d]) + 1;
        diameter += int'(this.extent[d]);
      end
      labels = new[num_nodes * MaxSubnets];
      foreach (labels[i]) labels[i] = LabelSafe;
    endfunction

    // The neighbor far_id on an existing port of node id counts as faulty there
    pure virtual function bit neighbor_faulty(int unsigned id, sr_port_t port, int unsigned far_id);

    // Label of node id before the PN rule is applied
    pure virtual function sr_label_e start_label(int unsigned id);

    // NODES

    function int unsigned node_index(sr_coords_t node);
      int unsigned id;
      id = 0;
      for (int d = int'(num_dims) - 1; d >= 0; d--) id = id * (int'(extent[d]) + 1) + int'(node[d]);
      return id;
    endfunction

    function sr_coords_t coords(int unsigned id);
      sr_coords_t node;
      node = '0;
      for (int d = 0; d < int'(num_dims); d++) begin
        node[d] = sr_coord_t'(id % (int'(extent[d]) + 1));
        id = id / (int'(extent[d]) + 1);
      end
      return node;
    endfunction

    function bit has_port(int unsigned id, sr_port_t port);
      return ref_port_exists(num_dims, coords(id), extent, port);
    endfunction

    function int unsigned far_node(int unsigned id, sr_port_t port);
      return node_index(ref_step(coords(id), port));
    endfunction

    // PN LABELS

    function sr_label_e label_of(int unsigned id, int unsigned subnet);
      return labels[id * MaxSubnets + subnet];
    endfunction

    // A missing neighbor at the mesh edge does not count against the node
    protected function bit blocked(int unsigned id, sr_coords_t node, sr_port_t port,
                                   int unsigned subnet);
      int unsigned far_id;
      if (!ref_port_exists(num_dims, node, extent, port)) return 0;
      far_id = node_index(ref_step(node, port));
      if (neighbor_faulty(id, port, far_id)) return 1;
      return label_of(far_id, subnet) != LabelSafe;
    endfunction

    // Unsafe only grows, so the sweep ends at the least fixpoint, which is what
    // a router reaches by labeling from scratch
    function void fill_labels();
      for (int unsigned id = 0; id < num_nodes; id++)
        for (int unsigned subnet = 0; subnet < MaxSubnets; subnet++)
          labels[id * MaxSubnets + subnet] = start_label(id);
      for (int unsigned subnet = 0; subnet < ref_num_subnets(num_dims); subnet++) begin
        int unsigned plane;
        sr_port_t ld_plus;
        sr_port_t ld_minus;
        sr_port_t hd_port;
        bit changed;
        plane = subnet / 2;
        ld_plus = ref_dim_port(ref_ld(num_dims, plane), 1'b0);
        ld_minus = ref_dim_port(ref_ld(num_dims, plane), 1'b1);
        hd_port = ref_dim_port(ref_hd(num_dims, plane), subnet % 2 == 1);
        do begin
          changed = 0;
          for (int unsigned id = 0; id < num_nodes; id++) begin
            sr_coords_t node;
            if (labels[id * MaxSubnets + subnet] != LabelSafe) continue;
            node = coords(id);
            if (blocked(id, node, hd_port, subnet) &&
                (blocked(id, node, ld_plus, subnet) || blocked(id, node, ld_minus, subnet))) begin
              labels[id * MaxSubnets + subnet] = LabelUnsafe;
              changed = 1;
            end
          end
        end while (changed);
      end
    endfunction

    // ADVERTISED MASKS

    // The protected forms take the node's coordinates with its index, because
    // the enumeration calls them for every route and coords() divides

    protected function bit safe_from(int unsigned id, sr_coords_t node, sr_port_t port,
                                     int unsigned subnet);
      int unsigned far_id;
      if (!ref_port_exists(num_dims, node, extent, port)) return 0;
      far_id = node_index(ref_step(node, port));
      return !neighbor_faulty(id, port, far_id) && label_of(far_id, subnet) == LabelSafe;
    endfunction

    // A last-plane node reached by an ld hop onto the mesh face in that
    // direction is a dead end when its hd hop in the subnetwork's direction
    // exists and is not usable, since a packet there cannot turn back along ld.
    // The hd bit read is the one that node advertises, so it is taken from its
    // own end of its links.
    protected function bit dead_end_from(int unsigned far_id, sr_coords_t node, sr_port_t port,
                                         int unsigned subnet);
      int unsigned ld;
      sr_port_t hd_port;
      ld = ref_ld(num_dims, subnet / 2);
      if (ref_port_minus(port) ? node[ld] != 0 : node[ld] != extent[ld]) return 0;
      hd_port = ref_dim_port(ref_hd(num_dims, subnet / 2), subnet % 2 == 1);
      if (!ref_port_exists(num_dims, node, extent, hd_port)) return 0;
      return !safe_from(far_id, node, hd_port, subnet);
    endfunction

    protected function logic [MaxNetPorts-1:0] alive_from(int unsigned id, sr_coords_t node);
      logic [MaxNetPorts-1:0] mask;
      mask = '0;
      for (int port = 1; port <= 2 * int'(num_dims); port++)
        if (ref_port_exists(num_dims, node, extent, sr_port_t'(port)))
          mask[port - 1] = !neighbor_faulty(id, sr_port_t'(port),
                                            node_index(ref_step(node, sr_port_t'(port))));
      return mask;
    endfunction

    // The dead-end term reads the neighbor's hd bit from kept when given, for
    // a word built while the neighbor's own word still showed another fault map
    protected function logic [MaxSubnets-1:0][3:0] usable_from(int unsigned id, sr_coords_t node,
                                                               sr_ref_grid kept);
      logic [MaxSubnets-1:0][3:0] mask;
      sr_ref_grid face_view;
      face_view = (kept == null) ? this : kept;
      mask = '0;
      for (int unsigned subnet = 0; subnet < ref_num_subnets(num_dims); subnet++) begin
        int unsigned plane;
        plane = subnet / 2;
        for (int unsigned b = 0; b < 4; b++) begin
          sr_port_t port;
          sr_coords_t far_node;
          int unsigned far_id;
          port = ref_dim_port(b < 2 ? ref_ld(num_dims, plane) : ref_hd(num_dims, plane), b % 2 == 1);
          if (!ref_port_exists(num_dims, node, extent, port)) continue;
          far_node = ref_step(node, port);
          far_id = node_index(far_node);
          mask[subnet][b] = !neighbor_faulty(id, port, far_id) && label_of(far_id, subnet) == LabelSafe;
          if (b < 2 && plane == ref_last_plane(num_dims) && mask[subnet][b])
            mask[subnet][b] = !face_view.dead_end_from(far_id, far_node, port, subnet);
        end
      end
      return mask;
    endfunction

    function bit hop_safe_at(int unsigned id, sr_port_t port, int unsigned subnet);
      return safe_from(id, coords(id), port, subnet);
    endfunction

    // far_id is the node reached by an ld hop on port
    function bit dead_end_at(int unsigned far_id, sr_port_t port, int unsigned subnet);
      return dead_end_from(far_id, coords(far_id), port, subnet);
    endfunction

    function logic [MaxNetPorts-1:0] alive_at(int unsigned id);
      return alive_from(id, coords(id));
    endfunction

    function logic [MaxSubnets-1:0][3:0] usable_at(int unsigned id, sr_ref_grid kept = null);
      return usable_from(id, coords(id), kept);
    endfunction

    // Epoch, stability, settled and removal are left zero
    function sr_sb_word_t word_at(int unsigned id);
      sr_sb_word_t w;
      w = '0;
      for (int unsigned subnet = 0; subnet < ref_num_subnets(num_dims); subnet++)
        w.label[subnet] = label_of(id, subnet);
      w.usable = usable_at(id);
      w.alive = alive_at(id);
      return w;
    endfunction

  endclass

  // MESH

  class sr_ref_mesh extends sr_ref_grid;
    int unsigned hop_bound;

    bit          faulty[];
    bit          link_is_down[];  // node * MaxNetPorts + port - 1

    // Walk memo, valid for one destination and one fault map
    protected int          memo_dst;
    protected bit          memo_ordered;
    protected byte         color[];
    protected bit          memo_fail[];
    protected bit          memo_loop[];
    protected bit          memo_dead[];
    protected int          memo_min[];
    protected int          memo_max[];
    protected longint      memo_paths[];

    // Channel dependencies collected by the walks while cdg_on is set
    bit                    cdg_on;
    protected bit          edge_seen[];
    protected int          edge_from[$];
    protected int          edge_to[$];

    function new(int unsigned num_dims, sr_coords_t extent);
      super.new(num_dims, extent);
      hop_bound = 2 * diameter;
      faulty = new[num_nodes];
      link_is_down = new[num_nodes * MaxNetPorts];
      color = new[num_nodes * MaxPorts * 16];
      memo_fail = new[color.size()];
      memo_loop = new[color.size()];
      memo_dead = new[color.size()];
      memo_min = new[color.size()];
      memo_max = new[color.size()];
      memo_paths = new[color.size()];
      memo_dst = -1;
    endfunction

    // NODES AND LINKS

    function bit inside_mesh(sr_coords_t node);
      for (int d = 0; d < MaxDims; d++) begin
        if (d < int'(num_dims) && node[d] > extent[d]) return 0;
        if (d >= int'(num_dims) && node[d] != 0) return 0;
      end
      return 1;
    endfunction

    function bit exists(sr_coords_t node, sr_port_t port);
      return ref_port_exists(num_dims, node, extent, port);
    endfunction

    function sr_coords_t neighbor(sr_coords_t node, sr_port_t port);
      return ref_step(node, port);
    endfunction

    function void invalidate();
      memo_dst = -1;
    endfunction

    function void set_link_down(sr_coords_t node, sr_port_t port, bit down);
      int unsigned near_id;
      int unsigned far_id;
      if (!exists(node, port)) begin
        $error("sr_ref_mesh: no link on port %0d of node %h", port, node);
        return;
      end
      near_id = node_index(node) * MaxNetPorts + int'(port) - 1;
      far_id = node_index(neighbor(node, port)) * MaxNetPorts + int'(ref_reverse(port)) - 1;
      link_is_down[near_id] = down;
      link_is_down[far_id] = down;
      invalidate();
    endfunction

    function void set_node_faulty(sr_coords_t node, bit faulty);
      int unsigned id;
      id = node_index(node);
      this.faulty[id] = faulty;
      invalidate();
    endfunction

    function void clear_faults();
      foreach (faulty[i]) faulty[i] = 0;
      foreach (link_is_down[i]) link_is_down[i] = 0;
      foreach (labels[i]) labels[i] = LabelSafe;
      invalidate();
    endfunction

    function bit link_down(sr_coords_t node, sr_port_t port);
      int unsigned id;
      id = node_index(node) * MaxNetPorts + int'(port) - 1;
      return link_is_down[id];
    endfunction

    // Both ends see a link alike, and a faulty node is faulty to every neighbor
    virtual function bit neighbor_faulty(int unsigned id, sr_port_t port, int unsigned far_id);
      int unsigned link_id;
      link_id = id * MaxNetPorts + port - 1;
      return link_is_down[link_id] || faulty[far_id];
    endfunction

    virtual function sr_label_e start_label(int unsigned id);
      return faulty[id] ? LabelFaulty : LabelSafe;
    endfunction

    // Link up and neighbor fault-free, seen from node
    function bit port_alive(sr_coords_t node, sr_port_t port);
      int unsigned id;
      if (!exists(node, port)) return 0;
      id = node_index(node);
      return !neighbor_faulty(id, port, node_index(neighbor(node, port)));
    endfunction

    // LABELS AND MASKS

    function sr_label_e label(sr_coords_t node, int unsigned subnet);
      return label_of(node_index(node), subnet);
    endfunction

    function void compute_labels();
      fill_labels();
      invalidate();
    endfunction

    function logic [MaxNetPorts-1:0] alive(sr_coords_t node);
      return alive_from(node_index(node), node);
    endfunction

    function logic [MaxSubnets-1:0][3:0] usable(sr_coords_t node, sr_ref_mesh kept = null);
      return usable_from(node_index(node), node, kept);
    endfunction

    function bit hop_safe(sr_coords_t node, sr_port_t port, int unsigned subnet);
      return safe_from(node_index(node), node, port, subnet);
    endfunction

    // Node is the neighbor reached by an ld hop on port
    function bit dead_end(sr_coords_t node, sr_port_t port, int unsigned subnet);
      return dead_end_from(node_index(node), node, port, subnet);
    endfunction

    function sr_sb_word_t word(sr_coords_t node);
      return word_at(node_index(node));
    endfunction

    function sr_route_t route_at(sr_coords_t node, sr_port_t arrive, bit arrive_vc, bit fresh,
                                 sr_coords_t dst, logic [1:0] plane, sr_net_e net, bit ordered,
                                 bit suspect);
      return ref_route(num_dims, node, extent, arrive, fresh, dst, plane, net, ordered, suspect,
                       usable(node), alive(node), int'(arrive_vc));
    endfunction

    // WALK

    function int unsigned manhattan(sr_coords_t a, sr_coords_t b);
      int unsigned sum;
      sum = 0;
      for (int d = 0; d < int'(num_dims); d++)
        sum += (a[d] > b[d]) ? int'(a[d]) - int'(b[d]) : int'(b[d]) - int'(a[d]);
      return sum;
    endfunction

    protected function int unsigned state_id(sr_coords_t node, sr_port_t arrive,
                                             logic [1:0] plane, sr_net_e net, bit suspect);
      return ((node_index(node) * MaxPorts + int'(arrive)) * 4 + int'(plane)) * 4 +
             int'(net) * 2 + int'(suspect);
    endfunction

    // Follows every candidate of every route from src to dst, depth first. The
    // outcome from a router depends only on its arrival port, plane, network and
    // suspect flag, so it is kept per destination and reused by later sources. Returns 0 when
    // every path arrives within the hop bound, else a mask of Walk* flags.
    function int walk_all(sr_coords_t src, sr_coords_t dst, bit ordered, output sr_walk_t result);
      return walk_from(src, route_at(src, PortLocal, 1'b0, 1'b1, dst, '0, NetInc, ordered, 1'b0),
                       -1, dst, ordered, result);
    endfunction

    // The same walk from a packet at node that carries route, which may have been
    // computed under other labels, and arrived on channel start_channel (-1 for
    // none). Every later route uses the present labels.
    function int walk_from(sr_coords_t src, sr_route_t start_route, int start_channel,
                           sr_coords_t dst, bit ordered, output sr_walk_t result);
      sr_coords_t  stack_node[$];
      sr_route_t   stack_route[$];
      int          stack_next[$];
      int          stack_state[$];
      int          stack_channel[$];
      bit          acc_fail[$];
      bit          acc_loop[$];
      bit          acc_dead[$];
      int          acc_min[$];
      int          acc_max[$];
      longint      acc_paths[$];
      int          flags;

      result = '{default: 0};
      result.min_hops = -1;
      if (memo_dst != int'(node_index(dst)) || memo_ordered != ordered) begin
        foreach (color[i]) color[i] = 0;
        memo_dst = node_index(dst);
        memo_ordered = ordered;
      end

      // Start frame, state -1 because its route is not shared
      stack_node.push_back(src);
      stack_route.push_back(start_route);
      stack_next.push_back(0);
      stack_state.push_back(-1);
      stack_channel.push_back(start_channel);
      acc_fail.push_back(0);
      acc_loop.push_back(0);
      acc_dead.push_back(0);
      acc_min.push_back(-1);
      acc_max.push_back(-1);
      acc_paths.push_back(0);
      result.routes++;

      while (stack_node.size() > 0) begin
        int top;
        sr_route_t route;
        top = stack_node.size() - 1;
        route = stack_route[top];

        // Terminal routes
        if (stack_next[top] == 0) begin
          if (route.sink) begin
            acc_fail[top] = 1;
            stack_next[top] = 2;
          end else if (route.cand_valid[0] && route.cand_port[0] == PortLocal) begin
            if (stack_node[top] == dst && route.cand_valid == 2'b01) begin
              acc_min[top] = 0;
              acc_max[top] = 0;
              acc_paths[top] = 1;
            end else begin
              acc_dead[top] = 1;
            end
            stack_next[top] = 2;
          end
        end

        if (stack_next[top] < 2) begin
          int which;
          sr_port_t port;
          sr_coords_t next;
          int child;
          which = stack_next[top];
          stack_next[top]++;
          if (!route.cand_valid[which]) continue;
          port = route.cand_port[which];
          if (port == PortLocal || !port_alive(stack_node[top], port)) begin
            acc_dead[top] = 1;
            continue;
          end
          next = neighbor(stack_node[top], port);
          child = state_id(next, ref_reverse(port), route.plane, route.net, route.suspect);
          if (cdg_on) add_dependency(stack_channel[top], stack_node[top], port, route);
          if (color[child] == 1) begin
            acc_loop[top] = 1;
          end else if (color[child] == 2) begin
            acc_fail[top] |= memo_fail[child];
            acc_loop[top] |= memo_loop[child];
            acc_dead[top] |= memo_dead[child];
            if (memo_min[child] >= 0) begin
              if (acc_min[top] < 0 || memo_min[child] + 1 < acc_min[top])
                acc_min[top] = memo_min[child] + 1;
              if (memo_max[child] + 1 > acc_max[top]) acc_max[top] = memo_max[child] + 1;
              acc_paths[top] += memo_paths[child];
            end
          end else begin
            color[child] = 1;
            stack_node.push_back(next);
            stack_route.push_back(route_at(next, ref_reverse(port),
                                           ref_vc(num_dims, route.plane, route.net, port), 1'b0,
                                           dst, route.plane, route.net, ordered, route.suspect));
            stack_next.push_back(0);
            stack_state.push_back(child);
            stack_channel.push_back(channel(stack_node[top], port, route));
            acc_fail.push_back(0);
            acc_loop.push_back(0);
            acc_dead.push_back(0);
            acc_min.push_back(-1);
            acc_max.push_back(-1);
            acc_paths.push_back(0);
            result.routes++;
          end
          continue;
        end

        // Frame done, fold into the parent
        begin
          int state;
          state = stack_state[top];
          if (state < 0) begin
            result.failure = acc_fail[top];
            result.loop = acc_loop[top];
            result.dead_hop = acc_dead[top];
            result.min_hops = acc_min[top];
            result.max_hops = acc_max[top];
            result.paths = acc_paths[top];
          end else begin
            color[state] = 2;
            memo_fail[state] = acc_fail[top];
            memo_loop[state] = acc_loop[top];
            memo_dead[state] = acc_dead[top];
            memo_min[state] = acc_min[top];
            memo_max[state] = acc_max[top];
            memo_paths[state] = acc_paths[top];
          end
          void'(stack_node.pop_back());
          void'(stack_route.pop_back());
          void'(stack_next.pop_back());
          void'(stack_state.pop_back());
          void'(stack_channel.pop_back());
          void'(acc_fail.pop_back());
          void'(acc_loop.pop_back());
          void'(acc_dead.pop_back());
          void'(acc_min.pop_back());
          void'(acc_max.pop_back());
          void'(acc_paths.pop_back());
          if (state >= 0) begin
            int parent;
            parent = stack_node.size() - 1;
            acc_fail[parent] |= memo_fail[state];
            acc_loop[parent] |= memo_loop[state];
            acc_dead[parent] |= memo_dead[state];
            if (memo_min[state] >= 0) begin
              if (acc_min[parent] < 0 || memo_min[state] + 1 < acc_min[parent])
                acc_min[parent] = memo_min[state] + 1;
              if (memo_max[state] + 1 > acc_max[parent]) acc_max[parent] = memo_max[state] + 1;
              acc_paths[parent] += memo_paths[state];
            end
          end
        end
      end

      result.over_bound = result.max_hops > int'(hop_bound);
      flags = 0;
      if (result.failure) flags |= WalkFailure;
      if (result.loop) flags |= WalkLoop;
      if (result.over_bound) flags |= WalkOverBound;
      if (result.dead_hop) flags |= WalkDeadHop;
      return flags;
    endfunction

    // CHANNEL DEPENDENCIES

    // A channel is a network port of a node with one VC of a class
    function int channel(sr_coords_t node, sr_port_t port, sr_route_t route);
      return (int'(node_index(node)) * MaxNetPorts + int'(port) - 1) * 2 +
             int'(ref_vc(num_dims, route.plane, route.net, port));
    endfunction

    function string channel_text(int id);
      string names[4] = '{"x", "y", "z", "w"};
      sr_coords_t node;
      int port;
      string text;
      node = coords(id / (2 * MaxNetPorts));
      port = (id / 2) % MaxNetPorts + 1;
      text = $sformatf("(%0d", node[0]);
      for (int d = 1; d < int'(num_dims); d++) text = {text, $sformatf(",%0d", node[d])};
      return $sformatf("%s) %s%s VC%0d", text, names[(port - 1) / 2], port % 2 == 0 ? "-" : "+",
                       id % 2);
    endfunction

    function void cdg_clear();
      if (edge_seen.size() != num_nodes * num_nodes * 4 * MaxNetPorts * MaxNetPorts)
        edge_seen = new[num_nodes * num_nodes * 4 * MaxNetPorts * MaxNetPorts];
      for (int i = 0; i < edge_from.size(); i++) begin
        int key;
        key = edge_from[i] * int'(num_nodes) * 2 * MaxNetPorts + edge_to[i];
        edge_seen[key] = 0;
      end
      edge_from.delete();
      edge_to.delete();
    endfunction

    protected function void add_dependency(int from, sr_coords_t node, sr_port_t port,
                                           sr_route_t route);
      int to;
      int key;
      if (from < 0) return;
      to = channel(node, port, route);
      key = from * int'(num_nodes) * 2 * MaxNetPorts + to;
      if (edge_seen[key]) return;
      edge_seen[key] = 1;
      edge_from.push_back(from);
      edge_to.push_back(to);
    endfunction

    function int cdg_edges();
      return edge_from.size();
    endfunction

    // Removes channels without a dependency in, until none is left or a cycle
    // remains. Returns the cycle's channels, empty when the graph is acyclic.
    function void cdg_cycle(ref int cycle[$]);
      int channels;
      int in_count[];
      int first_out[];
      int out_next[];
      int first_in[];
      int in_next[];
      bit removed[];
      int ready[$];
      int on_path[];
      int at;
      channels = int'(num_nodes) * 2 * MaxNetPorts;
      cycle.delete();
      in_count = new[channels];
      first_out = new[channels];
      first_in = new[channels];
      removed = new[channels];
      out_next = new[edge_from.size()];
      in_next = new[edge_from.size()];
      foreach (first_out[i]) begin
        first_out[i] = -1;
        first_in[i] = -1;
      end
      foreach (edge_from[e]) begin
        out_next[e] = first_out[edge_from[e]];
        first_out[edge_from[e]] = e;
        in_next[e] = first_in[edge_to[e]];
        first_in[edge_to[e]] = e;
        in_count[edge_to[e]]++;
      end
      for (int c = 0; c < channels; c++) if (in_count[c] == 0) ready.push_back(c);
      while (ready.size() > 0) begin
        int c;
        c = ready.pop_front();
        removed[c] = 1;
        for (int e = first_out[c]; e >= 0; e = out_next[e]) begin
          in_count[edge_to[e]]--;
          if (in_count[edge_to[e]] == 0) ready.push_back(edge_to[e]);
        end
      end

      // Every channel left has a dependency in from another one left, so walking
      // those backwards must close a cycle
      at = -1;
      for (int c = 0; c < channels; c++) if (!removed[c]) begin
        at = c;
        break;
      end
      if (at < 0) return;
      on_path = new[channels];
      foreach (on_path[i]) on_path[i] = -1;
      while (on_path[at] < 0) begin
        on_path[at] = cycle.size();
        cycle.push_back(at);
        for (int e = first_in[at]; e >= 0; e = in_next[e]) begin
          if (!removed[edge_from[e]]) begin
            at = edge_from[e];
            break;
          end
        end
      end
      cycle = cycle[on_path[at]:$];
      cycle.reverse();
    endfunction

    // REACHABLE STATES

    // Every router a packet for dst can occupy, with the route it carries there,
    // over every candidate of every route from every source under the present
    // labels. The arrival route at dst is left out.
    function void reachable(sr_coords_t dst, bit ordered, ref sr_coords_t at_node[$],
                            ref sr_port_t at_arrive[$], ref sr_route_t at_route[$],
                            ref int at_channel[$]);
      bit seen[];
      int head;
      seen = new[num_nodes * MaxPorts * 16];
      at_node.delete();
      at_arrive.delete();
      at_route.delete();
      at_channel.delete();
      for (int unsigned s = 0; s < num_nodes; s++) begin
        sr_coords_t src;
        src = coords(s);
        if (src == dst || faulty[s]) continue;
        at_node.push_back(src);
        at_arrive.push_back(PortLocal);
        at_route.push_back(route_at(src, PortLocal, 1'b0, 1'b1, dst, '0, NetInc, ordered, 1'b0));
        at_channel.push_back(-1);
      end
      head = 0;
      while (head < at_node.size()) begin
        sr_route_t route;
        route = at_route[head];
        for (int i = 0; i < 2; i++) begin
          sr_port_t port;
          sr_coords_t next;
          int id;
          if (!route.cand_valid[i] || route.sink) continue;
          port = route.cand_port[i];
          if (port == PortLocal || !port_alive(at_node[head], port)) continue;
          next = neighbor(at_node[head], port);
          if (next == dst) continue;
          id = state_id(next, ref_reverse(port), route.plane, route.net, route.suspect);
          if (seen[id]) continue;
          seen[id] = 1;
          at_node.push_back(next);
          at_arrive.push_back(ref_reverse(port));
          at_route.push_back(route_at(next, ref_reverse(port),
                                      ref_vc(num_dims, route.plane, route.net, port), 1'b0, dst,
                                      route.plane, route.net, ordered, route.suspect));
          at_channel.push_back(channel(at_node[head], port, route));
        end
        head++;
      end
    endfunction

    // RE-ROUTE CLOSURE

    // Adds to the dependency graph every hop that a packet for dst can take
    // under the present labels, from every healthy source and from each seed
    // (a packet at seed_node that arrived on seed_arrive and VC seed_vc and
    // carries seed_route). With reroutes set a packet can also be re-routed at
    // any router it waits at. A re-route keeps the arrival port, the arrival
    // VC and so the channel the head holds, and recomputes the route from the
    // plane, network and suspect flag of the route carried. A seed's route is
    // taken as older than the present labels, so its re-route clears suspect.
    // Counts the packet states visited and the re-routes that change a route.
    function void cdg_closure(sr_coords_t dst, bit ordered, bit reroutes,
                              const ref sr_coords_t seed_node[$], const ref sr_port_t seed_arrive[$],
                              const ref bit seed_vc[$], const ref sr_route_t seed_route[$],
                              output int unsigned states, output int unsigned changed);
      bit          seen[];
      sr_coords_t  at_node[$];
      sr_port_t    at_arrive[$];
      bit          at_vc[$];
      sr_route_t   at_route[$];
      bit          at_seed[$];
      int          head;
      seen = new[num_nodes * MaxPorts * 2 * 16];
      states = 0;
      changed = 0;

      // Fresh packets, then seeds
      for (int unsigned s = 0; s < num_nodes; s++) begin
        sr_coords_t src;
        src = coords(s);
        if (src == dst || faulty[s]) continue;
        seen[closure_id(src, PortLocal, 1'b0, '0, NetInc, 1'b0)] = 1;
        at_node.push_back(src);
        at_arrive.push_back(PortLocal);
        at_vc.push_back(1'b0);
        at_route.push_back(route_at(src, PortLocal, 1'b0, 1'b1, dst, '0, NetInc, ordered, 1'b0));
        at_seed.push_back(1'b0);
      end
      foreach (seed_node[i]) begin
        at_node.push_back(seed_node[i]);
        at_arrive.push_back(seed_arrive[i]);
        at_vc.push_back(seed_vc[i]);
        at_route.push_back(seed_route[i]);
        at_seed.push_back(1'b1);
      end

      head = 0;
      while (head < at_node.size()) begin
        sr_coords_t node;
        sr_port_t   arrive;
        bit         vc;
        sr_route_t  route;
        int         in_channel;
        node = at_node[head];
        arrive = at_arrive[head];
        vc = at_vc[head];
        route = at_route[head];
        head++;
        states++;
        if (route.sink || (route.cand_valid[0] && route.cand_port[0] == PortLocal)) continue;
        in_channel = -1;
        if (arrive != PortLocal)
          in_channel = (int'(node_index(neighbor(node, arrive))) * MaxNetPorts +
                        int'(ref_reverse(arrive)) - 1) * 2 + int'(vc);

        // Hops
        for (int i = 0; i < 2; i++) begin
          sr_port_t   port;
          sr_coords_t next;
          bit         next_vc;
          int unsigned id;
          if (!route.cand_valid[i]) continue;
          port = route.cand_port[i];
          if (port == PortLocal || !port_alive(node, port)) continue;
          add_dependency(in_channel, node, port, route);
          next = neighbor(node, port);
          next_vc = ref_vc(num_dims, route.plane, route.net, port);
          id = closure_id(next, ref_reverse(port), next_vc, route.plane, route.net, route.suspect);
          if (seen[id]) continue;
          seen[id] = 1;
          at_node.push_back(next);
          at_arrive.push_back(ref_reverse(port));
          at_vc.push_back(next_vc);
          at_route.push_back(route_at(next, ref_reverse(port), next_vc, 1'b0, dst, route.plane,
                                      route.net, ordered, route.suspect));
          at_seed.push_back(1'b0);
        end

        // Re-route where the head waits. At the local input it is fresh and
        // gives the same route again.
        if (reroutes && arrive != PortLocal) begin
          bit suspect;
          int unsigned id;
          sr_route_t again;
          suspect = at_seed[head - 1] ? 1'b0 : route.suspect;
          id = closure_id(node, arrive, vc, route.plane, route.net, suspect);
          if (!seen[id]) begin
            seen[id] = 1;
            again = route_at(node, arrive, vc, 1'b0, dst, route.plane, route.net, ordered, suspect);
            if (again != route) changed++;
            at_node.push_back(node);
            at_arrive.push_back(arrive);
            at_vc.push_back(vc);
            at_route.push_back(again);
            at_seed.push_back(1'b0);
          end
        end
      end
    endfunction

    // Route inputs of a packet state: router, arrival port and VC, and the
    // plane, network and suspect flag carried before the router
    protected function int unsigned closure_id(sr_coords_t node, sr_port_t arrive, bit vc,
                                               logic [1:0] plane, sr_net_e net, bit suspect);
      return (((node_index(node) * MaxPorts + int'(arrive)) * 2 + int'(vc)) * 4 + int'(plane)) * 4 +
             int'(net) * 2 + int'(suspect);
    endfunction

  endclass

  // LABEL AND EPOCH MODEL

  // The label map keeps what each router sees at its own end of each link, so a
  // link whose two ends change at different cycles and an override that names
  // one neighbor can be modeled. It shares the labels and masks of the grid
  // with the mesh above and calls nothing of the route function.

  function automatic bit ref_epoch_newer(sr_epoch_t a, sr_epoch_t b);
    int unsigned diff;
    diff = (int'(a) - int'(b)) & 15;
    return diff >= 1 && diff <= 7;
  endfunction

  class sr_ref_label_map extends sr_ref_grid;
    bit          link_up[];   // node * MaxNetPorts + port - 1, this router's own end
    bit          named[];     // override, node * MaxNetPorts + port - 1
    bit          removal[];

    function new(int unsigned num_dims, sr_coords_t extent);
      super.new(num_dims, extent);
      link_up = new[num_nodes * MaxNetPorts];
      named = new[num_nodes * MaxNetPorts];
      removal = new[num_nodes];
      all_up();
    endfunction

    // NODES AND PORTS

    function int unsigned subnets();
      return ref_num_subnets(num_dims);
    endfunction

    function int unsigned far_port(int unsigned port);
      return (port % 2 == 0) ? port - 1 : port + 1;
    endfunction

    // FAULT MAP

    function void all_up();
      for (int unsigned id = 0; id < num_nodes; id++) begin
        removal[id] = 0;
        for (int unsigned port = 1; port <= MaxNetPorts; port++) begin
          link_up[id * MaxNetPorts + port - 1] = has_port(id, sr_port_t'(port));
          named[id * MaxNetPorts + port - 1] = 0;
        end
      end
    endfunction

    function void set_end(int unsigned id, int unsigned port, bit up);
      link_up[id * MaxNetPorts + port - 1] = up && has_port(id, sr_port_t'(port));
    endfunction

    function bit end_up(int unsigned id, int unsigned port);
      return link_up[id * MaxNetPorts + port - 1];
    endfunction

    // A router with no link up at its own end
    function bit isolated(int unsigned id);
      for (int unsigned port = 1; port <= 2 * num_dims; port++) if (end_up(id, port)) return 0;
      return 1;
    endfunction

    // The neighbor counts as faulty at this router
    function bit counts_faulty(int unsigned id, int unsigned port);
      return neighbor_faulty(id, sr_port_t'(port), far_node(id, sr_port_t'(port)));
    endfunction

    virtual function bit neighbor_faulty(int unsigned id, sr_port_t port, int unsigned far_id);
      if (!end_up(id, port)) return 1;
      if (named[id * MaxNetPorts + port - 1]) return 1;
      return removal[far_id];
    endfunction

    // A removing router labels itself by the rule like any other, and the
    // testbench also accepts faulty for it
    virtual function sr_label_e start_label(int unsigned id);
      return LabelSafe;
    endfunction

    // LABELS AND WORD

    function sr_label_e label(int unsigned id, int unsigned subnet);
      return label_of(id, subnet);
    endfunction

    function void compute_labels();
      fill_labels();
    endfunction

    function logic [MaxNetPorts-1:0] alive(int unsigned id);
      return alive_at(id);
    endfunction

    function logic [MaxSubnets-1:0][3:0] usable(int unsigned id);
      return usable_at(id);
    endfunction

    // Epoch, stability and settled are left zero
    function sr_sb_word_t word(int unsigned id);
      sr_sb_word_t w;
      w = word_at(id);
      w.removal = removal[id];
      return w;
    endfunction

  endclass

endpackage
