module tb_input_port
  import sr_pkg::*;
  import sr_ref_pkg::*;
  import sr_unit_pkg::*;
#(
    parameter int unsigned NumDims   = 3,
    parameter int unsigned PortIndex = 1
);

  localparam sr_cfg_t Cfg = (NumDims == 4) ? SrCfg4d : SrCfg3d;
  localparam int unsigned NumNetPorts = 2 * NumDims;
  localparam int unsigned NumPorts = NumNetPorts + 1;
  localparam sr_port_t InPort = sr_port_t'(PortIndex);
  localparam int unsigned Reserved = Cfg.ReservedPerVc;
  localparam int unsigned PoolSlots = Cfg.BufDepth - NumVcs * Cfg.ReservedPerVc;
  localparam int unsigned PoolBit = NumVcs;

  // Init bits must follow a change at the pins within this many cycles
  localparam int InitLag = 4;

  // DUT SIGNALS

  logic                                  clk_i = 1'b0;
  logic                                  rst_ni = 1'b0;
  sr_coords_t                            node;
  sr_coords_t                            extent;
  logic                                  link_up;
  sr_flit_t                              flit_in;
  sr_credit_t                            credit_out;
  sr_sb_word_t        [NumNetPorts-1:0]  neighbor_word;
  logic               [   NumPorts-1:0]  port_up;
  sr_epoch_t                             epoch;
  sr_epoch_state_t                       epoch_state;
  sr_va_req_t         [     NumVcs-1:0]  va_req;
  sr_va_grant_t       [     NumVcs-1:0]  va_grant;
  sr_sa_req_t         [     NumVcs-1:0]  sa_req;
  sr_st_grant_t                          st_grant;
  sr_flit_t                              st_flit;
  logic               [     NumVcs-1:0]  drain;
  logic [NumPorts-1:0][NumVcs-1:0]       ovc_free_in;
  logic [NumPorts-1:0][NumVcs-1:0]       ovc_credit_in;
  sr_record_req_t                        record_out;
  logic                                  record_ready_in;

  always #5 clk_i = ~clk_i;

  sr_input_port #(
      .Cfg      (Cfg),
      .PortIndex(InPort),
      .flit_t   (sr_flit_t),
      .credit_t (sr_credit_t)
  ) dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .node_i         (node),
      .extent_i       (extent),
      .link_up_i      (link_up),
      .flit_i         (flit_in),
      .credit_o       (credit_out),
      .own_word_i     ('{epoch: epoch_state.route, usable: own_usable, alive: own_alive, default: '0}),
      .neighbor_word_i(neighbor_word),
      .port_up_i      (port_up),
      .epoch_i        (epoch_state),
      .ovc_free_i     (ovc_free_in),
      .ovc_credit_i   (ovc_credit_in),
      .va_req_o       (va_req),
      .va_grant_i     (va_grant),
      .sa_req_o       (sa_req),
      .st_grant_i     (st_grant),
      .st_flit_o      (st_flit),
      .drain_o        (drain),
      .empty_o        (),
      .record_o       (record_out),
      .record_ready_i (record_ready_in)
  );

  // PACKETS

  class Packet;
    int unsigned        id;
    logic [VcWidth-1:0] in_vc;
    sr_header_t         header;
    sr_route_t          route;            // route at this router, after a re-route when one is due
    sr_sb_word_t        hop_word[2];      // lookahead words of the candidate ports when the next-hop routes are made
    bit                 hop_fresh[2];     // that word was new in that cycle
    bit                 hop_known;        // cleared again by a re-route
    bit                 reroute;          // re-routed here
    sr_flit_t           flits[$];
    bit                 sink;
    bit                 cut_short;        // truncated at the input link, the last flit is the poisoned tail
    int unsigned        sent;
    int unsigned        granted;
    int unsigned        read;
    longint             head_arrive = -1;
    longint             last_arrive = -1;
    bit                 bypass;           // entered an empty VC
    longint             ready_at = -1;    // first cycle the port may decode it, -1 when unknown
    bit                 decoded;
    longint             decode_at = -1;   // -1 while not decoded or when the cycle is unknown
    longint             first_va = -1;    // first VC request seen
    longint             front_since = -1; // reached the front of its VC, -1 when unknown
    int unsigned        seq_base;         // index of the head in its VC's flit sequence
    bit                 va_done;
    longint             va_visible = -1;  // cycle the VC grant reaches the port
    bit                 cand;
    sr_port_t           out_port;
    logic [VcWidth-1:0] out_vc;
  endclass

  // SCENARIO KNOBS

  string       scenario;
  int unsigned seed;
  int unsigned packets_total;
  int unsigned send_pct;
  int unsigned credit_delay;
  int unsigned max_length;
  int unsigned sink_pct;
  int unsigned hold_pct;
  int unsigned stall_permille;
  int unsigned va_pct;
  int unsigned sa_pct;
  int unsigned resets_left;
  int unsigned flaps_left;
  int unsigned link_wait;
  int unsigned stall_vc;

  // RE-ROUTE ROUNDS

  // One head per round. In the suspect rounds a waiting head has every candidate
  // port down while the router labels a newer epoch, or a decode head arrives in
  // idle with an epoch one to seven before the router's. An unused round keeps the head's
  // candidate ports out of use, with a zero lookahead word, until after its
  // decode. A held round holds one candidate's port for unconfirmed records. A cut
  // round catches the tails of up to three packets unsent, each on its own output
  // port, while the record controller takes nothing, and keeps a fourth head waiting.
  // A retreat round allocates a head on one candidate while the router labels a new
  // epoch that removes the neighbor on the other, runs that epoch, and then takes the
  // allocated port down before the head is sent, read or not. A cut-once round takes
  // a worm's port down around the cycle its tail is read, real or poisoned at a fall
  // of the input link, and counts the records of the packet. A dead round clears the
  // alive bit of a candidate's port in the own word while its link stays up, for a
  // head that has another candidate, for a head that has none, or for a worm that
  // already holds an output VC there. An epoch round sends a head whose epoch is
  // nine or more behind active, strictly between active and target, or equal to
  // active, with a carried route that differs from its re-route. In a return round a
  // head of the target epoch is allocated while the router labels, and the fall of its
  // port moves target on, so the head waits again with an epoch between the two.
  typedef enum int {RoundWait, RoundDecode, RoundUnused, RoundHeld, RoundCut, RoundRetreat,
                    RoundCutOnce, RoundDead, RoundEpoch} round_kind_e;

  round_kind_e                round_kind;
  Packet                      round_packet;
  longint                     switch_at;           // first draining cycle of a wait round, or the earliest
  logic [MaxSubnets-1:0][3:0] next_usable;
  logic [MaxNetPorts-1:0]     next_alive;
  int unsigned                rounds_wait;
  int unsigned                rounds_decode;
  int unsigned                rounds_stale_differs;  // a kept suspect gives another route
  int unsigned                rounds_stale_fails;    // and that route is a failure

  // Unused and held rounds
  sr_sb_word_t                round_word[NumNetPorts];  // stable word given once the port is in use
  logic [NumPorts-1:0]        round_unused;
  longint                     rise_delay;
  longint                     rise_at;
  sr_port_t                   held_port_now;     // zero when no port is held
  bit                         round_lone;
  longint                     hold_cycles;
  int unsigned                rounds_unused;
  int unsigned                rounds_zero_differs;   // a zero word gives another next-hop route
  int unsigned                rounds_held_pair;
  int unsigned                rounds_held_lone;
  int unsigned                rounds_left_other;
  int unsigned                rounds_pref_moved;

  // Cut rounds
  typedef struct {
    longint     queued;  // second cycle after the request that read the tail
    sr_record_t record;
  } cut_record_t;

  Packet                      cut_packets[$];
  Packet                      cut_waiter;
  sr_port_t                   block_port;        // the allocator model grants nothing here
  sr_port_t                   down_next;         // port that falls in the next cycle
  cut_record_t                cut_due[$];
  int unsigned                cut_waiting_peak;
  longint                     guard_since;
  sr_record_req_t             record_before;
  logic                       record_ready_before;
  int unsigned                rounds_cut;
  int unsigned                rounds_guard;
  int unsigned                rounds_guard_three;  // three records waited at once
  int unsigned                rounds_guard_full;  // four records waited at once
  int unsigned                cut_records_taken;
  int unsigned                guard_stalls;       // cycles a VC holding an output VC was held back
  int unsigned                guard_passed[5];    // switch requests past the guard by records waiting
  int unsigned                guard_passed_queued;  // of them, with two waiting besides the one on offer

  // Retreat rounds
  typedef enum int {
    RetreatAllocate,  // labeling the removal epoch, until the head is allocated
    RetreatDrain,     // draining it
    RetreatRun,       // the run is due
    RetreatRunning,   // running it, until the allocated port falls
    RetreatFallen,    // labeling after the fall, the head not yet back to waiting
    RetreatWaiting,   // the head waits to be re-routed
    RetreatRerouted   // draining the epoch after the fall
  } retreat_step_e;

  retreat_step_e              retreat_step;
  sr_port_t                   retreat_port;      // allocated candidate, whose port falls
  sr_port_t                   removed_port;      // other candidate, toward the removed neighbor
  bit                         retreat_read;      // the head is read before the fall, so it rewinds
  bit                         switch_open;       // one switch grant for the round head
  longint                     step_at;
  longint                     fall_at;
  sr_epoch_t                  retreat_epoch;     // epoch of the head
  sr_route_t                  retreat_route;     // route after the re-route
  logic [MaxSubnets-1:0][3:0] run_usable;        // own word of the removal epoch
  logic [MaxNetPorts-1:0]     run_alive;
  int unsigned                rounds_retreat;
  int unsigned                rounds_rewind;
  int unsigned                rounds_retreat_sink;  // the re-route is a failure

  // Cut-once rounds
  bit                         once_poison;       // the input link falls before the tail arrives
  int                         once_offset;       // the output port falls this many cycles after the tail read
  int unsigned                once_keep;         // flits that arrive before the input link falls
  string                      once_kind;         // tail, poison or both
  sr_port_t                   once_port;
  longint                     link_down_at;
  longint                     tail_read_at;
  longint                     port_down_at;
  sr_record_t                 once_due[$];       // records the round must offer, once each
  int unsigned                once_records;
  int unsigned                rounds_once[2][3];  // by poisoned tail and port fall offset

  // Dead rounds
  typedef enum int {DeadPair, DeadLone, DeadWorm} dead_kind_e;
  typedef enum int {DeadInIdle, DeadAtDrain, DeadInLabeling} dead_when_e;

  int                         dead_plan[$];      // kind * 3 + phase of the next rounds, dealt evenly
  dead_kind_e                 dead_kind;
  dead_when_e                 dead_when;         // at the entry to draining, or while labeling
  logic [NumPorts-1:0]        dead_ports;        // alive bits the round clears
  logic [NumPorts-1:0]        dead_block;        // the allocator model grants nothing here
  longint                     kill_at;           // cycle the own word drops them
  int unsigned                kill_offset;       // from the cycle the head is on the pins
  longint                     dead_from;         // first cycle the port may see them dead
  longint                     unblock_at;
  sr_route_t                  dead_route;        // route after the re-route of a lone head
  int unsigned                rounds_dead[3][3];  // by kind and phase
  int unsigned                dead_asked;        // the head asked for the port before it died
  int unsigned                dead_unasked;      // and the port died before its first request
  int unsigned                dead_worm_left;    // a worm had flits to read after the death
  int unsigned                dead_requests;     // VC requests of a head with a dead candidate

  // Epoch rounds
  typedef enum int {EpochFar, EpochBetween, EpochActive, EpochReturn} epoch_case_e;

  epoch_case_e                epoch_case;
  sr_epoch_phase_e            epoch_when;        // phase in which the head arrives
  int unsigned                epoch_apart;       // target minus active
  sr_route_t                  carried_route;     // route the head carries
  sr_route_t                  return_route;      // route after the re-route of a return round
  logic [MaxSubnets-1:0][3:0] label_usable;      // own word of the target, from the end of labeling
  logic [MaxNetPorts-1:0]     label_alive;
  int unsigned                grant_hold;        // cycles from the first VC request before a grant
  sr_port_t                   return_port;       // allocated candidate of a return round, whose port falls
  longint                     return_at;         // cycle the model takes the head as waiting again
  longint                     uncounted_at;      // first cycle the head was seen uncounted, -1 when none
  int unsigned                rounds_epoch[3];   // by phase of arrival, idle, labeling and draining
  int unsigned                epoch_counted;     // cycles the head was seen counted for the drain

  // SENDER STATE

  Packet       vc_q     [NumVcs][$];
  int unsigned generated;
  int          out_count[NumVcs];
  bit          init_taken[NumVcs];
  bit          pool_taken;
  sr_credit_t  credit_line[$];

  // RECEIVER VIEW FROM THE PINS

  bit          seq_sink    [NumVcs][$];
  longint      seq_arrive  [NumVcs][$];
  longint      seq_read    [NumVcs][$];
  longint      seq_credit  [NumVcs][$];
  longint      seq_drop    [NumVcs][$];
  int unsigned credits     [NumVcs];
  int          pin_count   [NumVcs];
  longint      first_arrive[NumVcs];
  longint      pool_maybe_at;
  longint      pool_sure_at;
  bit          over_two_hist[$];
  longint      up_since;
  bit          link_hist[$];
  longint      last_read   [NumVcs];
  longint      read_at[2];               // last two read cycles of the port
  longint      last_progress;
  int unsigned flits_read;
  int unsigned flits_sunk;
  int unsigned bypass_heads;
  int unsigned bypass_late;
  int unsigned heads_predicted;
  int unsigned heads_undecided;
  int unsigned heads_behind_sink;
  int unsigned heads_onward;             // forwarded to a network port
  int unsigned heads_epoch_apart;        // with an epoch other than the route epoch
  int unsigned heads_word_moved;         // the word of the chosen port changed before the read
  int unsigned heads_word_fresh;         // and changed in the cycle its next-hop route was made
  int          peak_fill;

  // HEAD DECODE MODEL

  typedef enum int {HeadNone, HeadBypass, HeadQueued, HeadUnknown} head_state_e;

  Packet       new_head;
  longint      trace_from;
  longint      trace_to;
  bit          decode_known;             // model decode state matches the port
  bit [1:0]    queued_first_may;         // values the queued-first state may have

  // SINK DROP MODEL

  bit          drops_known;              // drop model state matches the port
  int          drop_due_vc;              // VC of the drop modeled last cycle, or -1
  int unsigned drop_due_index;

  // ALLOCATOR MODEL STATE

  bit           ext_hold [NumPorts][NumVcs];
  int           own_hold [NumPorts][NumVcs];
  longint       va_stall_until[NumVcs];
  longint       sa_stall_until[NumVcs];
  sr_va_grant_t va_grant_next[NumVcs];
  sr_st_grant_t st_grant_next;
  Packet        st_packet_next;
  int unsigned  st_index_next;
  Packet        st_packet;
  int unsigned  st_index;
  bit           va_won_now[NumVcs];
  sr_port_t     va_won_port[NumVcs];
  Packet        va_won_packet[NumVcs];

  // Own word of the route epoch
  logic [MaxSubnets-1:0][3:0] own_usable;
  logic [MaxNetPorts-1:0]     own_alive;

  sr_sb_word_t [NumNetPorts-1:0] word_before;  // lookahead words of the last cycle

  typedef struct {
    longint   at;
    sr_port_t port;
  } word_move_t;

  word_move_t  word_moves[$];

  // HELPERS

  function automatic string vc_text(int v);
    return $sformatf("port %0d vc %0d", PortIndex, v);
  endfunction

  function automatic int pool_used();
    int used;
    used = 0;
    for (int v = 0; v < NumVcs; v++) if (out_count[v] > int'(Reserved)) used += out_count[v] - int'(Reserved);
    return used;
  endfunction

  function automatic bit can_send(int v);
    if (!init_taken[v]) return 0;
    if (out_count[v] < int'(Reserved)) return 1;
    return pool_taken && pool_used() < int'(PoolSlots);
  endfunction

  function automatic logic [VcWidth-1:0] route_out_vc(Packet pkt, sr_route_t route, int i);
    sr_port_t port;
    port = route.cand_port[i];
    if (port == PortLocal) return {pkt.header.msg_class, 1'b0};
    return {pkt.header.msg_class, ref_vc(NumDims, route.plane, route.net, port)};
  endfunction

  function automatic logic [VcWidth-1:0] cand_out_vc(Packet pkt, int i);
    return route_out_vc(pkt, pkt.route, i);
  endfunction

  // The VC request asks for exactly the output VCs of the route, in its order
  function automatic bit asks_for(sr_va_req_t r, Packet pkt, sr_route_t route);
    if (r.cand_valid != route.cand_valid || r.equal != route.equal) return 0;
    for (int i = 0; i < 2; i++)
      if (route.cand_valid[i] && (r.cand_port[i] != route.cand_port[i] || r.cand_vc[i] != route_out_vc(pkt, route, i)))
        return 0;
    return 1;
  endfunction

  // The VC request asks for candidates of the route only, each in its place
  function automatic bit on_route(sr_va_req_t r, Packet pkt, sr_route_t route);
    if ((r.cand_valid & ~route.cand_valid) != '0) return 0;
    for (int i = 0; i < 2; i++)
      if (r.cand_valid[i] && (r.cand_port[i] != route.cand_port[i] || r.cand_vc[i] != route_out_vc(pkt, route, i)))
        return 0;
    return 1;
  endfunction

  function automatic bit same_request(Packet pkt, sr_route_t a, sr_route_t b);
    if (a.cand_valid != b.cand_valid || a.equal != b.equal) return 0;
    for (int i = 0; i < 2; i++)
      if (a.cand_valid[i] && (a.cand_port[i] != b.cand_port[i] || route_out_vc(pkt, a, i) != route_out_vc(pkt, b, i)))
        return 0;
    return 1;
  endfunction

  // HEAD EPOCHS

  // A head's epoch is judged only by equality with the router's own epochs, because a
  // head can arrive more than seven epochs behind them
  typedef enum int {HeadCurrent, HeadOld, HeadStale} head_epoch_e;

  function automatic head_epoch_e head_epoch(sr_epoch_t e, sr_epoch_state_t state);
    if (e == state.target) return HeadCurrent;
    if (e == state.active) return HeadOld;
    return HeadStale;
  endfunction

  function automatic int phase_index(sr_epoch_phase_e phase);
    return (phase == EpochIdle) ? 0 : (phase == EpochLabeling) ? 1 : 2;
  endfunction

  // A re-route keeps suspect only under the head's own epoch
  function automatic bit kept_suspect(Packet pkt, sr_epoch_t under);
    return pkt.header.epoch == under && pkt.header.route.suspect;
  endfunction

  // Route at the neighbor on port, where the head arrives on the link VC it leaves on here
  function automatic sr_route_t next_route(Packet pkt, sr_port_t port, logic [VcWidth-1:0] link_vc,
                                           sr_sb_word_t word);
    sr_header_t h;
    h = pkt.header;
    return ref_route(NumDims, ref_step(node, port), extent, ref_reverse(port), 1'b0, h.dst,
                     pkt.route.plane, pkt.route.net, h.ordered, pkt.route.suspect, word.usable, word.alive,
                     int'(link_vc[0]));
  endfunction

  // Lookahead words of the candidate ports in the cycle after a decode or re-route
  function automatic void take_hop_words(Packet pkt);
    for (int i = 0; i < 2; i++) begin
      sr_port_t port;
      port = pkt.route.cand_port[i];
      pkt.hop_word[i] = '0;
      pkt.hop_fresh[i] = 0;
      if (!pkt.route.cand_valid[i] || port == PortLocal) continue;
      pkt.hop_word[i] = neighbor_word[port-1];
      pkt.hop_fresh[i] = word_before[port-1].epoch != neighbor_word[port-1].epoch;
    end
    pkt.hop_known = 1;
  endfunction

  function automatic bit held(sr_port_t port, logic [VcWidth-1:0] vc);
    return ext_hold[port][vc] || own_hold[port][vc] >= 0 || (held_port_now != '0 && port == held_port_now) ||
           (block_port != '0 && port == block_port) || dead_block[port];
  endfunction

  // The port sees the own word through a register, so a cleared alive bit counts from the next cycle
  function automatic bit dead_now(sr_port_t port);
    return round_kind == RoundDead && round_packet != null && dead_from >= 0 && cycle >= dead_from &&
           dead_ports[port];
  endfunction

  function automatic logic [1:0] down_of(Packet pkt);
    logic [1:0] down;
    for (int i = 0; i < 2; i++) down[i] = pkt.route.cand_valid[i] && dead_now(pkt.route.cand_port[i]);
    return down;
  endfunction

  // Cut records of tails that are surely in the queue in cycle at and not yet taken
  function automatic int unsigned cut_waiting(longint at);
    int unsigned count;
    count = 0;
    foreach (cut_due[i]) if (cut_due[i].queued <= at) count++;
    return count;
  endfunction

  function automatic bit epoch_scenario();
    return scenario == "epoch_far" || scenario == "epoch_between" || scenario == "epoch_active" ||
           scenario == "epoch_return";
  endfunction

  function automatic bit round_scenario();
    return scenario == "reroute_suspect" || scenario == "unused_port" || scenario == "held_port" ||
           scenario == "cut_queue" || scenario == "retreat_epoch" || scenario == "cut_once" ||
           scenario == "dead_neighbor" || epoch_scenario();
  endfunction

  // Own word with the neighbor on port q dead
  function automatic void clear_port(inout logic [MaxSubnets-1:0][3:0] usable, inout logic [MaxNetPorts-1:0] alive,
                                     input sr_port_t q);
    alive[q-1] = 1'b0;
    for (int sub = 0; sub < int'(2 * (NumDims - 1)); sub++) begin
      int b = ref_usable_bit(NumDims, sub / 2, q);
      if (b >= 0) usable[sub][b] = 1'b0;
    end
  endfunction

  // The allocator model grants no read to the retreat head before its run, and one after it
  function automatic bit switch_held(int v);
    if (round_packet == null || v != int'(round_packet.in_vc)) return 0;
    if (round_kind == RoundEpoch) return epoch_case == EpochReturn && return_at < 0;
    return round_kind == RoundRetreat && retreat_step < RetreatWaiting && !switch_open;
  endfunction

  // A lookahead word is of the route epoch or a newer one, or far. Its epoch stays in
  // that window while the route epoch moves ahead by the given count, and a far word
  // is drawn only where the router stays idle.
  function automatic sr_epoch_t lookahead_epoch(int unsigned ahead);
    sr_epoch_t far;
    far = epoch + 4'd8;
    if (ahead == 0 && far[3] && chance(10)) return far;
    if (chance(30)) return epoch + sr_epoch_t'(ahead);
    return epoch + sr_epoch_t'(urange(ahead, 7));
  endfunction

  function automatic sr_sb_word_t random_neighbor_word(int unsigned ahead);
    sr_sb_word_t word;
    word = '0;
    word.epoch = lookahead_epoch(ahead);
    for (int s = 0; s < int'(2 * (NumDims - 1)); s++)
      for (int b = 0; b < 4; b++) word.usable[s][b] = chance(85);
    for (int n = 0; n < int'(NumNetPorts); n++) word.alive[n] = chance(90);
    return word;
  endfunction

  // New lookahead word of another epoch, keeping the masks half of the time
  function automatic void move_neighbor_word(sr_port_t q);
    sr_sb_word_t word;
    for (int attempt = 0; attempt < 8; attempt++) begin
      word = random_neighbor_word(0);
      if (word.epoch != neighbor_word[q-1].epoch) break;
    end
    if (chance(50)) begin
      word.usable = neighbor_word[q-1].usable;
      word.alive = neighbor_word[q-1].alive;
    end
    neighbor_word[q-1] = word;
  endfunction

  // A word moves on a random port now and then, and on a candidate port of a new head in
  // the second cycle after the head is on the pins, where a bypass head's next-hop routes
  // are made
  function automatic void move_neighbor_words();
    sr_port_t q;
    while (word_moves.size() > 0 && word_moves[0].at <= cycle) begin
      if (word_moves[0].at == cycle) move_neighbor_word(word_moves[0].port);
      void'(word_moves.pop_front());
    end
    if (!chance(25)) return;
    q = sr_port_t'(urange(1, NumNetPorts));
    if (ref_port_exists(NumDims, node, extent, q)) move_neighbor_word(q);
  endfunction

  function automatic sr_coords_t random_coords();
    sr_coords_t c;
    c = '0;
    for (int d = 0; d < int'(NumDims); d++) c[d] = sr_coord_t'(urange(0, extent[d]));
    return c;
  endfunction

  // First packet of a VC that still has to win a VC. Sink packets ahead of it
  // count as sunk and are dropped from the queue when drop is set.
  function automatic Packet waiting_head(int v, bit drop, output string why);
    why = "";
    foreach (vc_q[v][i]) begin
      Packet pkt = vc_q[v][i];
      if (pkt.sink) begin
        if (pkt.sent != pkt.flits.size()) begin
          why = $sformatf("sink packet %0d ahead is not complete", pkt.id);
          return null;
        end
        continue;
      end
      if (pkt.va_done) begin
        why = $sformatf("packet %0d ahead still holds the VC front (%0d of %0d flits read)",
                        pkt.id, pkt.read, pkt.flits.size());
        return null;
      end
      if (drop) while (vc_q[v][0] != pkt) void'(vc_q[v].pop_front());
      return pkt;
    end
    why = "no packet waiting";
    return null;
  endfunction

  // Packet whose VC grant has reached the port and that has flits to request
  function automatic Packet active_packet(int v);
    foreach (vc_q[v][i]) begin
      Packet pkt = vc_q[v][i];
      if (pkt.sink) continue;
      if (pkt.va_done && pkt.va_visible <= cycle && pkt.granted < pkt.flits.size()) return pkt;
      return null;
    end
    return null;
  endfunction

  // What is ahead of pkt in its VC: 0 nothing, 1 only sink packets that may
  // still be there, 2 anything else. A sunk flit is gone once its credit is seen.
  function automatic int vc_ahead(int v, Packet pkt);
    int ahead;
    ahead = 0;
    foreach (vc_q[v][i]) begin
      Packet q = vc_q[v][i];
      if (q == pkt) return ahead;
      if (!q.sink) return 2;
      if (q.seq_base + q.flits.size() > credits[v]) ahead = 1;
    end
    return 2;
  endfunction

  // PACKET GENERATION

  function automatic Packet new_packet(int want_vc);
    Packet       pkt;
    int unsigned dim;
    bit          moving_minus;
    int unsigned planes[$];
    logic [1:0]  plane;
    sr_net_e     net;
    sr_header_t  h;
    int unsigned length;
    sr_coords_t  upstream;

    pkt = new();
    dim = ref_port_dim(InPort);
    moving_minus = !ref_port_minus(InPort);
    upstream = ref_step(node, InPort);
    for (int p = 0; p <= int'(ref_last_plane(NumDims)); p++)
      if (ref_ld(NumDims, p) == dim || ref_hd(NumDims, p) == dim) planes.push_back(p);

    for (int attempt = 0; attempt < 40; attempt++) begin
      plane = 2'(planes[urange(0, planes.size() - 1)]);
      if (ref_hd(NumDims, plane) == dim) net = moving_minus ? NetDec : NetInc;
      else net = sr_net_e'(urange(0, 1));
      h = '0;
      h.msg_class = sr_class_e'(urange(0, 1));
      pkt.in_vc = {h.msg_class, ref_vc(NumDims, plane, net, ref_reverse(InPort))};
      if (want_vc < 0 || int'(pkt.in_vc) == want_vc) break;
    end

    // Re-route rounds want a destination next to the router, where a kept suspect fails
    case ((scenario == "reroute_suspect") ? (chance(60) ? 2 : 9) : urange(0, 9))
      0, 1: h.dst = node;
      2, 3: begin
        sr_port_t q = sr_port_t'(urange(1, NumNetPorts));
        h.dst = ref_port_exists(NumDims, node, extent, q) ? ref_step(node, q) : random_coords();
      end
      default: h.dst = random_coords();
    endcase
    if (h.dst == upstream) h.dst = node;
    h.src = random_coords();
    h.ordered = chance(20);
    // A head of another epoch than the router's is re-routed, which only the rounds
    // model, so heads carry the router's epoch
    h.epoch = epoch;
    h.age = chance(20) ? AgeMax : 4'(urange(0, 6));
    h.tag = 16'($urandom);
    h.route = ref_route(NumDims, node, extent, InPort, 1'b0, h.dst, plane, net, h.ordered,
                        scenario == "reroute_suspect" || chance(10), own_usable, own_alive, int'(pkt.in_vc[0]));
    if (chance(sink_pct)) begin
      h.route.cand_valid = '0;
      h.route.cand_port = '0;
      h.route.equal = 1'b0;
      h.route.sink = 1'b1;
    end
    pkt.header = h;
    pkt.route = h.route;
    pkt.sink = h.route.sink;
    pkt.id = generated++;

    length = urange(1, max_length);
    if (scenario == "queued" && chance(20)) length = urange(4, 10);
    for (int i = 0; i < int'(length); i++) begin
      sr_flit_t f;
      f.valid = 1'b1;
      f.vc = pkt.in_vc;
      f.head = (i == 0);
      f.tail = (i == int'(length) - 1);
      f.poison = 1'b0;
      if (f.tail) f.poison = chance(5);
      f.data = {$urandom, $urandom, $urandom, $urandom};
      f.data[23:0] = {pkt.id[15:0], 8'(i)};
      if (i == 0) f.data[HeaderWidth-1:0] = h;
      pkt.flits.push_back(f);
    end
    return pkt;
  endfunction

  function automatic int unsigned unsent_packets();
    int unsigned count;
    count = 0;
    for (int v = 0; v < NumVcs; v++)
      foreach (vc_q[v][i]) if (vc_q[v][i].sent < vc_q[v][i].flits.size()) count++;
    return count;
  endfunction

  function automatic Packet next_to_send(int v);
    foreach (vc_q[v][i]) if (vc_q[v][i].sent < vc_q[v][i].flits.size()) return vc_q[v][i];
    return null;
  endfunction

  // ENVIRONMENT

  function automatic void randomize_environment();
    for (int d = 0; d < MaxDims; d++) extent[d] = (d < int'(NumDims)) ? sr_coord_t'(urange(1, 3)) : '0;
    node = random_coords();
    if (ref_port_minus(InPort)) begin
      if (node[ref_port_dim(InPort)] == 0) node[ref_port_dim(InPort)] = 1;
    end else if (node[ref_port_dim(InPort)] == extent[ref_port_dim(InPort)]) begin
      node[ref_port_dim(InPort)] = extent[ref_port_dim(InPort)] - 1'b1;
    end
    if (scenario == "cut_queue" || scenario == "held_port" || scenario == "retreat_epoch" || scenario == "cut_once" ||
        scenario == "dead_neighbor" || epoch_scenario())
      for (int d = 0; d < int'(NumDims); d++) begin
        extent[d] = sr_coord_t'(urange(2, 3));
        node[d] = sr_coord_t'(urange(1, extent[d] - 1));
      end
    // Heads with two candidates need two hops left ahead along the arrival dimension, where
    // the ld face rule would drop one, and an hd hop of the last plane's inc network that
    // does not end in the top row, where the guard would drop it
    if (scenario == "dead_neighbor" || scenario == "epoch_return") begin
      for (int d = 0; d < int'(NumDims); d++) begin
        extent[d] = 3;
        node[d] = sr_coord_t'(urange(1, 2));
      end
      node[ref_hd(NumDims, ref_last_plane(NumDims))] = 1;
      node[ref_port_dim(InPort)] = ref_port_minus(InPort) ? 1 : 2;
    end
    epoch = sr_epoch_t'($urandom);
    port_up[0] = 1'b1;
    for (int q = 1; q <= int'(NumNetPorts); q++) begin
      bit exists;
      exists = ref_port_exists(NumDims, node, extent, sr_port_t'(q));
      port_up[q] = exists;
      neighbor_word[q-1] = exists ? random_neighbor_word(0) : '0;
    end
    word_before = neighbor_word;
    random_own_word(own_usable, own_alive);
    epoch_state = '{phase: EpochIdle, active: epoch, target: epoch, route: epoch};
  endfunction

  function automatic void random_own_word(output logic [MaxSubnets-1:0][3:0] usable,
                                          output logic [MaxNetPorts-1:0] alive);
    usable = '0;
    alive = '0;
    for (int s = 0; s < int'(2 * (NumDims - 1)); s++)
      for (int b = 0; b < 4; b++) usable[s][b] = chance(85);
    for (int n = 0; n < int'(NumNetPorts); n++) alive[n] = chance(90);
    alive[PortIndex-1] = 1'b1;
    // A neighbor that is not alive is usable in no subnetwork
    for (int n = 0; n < int'(NumNetPorts); n++) if (!alive[n]) clear_port(usable, alive, sr_port_t'(n + 1));
  endfunction

  function automatic void setup_scenario();
    if (!$value$plusargs("scenario=%s", scenario)) scenario = "random";
    packets_total = 400;
    send_pct = urange(30, 100);
    credit_delay = urange(0, Cfg.LinkLatency);
    max_length = urange(1, 12);
    sink_pct = 5;
    hold_pct = 3;
    stall_permille = 10;
    va_pct = urange(30, 100);
    sa_pct = urange(30, 100);
    resets_left = 0;
    flaps_left = 0;
    link_wait = 0;
    case (scenario)
      "random": ;
      "full": begin
        packets_total = 200;
        send_pct = 100;
        credit_delay = 0;
        max_length = 24;
        sa_pct = urange(10, 30);
        stall_permille = 40;
      end
      "queued": begin
        max_length = 2;
        stall_permille = 0;
        hold_pct = 0;
      end
      "sink": sink_pct = 35;
      "reset": resets_left = 3;
      "link": begin
        link_wait = urange(5, 40);
        flaps_left = 2;
      end
      "reroute_suspect", "unused_port", "held_port", "cut_queue", "retreat_epoch", "cut_once", "dead_neighbor",
      "epoch_far", "epoch_between", "epoch_active", "epoch_return": begin
        packets_total = 120;
        send_pct = 100;
        max_length = urange(1, 6);
        sink_pct = 0;
        hold_pct = 0;
        stall_permille = 0;
        va_pct = 100;
        sa_pct = 100;
      end
      "timing": begin
        send_pct = 8;
        max_length = 3;
        va_pct = 100;
        sa_pct = 100;
        hold_pct = 0;
        stall_permille = 0;
      end
      default: fail($sformatf("unknown scenario %s", scenario));
    endcase
    if (scenario == "cut_queue") begin
      packets_total = 160;
      max_length = 6;
    end
    if (scenario == "held_port") packets_total = 200;
    if (scenario == "retreat_epoch") packets_total = 100;
    if (scenario == "dead_neighbor") max_length = 12;
    if (scenario == "cut_once") begin
      packets_total = 150;
      max_length = 12;
    end
    $display("%s: scenario %s send %0d%% credit delay %0d max length %0d VA %0d%% SA %0d%%",
             test_name, scenario, send_pct, credit_delay, max_length, va_pct, sa_pct);
  endfunction

  // Forget everything the DUT held, as after a reset or a link coming up
  function automatic void clear_link_state(bit drop_packets);
    for (int v = 0; v < NumVcs; v++) begin
      if (drop_packets) begin
        vc_q[v].delete();
        seq_sink[v].delete();
        seq_arrive[v].delete();
        seq_read[v].delete();
        seq_credit[v].delete();
        seq_drop[v].delete();
        credits[v] = 0;
        pin_count[v] = 0;
        last_read[v] = -1;
      end
      out_count[v] = 0;
      init_taken[v] = 0;
      first_arrive[v] = -1;
      va_grant_next[v] = '0;
      va_stall_until[v] = 0;
      sa_stall_until[v] = 0;
    end
    pool_taken = 0;
    pool_maybe_at = -1;
    pool_sure_at = -1;
    credit_line.delete();
    if (drop_packets) begin
      decode_known = 1;
      queued_first_may = 2'b01;
      drops_known = 1;
      drop_due_vc = -1;
      read_at = '{-1, -1};
    end
    st_grant_next = '0;
    st_packet_next = null;
    for (int p = 0; p < NumPorts; p++)
      for (int v = 0; v < NumVcs; v++) begin
        own_hold[p][v] = -1;
        ext_hold[p][v] = 0;
      end
  endfunction

  // DRIVE ONE CYCLE

  task automatic drive_inputs();
    new_head = null;
    va_grant = '0;
    for (int v = 0; v < NumVcs; v++) va_grant[v] = va_grant_next[v];
    st_grant = st_grant_next;
    st_packet = st_packet_next;
    st_index = st_index_next;
    for (int v = 0; v < NumVcs; v++) va_grant_next[v] = '0;
    st_grant_next = '0;
    st_packet_next = null;

    flit_in = {$urandom, $urandom, $urandom, $urandom, $urandom};
    flit_in.valid = 1'b0;
    if (rst_ni && link_up) send_flit();
  endtask

  task automatic send_flit();
    int    choices[$];
    int    v;
    Packet pkt;
    int    pre;

    if (!round_scenario() && generated < packets_total && unsent_packets() < 4) begin
      int want;
      want = -1;
      if (scenario == "queued" && chance(70)) want = int'(stall_vc);
      pkt = new_packet(want);
      vc_q[pkt.in_vc].push_back(pkt);
    end
    if (!chance(send_pct)) return;
    for (int c = 0; c < NumVcs; c++) if (next_to_send(c) != null && can_send(c)) choices.push_back(c);
    if (choices.size() == 0) return;
    v = choices[urange(0, choices.size() - 1)];
    if (scenario == "queued") foreach (choices[i]) if (choices[i] == int'(stall_vc) && chance(70)) v = choices[i];

    pkt = next_to_send(v);
    flit_in = pkt.flits[pkt.sent];
    if (pkt.sent == 0) begin
      pkt.head_arrive = cycle;
      pkt.seq_base = seq_sink[v].size();
      if (vc_q[v][0] == pkt || pkt.front_since == -2) pkt.front_since = cycle;
      new_head = pkt;
      if (!round_scenario() && chance(30)) begin
        int i;
        i = urange(0, 1);
        if (pkt.route.cand_valid[i] && pkt.route.cand_port[i] != PortLocal)
          word_moves.push_back('{at: cycle + 2, port: pkt.route.cand_port[i]});
      end
    end
    pkt.sent++;
    pkt.last_arrive = cycle;
    out_count[v]++;
    seq_sink[v].push_back(pkt.sink);
    seq_arrive[v].push_back(cycle);
    seq_read[v].push_back(-1);
    seq_drop[v].push_back(-1);

    pre = pin_count[v];
    if (pre >= int'(Reserved) && pool_maybe_at < 0) pool_maybe_at = cycle;
    if (pre >= int'(Reserved) + 2 && pool_sure_at < 0) pool_sure_at = cycle;
    pin_count[v]++;
    if (first_arrive[v] < 0) first_arrive[v] = cycle;
    check(pin_count[v] <= int'(Reserved + PoolSlots), $sformatf("%s: sender overran its VC", vc_text(v)));
    begin
      int fill = 0;
      for (int u = 0; u < NumVcs; u++) fill += pin_count[u];
      check(fill <= int'(Cfg.BufDepth), "sender overran the buffer");
      if (fill > peak_fill) peak_fill = fill;
    end
  endtask

  // CREDIT CHECKS

  task automatic check_credits();
    bit link_was_down;
    bit over_two;
    link_was_down = link_hist.size() >= 3 && !link_hist[link_hist.size() - 2] && !link_hist[link_hist.size() - 3];

    for (int v = 0; v < NumVcs; v++) begin
      bit must_high;
      bit must_low;
      must_high = up_since >= 0 && up_since <= cycle - 2 && (first_arrive[v] < 0 || first_arrive[v] >= cycle);
      must_low = link_was_down || (first_arrive[v] >= 0 && first_arrive[v] <= cycle - InitLag);
      if (must_high) check_soft(credit_out.init[v], "VC credit-init missing", $sformatf("%s: credit-init bit missing before the first flit", vc_text(v)));
      if (must_low) check_soft(!credit_out.init[v], "VC credit-init not stopped", $sformatf("%s: credit-init bit still driven (first flit at %0d, link %b)",
                                                        vc_text(v), first_arrive[v], !link_was_down));
    end

    over_two = 0;
    if (over_two_hist.size() >= 3) for (int i = 1; i <= 3; i++) over_two |= over_two_hist[over_two_hist.size() - i];
    else over_two = 1;
    if (up_since >= 0 && up_since <= cycle - 2 && (pool_maybe_at < 0 || pool_maybe_at >= cycle) && !over_two)
      check_soft(credit_out.init[PoolBit], "pool credit-init missing", "pool credit-init bit missing before any flit used the pool");
    if (link_was_down || (pool_sure_at >= 0 && pool_sure_at <= cycle - InitLag))
      check_soft(!credit_out.init[PoolBit], "pool credit-init not stopped", $sformatf("pool credit-init bit still driven (pool flit at %0d)", pool_sure_at));

    if (credit_out.valid) begin
      int          v;
      int unsigned index;
      v = credit_out.vc;
      index = credits[v];
      check(index < seq_sink[v].size(), $sformatf("%s: credit %0d with no flit left to free", vc_text(v), index));
      if (seq_sink[v][index])
        check(seq_arrive[v][index] <= cycle - 2, $sformatf("%s: credit for sunk flit %0d before it arrived", vc_text(v), index));
      else
        check(seq_read[v][index] >= 0 && seq_read[v][index] <= cycle - 2,
              $sformatf("%s: credit for flit %0d before its confirmation cycle (read at %0d)", vc_text(v), index, seq_read[v][index]));
      if (seq_sink[v][index]) begin
        flits_sunk++;
        if (seq_drop[v][index] >= 0 || drop_due_vc >= 0)
          check_soft(drop_due_vc == v && drop_due_index == index, "sink drop credit off its cycle",
                     $sformatf("%s: credit for sunk flit %0d at %0d, expected %s", vc_text(v), index, cycle,
                               drop_due_vc < 0 ? "none" : $sformatf("vc %0d flit %0d", drop_due_vc, drop_due_index)));
        else if (drops_known)
          check_soft(0, "sink drop credit off its cycle",
                     $sformatf("%s: credit for sunk flit %0d at %0d, but no drop was due at %0d", vc_text(v), index,
                               cycle, cycle - 1));
        else sink_flit_gone(v, index, cycle - 1);
      end else if (drop_due_vc >= 0) begin
        check_soft(0, "sink drop credit off its cycle",
                   $sformatf("%s: credit for read flit %0d at %0d, expected the credit of the drop in vc %0d at %0d",
                             vc_text(v), index, cycle, drop_due_vc, cycle - 1));
      end
      seq_credit[v].push_back(cycle);
      credits[v]++;
      pin_count[v]--;
      last_progress = cycle;
    end else if (drop_due_vc >= 0) begin
      check_soft(0, "sink drop credit off its cycle",
                 $sformatf("%s: no credit at %0d for sunk flit %0d dropped at %0d", vc_text(drop_due_vc), cycle,
                           drop_due_index, cycle - 1));
    end
    drop_due_vc = -1;

    // Link partner side, after the wire delay
    credit_line.push_back(link_up ? credit_out : '0);
    while (credit_line.size() > credit_delay + 1) void'(credit_line.pop_front());
    if (credit_line.size() == credit_delay + 1) begin
      sr_credit_t c;
      c = credit_line[0];
      if (c.valid) begin
        check(out_count[c.vc] > 0, $sformatf("%s: credit with nothing outstanding", vc_text(c.vc)));
        out_count[c.vc]--;
      end
      for (int v = 0; v < NumVcs; v++) if (!init_taken[v] && c.init[v]) begin
        init_taken[v] = 1;
        out_count[v] = 0;
      end
      if (!pool_taken && c.init[PoolBit]) pool_taken = 1;
    end
  endtask

  // READ CHECK

  task automatic check_read();
    Packet       pkt;
    sr_flit_t    want;
    sr_header_t  seen_h;
    sr_header_t  want_h;
    sr_sb_word_t hop;
    int          v;
    longint      waited;
    int unsigned max_age;

    if (!st_grant.valid) return;
    v = st_grant.vc;
    pkt = st_packet;
    want = pkt.flits[st_index];
    want.vc = pkt.out_vc;
    check(st_flit.valid, $sformatf("%s: no flit driven for the switch grant", vc_text(v)));
    check(st_flit.vc == want.vc && st_flit.head == want.head && st_flit.tail == want.tail && st_flit.poison == want.poison,
          $sformatf("%s: packet %0d flit %0d control: expected vc %0d h%0d t%0d p%0d, seen vc %0d h%0d t%0d p%0d",
                    vc_text(v), pkt.id, st_index, want.vc, want.head, want.tail, want.poison,
                    st_flit.vc, st_flit.head, st_flit.tail, st_flit.poison));

    if (st_index == 0 && pkt.out_port != PortLocal) begin
      seen_h = st_flit.data[HeaderWidth-1:0];
      check(pkt.hop_known, $sformatf("%s: packet %0d head read before any VC request of its route", vc_text(v), pkt.id));
      hop = pkt.hop_word[pkt.cand];
      want_h = pkt.header;
      want_h.route = next_route(pkt, pkt.out_port, pkt.out_vc, hop);
      want_h.age = seen_h.age;

      // Epoch of the lookahead word the next-hop route was made from
      want_h.epoch = hop.epoch;
      check_soft(seen_h.epoch == want_h.epoch, "forwarded head epoch",
                 $sformatf("%s: packet %0d on port %0d carries epoch %0d, its lookahead word had %0d (route epoch %0d, word now %0d)",
                           vc_text(v), pkt.id, pkt.out_port, seen_h.epoch, hop.epoch, epoch_state.route,
                           neighbor_word[pkt.out_port-1].epoch));
      want_h.epoch = seen_h.epoch;
      heads_onward++;
      if (hop.epoch != epoch_state.route) heads_epoch_apart++;
      if (hop.epoch != neighbor_word[pkt.out_port-1].epoch) heads_word_moved++;
      if (pkt.hop_fresh[pkt.cand]) heads_word_fresh++;
      check(st_flit.data[FlitDataWidth-1:HeaderWidth] == want.data[FlitDataWidth-1:HeaderWidth],
            $sformatf("%s: packet %0d head payload changed", vc_text(v), pkt.id));
      begin
        sr_route_t diff;
        sr_route_t equal_only;
        string     kind;
        diff = seen_h.route ^ want_h.route;
        equal_only = '0;
        equal_only.equal = 1'b1;
        kind = (diff == equal_only) ? "next-hop route equal bit" : "next-hop route";
        check_soft(diff == '0, kind,
                   $sformatf("%s: packet %0d next-hop route on port %0d: expected %h, seen %h (dst %h plane %0d net %0d ordered %0d)",
                             vc_text(v), pkt.id, pkt.out_port, want_h.route, seen_h.route, pkt.header.dst,
                             pkt.route.plane, pkt.route.net, pkt.header.ordered));
        want_h.route = seen_h.route;
      end
      check(seen_h == want_h, $sformatf("%s: packet %0d header: expected %h, seen %h",
                                        vc_text(v), pkt.id, want_h, seen_h));
      waited = cycle - pkt.head_arrive;
      max_age = (int'(pkt.header.age) + waited > AgeMax) ? AgeMax : int'(pkt.header.age) + int'(waited);
      check_soft(seen_h.age >= pkt.header.age && seen_h.age <= max_age, "forwarded age out of range",
            $sformatf("%s: packet %0d age %0d outside %0d..%0d", vc_text(v), pkt.id, seen_h.age, pkt.header.age, max_age));
      // Time spent behind other packets of the VC may not count as waiting
      if (pkt.front_since >= 0 && cycle - pkt.front_since >= 40)
        check_soft(seen_h.age == AgeMax, "forwarded age not saturated", $sformatf("%s: packet %0d waited %0d cycles at the front, age %0d",
                                              vc_text(v), pkt.id, cycle - pkt.front_since, seen_h.age));
    end else begin
      check(st_flit.data == want.data, $sformatf("%s: packet %0d flit %0d data: expected %h, seen %h",
                                                 vc_text(v), pkt.id, st_index, want.data, st_flit.data));
    end

    check(st_index == pkt.read, $sformatf("%s: packet %0d read out of order", vc_text(v), pkt.id));
    if (!(pkt.cut_short && st_index == pkt.flits.size() - 1)) seq_read[v][pkt.seq_base + st_index] = cycle;
    pkt.read++;
    last_read[v] = cycle;
    read_at[1] = read_at[0];
    read_at[0] = cycle;
    flits_read++;
    last_progress = cycle;

    // Tail of a cut round packet: its port falls before the tail is on the pins
    if (round_kind == RoundCut && pkt.read == pkt.flits.size())
      foreach (cut_packets[i]) if (cut_packets[i] == pkt) begin
        cut_record_t due;
        due.queued = cycle + 1;
        due.record = '{kind: RecordCut, port: pkt.out_port, vc: pkt.out_vc, epoch: epoch_state.active,
                       tag: pkt.header.tag, src: pkt.header.src, dst: pkt.header.dst};
        cut_due.push_back(due);
        down_next = pkt.out_port;
      end

    if (pkt.read == pkt.flits.size()) begin
      while (vc_q[v].size() > 0 && vc_q[v][0] != pkt) begin
        check(vc_q[v][0].sink && vc_q[v][0].sent == vc_q[v][0].flits.size(),
              $sformatf("%s: packet %0d finished ahead of packet %0d", vc_text(v), pkt.id, vc_q[v][0].id));
        void'(vc_q[v].pop_front());
      end
      void'(vc_q[v].pop_front());
      if (vc_q[v].size() > 0 && vc_q[v][0].head_arrive >= 0) begin
        vc_q[v][0].front_since = cycle > vc_q[v][0].head_arrive ? cycle : vc_q[v][0].head_arrive;
        // Behind a single-flit packet the head waits for the cycle that confirms the send
        vc_q[v][0].ready_at = (pkt.flits.size() == 1) ? cycle + 1 : cycle;
        if (vc_q[v][0].head_arrive == cycle) begin
          vc_q[v][0].bypass = 1;
          vc_q[v][0].ready_at = cycle + 1;
          if (!vc_q[v][0].sink) bypass_heads++;
        end
      end else if (vc_q[v].size() > 0) begin
        vc_q[v][0].front_since = -2;
      end
    end
  endtask

  // HEAD DECODE MODEL

  // First head of VC v still to be decoded, and how it stands for a decode in
  // cycle t. A head behind a sink packet reaches the front when the sink tail
  // is dropped, which the pins do not show, so from the cycle after the sink
  // decode its readiness is unknown.
  function automatic head_state_e front_head(int v, longint t, output Packet head);
    bit     sink_ahead;
    bit     sink_time_unknown;
    longint sink_decode;
    head = null;
    sink_ahead = 0;
    sink_time_unknown = 0;
    sink_decode = -1;
    foreach (vc_q[v][i]) begin
      Packet q = vc_q[v][i];
      if (q.decoded) begin
        if (!q.sink) return HeadNone;
        sink_ahead = 1;
        if (q.decode_at < 0) sink_time_unknown = 1;
        else if (q.decode_at > sink_decode) sink_decode = q.decode_at;
        continue;
      end
      if (q.head_arrive < 0 || q.head_arrive + 1 > t) return HeadNone;
      head = q;
      if (q.bypass) return (q.head_arrive + 1 == t) ? HeadBypass : HeadQueued;
      if (q.ready_at >= 0) return (q.ready_at <= t) ? HeadQueued : HeadNone;
      if (sink_ahead && !sink_time_unknown && t <= sink_decode) return HeadNone;
      // The tail ahead is dropped at an exact cycle, which sets ready_at
      if (sink_ahead) return HeadNone;
      return HeadUnknown;
    end
    return HeadNone;
  endfunction

  // Every packet ahead of pkt is a sink whose last credit reached the pins by t.
  // The credit register puts a drop at least a cycle before its credit.
  function automatic bit sunk_ahead_by(int v, Packet pkt, longint t);
    foreach (vc_q[v][i]) begin
      Packet q = vc_q[v][i];
      int    last;
      if (q == pkt) return 1;
      if (!q.sink) return 0;
      last = q.seq_base + q.flits.size() - 1;
      if (last >= seq_credit[v].size() || seq_credit[v][last] > t) return 0;
    end
    return 0;
  endfunction

  function automatic string head_text(Packet pkt);
    return $sformatf("packet %0d (vc %0d, %s head on the pins at %0d, ready at %0d)", pkt.id, pkt.in_vc,
                     pkt.bypass ? "bypass" : "queued", pkt.head_arrive, pkt.ready_at);
  endfunction

  // Specified choice for one cycle, as a VC or -1
  function automatic void decide(head_state_e how[NumVcs], bit first_queued, output int pick, output bit next_first);
    int bypass;
    int queued;
    bypass = -1;
    queued = -1;
    for (int v = 0; v < NumVcs; v++) begin
      if (how[v] == HeadBypass) bypass = v;
      if (how[v] == HeadQueued && queued < 0) queued = v;
    end
    if (bypass >= 0 && !(first_queued && queued >= 0)) begin
      pick = bypass;
      next_first = queued >= 0;
    end else begin
      pick = queued;
      next_first = 0;
    end
  endfunction

  // Decode of the last cycle, seen through the VC requests of this one. Every
  // case the pins leave open is tried: a head behind sink drops waiting, ready
  // as a queued head or, in its stage-2 cycle, as a bypass head, and both values
  // of the queued-first state when it is not known.
  task automatic step_decode();
    longint      t;
    Packet       heads[NumVcs];
    head_state_e state[NumVcs];
    int          open_vcs[$];
    Packet       seen[$];
    int          picks[$];
    bit          nexts[$];
    bit          fits[$];
    Packet       pick;
    bit          predicted;

    t = cycle - 1;
    pick = null;
    predicted = 0;

    // A re-route moves the first VC request by an unstated number of cycles, so
    // the re-route rounds take every decode from the requests
    if (round_scenario()) begin
      for (int v = 0; v < NumVcs; v++)
        foreach (vc_q[v][i]) if (!vc_q[v][i].sink && !vc_q[v][i].decoded && vc_q[v][i].first_va == cycle) begin
          vc_q[v][i].decoded = 1;
          vc_q[v][i].decode_at = t;
        end
      return;
    end

    // A VC emptied by sink drops before the stage-2 cycle takes a bypass head
    for (int v = 0; v < NumVcs; v++)
      foreach (vc_q[v][i]) begin
        Packet q = vc_q[v][i];
        if (q.head_arrive < 0 || q.head_arrive + 1 != t) continue;
        if (!q.bypass && q.ready_at < 0 && sunk_ahead_by(v, q, t)) begin
          q.bypass = 1;
          q.ready_at = t;
          if (!q.sink) bypass_heads++;
        end
        break;
      end

    for (int v = 0; v < NumVcs; v++) begin
      state[v] = front_head(v, t, heads[v]);
      if (state[v] == HeadUnknown) open_vcs.push_back(v);
      foreach (vc_q[v][i]) if (!vc_q[v][i].sink && vc_q[v][i].first_va == cycle) seen.push_back(vc_q[v][i]);
    end
    check_soft(seen.size() <= 1, "two heads decoded in one cycle",
               $sformatf("port %0d: %0d heads raised their first VC request at %0d", PortIndex, seen.size(), cycle));

    // Every open case against the requests
    if (decode_known) begin
      int cases;
      int fit_pick;
      bit agree;
      bit any_fit;
      bit [1:0] next_may;

      cases = (queued_first_may == 2'b11) ? 2 : 1;
      foreach (open_vcs[i]) cases *= (heads[open_vcs[i]].head_arrive + 1 == t) ? 3 : 2;
      for (int c = 0; c < cases; c++) begin
        head_state_e how[NumVcs];
        int          rest;
        bit          first_queued;
        int          p;
        bit          next_first;
        rest = c;
        how = state;
        foreach (open_vcs[i]) begin
          int options;
          int option;
          options = (heads[open_vcs[i]].head_arrive + 1 == t) ? 3 : 2;
          option = rest % options;
          rest = rest / options;
          how[open_vcs[i]] = (option == 0) ? HeadNone : (option == 1 && options == 3) ? HeadBypass : HeadQueued;
        end
        first_queued = (queued_first_may == 2'b11) ? rest[0] : queued_first_may[1];
        decide(how, first_queued, p, next_first);
        picks.push_back(p);
        nexts.push_back(next_first);
        fits.push_back((p >= 0 && !heads[p].sink) ? (seen.size() == 1 && seen[0] == heads[p]) : (seen.size() == 0));
      end

      predicted = 1;
      foreach (picks[i]) if (picks[i] != picks[0]) predicted = 0;
      fit_pick = -1;
      agree = 1;
      any_fit = 0;
      next_may = '0;
      foreach (picks[i]) if (fits[i]) begin
        if (any_fit && picks[i] != fit_pick) agree = 0;
        fit_pick = picks[i];
        any_fit = 1;
        next_may[nexts[i]] = 1'b1;
      end

      if (!any_fit) begin
        if (predicted && picks[0] >= 0 && !heads[picks[0]].sink && !(seen.size() > 0 && seen[0] == heads[picks[0]]))
          check_soft(0, "head VC request not in the cycle after its decode",
                     $sformatf("%s: %s is decoded at %0d: expected its first VC request at %0d, seen %s",
                               vc_text(picks[0]), head_text(heads[picks[0]]), t, cycle,
                               heads[picks[0]].first_va >= 0 ? $sformatf("at %0d", heads[picks[0]].first_va) : "none"));
        else if (!predicted && seen.size() == 0)
          check_soft(0, "head VC request not in the cycle after its decode",
                     $sformatf("port %0d: no head raised its first VC request at %0d, but every order open at %0d decodes one",
                               PortIndex, cycle, t));
        foreach (seen[i])
          check_soft(0, "head decoded out of order",
                     $sformatf("%s: %s raised its first VC request at %0d, but the decode at %0d goes to %s",
                               vc_text(seen[i].in_vc), head_text(seen[i]), cycle, t, !predicted ? "another head in every open case" :
                               picks[0] < 0 ? "no head" : head_text(heads[picks[0]])));
        decode_known = 0;
      end else if (!agree) begin
        // Only a sink decode can leave the fitting cases apart
        decode_known = 0;
      end else begin
        queued_first_may = next_may;
        if (fit_pick >= 0) begin
          pick = heads[fit_pick];
          pick.decoded = 1;
          pick.decode_at = t;
          if (!pick.sink && predicted) begin
            heads_predicted++;
            if (pick.bypass && t > pick.head_arrive + 1) bypass_late++;
          end else if (!pick.sink) begin
            heads_undecided++;
            if (state[fit_pick] == HeadUnknown) heads_behind_sink++;
          end
        end
      end
    end

    if (cycle >= trace_from && cycle <= trace_to) begin
      string line;
      line = $sformatf("decode %0d: %s queued first %b pick %s |", t, !decode_known ? "lost" : predicted ? "predicted" : "open",
                       queued_first_may, pick == null ? "none" : $sformatf("%0d", pick.id));
      for (int v = 0; v < NumVcs; v++) line = {line, $sformatf(" vc%0d %s %s", v, state[v].name(), heads[v] == null ? "-" :
                                               $sformatf("%0d%s", heads[v].id, heads[v].sink ? "s" : ""))};
      $display("%s", line);
    end

    // Speculative request with the first VC request
    foreach (seen[i]) if (seen[i].route.cand_valid != '0)
      check_soft(sa_req[seen[i].in_vc].valid && sa_req[seen[i].in_vc].spec, "head speculative request late",
                 $sformatf("%s: %s raised its VC request at %0d but no speculative switch request",
                           vc_text(seen[i].in_vc), head_text(seen[i]), cycle));

    // Out of step, decodes are taken from the requests
    if (!decode_known)
      foreach (seen[i]) if (!seen[i].decoded) begin
        seen[i].decoded = 1;
        seen[i].decode_at = t;
        heads_undecided++;
        if (heads[seen[i].in_vc] == seen[i] && state[seen[i].in_vc] == HeadUnknown) heads_behind_sink++;
      end

    // A late bypass head the model cannot explain counts against the port
    if (!predicted)
      for (int v = 0; v < NumVcs; v++)
        foreach (vc_q[v][i]) begin
          Packet q = vc_q[v][i];
          if (q.sink || !q.bypass || q.head_arrive + 1 != t || q.first_va == cycle) continue;
          check_soft(0, "bypass VC request late, cause undecided",
                     $sformatf("%s: %s raised no VC request at %0d, and sink drops ahead of other heads leave the decode at %0d open",
                               vc_text(v), head_text(q), cycle, t));
        end

    // A sink flit is dropped only after its head was decoded
    for (int v = 0; v < NumVcs; v++)
      foreach (vc_q[v][i]) begin
        Packet q = vc_q[v][i];
        if (!q.sink || q.decoded || q.head_arrive < 0 || credits[v] <= q.seq_base) continue;
        check_soft(!decode_known, "sink head dropped before its decode",
                   $sformatf("%s: credit for sink %s seen at %0d, before its decode", vc_text(v), head_text(q), cycle));
        decode_known = 0;
        q.decoded = 1;
      end

    // Back in step once no sink head may be waiting for its decode
    if (!decode_known) begin
      bit    settled;
      bit    bypass_may;
      bit    bypass_sure;
      bit    queued_may;
      bit    queued_sure;
      Packet head;
      settled = 1;
      queued_may = 0;
      queued_sure = 0;
      for (int v = 0; v < NumVcs; v++) begin
        head_state_e how;
        how = front_head(v, t, head);
        if (how != HeadNone && head.sink) settled = 0;
        if (how == HeadQueued) queued_sure = 1;
        if (how == HeadUnknown) queued_may = 1;
      end
      bypass_may = 0;
      bypass_sure = 0;
      for (int v = 0; v < NumVcs; v++)
        if (heads[v] != null && heads[v].decoded && heads[v].decode_at == t && heads[v].head_arrive + 1 == t) begin
          bypass_may = heads[v].bypass || state[v] == HeadUnknown;
          bypass_sure = heads[v].bypass;
        end
      if (settled) begin
        decode_known = 1;
        queued_first_may[1] = bypass_may && (queued_sure || queued_may);
        queued_first_may[0] = !bypass_sure || !queued_sure;
      end
    end
  endtask

  // SINK DROP MODEL

  // Flit index of VC v is gone in cycle at. The head behind a dropped sink
  // tail becomes ready as behind a read tail.
  function automatic void sink_flit_gone(int v, int unsigned index, longint at);
    seq_drop[v][index] = at;
    foreach (vc_q[v][i]) begin
      Packet q = vc_q[v][i];
      Packet n;
      if (!q.sink || q.seq_base + q.flits.size() - 1 != index) continue;
      if (i + 1 >= vc_q[v].size()) return;
      n = vc_q[v][i + 1];
      if (n.head_arrive < 0 || n.bypass || n.ready_at >= 0) return;
      if (n.head_arrive == at) begin
        n.bypass = 1;
        n.ready_at = at + 1;
        if (!n.sink) bypass_heads++;
      end else begin
        n.ready_at = at + 1;
      end
      return;
    end
  endfunction

  // Drop of this cycle. Runs after the decode of the last cycle is settled.
  task automatic step_drops();
    int          pick;
    int unsigned pick_index;
    bit          read_freed;

    pick = -1;
    pick_index = 0;
    read_freed = 0;
    drops_known = decode_known;
    read_freed = read_at[0] == cycle - 1 || read_at[1] == cycle - 1;

    for (int v = 0; v < NumVcs; v++)
      foreach (vc_q[v][i]) begin
        Packet       q = vc_q[v][i];
        int unsigned index;
        bit          left;
        if (!q.sink || !q.decoded) break;
        left = 0;
        for (int f = 0; f < q.flits.size(); f++)
          if (q.seq_base + f >= seq_drop[v].size() || seq_drop[v][q.seq_base + f] < 0) begin
            index = q.seq_base + f;
            left = 1;
            break;
          end
        if (!left) continue;
        if (q.decode_at < 0) begin
          drops_known = 0;
          break;
        end
        if (pick < 0 && q.decode_at <= cycle - 1 && index < seq_arrive[v].size() && seq_arrive[v][index] <= cycle - 2) begin
          pick = v;
          pick_index = index;
        end
        break;
      end

    if (!drops_known || read_freed || pick < 0) return;
    drop_due_vc = pick;
    drop_due_index = pick_index;
    sink_flit_gone(pick, pick_index, cycle);
  endtask

  // Runs after this cycle's credits and before its read. A tail read in the
  // arrival cycle also leaves the VC empty for the stage-2 write, and the read
  // check marks that head.
  task automatic classify_head();
    Packet pkt;
    pkt = new_head;
    new_head = null;
    if (pkt == null) return;
    if (vc_ahead(pkt.in_vc, pkt) == 0) begin
      pkt.bypass = 1;
      pkt.ready_at = cycle + 1;
      if (!pkt.sink) bypass_heads++;
    end
  endtask

  // CUT RECORD CHECKS

  // Runs before the request checks, so a record taken in this cycle no longer counts
  task automatic check_cut_records();
    int unsigned waiting;
    if (scenario != "cut_queue") return;
    if (record_before.valid && !record_ready_before)
      check(record_out == record_before, "record changed or withdrawn before it was taken");
    if (record_out.valid) begin
      int found;
      found = -1;
      foreach (cut_due[i]) if (found < 0 && cut_due[i].record == record_out.record) found = i;
      check(found >= 0, $sformatf("record kind %0d port %0d vc %0d tag %h offered, but no tail of that packet was caught unsent",
                                  record_out.record.kind, record_out.record.port, record_out.record.vc,
                                  record_out.record.tag));
      check(cut_due[found].queued <= cycle, $sformatf("cut record for tag %h offered before its tail was caught",
                                                      record_out.record.tag));
      if (record_ready_in) begin
        cut_due.delete(found);
        cut_records_taken++;
      end
    end
    record_before = record_out;
    record_ready_before = record_ready_in;
    waiting = cut_waiting(cycle - 2);
    if (waiting > cut_waiting_peak) cut_waiting_peak = waiting;
  endtask

  // The cut record on offer has left the queue and is not counted
  function automatic int unsigned cut_offered();
    if (!record_out.valid || record_ready_in) return 0;
    foreach (cut_due[i]) if (cut_due[i].record == record_out.record && cut_due[i].queued <= cycle - 2) return 1;
    return 0;
  endfunction

  // While two cut records wait in the queue, no VC that holds an output VC asks for the
  // switch, and a head that waits for an output VC keeps both its requests
  task automatic check_cut_guard();
    int unsigned waiting;
    if (scenario != "cut_queue") return;
    waiting = cut_waiting(cycle - 2) - cut_offered();
    if (waiting < 2) return;
    for (int v = 0; v < NumVcs; v++) begin
      Packet pkt;
      if (sa_req[v].valid && !sa_req[v].spec) begin
        guard_passed[(waiting > 4) ? 4 : waiting]++;
        guard_passed_queued++;
      end
      check_soft(!(sa_req[v].valid && !sa_req[v].spec), "switch request past the cut-record guard",
                 $sformatf("%s: switch request from a VC holding an output VC while %0d cut records wait", vc_text(v),
                           waiting));
      pkt = active_packet(v);
      if (pkt != null && pkt.sent > pkt.granted) guard_stalls++;
    end
    if (cut_waiter != null && block_port != '0 && cut_waiter.first_va >= 0 && cycle > cut_waiter.first_va &&
        !cut_waiter.va_done) begin
      check(va_req[cut_waiter.in_vc].valid, $sformatf("%s: waiting head dropped its VC request while cut records wait",
                                                       vc_text(cut_waiter.in_vc)));
      check(sa_req[cut_waiter.in_vc].valid && sa_req[cut_waiter.in_vc].spec,
            $sformatf("%s: waiting head dropped its speculative switch request while cut records wait",
                      vc_text(cut_waiter.in_vc)));
    end
  endtask

  // REQUEST CHECKS

  task automatic check_requests();
    // First VC request of every head
    for (int v = 0; v < NumVcs; v++) if (va_req[v].valid) begin
      Packet pkt;
      string why;
      pkt = waiting_head(v, 1'b0, why);
      if (pkt != null && pkt.first_va < 0) begin
        pkt.first_va = cycle;
        if (!pkt.bypass && pkt.ready_at >= 0)
          check_soft(cycle >= pkt.ready_at + 1, "queued head decoded early",
                     $sformatf("%s: packet %0d raised its VC request at %0d, the tail ahead was read at %0d",
                               vc_text(v), pkt.id, cycle, pkt.ready_at));
      end
    end

    step_decode();
    step_drops();

    // A lone candidate on a held port is requested in every cycle until the hold ends
    if (round_packet != null && round_kind == RoundHeld && round_lone && held_port_now != '0 &&
        round_packet.first_va >= 0 && cycle > round_packet.first_va && !round_packet.va_done)
      check(va_req[round_packet.in_vc].valid,
            $sformatf("%s: packet %0d stopped requesting its only candidate, port %0d, while that port is held",
                      vc_text(round_packet.in_vc), round_packet.id, held_port_now));

    for (int v = 0; v < NumVcs; v++) begin
      Packet pkt;
      string why;

      if (va_req[v].valid) begin
        sr_va_req_t  r;
        int unsigned max_age;
        logic [1:0]  down;
        r = va_req[v];
        check_soft(!va_grant[v].valid, "VC request in grant cycle", $sformatf("%s: VC request still raised in the cycle its grant arrives", vc_text(v)));
        // From the run on no output VC toward the removed neighbor, so a head back to
        // waiting with an older epoch is re-routed first
        pkt = round_packet;
        if (pkt != null && v == int'(pkt.in_vc) && round_kind == RoundRetreat && retreat_step >= RetreatWaiting)
          check(epoch_state.phase != EpochLabeling &&
                !(r.cand_valid[0] && (r.cand_port[0] == removed_port || r.cand_port[0] == retreat_port)) &&
                !(r.cand_valid[1] && (r.cand_port[1] == removed_port || r.cand_port[1] == retreat_port)),
                $sformatf("%s: packet %0d of epoch %0d went back to waiting under active epoch %0d and asks for ports %0d and %0d (valid %b) while %s, without a re-route (removed neighbor on port %0d, expected ports %0d and %0d valid %b)",
                          vc_text(v), pkt.id, retreat_epoch, epoch_state.active, r.cand_port[0], r.cand_port[1],
                          r.cand_valid, epoch_state.phase.name(), removed_port, retreat_route.cand_port[0],
                          retreat_route.cand_port[1], retreat_route.cand_valid));
        pkt = waiting_head(v, 1'b1, why);
        check(pkt != null, $sformatf("%s: VC request with no head at the front (%s)", vc_text(v), why));
        if (!pkt.hop_known) take_hop_words(pkt);

        // A stale head asks only for its re-route, which waits for draining, and any other keeps its route
        if (pkt == round_packet && round_kind == RoundEpoch && pkt.reroute) begin
          check(epoch_state.phase != EpochLabeling && cycle != switch_at,
                $sformatf("[stale_request] %s: packet %0d of epoch %0d raised a VC request while the router labeled (active %0d, target %0d), before its re-route",
                          vc_text(v), pkt.id, pkt.header.epoch, epoch_state.active, epoch_state.target));
          check(!on_route(r, pkt, carried_route) || asks_for(r, pkt, pkt.route),
                $sformatf("[stale_honored] %s: packet %0d of epoch %0d asks for its carried route (ports %0d and %0d valid %b) under active %0d and target %0d in %s, expected its re-route (ports %0d and %0d valid %b)",
                          vc_text(v), pkt.id, pkt.header.epoch, carried_route.cand_port[0], carried_route.cand_port[1],
                          carried_route.cand_valid, epoch_state.active, epoch_state.target, epoch_state.phase.name(),
                          pkt.route.cand_port[0], pkt.route.cand_port[1], pkt.route.cand_valid));
        end
        if (pkt == round_packet && round_kind == RoundEpoch && !pkt.reroute)
          check(asks_for(r, pkt, carried_route),
                $sformatf("[honored_rerouted] %s: packet %0d of epoch %0d asks for ports %0d and %0d (valid %b) under active %0d and target %0d in %s, expected its carried route (ports %0d and %0d valid %b)",
                          vc_text(v), pkt.id, pkt.header.epoch, r.cand_port[0], r.cand_port[1], r.cand_valid,
                          epoch_state.active, epoch_state.target, epoch_state.phase.name(), carried_route.cand_port[0],
                          carried_route.cand_port[1], carried_route.cand_valid));
        if (pkt == round_packet && round_kind == RoundUnused)
          check(rise_at >= 0 && cycle > rise_at,
                $sformatf("%s: packet %0d raised a VC request while its candidate ports were not in use", vc_text(v),
                          pkt.id));
        if (pkt == round_packet && round_kind == RoundHeld && held_port_now != '0 && r.equal) begin
          if (cycle == pkt.first_va && r.cand_port[r.pref] == held_port_now) rounds_pref_moved++;
          if (cycle > pkt.first_va)
            check(r.cand_port[r.pref] != held_port_now,
                  $sformatf("%s: packet %0d still prefers held port %0d while its other candidate is free with a credit",
                            vc_text(v), pkt.id, held_port_now));
        end
        // Requests seen in the switch cycle were raised while labeling
        check(!(pkt.reroute && round_kind == RoundWait && (epoch_state.phase == EpochLabeling || cycle == switch_at)),
              $sformatf("%s: packet %0d raised a VC request while the router labeled and its every candidate port was down",
                        vc_text(v), pkt.id));
        check(pkt.head_arrive >= 0 && pkt.head_arrive <= cycle - 2,
              $sformatf("%s: VC request for packet %0d whose head reached the pins at %0d", vc_text(v), pkt.id, pkt.head_arrive));

        // Dead neighbors of the route epoch
        for (int i = 0; i < 2; i++)
          check(!(r.cand_valid[i] && dead_now(r.cand_port[i])),
                $sformatf("%s: packet %0d asks for port %0d, whose alive bit the own word cleared at %0d (%s, head on the pins at %0d)",
                          vc_text(v), pkt.id, r.cand_port[i], kill_at, epoch_state.phase.name(), pkt.head_arrive));
        check(r.cand_valid != '0, $sformatf("%s: packet %0d VC request with no candidate", vc_text(v), pkt.id));
        down = down_of(pkt);
        if (down != '0) dead_requests++;

        check(r.cand_valid == (pkt.route.cand_valid & ~down) && (down != '0 || r.equal == pkt.route.equal),
              $sformatf("%s: packet %0d request valid %b equal %b, route valid %b equal %b, down %b", vc_text(v), pkt.id,
                        r.cand_valid, r.equal, pkt.route.cand_valid, pkt.route.equal, down));
        for (int i = 0; i < 2; i++) if (r.cand_valid[i])
          check(r.cand_port[i] == pkt.route.cand_port[i] && r.cand_vc[i] == cand_out_vc(pkt, i),
                $sformatf("%s: packet %0d candidate %0d: expected port %0d vc %0d, seen port %0d vc %0d", vc_text(v),
                          pkt.id, i, pkt.route.cand_port[i], cand_out_vc(pkt, i), r.cand_port[i], r.cand_vc[i]));
        if (down != '0)
          check(r.cand_valid[r.pref], $sformatf("%s: packet %0d prefers candidate %0d, which is down", vc_text(v), pkt.id,
                                                r.pref));
        else if (!r.equal) check(!r.pref, $sformatf("%s: packet %0d prefers candidate 1 without equal", vc_text(v), pkt.id));
        else check(pkt.route.cand_valid[r.pref], $sformatf("%s: packet %0d prefers a missing candidate", vc_text(v), pkt.id));
        max_age = (int'(pkt.header.age) + (cycle - pkt.head_arrive) > AgeMax) ? AgeMax
                : int'(pkt.header.age) + int'(cycle - pkt.head_arrive);
        check_soft(r.age >= pkt.header.age && r.age <= max_age, "request age out of range",
              $sformatf("%s: packet %0d request age %0d outside %0d..%0d", vc_text(v), pkt.id, r.age, pkt.header.age, max_age));
      end

      if (sa_req[v].valid && sa_req[v].spec) begin
        sr_sa_req_t r;
        logic [1:0] down;
        r = sa_req[v];
        pkt = null;
        foreach (vc_q[v][i]) if (!vc_q[v][i].sink) begin
          pkt = vc_q[v][i];
          break;
        end
        check(pkt != null && (!pkt.va_done || pkt.va_visible == cycle) && pkt.head_arrive >= 0 && pkt.head_arrive <= cycle - 2,
              $sformatf("%s: speculative switch request with no head waiting at the front", vc_text(v)));
        check(!dead_now(r.port), $sformatf("%s: packet %0d speculative request for port %0d, whose alive bit the own word cleared at %0d",
                                           vc_text(v), pkt.id, r.port, kill_at));
        down = down_of(pkt);
        check((r.port == pkt.route.cand_port[0] && pkt.route.cand_valid[0] && !down[0] && r.vc == cand_out_vc(pkt, 0)) ||
              ((pkt.route.equal || down[0]) && r.port == pkt.route.cand_port[1] && pkt.route.cand_valid[1] &&
               !down[1] && r.vc == cand_out_vc(pkt, 1)),
              $sformatf("%s: packet %0d speculative request for port %0d vc %0d is not its preferred candidate",
                        vc_text(v), pkt.id, r.port, r.vc));
        if (va_req[v].valid)
          check(r.port == va_req[v].cand_port[va_req[v].pref],
                $sformatf("%s: packet %0d speculative port %0d differs from the preferred candidate", vc_text(v), pkt.id, r.port));
      end else if (sa_req[v].valid) begin
        sr_sa_req_t  r;
        int unsigned arrived;
        r = sa_req[v];
        pkt = active_packet(v);
        check(pkt != null, $sformatf("%s: switch request with no active packet", vc_text(v)));
        check(r.port == pkt.out_port && r.vc == pkt.out_vc,
              $sformatf("%s: packet %0d switch request for port %0d vc %0d, granted port %0d vc %0d",
                        vc_text(v), pkt.id, r.port, r.vc, pkt.out_port, pkt.out_vc));
        arrived = pkt.sent - ((pkt.last_arrive == cycle) ? 1 : 0);
        check(arrived > pkt.granted, $sformatf("%s: packet %0d switch request with no flit left (%0d arrived, %0d granted)",
                                               vc_text(v), pkt.id, arrived, pkt.granted));
      end
    end
  endtask

  // ALLOCATOR MODEL

  task automatic decide_grants();
    int choices[$];

    for (int v = 0; v < NumVcs; v++) begin
      Packet pkt;
      string why;
      bit    free0;
      bit    free1;
      int    pick;
      va_won_now[v] = 0;
      if (!va_req[v].valid || va_stall_until[v] > cycle || !chance(va_pct)) continue;
      pkt = waiting_head(v, 1'b0, why);
      if (round_kind == RoundEpoch && pkt == round_packet && cycle < pkt.first_va + longint'(grant_hold)) continue;
      free0 = va_req[v].cand_valid[0] && pkt.route.cand_valid[0] && !held(pkt.route.cand_port[0], cand_out_vc(pkt, 0));
      free1 = va_req[v].cand_valid[1] && pkt.route.cand_valid[1] && !held(pkt.route.cand_port[1], cand_out_vc(pkt, 1));
      pick = -1;
      if (pkt.route.equal) begin
        if (free0 && free1) pick = urange(0, 1);
        else if (free0) pick = 0;
        else if (free1) pick = 1;
      end else if (free0) pick = 0;
      else if (free1) pick = 1;
      if (pick < 0) continue;
      pkt.va_done = 1;
      pkt.va_visible = cycle + 1;
      pkt.cand = pick[0];
      pkt.out_port = pkt.route.cand_port[pick];
      pkt.out_vc = cand_out_vc(pkt, pick);
      own_hold[pkt.out_port][pkt.out_vc] = v;
      va_grant_next[v] = '{valid: 1'b1, cand: pick[0]};
      va_won_now[v] = 1;
      va_won_port[v] = pkt.out_port;
      va_won_packet[v] = pkt;
    end

    for (int v = 0; v < NumVcs; v++) begin
      if (!sa_req[v].valid || sa_stall_until[v] > cycle || switch_held(v)) continue;
      if (sa_req[v].spec && !(va_won_now[v] && va_won_port[v] == sa_req[v].port)) continue;
      choices.push_back(v);
    end
    if (choices.size() > 0 && chance(sa_pct)) begin
      int    v;
      Packet pkt;
      v = choices[urange(0, choices.size() - 1)];
      if (sa_req[v].spec) begin
        pkt = va_won_packet[v];
      end else begin
        pkt = active_packet(v);
      end
      st_grant_next = '{valid: 1'b1, vc: 2'(v), port: pkt.out_port};
      st_packet_next = pkt;
      st_index_next = pkt.granted;
      if (pkt == round_packet && round_kind == RoundRetreat && switch_open) begin
        // The head is read in the next cycle and its port falls in the cycle after
        switch_open = 0;
        fall_at = cycle + 2;
      end
      if (pkt == round_packet && round_kind == RoundCutOnce && pkt.granted == pkt.flits.size() - 1) begin
        tail_read_at = cycle + 1;
        port_down_at = tail_read_at + once_offset;
        // A fall in this cycle is applied now, after the checks of the cycle
        if (once_offset < 0) port_up[once_port] = 1'b0;
      end
      pkt.granted++;
      if (pkt.granted == pkt.flits.size()) own_hold[pkt.out_port][pkt.out_vc] = -1;
    end

    // Other packets holding output VCs, and stalls
    for (int p = 0; p < NumPorts; p++)
      for (int v = 0; v < NumVcs; v++) begin
        if (!ext_hold[p][v] && chance(hold_pct)) ext_hold[p][v] = 1;
        else if (ext_hold[p][v] && chance(15)) ext_hold[p][v] = 0;
      end
    if (stall_permille > 0 && urange(0, 999) < stall_permille) begin
      int v = urange(0, NumVcs - 1);
      if (chance(50)) va_stall_until[v] = cycle + urange(10, 60);
      else sa_stall_until[v] = cycle + urange(10, 60);
    end
    if (scenario == "queued" && va_stall_until[stall_vc] <= cycle && sa_stall_until[stall_vc] <= cycle && chance(5)) begin
      stall_vc = urange(0, NumVcs - 1);
      if (chance(50)) va_stall_until[stall_vc] = cycle + urange(30, 90);
      else sa_stall_until[stall_vc] = cycle + urange(30, 90);
    end
  endtask

  // RE-ROUTE ROUNDS

  // Route at this router after a re-route: arrival port and VC of the head,
  // plane and network of the route it carries
  function automatic sr_route_t reroute_of(Packet pkt, bit suspect, logic [MaxSubnets-1:0][3:0] usable,
                                           logic [MaxNetPorts-1:0] alive);
    return ref_route(NumDims, node, extent, InPort, 1'b0, pkt.header.dst, pkt.header.route.plane,
                     pkt.header.route.net, pkt.header.ordered, suspect, usable, alive, int'(pkt.in_vc[0]));
  endfunction

  function automatic void start_round();
    int unsigned base;
    Packet       pkt;
    sr_header_t  h;
    sr_route_t   cleared;
    sr_route_t   stale;
    int unsigned ahead;

    base = generated;
    case (scenario)
      "unused_port": round_kind = RoundUnused;
      "held_port": round_kind = RoundHeld;
      "cut_queue": round_kind = RoundCut;
      "retreat_epoch": round_kind = RoundRetreat;
      "cut_once": round_kind = RoundCutOnce;
      "dead_neighbor": begin
        round_kind = RoundDead;
        if (dead_plan.size() == 0) begin
          dead_plan = '{0, 1, 2, 3, 4, 5, 6, 6};
          dead_plan.shuffle();
        end
        dead_kind = dead_kind_e'(dead_plan[0] / 3);
        dead_when = dead_when_e'(dead_plan[0] % 3);
      end
      "epoch_far", "epoch_between", "epoch_active", "epoch_return": begin
        round_kind = RoundEpoch;
        case (scenario)
          "epoch_far": epoch_case = EpochFar;
          "epoch_between": epoch_case = EpochBetween;
          "epoch_active": epoch_case = EpochActive;
          default: epoch_case = EpochReturn;
        endcase
        case ((epoch_case == EpochFar) ? urange(0, 2) : (epoch_case == EpochReturn) ? 1 : urange(1, 2))
          0: epoch_when = EpochIdle;
          1: epoch_when = EpochLabeling;
          default: epoch_when = EpochDraining;
        endcase
        // A far head stays newer than target by serial arithmetic, and a return round
        // moves target on once
        case (epoch_case)
          EpochFar: epoch_apart = (epoch_when == EpochIdle) ? 0 : urange(1, 6);
          EpochReturn: epoch_apart = urange(1, 6);
          EpochBetween: epoch_apart = urange(2, 7);
          default: epoch_apart = urange(1, 7);
        endcase
      end
      default: round_kind = chance(50) ? RoundWait : RoundDecode;
    endcase
    random_own_word(own_usable, own_alive);

    // The route epoch moves on once in a wait round and twice in a retreat round, and
    // an epoch round starts with target that far after active
    ahead = (round_kind == RoundWait || (round_kind == RoundDead && dead_when != DeadInIdle)) ? 1 :
            (round_kind == RoundRetreat) ? 2 : (round_kind == RoundEpoch) ? epoch_apart : 0;
    for (int q = 1; q <= int'(NumNetPorts); q++)
      if (ref_port_exists(NumDims, node, extent, sr_port_t'(q))) neighbor_word[q-1].epoch = lookahead_epoch(ahead);
    round_lone = chance(35);

    // One packet per input VC, each with one candidate on a port of its own
    if (round_kind == RoundCut) begin
      logic [NumPorts-1:0] taken_ports;
      int                  order[$];
      taken_ports = '0;
      cut_packets.delete();
      cut_waiter = null;
      for (int v = 0; v < NumVcs; v++) order.push_back(v);
      order.shuffle();
      foreach (order[k]) begin
        int unsigned packet_base;
        packet_base = generated;
        for (int attempt = 0; attempt < 200; attempt++) begin
          sr_port_t q;
          generated = packet_base;
          pkt = new_packet(order[k]);
          h = pkt.header;
          q = h.route.cand_port[0];
          if (int'(pkt.in_vc) != order[k] || h.route.sink || h.route.cand_valid != 2'b01) continue;
          if (q == PortLocal || q == InPort || taken_ports[q] || pkt.flits.size() < 3) continue;
          packet_base = generated;
          taken_ports[q] = 1'b1;
          h.epoch = epoch;
          pkt.header = h;
          pkt.flits[0].data[HeaderWidth-1:0] = h;
            vc_q[pkt.in_vc].push_back(pkt);
          if (k == 0) cut_waiter = pkt;
          else cut_packets.push_back(pkt);
          break;
        end
        generated = packet_base;
      end
      // Too few ports for a round here: take the packets back and draw again next cycle
      if (cut_packets.size() < 2) begin
        foreach (cut_packets[i]) void'(vc_q[cut_packets[i].in_vc].pop_back());
        if (cut_waiter != null) void'(vc_q[cut_waiter.in_vc].pop_back());
        cut_packets.delete();
        cut_waiter = null;
        generated = base;
        return;
      end
      rounds_cut++;
      round_packet = cut_packets[0];
      block_port = (cut_waiter != null) ? cut_waiter.route.cand_port[0] : '0;
      record_ready_in = 1'b0;
      cut_waiting_peak = 0;
      guard_since = -1;
      return;
    end
    // Two candidates on ports of their own whose next hops go on outside idle. The
    // re-route from the word of the epoch after the fall is most often a failure, because
    // both hops of the head's plane are gone.
    if (round_kind == RoundRetreat) begin
      for (int attempt = 0; attempt < 200; attempt++) begin
        int       keep;
        sr_port_t kept;
        sr_port_t other;
        generated = base;
        pkt = new_packet(-1);
        h = pkt.header;
        if (h.route.sink || h.route.cand_valid != 2'b11 || pkt.flits.size() < 2) continue;
        keep = urange(0, 1);
        kept = h.route.cand_port[keep];
        other = h.route.cand_port[1-keep];
        if (kept == other || kept == PortLocal || other == PortLocal || kept == InPort || other == InPort) continue;
        h.epoch = epoch;
        pkt.header = h;
        pkt.flits[0].data[HeaderWidth-1:0] = h;
        if (next_route(pkt, kept, cand_out_vc(pkt, keep), neighbor_word[kept-1]).sink ||
            next_route(pkt, other, cand_out_vc(pkt, 1 - keep), neighbor_word[other-1]).sink) continue;
        run_usable = own_usable;
        run_alive = own_alive;
        clear_port(run_usable, run_alive, other);
        next_usable = run_usable;
        next_alive = run_alive;
        clear_port(next_usable, next_alive, kept);
        retreat_route = reroute_of(pkt, kept_suspect(pkt, epoch + 2'd2), next_usable, next_alive);
        retreat_port = kept;
        removed_port = other;
        retreat_epoch = epoch;
        retreat_read = chance(50);
        retreat_step = RetreatAllocate;
        switch_open = 0;
        fall_at = -1;
        once_due.delete();
        if (retreat_route.sink)
          once_due.push_back('{kind: RecordRouteFail, port: InPort, vc: pkt.in_vc, epoch: epoch + 1'b1, tag: h.tag,
                               src: h.src, dst: h.dst});
        block_port = other;
        vc_q[pkt.in_vc].push_back(pkt);
        round_packet = pkt;
        epoch_state = '{phase: EpochLabeling, active: epoch, target: epoch + 1'b1, route: epoch};
        if (retreat_read) rounds_rewind++;
        else rounds_retreat++;
        if (retreat_route.sink) rounds_retreat_sink++;
        return;
      end
      generated = base;
      return;
    end

    // Network candidates other than the arrival port. Outside idle a candidate whose
    // next-hop route fails is passed over, so those heads are not drawn here.
    if (round_kind == RoundDead) begin
      for (int attempt = 0; attempt < 200; attempt++) begin
        bit usable_hops;
        generated = base;
        pkt = new_packet(-1);
        h = pkt.header;
        if (h.route.sink || h.route.cand_valid == '0) continue;
        if (dead_kind == DeadPair && (h.route.cand_valid != 2'b11 || h.route.cand_port[0] == h.route.cand_port[1]))
          continue;
        if (dead_kind == DeadWorm && pkt.flits.size() < 8) continue;
        usable_hops = 1;
        for (int i = 0; i < 2; i++) if (h.route.cand_valid[i]) begin
          sr_port_t q = h.route.cand_port[i];
          if (q == PortLocal || q == InPort) usable_hops = 0;
          else if (dead_when != DeadInIdle && next_route(pkt, q, cand_out_vc(pkt, i), neighbor_word[q-1]).sink)
            usable_hops = 0;
        end
        if (!usable_hops) continue;
        h.epoch = epoch;
        pkt.header = h;
        pkt.flits[0].data[HeaderWidth-1:0] = h;

        dead_ports = '0;
        if (dead_kind == DeadPair) dead_ports[h.route.cand_port[urange(0, 1)]] = 1'b1;
        if (dead_kind == DeadLone)
          for (int i = 0; i < 2; i++) if (h.route.cand_valid[i]) dead_ports[h.route.cand_port[i]] = 1'b1;
        // A lone head is re-routed from the own word without its candidates' ports, under
        // the newer epoch outside idle, where the head's suspect is cleared first
        if (dead_kind == DeadLone) begin
          next_usable = own_usable;
          next_alive = own_alive;
          for (int q = 1; q <= int'(NumNetPorts); q++) if (dead_ports[q]) clear_port(next_usable, next_alive, sr_port_t'(q));
          dead_route = reroute_of(pkt, kept_suspect(pkt, (dead_when == DeadInIdle) ? epoch : epoch + 1'b1), next_usable,
                                  next_alive);
          if (dead_route.sink) continue;
        end

        vc_q[pkt.in_vc].push_back(pkt);
        round_packet = pkt;
        void'(dead_plan.pop_front());
        rounds_dead[dead_kind][dead_when]++;
        if (dead_when != DeadInIdle)
          epoch_state = '{phase: EpochLabeling, active: epoch, target: epoch + 1'b1, route: epoch};
        kill_at = -1;
        dead_from = -1;
        unblock_at = -1;
        kill_offset = urange(0, 10);
        dead_block = '0;
        if (dead_kind != DeadWorm)
          for (int i = 0; i < 2; i++) if (h.route.cand_valid[i]) dead_block[h.route.cand_port[i]] = 1'b1;
        // Now and then the port dies before the head reaches the pins
        if (dead_kind != DeadWorm && chance(20)) kill_dead_ports();
        return;
      end
      generated = base;
      return;
    end

    // One candidate on a port of its own, and at least three flits before the input link
    // can fall, so the head is sent before the output port falls
    if (round_kind == RoundCutOnce) begin
      for (int attempt = 0; attempt < 200; attempt++) begin
        generated = base;
        pkt = new_packet(-1);
        h = pkt.header;
        if (h.route.sink || h.route.cand_valid != 2'b01 || pkt.flits.size() < 4) continue;
        if (h.route.cand_port[0] == PortLocal || h.route.cand_port[0] == InPort) continue;
        h.epoch = epoch;
        pkt.header = h;
        pkt.flits[0].data[HeaderWidth-1:0] = h;
        once_poison = (once_kind == "both") ? chance(50) : (once_kind == "poison");
        once_offset = int'(urange(0, 2)) - 1;
        once_keep = urange(3, pkt.flits.size() - 1);
        once_port = h.route.cand_port[0];
        link_down_at = -1;
        tail_read_at = -1;
        port_down_at = -1;
        once_due.delete();
        once_due.push_back('{kind: RecordCut, port: once_port, vc: cand_out_vc(pkt, 0), epoch: epoch_state.active,
                             tag: h.tag, src: h.src, dst: h.dst});
        vc_q[pkt.in_vc].push_back(pkt);
        round_packet = pkt;
        rounds_once[once_poison][once_offset+1]++;
        return;
      end
      generated = base;
      return;
    end

    // Carried candidates on network ports alive in the own words of both epochs, with
    // next hops that go on, so a head honored on its carried route is allocated there.
    // The sender routed it from another word of this router, so it asks for other
    // output VCs than its re-route.
    if (round_kind == RoundEpoch) begin
      sr_epoch_state_t            state;
      sr_epoch_state_t            rerouted;
      logic [MaxSubnets-1:0][3:0] sent_usable;
      logic [MaxNetPorts-1:0]     sent_alive;
      sr_route_t                  moved;
      state = '{phase: epoch_when, active: epoch, target: epoch + sr_epoch_t'(epoch_apart), route: epoch};
      if (epoch_when == EpochDraining) state.route = state.target;
      // A stale head waits for draining, which routes with the target's own word
      rerouted = state;
      if (epoch_when == EpochLabeling) begin
        rerouted.phase = EpochDraining;
        rerouted.route = rerouted.target;
      end
      // The fall of the allocated port starts the next epoch, which is then the target
      if (epoch_case == EpochReturn) begin
        rerouted.target = rerouted.target + 1'b1;
        rerouted.route = rerouted.target;
      end
      return_port = '0;
      label_usable = own_usable;
      label_alive = own_alive;
      if (epoch_when == EpochLabeling && epoch_case != EpochReturn && chance(50))
        random_own_word(label_usable, label_alive);
      for (int attempt = 0; attempt < 400; attempt++) begin
        bit usable_hops;
        generated = base;
        pkt = new_packet(-1);
        h = pkt.header;
        case (epoch_case)
          EpochFar: h.epoch = epoch - sr_epoch_t'(chance(50) ? 9 : urange(9, 15 - epoch_apart));
          EpochBetween: h.epoch = epoch + sr_epoch_t'(urange(1, epoch_apart - 1));
          EpochReturn: h.epoch = state.target;
          default: h.epoch = epoch;
        endcase
        random_own_word(sent_usable, sent_alive);
        h.route = ref_route(NumDims, node, extent, InPort, 1'b0, h.dst, h.route.plane, h.route.net, h.ordered,
                            chance(70), sent_usable, sent_alive, int'(pkt.in_vc[0]));
        if (h.route.sink || h.route.cand_valid == '0) continue;
        // Two candidates on ports of their own, and the one allocated falls
        if (epoch_case == EpochReturn) begin
          if (h.route.cand_valid != 2'b11 || h.route.cand_port[0] == h.route.cand_port[1]) continue;
          return_port = h.route.cand_port[urange(0, 1)];
          label_usable = own_usable;
          label_alive = own_alive;
          clear_port(label_usable, label_alive, return_port);
        end
        pkt.header = h;
        pkt.route = h.route;
        pkt.sink = 1'b0;
        pkt.flits[0].data[HeaderWidth-1:0] = h;
        usable_hops = 1;
        for (int i = 0; i < 2; i++) if (h.route.cand_valid[i]) begin
          sr_port_t q = h.route.cand_port[i];
          if (q == PortLocal || q == InPort || !own_alive[q-1] || (!label_alive[q-1] && q != return_port))
            usable_hops = 0;
          else if (next_route(pkt, q, cand_out_vc(pkt, i), neighbor_word[q-1]).sink) usable_hops = 0;
        end
        if (!usable_hops) continue;
        moved = reroute_of(pkt, kept_suspect(pkt, rerouted.route), label_usable, label_alive);
        if (moved.sink || same_request(pkt, moved, h.route)) continue;

        carried_route = h.route;
        return_route = moved;
        pkt.reroute = head_epoch(h.epoch, state) == HeadStale;
        if (pkt.reroute) pkt.route = moved;
        vc_q[pkt.in_vc].push_back(pkt);
        round_packet = pkt;
        epoch_state = state;
        switch_at = (epoch_when == EpochLabeling && epoch_case != EpochReturn) ? cycle + urange(6, 24) : -1;
        grant_hold = urange(4, 24);
        uncounted_at = -1;
        fall_at = -1;
        return_at = -1;
        if (epoch_case == EpochReturn) begin
          for (int i = 0; i < 2; i++) if (h.route.cand_port[i] != return_port) block_port = h.route.cand_port[i];
          // Allocated at once, so the fall comes before the labels are stable
          grant_hold = 0;
        end
        rounds_epoch[phase_index(epoch_when)]++;
        return;
      end
      generated = base;
      return;
    end

    for (int attempt = 0; attempt < 200; attempt++) begin
      bit network_only;
      generated = base;
      pkt = new_packet(-1);
      h = pkt.header;
      if (h.route.sink || h.route.cand_valid == '0) continue;
      network_only = 1;
      for (int i = 0; i < 2; i++)
        if (h.route.cand_valid[i] && (h.route.cand_port[i] == PortLocal || h.route.cand_port[i] == InPort))
          network_only = 0;

      if (round_kind == RoundUnused || round_kind == RoundHeld) begin
        if (!network_only) continue;
        h.epoch = epoch;
        pkt.header = h;
        pkt.flits[0].data[HeaderWidth-1:0] = h;
        if (round_kind == RoundUnused) begin
          // The re-route must give the carried route back, so every request
          // before the ports come into use is one the head should not make
          if (reroute_of(pkt, h.route.suspect, own_usable, own_alive) != h.route) continue;
          rounds_unused++;
          round_unused = '0;
          for (int i = 0; i < 2; i++) if (h.route.cand_valid[i]) begin
            sr_port_t    q = h.route.cand_port[i];
            sr_sb_word_t zero_word;
            round_unused[q] = 1'b1;
            round_word[q-1] = random_neighbor_word(0);
            port_up[q] = 1'b0;
            neighbor_word[q-1] = '0;
            zero_word = '0;
            if (i == 0 && ref_route(NumDims, ref_step(node, q), extent, ref_reverse(q), 1'b0, h.dst, h.route.plane,
                                    h.route.net, h.ordered, h.route.suspect, zero_word.usable, zero_word.alive,
                                    int'(cand_out_vc(pkt, 0) & 2'b01))
                != ref_route(NumDims, ref_step(node, q), extent, ref_reverse(q), 1'b0, h.dst, h.route.plane,
                             h.route.net, h.ordered, h.route.suspect, round_word[q-1].usable,
                             round_word[q-1].alive, int'(cand_out_vc(pkt, 0) & 2'b01)))
              rounds_zero_differs++;
          end
          rise_delay = urange(1, 20);
          rise_at = -1;
        end else begin
          int held_index;
          if (round_lone && h.route.cand_valid != 2'b01) continue;
          if (!round_lone && (h.route.cand_valid != 2'b11 || h.route.cand_port[0] == h.route.cand_port[1])) continue;
          // Equal pairs are rarer, so most plain pairs are passed over
          if (!round_lone && !h.route.equal && attempt < 150 && chance(70)) continue;
          held_index = (!round_lone && h.route.equal) ? urange(0, 1) : 0;
          held_port_now = h.route.cand_port[held_index];
          ovc_free_in[held_port_now] = '0;
          ovc_credit_in[held_port_now] = '0;
          hold_cycles = urange(6, 25);
          if (round_lone) rounds_held_lone++;
          else rounds_held_pair++;
        end
        vc_q[pkt.in_vc].push_back(pkt);
        round_packet = pkt;
        return;
      end

      if (round_kind == RoundWait) begin
        // Own word of the new epoch, with the candidate ports down
        if (h.route.cand_port[0] == PortLocal || h.route.cand_port[0] == InPort) continue;
        if (h.route.cand_valid[1] && h.route.cand_port[1] == InPort) continue;
        h.epoch = epoch;
        random_own_word(next_usable, next_alive);
        for (int i = 0; i < 2; i++) if (h.route.cand_valid[i]) begin
          sr_port_t q = h.route.cand_port[i];
          next_alive[q-1] = 1'b0;
          for (int sub = 0; sub < int'(2 * (NumDims - 1)); sub++) begin
            int b = ref_usable_bit(NumDims, sub / 2, q);
            if (b >= 0) next_usable[sub][b] = 1'b0;
          end
        end
      end else begin
        h.epoch = epoch - sr_epoch_t'(urange(1, 7));
        next_usable = own_usable;
        next_alive = own_alive;
      end

      pkt.header = h;
      pkt.flits[0].data[HeaderWidth-1:0] = h;
      cleared = reroute_of(pkt, kept_suspect(pkt, (round_kind == RoundWait) ? epoch + 1'b1 : epoch), next_usable,
                           next_alive);
      if (cleared.sink) continue;
      stale = reroute_of(pkt, 1'b1, next_usable, next_alive);

      pkt.route = cleared;
      pkt.reroute = 1;
      if (stale != cleared) rounds_stale_differs++;
      if (stale.sink) rounds_stale_fails++;
      vc_q[pkt.in_vc].push_back(pkt);
      round_packet = pkt;
      if (round_kind == RoundWait) begin
        rounds_wait++;
        epoch_state = '{phase: EpochLabeling, active: epoch, target: epoch + 1'b1, route: epoch};
        for (int i = 0; i < 2; i++) if (h.route.cand_valid[i]) port_up[h.route.cand_port[i]] = 1'b0;
        switch_at = cycle + urange(6, 24);
      end else begin
        rounds_decode++;
      end
      return;
    end
    generated = base;
  endfunction

  task automatic step_retreat();
    Packet pkt;
    pkt = round_packet;
    case (retreat_step)
      RetreatAllocate:
        if (pkt.va_done && pkt.va_visible <= cycle) begin
          block_port = '0;
          step_at = cycle + urange(2, 8);
          retreat_step = RetreatDrain;
        end
      RetreatDrain:
        if (cycle >= step_at) begin
          epoch_state.phase = EpochDraining;
          epoch_state.route = epoch_state.target;
          own_usable = run_usable;
          own_alive = run_alive;
          step_at = cycle + urange(1, 4);
          retreat_step = RetreatRun;
        end
      RetreatRun:
        if (cycle >= step_at) begin
          check_soft(drain == '0, "allocated head counted for the drain",
                     $sformatf("drain bits %b while packet %0d holds its output VC", drain, pkt.id));
          epoch_state = '{phase: EpochIdle, active: epoch_state.target, target: epoch_state.target,
                          route: epoch_state.target};
          if (retreat_read) switch_open = 1;
          else fall_at = cycle + urange(1, 10);
          retreat_step = RetreatRunning;
        end
      RetreatRunning:
        // The fall is a local trigger, and the own word drops the port
        if (fall_at >= 0 && cycle >= fall_at) begin
          port_up[retreat_port] = 1'b0;
          epoch_state = '{phase: EpochLabeling, active: epoch_state.active, target: epoch_state.active + 1'b1,
                          route: epoch_state.active};
          own_usable = next_usable;
          own_alive = next_alive;
          switch_at = cycle + urange(6, 24);
          retreat_step = RetreatFallen;
        end
      RetreatFallen: begin
        // Waiting again from this cycle on, with the route of its re-route still to come
        pkt.va_done = 0;
        pkt.va_visible = -1;
        own_hold[retreat_port][pkt.out_vc] = -1;
        pkt.granted = 0;
        if (pkt.read > 0) begin
          pkt.read = 0;
          seq_read[pkt.in_vc][pkt.seq_base] = -1;
        end
        pkt.route = retreat_route;
        pkt.reroute = 1;
        pkt.hop_known = 0;
        // A failed re-route sinks the packet whole at a cycle the pins do not show
        if (retreat_route.sink) begin
          pkt.sink = 1;
          pkt.decode_at = -1;
          for (int i = 0; i < int'(pkt.sent); i++) seq_sink[pkt.in_vc][pkt.seq_base + i] = 1;
        end
        retreat_step = RetreatWaiting;
      end
      RetreatWaiting:
        if (cycle >= switch_at) begin
          check_soft(drain[pkt.in_vc], "returned head not counted for the drain",
                     $sformatf("%s: packet %0d of epoch %0d waits again while labeling epoch %0d, drain bit low",
                               vc_text(pkt.in_vc), pkt.id, retreat_epoch, epoch_state.target));
          epoch_state.phase = EpochDraining;
          epoch_state.route = epoch_state.target;
          retreat_step = RetreatRerouted;
        end
      default: ;
    endcase
  endtask

  // The own word drops the round's ports, and in a round that says so the router enters
  // draining with that word
  function automatic void kill_dead_ports();
    Packet pkt;
    pkt = round_packet;
    for (int q = 1; q <= int'(NumNetPorts); q++) if (dead_ports[q]) clear_port(own_usable, own_alive, sr_port_t'(q));
    if (dead_when == DeadAtDrain) begin
      epoch_state.phase = EpochDraining;
      epoch_state.route = epoch_state.target;
    end
    if (dead_when == DeadInLabeling) switch_at = cycle + urange(4, 20);
    kill_at = cycle;
    dead_from = cycle + 1;
    if (dead_kind == DeadWorm) begin
      if (pkt.read + 1 < pkt.flits.size()) dead_worm_left++;
    end else if (pkt.first_va >= 0) begin
      dead_asked++;
    end else begin
      dead_unasked++;
    end
  endfunction

  function automatic void check_dead_counted();
    Packet pkt;
    pkt = round_packet;
    if (dead_kind == DeadWorm || pkt.va_done || pkt.head_arrive < 0 || cycle < pkt.head_arrive + 4) return;
    check_soft(drain[pkt.in_vc], "old-epoch head not counted",
               $sformatf("%s: packet %0d of epoch %0d waits while the router labels epoch %0d, drain bit low",
                         vc_text(pkt.in_vc), pkt.id, pkt.header.epoch, epoch_state.target));
  endfunction

  task automatic step_dead();
    Packet pkt;
    pkt = round_packet;

    // A head's ports die some cycles after it reaches the pins, a worm's port once it holds its output VC
    if (dead_from < 0) begin
      if (kill_at < 0 && dead_kind != DeadWorm && pkt.head_arrive >= 0) kill_at = pkt.head_arrive + kill_offset;
      if (kill_at < 0 && dead_kind == DeadWorm && pkt.va_done && pkt.va_visible <= cycle) begin
        dead_ports[pkt.out_port] = 1'b1;
        kill_at = cycle + urange(0, 2);
      end
      if (kill_at >= 0 && cycle >= kill_at) begin
        if (dead_when == DeadAtDrain) check_dead_counted();
        kill_dead_ports();
      end
      return;
    end

    // Labels stable
    if (dead_when == DeadInLabeling && epoch_state.phase == EpochLabeling && cycle >= switch_at) begin
      check_dead_counted();
      epoch_state.phase = EpochDraining;
      epoch_state.route = epoch_state.target;
    end

    if (dead_kind == DeadPair && unblock_at < 0) unblock_at = cycle + urange(0, 4);
    if (dead_kind == DeadLone || (unblock_at >= 0 && cycle >= unblock_at)) dead_block = '0;

    // Every candidate of a lone head is down, so it is re-routed once the phase allows
    if (dead_kind == DeadLone && !pkt.reroute && epoch_state.phase != EpochLabeling) begin
      pkt.route = dead_route;
      pkt.reroute = 1;
      pkt.hop_known = 0;
    end
  endtask

  task automatic step_once();
    Packet pkt;
    pkt = round_packet;

    // The input link falls before the tail arrives, and a poisoned tail takes its place
    if (once_poison && link_down_at < 0 && pkt.sent >= once_keep) begin
      sr_flit_t poisoned;
      link_down_at = cycle;
      link_up = 1'b0;
      up_since = -1;
      while (pkt.flits.size() > pkt.sent) void'(pkt.flits.pop_back());
      poisoned = '0;
      poisoned.valid = 1'b1;
      poisoned.vc = pkt.in_vc;
      poisoned.tail = 1'b1;
      poisoned.poison = 1'b1;
      pkt.flits.push_back(poisoned);
      pkt.sent = pkt.flits.size();
      pkt.last_arrive = cycle;
      pkt.cut_short = 1;
      once_due.push_back('{kind: RecordTruncation, port: InPort, vc: pkt.in_vc, epoch: epoch_state.active,
                           tag: pkt.header.tag, src: pkt.header.src, dst: pkt.header.dst});
    end

    // The link partner forgets what it sent, and no credit of it comes back
    if (link_down_at >= 0 && cycle == link_down_at + 1) begin
      for (int v = 0; v < NumVcs; v++) begin
        credits[v] = seq_sink[v].size();
        pin_count[v] = 0;
        out_count[v] = 0;
        init_taken[v] = 0;
        first_arrive[v] = -1;
      end
      pool_taken = 0;
      pool_maybe_at = -1;
      pool_sure_at = -1;
      credit_line.delete();
    end

    if (port_down_at >= 0 && cycle == port_down_at) port_up[once_port] = 1'b0;
  endtask

  // Every record of a cut-once or retreat round is one the packet is due, and none comes twice
  task automatic check_once_records();
    int found;
    if ((scenario != "cut_once" && scenario != "retreat_epoch") || !record_out.valid || !record_ready_in) return;
    found = -1;
    foreach (once_due[i]) if (found < 0 && once_due[i] == record_out.record) found = i;
    check(found >= 0, $sformatf("record kind %0d port %0d vc %0d tag %h offered, but the packet is due no such record (%0d left, tail read at %0d, port %0d down at %0d, input link down at %0d)",
                                record_out.record.kind, record_out.record.port, record_out.record.vc,
                                record_out.record.tag, once_due.size(), tail_read_at, once_port, port_down_at,
                                link_down_at));
    once_due.delete(found);
    once_records++;
  endtask

  // Runs at the start of a cycle, before the inputs are driven
  task automatic step_round();
    if (round_packet == null) begin
      if (generated < packets_total) start_round();
      return;
    end

    if (round_kind == RoundRetreat) step_retreat();
    if (round_kind == RoundCutOnce) step_once();
    if (round_kind == RoundDead) step_dead();

    // Unused round: the neighbors' labels become stable and the ports come into use
    if (round_kind == RoundUnused && rise_at < 0 && round_packet.head_arrive >= 0 &&
        cycle >= round_packet.head_arrive + rise_delay) begin
      rise_at = cycle;
      for (int q = 1; q <= int'(NumNetPorts); q++) if (round_unused[q]) begin
        port_up[q] = 1'b1;
        neighbor_word[q-1] = round_word[q-1];
      end
    end

    // Cut round: a port falls in the cycle after its tail was read, and the records
    // are taken from a dozen cycles after the guard rose
    if (round_kind == RoundCut) begin
      bit all_cut;
      if (down_next != '0) port_up[down_next] = 1'b0;
      down_next = '0;
      if (guard_since < 0 && cut_waiting(cycle - 2) >= 2) guard_since = cycle;
      all_cut = 1;
      foreach (cut_packets[i]) if (cut_packets[i].read < cut_packets[i].flits.size()) all_cut = 0;
      if (!record_ready_in && ((guard_since >= 0 && cycle >= guard_since + 12) || (all_cut && (cut_due.size() == 0 || cycle > 4 + cut_due[cut_due.size() - 1].queued)))) begin
        record_ready_in = 1'b1;
        block_port = '0;
      end
    end

    // Held round: a lone candidate's records are all taken after a while
    if (round_kind == RoundHeld && round_lone && held_port_now != '0 && round_packet.first_va >= 0 &&
        cycle >= round_packet.first_va + hold_cycles) begin
      ovc_free_in[held_port_now] = '1;
      ovc_credit_in[held_port_now] = '1;
      held_port_now = '0;
    end

    // Labels stable: route with the new epoch's own word
    if (round_kind == RoundWait && epoch_state.phase == EpochLabeling && cycle >= switch_at &&
        round_packet.head_arrive >= 0 && cycle >= round_packet.head_arrive + 4) begin
      switch_at = cycle;
      check_soft(drain[round_packet.in_vc], "old-epoch head not counted",
                 $sformatf("%s: packet %0d of epoch %0d held while labeling epoch %0d, drain bit low", vc_text(round_packet.in_vc),
                           round_packet.id, round_packet.header.epoch, epoch_state.target));
      epoch_state.phase = EpochDraining;
      epoch_state.route = epoch_state.target;
      own_usable = next_usable;
      own_alive = next_alive;
    end

    // Return round: the allocated port falls, which starts the next epoch and drops the
    // port from the own word, and the head waits again in the cycle after
    if (round_kind == RoundEpoch && epoch_case == EpochReturn) begin
      Packet pkt;
      pkt = round_packet;
      if (fall_at < 0 && pkt.va_done && pkt.va_visible <= cycle) fall_at = cycle + urange(1, 8);
      if (fall_at >= 0 && cycle == fall_at) begin
        port_up[return_port] = 1'b0;
        epoch_state.target = epoch_state.target + 1'b1;
        own_usable = label_usable;
        own_alive = label_alive;
        switch_at = cycle + urange(6, 24);
      end
      if (fall_at >= 0 && cycle == fall_at + 1) begin
        pkt.va_done = 0;
        pkt.va_visible = -1;
        own_hold[pkt.out_port][pkt.out_vc] = -1;
        pkt.granted = 0;
        pkt.first_va = -1;
        pkt.reroute = head_epoch(pkt.header.epoch, epoch_state) == HeadStale;
        if (pkt.reroute) pkt.route = return_route;
        pkt.hop_known = 0;
        block_port = '0;
        return_at = cycle;
      end
    end

    // Labels stable: an epoch round drains with the own word of the target
    if (round_kind == RoundEpoch && epoch_state.phase == EpochLabeling && switch_at >= 0 && cycle >= switch_at &&
        round_packet.head_arrive >= 0 && cycle >= round_packet.head_arrive + 4) begin
      switch_at = cycle;
      epoch_state.phase = EpochDraining;
      epoch_state.route = epoch_state.target;
      own_usable = label_usable;
      own_alive = label_alive;
    end

    if (round_kind == RoundDead && (dead_from < 0 || epoch_state.phase == EpochLabeling)) return;
    if (round_kind == RoundEpoch && epoch_state.phase == EpochLabeling) return;
    if (!drained() || cut_due.size() > 0) return;
    if (round_kind == RoundCutOnce) begin
      if (tail_read_at < 0 || cycle < tail_read_at + 16 || cycle <= port_down_at) return;
      foreach (once_due[i])
        check(0, $sformatf("packet %0d: no record kind %0d port %0d vc %0d (tail%s read at %0d, port %0d down at %0d)",
                           round_packet.id, once_due[i].kind, once_due[i].port, once_due[i].vc,
                           once_poison ? " poisoned" : "", tail_read_at, once_port, port_down_at));
      if (!link_up) begin
        link_up = 1'b1;
        up_since = cycle;
      end
    end
    if (round_kind == RoundRetreat)
      foreach (once_due[i])
        check(0, $sformatf("packet %0d: no routing-failure record after its re-route", round_packet.id));
    check_soft(drain == '0, "old-epoch head counted after its re-route",
               $sformatf("drain bits %b after packet %0d left", drain, round_packet.id));
    epoch = epoch_state.target;
    epoch_state = '{phase: EpochIdle, active: epoch, target: epoch, route: epoch};
    for (int q = 1; q <= int'(NumNetPorts); q++) port_up[q] = ref_port_exists(NumDims, node, extent, sr_port_t'(q));
    if (round_kind == RoundHeld && !round_lone && round_packet.out_port != held_port_now) rounds_left_other++;
    if (round_kind == RoundCut) begin
      if (guard_since >= 0) rounds_guard++;
      if (cut_waiting_peak >= 3) rounds_guard_three++;
      if (cut_waiting_peak >= 4) rounds_guard_full++;
      record_ready_in = 1'b1;
      block_port = '0;
      cut_packets.delete();
      cut_waiter = null;
    end
    ovc_free_in = '1;
    ovc_credit_in = '1;
    held_port_now = '0;
    dead_ports = '0;
    dead_block = '0;
    round_packet = null;
  endtask

  // EPOCH ROUND DRAIN

  // Outside idle the head counts for the drain from its write until it is allocated or
  // re-routed. A re-route is applied at the earliest three cycles before the first VC
  // request after it, and the drain bit may follow a grant or a re-route by two cycles.
  task automatic check_epoch_drain();
    Packet pkt;
    bit    counted;
    pkt = round_packet;
    if (round_kind != RoundEpoch || pkt == null || pkt.head_arrive < 0 || epoch_state.phase == EpochIdle) return;
    counted = drain[pkt.in_vc];

    // A head of the target epoch never counts, and counts again from its return to waiting
    if (epoch_case == EpochReturn && (fall_at < 0 || cycle < fall_at + 4)) begin
      if (fall_at < 0 || cycle < fall_at)
        check(!counted, $sformatf("[current_counted] %s: packet %0d of target epoch %0d counts for the drain (active %0d)",
                                  vc_text(pkt.in_vc), pkt.id, pkt.header.epoch, epoch_state.active));
      return;
    end
    if (cycle < pkt.head_arrive + 4) return;
    if (counted) epoch_counted++;

    if (!pkt.reroute) begin
      if (!pkt.va_done)
        check(counted, $sformatf("[old_uncounted] %s: packet %0d of epoch %0d waits unallocated under active %0d and target %0d in %s, drain bit low",
                                 vc_text(pkt.in_vc), pkt.id, pkt.header.epoch, epoch_state.active, epoch_state.target,
                                 epoch_state.phase.name()));
      else if (cycle >= pkt.va_visible + 2)
        check(!counted, $sformatf("[allocated_counted] %s: packet %0d was allocated at %0d and still counts for the drain",
                                  vc_text(pkt.in_vc), pkt.id, pkt.va_visible));
      return;
    end

    if (pkt.first_va < 0) begin
      check(counted || epoch_state.phase != EpochLabeling,
            $sformatf("[stale_uncounted] %s: packet %0d of epoch %0d waits for its re-route while the router labels (active %0d, target %0d), drain bit low",
                      vc_text(pkt.in_vc), pkt.id, pkt.header.epoch, epoch_state.active, epoch_state.target));
      if (!counted && uncounted_at < 0) uncounted_at = cycle;
      return;
    end
    if (pkt.first_va == cycle)
      check(uncounted_at < 0 || uncounted_at >= cycle - 2,
            $sformatf("[stale_uncounted] %s: packet %0d of epoch %0d raised its first VC request after its re-route at %0d, but its drain bit was low at %0d in draining (active %0d, target %0d)",
                      vc_text(pkt.in_vc), pkt.id, pkt.header.epoch, cycle, uncounted_at, epoch_state.active,
                      epoch_state.target));
    if (cycle >= pkt.first_va + 2)
      check(!counted, $sformatf("[rerouted_counted] %s: packet %0d was re-routed before its VC request at %0d and still counts for the drain",
                                vc_text(pkt.in_vc), pkt.id, pkt.first_va));
  endtask

  // RESET AND LINK

  task automatic check_quiet();
    check(!credit_out.valid && credit_out.init == '0, "credit or credit-init driven during reset");
  endtask

  task automatic apply_reset(int unsigned length);
    #1 rst_ni = 1'b0;
    for (int i = 0; i < int'(length); i++) begin
      @(negedge clk_i);
      tick();
      va_grant = '0;
      st_grant = '0;
      flit_in = '0;
      link_hist.push_back(link_up);
      #1 check_quiet();
    end
    #2 rst_ni = 1'b1;
    clear_link_state(1'b1);
    up_since = link_up ? cycle + 1 : -1;
  endtask

  function automatic bit drained();
    for (int v = 0; v < NumVcs; v++) begin
      foreach (vc_q[v][i]) if (!vc_q[v][i].sink || vc_q[v][i].sent != vc_q[v][i].flits.size()) return 0;
      if (credits[v] != seq_sink[v].size()) return 0;
    end
    return 1;
  endfunction

  function automatic void final_checks();
    for (int v = 0; v < NumVcs; v++) begin
      check(credits[v] == seq_sink[v].size(), $sformatf("%s: %0d credits returned for %0d flits", vc_text(v),
                                                     credits[v], seq_sink[v].size()));
      check(out_count[v] == 0, $sformatf("%s: link partner still counts %0d flits out", vc_text(v), out_count[v]));
    end
  endfunction

  // TRACE

  task automatic trace_cycle();
    string line;
    if (cycle < trace_from || cycle > trace_to) return;
    line = $sformatf("%0d in %s%0d%s%s", cycle, flit_in.valid ? "v" : "-", flit_in.vc, flit_in.head ? "h" : "",
                     flit_in.tail ? "t" : "");
    for (int v = 0; v < NumVcs; v++)
      line = {line, $sformatf(" | vc%0d va %0d%s sa %0d%s%0d g %0d", v, va_req[v].valid, va_req[v].valid ?
              $sformatf("(%0d,%0d)", va_req[v].cand_port[0], va_req[v].cand_port[1]) : "", sa_req[v].valid,
              sa_req[v].spec ? "s" : "n", sa_req[v].port, va_grant[v].valid)};
    line = {line, $sformatf(" | st %0d vc%0d p%0d | cr %0d vc%0d init %b | rec %0d p%0d rdy %0d | up %b", st_grant.valid,
                            st_grant.vc, st_grant.port, credit_out.valid, credit_out.vc, credit_out.init, record_out.valid,
                            record_out.record.port, record_ready_in, port_up)};
    $display("%s", line);
  endtask

  // MAIN

  initial begin : main
    int unsigned drain_start;

    start_test(80000, seed);
    if (!$value$plusargs("trace_from=%d", trace_from)) trace_from = -1;
    if (!$value$plusargs("trace_to=%d", trace_to)) trace_to = -1;
    setup_scenario();
    randomize_environment();
    $display("%s: node %0d.%0d.%0d.%0d of extent %0d.%0d.%0d.%0d", test_name, node[0], node[1], node[2], node[3],
             extent[0], extent[1], extent[2], extent[3]);
    bypass_heads = 0;
    bypass_late = 0;
    heads_predicted = 0;
    heads_undecided = 0;
    heads_behind_sink = 0;
    heads_onward = 0;
    heads_epoch_apart = 0;
    heads_word_moved = 0;
    heads_word_fresh = 0;
    peak_fill = 0;
    flits_read = 0;
    flits_sunk = 0;
    generated = 0;
    stall_vc = 0;
    round_packet = null;
    rounds_wait = 0;
    rounds_decode = 0;
    rounds_stale_differs = 0;
    rounds_stale_fails = 0;
    rounds_unused = 0;
    rounds_zero_differs = 0;
    rounds_held_pair = 0;
    rounds_held_lone = 0;
    rounds_left_other = 0;
    rounds_pref_moved = 0;
    rise_at = -1;
    held_port_now = '0;
    block_port = '0;
    down_next = '0;
    record_before = '0;
    record_ready_before = 1'b1;
    rounds_cut = 0;
    rounds_guard = 0;
    rounds_guard_three = 0;
    rounds_guard_full = 0;
    cut_records_taken = 0;
    guard_stalls = 0;
    guard_passed = '{default: 0};
    guard_passed_queued = 0;
    cut_waiting_peak = 0;
    rounds_retreat = 0;
    rounds_rewind = 0;
    rounds_retreat_sink = 0;
    switch_open = 0;
    retreat_step = RetreatAllocate;
    once_records = 0;
    rounds_once = '{default: '{default: 0}};
    dead_ports = '0;
    dead_block = '0;
    kill_at = -1;
    dead_from = -1;
    rounds_dead = '{default: '{default: 0}};
    dead_asked = 0;
    dead_unasked = 0;
    dead_worm_left = 0;
    dead_requests = 0;
    rounds_epoch = '{default: 0};
    epoch_counted = 0;
    uncounted_at = -1;
    if (!$value$plusargs("once_kind=%s", once_kind)) once_kind = "both";
    tail_read_at = -1;
    port_down_at = -1;
    link_down_at = -1;
    ovc_free_in = '1;
    ovc_credit_in = '1;
    record_ready_in = 1'b1;
    up_since = -1;
    link_up = (link_wait == 0);
    va_grant = '0;
    st_grant = '0;
    flit_in = '0;
    clear_link_state(1'b1);

    @(negedge clk_i);
    apply_reset(urange(2, 6));
    last_progress = cycle;
    drain_start = 0;

    forever begin
      @(negedge clk_i);
      tick();

      // Link comes up after the wait
      if (!link_up && link_wait > 0 && rst_ni) begin
        link_wait--;
        if (link_wait == 0) begin
          link_up = 1'b1;
          up_since = cycle;
        end
      end

      word_before = neighbor_word;
      if (!round_scenario() && rst_ni) move_neighbor_words();
      if (round_scenario() && rst_ni && (link_up || scenario == "cut_once")) step_round();
      drive_inputs();
      link_hist.push_back(link_up);
      #1;
      trace_cycle();
      check_credits();
      classify_head();
      check_read();
      check_cut_records();
      check_once_records();
      check_requests();
      check_epoch_drain();
      check_cut_guard();
      decide_grants();
      begin
        bit over;
        over = 0;
        for (int v = 0; v < NumVcs; v++) over |= pin_count[v] > int'(Reserved);
        over_two_hist.push_back(over);
      end
      if (over_two_hist.size() > 8) void'(over_two_hist.pop_front());
      if (link_hist.size() > 8) void'(link_hist.pop_front());

      if (cycle - last_progress > 3000 && !drained())
        fail($sformatf("no flit read and no credit returned for 3000 cycles"));

      // Reset in mid-traffic
      if (resets_left > 0 && generated > packets_total * (4 - resets_left) / 4 && chance(2)) begin
        resets_left--;
        $display("%s: reset at cycle %0d", test_name, cycle);
        apply_reset(urange(1, 4));
        send_pct = 100;
        credit_delay = 0;
        last_progress = cycle;
        continue;
      end

      // End of traffic
      if (generated >= packets_total && unsent_packets() == 0) begin
        if (drain_start == 0) begin
          drain_start = cycle;
          va_pct = 100;
          sa_pct = 100;
          hold_pct = 0;
          stall_permille = 0;
          for (int p = 0; p < NumPorts; p++) for (int v = 0; v < NumVcs; v++) ext_hold[p][v] = 0;
        end
        if (drained() && cycle - last_progress > credit_delay + 2 && cycle - drain_start > credit_delay + 4 &&
            ((scenario != "retreat_epoch" && scenario != "cut_once") || (round_packet == null && link_up))) begin
          final_checks();
          if (flaps_left > 0) begin
            // Link drop while idle, then traffic again after it comes back
            flaps_left--;
            link_up = 1'b0;
            link_wait = urange(3, 30);
            clear_link_state(1'b0);
            up_since = -1;
            packets_total = generated + 150;
            drain_start = 0;
            last_progress = cycle;
            continue;
          end
          $display("%s: %0d flits read, %0d sunk, %0d bypass heads, peak fill %0d", test_name, flits_read, flits_sunk,
                   bypass_heads, peak_fill);
          $display("%s: %0d heads decoded at the predicted cycle, %0d bypass heads among them decoded late",
                   test_name, heads_predicted, bypass_late);
          $display("%s: %0d heads with the decode cycle undecided, %0d of them waiting behind a sink drop",
                   test_name, heads_undecided, heads_behind_sink);
          $display("%s: %0d heads forwarded on network ports, %0d with an epoch other than the route epoch, %0d whose lookahead word changed before the read, %0d whose word was new in the cycle of the next-hop route",
                   test_name, heads_onward, heads_epoch_apart, heads_word_moved, heads_word_fresh);
          // A node in a corner forwards few heads, and then the counts are left unchecked
          if (heads_onward >= 20) begin
            check(heads_epoch_apart > 0, "no head was forwarded with an epoch other than the route epoch");
            if (!round_scenario())
              check(heads_word_moved > 0 && heads_word_fresh > 0,
                    "no lookahead word changed between the next-hop route and the read, or in the cycle of the next-hop route");
          end
          if (scenario == "full") check(peak_fill >= int'(Cfg.BufDepth) - 4, "the buffer was never nearly full");
          check(flits_read > 0, "no flit was forwarded");
          if (!round_scenario()) check(heads_predicted > 0, "the decode order model predicted no head");
          else if (scenario == "reroute_suspect") begin
            $display("%s: %0d heads re-routed after a wait, %0d at decode, %0d where a kept suspect changes the route, %0d where it fails",
                     test_name, rounds_wait, rounds_decode, rounds_stale_differs, rounds_stale_fails);
            check(rounds_wait >= 40 && rounds_decode >= 40 && rounds_stale_differs >= 60 && rounds_stale_fails >= 10,
                  "too few re-route rounds of each kind");
          end else if (scenario == "cut_queue") begin
            $display("%s: %0d cut rounds, %0d reached the guard, %0d with three and %0d with four records waiting, %0d cut records taken, %0d VC cycles held back by the guard",
                     test_name, rounds_cut, rounds_guard, rounds_guard_three, rounds_guard_full, cut_records_taken,
                     guard_stalls);
            $display("%s: switch requests past the guard with 2, 3 and 4 records waiting: %0d, %0d, %0d, %0d of them with two waiting besides the one on offer",
                     test_name, guard_passed[2], guard_passed[3], guard_passed[4], guard_passed_queued);
            check(rounds_cut >= 30 && rounds_guard >= 20 && guard_stalls > 0, "[guard_reach] too few cut rounds that reached the guard");
          end else if (scenario == "retreat_epoch") begin
            $display("%s: %0d heads back to waiting before their read and %0d after an unsent read, %0d of them sunk by a failed re-route",
                     test_name, rounds_retreat, rounds_rewind, rounds_retreat_sink);
            check(rounds_retreat >= 20 && rounds_rewind >= 20, "too few retreat rounds of each kind");
          end else if (scenario == "cut_once") begin
            $display("%s: %0d records taken; cut rounds by port fall one cycle before, in and after the tail read: real tail %0d %0d %0d, poisoned tail %0d %0d %0d",
                     test_name, once_records, rounds_once[0][0], rounds_once[0][1], rounds_once[0][2],
                     rounds_once[1][0], rounds_once[1][1], rounds_once[1][2]);
            foreach (rounds_once[i, j])
              if (once_kind == "both" || (i == 1) == (once_kind == "poison"))
                check(rounds_once[i][j] >= 5, "too few cut-once rounds of each kind");
          end else if (scenario == "dead_neighbor") begin
            $display("%s: dead rounds in idle, at the entry to draining and while labeling: pair %0d %0d %0d, lone %0d %0d %0d, worm %0d",
                     test_name, rounds_dead[DeadPair][DeadInIdle], rounds_dead[DeadPair][DeadAtDrain],
                     rounds_dead[DeadPair][DeadInLabeling], rounds_dead[DeadLone][DeadInIdle],
                     rounds_dead[DeadLone][DeadAtDrain], rounds_dead[DeadLone][DeadInLabeling],
                     rounds_dead[DeadWorm][DeadInIdle]);
            $display("%s: %0d heads asked for the port before it died, %0d did not, %0d worms read flits after the death, %0d VC requests that left out a dead candidate",
                     test_name, dead_asked, dead_unasked, dead_worm_left, dead_requests);
            foreach (rounds_dead[k, w])
              if (k != DeadWorm) check(rounds_dead[k][w] >= 5, "too few dead rounds of each kind");
            check(rounds_dead[DeadWorm][DeadInIdle] >= 20 && dead_worm_left >= 15 && dead_asked >= 20 && dead_unasked >= 10 &&
                  dead_requests >= 20, "too few dead rounds of each kind");
          end else if (epoch_scenario()) begin
            $display("%s: epoch rounds with the head arriving in idle, labeling and draining: %0d %0d %0d, %0d cycles in which it counted for the drain",
                     test_name, rounds_epoch[0], rounds_epoch[1], rounds_epoch[2], epoch_counted);
            check(rounds_epoch[1] >= 20 && (epoch_case == EpochReturn || rounds_epoch[2] >= 20) &&
                  (epoch_case != EpochFar || rounds_epoch[0] >= 20) && epoch_counted >= 100,
                  "too few epoch rounds of each kind");
          end else if (scenario == "unused_port") begin
            $display("%s: %0d heads decoded with every candidate port out of use, %0d where the zero word gives another next-hop route",
                     test_name, rounds_unused, rounds_zero_differs);
            check(rounds_unused >= 100 && rounds_zero_differs >= 50, "too few unused rounds where the word matters");
          end else begin
            $display("%s: %0d heads with a held and a free candidate, %0d left on the free one, %0d equal heads moved off a held preference, %0d lone heads on a held port",
                     test_name, rounds_held_pair, rounds_left_other, rounds_pref_moved, rounds_held_lone);
            // Equal heads arrive mostly on the last plane's ports, so an x port sees few
            check(rounds_held_pair >= 40 && rounds_held_lone >= 20 && rounds_pref_moved >= 1, "too few held rounds of each kind");
          end
          if (scenario == "sink") check(flits_sunk > 0, "no flit was sunk");
          if (scenario == "timing") check(bypass_heads > 20, "too few heads found their VC empty");
          finish_test();
        end
        if (cycle - drain_start > 2000) fail("traffic did not drain within 2000 cycles");
      end
    end
  end

endmodule
