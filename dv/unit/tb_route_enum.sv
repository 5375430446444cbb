module tb_route_enum;
  import sr_pkg::*;
  import sr_ref_pkg::*;

  string test_name;
  string report_dir;
  int unsigned num_dims;
  int unsigned route_budget;
  sr_coords_t extent;
  sr_ref_mesh mesh;
  int unsigned checks;
  int unsigned errors;
  longint unsigned routes;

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

  // FAULT-FREE MESH

  // Every path must arrive in exactly the Manhattan distance
  task automatic check_fault_free();
    sr_walk_t walk;
    int flags;
    for (int unsigned d = 0; d < mesh.num_nodes; d++) begin
      for (int unsigned s = 0; s < mesh.num_nodes; s++) begin
        sr_coords_t src;
        sr_coords_t dst;
        int unsigned distance;
        src = mesh.coords(s);
        dst = mesh.coords(d);
        distance = mesh.manhattan(src, dst);
        flags = mesh.walk_all(src, dst, 1'b0, walk);
        count_routes(walk.routes);
        checks++;
        if (flags != 0 || walk.min_hops != int'(distance) || walk.max_hops != int'(distance)) begin
          errors++;
          if (errors <= 10)
            $display("ERROR fault-free %s -> %s:%s hops %0d..%0d, distance %0d",
                     coord_text(src, num_dims), coord_text(dst, num_dims), flag_text(flags),
                     walk.min_hops, walk.max_hops, distance);
        end
      end
    end
  endtask

  // SINGLE-LINK FAULTS

  task automatic enumerate_links(int file);
    sr_walk_t walk;
    int flags;
    int unsigned faults;
    int unsigned faults_hit;
    int unsigned pairs;
    int unsigned pairs_failure;
    int unsigned pairs_loop;
    int unsigned pairs_bound;
    int unsigned pairs_dead;
    int unsigned pairs_at_link;
    int unsigned worst_extra;
    faults = 0;
    faults_hit = 0;
    pairs = 0;
    pairs_failure = 0;
    pairs_loop = 0;
    pairs_bound = 0;
    pairs_dead = 0;
    pairs_at_link = 0;
    worst_extra = 0;

    for (int unsigned id = 0; id < mesh.num_nodes; id++) begin
      for (int unsigned dim = 0; dim < num_dims; dim++) begin
        sr_coords_t node;
        sr_port_t port;
        string lines[$];
        node = mesh.coords(id);
        port = ref_dim_port(dim, 1'b0);
        if (!mesh.exists(node, port)) continue;
        faults++;
        mesh.clear_faults();
        mesh.set_link_down(node, port, 1'b1);
        mesh.compute_labels();

        for (int unsigned d = 0; d < mesh.num_nodes; d++) begin
          for (int unsigned s = 0; s < mesh.num_nodes; s++) begin
            sr_coords_t src;
            sr_coords_t dst;
            int unsigned distance;
            bit at_link;
            if (s == d) continue;
            src = mesh.coords(s);
            dst = mesh.coords(d);
            distance = mesh.manhattan(src, dst);
            flags = mesh.walk_all(src, dst, 1'b0, walk);
            count_routes(walk.routes);
            checks++;
            if (walk.max_hops > int'(distance) && walk.max_hops - int'(distance) > int'(worst_extra))
              worst_extra = walk.max_hops - distance;
            if (flags == 0) continue;
            at_link = dst == node || dst == mesh.neighbor(node, port);
            lines.push_back($sformatf("  %s -> %s:%s%s", coord_text(src, num_dims),
                                      coord_text(dst, num_dims), flag_text(flags),
                                      at_link ? ", destination at the link" : ""));
            pairs++;
            if (at_link) pairs_at_link++;
            if (flags & WalkFailure) pairs_failure++;
            if (flags & WalkLoop) pairs_loop++;
            if (flags & WalkOverBound) pairs_bound++;
            if (flags & WalkDeadHop) pairs_dead++;
          end
        end

        $fdisplay(file, "link %s %s: %0d pairs", coord_text(node, num_dims), port_text(port),
                  lines.size());
        foreach (lines[i]) $fdisplay(file, "%s", lines[i]);
        if (lines.size() > 0) faults_hit++;
      end
    end

    $fdisplay(file, "total: %0d faults, %0d with residual pairs, %0d pairs, %0d of them with the destination at the link",
              faults, faults_hit, pairs, pairs_at_link);
    $display("MEASURE residual_faults_%0dd %0d faults target none", num_dims, faults_hit);
    $display("MEASURE residual_pairs_%0dd %0d pairs target none", num_dims, pairs);
    $display("MEASURE residual_pairs_dst_at_link_%0dd %0d pairs target none", num_dims, pairs_at_link);
    $display("MEASURE residual_failure_pairs_%0dd %0d pairs target none", num_dims, pairs_failure);
    $display("MEASURE residual_loop_pairs_%0dd %0d pairs target none", num_dims, pairs_loop);
    $display("MEASURE residual_over_bound_pairs_%0dd %0d pairs target none", num_dims, pairs_bound);
    $display("MEASURE residual_dead_hop_pairs_%0dd %0d pairs target none", num_dims, pairs_dead);
    $display("MEASURE residual_worst_extra_hops_%0dd %0d hops target none", num_dims, worst_extra);
    $display("enumerated %0d single-link faults", faults);
  endtask

  // MAIN

  initial begin
    string path;
    int file;
    if (!$value$plusargs("test=%s", test_name)) test_name = "route_enum";
    if (!$value$plusargs("dims=%d", num_dims)) num_dims = 3;
    if (!$value$plusargs("report_dir=%s", report_dir)) report_dir = "build/reports";
    if (!$value$plusargs("route_budget=%d", route_budget)) route_budget = 200_000_000;
    checks = 0;
    errors = 0;
    routes = 0;
    if (num_dims == 3) extent = {4'd0, 4'd3, 4'd3, 4'd3};
    else if (num_dims == 4) extent = {4'd2, 4'd2, 4'd2, 4'd2};
    else fail($sformatf("no build with %0d dimensions", num_dims));
    mesh = new(num_dims, extent);

    check_fault_free();
    $display("fault-free %0dD mesh: %0d pairs walked, %0d errors", num_dims, checks, errors);
    if (checks == 0) fail("no pair was walked on the fault-free mesh");
    if (errors != 0) fail($sformatf("%0d fault-free pairs missed the Manhattan distance", errors));

    path = $sformatf("%s/residual_failures_%0dd.txt", report_dir, num_dims);
    file = $fopen(path, "w");
    if (file == 0) fail($sformatf("cannot write %s", path));
    $fdisplay(file, "Residual routing failures of the %0dD build, mesh extent %s, one link down at a time.",
              num_dims, coord_text(extent, num_dims));
    $fdisplay(file, "Written by tb_route_enum from the reference model with PN labels. A pair is listed");
    $fdisplay(file, "when some path reaches a sink (failure), revisits a state (loop), names a dead");
    $fdisplay(file, "port (dead-hop) or runs past %0d hops (over-bound).", mesh.hop_bound);
    enumerate_links(file);
    $fclose(file);
    $display("%0d walks, %0d route computations, report %s", checks, routes, path);
    $display("TEST PASS %s", test_name);
    $finish;
  end

endmodule
