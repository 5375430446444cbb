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
  localparam int unsigned LinkWindow = 10;  // LinkLatency of both builds
  localparam int HeldTriggerWait = 2 * 64;  // two refresh periods
  localparam int TriggerWordGap = 8;        // a trigger's router shows the old epoch this late only when held
  localparam int LookaheadLag = LinkWindow + 4;  // a word on the pins is the receiver's lookahead word this late
  localparam int FlagSetLimit = 64;         // label sets per cycle and epoch for the ways of counting flagged routers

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

  // CREDIT HOLD

  // Every link enrolls its instance name, and a scenario can then hold the
  // credits of one direction of one link
  class sr_tb_hold;
    static string       names[$];
    static int          link = -1;       // enrolled link whose credits are held, -1 for none
    static bit          to_a;            // credits delivered to end A, else to end B
    static int unsigned min_cycles;
    static int unsigned max_cycles;
    static bit          frozen;          // no held credit is delivered while set

    static function int enroll(string name);
      names.push_back(name);
      return names.size() - 1;
    endfunction

    static function int find(string name);
      foreach (names[i]) if (names[i] == name) return i;
      return -1;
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
    PacketPoisoned,                // delivered with a poisoned tail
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
    bit           arrive_vc;       // VC within the class the head arrived on
    sr_route_t    route;           // route the head carries at at_node
    sr_epoch_t    epoch;           // epoch of that route
    longint       reached;         // cycle the head left the router before at_node
    bit           rerouted;        // seen re-routed at at_node
    int           prev_channel;    // link channel the head arrived on, -1 when injected
    longint       head_seen;       // cycle the head reached at_node
    int unsigned  hops;
    bit           affected;        // occupied a link when it failed
    bit           excluded;        // to or from a faulty or removed node
    bit           waived;          // no longer counted by the drain and watchdogs
    bit           reported;        // cut, truncation or unconfirmed record seen
    bit           cut;             // cut or truncation record seen
    bit           sunk;            // routing-failure record seen
    int unsigned  fences;          // epoch-change rises at the source before injection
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

  // Register offsets
  localparam logic [11:0] RegEpoch = 12'h010;
  localparam logic [11:0] RegOverride = 12'h018;
  localparam logic [11:0] RegRemoval = 12'h01c;
  localparam logic [11:0] RegRecordCount = 12'h020;
  localparam logic [11:0] RegRecordLost = 12'h024;
  localparam logic [11:0] RegRecordLow = 12'h028;
  localparam logic [11:0] RegRecordHigh = 12'h02c;
  localparam logic [11:0] RegRecordPop = 12'h030;
  localparam logic [11:0] RegIrqStatus = 12'h040;
  localparam logic [11:0] RegIrqEnable = 12'h044;
  localparam logic [11:0] RegFlitIn = 12'h100;
  localparam logic [11:0] RegFlitOut = 12'h104;
  localparam logic [11:0] RegErrors = 12'h200;

  localparam int unsigned IrqEpoch = 0;
  localparam int unsigned IrqRecord = 1;
  localparam int unsigned IrqOverflow = 2;
  localparam int unsigned IrqRemoved = 3;

  // Serial comparison of 4-bit epochs
  function automatic bit epoch_newer(sr_epoch_t a, sr_epoch_t b);
    sr_epoch_t diff;
    diff = a - b;
    return diff >= 1 && diff <= 7;
  endfunction

  // Port 1 + 2d is d+, port 2 + 2d is d-
  function automatic sr_port_t reverse_port(sr_port_t port);
    return port[0] ? port + 1'b1 : port - 1'b1;
  endfunction

  // A fault change and its trigger ends. End e is the router of end_node[e],
  // whose first word from end_from[e] on names the epoch it started for it.
  typedef enum int {
    EndWaiting,                    // its own link_up has not changed yet
    EndArmed,
    EndHeld,                       // held while target is seven ahead, its router still labels with it
    EndDone
  } sr_tb_end_e;

  class sr_tb_change;
    bit          is_link;
    int unsigned node;
    int unsigned port_index;
    bit          value;            // link down, or node removed
    longint      created;
    int unsigned num_ends;
    int unsigned end_node[2];
    int unsigned end_index[2];     // node * MaxNetPorts + port - 1
    sr_tb_end_e  end_state[2];
    longint      end_from[2];
    sr_epoch_t   end_epoch[2];     // last epoch a held end's router was seen to label
    int unsigned lowest;           // oldest generation applied so far
    int unsigned version;          // changes of the link before this one
    bit          claimed;
  endclass

  // How a neighbor that leaves a flagged router out counts it: by the
  // labels and hd bits of a lookahead word, or unsafe when none is set
  typedef struct packed {
    logic        none;
    sr_sb_word_t word;
  } sr_tb_view_t;

  // Epoch a beats epoch b in the join order of two parts
  function automatic bit epoch_beats(sr_epoch_t a, sr_epoch_t b);
    sr_epoch_t diff;
    diff = a - b;
    return (diff >= 1 && diff <= 7) || (diff == 8 && a[3]);
  endfunction

  // View of the dead-end term only. A forced port counts as alive for the
  // hd bit that a left-out router's lookahead word shows.
  class sr_tb_face_mesh extends sr_ref_mesh;
    bit forced[int unsigned];      // node * MaxNetPorts + port - 1

    function new(int unsigned num_dims, sr_coords_t extent);
      super.new(num_dims, extent);
    endfunction

    virtual function bit neighbor_faulty(int unsigned id, sr_port_t port, int unsigned far_id);
      if (forced.exists(id * MaxNetPorts + int'(port) - 1)) return 0;
      return super.neighbor_faulty(id, port, far_id);
    endfunction
  endclass

  // Routers left out of the rounds as flagged count, at the neighbors that
  // leave them out, with the labels and the last plane's hd bits of the
  // port's lookahead word, or as unsafe in every subnetwork while the port
  // has none. Their labels are given, and the PN rule runs for the rest.
  class sr_tb_flag_mesh extends sr_ref_mesh;
    bit          left_out[];
    bit          counted_none[];   // no lookahead word, unsafe in every subnetwork
    sr_label_e   counted[];        // node * MaxSubnets + subnet
    logic [1:0]  counted_hd[];     // hd bits of the last plane's inc and dec subnetworks
    sr_ref_mesh  face;             // dead-end view, null when the labels give the same hd bits

    function new(int unsigned num_dims, sr_coords_t extent);
      super.new(num_dims, extent);
      left_out = new[num_nodes];
      counted_none = new[num_nodes];
      counted = new[num_nodes * MaxSubnets];
      counted_hd = new[num_nodes];
    endfunction

    function sr_label_e given_label(int unsigned id, int unsigned subnet);
      if (faulty[id]) return LabelFaulty;
      if (!left_out[id]) return LabelSafe;
      return counted_none[id] ? LabelUnsafe : counted[id * MaxSubnets + subnet];
    endfunction

    function void fill_counted();
      for (int unsigned id = 0; id < num_nodes; id++)
        for (int unsigned subnet = 0; subnet < MaxSubnets; subnet++)
          labels[id * MaxSubnets + subnet] = given_label(id, subnet);
      for (int unsigned subnet = 0; subnet < ref_num_subnets(num_dims); subnet++) begin
        int unsigned plane;
        sr_port_t    ld_plus;
        sr_port_t    ld_minus;
        sr_port_t    hd_port;
        bit          changed;
        plane = subnet / 2;
        ld_plus = ref_dim_port(ref_ld(num_dims, plane), 1'b0);
        ld_minus = ref_dim_port(ref_ld(num_dims, plane), 1'b1);
        hd_port = ref_dim_port(ref_hd(num_dims, plane), subnet % 2 == 1);
        do begin
          changed = 0;
          for (int unsigned id = 0; id < num_nodes; id++) begin
            sr_coords_t node;
            if (left_out[id] || labels[id * MaxSubnets + subnet] != LabelSafe) continue;
            node = coords(id);
            if (blocked(id, node, hd_port, subnet) &&
                (blocked(id, node, ld_plus, subnet) || blocked(id, node, ld_minus, subnet))) begin
              labels[id * MaxSubnets + subnet] = LabelUnsafe;
              changed = 1;
            end
          end
        end while (changed);
      end
      invalidate();
      build_face();
    endfunction

    // The dead-end term reads a left-out router's hd bit from its lookahead
    // word. The face view sets the label of the node behind that hd bit, and
    // forces its link alive, wherever the word differs from these labels.
    function void build_face();
      sr_tb_face_mesh view;
      int unsigned    last;
      last = ref_last_plane(num_dims);
      face = null;
      view = null;
      for (int unsigned id = 0; id < num_nodes; id++) begin
        if (!left_out[id] || counted_none[id] || faulty[id]) continue;
        for (int unsigned k = 0; k < 2; k++) begin
          int unsigned subnet;
          sr_port_t    hd_port;
          int unsigned hd_far;
          subnet = 2 * last + k;
          hd_port = ref_dim_port(ref_hd(num_dims, last), k == 1);
          if (!has_port(id, hd_port) || hop_safe_at(id, hd_port, subnet) == counted_hd[id][k]) continue;
          if (view == null) begin
            view = new(num_dims, extent);
            foreach (faulty[i]) view.faulty[i] = faulty[i];
            foreach (link_is_down[i]) view.link_is_down[i] = link_is_down[i];
            foreach (labels[i]) view.labels[i] = labels[i];
          end
          hd_far = far_node(id, hd_port);
          view.labels[hd_far * MaxSubnets + subnet] = counted_hd[id][k] ? LabelSafe : LabelUnsafe;
          if (counted_hd[id][k]) view.forced[id * MaxNetPorts + int'(hd_port) - 1] = 1;
        end
      end
      face = view;
    endfunction
  endclass

  // Dead-end view of a label set
  function automatic sr_ref_mesh face_of(sr_ref_mesh map);
    sr_tb_flag_mesh flagged;
    if ($cast(flagged, map) && flagged.face != null) return flagged.face;
    return map;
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
    int unsigned   waived_count;    // outstanding, but allowed to be lost
    int unsigned   in_network;
    longint        inflight[int unsigned];

    // Flow order, (src * nodes + dst) * 2 + class
    int unsigned flow_next_inject[];
    int unsigned flow_next_eject[];
    int          flow_last_eject[int unsigned];      // seq of the last ordered packet delivered
    int          flow_unacked[int unsigned][$];
    int unsigned fence_open[int unsigned];           // fence count at which the flow last passed
    bit          epoch_change_now[MaxNodes];
    longint      ack_timeout;

    // NI injection per node and class
    int unsigned source_queue[MaxNodes*2][$];
    int          inject_id[MaxNodes*2];
    int unsigned inject_index[MaxNodes*2];
    bit          inject_offered[MaxNodes*2];
    bit          inject_hold[MaxNodes*2];         // NI offers no further flit
    int unsigned inject_gap_pct;
    int          pause_slot = -1;                 // channel that holds back one flit, -1 for none
    int unsigned pause_index;
    longint      pause_until;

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
    int          gen_split_dim = -1;              // destinations on the source's side of a cut
    int unsigned gen_split_at;                    // first coordinate of the upper side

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

    // Fault map as applied by the testbench, and the label sets of each
    // epoch, one for every fault state its routers can have labeled it with
    bit          fault_mode;
    sr_ref_mesh  fault_map;
    sr_ref_mesh  epoch_map[16];                   // newest set with no router left out, copied by later instances
    sr_ref_mesh  label_sets[16][$];               // oldest first
    sr_ref_mesh  masked_sets[16][$];              // same order, null until computed
    int unsigned down_after[16][$];               // links that went down since the epoch started
    bit          epoch_known[16];
    int unsigned epoch_generation[16];
    int unsigned generation;
    sr_epoch_t   newest_epoch;
    longint      epoch_start_cycle[16];
    int unsigned epoch_starter[16];               // router whose word showed the instance first
    sr_epoch_t   advertised[MaxNodes];            // epoch in the last sideband word of each router

    // Runs of equal epochs in each router's words since its last reset
    sr_epoch_t   run_epoch[MaxNodes][$];
    longint      run_first[MaxNodes][$];
    longint      run_last[MaxNodes][$];

    // Link state of every end, index node * MaxNetPorts + port - 1
    bit          end_up[MaxNodes*MaxNetPorts];
    int unsigned link_version[MaxNodes*MaxNetPorts]; // changes of the link at each end
    longint      end_cycle[MaxNodes*MaxNetPorts];

    // Fault changes waiting for the epoch their trigger routers start
    sr_tb_change   changes[$];
    int unsigned   changes_resolved;
    int unsigned   changes_unclaimed;
    bit          node_dead[MaxNodes];             // every link down and NI stopped
    bit          node_removed[MaxNodes];          // removal commanded, no new head
    int unsigned packet_records[MaxNodes][MaxPorts];
    int unsigned fence_count[MaxNodes];           // rises of epoch_change_o per router

    // Link tracking per direction, sender node * MaxNetPorts + port - 1
    int          sent_open[MaxNodes*MaxNetPorts][NumVcs];
    int          wire_worms[int][$];              // direction * NumVcs + vc, head sent and tail not received
    bit          link_broken[MaxNodes*MaxNetPorts];
    int          recent_tail_id[int][$];
    longint      recent_tail_cycle[int][$];
    longint      sent_count[MaxNodes*MaxNetPorts];
    longint      received_count[MaxNodes*MaxNetPorts];  // indexed by the receiving end

    // Records a packet may get: key {id, router, port, kind}
    bit          record_allowed[longint];
    int          tag_lookup[longint][$];
    int unsigned records_seen[MaxNodes][MaxPorts];
    int unsigned record_kinds[5];
    int unsigned routing_failures_listed;
    int unsigned record_errors;
    string       first_record_error;
    int unsigned account_errors;
    string       first_account_error;
    int unsigned reroutes_seen;
    int unsigned far_face_turns;                  // ld- turn back at the far face in row top - 2
    int unsigned earlier_set_hops;                // next routes that match only another set than the newest
    int unsigned flag_sets;                       // label sets with flagged routers left out
    int unsigned flag_limit_notes;
    int unsigned active_reroutes;                 // re-routes under an epoch only a labeling router routes with
    bit          epoch_order_check;               // words of a router never go back in epoch
    int unsigned failures_forwarded;
    int unsigned ordered_restored;
    longint      fault_cycle;

    // Phase of each router as its words show it. A router is calm while its
    // word has a full stability count, that is in draining or idle.
    bit          calm_now[MaxNodes];
    longint      calm_until[MaxNodes];             // cycle of the word that ended the last calm spell
    longint      idle_seen[MaxNodes];              // cycle of the last word with a settled count, -1 for none
    sr_sb_word_t last_word[MaxNodes];              // last word of each router
    bit          word_valid[MaxNodes];

    // Lookahead word that each router's words give its neighbor on each link
    // since the link came up, index node * MaxNetPorts + port - 1
    bit          look_valid[MaxNodes*MaxNetPorts];
    sr_sb_word_t look_word[MaxNodes*MaxNetPorts];
    longint      look_first[MaxNodes*MaxNetPorts];  // cycle of the first one
    longint      look_cycle[MaxNodes*MaxNetPorts];  // cycle the present one replaced the one before
    bit          look_prev_valid[MaxNodes*MaxNetPorts];
    sr_sb_word_t look_prev[MaxNodes*MaxNetPorts];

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
      ack_timeout = 6000;
      gen_flits_min = 9;
      gen_flits_max = 9;
      gen_class_mask = 3;
      gen_queue_cap = 2;
      gen_hotspot = -1;
      eject_ready_pct = 100;
      fault_map = new(num_dims, extent);
      fault_map.compute_labels();
      set_only_map(0, mesh);
      epoch_known[0] = 1;
      epoch_start_cycle[0] = -1000;
      newest_epoch = '0;
      for (int n = 0; n < MaxNodes * MaxNetPorts; n++)
        for (int v = 0; v < NumVcs; v++) sent_open[n][v] = -1;
      foreach (calm_until[n]) calm_until[n] = -1;
      foreach (idle_seen[n]) idle_seen[n] = -1;
      clear_state();
    endfunction

    function void clear_state();
      for (int i = 0; i < MaxNodes * 2; i++) begin
        source_queue[i].delete();
        inject_id[i] = -1;
        inject_index[i] = 0;
        inject_offered[i] = 0;
        inject_hold[i] = 0;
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
      packets[id].affected = 0;
      packets[id].excluded = 0;
      packets[id].waived = 0;
      packets[id].reported = 0;
      packets[id].cut = 0;
      packets[id].sunk = 0;
      packets[id].fences = 0;
      tag_lookup[tag_key(src, dst, packets[id].tag)].push_back(id);
      source_queue[src * 2 + msg_class].push_back(id);
      outstanding++;
      return id;
    endfunction

    function longint tag_key(int unsigned src, int unsigned dst, logic [15:0] tag);
      return (longint'(src * MaxNodes + dst) << 16) | longint'(tag);
    endfunction

    function int unsigned random_dst(int unsigned src);
      int unsigned dst;
      if (gen_hotspot >= 0) return gen_hotspot;
      do begin
        dst = $urandom_range(num_nodes - 2);
        if (dst >= src) dst++;
      end while (node_dead[dst] || node_removed[dst] ||
                 (gen_split_dim >= 0 && ((coords[dst][gen_split_dim] >= gen_split_at) !=
                                         (coords[src][gen_split_dim] >= gen_split_at))));
      return dst;
    endfunction

    // Called once per cycle before the injection step. Every node and class
    // draws a packet on its own, so gen_load is split evenly over the classes.
    function void generate_traffic();
      int unsigned classes;
      if (!gen_enable) return;
      classes = (gen_class_mask == 3) ? 2 : 1;
      for (int unsigned n = 0; n < num_nodes; n++) begin
        if (gen_hotspot == int'(n) || node_dead[n] || node_removed[n]) continue;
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
      if (node_dead[node]) return;

      if (inject_id[slot] < 0) begin
        if (source_queue[slot].size() == 0 || node_removed[node]) return;
        if (ordered_fence(node, source_queue[slot][0])) return;
        inject_id[slot] = source_queue[slot].pop_front();
        inject_index[slot] = 0;
        packets[inject_id[slot]].state = PacketInjecting;
      end
      if (!inject_offered[slot] && inject_hold[slot]) return;
      if (!inject_offered[slot] && inject_gap_pct != 0 && $urandom_range(99) < inject_gap_pct)
        return;

      id = inject_id[slot];
      if (int'(slot) == pause_slot && inject_index[slot] == pause_index && cycle < pause_until) return;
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

    // Ordering across an epoch change: once the router has raised
    // epoch_change_o, an ordered head waits until every earlier ordered
    // packet of its flow is acknowledged (delivered, or lost and reported).
    function bit ordered_fence(int unsigned node, int unsigned id);
      int unsigned flow;
      if (!packets[id].ordered) return 0;
      flow = flow_of(id);
      if (fence_open[flow] == fence_count[node] && !epoch_change_now[node]) return 0;
      while (flow_unacked[flow].size() != 0 && acknowledged(flow_unacked[flow][0]))
        void'(flow_unacked[flow].pop_front());
      foreach (flow_unacked[flow][i])
        if (!acknowledged(flow_unacked[flow][i])) return 1;
      if (!epoch_change_now[node]) fence_open[flow] = fence_count[node];
      return 0;
    endfunction

    function bit acknowledged(int unsigned id);
      if (packets[id].state == PacketDelivered || packets[id].state == PacketPoisoned) return 1;
      if (packets[id].state == PacketLost) return 1;
      if (packets[id].excluded || (packets[id].affected && packets[id].reported)) return 1;
      return cycle - packets[id].injected > ack_timeout;
    endfunction

    function void head_taken(int unsigned id);
      int unsigned src;
      src = packets[id].src;
      packets[id].fences = fence_count[src];
      if (packets[id].ordered) begin
        packets[id].seq = flow_next_inject[flow_of(id)]++;
        flow_unacked[flow_of(id)].push_back(id);
      end
      packets[id].state = PacketInNetwork;
      packets[id].injected = cycle;
      packets[id].at_node = src;
      packets[id].arrive = PortLocal;
      packets[id].arrive_vc = 1'b0;
      packets[id].epoch = newest_epoch;
      packets[id].reached = cycle;
      packets[id].rerouted = 0;
      packets[id].route = mesh.route_at(coords[src], PortLocal, 1'b0, 1'b1, coords[packets[id].dst],
                                        2'd0, NetInc, packets[id].ordered, 1'b0);
      packets[id].prev_channel = -1;
      packets[id].head_seen = cycle;
      in_network++;
      inflight[id] = cycle;
      if (fault_mode) begin
        packets[id].route = epoch_map[newest_epoch].route_at(coords[src], PortLocal, 1'b0, 1'b1,
                                                             coords[packets[id].dst], 2'd0, NetInc,
                                                             packets[id].ordered, 1'b0);
        if (node_dead[packets[id].dst] || node_removed[packets[id].dst]) exclude(id);
        return;
      end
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
      `SR_CHECK(epoch_known[header.epoch],
                       $sformatf("%s packet %0d: header epoch %0d was never started", where_code(node, code), id,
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

      // The route used here is the one the head carried or, after a re-route
      // at this router, the route under one of the live epochs
      route = packets[id].route;
      next = node_index(mesh.neighbor(coords[node], port));
      arrive = reverse_port(port);
      if (!hop_matches(id, route, port, flit, header, next, arrive, expected)) begin
        sr_route_t fresh;
        sr_route_t ignored;
        bit found;
        found = 0;
        if (fault_mode)
          for (int e = 0; e < 64 && !found; e++) begin
            if (!epoch_live(sr_epoch_t'(e % 16))) continue;
            for (int k = label_sets[e % 16].size() - 1; k >= 0 && !found; k--) begin
              fresh = reroute(sr_epoch_t'(e % 16), k, e / 16, id, node);
              if (hop_matches(id, fresh, port, flit, header, next, arrive, ignored)) begin
                if (!epoch_advertised(sr_epoch_t'(e % 16))) active_reroutes++;
                found = 1;
                route = fresh;
                reroutes_seen++;
                packets[id].rerouted = 1;
              end
            end
          end
        if (fault_mode)
          for (int e = 0; e < 16 && !found; e++) begin
            int unsigned ports[$];
            if (!epoch_live(sr_epoch_t'(e))) continue;
            down_ports(sr_epoch_t'(e), node, ports);
            for (int k = label_sets[e].size() - 1; k >= 0 && !found; k--)
              for (int unsigned subset = 1; subset + 1 < (1 << ports.size()) && !found; subset++) begin
                fresh = reroute_from(sr_epoch_t'(e), partly_masked(sr_epoch_t'(e), k, ports, subset), id, node);
                if (hop_matches(id, fresh, port, flit, header, next, arrive, ignored)) begin
                  if (!epoch_advertised(sr_epoch_t'(e))) active_reroutes++;
                  found = 1;
                  route = fresh;
                  reroutes_seen++;
                  packets[id].rerouted = 1;
                end
              end
          end
        `SR_CHECK(found,
                  $sformatf("[next_route] %s packet %0d to %s: carried route %s, link VC %0d, epoch %0d, next route at %s seen %s, expected %s under the newest of %0d label sets",
                            where_port(node, port), id, node_str(packets[id].dst), route_str(packets[id].route),
                            flit.vc, header.epoch, node_str(next), route_str(header.route), route_str(expected),
                            label_sets[header.epoch].size()));
      end else begin
        sr_tb_log::checks++;
      end

      // Outside idle a candidate whose next-hop route is a failure is taken
      // only by a head re-routed here. A re-route that gives the carried route
      // back cannot be seen, and re-routes happen only in draining or idle, so
      // a router that was calm at some time since the head came counts too.
      if (header.route.sink) begin
        bit allowed;
        allowed = packets[id].rerouted || calm_now[node] ||
                  calm_until[node] >= packets[id].reached;
        `SR_CHECK(allowed,
                  $sformatf("%s packet %0d to %s: carried route %s, forwarded outside idle and draining with the failure route %s for %s",
                            where_port(node, port), id, node_str(packets[id].dst), route_str(route),
                            route_str(header.route), node_str(next)));
        failures_forwarded++;
        $display("router %s: packet %0d forwarded with a failure route for %s, cycle %0d",
                 node_str(node), id, node_str(next), cycle);
      end
      if (far_face_turn(id, node, port, route)) begin
        far_face_turns++;
        $display("router %s: packet %0d turns back on port %0d at the far face, cycle %0d", node_str(node), id,
                 port, cycle);
      end
      if (prefer_check && !route.equal)
        `SR_CHECK(route.cand_port[0] == port,
                         $sformatf("%s packet %0d: idle mesh, expected preferred port %0d",
                                   where_port(node, port), id, route.cand_port[0]));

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
      packets[id].arrive_vc = flit.vc[0];
      packets[id].route = header.route;
      packets[id].epoch = header.epoch;
      packets[id].reached = cycle;
      packets[id].rerouted = 0;
      packets[id].hops++;
      packets[id].head_seen = -1;
    endfunction

    // Deroute of the last plane's inc network back along the arrival hop at
    // the far face, in the row two below the top
    function bit far_face_turn(int unsigned id, int unsigned node, sr_port_t port, sr_route_t route);
      int unsigned last;
      int unsigned ld;
      int unsigned hd;
      last = ref_last_plane(num_dims);
      ld = ref_ld(num_dims, last);
      hd = ref_hd(num_dims, last);
      return route.plane == last && route.net == NetInc && port == sr_port_t'(2 + 2 * ld) &&
             port == packets[id].arrive && coords[node][ld] == extent[ld] &&
             int'(coords[node][hd]) + 2 == int'(extent[hd]);
    endfunction

    // Port among the candidates, link VC from the tables and the rewritten
    // route equal to the model's under one label set of the header's epoch
    function bit hop_matches(int unsigned id, sr_route_t route, sr_port_t port, sr_flit_t flit,
                             sr_header_t header, int unsigned next, sr_port_t arrive,
                             output sr_route_t expected);
      bit vc;
      expected = '0;
      if (!((route.cand_valid[0] && route.cand_port[0] == port) ||
            (route.cand_valid[1] && route.cand_port[1] == port)))
        return 0;
      vc = ref_vc(num_dims, route.plane, route.net, port);
      if (flit.vc != {packets[id].msg_class, vc}) return 0;
      if (!epoch_known[header.epoch]) return 0;
      expected = epoch_map[header.epoch].route_at(coords[next], arrive, vc, 1'b0,
                                                  coords[packets[id].dst], route.plane, route.net,
                                                  packets[id].ordered, route.suspect);
      if (header.route == expected || !fault_mode) return header.route == expected;
      for (int k = label_sets[header.epoch].size() - 1; k >= 0; k--)
        if (set_matches(id, route, header, next, arrive, vc, k)) begin
          if (k + 1 < label_sets[header.epoch].size()) earlier_set_hops++;
          return 1;
        end
      return 0;
    endfunction

    function bit set_matches(int unsigned id, sr_route_t route, sr_header_t header, int unsigned next,
                             sr_port_t arrive, bit vc, int k);
      sr_ref_mesh labeled;
      labeled = label_sets[header.epoch][k];
      if (header.route == ref_route(num_dims, coords[next], extent, arrive, 1'b0, coords[packets[id].dst],
                                    route.plane, route.net, packets[id].ordered, route.suspect,
                                    labeled.usable(coords[next], face_of(labeled)), labeled.alive(coords[next]),
                                    int'(vc)))
        return 1;

      // The next router clears the bits of its own dead links at once, but the
      // dead-end term follows the far router's word, which reaches it later and
      // not at all in an epoch that far router no longer advertises. Its word
      // can therefore carry either mask without the other.
      for (int unsigned variant = 1; variant < 4; variant++) begin
        sr_ref_mesh direct;
        sr_ref_mesh face;
        direct = variant[0] ? masked(header.epoch, k) : labeled;
        face = variant[1] ? masked(header.epoch, k) : face_of(labeled);
        if (header.route == ref_route(num_dims, coords[next], extent, arrive, 1'b0, coords[packets[id].dst],
                                      route.plane, route.net, packets[id].ordered, route.suspect,
                                      direct.usable(coords[next], face), direct.alive(coords[next]),
                                      int'(vc)))
          return 1;
      end

      // Links of the next router that fell one after another can leave a
      // kept word with only some of them cleared
      begin
        int unsigned ports[$];
        down_ports(header.epoch, next, ports);
        for (int unsigned subset = 1; subset + 1 < (1 << ports.size()); subset++) begin
          sr_ref_mesh direct;
          direct = partly_masked(header.epoch, k, ports, subset);
          for (int unsigned variant = 0; variant < 3; variant++) begin
            sr_ref_mesh face;
            face = (variant == 0) ? face_of(labeled) : (variant == 1) ? masked(header.epoch, k) : direct;
            if (header.route == ref_route(num_dims, coords[next], extent, arrive, 1'b0, coords[packets[id].dst],
                                          route.plane, route.net, packets[id].ordered, route.suspect,
                                          direct.usable(coords[next], face), direct.alive(coords[next]),
                                          int'(vc)))
              return 1;
          end
        end
      end

      // A router that leaves a flagged neighbor out of its rounds counts it
      // alive until its last word advertises removal, unsafe while the port
      // has no lookahead word (Joining parts), so a removed neighbor that had
      // not advertised the epoch when the head reached this router can still
      // be alive in the word it was routed with. Unsafe and faulty clear the
      // same usable bits.
      begin
        logic [MaxNetPorts-1:0] alive;
        alive = labeled.alive(coords[next]);
        for (int q = 1; q <= int'(num_net_ports); q++) begin
          int unsigned far_id;
          if (!mesh.exists(coords[next], sr_port_t'(q)) || fault_map.link_down(coords[next], sr_port_t'(q))) continue;
          far_id = node_index(mesh.neighbor(coords[next], sr_port_t'(q)));
          if (node_removed[far_id] && !advertised_before(far_id, header.epoch, packets[id].reached)) alive[q-1] = 1'b1;
        end
        if (alive != labeled.alive(coords[next]) &&
            header.route == ref_route(num_dims, coords[next], extent, arrive, 1'b0, coords[packets[id].dst],
                                      route.plane, route.net, packets[id].ordered, route.suspect,
                                      labeled.usable(coords[next], face_of(labeled)), alive,
                                      int'(vc)))
          return 1;
      end
      return 0;
    endfunction

    // The router's words showed the epoch before the given cycle
    function bit advertised_before(int unsigned node, sr_epoch_t epoch, longint limit);
      foreach (run_epoch[node][r])
        if (run_epoch[node][r] == epoch && run_first[node][r] < limit) return 1;
      return 0;
    endfunction

    // Link ends of one router that went down since the epoch started
    function void down_ports(sr_epoch_t epoch, int unsigned node, output int unsigned ports[$]);
      ports.delete();
      foreach (down_after[epoch][i])
        if (down_after[epoch][i] / MaxNetPorts == node && !(down_after[epoch][i] inside {ports}))
          ports.push_back(down_after[epoch][i]);
    endfunction

    // A label set of an epoch with the chosen ones of those link ends cleared
    function sr_ref_mesh partly_masked(sr_epoch_t epoch, int k, int unsigned ports[$], int unsigned subset);
      sr_ref_mesh map;
      map = copy_map(label_sets[epoch][k]);
      foreach (ports[i]) if (subset[i]) map.link_is_down[ports[i]] = 1;
      return map;
    endfunction

    // A label set of an epoch with every link that went down since the epoch
    // started cleared from the masks. Routers clear them from the cycle a link
    // is seen down, and a word kept from then keeps them clear after the link
    // is back.
    function sr_ref_mesh masked(sr_epoch_t epoch, int k);
      sr_ref_mesh map;
      if (masked_sets[epoch][k] != null) return masked_sets[epoch][k];
      map = copy_map(label_sets[epoch][k]);
      foreach (down_after[epoch][i]) map.link_is_down[down_after[epoch][i]] = 1;
      masked_sets[epoch][k] = map;
      return map;
    endfunction

    function void forget_masked(sr_epoch_t epoch);
      foreach (masked_sets[epoch][k]) masked_sets[epoch][k] = null;
    endfunction

    // One label set for the epoch, as at its start
    function void set_only_map(sr_epoch_t epoch, sr_ref_mesh map);
      epoch_map[epoch] = map;
      label_sets[epoch].delete();
      masked_sets[epoch].delete();
      label_sets[epoch].push_back(map);
      masked_sets[epoch].push_back(null);
    endfunction

    // A re-route keeps the arrival port and VC, plane, network and suspect
    // flag the head carries, and is fresh only at the local input. Suspect is
    // cleared when the head's epoch is older than the one it is re-routed
    // under. Bit 0 of the mask variant takes the router's own word with the
    // bits of links that went down since the epoch started cleared, bit 1 with
    // their dead-end term.
    function sr_route_t reroute(sr_epoch_t epoch, int k, int unsigned variant, int unsigned id, int unsigned node);
      sr_route_t carried;
      sr_ref_mesh direct;
      sr_ref_mesh face;
      bit suspect;
      carried = packets[id].route;
      suspect = carried.suspect && !epoch_newer(epoch, packets[id].epoch);
      direct = variant[0] ? masked(epoch, k) : label_sets[epoch][k];
      face = variant[1] ? masked(epoch, k) : face_of(label_sets[epoch][k]);
      return ref_route(num_dims, coords[node], extent, packets[id].arrive, packets[id].arrive == PortLocal,
                       coords[packets[id].dst], carried.plane, carried.net, packets[id].ordered,
                       suspect, direct.usable(coords[node], face), direct.alive(coords[node]),
                       int'(packets[id].arrive_vc));
    endfunction

    // A re-route from the router's own word with some of its links cleared
    function sr_route_t reroute_from(sr_epoch_t epoch, sr_ref_mesh own, int unsigned id, int unsigned node);
      sr_route_t carried;
      carried = packets[id].route;
      return ref_route(num_dims, coords[node], extent, packets[id].arrive, packets[id].arrive == PortLocal,
                       coords[packets[id].dst], carried.plane, carried.net, packets[id].ordered,
                       carried.suspect && !epoch_newer(epoch, packets[id].epoch), own.usable(coords[node], own),
                       own.alive(coords[node]), int'(packets[id].arrive_vc));
    endfunction

    // Epochs whose routes can still be in the mesh. A router outside idle
    // advertises its target but routes and re-routes with its active epoch
    // while labeling, which is the epoch of its last idle word or one of
    // those it advertised since.
    function bit epoch_live(sr_epoch_t epoch);
      if (epoch_advertised(epoch)) return 1;
      if (!epoch_known[epoch]) return 0;
      for (int unsigned n = 0; n < num_nodes; n++)
        foreach (run_epoch[n][r])
          if (run_epoch[n][r] == epoch && run_last[n][r] >= idle_seen[n]) return 1;
      return 0;
    endfunction

    // A recent instance, or the epoch of some router's last word
    function bit epoch_advertised(sr_epoch_t epoch);
      if (instance_recent(epoch)) return 1;
      if (!epoch_known[epoch]) return 0;
      for (int unsigned n = 0; n < num_nodes; n++)
        if (run_epoch[n].size() != 0 && run_epoch[n][$] == epoch) return 1;
      return 0;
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

    // Without faults every ordered packet of a flow arrives in turn. A packet
    // that was lost may leave a gap, and one that was in flight when the
    // source's epoch-change indication rose may be overtaken by a later one.
    // The destination NI restores that order from the number it carries.
    function void ordered_arrival(int unsigned id, int unsigned node, int unsigned msg_class);
      int unsigned flow;
      flow = flow_of(id);
      if (!fault_mode) begin
        `SR_CHECK(packets[id].seq == flow_next_eject[flow],
                  $sformatf("%s: ordered packet %0d from %s is number %0d of its flow, expected %0d",
                            where_eject(node, msg_class), id, node_str(packets[id].src), packets[id].seq,
                            flow_next_eject[flow]));
        flow_next_eject[flow]++;
        return;
      end
      if (flow_last_eject.exists(flow) && int'(packets[id].seq) < flow_last_eject[flow]) begin
        int last;
        last = flow_last_eject[flow];
        `SR_CHECK(packets[id].fences < fence_count[packets[id].src] && overtaker_fenced(flow, last, id),
                  $sformatf("%s: ordered packet %0d from %s is number %0d of its flow, after number %0d, and was not in flight at an epoch change",
                            where_eject(node, msg_class), id, node_str(packets[id].src), packets[id].seq, last));
        ordered_restored++;
        return;
      end
      flow_last_eject[flow] = packets[id].seq;
      sr_tb_log::checks++;
    endfunction

    // The overtaking packet was injected after an epoch-change rise that
    // the overtaken one was already in flight for
    function bit overtaker_fenced(int unsigned flow, int last_seq, int unsigned late);
      for (int unsigned i = 0; i < num_packets; i++)
        if (packets[i].ordered && flow_of(i) == flow && int'(packets[i].seq) == last_seq)
          return packets[i].fences > packets[late].fences;
      return 0;
    endfunction

    // A poisoned tail closes the open packet of its class
    function void poisoned_tail(int unsigned node, int unsigned msg_class, sr_local_flit_t flit);
      int unsigned slot;
      int          id;
      slot = node * 2 + msg_class;
      id = eject_id[slot];
      `SR_CHECK(id >= 0 && flit.tail && flit.data == '0,
                $sformatf("%s: poisoned flit (tail %0d, data zero %0d) with open packet %0d",
                          where_eject(node, msg_class), flit.tail, flit.data == '0, id));
      account(packets[id].affected,
              $sformatf("cycle %0d %s: packet %0d from %s arrived poisoned after %0d of %0d flits but never occupied a failed link",
                        cycle, where_eject(node, msg_class), id, node_str(packets[id].src), eject_index[slot] + 1,
                        packets[id].flits));
      $display("packet %0d from %s to %s arrived poisoned after %0d of %0d flits, cycle %0d", id,
               node_str(packets[id].src), node_str(node), eject_index[slot] + 1, packets[id].flits, cycle);
      packets[id].state = PacketPoisoned;
      packets[id].delivered = cycle;
      eject_id[slot] = -1;
      retire(id);
    endfunction

    function void retire(int unsigned id);
      outstanding--;
      in_network--;
      inflight.delete(id);
      if (packets[id].waived) waived_count--;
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
        if (packets[id].ordered) ordered_arrival(id, node, msg_class);
        eject_id[slot] = id;
        eject_index[slot] = 0;
      end else if (flit.poison) begin
        poisoned_tail(node, msg_class, flit);
        return;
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
        retire(id);
        delivered_packets++;
        latency = cycle - packets[id].injected;
        latency_sum += latency;
        if (latency > latency_max) latency_max = latency;
      end
    endfunction

    // EPOCHS AND FAULT MAP

    function sr_ref_mesh snapshot();
      sr_ref_mesh copy;
      copy = new(num_dims, extent);
      foreach (fault_map.faulty[i]) copy.faulty[i] = fault_map.faulty[i];
      foreach (fault_map.link_is_down[i]) copy.link_is_down[i] = fault_map.link_is_down[i];
      copy.compute_labels();
      return copy;
    endfunction

    function sr_ref_mesh copy_map(sr_ref_mesh source);
      sr_ref_mesh copy;
      sr_tb_flag_mesh flagged;
      if ($cast(flagged, source)) begin
        sr_tb_flag_mesh flagged_copy;
        flagged_copy = new(num_dims, extent);
        foreach (flagged.left_out[i]) flagged_copy.left_out[i] = flagged.left_out[i];
        foreach (flagged.counted_none[i]) flagged_copy.counted_none[i] = flagged.counted_none[i];
        foreach (flagged.counted[i]) flagged_copy.counted[i] = flagged.counted[i];
        foreach (flagged.counted_hd[i]) flagged_copy.counted_hd[i] = flagged.counted_hd[i];
        flagged_copy.face = flagged.face;
        copy = flagged_copy;
      end else begin
        copy = new(num_dims, extent);
      end
      foreach (source.faulty[i]) copy.faulty[i] = source.faulty[i];
      foreach (source.labels[i]) copy.labels[i] = source.labels[i];
      foreach (source.link_is_down[i]) copy.link_is_down[i] = source.link_is_down[i];
      return copy;
    endfunction

    // Every word names the epoch its router labels or runs, which is target.
    // A router that changes to an epoch with no recent instance starts a new
    // one, whose fault map is that of the newest instance. Its own fault
    // changes reach it once their trigger routers are seen to start it.
    function void sideband_seen(int unsigned node, sr_sb_word_t word);
      sr_epoch_t epoch;
      epoch = word.epoch;
      advertised[node] = epoch;
      if (word.settled != 0) idle_seen[node] = cycle;
      last_word[node] = word;
      word_valid[node] = 1;
      if (int'(word.stability) >= int'(mesh.diameter)) begin
        calm_now[node] = 1;
      end else if (calm_now[node]) begin
        calm_now[node] = 0;
        calm_until[node] = cycle;
      end

      if (run_epoch[node].size() != 0 && run_epoch[node][$] == epoch) begin
        run_last[node][$] = cycle;
        return;
      end
      if (epoch_order_check && run_epoch[node].size() != 0)
        `SR_CHECK(epoch_newer(epoch, run_epoch[node][$]),
                  $sformatf("router %s: word of epoch %0d after words of epoch %0d", node_str(node), epoch,
                            run_epoch[node][$]));
      run_epoch[node].push_back(epoch);
      run_first[node].push_back(cycle);
      run_last[node].push_back(cycle);
      if (run_epoch[node].size() > 16) begin
        void'(run_epoch[node].pop_front());
        void'(run_first[node].pop_front());
        void'(run_last[node].pop_front());
      end
      if (!instance_recent(epoch)) start_instance(epoch, node);
    endfunction

    function bit instance_recent(sr_epoch_t epoch);
      return epoch_known[epoch] && epoch_generation[epoch] + 4 > generation;
    endfunction

    function int newest_instance();
      int latest;
      latest = -1;
      for (int e = 0; e < 16; e++)
        if (epoch_known[e] && (latest < 0 || epoch_generation[e] > epoch_generation[latest])) latest = e;
      return latest;
    endfunction

    function void start_instance(sr_epoch_t epoch, int unsigned node);
      int latest;
      latest = newest_instance();
      if (latest < 0 || epoch_beats(epoch, newest_epoch)) newest_epoch = epoch;
      generation++;
      epoch_generation[epoch] = generation;
      epoch_known[epoch] = 1;
      set_only_map(epoch, (latest >= 0) ? copy_map(epoch_map[latest]) : snapshot());
      down_after[epoch].delete();
      epoch_start_cycle[epoch] = cycle;
      epoch_starter[epoch] = node;
      $display("epoch %0d started at router %s, cycle %0d", epoch, node_str(node), cycle);
    endfunction

    // Words of a router since its last reset, kept as runs of one epoch
    function void word_reset(int unsigned node);
      idle_seen[node] = -1;
      word_valid[node] = 0;
      run_epoch[node].delete();
      run_first[node].delete();
      run_last[node].delete();
    endfunction

    // First epoch other than the one before cycle from in the words of a
    // router from that cycle on. A trigger held while target is seven ahead
    // starts nothing, so a word of the old epoch TriggerWordGap cycles after
    // from, or words of it alone for long enough, show the trigger held, and
    // the old epoch is returned with held set. Only a change that reaches
    // the labels of target is taken as held.
    function bit first_word_since(int unsigned node, longint from, bit reaches_target, output sr_epoch_t epoch,
                                  output bit held);
      bit        known;
      bit        later;
      sr_epoch_t previous;
      longint    previous_last;
      epoch = '0;
      held = 0;
      known = 0;
      later = 0;
      previous = '0;
      previous_last = -1;
      for (int r = 0; r < run_epoch[node].size(); r++)
        if (run_first[node][r] < from) begin
          known = 1;
          previous = run_epoch[node][r];
          previous_last = run_last[node][r];
        end
      if (reaches_target && known && previous_last >= from + TriggerWordGap) begin
        epoch = previous;
        held = 1;
        return 1;
      end
      for (int r = 0; r < run_epoch[node].size(); r++)
        if (run_last[node][r] >= from) begin
          later = 1;
          if (!known || run_epoch[node][r] != previous) begin
            epoch = run_epoch[node][r];
            return 1;
          end
        end
      if (!reaches_target) return 0;
      if (later && cycle - from > HeldTriggerWait) begin
        epoch = previous;
        held = 1;
        return 1;
      end
      return 0;
    endfunction

    // A router starts the epoch for a trigger a cycle or two after its pin
    // and sends no word in that cycle or the two after. A router without an
    // epoch has no trigger.
    function void arm_end(int unsigned index, int unsigned k, longint from);
      if (run_epoch[changes[index].end_node[k]].size() == 0) begin
        changes[index].end_state[k] = EndDone;
        return;
      end
      changes[index].end_state[k] = EndArmed;
      changes[index].end_from[k] = from;
    endfunction

    function void end_changed(int unsigned node, int unsigned port_index, bit up);
      int unsigned index;
      index = node * MaxNetPorts + port_index;
      end_up[index] = up;
      end_cycle[index] = cycle;
      if (!up) begin
        look_forget(index);
        look_forget(far_end(node, port_index) * MaxNetPorts + (port_index ^ 1));
      end
      foreach (changes[i])
        if (changes[i].is_link && changes[i].value == !up)
          for (int k = 0; k < int'(changes[i].num_ends); k++)
            if (changes[i].end_index[k] == index && changes[i].end_state[k] == EndWaiting)
              arm_end(i, k, cycle + 2);
    endfunction

    // A left-out router keeps its counted labels and its removal flag
    function sr_ref_mesh changed_map(sr_tb_change change, sr_ref_mesh source);
      sr_ref_mesh     map;
      sr_tb_flag_mesh flagged;
      map = copy_map(source);
      if (change.is_link) map.set_link_down(coords[change.node], sr_port_t'(change.port_index + 1), change.value);
      else if (!left_out_of(map, change.node)) map.set_node_faulty(coords[change.node], change.value);
      if ($cast(flagged, map)) flagged.fill_counted();
      else map.compute_labels();
      return map;
    endfunction

    function bit same_faults(sr_ref_mesh a, sr_ref_mesh b);
      foreach (a.faulty[i]) if (a.faulty[i] != b.faulty[i]) return 0;
      foreach (a.link_is_down[i]) if (a.link_is_down[i] != b.link_is_down[i]) return 0;
      for (int unsigned n = 0; n < num_nodes; n++) if (left_out_of(a, n) != left_out_of(b, n)) return 0;
      return same_counted(a, b);
    endfunction

    // Left-out routers counted with the same labels and hd bits
    function bit same_counted(sr_ref_mesh a, sr_ref_mesh b);
      sr_tb_flag_mesh flagged_a;
      sr_tb_flag_mesh flagged_b;
      if (!$cast(flagged_a, a) || !$cast(flagged_b, b)) return 1;
      for (int unsigned n = 0; n < num_nodes; n++) begin
        if (!flagged_a.left_out[n]) continue;
        if (flagged_a.counted_none[n] != flagged_b.counted_none[n]) return 0;
        if (flagged_a.counted_none[n]) continue;
        if (flagged_a.counted_hd[n] != flagged_b.counted_hd[n]) return 0;
        for (int unsigned s = 0; s < ref_num_subnets(num_dims); s++)
          if (flagged_a.counted[n * MaxSubnets + s] != flagged_b.counted[n * MaxSubnets + s]) return 0;
      end
      return 1;
    endfunction

    function bit left_out_of(sr_ref_mesh map, int unsigned node);
      sr_tb_flag_mesh flagged;
      if (!$cast(flagged, map)) return 0;
      return flagged.left_out[node];
    endfunction

    // The newest set goes last, and an older set with the same faults goes.
    // A set with routers left out as flagged never becomes the epoch's map,
    // which later instances copy.
    function void push_label_set(sr_epoch_t epoch, sr_ref_mesh map);
      sr_tb_flag_mesh flagged;
      for (int k = label_sets[epoch].size() - 1; k >= 0; k--)
        if (same_faults(label_sets[epoch][k], map)) begin
          label_sets[epoch].delete(k);
          masked_sets[epoch].delete(k);
        end
      label_sets[epoch].push_back(map);
      masked_sets[epoch].push_back(null);
      if (!$cast(flagged, map)) epoch_map[epoch] = map;
    endfunction

    // Every router of the epoch sees the change
    function void apply_change(sr_tb_change change, sr_epoch_t epoch);
      sr_ref_mesh sets[$];
      sets = label_sets[epoch];
      label_sets[epoch].delete();
      masked_sets[epoch].delete();
      foreach (sets[k]) if (sets[k] != epoch_map[epoch]) push_label_set(epoch, changed_map(change, sets[k]));
      push_label_set(epoch, changed_map(change, epoch_map[epoch]));
    endfunction

    // Some routers of the epoch see the change on top of its newest set
    function void add_label_set(sr_tb_change change, sr_epoch_t epoch);
      push_label_set(epoch, changed_map(change, epoch_map[epoch]));
    endfunction

    // The change belongs to the epoch its trigger router started and to every
    // later instance. Of two ends, the older of their epochs counts.
    function void claim(int unsigned index, sr_epoch_t epoch);
      int unsigned from_generation;
      from_generation = epoch_generation[epoch];
      for (int e = 0; e < 16; e++)
        if (epoch_known[e] && epoch_generation[e] >= from_generation &&
            epoch_generation[e] < changes[index].lowest)
          apply_change(changes[index], sr_epoch_t'(e));
      if (from_generation < changes[index].lowest) changes[index].lowest = from_generation;
      if (!changes[index].claimed)
        $display("fault change at cycle %0d belongs to epoch %0d", changes[index].created, epoch);
      changes[index].claimed = 1;
    endfunction

    // A held trigger's change reaches the labels of every epoch its router
    // labels from then on, while other routers can have labeled the same
    // number without it, so it adds a set to each. An epoch the router
    // started itself in this cycle takes the change as a trigger's own.
    function void carry_held(int unsigned index, int unsigned k, sr_epoch_t epoch);
      if (!epoch_known[epoch] || epoch_generation[epoch] >= changes[index].lowest) return;
      if (epoch_start_cycle[epoch] == cycle && epoch_starter[epoch] == changes[index].end_node[k]) begin
        claim(index, epoch);
        return;
      end
      add_label_set(changes[index], epoch);
      changes[index].claimed = 1;
      $display("fault change at cycle %0d held at router %s, a label set more for epoch %0d (%0d sets)",
               changes[index].created, node_str(changes[index].end_node[k]), epoch, label_sets[epoch].size());
    endfunction

    // LOOKAHEAD WORDS OF FLAGGED ROUTERS

    // A word a router sends on a live link, as the link partner takes it
    function void port_word(int unsigned node, int unsigned port_index, sr_sb_word_t word);
      int unsigned index;
      int unsigned far;
      bit          taken;
      index = node * MaxNetPorts + port_index;
      far = far_end(node, port_index);

      // A word one round short is the lookahead word of a receiver that drains its epoch
      taken = int'(word.stability) >= int'(mesh.diameter);
      if (!taken && int'(word.stability) + 1 == int'(mesh.diameter) && word_valid[far] &&
          last_word[far].epoch == word.epoch && int'(last_word[far].stability) >= int'(mesh.diameter) &&
          last_word[far].settled == 0)
        taken = 1;
      if (!taken) return;

      if (!look_valid[index]) begin
        look_first[index] = cycle;
        look_cycle[index] = cycle;
        look_prev_valid[index] = 0;
      end else if (view_of(look_word[index]) != view_of(word)) begin
        look_prev[index] = look_word[index];
        look_prev_valid[index] = 1;
        look_cycle[index] = cycle;
      end
      look_word[index] = word;
      look_valid[index] = 1;
    endfunction

    function void look_forget(int unsigned index);
      look_valid[index] = 0;
      look_prev_valid[index] = 0;
    endfunction

    // The fields of a word that a flagged router is counted with
    function sr_sb_word_t view_of(sr_sb_word_t word);
      sr_sb_word_t view;
      int unsigned last;
      last = ref_last_plane(num_dims);
      view = '0;
      view.label = word.label;
      view.usable[2*last][2] = word.usable[2*last][2];
      view.usable[2*last+1][3] = word.usable[2*last+1][3];
      return view;
    endfunction

    // Every way the receiver on this link can count the sender now. Near a
    // change of the word, or of its absence, the receiver can still count
    // it the way before.
    function void look_views(int unsigned index, ref sr_tb_view_t views[$]);
      sr_tb_view_t view;
      if (!look_valid[index] || cycle - look_first[index] < LookaheadLag) begin
        view = '0;
        view.none = 1;
        add_view(views, view);
      end
      if (look_valid[index]) begin
        view = '0;
        view.word = view_of(look_word[index]);
        add_view(views, view);
        if (look_prev_valid[index] && cycle - look_cycle[index] < LookaheadLag) begin
          view.word = view_of(look_prev[index]);
          add_view(views, view);
        end
      end
    endfunction

    function void add_view(ref sr_tb_view_t views[$], input sr_tb_view_t view);
      foreach (views[i]) if (views[i] == view) return;
      views.push_back(view);
    endfunction

    // A label set of the epoch already counts the left-out routers this way
    function bit flag_set_known(int e, int unsigned nodes[$], sr_tb_view_t chosen[$]);
      foreach (label_sets[e][k]) begin
        sr_tb_flag_mesh flagged;
        bit             same;
        if (!$cast(flagged, label_sets[e][k])) continue;
        same = 1;
        foreach (epoch_map[e].link_is_down[i])
          if (flagged.link_is_down[i] != epoch_map[e].link_is_down[i]) same = 0;
        for (int unsigned n = 0; n < num_nodes && same; n++)
          if (flagged.left_out[n] != (n inside {nodes})) same = 0;
          else if (!flagged.left_out[n] && flagged.faulty[n] != epoch_map[e].faulty[n]) same = 0;
        foreach (nodes[i]) begin
          int unsigned n;
          n = nodes[i];
          if (!same) break;
          if (flagged.faulty[n] != last_word[n].removal || flagged.counted_none[n] != chosen[i].none) same = 0;
          else if (!chosen[i].none && !same_view(flagged, n, chosen[i].word)) same = 0;
        end
        if (same) return 1;
      end
      return 0;
    endfunction

    function bit same_view(sr_tb_flag_mesh flagged, int unsigned n, sr_sb_word_t word);
      int unsigned last;
      last = ref_last_plane(num_dims);
      if (flagged.counted_hd[n] != {word.usable[2*last+1][3], word.usable[2*last][2]}) return 0;
      for (int unsigned s = 0; s < ref_num_subnets(num_dims); s++)
        if (flagged.counted[n * MaxSubnets + s] != sr_label_e'(word.label[s])) return 0;
      return 1;
    endfunction

    // A router whose word has behind set is left out as flagged by every
    // neighbor outside idle whose target beats the flagged word's epoch. Each
    // way those neighbors can count the routers left out at once gives their
    // epoch a label set, in which a left-out router is faulty only when its
    // last word advertises removal.
    function void flag_step();
      bit          left_out[16][MaxNodes];
      bit          any[16];
      sr_tb_view_t views[int][$];               // epoch * MaxNodes + node
      foreach (left_out[e, n]) left_out[e][n] = 0;
      foreach (any[e]) any[e] = 0;
      for (int unsigned n = 0; n < num_nodes; n++) begin
        if (!word_valid[n] || !last_word[n].behind) continue;
        for (int q = 1; q <= int'(num_net_ports); q++) begin
          int unsigned far;
          sr_epoch_t   epoch;
          sr_tb_view_t found[$];
          if (!mesh.exists(coords[n], sr_port_t'(q)) || fault_map.link_down(coords[n], sr_port_t'(q))) continue;
          far = node_index(mesh.neighbor(coords[n], sr_port_t'(q)));
          epoch = last_word[far].epoch;
          if (!word_valid[far] || last_word[far].settled != 0 || !epoch_known[epoch] ||
              !epoch_beats(epoch, last_word[n].epoch))
            continue;
          left_out[epoch][n] = 1;
          any[epoch] = 1;
          if (views.exists(int'(epoch) * MaxNodes + n)) found = views[int'(epoch) * MaxNodes + n];
          look_views(n * MaxNetPorts + q - 1, found);
          views[int'(epoch) * MaxNodes + n] = found;
        end
      end

      for (int e = 0; e < 16; e++) begin
        int unsigned nodes[$];
        int unsigned combinations;
        if (!any[e]) continue;
        combinations = 1;
        for (int unsigned n = 0; n < num_nodes; n++)
          if (left_out[e][n]) begin
            nodes.push_back(n);
            combinations *= views[e * MaxNodes + n].size();
          end
        if (combinations > FlagSetLimit) begin
          if (flag_limit_notes++ < 10)
            $display("flagged routers of epoch %0d can be counted in %0d ways, label sets made for the first %0d, cycle %0d",
                     e, combinations, FlagSetLimit, cycle);
          combinations = FlagSetLimit;
        end
        for (int unsigned c = 0; c < combinations; c++) begin
          sr_tb_flag_mesh map;
          sr_tb_view_t    chosen[$];
          int unsigned    rest;
          rest = c;
          foreach (nodes[i]) begin
            chosen.push_back(views[e * MaxNodes + nodes[i]][rest % views[e * MaxNodes + nodes[i]].size()]);
            rest = rest / views[e * MaxNodes + nodes[i]].size();
          end
          if (flag_set_known(e, nodes, chosen)) continue;
          map = new(num_dims, extent);
          foreach (epoch_map[e].faulty[i]) map.faulty[i] = epoch_map[e].faulty[i];
          foreach (epoch_map[e].link_is_down[i]) map.link_is_down[i] = epoch_map[e].link_is_down[i];
          foreach (nodes[i]) begin
            sr_tb_view_t view;
            int unsigned n;
            int unsigned last;
            n = nodes[i];
            last = ref_last_plane(num_dims);
            view = chosen[i];
            map.left_out[n] = 1;
            map.faulty[n] = last_word[n].removal;
            map.counted_none[n] = view.none;
            for (int unsigned s = 0; s < ref_num_subnets(num_dims); s++)
              map.counted[n * MaxSubnets + s] = sr_label_e'(view.word.label[s]);
            map.counted_hd[n] = {view.word.usable[2*last+1][3], view.word.usable[2*last][2]};
          end
          map.fill_counted();
          push_label_set(sr_epoch_t'(e), map);
          flag_sets++;
          begin
            string text;
            text = "";
            foreach (nodes[i])
              text = {text, $sformatf(" %s%s", node_str(nodes[i]),
                                      chosen[i].none ? " unsafe" : $sformatf(" labels %h hd %b", chosen[i].word.label,
                                                                               map.counted_hd[nodes[i]]))};
            $display("flagged routers left out for epoch %0d, cycle %0d:%s, a label set more (%0d sets)", e, cycle, text,
                     label_sets[e].size());
          end
        end
      end
    endfunction

    // Called once per cycle
    function void resolve_step();
      flag_step();
      for (int i = 0; i < changes.size(); i++) begin
        bit open;
        open = 0;
        for (int k = 0; k < int'(changes[i].num_ends); k++) begin
          sr_epoch_t epoch;
          if (changes[i].end_state[k] == EndWaiting) begin
            if (cycle - changes[i].created > 400) changes[i].end_state[k] = EndDone;
            else open = 1;
          end else if (changes[i].end_state[k] == EndHeld) begin
            int unsigned node;
            node = changes[i].end_node[k];
            if (run_epoch[node].size() == 0 || changes[i].version != link_version[changes[i].end_index[k]] ||
                epoch_generation[run_epoch[node][$]] >= changes[i].lowest) begin
              changes[i].end_state[k] = EndDone;
            end else begin
              if (run_epoch[node][$] != changes[i].end_epoch[k]) begin
                changes[i].end_epoch[k] = run_epoch[node][$];
                carry_held(i, k, run_epoch[node][$]);
              end
              open = 1;
            end
          end else if (changes[i].end_state[k] == EndArmed) begin
            bit held;
            if (run_epoch[changes[i].end_node[k]].size() == 0) begin
              changes[i].end_state[k] = EndDone;
            end else if (first_word_since(changes[i].end_node[k], changes[i].end_from[k], changes[i].is_link, epoch,
                                          held)) begin
              if (held) begin
                changes[i].end_state[k] = EndHeld;
                changes[i].end_epoch[k] = epoch;
                carry_held(i, k, epoch);
                open = 1;
              end else begin
                changes[i].end_state[k] = EndDone;
                claim(i, epoch);
              end
            end else if (cycle - changes[i].end_from[k] > 4 * HeldTriggerWait) begin
              changes[i].end_state[k] = EndDone;
            end else begin
              open = 1;
            end
          end
        end
        if (open) continue;

        // No trigger router had an epoch, as for links that rise after a
        // reset. The routers label the epoch they join from the link state,
        // so the change goes to the newest instance.
        if (!changes[i].claimed) begin
          int latest;
          latest = newest_instance();
          if (latest >= 0) apply_change(changes[i], sr_epoch_t'(latest));
          changes_unclaimed++;
          $display("fault change at cycle %0d started no epoch at its routers, given to epoch %0d",
                   changes[i].created, latest);
        end else begin
          changes_resolved++;
        end
        changes.delete(i);
        i--;
      end
    endfunction

    function sr_tb_change new_change(bit is_link, int unsigned node, int unsigned port_index, bit value);
      sr_tb_change change;
      change = new;
      change.is_link = is_link;
      change.node = node;
      change.port_index = port_index;
      change.value = value;
      change.created = cycle;
      change.num_ends = 0;
      for (int k = 0; k < 2; k++) begin
        change.end_node[k] = 0;
        change.end_index[k] = 0;
        change.end_state[k] = EndWaiting;
        change.end_from[k] = 0;
      end
      change.lowest = 32'hffff_ffff;
      change.claimed = 0;
      changes.push_back(change);
      return change;
    endfunction

    function void set_link_fault(int unsigned node, int unsigned port_index, bit down);
      int unsigned far_node;
      int unsigned index;
      far_node = node_index(mesh.neighbor(coords[node], sr_port_t'(port_index + 1)));
      if (fault_map.link_down(coords[node], sr_port_t'(port_index + 1)) == down) return;
      fault_map.set_link_down(coords[node], sr_port_t'(port_index + 1), down);
      for (int e = 0; e < 16; e++) forget_masked(sr_epoch_t'(e));
      if (down)
        for (int e = 0; e < 16; e++) begin
          down_after[e].push_back(node * MaxNetPorts + port_index);
          down_after[e].push_back(far_node * MaxNetPorts + (port_index ^ 1));
        end

      // Both ends are triggers, each from its own link_up change
      link_version[node * MaxNetPorts + port_index]++;
      link_version[far_node * MaxNetPorts + (port_index ^ 1)]++;
      void'(new_change(1'b1, node, port_index, down));
      index = changes.size() - 1;
      changes[index].version = link_version[node * MaxNetPorts + port_index];
      changes[index].num_ends = 2;
      changes[index].end_node[0] = node;
      changes[index].end_index[0] = node * MaxNetPorts + port_index;
      changes[index].end_node[1] = far_node;
      changes[index].end_index[1] = far_node * MaxNetPorts + (port_index ^ 1);
      for (int k = 0; k < 2; k++)
        if (end_up[changes[index].end_index[k]] == !down)
          arm_end(index, k, end_cycle[changes[index].end_index[k]] + 2);
    endfunction

    // The removed router is the trigger, from the cycle its command is queued
    function void set_node_removed(int unsigned node, bit removed);
      int unsigned index;
      fault_map.set_node_faulty(coords[node], removed);
      void'(new_change(1'b0, node, 0, removed));
      index = changes.size() - 1;
      changes[index].num_ends = 1;
      changes[index].end_node[0] = node;
      arm_end(index, 0, cycle + 1);
    endfunction

    // Packets to or from a dead node are excluded from delivery
    function void node_stopped(int unsigned node);
      node_dead[node] = 1;
      for (int unsigned id = 0; id < num_packets; id++)
        if ((packets[id].src == node || packets[id].dst == node) &&
            packets[id].state != PacketDelivered && packets[id].state != PacketPoisoned)
          exclude(id);
    endfunction

    // A removed node finishes the packet it is injecting and takes no new
    // head, and packets to it are excluded
    function void node_removing(int unsigned node);
      node_removed[node] = 1;
      for (int unsigned id = 0; id < num_packets; id++)
        if (packets[id].dst == node && packets[id].state != PacketDelivered &&
            packets[id].state != PacketPoisoned)
          exclude(id);
        else if (packets[id].src == node && packets[id].state == PacketQueued)
          exclude(id);
    endfunction

    function void exclude(int unsigned id);
      packets[id].excluded = 1;
      waive(id);
    endfunction

    function void waive(int unsigned id);
      if (packets[id].waived) return;
      if (packets[id].state == PacketDelivered || packets[id].state == PacketPoisoned ||
          packets[id].state == PacketLost)
        return;
      packets[id].waived = 1;
      waived_count++;
    endfunction

    // LINK TRACKING

    function longint record_key(int unsigned id, int unsigned node, int unsigned port,
                                sr_record_kind_e kind);
      return (longint'(id) << 20) | (longint'(node) << 8) | (longint'(port) << 3) | longint'(kind);
    endfunction

    function int unsigned far_end(int unsigned node, int unsigned port_index);
      return node_index(mesh.neighbor(coords[node], sr_port_t'(port_index + 1)));
    endfunction

    // A packet that occupied a failed link, sent from node on port_index
    function void affect(int unsigned id, int unsigned direction);
      int unsigned node;
      int unsigned port;
      int unsigned far_node;
      node = direction / MaxNetPorts;
      port = direction % MaxNetPorts + 1;
      far_node = far_end(node, port - 1);
      if (!packets[id].affected)
        $display("packet %0d from %s to %s occupied the link %s port %0d when it failed", id,
                 node_str(packets[id].src), node_str(packets[id].dst), node_str(node), port);
      packets[id].affected = 1;
      waive(id);
      record_allowed[record_key(id, node, port, RecordCut)] = 1;
      record_allowed[record_key(id, node, port, RecordUnconfirmed)] = 1;
      record_allowed[record_key(id, far_node, reverse_port(sr_port_t'(port)), RecordTruncation)] = 1;
    endfunction

    function void link_sent(int unsigned node, int unsigned port_index, sr_flit_t flit);
      int unsigned direction;
      int          id;
      int unsigned v;
      direction = node * MaxNetPorts + port_index;
      v = flit.vc;
      sent_count[direction]++;
      if (!fault_mode) return;

      if (flit.head) begin
        id = flit.data[HeadPayloadLsb+:IdWidth];
        `SR_CHECK(sent_open[direction][v] < 0,
                  $sformatf("%s: head of packet %0d on VC %0d while packet %0d is open there",
                            where_port(node, sr_port_t'(port_index + 1)), id, v, sent_open[direction][v]));
        if (!flit.tail) sent_open[direction][v] = id;
        if (link_broken[direction]) affect(id, direction);
        else wire_worms[direction * NumVcs + v].push_back(id);
      end else begin
        id = sent_open[direction][v];
        `SR_CHECK(id >= 0 && (flit.poison || flit.data[IdWidth-1:0] == id),
                  $sformatf("%s: flit of packet %0d on VC %0d, open packet %0d",
                            where_port(node, sr_port_t'(port_index + 1)), flit.data[IdWidth-1:0], v, id));
        if (flit.tail) sent_open[direction][v] = -1;
        if (id >= 0 && link_broken[direction]) affect(id, direction);
      end

      if (flit.tail && id >= 0) begin
        recent_tail_id[direction].push_back(id);
        recent_tail_cycle[direction].push_back(cycle);
        while (recent_tail_cycle[direction][0] + 3 * LinkWindow < cycle) begin
          void'(recent_tail_id[direction].pop_front());
          void'(recent_tail_cycle[direction].pop_front());
        end
      end
    endfunction

    // A flit on flit_i of node, port port_index
    function void link_received(int unsigned node, int unsigned port_index, sr_flit_t flit);
      int unsigned direction;
      int unsigned key;
      int          id;
      received_count[node * MaxNetPorts + port_index]++;
      if (!fault_mode) return;
      direction = far_end(node, port_index) * MaxNetPorts + (port_index ^ 1);
      if (link_broken[direction]) return;
      key = direction * NumVcs + flit.vc;
      id = (wire_worms[key].size() != 0) ? wire_worms[key][0] : -1;
      if (flit.head)
        `SR_CHECK(id == int'(flit.data[HeadPayloadLsb+:IdWidth]),
                  $sformatf("%s: head of packet %0d on VC %0d, expected packet %0d",
                            where_input(node, sr_port_t'(port_index + 1)), flit.data[HeadPayloadLsb+:IdWidth],
                            flit.vc, id))
      else
        `SR_CHECK(id >= 0 && (flit.poison || flit.data[IdWidth-1:0] == id),
                  $sformatf("%s: flit of packet %0d on VC %0d, expected packet %0d",
                            where_input(node, sr_port_t'(port_index + 1)), flit.data[IdWidth-1:0], flit.vc, id));
      if (flit.tail && id >= 0) void'(wire_worms[key].pop_front());
    endfunction

    // Both directions of the link from node on port_index, in the cycle the
    // first end's link_up falls
    function void link_failed(int unsigned node, int unsigned port_index);
      int unsigned ends[2];
      ends[0] = node * MaxNetPorts + port_index;
      ends[1] = far_end(node, port_index) * MaxNetPorts + (port_index ^ 1);
      fault_cycle = cycle;
      foreach (ends[e]) begin
        int unsigned direction;
        int          worms[$];
        int          tails[$];
        direction = ends[e];
        for (int v = 0; v < int'(NumVcs); v++) begin
          worms = wire_worms[direction * NumVcs + v];
          foreach (worms[i]) affect(worms[i], direction);
          wire_worms[direction * NumVcs + v].delete();
          if (sent_open[direction][v] >= 0) affect(sent_open[direction][v], direction);
        end
        tails = recent_tail_id[direction];
        foreach (tails[i])
          record_allowed[record_key(tails[i], direction / MaxNetPorts, direction % MaxNetPorts + 1,
                                    RecordUnconfirmed)] = 1;
        link_broken[direction] = 1;
      end
    endfunction

    // Both ends up again, nothing sent before the drop can still arrive
    function void link_restored(int unsigned node, int unsigned port_index);
      int unsigned ends[2];
      ends[0] = node * MaxNetPorts + port_index;
      ends[1] = far_end(node, port_index) * MaxNetPorts + (port_index ^ 1);
      foreach (ends[e]) begin
        link_broken[ends[e]] = 0;
        for (int v = 0; v < int'(NumVcs); v++) begin
          sent_open[ends[e]][v] = -1;
          wire_worms[ends[e] * NumVcs + v].delete();
        end
      end
    endfunction

    // FAULT RECORDS

    function void record_seen(int unsigned node, logic [31:0] low, logic [31:0] high);
      sr_record_kind_e kind;
      sr_port_t        port;
      sr_epoch_t       epoch;
      logic [15:0]     tag;
      sr_coords_t      src;
      sr_coords_t      dst;
      int              found;
      int              candidates[$];
      string           text;

      kind = sr_record_kind_e'(high[28:26]);
      port = high[25:22];
      epoch = high[19:16];
      tag = high[15:0];
      src = sr_coords_t'(low[31:16]);
      dst = sr_coords_t'(low[15:0]);
      text = $sformatf("router %s record kind %0d port %0d vc %0d epoch %0d src %s dst %s tag %h", node_str(node),
                       high[28:26], port, high[21:20], epoch, coords_str(src, num_dims),
                       coords_str(dst, num_dims), tag);
      `SR_CHECK(high[31] && high[28:26] <= 4 && int'(port) <= int'(num_net_ports),
                $sformatf("%s: record not valid or out of range", text));
      `SR_CHECK(epoch_known[epoch], $sformatf("%s: epoch never started", text));
      records_seen[node][port]++;
      if (kind != RecordEpochChange) packet_records[node][port]++;
      record_kinds[kind]++;
      $display("RECORD cycle %0d %s", cycle, text);

      if (kind == RecordEpochChange) begin
        `SR_CHECK(port == 0 && high[21:20] == 0 && tag == 0 && low == 0,
                  $sformatf("%s: epoch-change record with packet fields", text));
        return;
      end

      found = -1;
      if (mesh.inside_mesh(src) && mesh.inside_mesh(dst))
        candidates = tag_lookup[tag_key(node_index(src), node_index(dst), tag)];
      foreach (candidates[i]) begin
        int unsigned id;
        id = candidates[i];
        if (kind == RecordRouteFail ? routing_failure_allowed(id, node, port) :
                                      record_allowed.exists(record_key(id, node, port, kind))) begin
          found = id;
          break;
        end
      end
      // A record with no packet is kept for the end of the test, so the
      // run still measures the epoch change and accounts for every packet
      sr_tb_log::checks++;
      if (found < 0) begin
        string hint;
        hint = "";
        foreach (candidates[i])
          for (int p = 0; p <= int'(num_net_ports); p++)
            for (int k = 1; k <= 3; k++)
              if (record_allowed.exists(record_key(candidates[i], node, p, sr_record_kind_e'(k))))
                hint = {hint, $sformatf(" packet %0d allows kind %0d on port %0d here;", candidates[i], k, p)};
        if (candidates.size() == 0) hint = " no packet has these src, dst and tag";
        $display("RECORD ERROR cycle %0d %s: no packet that this record is allowed for (%s)", cycle, text, hint);
        if (record_errors++ == 0) first_record_error = $sformatf("cycle %0d %s: no packet that this record is allowed for (%s)", cycle, text, hint);
        return;
      end

      case (kind)
        RecordRouteFail: begin
          packets[found].sunk = 1;
          waive(found);
          routing_failures_listed++;
          $display("ROUTING FAILURE packet %0d from %s to %s sunk at router %s input %0d, destination %s",
                   found, node_str(packets[found].src), node_str(packets[found].dst), node_str(node), port,
                   node_dead[packets[found].dst] ? "faulty" : "healthy");
        end
        RecordCut, RecordTruncation: begin
          packets[found].reported = 1;
          packets[found].cut = 1;
        end
        default: packets[found].reported = 1;
      endcase
    endfunction

    // The route the head carried into node names the sink, or a re-route
    // there under a live epoch does, or the destination is dead
    function bit routing_failure_allowed(int unsigned id, int unsigned node, sr_port_t port);
      if (packets[id].at_node != node || packets[id].arrive != port) return 0;
      if (packets[id].state != PacketInNetwork && packets[id].state != PacketInjecting) return 0;
      if (node_dead[packets[id].dst] || node_removed[packets[id].dst]) return 1;
      if (packets[id].route.sink) return 1;
      for (int e = 0; e < 64; e++)
        if (epoch_live(sr_epoch_t'(e % 16)))
          foreach (label_sets[e % 16][k])
            if (reroute(sr_epoch_t'(e % 16), k, e / 16, id, node).sink) return 1;
      for (int e = 0; e < 16; e++) begin
        int unsigned ports[$];
        if (!epoch_live(sr_epoch_t'(e))) continue;
        down_ports(sr_epoch_t'(e), node, ports);
        foreach (label_sets[e][k])
          for (int unsigned subset = 1; subset + 1 < (1 << ports.size()); subset++)
            if (reroute_from(sr_epoch_t'(e), partly_masked(sr_epoch_t'(e), k, ports, subset), id, node).sink)
              return 1;
      end
      return 0;
    endfunction

    // Outcome of every packet once the mesh is quiet and every queue read
    function void fault_accounting(output int unsigned lost, output int unsigned poisoned);
      int unsigned whole_unconfirmed;
      int unsigned excluded_count;
      int unsigned sunk_count;
      int unsigned affected_count;
      lost = 0;
      poisoned = 0;
      whole_unconfirmed = 0;
      excluded_count = 0;
      sunk_count = 0;
      affected_count = 0;
      for (int unsigned id = 0; id < num_packets; id++) begin
        string text;
        text = $sformatf("packet %0d from %s to %s class %0d, %0d flits, state %s", id, node_str(packets[id].src),
                         node_str(packets[id].dst), packets[id].msg_class, packets[id].flits,
                         packets[id].state.name());
        if (packets[id].affected) affected_count++;
        case (packets[id].state)
          PacketDelivered: begin
            account(!packets[id].cut, $sformatf("%s: arrived whole but has a cut or truncation record", text));
            if (packets[id].reported) whole_unconfirmed++;
          end
          PacketPoisoned: begin
            account(packets[id].reported || packets[id].excluded,
                    $sformatf("%s: arrived poisoned and no record reports it", text));
            poisoned++;
          end
          PacketLost: ;
          default: begin
            if (packets[id].excluded) begin
              excluded_count++;
            end else if (packets[id].sunk) begin
              sunk_count++;
            end else begin
              account(packets[id].affected,
                      $sformatf("%s: not delivered and never occupied a failed link, head at %s", text,
                                node_str(packets[id].at_node)));
              account(!packets[id].affected || packets[id].reported,
                      $sformatf("%s: lost and no record reports it", text));
              $display("lost %s", text);
              lost++;
            end
            packets[id].state = PacketLost;
            outstanding--;
            if (packets[id].waived) waived_count--;
          end
        endcase
      end
      $display("packets: %0d occupied a failed link, %0d lost, %0d arrived poisoned, %0d arrived whole with an unconfirmed record",
               affected_count, lost, poisoned, whole_unconfirmed);
      $display("packets to or from a dead node not delivered: %0d, sunk by routing failure: %0d, heads re-routed: %0d, ordered packets restored by the NI: %0d",
               excluded_count, sunk_count, reroutes_seen, ordered_restored);
      $display("label sets with flagged routers left out: %0d, next routes that match only a set other than the newest of their epoch: %0d, re-routes under the active epoch of a labeling router only: %0d",
               flag_sets, earlier_set_hops, active_reroutes);
      $display("records read: %0d routing failure, %0d cut, %0d unconfirmed, %0d truncation, %0d epoch change",
               record_kinds[0], record_kinds[1], record_kinds[2], record_kinds[3], record_kinds[4]);
      `SR_CHECK(record_errors == 0, $sformatf("%0d records with no packet they are allowed for, first: %s",
                                              record_errors, first_record_error));
      `SR_CHECK(account_errors == 0, $sformatf("%0d packets with a wrong outcome, first: %s", account_errors,
                                               first_account_error));
    endfunction

    function void account(bit ok, string text);
      sr_tb_log::checks++;
      if (ok) return;
      $display("OUTCOME ERROR %s", text);
      if (account_errors++ == 0) first_account_error = text;
    endfunction

    // WATCHDOGS

    function void watchdog();
      if (outstanding > waived_count && cycle - last_progress > stall_limit) begin
        foreach (inflight[id])
          if (!packets[id].waived) begin
            $display("stuck packet %0d from %s to %s class %0d ordered %0d, injected in cycle %0d, head at %s input %0d, route %s",
                     id, node_str(packets[id].src), node_str(packets[id].dst), packets[id].msg_class,
                     packets[id].ordered, packets[id].injected, node_str(packets[id].at_node), packets[id].arrive,
                     route_str(packets[id].route));
            break;
          end
        sr_tb_log::fail($sformatf("no flit injected or ejected for %0d cycles with %0d packets outstanding",
                                  stall_limit, outstanding - waived_count));
      end
      if (cycle % 512 == 0)
        foreach (inflight[id])
          if (!packets[id].waived && cycle - inflight[id] > e2e_timeout)
            sr_tb_log::fail($sformatf("packet %0d from %s to %s not delivered %0d cycles after injection (head at %s)",
                                      id, node_str(packets[id].src), node_str(packets[id].dst),
                                      cycle - inflight[id], node_str(packets[id].at_node)));
    endfunction

    // RESET

    // Everything in the routers and on the links is lost, so in-flight and
    // queued packets are retired and must never be seen again.
    function void reset_all();
      for (int unsigned id = 0; id < num_packets; id++)
        if (packets[id].state != PacketDelivered && packets[id].state != PacketLost &&
            packets[id].state != PacketPoisoned) begin
          packets[id].state = PacketLost;
          outstanding--;
        end
      in_network = 0;
      waived_count = 0;
      foreach (flow_next_eject[flow]) flow_next_eject[flow] = flow_next_inject[flow];
      clear_state();

      // Routers start again from epoch 0 on the fault-free mesh
      foreach (epoch_known[e]) epoch_known[e] = 0;
      epoch_known[0] = 1;
      set_only_map(0, mesh);
      epoch_generation[0] = ++generation;
      epoch_start_cycle[0] = -1000;
      newest_epoch = '0;
      foreach (advertised[n]) advertised[n] = '0;
      for (int unsigned n = 0; n < num_nodes; n++) word_reset(n);
      changes.delete();
    endfunction

    // END OF TEST

    function void drain_check();
      int unsigned missing;
      missing = 0;
      for (int unsigned id = 0; id < num_packets; id++)
        if (packets[id].state != PacketDelivered && packets[id].state != PacketLost &&
            packets[id].state != PacketPoisoned) begin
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
