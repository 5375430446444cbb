module tb_route_compute;
  import sr_pkg::*;
  import sr_ref_pkg::*;

  typedef logic [MaxSubnets-1:0][3:0] usable_t;
  typedef logic [MaxNetPorts-1:0] alive_t;

  // DUT INPUTS, INDEX 0 IS THE 3D BUILD AND 1 THE 4D BUILD

  sr_coords_t node[2];
  sr_coords_t extent[2];
  sr_port_t   arrive[2];
  logic       arrive_vc[2];
  logic       fresh[2];
  sr_coords_t dst[2];
  logic [1:0] plane[2];
  sr_net_e    net[2];
  logic       ordered[2];
  logic       suspect[2];
  usable_t    usable[2];
  alive_t     alive[2];
  sr_route_t  route[2];

  sr_route_compute #(.Cfg(SrCfg3d)) dut_3d (
    .node_i       (node[0]),
    .extent_i     (extent[0]),
    .arrive_port_i(arrive[0]),
    .arrival_vc_i (arrive_vc[0]),
    .fresh_i      (fresh[0]),
    .dst_i        (dst[0]),
    .plane_i      (plane[0]),
    .net_i        (net[0]),
    .ordered_i    (ordered[0]),
    .suspect_i    (suspect[0]),
    .usable_i     (usable[0]),
    .alive_i      (alive[0]),
    .route_o      (route[0])
  );

  sr_route_compute #(.Cfg(SrCfg4d)) dut_4d (
    .node_i       (node[1]),
    .extent_i     (extent[1]),
    .arrive_port_i(arrive[1]),
    .arrival_vc_i (arrive_vc[1]),
    .fresh_i      (fresh[1]),
    .dst_i        (dst[1]),
    .plane_i      (plane[1]),
    .net_i        (net[1]),
    .ordered_i    (ordered[1]),
    .suspect_i    (suspect[1]),
    .usable_i     (usable[1]),
    .alive_i      (alive[1]),
    .route_o      (route[1])
  );

  // TEST STATE

  string       test_name;
  string       mode;
  longint      budget;
  int unsigned seed;
  int unsigned max_prints;
  longint      comparisons;
  longint      mismatches;
  longint      field_count[7];
  string       field_name[7] = '{"cand_port", "cand_valid", "net", "plane", "equal", "sink",
                                 "suspect"};
  int unsigned printed;

  task automatic fail(string reason);
    $display("TEST FAIL %s: %s", test_name, reason);
    $fatal(1, "%s", reason);
  endtask

  // Every comparison takes one time step, so the watchdog counts comparisons
  initial begin
    if (!$value$plusargs("cycles=%d", budget)) budget = 40_000_000;
    #(budget);
    fail($sformatf("cycle watchdog, %0d steps used up", budget));
  end

  // COMPARISON

  function automatic string coord_text(sr_coords_t c, int unsigned dims);
    string text;
    text = $sformatf("(%0d", c[0]);
    for (int d = 1; d < int'(dims); d++) text = {text, $sformatf(",%0d", c[d])};
    return {text, ")"};
  endfunction

  function automatic string route_text(sr_route_t r);
    return $sformatf("cand %0d/%0d valid %b plane %0d net %0d equal %b sink %b suspect %b",
                     r.cand_port[0], r.cand_port[1], r.cand_valid, r.plane, r.net, r.equal,
                     r.sink, r.suspect);
  endfunction

  // Fields that differ, for the summary only
  function automatic string field_text(sr_route_t a, sr_route_t b);
    string text;
    logic [6:0] differs;
    differs = {a.suspect !== b.suspect, a.sink !== b.sink, a.equal !== b.equal,
               a.plane !== b.plane, a.net !== b.net, a.cand_valid !== b.cand_valid,
               a.cand_port !== b.cand_port};
    text = "";
    for (int f = 0; f < 7; f++) begin
      if (!differs[f]) continue;
      field_count[f]++;
      text = {text, (text == "") ? "" : " ", field_name[f]};
    end
    return text;
  endfunction

  task automatic check_one(int unsigned dims, sr_coords_t n, sr_coords_t e, sr_port_t a, bit v,
                           bit f, sr_coords_t d, logic [1:0] p, sr_net_e t, bit o, bit s,
                           usable_t u, alive_t l);
    int unsigned b;
    sr_route_t expected;
    sr_route_t seen;
    string fields;
    b = dims - 3;
    node[b] = n;
    extent[b] = e;
    arrive[b] = a;
    arrive_vc[b] = v;
    fresh[b] = f;
    dst[b] = d;
    plane[b] = p;
    net[b] = t;
    ordered[b] = o;
    suspect[b] = s;
    usable[b] = u;
    alive[b] = l;
    #1;
    expected = ref_route(dims, n, e, a, f, d, p, t, o, s, u, l, int'(v));
    seen = route[b];
    comparisons++;
    if (seen === expected) return;

    mismatches++;
    fields = field_text(expected, seen);
    if (printed < max_prints) begin
      printed++;
      $display("MISMATCH %0dD node %s extent %s arrive %0d VC%0d fresh %0d dst %s plane %0d net %0d ordered %0d suspect %0d usable %h alive %b",
               dims, coord_text(n, dims), coord_text(e, dims), a, v, f, coord_text(d, dims), p,
               t, o, s, u, l);
      $display("  expected %s", route_text(expected));
      $display("  seen     %s  (%s)", route_text(seen), fields);
    end
  endtask

  // EXHAUSTIVE SWEEP OF ONE MESH

  // Fresh packets ignore plane, net and suspect, so one combination is drawn at
  // random for them unless every one is asked for. A head arrives on either VC
  // of a network port and on VC0 of the local port.
  task automatic sweep_mesh(sr_ref_mesh mesh, bit every_fresh_input);
    int unsigned dims;
    int unsigned planes;
    dims = mesh.num_dims;
    planes = dims - 1;
    for (int unsigned id = 0; id < mesh.num_nodes; id++) begin
      sr_coords_t n;
      usable_t u;
      alive_t l;
      n = mesh.coords(id);
      u = mesh.usable(n);
      l = mesh.alive(n);
      for (int a = 0; a <= 2 * int'(dims); a++) begin
        for (int v = 0; v < ((a == 0) ? 1 : 2); v++) begin
          for (int unsigned target = 0; target < mesh.num_nodes; target++) begin
            sr_coords_t d;
            d = mesh.coords(target);
            for (int o = 0; o < 2; o++) begin
              for (int p = 0; p < int'(planes); p++) begin
                for (int t = 0; t < 2; t++) begin
                  for (int s = 0; s < 2; s++) begin
                    check_one(dims, n, mesh.extent, sr_port_t'(a), v[0], 1'b0, d, 2'(p),
                              sr_net_e'(t), o[0], s[0], u, l);
                    if (every_fresh_input)
                      check_one(dims, n, mesh.extent, sr_port_t'(a), v[0], 1'b1, d, 2'(p),
                                sr_net_e'(t), o[0], s[0], u, l);
                  end
                end
              end
              if (!every_fresh_input)
                check_one(dims, n, mesh.extent, sr_port_t'(a), v[0], 1'b1, d,
                          2'($urandom_range(planes - 1)), sr_net_e'($urandom_range(1)), o[0],
                          1'($urandom), u, l);
            end
          end
        end
      end
    end
  endtask

  task automatic sweep_link_faults(int unsigned dims, sr_coords_t e);
    sr_ref_mesh mesh;
    int unsigned faults;
    mesh = new(dims, e);
    faults = 0;
    for (int unsigned id = 0; id < mesh.num_nodes; id++) begin
      for (int unsigned dim = 0; dim < dims; dim++) begin
        sr_coords_t n;
        sr_port_t port;
        n = mesh.coords(id);
        port = ref_dim_port(dim, 1'b0);
        if (!mesh.exists(n, port)) continue;
        mesh.clear_faults();
        mesh.set_link_down(n, port, 1'b1);
        mesh.compute_labels();
        sweep_mesh(mesh, 1'b0);
        faults++;
      end
    end
    $display("%0dD extent %s: %0d single-link faults swept, %0d comparisons so far", dims,
             coord_text(e, dims), faults, comparisons);
  endtask

  task automatic sweep_node_faults(int unsigned dims, sr_coords_t e);
    sr_ref_mesh mesh;
    mesh = new(dims, e);
    for (int unsigned id = 0; id < mesh.num_nodes; id++) begin
      mesh.clear_faults();
      mesh.set_node_faulty(mesh.coords(id), 1'b1);
      mesh.compute_labels();
      sweep_mesh(mesh, 1'b0);
    end
    $display("%0dD extent %s: %0d single-node faults swept, %0d comparisons so far", dims,
             coord_text(e, dims), mesh.num_nodes, comparisons);
  endtask

  // RANDOM MASKS

  function automatic sr_coord_t near_coord(sr_coord_t c, sr_coord_t e);
    int value;
    value = int'(c) + $urandom_range(4) - 2;
    if (value < 0) value = 0;
    if (value > int'(e)) value = int'(e);
    return sr_coord_t'(value);
  endfunction

  task automatic random_cases(int unsigned dims, int unsigned count);
    for (int unsigned i = 0; i < count; i++) begin
      sr_coords_t e;
      sr_coords_t n;
      sr_coords_t d;
      usable_t u;
      alive_t l;
      sr_port_t a;
      bit near;
      e = '0;
      n = '0;
      d = '0;
      near = $urandom_range(1);
      for (int k = 0; k < int'(dims); k++) begin
        e[k] = sr_coord_t'($urandom_range(15, 1));
        n[k] = sr_coord_t'($urandom_range(int'(e[k])));
        d[k] = near ? near_coord(n[k], e[k]) : sr_coord_t'($urandom_range(int'(e[k])));
      end
      for (int s = 0; s < MaxSubnets; s++) u[s] = 4'($urandom);
      l = 8'($urandom);

      // Mostly set masks, so that routes get past the first usable check
      if ($urandom_range(3) != 0) begin
        u = u | usable_t'({$urandom, $urandom});
        l = l | 8'($urandom);
      end
      a = sr_port_t'($urandom_range(2 * dims));
      check_one(dims, n, e, a, a != PortLocal && 1'($urandom), 1'($urandom), d,
                2'($urandom_range(dims - 2)), sr_net_e'($urandom_range(1)), 1'($urandom),
                1'($urandom), u, l);
    end
  endtask

  // UNSAFE BUT LIVE DESTINATION

  // 3D 4x4x4 with (3,1,0) and (2,2,0) faulty. D = (2,1,0) is unsafe in xy+ and
  // alive, so the hop into D at (2,0,0) is usable only through the alive mask.
  task automatic unsafe_destination();
    sr_ref_mesh mesh;
    sr_coords_t source;
    sr_coords_t hop_node;
    sr_coords_t target;
    sr_port_t   into_target;
    usable_t    hop_usable;
    alive_t     hop_alive;
    sr_walk_t   walk;
    int         flags;
    mesh = new(3, {4'd0, 4'd3, 4'd3, 4'd3});
    mesh.set_node_faulty({4'd0, 4'd0, 4'd1, 4'd3}, 1'b1);
    mesh.set_node_faulty({4'd0, 4'd0, 4'd2, 4'd2}, 1'b1);
    mesh.compute_labels();
    source = '0;
    hop_node = {4'd0, 4'd0, 4'd0, 4'd2};
    target = {4'd0, 4'd0, 4'd1, 4'd2};
    into_target = ref_dim_port(1, 1'b0);

    // Preconditions of the case
    if (mesh.label(target, 0) != LabelUnsafe)
      fail("D is not unsafe in xy+, the fault map does not build the case");
    hop_usable = mesh.usable(hop_node);
    hop_alive = mesh.alive(hop_node);
    if (hop_usable[0][UsableHdPlus] || !hop_alive[int'(into_target) - 1])
      fail("the y+ hop from (2,0,0) is not unsafe-but-alive");

    // Route for (2,0,0), arriving on x- in P0 inc
    for (int o = 0; o < 2; o++) begin
      for (int s = 0; s < 2; s++) begin
        sr_route_t r;
        bit offered;
        r = mesh.route_at(hop_node, ref_dim_port(0, 1'b1), 1'b0, 1'b0, target, 2'd0, NetInc, o[0],
                          s[0]);
        offered = 0;
        for (int i = 0; i < 2; i++)
          if (r.cand_valid[i] && r.cand_port[i] == into_target) offered = 1;
        $display("route for (2,0,0), ordered %0d suspect %0d: %s", o, s, route_text(r));
        if (r.sink || !offered)
          fail($sformatf("model route for (2,0,0) does not offer y+ into D (ordered %0d suspect %0d)",
                         o, s));
        check_one(3, hop_node, mesh.extent, ref_dim_port(0, 1'b1), 1'b0, 1'b0, target, 2'd0,
                  NetInc, o[0], s[0], hop_usable, hop_alive);
      end
    end

    // Every path from (0,0,0) must arrive
    for (int o = 0; o < 2; o++) begin
      flags = mesh.walk_all(source, target, o[0], walk);
      $display("walk (0,0,0) -> (2,1,0) ordered %0d: flags %0d, %0d paths, hops %0d..%0d", o,
               flags, walk.paths, walk.min_hops, walk.max_hops);
      if (flags != 0 || walk.paths == 0)
        fail($sformatf("walk (0,0,0) -> (2,1,0) ordered %0d does not reach D on every path", o));
    end

    // Whole mesh under the same fault map
    sweep_mesh(mesh, 1'b1);
    $display("3D 4x4x4 with (3,1,0) and (2,2,0) faulty: %0d comparisons", comparisons);
  endtask

  // MAIN

  initial begin
    sr_ref_mesh mesh;
    int unsigned count;
    if (!$value$plusargs("count=%d", count)) count = 1_000_000;
    if (!$value$plusargs("test=%s", test_name)) test_name = "route_compute";
    if (!$value$plusargs("mode=%s", mode)) mode = "mesh_3d";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("prints=%d", max_prints)) max_prints = 10;
    void'($urandom(seed));
    comparisons = 0;
    mismatches = 0;
    foreach (field_count[f]) field_count[f] = 0;
    printed = 0;
    for (int b = 0; b < 2; b++) begin
      node[b] = '0;
      extent[b] = '0;
      arrive[b] = '0;
      arrive_vc[b] = 1'b0;
      fresh[b] = 1'b1;
      dst[b] = '0;
      plane[b] = '0;
      net[b] = NetInc;
      ordered[b] = 1'b0;
      suspect[b] = 1'b0;
      usable[b] = '0;
      alive[b] = '0;
    end
    $display("%s: mode %s, seed %0d", test_name, mode, seed);

    case (mode)
      "mesh_3d": begin
        mesh = new(3, {4'd0, 4'd3, 4'd3, 4'd3});
        sweep_mesh(mesh, 1'b1);
        $display("3D 4x4x4 fault-free: %0d comparisons", comparisons);
        sweep_link_faults(3, {4'd0, 4'd2, 4'd2, 4'd2});
        sweep_node_faults(3, {4'd0, 4'd2, 4'd2, 4'd2});
      end
      "mesh_4d": begin
        mesh = new(4, {4'd2, 4'd2, 4'd2, 4'd2});
        sweep_mesh(mesh, 1'b1);
        $display("4D 3x3x3x3 fault-free: %0d comparisons", comparisons);
        sweep_link_faults(4, {4'd2, 4'd1, 4'd1, 4'd1});
        sweep_node_faults(4, {4'd2, 4'd1, 4'd1, 4'd1});
      end
      "random": begin
        random_cases(3, count);
        random_cases(4, count);
      end
      "unsafe_destination": unsafe_destination();
      default: fail($sformatf("unknown mode %s", mode));
    endcase

    $display("%0d comparisons, %0d mismatches", comparisons, mismatches);
    for (int f = 0; f < 7; f++)
      if (field_count[f] != 0) $display("  %0d mismatches in %s", field_count[f], field_name[f]);
    if (comparisons == 0) fail("no comparison was made");
    if (mismatches != 0) fail($sformatf("%0d of %0d routes differ from the reference model",
                                        mismatches, comparisons));
    $display("TEST PASS %s", test_name);
    $finish;
  end

endmodule
