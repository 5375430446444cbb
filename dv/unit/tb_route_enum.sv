module tb_route_enum;
  import sr_pkg::*;
  import sr_ref_pkg::*;

  string test_name;
  string mode;
  string report_dir;
  bit reroutes;
  bit union_graph;
  int unsigned num_dims;
  int unsigned route_budget;
  sr_coords_t extent;
  sr_ref_mesh mesh;
  int unsigned checks;
  int unsigned errors;
  longint unsigned routes;

  // Totals over the fault sets of one group
  int unsigned faults;
  int unsigned faults_hit;
  int unsigned pairs;
  int unsigned pairs_failure;
  int unsigned pairs_loop;
  int unsigned pairs_bound;
  int unsigned pairs_dead;
  int unsigned pairs_near;
  int unsigned worst_extra;
  int unsigned cycles;
  int unsigned most_edges;
  int unsigned transition_cycles;
  longint unsigned reroute_states;
  longint unsigned reroutes_changed;

  // Fault-free reachable packet states per destination
  sr_coords_t clean_node[][$];
  sr_port_t   clean_arrive[][$];
  sr_route_t  clean_route[][$];
  int         clean_channel[][$];

  function automatic string coord_text(sr_coords_t node, int unsigned dims);
    string text;
    text = $sformatf("(%0d", node[0]);
    for (int d = 1; d < int'(dims); d++) text = {text, $sformatf(",%0d", node[d])};
    return {text, ")"};
  endfunction

  function automatic string port_text(sr_port_t port);
    string names[4] = '{"x", "y", "z", "w"};
    if (port == 0) return "local";
    return {names[ref_port_dim(port)], ref_port_minus(port) ? "-" : "+"};
  endfunction

  function automatic string flag_text(int flags);
    string text;
    text = "";
    if (flags & WalkFailure) text = {text, " failure"};
    if (flags & WalkLoop) text = {text, " loop"};
    if (flags & WalkOverBound) text = {text, " over-bound"};
    if (flags & WalkDeadHop) text = {text, " dead-hop"};
    return text;
  endfunction

  task automatic fail(string reason);
    $display("TEST FAIL %s: %s", test_name, reason);
    $fatal(1, "%s", reason);
  endtask

  task automatic count_routes(int unsigned n);
    routes += n;
    if (routes > route_budget) fail($sformatf("watchdog, over %0d route computations", route_budget));
  endtask

  task automatic clear_totals();
    faults = 0;
    faults_hit = 0;
    pairs = 0;
    pairs_failure = 0;
    pairs_loop = 0;
    pairs_bound = 0;
    pairs_dead = 0;
    pairs_near = 0;
    worst_extra = 0;
    cycles = 0;
    most_edges = 0;
    reroute_states = 0;
    reroutes_changed = 0;
  endtask

  // The last plane has no escape in the top hd row, so a packet whose source
  // and destination both lie in that row and differ along the last plane's ld
  // leaves the row for one hop
  function automatic bit top_row_pair(sr_coords_t src, sr_coords_t dst);
    int unsigned hd;
    int unsigned ld;
    hd = (num_dims == 3) ? 1 : 2;
    ld = (num_dims == 3) ? 2 : 3;
    return src[hd] == extent[hd] && dst[hd] == extent[hd] && src[ld] != dst[ld];
  endfunction

  // A packet for the top row corner on the last plane's ld = extent face climbs
  // that face from two rows below the top, so from the two upper rows it first
  // goes down, unless it starts on that face
  function automatic int unsigned corner_extra(sr_coords_t src, sr_coords_t dst);
    int unsigned hd;
    int unsigned ld;
    hd = (num_dims == 3) ? 1 : 2;
    ld = (num_dims == 3) ? 2 : 3;
    if (dst[hd] != extent[hd] || dst[ld] != extent[ld] || src[ld] == extent[ld]) return 0;
    if (int'(src[hd]) + 2 <= int'(extent[hd])) return 0;
    return 2 * (int'(src[hd]) + 2 - int'(extent[hd]));
  endfunction

  // FAULT-FREE MESH

  // Every path arrives in the Manhattan distance, two hops more for a top row
  // pair, or as corner_extra() gives for the far top corner, and the channel
  // dependency graph has no cycle
  task automatic check_fault_free();
    sr_walk_t walk;
    int flags;
    int unsigned detour_pairs;
    int unsigned longer_pairs;
    int unsigned corner_pairs;
    longint unsigned paths;
    int cycle[$];
    detour_pairs = 0;
    corner_pairs = 0;
    longer_pairs = 0;
    paths = 0;
    mesh.clear_faults();
    mesh.compute_labels();
    for (int unsigned id = 0; id < mesh.num_nodes; id++)
      for (int unsigned subnet = 0; subnet < ref_num_subnets(num_dims); subnet++)
        if (mesh.label(mesh.coords(id), subnet) != LabelSafe)
          fail($sformatf("node %s is not safe in subnetwork %0d of the fault-free mesh",
                         coord_text(mesh.coords(id), num_dims), subnet));
    mesh.cdg_clear();
    mesh.cdg_on = 1;
    for (int unsigned d = 0; d < mesh.num_nodes; d++) begin
      for (int unsigned s = 0; s < mesh.num_nodes; s++) begin
        sr_coords_t src;
        sr_coords_t dst;
        int unsigned expected;
        src = mesh.coords(s);
        dst = mesh.coords(d);
        expected = mesh.manhattan(src, dst) + corner_extra(src, dst);
        if (corner_extra(src, dst) > 0) begin
          corner_pairs++;
        end else if (top_row_pair(src, dst)) begin
          expected += 2;
          detour_pairs++;
        end
        flags = mesh.walk_all(src, dst, 1'b0, walk);
        count_routes(walk.routes);
        checks++;
        if (s != d) paths += walk.paths;
        if (walk.max_hops > int'(mesh.manhattan(src, dst))) longer_pairs++;
        if (flags != 0 || walk.min_hops != int'(expected) || walk.max_hops != int'(expected)) begin
          errors++;
          if (errors <= 10)
            $display("ERROR fault-free %s -> %s:%s hops %0d..%0d, expected %0d",
                     coord_text(src, num_dims), coord_text(dst, num_dims), flag_text(flags),
                     walk.min_hops, walk.max_hops, expected);
        end
      end
    end
    mesh.cdg_on = 0;
    mesh.cdg_cycle(cycle);
    $display("fault-free %0dD mesh: %0d pairs walked, %0d errors, %0d top row pairs, %0d dependencies",
             num_dims, checks, errors, detour_pairs, mesh.cdg_edges());
    $display("MEASURE fault_free_top_row_pairs_%0dd %0d pairs target none", num_dims, detour_pairs);
    $display("MEASURE fault_free_corner_pairs_%0dd %0d pairs target none", num_dims, corner_pairs);
    $display("MEASURE fault_free_paths_%0dd %0d paths target none", num_dims, paths);
    $display("MEASURE fault_free_pairs_over_manhattan_%0dd %0d pairs target none", num_dims,
             longer_pairs);
    if (checks == 0) fail("no pair was walked on the fault-free mesh");
    if (errors != 0) fail($sformatf("%0d fault-free pairs missed the expected hop count", errors));
    if (mesh.cdg_edges() == 0) fail("no channel dependency was recorded on the fault-free mesh");
    if (cycle.size() != 0) fail({"fault-free channel dependency cycle:", cycle_text(cycle)});
  endtask

  function automatic string cycle_text(int cycle[$]);
    string text;
    text = "";
    foreach (cycle[i]) text = {text, " ", mesh.channel_text(cycle[i]), i + 1 < cycle.size() ? "," : ""};
    return text;
  endfunction

  // ONE FAULT SET

  // Walks every pair of healthy nodes under the labels of the present fault map,
  // lists the pairs that do not arrive within the hop bound, and checks the
  // channel dependency graph of all those walks for a cycle
  task automatic walk_fault_set(int file, string name, sr_coords_t near_a, sr_coords_t near_b,
                                output int unsigned hit);
    sr_walk_t walk;
    int flags;
    string lines[$];
    int cycle[$];
    if (!union_graph) mesh.cdg_clear();
    mesh.cdg_on = 1;
    for (int unsigned d = 0; d < mesh.num_nodes; d++) begin
      if (mesh.faulty[d]) continue;
      for (int unsigned s = 0; s < mesh.num_nodes; s++) begin
        sr_coords_t src;
        sr_coords_t dst;
        int unsigned distance;
        bit near;
        if (s == d || mesh.faulty[s]) continue;
        src = mesh.coords(s);
        dst = mesh.coords(d);
        distance = mesh.manhattan(src, dst);
        flags = mesh.walk_all(src, dst, 1'b0, walk);
        count_routes(walk.routes);
        checks++;
        if (walk.max_hops > int'(distance) && walk.max_hops - int'(distance) > int'(worst_extra))
          worst_extra = walk.max_hops - distance;
        if (flags == 0) continue;
        near = mesh.manhattan(dst, near_a) <= 1 || mesh.manhattan(dst, near_b) <= 1;
        lines.push_back($sformatf("  %s -> %s:%s%s", coord_text(src, num_dims),
                                  coord_text(dst, num_dims), flag_text(flags),
                                  near ? ", destination next to the fault" : ""));
        pairs++;
        if (near) pairs_near++;
        if (flags & WalkFailure) pairs_failure++;
        if (flags & WalkLoop) pairs_loop++;
        if (flags & WalkOverBound) pairs_bound++;
        if (flags & WalkDeadHop) pairs_dead++;
      end
    end
    mesh.cdg_on = 0;
    if (reroutes) add_reroute_edges();
    faults++;
    if (mesh.cdg_edges() > int'(most_edges)) most_edges = mesh.cdg_edges();
    mesh.cdg_cycle(cycle);
    if (cycle.size() != 0) begin
      cycles++;
      $display("ERROR %s: channel dependency cycle:%s", name, cycle_text(cycle));
      $fdisplay(file, "%s: channel dependency cycle:%s", name, cycle_text(cycle));
    end
    hit = lines.size();
    if (lines.size() > 0) begin
      faults_hit++;
      $fdisplay(file, "%s: %0d pairs", name, lines.size());
      foreach (lines[i]) $fdisplay(file, "%s", lines[i]);
    end
  endtask

  // Re-routes under the labels of the fault set, from every packet state
  // reachable for each destination
  task automatic add_reroute_edges();
    sr_coords_t no_node[$];
    sr_port_t no_port[$];
    bit no_vc[$];
    sr_route_t no_route[$];
    for (int unsigned d = 0; d < mesh.num_nodes; d++) begin
      int unsigned states;
      int unsigned changed;
      if (mesh.faulty[d]) continue;
      mesh.cdg_closure(mesh.coords(d), 1'b0, 1'b1, no_node, no_port, no_vc, no_route, states,
                       changed);
      count_routes(states);
      reroute_states += states;
      reroutes_changed += changed;
    end
  endtask

  task automatic report_totals(string group, string what);
    $display("%s: %0d fault sets, %0d with residual pairs, %0d pairs, %0d with the destination next to a fault",
             group, faults, faults_hit, pairs, pairs_near);
    $display("MEASURE %s_%0dd_fault_sets %0d %s target none", group, num_dims, faults, what);
    $display("MEASURE %s_%0dd_sets_with_pairs %0d %s target none", group, num_dims, faults_hit, what);
    $display("MEASURE %s_%0dd_pairs %0d pairs target none", group, num_dims, pairs);
    $display("MEASURE %s_%0dd_pairs_near_fault %0d pairs target none", group, num_dims, pairs_near);
    $display("MEASURE %s_%0dd_failure_pairs %0d pairs target none", group, num_dims, pairs_failure);
    $display("MEASURE %s_%0dd_loop_pairs %0d pairs target none", group, num_dims, pairs_loop);
    $display("MEASURE %s_%0dd_over_bound_pairs %0d pairs target none", group, num_dims, pairs_bound);
    $display("MEASURE %s_%0dd_dead_hop_pairs %0d pairs target none", group, num_dims, pairs_dead);
    $display("MEASURE %s_%0dd_worst_extra_hops %0d hops target none", group, num_dims, worst_extra);
    $display("MEASURE %s_%0dd_cdg_cycles %0d sets target none", group, num_dims, cycles);
    $display("MEASURE %s_%0dd_most_dependencies %0d edges target none", group, num_dims, most_edges);
    if (reroutes) begin
      $display("%s: %0d packet states with re-routes, %0d re-routes change the route", group,
               reroute_states, reroutes_changed);
      $display("MEASURE %s_%0dd_reroute_states %0d states target none", group, num_dims,
               reroute_states);
      $display("MEASURE %s_%0dd_reroutes_changed %0d states target none", group, num_dims,
               reroutes_changed);
    end
  endtask

  // SINGLE FAULTS

  task automatic enumerate_links(int file);
    int unsigned hit;
    clear_totals();
    for (int unsigned id = 0; id < mesh.num_nodes; id++) begin
      for (int unsigned dim = 0; dim < num_dims; dim++) begin
        sr_coords_t node;
        sr_port_t port;
        node = mesh.coords(id);
        port = ref_dim_port(dim, 1'b0);
        if (!mesh.exists(node, port)) continue;
        mesh.clear_faults();
        mesh.set_link_down(node, port, 1'b1);
        mesh.compute_labels();
        walk_fault_set(file, $sformatf("link %s %s", coord_text(node, num_dims), port_text(port)),
                       node, mesh.neighbor(node, port), hit);
      end
    end
    report_totals("single_link", "links");
    if (faults == 0) fail("no link fault was enumerated");
    if (pairs != 0) fail($sformatf("%0d pairs fail under single link faults", pairs));
    if (reroutes && reroute_states == 0) fail("no re-route was made under single link faults");
    if (cycles != 0) fail($sformatf("%0d single link faults give a dependency cycle", cycles));
  endtask

  task automatic enumerate_nodes(int file);
    int unsigned hit;
    clear_totals();
    for (int unsigned id = 0; id < mesh.num_nodes; id++) begin
      sr_coords_t node;
      node = mesh.coords(id);
      mesh.clear_faults();
      mesh.set_node_faulty(node, 1'b1);
      mesh.compute_labels();
      walk_fault_set(file, $sformatf("node %s", coord_text(node, num_dims)), node, node, hit);
    end
    report_totals("single_node", "nodes");
    if (faults == 0) fail("no node fault was enumerated");
    if (pairs != 0) fail($sformatf("%0d pairs fail under single node faults", pairs));
    if (reroutes && reroute_states == 0) fail("no re-route was made under single node faults");
    if (cycles != 0) fail($sformatf("%0d single node faults give a dependency cycle", cycles));
  endtask

  // TRANSITION

  // Every packet state reachable on the fault-free mesh, for every destination
  task automatic collect_clean_states();
    int unsigned total;
    total = 0;
    mesh.clear_faults();
    mesh.compute_labels();
    clean_node = new[mesh.num_nodes];
    clean_arrive = new[mesh.num_nodes];
    clean_route = new[mesh.num_nodes];
    clean_channel = new[mesh.num_nodes];
    for (int unsigned d = 0; d < mesh.num_nodes; d++) begin
      mesh.reachable(mesh.coords(d), 1'b0, clean_node[d], clean_arrive[d], clean_route[d],
                     clean_channel[d]);
      total += clean_node[d].size();
    end
    $display("fault-free %0dD mesh: %0d reachable packet states", num_dims, total);
    if (total == 0) fail("no packet state was collected on the fault-free mesh");
  endtask

  // A packet that sits at a healthy router, did not arrive over the failed link
  // or from the failed node, keeps the route it carries without the candidates
  // whose port is down or whose next-hop route under the new labels is a
  // failure. When none is left it is re-routed as the specification says, with
  // its arrival port and VC, plane and network, suspect cleared because its
  // epoch is older, and the new labels. The dependency graph holds the new
  // routing function and these packets' paths, and with re-routes also every
  // re-route under the new labels on the way.
  task automatic transition_fault_set(int file, string name, sr_coords_t fault_node,
                                      sr_port_t fault_port, output int unsigned states,
                                      output int unsigned lost, output int unsigned on_face);
    sr_walk_t walk;
    int flags;
    sr_walk_t static_walk;
    int cycle[$];
    states = 0;
    lost = 0;
    on_face = 0;

    // Dependencies of the new routing function and of the packets under way
    if (!union_graph) mesh.cdg_clear();
    mesh.cdg_on = 1;
    for (int unsigned d = 0; d < mesh.num_nodes; d++) begin
      if (mesh.faulty[d]) continue;
      for (int unsigned s = 0; s < mesh.num_nodes; s++) begin
        if (s == d || mesh.faulty[s]) continue;
        void'(mesh.walk_all(mesh.coords(s), mesh.coords(d), 1'b0, static_walk));
        count_routes(static_walk.routes);
      end
    end
    for (int unsigned d = 0; d < mesh.num_nodes; d++) begin
      sr_coords_t dst;
      sr_coords_t seed_node[$];
      sr_port_t seed_arrive[$];
      bit seed_vc[$];
      sr_route_t seed_route[$];
      if (mesh.faulty[d]) continue;
      dst = mesh.coords(d);
      foreach (clean_node[d][i]) begin
        sr_coords_t node;
        sr_port_t arrive;
        sr_route_t route;
        sr_route_t kept;
        bit arrive_vc;
        int count;
        node = clean_node[d][i];
        arrive = clean_arrive[d][i];
        arrive_vc = clean_channel[d][i] >= 0 && clean_channel[d][i] % 2 == 1;
        route = clean_route[d][i];
        if (mesh.faulty[mesh.node_index(node)]) continue;
        if (arrive != PortLocal && !mesh.port_alive(node, arrive)) continue;
        states++;
        kept = route;
        kept.cand_valid = '0;
        kept.cand_port = '0;
        count = 0;
        for (int c = 0; c < 2; c++) begin
          sr_port_t port;
          sr_route_t next_route;
          port = route.cand_port[c];
          if (!route.cand_valid[c] || !mesh.port_alive(node, port)) continue;
          next_route = mesh.route_at(mesh.neighbor(node, port), ref_reverse(port),
                                     ref_vc(num_dims, route.plane, route.net, port), 1'b0, dst,
                                     route.plane, route.net, 1'b0, route.suspect);
          if (next_route.sink) continue;
          kept.cand_port[count] = port;
          kept.cand_valid[count] = 1'b1;
          count++;
        end
        // The head's epoch is older than the new one, so suspect is cleared
        if (count == 0)
          kept = mesh.route_at(node, arrive, arrive_vc, arrive == PortLocal, dst, route.plane,
                               route.net, 1'b0, 1'b0);
        seed_node.push_back(node);
        seed_arrive.push_back(arrive);
        seed_vc.push_back(arrive_vc);
        seed_route.push_back(kept);
        flags = mesh.walk_from(node, kept, clean_channel[d][i], dst, 1'b0, walk);
        count_routes(walk.routes);
        checks++;
        if (flags == 0) continue;
        lost++;
        if (face_case(node, arrive, route, dst, fault_node, fault_port)) on_face++;
        if (lost <= 40)
          $fdisplay(file, "  %s at %s from %s, P%0d %s%s, carried %s %s:%s", name,
                    coord_text(node, num_dims), port_text(arrive), route.plane,
                    route.net == NetDec ? "dec" : "inc", count == 0 ? ", re-routed" : "",
                    port_text(route.cand_port[0]),
                    route.cand_valid[1] ? port_text(route.cand_port[1]) : "-",
                    $sformatf(" to %s%s", coord_text(dst, num_dims), flag_text(flags)));
      end
      if (reroutes) begin
        int unsigned visited;
        int unsigned changed;
        mesh.cdg_closure(dst, 1'b0, 1'b1, seed_node, seed_arrive, seed_vc, seed_route, visited,
                         changed);
        count_routes(visited);
        reroute_states += visited;
        reroutes_changed += changed;
      end
    end
    mesh.cdg_on = 0;
    mesh.cdg_cycle(cycle);
    if (cycle.size() != 0) begin
      transition_cycles++;
      $display("ERROR %s: channel dependency cycle with packets under way:%s", name, cycle_text(cycle));
      $fdisplay(file, "%s: channel dependency cycle with packets under way:%s", name, cycle_text(cycle));
    end
  endtask

  // The face case that the far face run and the far top corner rules remove: in
  // the last plane, at a node of the ld = extent face reached by an ld hop, with
  // the destination one hd hop away on the face across the failed link
  function automatic bit face_case(sr_coords_t node, sr_port_t arrive, sr_route_t route,
                                   sr_coords_t dst, sr_coords_t fault_node, sr_port_t fault_port);
    int unsigned last;
    int unsigned ld;
    int unsigned hd;
    sr_coords_t far;
    last = ref_last_plane(num_dims);
    ld = ref_ld(num_dims, last);
    hd = ref_hd(num_dims, last);
    if (fault_port == PortLocal || ref_port_dim(fault_port) != hd) return 0;
    if (int'(route.plane) != int'(last)) return 0;
    if (arrive == PortLocal || ref_port_dim(arrive) != ld) return 0;
    if (node[ld] != extent[ld]) return 0;
    far = mesh.neighbor(fault_node, fault_port);
    return (node == fault_node && dst == far) || (node == far && dst == fault_node);
  endfunction

  task automatic enumerate_transitions(int file);
    int unsigned states;
    int unsigned lost;
    int unsigned on_face;
    int unsigned face_lost;
    int unsigned link_states;
    int unsigned link_lost;
    int unsigned link_hit;
    int unsigned node_states;
    int unsigned node_lost;
    int unsigned node_hit;
    link_states = 0;
    link_lost = 0;
    link_hit = 0;
    node_states = 0;
    node_lost = 0;
    node_hit = 0;
    face_lost = 0;
    transition_cycles = 0;
    reroute_states = 0;
    reroutes_changed = 0;
    collect_clean_states();
    for (int unsigned id = 0; id < mesh.num_nodes; id++) begin
      for (int unsigned dim = 0; dim < num_dims; dim++) begin
        sr_coords_t node;
        sr_port_t port;
        string name;
        node = mesh.coords(id);
        port = ref_dim_port(dim, 1'b0);
        if (!mesh.exists(node, port)) continue;
        mesh.clear_faults();
        mesh.set_link_down(node, port, 1'b1);
        mesh.compute_labels();
        name = $sformatf("link %s %s", coord_text(node, num_dims), port_text(port));
        transition_fault_set(file, name, node, port, states, lost, on_face);
        face_lost += on_face;
        link_states += states;
        link_lost += lost;
        if (lost > 0) begin
          link_hit++;
          $fdisplay(file, "%s: %0d of %0d packet states lost", name, lost, states);
        end
      end
    end
    for (int unsigned id = 0; id < mesh.num_nodes; id++) begin
      string name;
      mesh.clear_faults();
      mesh.set_node_faulty(mesh.coords(id), 1'b1);
      mesh.compute_labels();
      name = $sformatf("node %s", coord_text(mesh.coords(id), num_dims));
      transition_fault_set(file, name, mesh.coords(id), PortLocal, states, lost, on_face);
      face_lost += on_face;
      node_states += states;
      node_lost += lost;
      if (lost > 0) begin
        node_hit++;
        $fdisplay(file, "%s: %0d of %0d packet states lost", name, lost, states);
      end
    end
    $fdisplay(file, "total: links %0d of %0d states lost under %0d faults, nodes %0d of %0d under %0d faults",
              link_lost, link_states, link_hit, node_lost, node_states, node_hit);
    $display("transition: links %0d of %0d packet states lost (%0d faults), nodes %0d of %0d (%0d faults)",
             link_lost, link_states, link_hit, node_lost, node_states, node_hit);
    $display("MEASURE transition_link_%0dd_states %0d states target none", num_dims, link_states);
    $display("MEASURE transition_link_%0dd_lost %0d states target none", num_dims, link_lost);
    $display("MEASURE transition_link_%0dd_faults_with_loss %0d links target none", num_dims, link_hit);
    $display("MEASURE transition_node_%0dd_states %0d states target none", num_dims, node_states);
    $display("MEASURE transition_node_%0dd_lost %0d states target none", num_dims, node_lost);
    $display("MEASURE transition_node_%0dd_faults_with_loss %0d nodes target none", num_dims, node_hit);
    $display("MEASURE transition_face_case_%0dd_lost %0d states target none", num_dims, face_lost);
    $display("MEASURE transition_%0dd_cdg_cycles %0d faults target none", num_dims, transition_cycles);
    if (reroutes) begin
      $display("transition: %0d packet states with re-routes, %0d re-routes change the route",
               reroute_states, reroutes_changed);
      $display("MEASURE transition_%0dd_reroute_states %0d states target none", num_dims,
               reroute_states);
      $display("MEASURE transition_%0dd_reroutes_changed %0d states target none", num_dims,
               reroutes_changed);
      if (reroute_states == 0) fail("no re-route was made in the transitions");
    end
    if (link_states == 0 || node_states == 0) fail("no packet state was checked");
    if (transition_cycles != 0)
      fail($sformatf("%0d single faults give a dependency cycle with packets under way",
                     transition_cycles));
    if (link_lost + node_lost != 0)
      fail($sformatf("%0d packet states under way are lost, %0d of them in the face case",
                     link_lost + node_lost, face_lost));
  endtask

  // TWO FAULTS AND PLANE SETS

  // The corner cases of the requirements with two faults: two adjacent nodes,
  // and two dead links at one node, which covers edges, corners and a
  // destination behind two links. Residual pairs are the paper's routing
  // failure cases and are counted, a dependency cycle fails the test.
  task automatic enumerate_adjacent_nodes(int file);
    int unsigned hit;
    clear_totals();
    for (int unsigned id = 0; id < mesh.num_nodes; id++) begin
      for (int unsigned dim = 0; dim < num_dims; dim++) begin
        sr_coords_t node;
        sr_port_t port;
        node = mesh.coords(id);
        port = ref_dim_port(dim, 1'b0);
        if (!mesh.exists(node, port)) continue;
        mesh.clear_faults();
        mesh.set_node_faulty(node, 1'b1);
        mesh.set_node_faulty(mesh.neighbor(node, port), 1'b1);
        mesh.compute_labels();
        walk_fault_set(file, $sformatf("nodes %s %s", coord_text(node, num_dims),
                                       coord_text(mesh.neighbor(node, port), num_dims)),
                       node, mesh.neighbor(node, port), hit);
      end
    end
    report_totals("adjacent_nodes", "node pairs");
    $fdisplay(file, "total: %0d pairs in %0d of %0d sets", pairs, faults_hit, faults);
    if (faults == 0) fail("no node pair was enumerated");
    if (cycles != 0) fail($sformatf("%0d adjacent node pairs give a dependency cycle", cycles));
  endtask

  task automatic enumerate_links_at_node(int file);
    int unsigned hit;
    clear_totals();
    for (int unsigned id = 0; id < mesh.num_nodes; id++) begin
      sr_coords_t node;
      node = mesh.coords(id);
      for (int first = 1; first <= 2 * int'(num_dims); first++) begin
        for (int second = first + 1; second <= 2 * int'(num_dims); second++) begin
          if (!mesh.exists(node, sr_port_t'(first)) || !mesh.exists(node, sr_port_t'(second)))
            continue;
          mesh.clear_faults();
          mesh.set_link_down(node, sr_port_t'(first), 1'b1);
          mesh.set_link_down(node, sr_port_t'(second), 1'b1);
          mesh.compute_labels();
          walk_fault_set(file, $sformatf("links %s %s %s", coord_text(node, num_dims),
                                         port_text(sr_port_t'(first)), port_text(sr_port_t'(second))),
                         node, node, hit);
        end
      end
    end
    report_totals("links_at_node", "link pairs");
    $fdisplay(file, "total: %0d pairs in %0d of %0d sets", pairs, faults_hit, faults);
    if (faults == 0) fail("no link pair was enumerated");
    if (cycles != 0) fail($sformatf("%0d link pairs at one node give a dependency cycle", cycles));
  endtask

  // Every pair of dead links in_plane one instance of each plane, and every
  // triple of dead links around one node of it, for the dependency graph
  task automatic enumerate_plane_sets(int file);
    int unsigned hit;
    clear_totals();
    for (int unsigned plane = 0; plane <= ref_last_plane(num_dims); plane++) begin
      int unsigned ld;
      int unsigned hd;
      sr_coords_t links_node[$];
      sr_port_t links_port[$];
      ld = ref_ld(num_dims, plane);
      hd = ref_hd(num_dims, plane);

      // Plane instance through the middle of the other dimensions
      for (int unsigned id = 0; id < mesh.num_nodes; id++) begin
        sr_coords_t node;
        bit in_plane;
        node = mesh.coords(id);
        in_plane = 1;
        for (int d = 0; d < int'(num_dims); d++)
          if (d != int'(ld) && d != int'(hd) && node[d] != 1) in_plane = 0;
        if (!in_plane) continue;
        for (int k = 0; k < 2; k++) begin
          sr_port_t port;
          port = ref_dim_port(k == 0 ? ld : hd, 1'b0);
          if (mesh.exists(node, port)) begin
            links_node.push_back(node);
            links_port.push_back(port);
          end
        end
      end

      foreach (links_node[a]) begin
        for (int b = a + 1; b < links_node.size(); b++) begin
          mesh.clear_faults();
          mesh.set_link_down(links_node[a], links_port[a], 1'b1);
          mesh.set_link_down(links_node[b], links_port[b], 1'b1);
          mesh.compute_labels();
          walk_fault_set(file, $sformatf("P%0d links %s %s, %s %s", plane,
                                         coord_text(links_node[a], num_dims), port_text(links_port[a]),
                                         coord_text(links_node[b], num_dims), port_text(links_port[b])),
                         links_node[a], links_node[b], hit);
        end
      end

      // Three links: both hd links of a column pair and the ld link between them
      foreach (links_node[a]) begin
        sr_coords_t node;
        sr_coords_t side;
        node = links_node[a];
        if (links_port[a] != ref_dim_port(hd, 1'b0)) continue;
        if (!mesh.exists(node, ref_dim_port(ld, 1'b0))) continue;
        side = mesh.neighbor(node, ref_dim_port(ld, 1'b0));
        mesh.clear_faults();
        mesh.set_link_down(node, ref_dim_port(hd, 1'b0), 1'b1);
        mesh.set_link_down(side, ref_dim_port(hd, 1'b0), 1'b1);
        mesh.set_link_down(mesh.neighbor(node, ref_dim_port(hd, 1'b0)), ref_dim_port(ld, 1'b0), 1'b1);
        mesh.compute_labels();
        walk_fault_set(file, $sformatf("P%0d three links at %s", plane, coord_text(node, num_dims)),
                       node, side, hit);
      end
    end
    report_totals("plane_sets", "sets");
    if (faults == 0) fail("no plane fault set was enumerated");
    if (cycles != 0) fail($sformatf("%0d multi-link plane sets give a dependency cycle", cycles));
  endtask

  // MAIN

  initial begin
    string path;
    int file;
    if (!$value$plusargs("test=%s", test_name)) test_name = "route_enum";
    if (!$value$plusargs("dims=%d", num_dims)) num_dims = 3;
    if (!$value$plusargs("mode=%s", mode)) mode = "links";
    if (!$value$plusargs("report_dir=%s", report_dir)) report_dir = "build/reports";
    if (!$value$plusargs("route_budget=%d", route_budget)) route_budget = 1_000_000_000;
    reroutes = $test$plusargs("reroutes");

    // One graph over every fault set, so a cycle of edges from different sets is found
    union_graph = $test$plusargs("union");
    checks = 0;
    errors = 0;
    routes = 0;
    if (num_dims == 3) extent = {4'd0, 4'd3, 4'd3, 4'd3};
    else if (num_dims == 4) extent = {4'd2, 4'd2, 4'd2, 4'd2};
    else fail($sformatf("no build with %0d dimensions", num_dims));
    mesh = new(num_dims, extent);

    path = $sformatf("%s/%s.txt", report_dir, test_name);
    file = $fopen(path, "w");
    if (file == 0) fail($sformatf("cannot write %s", path));
    $fdisplay(file, "Routing enumeration of the %0dD build, mesh extent %s, %s.", num_dims,
              coord_text(extent, num_dims), mode);
    $fdisplay(file, "Written by tb_route_enum from the reference model with PN labels. A pair is listed");
    $fdisplay(file, "when some path reaches a sink (failure), revisits a state (loop), names a dead");
    $fdisplay(file, "port (dead-hop) or runs past %0d hops (over-bound).", mesh.hop_bound);

    check_fault_free();
    case (mode)
      "links": enumerate_links(file);
      "nodes": enumerate_nodes(file);
      "transition": enumerate_transitions(file);
      "adjacent_nodes": enumerate_adjacent_nodes(file);
      "links_at_node": enumerate_links_at_node(file);
      "plane_sets": enumerate_plane_sets(file);
      default: fail($sformatf("unknown mode %s", mode));
    endcase
    $fclose(file);
    $display("%0d walks, %0d route computations, report %s", checks, routes, path);
    $display("TEST PASS %s", test_name);
    $finish;
  end

endmodule
