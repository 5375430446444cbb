module tb_mesh;
  import sr_pkg::*;
  import sr_ref_pkg::*;
  import sr_tb_pkg::*;

  parameter int unsigned NumDims = 3;
  parameter int unsigned Radix = 4;

  localparam sr_cfg_t Cfg = (NumDims == 4) ? SrCfg4d : SrCfg3d;
  localparam int unsigned NumNodes = Radix ** NumDims;
  localparam int unsigned NumNetPorts = 2 * NumDims;

  // CLOCK, RESET AND CONTROL

  logic   clk = 1'b0;
  logic   rst_n = 1'b1;
  longint cycle = 0;
  longint cycle_budget = 100_000;
  bit     reset_request = 1'b1;
  bit     reset_held = 1'b0;
  longint reset_release = -1;        // cycle rst_ni rose last
  longint first_ready = -1;          // first cycle after reset with inject_ready_o high

  // Each router block starts from its own randomized copy of clk and rst_ni,
  // so the clock starts low to avoid a rising edge at time 0, and reset falls
  // at time 1 to give an asynchronous reset before the first rising edge.
  initial forever #5 clk = ~clk;
  initial #1 rst_n = 1'b0;

  sr_tb_env env;

  // MESH SIGNALS

  sr_flit_t       [NumNetPorts-1:0] flit_in      [NumNodes];
  sr_flit_t       [NumNetPorts-1:0] flit_out     [NumNodes];
  sr_credit_t     [NumNetPorts-1:0] credit_in    [NumNodes];
  sr_credit_t     [NumNetPorts-1:0] credit_out   [NumNodes];
  sr_sideband_t   [NumNetPorts-1:0] sideband_in  [NumNodes];
  sr_sideband_t   [NumNetPorts-1:0] sideband_out [NumNodes];
  logic           [NumNetPorts-1:0] link_up      [NumNodes] = '{default: '0};
  logic           [1:0]             inject_valid [NumNodes];
  logic           [1:0]             inject_ready [NumNodes];
  sr_local_flit_t [1:0]             inject_flit  [NumNodes];
  logic           [1:0]             eject_valid  [NumNodes];
  logic           [1:0]             eject_ready  [NumNodes];
  sr_local_flit_t [1:0]             eject_flit   [NumNodes];
  logic                             epoch_change [NumNodes];
  logic                             irq          [NumNodes];
  sr_apb_rsp_t                      apb_rsp      [NumNodes];

  // Per end of every link: enabled and the cycle link_up rises
  bit     link_enable[NumNodes][NumNetPorts];
  longint link_rise  [NumNodes][NumNetPorts];

  // Cut armed on one end: drop the link when the given flit is sent there
  bit          cut_armed [NumNodes][NumNetPorts];
  int unsigned cut_packet[NumNodes][NumNetPorts];
  int unsigned cut_index [NumNodes][NumNetPorts];
  int unsigned cut_skew  [NumNodes][NumNetPorts];
  longint      cut_cycle [NumNodes][NumNetPorts];

  // Link flit counter for rate measurement
  int     count_node = -1;
  int     count_port = 0;
  longint count_start = 0;
  longint count_end = 0;
  longint count_flits = 0;
  longint count_first = -1;
  longint count_last = -1;
  longint count_head_gaps = 0;
  longint count_body_gaps = 0;
  longint count_heads = 0;           // heads in the window that follow a tail
  longint count_gap_min = -1;        // fewest idle cycles before such a head
  longint count_gap_max = -1;

  function automatic int unsigned coord_of(int unsigned node, int unsigned dim);
    return (node / (Radix ** dim)) % Radix;
  endfunction

  function automatic sr_coords_t node_coords(int unsigned node);
    sr_coords_t c;
    c = '0;
    for (int d = 0; d < int'(NumDims); d++) c[d] = sr_coord_t'(coord_of(node, d));
    return c;
  endfunction

  function automatic bit port_exists(int unsigned node, int unsigned index);
    int unsigned dim;
    dim = index / 2;
    if (index % 2 == 0) return coord_of(node, dim) + 1 < Radix;
    return coord_of(node, dim) > 0;
  endfunction

  function automatic int unsigned neighbor_of(int unsigned node, int unsigned index);
    int unsigned dim;
    dim = index / 2;
    return (index % 2 == 0) ? node + Radix ** dim : node - Radix ** dim;
  endfunction

  localparam sr_coords_t Extent = (NumDims == 4) ? {4{sr_coord_t'(Radix - 1)}} :
                                                   {4'd0, {3{sr_coord_t'(Radix - 1)}}};

  // ROUTERS AND LINKS

  for (genvar n = 0; n < NumNodes; n++) begin : g_node
    // Fixed-build wrappers are verilated once as hierarchical blocks
    if (NumDims == 4) begin : g_4d
      sr_router_4d u_router (
          .clk_i         (clk),
          .rst_ni        (rst_n),
          .node_i        (node_coords(n)),
          .extent_i      (Extent),
          .link_up_i     (link_up[n]),
          .flit_i        (flit_in[n]),
          .flit_o        (flit_out[n]),
          .credit_i      (credit_in[n]),
          .credit_o      (credit_out[n]),
          .sideband_i    (sideband_in[n]),
          .sideband_o    (sideband_out[n]),
          .inject_valid_i(inject_valid[n]),
          .inject_ready_o(inject_ready[n]),
          .inject_flit_i (inject_flit[n]),
          .eject_valid_o (eject_valid[n]),
          .eject_ready_i (eject_ready[n]),
          .eject_flit_o  (eject_flit[n]),
          .epoch_change_o(epoch_change[n]),
          .apb_req_i     ('0),
          .apb_rsp_o     (apb_rsp[n]),
          .irq_o         (irq[n])
      );
    end else begin : g_3d
      sr_router_3d u_router (
          .clk_i         (clk),
          .rst_ni        (rst_n),
          .node_i        (node_coords(n)),
          .extent_i      (Extent),
          .link_up_i     (link_up[n]),
          .flit_i        (flit_in[n]),
          .flit_o        (flit_out[n]),
          .credit_i      (credit_in[n]),
          .credit_o      (credit_out[n]),
          .sideband_i    (sideband_in[n]),
          .sideband_o    (sideband_out[n]),
          .inject_valid_i(inject_valid[n]),
          .inject_ready_o(inject_ready[n]),
          .inject_flit_i (inject_flit[n]),
          .eject_valid_o (eject_valid[n]),
          .eject_ready_i (eject_ready[n]),
          .eject_flit_o  (eject_flit[n]),
          .epoch_change_o(epoch_change[n]),
          .apb_req_i     ('0),
          .apb_rsp_o     (apb_rsp[n]),
          .irq_o         (irq[n])
      );
    end

    for (genvar d = 0; d < NumDims; d++) begin : g_dim
      localparam int unsigned Stride = Radix ** d;
      localparam int unsigned Coord = (n / Stride) % Radix;

      if (Coord + 1 < Radix) begin : g_link
        sr_tb_link #(
            .Cfg(Cfg)
        ) u_link (
            .clk_i       (clk),
            .up_a_i      (link_up[n][2*d]),
            .flit_a_i    (flit_out[n][2*d]),
            .credit_a_i  (credit_out[n][2*d]),
            .sideband_a_i(sideband_out[n][2*d]),
            .flit_a_o    (flit_in[n][2*d]),
            .credit_a_o  (credit_in[n][2*d]),
            .sideband_a_o(sideband_in[n][2*d]),
            .up_b_i      (link_up[n+Stride][2*d+1]),
            .flit_b_i    (flit_out[n+Stride][2*d+1]),
            .credit_b_i  (credit_out[n+Stride][2*d+1]),
            .sideband_b_i(sideband_out[n+Stride][2*d+1]),
            .flit_b_o    (flit_in[n+Stride][2*d+1]),
            .credit_b_o  (credit_in[n+Stride][2*d+1]),
            .sideband_b_o(sideband_in[n+Stride][2*d+1])
        );
      end else begin : g_plus_edge
        assign flit_in[n][2*d] = '0;
        assign credit_in[n][2*d] = '0;
        assign sideband_in[n][2*d] = '0;
      end

      if (Coord == 0) begin : g_minus_edge
        assign flit_in[n][2*d+1] = '0;
        assign credit_in[n][2*d+1] = '0;
        assign sideband_in[n][2*d+1] = '0;
      end
    end
  end

  // PER-CYCLE DRIVE AND MONITORS

  // Everything the testbench drives changes at the falling edge, and every
  // output it reads there is final for the cycle because inject_ready_o
  // depends on registers only.
  always @(negedge clk) begin
    cycle++;
    sr_tb_log::cycle = cycle;
    if (cycle > cycle_budget)
      sr_tb_log::fail($sformatf("cycle watchdog, budget of %0d cycles used up", cycle_budget));

    // Reset, outputs are checked from the next falling edge on
    reset_held = !rst_n;
    if (reset_request && rst_n) begin
      rst_n = 1'b0;
      if (env != null) env.reset_all();
    end else if (!reset_request && !rst_n) begin
      rst_n = 1'b1;
      reset_release = cycle;
      first_ready = -1;
    end

    // Link state for this cycle
    for (int n = 0; n < int'(NumNodes); n++)
      for (int p = 0; p < int'(NumNetPorts); p++)
        link_up[n][p] = link_enable[n][p] && cycle >= link_rise[n][p];

    if (!rst_n || env == null) begin
      for (int n = 0; n < int'(NumNodes); n++) begin
        inject_valid[n] = '0;
        inject_flit[n] = '0;
        eject_ready[n] = '0;
      end
      if (reset_held && !rst_n && env != null) reset_quiet_check();
    end else begin
      env.cycle = cycle;
      env.generate_traffic();
      for (int n = 0; n < int'(NumNodes); n++) begin
        for (int p = 0; p < int'(NumNetPorts); p++) begin
          if (flit_out[n][p].valid && link_up[n][p]) begin
            if (flit_out[n][p].head) env.head_out(n, sr_port_t'(p + 1), flit_out[n][p]);
            if (env.stream_enable) stream_flit(n, p, flit_out[n][p]);
            if (cut_armed[n][p]) cut_check(n, p, flit_out[n][p]);
            if (n == count_node && p == count_port) count_flit(flit_out[n][p]);
          end
          if (env.latency_enable && flit_in[n][p].valid && flit_in[n][p].head)
            env.head_in(n, sr_port_t'(p + 1), flit_in[n][p]);
        end

        for (int c = 0; c < 2; c++) begin
          bit             ready;
          bit             valid;
          sr_local_flit_t flit;
          ready = env.eject_ready(n, c);
          eject_ready[n][c] = ready;
          env.eject_step(n, c, eject_valid[n][c], ready, eject_flit[n][c]);
          env.inject_step(n, c, inject_ready[n][c], valid, flit);
          inject_valid[n][c] = valid;
          inject_flit[n][c] = flit;
          if (inject_ready[n][c] && first_ready < 0) first_ready = cycle;
        end
        `SR_CHECK(!irq[n], $sformatf("router %s: irq_o high", env.node_str(n)));
      end
      env.watchdog();
    end
  end

  function automatic void reset_quiet_check();
    for (int n = 0; n < int'(NumNodes); n++) begin
      for (int p = 0; p < int'(NumNetPorts); p++)
        `SR_CHECK(!flit_out[n][p].valid && !credit_out[n][p].valid && !sideband_out[n][p].valid,
                  $sformatf("router %s port %0d: valid output during reset", env.node_str(n), p + 1));
      `SR_CHECK(inject_ready[n] == '0,
                $sformatf("router %s: inject_ready_o high during reset", env.node_str(n)));
    end
  endfunction

  function automatic void flit_id(sr_flit_t flit, output int unsigned id, output int unsigned index);
    if (flit.head) begin
      id = flit.data[HeadPayloadLsb+:IdWidth];
      index = 0;
    end else begin
      id = flit.data[IdWidth-1:0];
      index = flit.data[IdWidth+:IndexWidth];
    end
  endfunction

  function automatic void stream_flit(int n, int p, sr_flit_t flit);
    int unsigned id;
    int unsigned index;
    flit_id(flit, id, index);
    env.stream_out(n, sr_port_t'(p + 1), id, index);
  endfunction

  function automatic void count_flit(sr_flit_t flit);
    if (count_first < 0) count_first = cycle;
    if (cycle >= count_start && cycle < count_end) begin
      count_flits++;
      if (count_last >= 0 && cycle - count_last > 1) begin
        if (flit.head) count_head_gaps += cycle - count_last - 1;
        else count_body_gaps += cycle - count_last - 1;
      end
      if (count_last >= 0 && flit.head) begin
        longint gap;
        gap = cycle - count_last - 1;
        count_heads++;
        if (count_gap_min < 0 || gap < count_gap_min) count_gap_min = gap;
        if (gap > count_gap_max) count_gap_max = gap;
      end
      count_last = cycle;
    end
  endfunction

  // The far end sees the drop cut_skew cycles later
  function automatic void cut_check(int n, int p, sr_flit_t flit);
    int unsigned id;
    int unsigned index;
    int unsigned far;
    int unsigned far_port;
    flit_id(flit, id, index);
    if (id != cut_packet[n][p] || index != cut_index[n][p]) return;
    cut_armed[n][p] = 0;
    cut_cycle[n][p] = cycle;
    far = neighbor_of(n, p);
    far_port = p ^ 1;
    link_enable[n][p] = 0;
    link_rise[far][far_port] = cycle + cut_skew[n][p];
    $display("link cut at router %s port %0d on flit %0d of packet %0d, cycle %0d",
             env.node_str(n), p + 1, index, id, cycle);
  endfunction

  // SCENARIO HELPERS

  task automatic wait_cycles(longint count);
    repeat (count) @(posedge clk);
  endtask

  // Every link end rises at its own cycle within the skew
  task automatic links_up(int unsigned skew);
    for (int n = 0; n < int'(NumNodes); n++)
      for (int p = 0; p < int'(NumNetPorts); p++) begin
        link_enable[n][p] = port_exists(n, p);
        link_rise[n][p] = cycle + 2 + $urandom_range(skew);
      end
  endtask

  task automatic links_down();
    for (int n = 0; n < int'(NumNodes); n++)
      for (int p = 0; p < int'(NumNetPorts); p++) link_enable[n][p] = 0;
  endtask

  // Arm a cut of the link on port (p + 1) of router n at one flit
  task automatic arm_cut(int n, int p, int unsigned id, int unsigned index, int unsigned skew);
    cut_armed[n][p] = 1;
    cut_packet[n][p] = id;
    cut_index[n][p] = index;
    cut_skew[n][p] = skew;
  endtask

  task automatic start_mesh(int unsigned skew, int unsigned settle);
    reset_request = 1;
    links_down();
    wait_cycles(8);
    reset_request = 0;
    wait_cycles(1);
    links_up(skew);
    // Wait for credit-init and a sideband word on every port
    wait_cycles(settle);
  endtask

  task automatic drain(longint budget);
    longint start;
    start = cycle;
    env.gen_enable = 0;
    while (env.outstanding != 0) begin
      if (cycle - start > budget)
        sr_tb_log::fail($sformatf("drain: %0d packets outstanding after %0d cycles", env.outstanding,
                                  budget));
      wait_cycles(1);
    end
  endtask

  // Wait until one packet is delivered or the budget is used up
  task automatic wait_delivered(int unsigned id, longint budget);
    longint start;
    start = cycle;
    while (env.packets[id].state != PacketDelivered) begin
      if (cycle - start > budget)
        sr_tb_log::fail($sformatf("packet %0d from %s to %s not delivered in %0d cycles", id,
                                  env.node_str(env.packets[id].src),
                                  env.node_str(env.packets[id].dst), budget));
      wait_cycles(1);
    end
  endtask

  function automatic int unsigned interior_node();
    int unsigned node;
    node = 0;
    for (int d = 0; d < int'(NumDims); d++) node += Radix ** d;
    return node;
  endfunction

  task automatic finish_checks();
    env.drain_check();
    env.dependency_check(0);
  endtask

  // TESTS

  // Heads one at a time on an idle mesh, every hop timed
  task automatic test_latency();
    int unsigned center;
    int unsigned ids[$];
    int unsigned uncovered;
    center = interior_node();
    start_mesh(8, 300);
    env.latency_enable = 1;
    env.prefer_check = 1;

    // Straight through the center from every side, both classes
    for (int p = 0; p < int'(NumNetPorts); p++)
      for (int c = 0; c < 2; c++)
        ids.push_back(env.add_packet(neighbor_of(center, p), neighbor_of(center, p ^ 1), c, 1, 0));

    // From and to the center's local port
    for (int p = 0; p < int'(NumNetPorts); p++) begin
      ids.push_back(env.add_packet(center, neighbor_of(center, p), p % 2, 2, 0));
      ids.push_back(env.add_packet(neighbor_of(center, p), center, p % 2, 2, 0));
    end

    // Random pairs, many routes in the last plane's inc network
    for (int i = 0; i < 40; i++) begin
      int unsigned src;
      int unsigned dst;
      src = $urandom_range(NumNodes - 1);
      dst = env.random_dst(src);
      ids.push_back(env.add_packet(src, dst, $urandom_range(1), $urandom_range(3, 1),
                                   $urandom_range(3) == 0));
    end

    // One at a time so that every router is idle
    foreach (ids[i]) begin
      int unsigned id;
      id = ids[i];
      env.source_queue[env.packets[id].src * 2 + env.packets[id].msg_class].delete();
    end
    foreach (ids[i]) begin
      int unsigned id;
      id = ids[i];
      env.source_queue[env.packets[id].src * 2 + env.packets[id].msg_class].push_back(id);
      wait_delivered(id, 2000);
      wait_cycles(20);
    end

    uncovered = 0;
    for (int p = 0; p <= int'(NumNetPorts); p++)
      if (env.latency_seen[center][p] == 0) begin
        $display("no head measured at router %s input %0d", env.node_str(center), p);
        uncovered++;
      end
    sr_tb_log::measure("head_latency", real'(env.latency_max_hop), "cycles", "4");
    $display("heads measured with equal candidates: %0d, hops off 4 cycles: %0d", env.latency_equal,
             env.latency_bad);
    `SR_CHECK(uncovered == 0, $sformatf("%0d inputs of the center router not measured", uncovered));
    `SR_CHECK(env.latency_equal > 0, "no head measured with equal candidates");
    `SR_CHECK(env.latency_bad == 0,
              $sformatf("%0d hops not at 4 cycles, worst %0d", env.latency_bad, env.latency_max_hop));
    finish_checks();
  endtask

  // 17-flit packets one at a time on an idle mesh
  task automatic test_streaming();
    int unsigned center;
    center = interior_node();
    start_mesh(8, 300);
    env.stream_enable = 1;
    env.prefer_check = 1;
    for (int i = 0; i < 12; i++) begin
      int unsigned src;
      int unsigned dst;
      int unsigned id;
      src = (i < 2 * int'(NumNetPorts)) ? neighbor_of(center, i % NumNetPorts) : $urandom_range(NumNodes - 1);
      dst = (i < int'(NumNetPorts)) ? neighbor_of(center, (i % NumNetPorts) ^ 1) : env.random_dst(src);
      id = env.add_packet(src, dst, i % 2, MaxFlits, 0);
      wait_delivered(id, 2000);
      wait_cycles(20);
    end
    $display("stream flits checked back to back: %0d", env.stream_flits);
    `SR_CHECK(env.stream_flits >= 12 * (MaxFlits - 1), "too few streamed flits seen");
    finish_checks();
  endtask

  // One flow on one VC over one link, 17-flit packets without a gap
  task automatic test_single_vc_stream();
    int unsigned src;
    int unsigned dst;
    longint      window;
    longint      rounds;
    real         rate;
    real         packet_limit;
    real         credit_limit;
    real         expected;
    src = interior_node();
    dst = neighbor_of(src, 0);
    start_mesh(8, 300);
    count_node = src;
    count_port = 0;
    count_start = -1;
    rounds = 100;
    window = 28 * rounds;

    while (count_start < 0 || cycle < count_end) begin
      if (env.source_queue[src * 2].size() < 2) void'(env.add_packet(src, dst, 0, MaxFlits, 0));
      if (count_start < 0 && count_first >= 0) begin
        count_start = count_first + 300;
        count_end = count_start + window;
      end
      wait_cycles(1);
    end
    drain(5000);

    // One idle cycle per packet and 26 credits per 28-cycle loop, the lower rate binds
    packet_limit = real'(MaxFlits) / real'(MaxFlits + 1);
    credit_limit = 26.0 / 28.0;
    expected = (packet_limit < credit_limit) ? packet_limit : credit_limit;
    rate = real'(count_flits) / real'(window);
    sr_tb_log::measure("single_vc_rate", rate, "flits/cycle", $sformatf("%0.4f", expected));
    $display("single VC: %0d flits in %0d cycles, stated limits %0d of %0d per packet and 26 of 28 per credit loop",
             count_flits, window, MaxFlits, MaxFlits + 1);
    $display("idle cycles on the link: %0d before a head, %0d inside a packet", count_head_gaps,
             count_body_gaps);
    $display("heads after a tail: %0d, idle cycles before one: %0d to %0d", count_heads, count_gap_min,
             count_gap_max);
    $display("most flits outstanding on one VC: %0d, flit to credit at the sender pins: %0d to %0d cycles",
             sr_tb_log::max_outstanding, sr_tb_log::loop_min, sr_tb_log::loop_max);
    `SR_CHECK(count_heads > 0, "no back-to-back head seen in the window");
    `SR_CHECK(count_gap_min == 1,
              $sformatf("fewest idle cycles before a back-to-back head %0d, expected 1", count_gap_min));
    `SR_CHECK(real'(count_flits) >= expected * real'(window) - 26.0,
              $sformatf("single VC rate %0d flits in %0d cycles, below the stated %0.4f", count_flits,
                        window, expected));
    `SR_CHECK(count_flits <= 26 * rounds + 26,
              $sformatf("single VC rate %0d flits in %0d cycles, above what 26 credits allow",
                        count_flits, window));
    finish_checks();
  endtask

  // Uniform random traffic over a sweep of offered loads
  task automatic test_uniform(string name, longint warmup, longint window, int unsigned ordered_pct,
                              string unit, real target);
    real loads[8] = '{0.20, 0.30, 0.40, 0.45, 0.50, 0.55, 0.60, 0.70};
    real accepted;
    real offered;
    real peak;
    real peak_load;
    start_mesh(16, 200);
    env.gen_flits_min = 9;
    env.gen_flits_max = 9;
    env.gen_queue_cap = 0;
    env.gen_ordered_pct = ordered_pct;
    env.e2e_timeout = 30000;
    peak = 0.0;
    peak_load = 0.0;

    // One point per load, the mesh drained empty in between
    foreach (loads[i]) begin
      env.gen_load = loads[i];
      env.window_start = cycle + warmup;
      env.window_end = env.window_start + window;
      env.window_flits = 0;
      env.window_offered = 0;
      env.delivered_packets = 0;
      env.latency_sum = 0;
      env.latency_max = 0;
      env.gen_enable = 1;
      wait_cycles(warmup + window);
      drain(60000);

      accepted = real'(env.window_flits) / real'(NumNodes * window);
      offered = real'(env.window_offered) / real'(NumNodes * window);
      $display("load %0.2f: offered %0.4f accepted %0.4f, delivered %0d packets, mean latency %0.1f, worst %0d cycles",
               loads[i], offered, accepted, env.delivered_packets,
               real'(env.latency_sum) / real'(env.delivered_packets), env.latency_max);
      sr_tb_log::measure($sformatf("%s_accepted_%0.2f", name, loads[i]), accepted, unit, "none");
      if (accepted > peak) begin
        peak = accepted;
        peak_load = loads[i];
      end
    end
    finish_checks();

    $display("peak accepted %0.4f at offered load %0.2f", peak, peak_load);
    if (target > 0.0) begin
      sr_tb_log::measure({name, "_throughput"}, peak, unit, $sformatf("%0.2f", target));
      `SR_CHECK(peak >= target,
                $sformatf("peak accepted throughput %0.4f of the bisection bound, target %0.2f", peak,
                          target));
    end else begin
      sr_tb_log::measure({name, "_throughput"}, peak, unit, "none");
    end
  endtask

  // Requests to two nodes are held while responses to them must drain
  task automatic test_o1_response_drain();
    int unsigned held[2];
    int unsigned responses[$];
    longint      hold_end;
    int unsigned late;
    int unsigned first_late;
    held[0] = interior_node();
    held[1] = NumNodes - 1 - interior_node();
    start_mesh(8, 300);
    foreach (held[h]) env.eject_hold[held[h] * 2] = 1;
    hold_end = cycle + 4000;

    // Requests first, so they back up toward the held nodes
    for (int n = 0; n < int'(NumNodes); n++)
      foreach (held[h])
        if (n != held[h])
          for (int i = 0; i < 3; i++) void'(env.add_packet(n, held[h], 0, 9, 0));
    wait_cycles(500);

    // Responses between the held nodes and from everyone else
    while (cycle < hold_end - 1500) begin
      int unsigned src;
      int unsigned dst;
      dst = held[$urandom_range(1)];
      src = $urandom_range(NumNodes - 1);
      if (src != dst && env.source_queue[src * 2 + 1].size() < 2)
        responses.push_back(env.add_packet(src, dst, 1, $urandom_range(17, 1), $urandom_range(1)));
      wait_cycles(4);
    end
    while (cycle < hold_end) wait_cycles(1);

    // Every response was delivered while the requests were still held
    late = 0;
    foreach (responses[i])
      if (env.packets[responses[i]].state != PacketDelivered) begin
        if (late == 0) first_late = responses[i];
        late++;
      end
    $display("responses offered during the hold: %0d, not delivered by its end: %0d", responses.size(),
             late);
    if (late != 0)
      $display("first late response %0d from %s to %s, injected in cycle %0d, head at %s input %0d, route %s",
               first_late, env.node_str(env.packets[first_late].src),
               env.node_str(env.packets[first_late].dst), env.packets[first_late].injected,
               env.node_str(env.packets[first_late].at_node), env.packets[first_late].arrive,
               route_str(env.packets[first_late].route));
    `SR_CHECK(responses.size() > 100, "too few responses offered");

    // Release, so the report also says whether the late ones drain
    foreach (held[h]) env.eject_hold[held[h] * 2] = 0;
    drain(20000);
    finish_checks();
    `SR_CHECK(late == 0, $sformatf("%0d of %0d responses not delivered while requests were held",
                                   late, responses.size()));
  endtask

  // Many sources to one destination in one class
  task automatic test_o2_many_to_one();
    int unsigned target;
    target = interior_node() + 1;
    start_mesh(8, 300);
    env.eject_ready_pct = 70;
    for (int round = 0; round < 4; round++)
      for (int n = 0; n < int'(NumNodes); n++)
        if (n != target) void'(env.add_packet(n, target, 0, $urandom_range(17, 1), $urandom_range(1)));
    drain(40000);
    $display("packets delivered to %s: %0d", env.node_str(target), env.delivered_packets);
    finish_checks();
  endtask

  // Short packets queued in one input VC behind a head that cannot move
  task automatic test_o3_back_to_back();
    int unsigned middle;
    int unsigned src;
    int unsigned dst;
    int unsigned blocked[$];
    int unsigned queued[$];
    int unsigned behind;
    sr_coords_t  mid;
    middle = interior_node();
    src = neighbor_of(middle, 1);
    dst = neighbor_of(middle, 0);
    mid = node_coords(middle);
    start_mesh(8, 300);
    env.eject_hold[dst * 2] = 1;

    // Ordered packets keep candidate 0, so every one takes the same link VC
    for (int i = 0; i < 3; i++) blocked.push_back(env.add_packet(src, dst, 0, MaxFlits, 1));
    for (int i = 0; i < 12; i++) begin
      sr_coords_t c;
      c = mid;
      case (i % 4)
        0: c[1] = mid[1] - 1;
        1: begin c[1] = mid[1] - 1; c[2] = mid[2] + 1; end
        2: c[2] = mid[2] + 1;
        default: c[2] = mid[2] - 1;
      endcase
      queued.push_back(env.add_packet(src, env.node_index(c), 0, (i % 2) + 1, 1));
    end
    wait_cycles(800);

    // The last long packet waits in the middle router with short ones behind it
    behind = 0;
    foreach (queued[i])
      if (env.packets[queued[i]].at_node == middle && env.packets[queued[i]].state == PacketInNetwork)
        behind++;
    $display("head of packet %0d at %s, %0d short packets queued behind it",
             blocked[2], env.node_str(env.packets[blocked[2]].at_node), behind);
    `SR_CHECK(env.packets[blocked[2]].at_node == middle &&
              env.packets[blocked[2]].state == PacketInNetwork,
              $sformatf("blocked head not formed at %s", env.node_str(middle)));
    `SR_CHECK(behind >= 2, $sformatf("only %0d short packets queued behind the blocked head", behind));

    env.eject_hold[dst * 2] = 0;
    drain(5000);
    finish_checks();
  endtask

  // Random eject ready and stalls everywhere at moderate load
  task automatic test_backpressure();
    start_mesh(16, 200);
    env.gen_flits_min = 1;
    env.gen_flits_max = MaxFlits;
    env.gen_load = 0.25;
    env.gen_queue_cap = 3;
    env.gen_ordered_pct = 30;
    env.eject_ready_pct = 60;
    env.eject_stall_pct = 30;
    env.inject_gap_pct = 20;
    env.e2e_timeout = 30000;
    env.gen_enable = 1;
    wait_cycles(3000);
    drain(30000);
    $display("delivered %0d packets, worst latency %0d cycles", env.delivered_packets, env.latency_max);
    finish_checks();
  endtask

  // Whole-mesh reset in mid-traffic, then traffic again
  task automatic test_reset_traffic();
    longint lost_before;
    start_mesh(16, 200);
    env.gen_flits_min = 1;
    env.gen_flits_max = MaxFlits;
    env.gen_load = 0.3;
    env.gen_ordered_pct = 30;
    env.eject_ready_pct = 80;
    env.gen_enable = 1;
    wait_cycles(1500);

    `SR_CHECK(env.in_network > 0, "no traffic in flight when reset is asserted");
    env.gen_enable = 0;
    reset_request = 1;
    links_down();
    wait_cycles(20);
    reset_request = 0;
    wait_cycles(1);
    links_up(12);
    wait_cycles(4);
    $display("first cycle with inject_ready_o high: %0d after reset release", first_ready - reset_release);
    `SR_CHECK(first_ready < 0 || first_ready - reset_release >= 1,
              "inject_ready_o high in the first cycle after reset");

    // New traffic only once every link has its credits and sideband word again
    wait_cycles(200);
    env.gen_enable = 1;

    lost_before = env.delivered_packets;
    wait_cycles(2000);
    `SR_CHECK(env.delivered_packets > lost_before, "no packet delivered after reset");
    drain(30000);
    finish_checks();
  endtask

  // MAIN

  initial begin
    string       test_name;
    string       scenario;
    int unsigned seed;
    if (!$value$plusargs("test=%s", test_name)) test_name = "unnamed";
    if (!$value$plusargs("scenario=%s", scenario)) scenario = test_name;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", cycle_budget)) cycle_budget = 100_000;
    sr_tb_log::test_name = test_name;
    sr_tb_log::seed = seed;
    void'($urandom(seed));
    for (int n = 0; n < int'(NumNodes); n++)
      for (int p = 0; p < int'(NumNetPorts); p++) begin
        link_enable[n][p] = 0;
        link_rise[n][p] = 0;
        cut_armed[n][p] = 0;
      end
    env = new(NumDims, Radix);
    $display("mesh %0dD radix %0d, %0d routers, test %s scenario %s seed %0d", NumDims, Radix,
             NumNodes, test_name, scenario, seed);

    case (scenario)
      "latency":           test_latency();
      "streaming":         test_streaming();
      "single_vc_stream":  test_single_vc_stream();
      "uniform_3d":        test_uniform("uniform_3d", 1000, 2000, 0, "of_bisection_bound", 0.60);
      "uniform_4d":        test_uniform("uniform_4d", 1000, 1500, 20, "flits/node/cycle", 0.0);
      "o1_response_drain": test_o1_response_drain();
      "o2_many_to_one":    test_o2_many_to_one();
      "o3_back_to_back":   test_o3_back_to_back();
      "backpressure":      test_backpressure();
      "reset_traffic":     test_reset_traffic();
      default:             sr_tb_log::fail($sformatf("unknown scenario %s", scenario));
    endcase

    `SR_CHECK(sr_tb_log::checks > 0, "no check was made");
    $display("checks made: %0d, cycles: %0d", sr_tb_log::checks, cycle);
    $display("TEST PASS %s", test_name);
    $finish;
  end

endmodule
