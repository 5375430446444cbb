// Counted check, the message is only formatted on failure
`define SR_CHECK(cond, reason) \
  begin \
    sr_tb_pkg::sr_tb_log::checks++; \
    if (!(cond)) sr_tb_pkg::sr_tb_log::fail(reason); \
  end

package sr_tb_pkg;
  import sr_pkg::*;
  import sr_ref_pkg::*;

  localparam int unsigned MaxNodes = 81;
  localparam int unsigned MaxFlits = 17;
  localparam int unsigned ChannelsPerNode = MaxNetPorts * NumVcs;

  // Payload layout: packet id in the low word, flit index above it. A head
  // carries the same fields from bit HeaderWidth up.
  localparam int unsigned IdWidth = 32;
  localparam int unsigned IndexWidth = 8;
  localparam int unsigned HeadPayloadLsb = HeaderWidth;

  // RESULT LOG

  class sr_tb_log;
    static string  test_name = "unnamed";
    static int unsigned seed = 0;
    static longint cycle = 0;
    static longint checks = 0;

    // Credit loop seen at the sender pins, over every link
    static int unsigned max_outstanding = 0;
    static longint      loop_min = 0;
    static longint      loop_max = 0;

    static function void fail(string reason);
      $display("TEST FAIL %s: seed %0d cycle %0d %s", test_name, seed, cycle, reason);
      $fatal(1, "%s", reason);
    endfunction

    static function void measure(string name, real value, string unit, string target);
      $display("MEASURE %s %0.4f %s target %s", name, value, unit, target);
    endfunction
  endclass

  function automatic string coords_str(sr_coords_t node, int unsigned num_dims);
    string text;
    text = $sformatf("(%0d", node[0]);
    for (int d = 1; d < int'(num_dims); d++) text = {text, $sformatf(",%0d", node[d])};
    return {text, ")"};
  endfunction

  function automatic string route_str(sr_route_t route);
    return $sformatf("{cand %0d/%0d valid %b plane %0d net %0d equal %b sink %b suspect %b}",
                     route.cand_port[0], route.cand_port[1], route.cand_valid, route.plane,
                     route.net, route.equal, route.sink, route.suspect);
  endfunction

  // PACKETS

  typedef enum int {
    PacketQueued,
    PacketInjecting,
    PacketInNetwork,
    PacketDelivered,
    PacketLost
  } sr_tb_state_e;

  typedef struct {
    int unsigned  src;
    int unsigned  dst;
    bit           msg_class;
    bit           ordered;
    int unsigned  flits;
    int unsigned  seq;
    logic [15:0]  tag;
    sr_tb_state_e state;
    longint       created;
    longint       injected;        // cycle the head was taken
    longint       delivered;       // cycle the tail was ejected
    int unsigned  at_node;         // router holding the head
    sr_port_t     arrive;
    sr_route_t    route;           // route the head carries at at_node
    int           prev_channel;    // link channel the head arrived on, -1 when injected
    longint       head_seen;       // cycle the head reached at_node
    int unsigned  hops;
  } sr_tb_packet_t;

  function automatic logic [127:0] payload(int unsigned id, int unsigned index);
    logic [127:0] data;
    logic [31:0] mix;
    mix = id * 32'h9e37_79b1 ^ (index * 32'h85eb_ca6b);
    data = {mix, ~mix, mix ^ 32'h5a5a_a5a5, 32'h0};
    data[IdWidth-1:0] = id;
    data[IdWidth+:IndexWidth] = index[IndexWidth-1:0];
    return data;
  endfunction

  // Payload bits above the header of a head flit
  function automatic logic [127-HeaderWidth:0] head_payload(int unsigned id);
    return payload(id, 0);
  endfunction

  // Port 1 + 2d is d+, port 2 + 2d is d-
  function automatic sr_port_t reverse_port(sr_port_t port);
    return port[0] ? port + 1'b1 : port - 1'b1;
  endfunction

  // ENVIRONMENT

  class sr_tb_env;
    int unsigned num_dims;
    int unsigned radix;
    int unsigned num_nodes;
    int unsigned num_net_ports;
    sr_coords_t  extent;
    sr_coords_t  coords[MaxNodes];
    sr_ref_mesh  mesh;

    longint cycle;

    // Packets indexed by id
    sr_tb_packet_t packets[];
    int unsigned   num_packets;
    int unsigned   outstanding;     // created and not delivered or lost
    int unsigned   in_network;
    longint        inflight[int unsigned];

    // Flow order, (src * nodes + dst) * 2 + class
    int unsigned flow_next_inject[];
    int unsigned flow_next_eject[];

    // NI injection per node and class
    int unsigned source_queue[MaxNodes*2][$];
    int          inject_id[MaxNodes*2];
    int unsigned inject_index[MaxNodes*2];
    bit          inject_offered[MaxNodes*2];
    int unsigned inject_gap_pct;

    // NI ejection per node and class
    int             eject_id[MaxNodes*2];
    int unsigned    eject_index[MaxNodes*2];
    bit             eject_last_stall[MaxNodes*2];
    sr_local_flit_t eject_last_flit[MaxNodes*2];
    bit             eject_hold[MaxNodes*2];       // ready forced low
    int unsigned    eject_ready_pct;
    int unsigned    eject_stall_pct;              // chance to start a long stall
    int unsigned    eject_stall_left[MaxNodes*2];

    // Traffic generator
    bit          gen_enable;
    real         gen_load;                        // offered flits per node per cycle
    int unsigned gen_flits_min;
    int unsigned gen_flits_max;
    int unsigned gen_ordered_pct;
    int unsigned gen_class_mask;                  // bit c: class c is generated
    int unsigned gen_queue_cap;                   // packets per source queue, 0 for no cap
    int          gen_hotspot;                     // destination of every packet, -1 uniform

    // Statistics
    longint ejected_flits;
    longint injected_flits;
    longint last_progress;
    longint window_start;
    longint window_end;
    longint window_flits;
    longint window_offered;
    longint delivered_packets;
    longint latency_sum;
    longint latency_max;

    // Hop latency measurement
    bit          latency_enable;
    int          latency_seen[MaxNodes][MaxPorts];  // heads measured per router and input
    int          latency_bad;
    int          latency_equal;                     // heads measured with equal set
    longint      latency_max_hop;
    bit          prefer_check;                      // idle mesh, candidate 0 must be taken

    // Streaming check per output
    bit          stream_enable;
    int          stream_id[MaxNodes][MaxPorts];
    int unsigned stream_index[MaxNodes][MaxPorts];
    longint      stream_cycle[MaxNodes][MaxPorts];
    longint      stream_flits;

    // Channel dependencies, key {epoch, from, to}
    bit dependencies[longint];

    longint e2e_timeout;
    longint stall_limit;

    function new(int unsigned num_dims, int unsigned radix);
      this.num_dims = num_dims;
      this.radix = radix;
      num_net_ports = 2 * num_dims;
      num_nodes = 1;
      for (int d = 0; d < int'(num_dims); d++) num_nodes *= radix;
      extent = '0;
      for (int d = 0; d < int'(num_dims); d++) extent[d] = sr_coord_t'(radix - 1);
      mesh = new(num_dims, extent);
      mesh.compute_labels();
      for (int unsigned n = 0; n < num_nodes; n++) coords[n] = node_coords(n);
      packets = new[4096];
      flow_next_inject = new[num_nodes * num_nodes * 2];
      flow_next_eject = new[num_nodes * num_nodes * 2];
      e2e_timeout = 20000;
      stall_limit = 5000;
      gen_flits_min = 9;
      gen_flits_max = 9;
      gen_class_mask = 3;
      gen_queue_cap = 2;
      gen_hotspot = -1;
      eject_ready_pct = 100;
      clear_state();
    endfunction

    function void clear_state();
      for (int i = 0; i < MaxNodes * 2; i++) begin
        source_queue[i].delete();
        inject_id[i] = -1;
        inject_index[i] = 0;
        inject_offered[i] = 0;
        eject_id[i] = -1;
        eject_index[i] = 0;
        eject_last_stall[i] = 0;
        eject_last_flit[i] = '0;
        eject_hold[i] = 0;
        eject_stall_left[i] = 0;
      end
      for (int n = 0; n < MaxNodes; n++)
        for (int p = 0; p < MaxPorts; p++) begin
          latency_seen[n][p] = 0;
          stream_id[n][p] = -1;
        end
      inflight.delete();
    endfunction

    function string where_port(int unsigned node, sr_port_t port);
      return $sformatf("router %s port %0d", node_str(node), port);
    endfunction

    function string where_input(int unsigned node, sr_port_t port);
      return $sformatf("router %s input %0d", node_str(node), port);
    endfunction

    function string where_eject(int unsigned node, int unsigned msg_class);
      return $sformatf("router %s eject class %0d", node_str(node), msg_class);
    endfunction

    function string node_str(int unsigned node);
      return coords_str(coords[node], num_dims);
    endfunction

    function int unsigned node_index(sr_coords_t node);
      int unsigned index;
      index = 0;
      for (int d = int'(num_dims) - 1; d >= 0; d--) index = index * radix + int'(node[d]);
      return index;
    endfunction

    function sr_coords_t node_coords(int unsigned index);
      sr_coords_t node;
      node = '0;
      for (int d = 0; d < int'(num_dims); d++) begin
        node[d] = sr_coord_t'(index % radix);
        index = index / radix;
      end
      return node;
    endfunction

    function int unsigned flow_of(int unsigned id);
      return (packets[id].src * num_nodes + packets[id].dst) * 2 + packets[id].msg_class;
    endfunction

    function int channel_of(int unsigned node, sr_port_t port, logic [VcWidth-1:0] vc);
      return (int'(node) * int'(MaxNetPorts) + int'(port) - 1) * int'(NumVcs) + int'(vc);
    endfunction

    // PACKET CREATION

    function int unsigned add_packet(int unsigned src, int unsigned dst, bit msg_class,
                                     int unsigned flits, bit ordered);
      int unsigned id;
      if (src == dst || src >= num_nodes || dst >= num_nodes || flits < 1 || flits > MaxFlits)
        sr_tb_log::fail($sformatf("bad directed packet %0d -> %0d, %0d flits", src, dst, flits));
      id = num_packets++;
      if (id >= packets.size()) packets = new[packets.size() * 2](packets);
      packets[id].src = src;
      packets[id].dst = dst;
      packets[id].msg_class = msg_class;
      packets[id].ordered = ordered;
      packets[id].flits = flits;
      packets[id].seq = 0;
      packets[id].tag = 16'($urandom);
      packets[id].state = PacketQueued;
      packets[id].created = cycle;
      packets[id].injected = -1;
      packets[id].delivered = -1;
      packets[id].prev_channel = -1;
      packets[id].hops = 0;
      source_queue[src * 2 + msg_class].push_back(id);
      outstanding++;
      return id;
    endfunction

    function int unsigned random_dst(int unsigned src);
      int unsigned dst;
      if (gen_hotspot >= 0) return gen_hotspot;
      dst = $urandom_range(num_nodes - 2);
      if (dst >= src) dst++;
      return dst;
    endfunction

    // Called once per cycle before the injection step. Every node and class
    // draws a packet on its own, so gen_load is split evenly over the classes.
    function void generate_traffic();
      int unsigned classes;
      if (!gen_enable) return;
      classes = (gen_class_mask == 3) ? 2 : 1;
      for (int unsigned n = 0; n < num_nodes; n++) begin
        if (gen_hotspot == int'(n)) continue;
        for (int unsigned c = 0; c < 2; c++) begin
          int unsigned flits;
          if (!gen_class_mask[c]) continue;
          flits = $urandom_range(gen_flits_max, gen_flits_min);
          if (real'($urandom_range(1_000_000)) / 1.0e6 >= gen_load / real'(classes * flits)) continue;
          if (gen_queue_cap != 0 && source_queue[n * 2 + c].size() >= gen_queue_cap) continue;
          if (cycle >= window_start && cycle < window_end) window_offered += flits;
          void'(add_packet(n, random_dst(n), c, flits, $urandom_range(99) < gen_ordered_pct));
        end
      end
    endfunction

    // NI INJECTION

    // Offer is kept until taken because ready does not depend on valid
    function void inject_step(int unsigned node, int unsigned msg_class, bit ready,
                              output bit valid, output sr_local_flit_t flit);
      int unsigned slot;
      int unsigned id;
      slot = node * 2 + msg_class;
      valid = 0;
      flit = '0;

      if (inject_id[slot] < 0) begin
        if (source_queue[slot].size() == 0) return;
        inject_id[slot] = source_queue[slot].pop_front();
        inject_index[slot] = 0;
        packets[inject_id[slot]].state = PacketInjecting;
      end
      if (!inject_offered[slot] && inject_gap_pct != 0 && $urandom_range(99) < inject_gap_pct)
        return;

      id = inject_id[slot];
      valid = 1;
      inject_offered[slot] = 1;
      flit.head = inject_index[slot] == 0;
      flit.tail = inject_index[slot] == packets[id].flits - 1;
      flit.poison = 0;
      flit.data = payload(id, inject_index[slot]);
      if (flit.head) begin
        sr_header_t header;
        header = '0;
        header.dst = coords[packets[id].dst];
        header.ordered = packets[id].ordered;
        header.tag = packets[id].tag;
        // Fields the router overwrites get junk to show they are replaced
        header.src = sr_coords_t'($urandom);
        header.msg_class = sr_class_e'(!msg_class);
        header.epoch = 4'hf;
        header.age = 4'hf;
        header.route = sr_route_t'($urandom);
        flit.data = {head_payload(id), header};
      end
      if (!ready) return;

      inject_offered[slot] = 0;
      injected_flits++;
      last_progress = cycle;
      if (flit.head) head_taken(id);
      inject_index[slot]++;
      if (inject_index[slot] == packets[id].flits) inject_id[slot] = -1;
    endfunction

    function void head_taken(int unsigned id);
      int unsigned src;
      src = packets[id].src;
      if (packets[id].ordered) packets[id].seq = flow_next_inject[flow_of(id)]++;
      packets[id].state = PacketInNetwork;
      packets[id].injected = cycle;
      packets[id].at_node = src;
      packets[id].arrive = PortLocal;
      packets[id].route = mesh.route_at(coords[src], PortLocal, 1'b1, coords[packets[id].dst],
                                        2'd0, NetInc, packets[id].ordered, 1'b0);
      packets[id].prev_channel = -1;
      packets[id].head_seen = cycle;
      in_network++;
      inflight[id] = cycle;
      `SR_CHECK(!packets[id].route.sink && packets[id].route.cand_valid[0],
                       $sformatf("model gives no route for packet %0d from %s to %s", id,
                                 node_str(src), node_str(packets[id].dst)));
    endfunction

    // HOP MONITOR

    // Place code: network port, or -1 - class for the eject channel
    function string where_code(int unsigned node, int code);
      if (code < 0) return where_eject(node, -1 - code);
      return where_port(node, sr_port_t'(code));
    endfunction

    function int unsigned packet_of_head(sr_flit_t flit, int unsigned node, int code);
      int unsigned id;
      id = flit.data[HeadPayloadLsb+:IdWidth];
      `SR_CHECK(id < num_packets, $sformatf("%s: head with unknown packet id %0d",
                                           where_code(node, code), id));
      return id;
    endfunction

    function void check_header(int unsigned id, sr_header_t header, int unsigned node, int code);
      `SR_CHECK(header.dst == coords[packets[id].dst] &&
                       header.src == coords[packets[id].src] &&
                       header.msg_class == sr_class_e'(packets[id].msg_class) &&
                       header.ordered == packets[id].ordered &&
                       header.tag == packets[id].tag,
                       $sformatf("%s packet %0d: header expected dst %s src %s class %0d ordered %0d tag %h, seen dst %s src %s class %0d ordered %0d tag %h",
                                 where_code(node, code), id, node_str(packets[id].dst), node_str(packets[id].src),
                                 packets[id].msg_class, packets[id].ordered, packets[id].tag,
                                 coords_str(header.dst, num_dims), coords_str(header.src, num_dims),
                                 header.msg_class, header.ordered, header.tag));
      `SR_CHECK(header.epoch == '0,
                       $sformatf("%s packet %0d: header epoch expected 0 seen %0d", where_code(node, code), id,
                                 header.epoch));
    endfunction

    // A head on flit_o of a network port whose link is up
    function void head_out(int unsigned node, sr_port_t port, sr_flit_t flit);
      int unsigned id;
      sr_header_t  header;
      sr_route_t   route;
      sr_route_t   expected;
      int unsigned next;
      sr_port_t    arrive;
      bit          vc;
      int          channel;

      id = packet_of_head(flit, node, int'(port));
      header = flit.data[HeaderWidth-1:0];
      `SR_CHECK(packets[id].state == PacketInNetwork && packets[id].at_node == node,
                       $sformatf("%s: head of packet %0d, expected at router %s in state %s",
                                 where_port(node, port), id, node_str(packets[id].at_node),
                                 packets[id].state.name()));
      check_header(id, header, node, int'(port));
      `SR_CHECK(!flit.poison && flit.data[127:HeadPayloadLsb] == head_payload(id),
                       $sformatf("%s packet %0d: head payload or poison changed", where_port(node, port), id));

      // Output port among the candidates
      route = packets[id].route;
      `SR_CHECK((route.cand_valid[0] && route.cand_port[0] == port) ||
                       (route.cand_valid[1] && route.cand_port[1] == port),
                       $sformatf("%s packet %0d: output port not in route %s", where_port(node, port), id,
                                 route_str(route)));
      if (prefer_check && !route.equal)
        `SR_CHECK(route.cand_port[0] == port,
                         $sformatf("%s packet %0d: idle mesh, expected preferred port %0d",
                                   where_port(node, port), id, route.cand_port[0]));

      // Link VC
      vc = ref_vc(num_dims, route.plane, route.net, port);
      `SR_CHECK(flit.vc == {packets[id].msg_class, vc},
                       $sformatf("%s packet %0d: link VC expected %0d seen %0d (route %s)", where_port(node, port),
                                 id, {packets[id].msg_class, vc}, flit.vc, route_str(route)));

      // Rewritten route for the next router
      next = node_index(mesh.neighbor(coords[node], port));
      arrive = reverse_port(port);
      expected = mesh.route_at(coords[next], arrive, 1'b0, coords[packets[id].dst], route.plane,
                               route.net, packets[id].ordered, route.suspect);
      `SR_CHECK(header.route == expected,
                       $sformatf("%s packet %0d to %s: next route at %s expected %s seen %s",
                                 where_port(node, port), id, node_str(packets[id].dst), node_str(next),
                                 route_str(expected), route_str(header.route)));

      // Latency from arrival at this router
      if (latency_enable) record_latency(id, node, packets[id].arrive, route.equal);

      // Channel dependency
      channel = channel_of(node, port, flit.vc);
      if (packets[id].prev_channel >= 0)
        dependencies[(longint'(header.epoch) << 40) | (longint'(packets[id].prev_channel) << 20) |
                     longint'(channel)] = 1;

      packets[id].prev_channel = channel;
      packets[id].at_node = next;
      packets[id].arrive = arrive;
      packets[id].route = header.route;
      packets[id].hops++;
      packets[id].head_seen = -1;
    endfunction

    // A head on flit_i, used only for latency
    function void head_in(int unsigned node, sr_port_t port, sr_flit_t flit);
      int unsigned id;
      id = packet_of_head(flit, node, int'(port));
      `SR_CHECK(packets[id].at_node == node && packets[id].arrive == port,
                       $sformatf("%s: head of packet %0d expected at %s input %0d", where_input(node, port), id,
                                 node_str(packets[id].at_node), packets[id].arrive));
      packets[id].head_seen = cycle;
    endfunction

    function void record_latency(int unsigned id, int unsigned node, sr_port_t arrive, bit equal);
      longint latency;
      `SR_CHECK(packets[id].head_seen >= 0,
                       $sformatf("router %s: packet %0d left before its head was seen arriving",
                                 node_str(node), id));
      latency = cycle - packets[id].head_seen;
      $display("LATENCY router %s input %0d packet %0d equal %0d: %0d cycles", node_str(node),
               arrive, id, equal, latency);
      latency_seen[node][arrive]++;
      if (equal) latency_equal++;
      if (latency != 4) latency_bad++;
      if (latency > latency_max_hop) latency_max_hop = latency;
    endfunction

    // Flits of one packet on one output must be back to back on an idle mesh
    function void stream_out(int unsigned node, sr_port_t port, int unsigned id, int unsigned index);
      if (index == 0) begin
        stream_id[node][port] = id;
        stream_index[node][port] = 0;
        stream_cycle[node][port] = cycle;
        return;
      end
      `SR_CHECK(stream_id[node][port] == int'(id) &&
                       stream_index[node][port] + 1 == index &&
                       stream_cycle[node][port] + 1 == cycle,
                       $sformatf("router %s port %0d: flit %0d of packet %0d not one cycle after flit %0d of packet %0d (cycle %0d)",
                                 node_str(node), port, index, id, stream_index[node][port],
                                 stream_id[node][port], stream_cycle[node][port]));
      stream_index[node][port] = index;
      stream_cycle[node][port] = cycle;
      stream_flits++;
    endfunction

    // NI EJECTION

    function bit eject_ready(int unsigned node, int unsigned msg_class);
      int unsigned slot;
      slot = node * 2 + msg_class;
      if (eject_hold[slot]) return 0;
      if (eject_stall_left[slot] != 0) begin
        eject_stall_left[slot]--;
        return 0;
      end
      if (eject_stall_pct != 0 && $urandom_range(9999) < eject_stall_pct) begin
        eject_stall_left[slot] = $urandom_range(200, 20);
        return 0;
      end
      if (eject_ready_pct >= 100) return 1;
      return $urandom_range(99) < eject_ready_pct;
    endfunction

    function void eject_step(int unsigned node, int unsigned msg_class, bit valid, bit ready,
                             sr_local_flit_t flit);
      int unsigned slot;
      slot = node * 2 + msg_class;

      if (eject_last_stall[slot]) begin
        `SR_CHECK(valid && flit == eject_last_flit[slot],
                         $sformatf("%s: flit changed or valid dropped while ready was low", where_eject(node, msg_class)));
      end
      eject_last_stall[slot] = valid && !ready;
      eject_last_flit[slot] = flit;

      if (latency_enable && valid && flit.head && eject_id[slot] < 0) eject_latency(node, flit);
      if (valid && ready) eject_take(node, msg_class, flit);
    endfunction

    function void eject_latency(int unsigned node, sr_local_flit_t flit);
      int unsigned id;
      id = flit.data[HeadPayloadLsb+:IdWidth];
      if (id >= num_packets || packets[id].head_seen < 0 || packets[id].at_node != node) return;
      if (packets[id].route.cand_port[0] != PortLocal) return;
      record_latency(id, node, packets[id].arrive, 1'b0);
      packets[id].head_seen = -1;
    endfunction

    function void eject_take(int unsigned node, int unsigned msg_class, sr_local_flit_t flit);
      int unsigned slot;
      int unsigned id;
      int unsigned index;
      slot = node * 2 + msg_class;
      ejected_flits++;
      last_progress = cycle;
      if (stream_enable) begin
        int unsigned stream_index_now;
        stream_index_now = flit.head ? 0 : flit.data[IdWidth+:IndexWidth];
        stream_out(node, PortLocal, flit.head ? flit.data[HeadPayloadLsb+:IdWidth] : flit.data[IdWidth-1:0],
                   stream_index_now);
      end
      if (cycle >= window_start && cycle < window_end) window_flits++;

      if (flit.head) begin
        sr_header_t header;
        header = flit.data[HeaderWidth-1:0];
        id = flit.data[HeadPayloadLsb+:IdWidth];
        index = flit.data[HeadPayloadLsb+IdWidth+:IndexWidth];
        `SR_CHECK(eject_id[slot] < 0,
                         $sformatf("%s: head of packet %0d while packet %0d is still open", where_eject(node, msg_class),
                                   id, eject_id[slot]));
        `SR_CHECK(id < num_packets, $sformatf("%s: head with unknown packet id %0d", where_eject(node, msg_class), id));
        `SR_CHECK(packets[id].state == PacketInNetwork && packets[id].at_node == node,
                         $sformatf("%s: packet %0d ejected here, expected at %s in state %s",
                                   where_eject(node, msg_class), id, node_str(packets[id].at_node),
                                   packets[id].state.name()));
        `SR_CHECK(header.dst == coords[node],
                         $sformatf("%s: packet %0d header dst expected %s seen %s", where_eject(node, msg_class), id,
                                   node_str(node), coords_str(header.dst, num_dims)));
        `SR_CHECK(msg_class == packets[id].msg_class,
                         $sformatf("%s: packet %0d of class %0d on the wrong class", where_eject(node, msg_class), id,
                                   packets[id].msg_class));
        check_header(id, header, node, -1 - int'(msg_class));
        `SR_CHECK(header.route == packets[id].route &&
                         packets[id].route.cand_valid[0] &&
                         packets[id].route.cand_port[0] == PortLocal,
                         $sformatf("%s: packet %0d route expected %s with candidate 0 local, seen %s",
                                   where_eject(node, msg_class), id, route_str(packets[id].route), route_str(header.route)));
        `SR_CHECK(flit.data[127:HeadPayloadLsb] == head_payload(id),
                         $sformatf("%s: packet %0d head payload changed", where_eject(node, msg_class), id));
        if (packets[id].ordered) begin
          int unsigned flow;
          flow = flow_of(id);
          `SR_CHECK(packets[id].seq == flow_next_eject[flow],
                           $sformatf("%s: ordered packet %0d from %s is number %0d of its flow, expected %0d",
                                     where_eject(node, msg_class), id, node_str(packets[id].src), packets[id].seq,
                                     flow_next_eject[flow]));
          flow_next_eject[flow]++;
        end
        eject_id[slot] = id;
        eject_index[slot] = 0;
      end else begin
        id = flit.data[IdWidth-1:0];
        index = flit.data[IdWidth+:IndexWidth];
        `SR_CHECK(eject_id[slot] >= 0 && id == eject_id[slot] &&
                         index == eject_index[slot] + 1,
                         $sformatf("%s: body flit %0d of packet %0d, expected flit %0d of packet %0d",
                                   where_eject(node, msg_class), index, id, eject_index[slot] + 1, eject_id[slot]));
        `SR_CHECK(flit.data == payload(id, index),
                         $sformatf("%s: packet %0d flit %0d payload changed", where_eject(node, msg_class), id, index));
        eject_index[slot] = index;
      end

      `SR_CHECK(!flit.poison, $sformatf("%s: packet %0d flit %0d poisoned", where_eject(node, msg_class), id, index));
      `SR_CHECK(flit.tail == (index == packets[id].flits - 1),
                       $sformatf("%s: packet %0d flit %0d of %0d has tail %0d", where_eject(node, msg_class), id, index,
                                 packets[id].flits, flit.tail));
      if (flit.tail) begin
        longint latency;
        packets[id].state = PacketDelivered;
        packets[id].delivered = cycle;
        eject_id[slot] = -1;
        outstanding--;
        in_network--;
        inflight.delete(id);
        delivered_packets++;
        latency = cycle - packets[id].injected;
        latency_sum += latency;
        if (latency > latency_max) latency_max = latency;
      end
    endfunction

    // WATCHDOGS

    function void watchdog();
      if (outstanding != 0 && cycle - last_progress > stall_limit)
        sr_tb_log::fail($sformatf("no flit injected or ejected for %0d cycles with %0d packets outstanding",
                                  stall_limit, outstanding));
      if (cycle % 512 == 0)
        foreach (inflight[id])
          if (cycle - inflight[id] > e2e_timeout)
            sr_tb_log::fail($sformatf("packet %0d from %s to %s not delivered %0d cycles after injection (head at %s)",
                                      id, node_str(packets[id].src), node_str(packets[id].dst),
                                      cycle - inflight[id], node_str(packets[id].at_node)));
    endfunction

    // RESET

    // Everything in the routers and on the links is lost, so in-flight and
    // queued packets are retired and must never be seen again.
    function void reset_all();
      for (int unsigned id = 0; id < num_packets; id++)
        if (packets[id].state != PacketDelivered && packets[id].state != PacketLost) begin
          packets[id].state = PacketLost;
          outstanding--;
        end
      in_network = 0;
      foreach (flow_next_eject[flow]) flow_next_eject[flow] = flow_next_inject[flow];
      clear_state();
    endfunction

    // END OF TEST

    function void drain_check();
      int unsigned missing;
      missing = 0;
      for (int unsigned id = 0; id < num_packets; id++)
        if (packets[id].state != PacketDelivered && packets[id].state != PacketLost) begin
          if (missing < 10)
            $display("missing packet %0d from %s to %s class %0d state %s head at %s", id,
                     node_str(packets[id].src), node_str(packets[id].dst), packets[id].msg_class,
                     packets[id].state.name(), node_str(packets[id].at_node));
          missing++;
        end
      `SR_CHECK(missing == 0, $sformatf("%0d packets not delivered at the end", missing));
    endfunction

    // Depth-first search over the recorded channel dependencies of one epoch
    function void dependency_check(int unsigned epoch);
      int          edges[int][$];
      byte         color[int];
      int          stack_node[$];
      int          stack_edge[$];
      int unsigned count;

      count = 0;
      foreach (dependencies[key])
        if ((key >> 40) == epoch) begin
          edges[int'((key >> 20) & 'hfffff)].push_back(int'(key & 'hfffff));
          count++;
        end
      $display("dependencies epoch %0d: %0d edges over %0d channels", epoch, count, edges.num());

      foreach (edges[start]) begin
        if (color.exists(start)) continue;
        color[start] = 1;
        stack_node.push_back(start);
        stack_edge.push_back(0);
        while (stack_node.size() != 0) begin
          int top;
          int position;
          top = stack_node[$];
          position = stack_edge[$];
          if (!edges.exists(top) || position >= edges[top].size()) begin
            color[top] = 2;
            void'(stack_node.pop_back());
            void'(stack_edge.pop_back());
            continue;
          end
          stack_edge[$] = position + 1;
          begin
            int next;
            next = edges[top][position];
            if (!color.exists(next)) begin
              color[next] = 1;
              stack_node.push_back(next);
              stack_edge.push_back(0);
            end else if (color[next] == 1) begin
              sr_tb_log::fail($sformatf("channel dependency cycle in epoch %0d through %s and %s",
                                        epoch, channel_str(top), channel_str(next)));
            end
          end
        end
      end
      sr_tb_log::checks++;
    endfunction

    function string channel_str(int channel);
      int unsigned node;
      int unsigned port;
      node = channel / ChannelsPerNode;
      port = (channel / NumVcs) % MaxNetPorts + 1;
      return $sformatf("%s port %0d vc %0d", node_str(node), port, channel % NumVcs);
    endfunction
  endclass

endpackage
