module tb_label_mesh
  import sr_pkg::*;
  import sr_ref_pkg::*;
  import sr_unit_pkg::*;
#(
    parameter int unsigned NumDims = 3,
    parameter int unsigned SizeX   = 4,
    parameter int unsigned SizeY   = 4,
    parameter int unsigned SizeZ   = 4,
    parameter int unsigned SizeW   = 1
);

  localparam sr_cfg_t Cfg = (NumDims == 4) ? SrCfg4d : SrCfg3d;
  localparam int unsigned NumNetPorts = 2 * NumDims;
  localparam int unsigned NumPorts = NumNetPorts + 1;
  localparam int unsigned NumSubnets = 2 * (NumDims - 1);
  localparam int unsigned NumNodes = SizeX * SizeY * SizeZ * SizeW;
  localparam int Latency = Cfg.LinkLatency;
  localparam int Refresh = Cfg.RefreshPeriod;
  localparam int Depth = Cfg.RecordDepth;
  localparam int MaxSkew = 12;
  localparam longint RunBound = 3000;  // requirement: new epoch run within 3,000 cycles of a link change
  // The specification gives no latency from a received word to its use as a lookahead word, so
  // the bench allows this many cycles after the cycle the word is judged in
  localparam int TakeCycles = 3;
  // Cycles after the removed node last counted as safe in which the router's words may still show it
  localparam int CountedCycles = 4;
  // Cycles a draining router's inputs must hold still before its own word is compared with them
  localparam int SettleCycles = 8;
  localparam int HeardCycles = 16;
  localparam int unsigned Sizes[MaxDims] = '{SizeX, SizeY, SizeZ, SizeW};

  function automatic sr_coords_t node_coords(int unsigned id);
    sr_coords_t node;
    node = '0;
    for (int d = 0; d < int'(NumDims); d++) begin
      node[d] = sr_coord_t'(id % Sizes[d]);
      id = id / Sizes[d];
    end
    return node;
  endfunction

  function automatic sr_coords_t extent_straps();
    sr_coords_t extent;
    extent = '0;
    for (int d = 0; d < int'(NumDims); d++) extent[d] = sr_coord_t'(Sizes[d] - 1);
    return extent;
  endfunction

  localparam sr_coords_t Extent = extent_straps();

  // DUT SIGNALS

  logic clk_i = 1'b0;
  always #5 clk_i = ~clk_i;

  logic                                         rst_n        [NumNodes];
  logic            [NumNetPorts-1:0]            link_up      [NumNodes];
  sr_sideband_t    [NumNetPorts-1:0]            sb_in        [NumNodes];
  sr_sideband_t    [NumNetPorts-1:0]            sb_out       [NumNodes];
  sr_ctrl_cmd_t                                 cmd          [NumNodes];
  sr_ctrl_status_t                              status       [NumNodes];
  logic            [   NumPorts-1:0][NumVcs-1:0] drain        [NumNodes];
  logic            [   NumPorts-1:0]            empty        [NumNodes];
  logic            [NumNetPorts-1:0]            toward       [NumNodes];  // own output port in use
  sr_record_req_t  [   NumPorts-1:0]            in_record    [NumNodes];
  logic            [   NumPorts-1:0]            in_ready     [NumNodes];
  sr_record_req_t  [NumNetPorts-1:0]            out_record   [NumNodes];
  logic            [NumNetPorts-1:0]            out_ready    [NumNodes];
  logic                                         inject_enable[NumNodes];
  logic                                         ordered_hold [NumNodes];
  logic                                         epoch_change [NumNodes];
  sr_epoch_state_t                              epoch_state  [NumNodes];
  logic            [ MaxSubnets-1:0][1:0]       active_label [NumNodes];
  sr_sb_word_t                                  own_word     [NumNodes];
  sr_sb_word_t     [NumNetPorts-1:0]            kept_word    [NumNodes];
  logic            [   NumPorts-1:0]            port_up      [NumNodes];
  logic                                         started      [NumNodes];  // epoch start in this cycle

  // Each pair is wired as in the router's fault control section
  for (genvar n = 0; n < NumNodes; n++) begin : g_node
    localparam sr_coords_t Node = node_coords(n);

    sr_epoch_state_t                    epoch;
    logic                               epoch_start;
    logic                               epoch_run;
    logic                               newer_valid;
    sr_epoch_t                          newer_epoch;
    logic                               labels_stable;
    logic                               run_hold;
    logic            [MaxSubnets-1:0][1:0] own_label;
    logic            [StabilityWidth-1:0]  settled;
    logic                                  peers_clear;

    sr_label_engine #(
        .Cfg(Cfg)
    ) u_label_engine (
        .clk_i          (clk_i),
        .rst_ni         (rst_n[n]),
        .node_i         (Node),
        .extent_i       (Extent),
        .link_up_i      (link_up[n]),
        .sideband_i     (sb_in[n]),
        .sideband_o     (sb_out[n]),
        .override_i     (cmd[n].fault_override[NumNetPorts-1:0]),
        .removal_i      (cmd[n].removal),
        .toward_i       (toward[n]),
        .epoch_i        (epoch),
        .start_i        (epoch_start),
        .run_i          (epoch_run),
        .newer_valid_o  (newer_valid),
        .newer_epoch_o  (newer_epoch),
        .stable_o       (labels_stable),
        .run_hold_o     (run_hold),
        .settled_o      (settled),
        .peers_clear_o  (peers_clear),
        .own_word_o     (own_word[n]),
        .neighbor_word_o(kept_word[n]),
        .port_up_o      (port_up[n]),
        .label_o        (own_label)
    );

    assign started[n] = epoch_start;

    sr_reconfig #(
        .Cfg(Cfg)
    ) u_reconfig (
        .clk_i             (clk_i),
        .rst_ni            (rst_n[n]),
        .extent_i          (Extent),
        .link_up_i         (link_up[n]),
        .epoch_o           (epoch),
        .start_o           (epoch_start),
        .run_o             (epoch_run),
        .newer_valid_i     (newer_valid),
        .newer_epoch_i     (newer_epoch),
        .stable_i          (labels_stable),
        .run_hold_i        (run_hold),
        .settled_i         (settled),
        .peers_clear_i     (peers_clear),
        .label_i           (own_label),
        .drain_i           (drain[n]),
        .empty_i           (empty[n]),
        .toward_i          (toward[n]),
        .eject_empty_i     (1'b1),
        .in_record_i       (in_record[n]),
        .in_record_ready_o (in_ready[n]),
        .out_record_i      (out_record[n]),
        .out_record_ready_o(out_ready[n]),
        .inject_enable_o   (inject_enable[n]),
        .ordered_hold_o    (ordered_hold[n]),
        .epoch_change_o    (epoch_change[n]),
        .cmd_i             (cmd[n]),
        .status_o          (status[n])
    );

    assign epoch_state[n] = epoch;
    assign active_label[n] = own_label;
  end

  // A neighbor with no word of the target epoch kept from it counts as faulty at that router when
  // its last word advertises removal, whatever that word's epoch. Ports with a kept word of the
  // target keep the rule of the plain map.
  class sr_last_word_map extends sr_ref_label_map;
    bit uncounted[];     // node * MaxNetPorts + port - 1, no word of the target kept
    bit last_removal[];  // removal flag of the last word received there

    function new(int unsigned num_dims, sr_coords_t extent);
      super.new(num_dims, extent);
      uncounted = new[num_nodes * MaxNetPorts];
      last_removal = new[num_nodes * MaxNetPorts];
    endfunction

    virtual function bit neighbor_faulty(int unsigned id, sr_port_t port, int unsigned far_id);
      int unsigned index;
      index = id * MaxNetPorts + port - 1;
      if (uncounted[index]) return !end_up(id, port) || named[index] || last_removal[index];
      return super.neighbor_faulty(id, port, far_id);
    endfunction
  endclass

  class Bench;

    // LINK MODEL

    typedef struct {
      sr_sb_word_t word;
      longint      sent;
      longint      due;
      bit          lost;
    } wire_word_t;

    wire_word_t  wire_q       [NumNodes][NumNetPorts][$];  // words sent by a node on a port
    bit          end_up       [NumNodes][NumNetPorts];     // link_up driven at this end
    longint      end_rise     [NumNodes][NumNetPorts];
    longint      link_fall    [NumNodes][NumNetPorts];     // last fall at either end
    sr_sb_word_t rx_word      [NumNodes][NumNetPorts];     // last word delivered at this end
    bit          rx_fresh     [NumNodes][NumNetPorts];     // a word arrived since this end rose
    bit          catching     [NumNodes];                  // counted a neighbor of an older epoch since the last declaration or run
    logic [15:0] rx_epochs    [NumNodes][NumNetPorts];     // epochs heard since this end rose
    longint      rx_at        [NumNodes][NumNetPorts];
    longint      tx_at        [NumNodes][NumNetPorts];     // last valid word on the pins
    longint      start_at     [NumNodes];                  // last epoch start
    sr_sb_word_t adv_word     [NumNodes];                  // last word sent on any live port
    longint      adv_at       [NumNodes];

    // SCHEDULED EVENTS

    typedef enum int {
      EventLink,
      EventOverride,
      EventRemoval,
      EventReset,
      EventDrain,
      EventEmpty,
      EventToward
    } event_kind_e;

    typedef struct {
      longint      at;
      event_kind_e kind;
      int unsigned node;
      int unsigned port;
      int unsigned value;
    } event_t;

    event_t pending[$];
    longint last_change;  // last cycle the fault map changed at any end

    // ROUTER TRACKING

    typedef struct packed {
      logic [MaxNetPorts-1:0] link;
      logic [MaxNetPorts-1:0] named;
      logic                   removal;
    } view_t;

    // What a router outside idle counts each neighbor with: faulty, or the labels and masks of a
    // word. Uncounted ports have no word of the target kept and are either flagged or removed.
    typedef struct packed {
      logic [MaxNetPorts-1:0]                      faulty;
      logic [MaxNetPorts-1:0]                      flagged;
      logic [MaxNetPorts-1:0]                      uncounted;
      logic [MaxNetPorts-1:0][MaxSubnets-1:0][1:0] label;
      logic [MaxNetPorts-1:0][MaxSubnets-1:0][3:0] usable;
    } counted_t;

    sr_ref_label_map map;       // fault map as every end sees it now
    view_t           view_now  [NumNodes];
    view_t           view_prev [NumNodes];
    longint          view_change_at[NumNodes];

    bit              in_reset  [NumNodes];
    longint          reset_end [NumNodes];
    bit              ran       [NumNodes];  // ran an epoch since reset
    longint          first_run [NumNodes];
    bit              labeling_seen[NumNodes];
    sr_epoch_state_t state_prev[NumNodes];
    logic            ec_prev   [NumNodes];
    bit              ec_known  [NumNodes];
    logic [MaxSubnets-1:0][1:0] label_prev[NumNodes];
    logic            drain_prev[NumNodes];
    bit              flag_seen [NumNodes];  // a live port's last word was flagged and beaten since the last run
    longint          last_run  [NumNodes];
    longint          last_start[NumNodes];
    int unsigned     runs      [NumNodes];
    int unsigned     run_pulses[NumNodes];
    bit              was_alone [NumNodes];  // every link went down and no epoch was adopted since
    bit              joining   [NumNodes];  // adopted an epoch and has not run it yet
    longint          join_at   [NumNodes];
    longint          ec_fall_at[NumNodes];
    longint          last_pulse[NumNodes];
    longint          pulse_due [NumNodes];
    longint          removal_cleared[NumNodes];
    sr_epoch_t       run_epochs[NumNodes][$];  // epoch-change records not yet popped
    bit              pop_wait  [NumNodes];
    bit              records_quiet[NumNodes];   // bench pops this router's records
    int unsigned     drain_hold[NumNodes];     // cycles to hold a drain bit once the router leaves idle
    longint          drain_until[NumNodes];
    int unsigned     port_hold[NumNodes];      // drain bit held outside idle until this port falls and is in use again
    bit              port_hold_fell[NumNodes];
    longint          drain_set_at[NumNodes];
    longint          empty_until[NumNodes];
    longint          toward_until[NumNodes][NumNetPorts];
    bit              removal_ready_at[NumNodes][longint];  // the removal conditions held in that cycle
    sr_sb_word_t     rx_word_before[NumNodes][NumNetPorts];  // words received two cycles back
    bit              rx_known_before[NumNodes][NumNetPorts];
    sr_sb_word_t     rx_word_last[NumNodes][NumNetPorts];  // words received one cycle back
    bit              rx_known_last[NumNodes][NumNetPorts];
    bit              removal_done_prev[NumNodes];
    longint          removal_started[NumNodes];  // cycle the command rose, -1 when clear
    longint          removal_epoch_gen[NumNodes];
    longint          removal_cond_at[NumNodes];
    longint          removal_done_at[NumNodes];

    // Epoch numbers unwrapped into generations
    bit              gen_valid;
    longint          newest_gen;
    sr_epoch_t       newest_epoch;
    longint          target_gen[NumNodes];
    longint          entry_at  [NumNodes][longint];
    view_t           entry_view[NumNodes][longint];
    bit              gen_impure[longint];
    longint          gen_declared[longint];

    typedef enum int {
      ClaimDeclared,
      ClaimRun,
      ClaimWord
    } claim_kind_e;

    typedef struct {
      claim_kind_e kind;
      int unsigned node;
      longint      gen;
      longint      at;
      logic [MaxSubnets-1:0][1:0] labels;
    } claim_t;

    claim_t      claims[$];
    logic [MaxSubnets-1:0][1:0] word_claimed[NumNodes][longint];
    int unsigned claims_checked;
    int unsigned claims_skipped;
    int unsigned diameter_value;
    longint      worst_run;
    longint      worst_settle;

    bit          merging;        // two parts of the mesh are joining, claims are not kept
    sr_sb_word_t look_prev[NumNodes][NumNetPorts];  // lookahead word in the last cycle

    // Words received since this end rose: every word of the last HeardCycles cycles, and
    // before that the last one of each epoch and the last stable one
    typedef struct {
      sr_sb_word_t word;
      longint      at;
    } heard_t;
    heard_t      heard_q[NumNodes][NumNetPorts][$];

    // Last stable word received on a port, which must become its lookahead word
    sr_sb_word_t stable_wait_word[NumNodes][NumNetPorts];
    longint      stable_wait_at[NumNodes][NumNetPorts];
    sr_epoch_state_t stable_wait_state[NumNodes][NumNetPorts];
    bit          stable_wait_unused[NumNodes][NumNetPorts];  // port out of use when it arrived
    logic [15:0] stable_wait_routes[NumNodes][NumNetPorts];  // route epochs since it arrived
    sr_sb_word_t look_taken[NumNodes][NumNetPorts][$];  // lookahead words since this end rose
    int unsigned older_taken;
    longint      far_taken_at[NumNodes][NumNetPorts];    // last cycle a stable far word brought the port into use
    sr_epoch_state_t far_taken_state[NumNodes][NumNetPorts];
    int unsigned far_taken_labeling;
    int unsigned far_taken_draining;
    int unsigned restart_node;   // router whose target is seven ahead
    int unsigned restart_watch;  // its neighbor, draining meanwhile
    bit          drain_held[NumNodes];  // drain bit set outside idle until the bench clears this
    counted_t    counted_prev[NumNodes];
    bit          counted_known[NumNodes];
    longint      counted_since[NumNodes];  // cycle the counted view last changed
    int unsigned uncounted_checks;
    bit          removed_watch;  // words of removed_router must never show removed_port's neighbor
    int unsigned removed_router;
    int unsigned removed_port;
    longint      removed_counted_at;  // last cycle it was counted in the rounds with no word of the target kept
    sr_sb_word_t removed_look[NumNetPorts];  // neighbors' lookahead words of removed_router
    bit          removed_look_up[NumNetPorts];
    string       removed_look_name[NumNetPorts];

    string       scenario;
    int unsigned seed;
    bit          trace;
    int          watch;

    // HELPERS

    function string node_text(int unsigned id);
      sr_coords_t node;
      string text;
      node = node_coords(id);
      text = $sformatf("router (%0d", node[0]);
      for (int d = 1; d < int'(NumDims); d++) text = {text, $sformatf(",%0d", node[d])};
      return {text, ")"};
    endfunction

    function string labels_text(logic [MaxSubnets-1:0][1:0] labels);
      string text;
      text = "";
      for (int s = 0; s < int'(NumSubnets); s++) text = {text, $sformatf("%0d", labels[s])};
      return text;
    endfunction

    function string usable_text(sr_sb_word_t w);
      string text;
      text = "";
      for (int s = 0; s < int'(NumSubnets); s++) text = {text, s == 0 ? "" : "_", $sformatf("%b", w.usable[s])};
      return text;
    endfunction

    function logic [MaxSubnets-1:0][1:0] all_faulty();
      logic [MaxSubnets-1:0][1:0] labels;
      labels = '0;
      for (int s = 0; s < int'(NumSubnets); s++) labels[s] = LabelFaulty;
      return labels;
    endfunction

    function bit has_port(int unsigned id, int unsigned port);
      return map.has_port(id, port);
    endfunction

    function int unsigned far_node(int unsigned id, int unsigned port);
      return map.far_node(id, port);
    endfunction

    function int unsigned far_port(int unsigned port);
      return map.far_port(port);
    endfunction

    function longint gen_of(sr_epoch_t epoch);
      int delta;
      delta = (int'(epoch) - int'(newest_epoch)) & 15;
      if (delta >= 8) delta -= 16;
      return newest_gen + delta;
    endfunction

    function bit used_labels_equal(logic [MaxSubnets-1:0][1:0] a, logic [MaxSubnets-1:0][1:0] b);
      for (int s = 0; s < int'(NumSubnets); s++) if (a[s] != b[s]) return 0;
      return 1;
    endfunction

    function logic [MaxSubnets-1:0][1:0] model_labels(sr_ref_label_map m, int unsigned id);
      logic [MaxSubnets-1:0][1:0] labels;
      labels = '0;
      for (int s = 0; s < int'(NumSubnets); s++) labels[s] = m.label(id, s);
      return labels;
    endfunction

    // A removing router is not named faulty by its own rule, so either its rule
    // labels or faulty everywhere is taken for it
    function bit labels_match(sr_ref_label_map m, int unsigned id, logic [MaxSubnets-1:0][1:0] seen);
      if (used_labels_equal(seen, model_labels(m, id))) return 1;
      if (!m.removal[id]) return 0;
      return used_labels_equal(seen, all_faulty());
    endfunction

    function view_t view_of(int unsigned id);
      view_t view;
      view = '0;
      for (int p = 0; p < int'(NumNetPorts); p++) begin
        view.link[p] = end_up[id][p];
        view.named[p] = cmd[id].fault_override[p];
      end
      view.removal = cmd[id].removal;
      return view;
    endfunction

    function void load_view(sr_ref_label_map m, int unsigned id, view_t view);
      for (int p = 0; p < int'(NumNetPorts); p++) begin
        m.set_end(id, p + 1, view.link[p]);
        m.named[id * MaxNetPorts + p] = view.named[p];
      end
      m.removal[id] = view.removal;
    endfunction

    function void refresh_map();
      for (int unsigned n = 0; n < NumNodes; n++) load_view(map, n, view_of(n));
      map.compute_labels();
    endfunction

    // Routers joined by links that are up at both ends
    function void components(output int unsigned comp[NumNodes]);
      int unsigned next;
      int unsigned todo[$];
      foreach (comp[n]) comp[n] = '1;
      next = 0;
      for (int unsigned n = 0; n < NumNodes; n++) begin
        if (comp[n] != '1) continue;
        comp[n] = next;
        todo.push_back(n);
        while (todo.size() > 0) begin
          int unsigned id;
          id = todo.pop_back();
          for (int unsigned p = 1; p <= NumNetPorts; p++) begin
            int unsigned m;
            if (!has_port(id, p) || !end_up[id][p-1]) continue;
            m = far_node(id, p);
            if (!end_up[m][far_port(p)-1] || comp[m] != '1) continue;
            comp[m] = next;
            todo.push_back(m);
          end
        end
        next++;
      end
    endfunction

    function bit alone(int unsigned id);
      for (int p = 0; p < int'(NumNetPorts); p++) if (end_up[id][p]) return 0;
      return 1;
    endfunction

    // A router that was cut off joins the first epoch it hears: active, target
    // and route take it at once, which no other start does
    function bit adopting(int unsigned id);
      sr_epoch_state_t now;
      now = epoch_state[id];
      return was_alone[id] && !alone(id) && now != state_prev[id] && now.phase != EpochIdle &&
             now.active == now.target && now.route == now.target;
    endfunction

    // A trigger in the cycle of the adoption starts the heard epoch plus one
    function bit heard_epoch(int unsigned id, sr_epoch_t epoch);
      for (int p = 0; p < int'(NumNetPorts); p++)
        if (end_up[id][p] && (rx_epochs[id][p][epoch] || rx_epochs[id][p][4'(epoch - 1'b1)])) return 1;
      return 0;
    endfunction

    // RECEIVED WORDS

    function bit shows_stable(sr_sb_word_t w);
      return int'(w.stability) == int'(diameter_value);
    endfunction

    // An old entry goes once a later old entry of its epoch, and for a stable one a later old
    // stable entry, answers every question it answered
    function void hear(int unsigned n, int unsigned p, sr_sb_word_t w);
      heard_t entry;
      heard_t keep[$];
      longint old_at;
      entry.word = w;
      entry.at = cycle;
      heard_q[n][p-1].push_back(entry);
      old_at = cycle - HeardCycles;
      foreach (heard_q[n][p-1][i]) begin
        heard_t h;
        bit     later_epoch;
        bit     later_stable;
        h = heard_q[n][p-1][i];
        later_epoch = 0;
        later_stable = 0;
        if (h.at < old_at)
          for (int j = i + 1; j < heard_q[n][p-1].size(); j++) begin
            if (heard_q[n][p-1][j].at >= old_at) break;
            if (heard_q[n][p-1][j].word.epoch == h.word.epoch) later_epoch = 1;
            if (shows_stable(heard_q[n][p-1][j].word)) later_stable = 1;
          end
        if (!(later_epoch && (later_stable || !shows_stable(h.word)))) keep.push_back(h);
      end
      heard_q[n][p-1] = keep;
    endfunction

    // Last word received on the port since this end rose, up to a cycle, of an epoch unless
    // the epoch is negative, and stable when asked
    function bit last_heard(int unsigned n, int unsigned p, longint upto, int epoch, bit stable_only,
                            output sr_sb_word_t w);
      w = '0;
      for (int i = heard_q[n][p-1].size() - 1; i >= 0; i--) begin
        heard_t h;
        h = heard_q[n][p-1][i];
        if (h.at > upto) continue;
        if (epoch >= 0 && int'(h.word.epoch) != epoch) continue;
        if (stable_only && !shows_stable(h.word)) continue;
        w = h.word;
        return 1;
      end
      return 0;
    endfunction

    function string last_stable_text(int unsigned n, int unsigned p);
      sr_sb_word_t w;
      if (!last_heard(n, p, cycle - 1, -1, 1, w)) return "none";
      return word_text(w);
    endfunction

    // The kept word of the route epoch when it qualifies, or the last word received since the
    // link came up that showed stable labels or was the lookahead word before, as of a cycle of
    // the take window. A word kept with the diameter minus one while draining qualifies.
    function bit lookahead_allowed(int unsigned n, int unsigned p, sr_sb_word_t look, sr_epoch_state_t now,
                                   sr_epoch_state_t was);
      bit draining;
      bit final_count;
      draining = now.phase == EpochDraining || was.phase == EpochDraining;
      final_count = shows_stable(look) || (draining && int'(look.stability) + 1 == int'(diameter_value));
      foreach (look_taken[n][p-1][i]) if (look_taken[n][p-1][i] == look) return 1;
      for (longint c = cycle - 1 - TakeCycles; c <= cycle - 1; c++) begin
        sr_sb_word_t w;
        if (last_heard(n, p, c, -1, 1, w) && w == look) return 1;
        if (!final_count || (look.epoch != now.route && look.epoch != was.route)) continue;
        if (last_heard(n, p, c, int'(look.epoch), 0, w) && w == look) return 1;
      end
      return 0;
    endfunction

    // EVENTS

    function void schedule(longint at, event_kind_e kind, int unsigned node, int unsigned port,
                                     int unsigned value);
      event_t ev;
      ev.at = at;
      ev.kind = kind;
      ev.node = node;
      ev.port = port;
      ev.value = value;
      pending.push_back(ev);
    endfunction

    // Both ends of a link, the far end a number of cycles later
    function void schedule_link(longint at, int unsigned node, int unsigned port, bit up, int unsigned skew,
                                          bit far_first = 0);
      int unsigned m;
      m = far_node(node, port);
      schedule(far_first ? at + skew : at, EventLink, node, port, up);
      schedule(far_first ? at : at + skew, EventLink, m, far_port(port), up);
    endfunction

    // Down and up again at both ends, neither end rising before both have
    // fallen, and the two ends never more than the contract's skew apart
    function void schedule_flap(longint at, int unsigned node, int unsigned port, int unsigned length);
      int unsigned m;
      longint near_down;
      longint far_down;
      longint near_up;
      longint far_up;
      m = far_node(node, port);
      near_down = at;
      far_down = at;
      if (chance(50)) far_down += urange(0, MaxSkew);
      else near_down += urange(0, MaxSkew);
      near_up = (near_down > far_down ? near_down : far_down) + length;
      far_up = near_up;
      if (chance(50)) far_up += urange(0, MaxSkew);
      else near_up += urange(0, MaxSkew);
      schedule(near_down, EventLink, node, port, 0);
      schedule(far_down, EventLink, m, far_port(port), 0);
      schedule(near_up, EventLink, node, port, 1);
      schedule(far_up, EventLink, m, far_port(port), 1);
    endfunction

    function void schedule_node(longint at, int unsigned node, bit up);
      for (int unsigned p = 1; p <= NumNetPorts; p++)
        if (has_port(node, p)) schedule_link(at, node, p, up, urange(0, MaxSkew));
    endfunction

    function void set_end(int unsigned n, int unsigned p, bit up);
      int unsigned m;
      int unsigned q;
      if (end_up[n][p-1] == up) return;
      m = far_node(n, p);
      q = far_port(p);
      end_up[n][p-1] = up;
      if (trace) $display("%0d %s port %0d link %s", cycle, node_text(n), p, up ? "up" : "down");
      last_change = cycle;
      if (!up) begin
        // Words on the wire when the link dies can be lost
        foreach (wire_q[n][p-1][i]) if (chance(50)) wire_q[n][p-1][i].lost = 1;
        foreach (wire_q[m][q-1][i]) if (chance(50)) wire_q[m][q-1][i].lost = 1;
        link_fall[n][p-1] = cycle;
        link_fall[m][q-1] = cycle;
        rx_fresh[n][p-1] = 0;
        rx_epochs[n][p-1] = '0;
        heard_q[n][p-1].delete();
        look_taken[n][p-1].delete();
      end else begin
        // Nothing sent before the link went down arrives after it is back
        foreach (wire_q[n][p-1][i]) if (wire_q[n][p-1][i].sent < link_fall[n][p-1]) wire_q[n][p-1][i].lost = 1;
        foreach (wire_q[m][q-1][i]) if (wire_q[m][q-1][i].sent < link_fall[n][p-1]) wire_q[m][q-1][i].lost = 1;
        end_rise[n][p-1] = cycle;
        rx_fresh[n][p-1] = 0;
        rx_epochs[n][p-1] = '0;
        heard_q[n][p-1].delete();
        look_taken[n][p-1].delete();
      end
    endfunction

    task apply_events();
      event_t keep[$];
      foreach (pending[i]) begin
        event_t ev;
        ev = pending[i];
        if (ev.at > cycle) begin
          keep.push_back(ev);
          continue;
        end
        case (ev.kind)
          EventLink: set_end(ev.node, ev.port, ev.value[0]);
          EventOverride: begin
            cmd[ev.node].override_write = 1'b1;
            if (cmd[ev.node].fault_override[NumNetPorts-1:0] != ev.value[NumNetPorts-1:0]) last_change = cycle;
            cmd[ev.node].fault_override = '0;
            cmd[ev.node].fault_override[NumNetPorts-1:0] = ev.value[NumNetPorts-1:0];
          end
          EventRemoval: begin
            if (cmd[ev.node].removal != ev.value[0]) last_change = cycle;
            cmd[ev.node].removal = ev.value[0];
            if (ev.value[0]) begin
              removal_started[ev.node] = cycle;
              removal_epoch_gen[ev.node] = -1;
              removal_cond_at[ev.node] = -1;
              removal_done_at[ev.node] = -1;
            end else begin
              removal_started[ev.node] = -1;
              removal_cleared[ev.node] = cycle;
            end
          end
          EventReset: begin
            rst_n[ev.node] = ev.value[0];
            if (!ev.value[0]) begin
              in_reset[ev.node] = 1;
              forget_router(ev.node);
            end else begin
              in_reset[ev.node] = 0;
              reset_end[ev.node] = cycle;
            end
          end
          EventDrain: drain_hold[ev.node] = ev.value;
          EventEmpty: empty_until[ev.node] = cycle + ev.value;
          EventToward: toward_until[ev.node][ev.port-1] = cycle + ev.value;
          default: ;
        endcase
      end
      pending = keep;
    endtask

    function void forget_router(int unsigned n);
      ran[n] = 0;
      first_run[n] = -1;
      labeling_seen[n] = 0;
      ec_known[n] = 0;
      run_epochs[n].delete();
      pop_wait[n] = 0;
      target_gen[n] = -1;
      removal_done_prev[n] = 0;
      runs[n] = 0;
      run_pulses[n] = 0;
      was_alone[n] = 0;
      joining[n] = 0;
      join_at[n] = -1;
      ec_fall_at[n] = -1;
      cmd[n] = '0;
      removal_started[n] = -1;
    endfunction

    // DRIVE ONE CYCLE

    task deliver();
      for (int unsigned n = 0; n < NumNodes; n++)
        for (int unsigned p = 1; p <= NumNetPorts; p++) begin
          sr_sideband_t in_word;
          in_word = '{valid: 1'b0, word: rx_word[n][p-1]};
          if (has_port(n, p)) begin
            int unsigned m;
            int unsigned q;
            m = far_node(n, p);
            q = far_port(p);
            while (wire_q[m][q-1].size() > 0 && wire_q[m][q-1][0].due <= cycle) begin
              wire_word_t w;
              w = wire_q[m][q-1].pop_front();
              if (w.lost || !end_up[n][p-1] || w.due != cycle) continue;
              in_word = '{valid: 1'b1, word: w.word};
              rx_word[n][p-1] = w.word;
              rx_fresh[n][p-1] = 1;
              rx_epochs[n][p-1][w.word.epoch] = 1'b1;
              rx_at[n][p-1] = cycle;
              hear(n, p, w.word);
            end
          end
          sb_in[n][p-1] = in_word;
        end
    endtask

    task drive_ports();
      for (int unsigned n = 0; n < NumNodes; n++) begin
        link_up[n] = '0;
        for (int p = 0; p < int'(NumNetPorts); p++) link_up[n][p] = end_up[n][p];

        // Drain bit from the first cycle out of idle, as an old-epoch head would
        drain[n] = '0;
        if (drain_hold[n] > 0 && ran[n] && epoch_state[n].phase != EpochIdle && drain_until[n] < 0) begin
          drain_until[n] = cycle + drain_hold[n];
          drain_set_at[n] = cycle;
          drain_hold[n] = 0;
          $display("%s: %s holds a drain bit from cycle %0d to %0d", test_name, node_text(n), cycle, drain_until[n]);
        end
        if (drain_until[n] >= cycle) drain[n][1 + (n % NumNetPorts)][n % NumVcs] = 1'b1;
        if (drain_held[n] && epoch_state[n].phase != EpochIdle) drain[n][1 + (n % NumNetPorts)][n % NumVcs] = 1'b1;

        // An old head queued behind a head whose only candidate is the held port
        if (port_hold[n] > 0) begin
          if (!end_up[n][port_hold[n]-1]) port_hold_fell[n] = 1;
          if (port_hold_fell[n] && end_up[n][port_hold[n]-1] && port_up[n][port_hold[n]]) begin
            $display("%s: %s port %0d in use again at cycle %0d, drain bit released", test_name, node_text(n), port_hold[n], cycle);
            port_hold[n] = 0;
          end
        end
        if (port_hold[n] > 0 && epoch_state[n].phase != EpochIdle) drain[n][2][0] = 1'b1;

        empty[n] = '1;
        if (empty_until[n] >= cycle) empty[n][n % NumPorts] = 1'b0;

        toward[n] = '0;
        for (int unsigned p = 0; p < NumNetPorts; p++) if (toward_until[n][p] >= cycle) toward[n][p] = 1'b1;
      end
    endtask

    // Software pops the epoch-change records as it would read them over APB
    task drive_pops();
      for (int unsigned n = 0; n < NumNodes; n++) begin
        cmd[n].record_pop = 1'b0;
        if (!records_quiet[n] || in_reset[n]) continue;
        if (pop_wait[n]) begin
          pop_wait[n] = 0;
          continue;
        end
        if (status[n].record_valid && chance(25) && cycle - last_run[n] > 3) begin
          sr_record_t r;
          r = status[n].record;
          check_soft(r.kind == RecordEpochChange && r.port == '0 && r.vc == '0 && r.src == '0 && r.dst == '0 && r.tag == '0,
                     "record fields", $sformatf("%s: front record kind %0d port %0d vc %0d src %h dst %h tag %h, expected an epoch-change record",
                                                node_text(n), r.kind, r.port, r.vc, r.src, r.dst, r.tag));
          if (run_epochs[n].size() == 0) begin
            check_soft(0, "record without run", $sformatf("%s: record of epoch %0d in the queue with no epoch run left to report",
                                                           node_text(n), r.epoch));
          end else begin
            sr_epoch_t expected;
            expected = run_epochs[n].pop_front();
            check_soft(r.epoch == expected, "record epoch", $sformatf("%s: epoch-change record for epoch %0d, expected %0d",
                                                                      node_text(n), r.epoch, expected));
          end
          cmd[n].record_pop = 1'b1;
          pop_wait[n] = 1;
        end
      end
    endtask

    // CHECKS EVERY CYCLE

    task track_epoch(int unsigned n);
      sr_epoch_state_t now;
      sr_epoch_state_t was;
      bit has_epoch;
      now = epoch_state[n];
      was = state_prev[n];
      if (trace && now != was)
        $display("%0d %s phase %0d active %0d target %0d route %0d", cycle, node_text(n), now.phase, now.active, now.target,
                 now.route);
      has_epoch = ran[n] || labeling_seen[n] || now.phase != EpochIdle;
      if (!has_epoch) return;
      if (now.phase != EpochIdle) labeling_seen[n] = 1;

      if (!gen_valid) begin
        gen_valid = 1;
        newest_gen = 0;
        newest_epoch = now.target;
      end
      // Epochs numbered by a router that is cut off are its own, not the mesh's
      if (!was_alone[n] && ref_epoch_newer(now.target, newest_epoch)) begin
        newest_gen = gen_of(now.target);
        newest_epoch = now.target;
      end

      // Entry into a target epoch
      if (target_gen[n] < 0 || gen_of(now.target) != target_gen[n]) begin
        longint g;
        g = gen_of(now.target);
        if (target_gen[n] >= 0 && ran[n] && !adopting(n))
          check_soft(was_alone[n] ? ref_epoch_newer(now.target, was.target) : g > target_gen[n], "epoch backward",
                     $sformatf("%s: target went from epoch %0d to %0d", node_text(n), was.target, now.target));
        target_gen[n] = g;
        entry_at[n][g] = cycle;
        entry_view[n][g] = view_prev[n];
        last_start[n] = cycle;
        if (!gen_impure.exists(g)) gen_impure[g] = 0;
      end
      if (view_now[n] != entry_view[n][target_gen[n]] && now.phase != EpochIdle) gen_impure[target_gen[n]] = 1;
    endtask

    task check_router(int unsigned n);
      sr_epoch_state_t now;
      sr_epoch_state_t was;
      logic ec;
      bit run_now;
      bit ran_before;
      now = epoch_state[n];
      was = state_prev[n];
      ec = epoch_change[n];

      if (in_reset[n]) begin
        for (int p = 0; p < int'(NumNetPorts); p++)
          check_soft(!sb_out[n][p].valid, "sideband in reset", $sformatf("%s: sideband valid on port %0d in reset", node_text(n), p + 1));
        return;
      end

      // Adoption of a neighbor's epoch after being cut off
      ran_before = ran[n];
      if (ran[n] && adopting(n)) begin
        check_soft(heard_epoch(n, now.target), "adopted epoch",
                   $sformatf("%s: joined epoch %0d, which no live port has delivered since it came up", node_text(n), now.target));
        $display("%s: %s joins epoch %0d at cycle %0d after being cut off", test_name, node_text(n), now.target, cycle);
        was_alone[n] = 0;
        joining[n] = 1;
        join_at[n] = cycle;
      end
      if (ran[n] && alone(n)) was_alone[n] = 1;

      // A run: draining before, idle now with the target made active
      if (status[n].epoch_run) begin
        run_pulses[n]++;
        last_pulse[n] = cycle;
      end
      if (pulse_due[n] == cycle) begin
        check_soft(last_pulse[n] >= cycle - 2, "run pulse", $sformatf("%s: no epoch_run pulse within a cycle of the run", node_text(n)));
        pulse_due[n] = -1;
      end
      if (ran[n]) run_now = was.phase == EpochDraining && now.phase == EpochIdle;
      else run_now = (labeling_seen[n] && was.phase != EpochIdle && now.phase == EpochIdle) || status[n].epoch_run;
      if (run_now) begin
        check_soft(was.phase == EpochDraining || !ran[n], "run from labeling",
                   $sformatf("%s: left phase %0d for idle without draining", node_text(n), was.phase));
        if (ran[n]) begin
          check_soft(now.active == was.target, "run epoch", $sformatf("%s: ran epoch %0d, target was %0d", node_text(n),
                                                                         now.active, was.target));
          if (!joining[n])
            check_soft(ref_epoch_newer(now.active, was.active), "active backward",
                       $sformatf("%s: active epoch went from %0d to %0d", node_text(n), was.active, now.active));
        end
        check_soft(!drain_prev[n], "run while draining", $sformatf("%s: ran epoch %0d while a drain bit was set in the cycle before",
                                                                     node_text(n), now.active));
        if (!ran[n]) begin
          ran[n] = 1;
          first_run[n] = cycle;
        end
        last_run[n] = cycle;
        runs[n]++;
        joining[n] = 0;
        pulse_due[n] = cycle + 1;
        if (now.phase == EpochIdle) run_epochs[n].push_back(now.active);
        else run_epochs[n].push_back(was.target);
      end else if (ran[n] && !joining[n]) begin
        check_soft(now.active == was.active, "active changed", $sformatf("%s: active epoch changed from %0d to %0d outside a run",
                                                                            node_text(n), was.active, now.active));
      end

      if (!ran[n]) begin
        check_soft(!inject_enable[n], "inject before run", $sformatf("%s: local input enabled before the router ran an epoch", node_text(n)));
        if (labeling_seen[n])
          check_soft(now.active == now.target && now.route == now.target, "joining epochs",
                     $sformatf("%s: joining with active %0d target %0d route %0d", node_text(n), now.active, now.target, now.route));
      end else if (joining[n]) begin
        // The local input may still take a head in the cycle of the adoption, as inject_enable_o is a register
        check_soft(!inject_enable[n] || cycle == join_at[n], "inject while joining",
                   $sformatf("%s: local input enabled before the adopted epoch %0d was run", node_text(n), now.target));
        check_soft(now.active == now.target && now.route == now.target, "joining epochs",
                   $sformatf("%s: joining with active %0d target %0d route %0d", node_text(n), now.active, now.target, now.route));
        if (was.phase == EpochDraining && now.phase == EpochDraining)
          check_soft(drain_prev[n] || flag_seen[n], "late run", $sformatf("%s: still draining epoch %0d in the cycle after no drain bit was set, with no flagged neighbor left out since the last run",
                                                          node_text(n), now.target));
        if (was.phase == EpochLabeling && now.phase == EpochDraining) declare(n);
      end else begin
        // Phase invariants
        case (now.phase)
          EpochIdle:
            check_soft(now.active == now.target && now.route == now.active, "idle epochs",
                       $sformatf("%s: idle with active %0d target %0d route %0d", node_text(n), now.active, now.target, now.route));
          EpochLabeling:
            check_soft(ref_epoch_newer(now.target, now.active) && now.route == now.active, "labeling epochs",
                       $sformatf("%s: labeling with active %0d target %0d route %0d", node_text(n), now.active, now.target, now.route));
          EpochDraining:
            check_soft(ref_epoch_newer(now.target, now.active) && now.route == now.target, "draining epochs",
                       $sformatf("%s: draining with active %0d target %0d route %0d", node_text(n), now.active, now.target, now.route));
          default: check_soft(0, "phase value", $sformatf("%s: phase %0d", node_text(n), now.phase));
        endcase
        if (was.phase == EpochDraining && now.phase == EpochDraining)
          check_soft(drain_prev[n] || flag_seen[n], "late run", $sformatf("%s: still draining epoch %0d in the cycle after no drain bit was set, with no flagged neighbor left out since the last run",
                                                          node_text(n), now.target));
        if (was.phase == EpochLabeling && now.phase == EpochDraining) declare(n);
      end

      // Epoch-change indication
      if (ran_before && was.phase != EpochIdle)
        check_soft(ec, "indication not raised", $sformatf("%s: epoch_change_o low in the cycle after phase %0d", node_text(n), was.phase));
      if (ec_known[n] && ec_prev[n] && !ec) begin
        check_soft(was.phase == EpochIdle, "indication fell early",
                   $sformatf("%s: epoch_change_o fell while not idle", node_text(n)));
        check_spread(n);
        ec_fall_at[n] = cycle;
      end
      if (ec_known[n] && !ec_prev[n] && ec)
        check_soft(was.phase != EpochIdle || now.phase != EpochIdle, "indication rose in idle",
                   $sformatf("%s: epoch_change_o rose in idle", node_text(n)));
      if (ran[n]) ec_known[n] = 1;
      check_soft(!ec || ordered_hold[n], "ordered hold", $sformatf("%s: ordered_hold low while epoch_change_o is high", node_text(n)));
      check_soft(!inject_enable[n] || !cmd[n].removal || removal_started[n] == cycle, "inject during removal",
                 $sformatf("%s: local input enabled while the removal command is set", node_text(n)));

      // Status mirrors
      check_soft(status[n].epoch == now && status[n].epoch_change == ec, "status epoch",
                 $sformatf("%s: status epoch %h change %0d, epoch_o %h epoch_change_o %0d", node_text(n), status[n].epoch,
                           status[n].epoch_change, now, ec));
      check_soft(!status[n].record_drop || !records_quiet[n], "record dropped",
                 $sformatf("%s: a record was dropped in a quiet router", node_text(n)));

      // Active labels change only when an epoch is run
      if (ran[n] && active_label[n] != label_prev[n])
        check_soft(last_run[n] >= cycle - 1, "label outside run", $sformatf("%s: active labels changed from %s to %s outside a run",
                                                                             node_text(n), labels_text(label_prev[n]),
                                                                             labels_text(active_label[n])));
      if (leaves_flagged_out(n)) catching[n] = 1;
      if (ran[n] && last_run[n] == cycle - 1) begin
        add_claim(ClaimRun, n, gen_of(now.active), active_label[n]);
        catching[n] = 0;
      end

      // Ports in use only while up and after a word
      for (int unsigned p = 1; p <= NumNetPorts; p++) begin
        if (!port_up[n][p]) continue;
        check_soft(end_up[n][p-1], "port up while down", $sformatf("%s: port %0d in use while its link is down", node_text(n), p));
        check_soft(rx_fresh[n][p-1], "port up without word",
                   $sformatf("%s: port %0d in use before a word arrived since the link came up", node_text(n), p));
        // Final labels only: a stable count, or the diameter minus one taken while draining
        check_soft(int'(kept_word[n][p-1].stability) + 1 >= int'(diameter_value), "lookahead not final",
                   $sformatf("%s: lookahead word on port %0d has stability %0d (%s)", node_text(n), p,
                             kept_word[n][p-1].stability, word_text(kept_word[n][p-1])));
      end

      // A new lookahead word is the kept word of the route epoch, or the last stable word
      for (int unsigned p = 1; p <= NumNetPorts; p++) begin
        sr_sb_word_t look;
        look = kept_word[n][p-1];
        if (port_up[n][p] && look != look_prev[n][p-1]) begin
          check(lookahead_allowed(n, p, look, now, was),
                $sformatf("[lookahead_rule] %s: port %0d took %s, neither the kept word of route epoch %0d nor the last stable word received (%s), active %0d target %0d",
                          node_text(n), p, word_text(look), now.route, last_stable_text(n, p), now.active, now.target));
          look_taken[n][p-1].push_back(look);
          if (look_taken[n][p-1].size() > 8) void'(look_taken[n][p-1].pop_front());
        end
        look_prev[n][p-1] = look;
      end

      check_stable_lookahead(n);
      check_uncounted(n);

      check_words(n);
      check_removal(n);

      // The fall follows the own settled count reaching the diameter plus one,
      // which a router with a live link has sent by the cycle after the fall
      if (ec_fall_at[n] >= 0 && cycle == ec_fall_at[n] + 1) begin
        if (!alone(n))
          check_soft(adv_at[n] >= last_run[n] && adv_word[n].settled == diameter_value + 1, "indication fell unsettled",
                     $sformatf("%s: epoch_change_o fell at cycle %0d with settled %0d advertised, expected %0d", node_text(n),
                               ec_fall_at[n], adv_word[n].settled, diameter_value + 1));
        ec_fall_at[n] = -1;
      end
    endtask

    // A falling indication means every router out to the diameter runs this
    // router's epoch or a newer one
    task check_spread(int unsigned n);
      int unsigned comp[NumNodes];
      longint g;
      components(comp);
      g = gen_of(epoch_state[n].active);
      for (int unsigned m = 0; m < NumNodes; m++) begin
        if (comp[m] != comp[n] || m == n) continue;
        check_soft(ran[m] && gen_of(epoch_state[m].active) >= g, "indication fell before spread",
                   $sformatf("%s: epoch_change_o fell while %s runs epoch %0d, not yet %0d", node_text(n), node_text(m),
                             epoch_state[m].active, epoch_state[n].active));
      end
    endtask

    // A stable word received on a port must be its lookahead word by the end of the take window,
    // unless the kept word of a route epoch comes first. Words received before the router has an
    // epoch are not followed.
    task check_stable_lookahead(int unsigned n);
      sr_epoch_state_t now;
      bit has_epoch;
      now = epoch_state[n];
      has_epoch = ran[n] || labeling_seen[n];
      for (int unsigned p = 1; p <= NumNetPorts; p++) begin
        sr_sb_word_t look;
        if (!has_port(n, p)) continue;
        if (!end_up[n][p-1]) begin
          stable_wait_at[n][p-1] = -1;
          continue;
        end
        look = kept_word[n][p-1];

        // Word waiting since an earlier cycle
        if (stable_wait_at[n][p-1] >= 0) begin
          sr_sb_word_t w;
          w = stable_wait_word[n][p-1];
          stable_wait_routes[n][p-1][now.route] = 1'b1;
          if (port_up[n][p] && look == w) begin
            if (stable_wait_unused[n][p-1]) note_taken(n, p);
            stable_wait_at[n][p-1] = -1;
          end else if (cycle - stable_wait_at[n][p-1] > 1 + TakeCycles) begin
            check(port_up[n][p] && stable_wait_routes[n][p-1][look.epoch],
                  $sformatf("[lookahead_rule] %s: port %0d %s %0d cycles after the stable word %s arrived while routing epoch %0d (active %0d target %0d)",
                            node_text(n), p, port_up[n][p] ? {"has lookahead word ", word_text(look)} : "not in use",
                            cycle - stable_wait_at[n][p-1], word_text(w), stable_wait_state[n][p-1].route,
                            stable_wait_state[n][p-1].active, stable_wait_state[n][p-1].target));
            stable_wait_at[n][p-1] = -1;
          end
        end

        // Word received in this cycle
        if (has_epoch && sb_in[n][p-1].valid && shows_stable(sb_in[n][p-1].word)) begin
          sr_sb_word_t w;
          w = sb_in[n][p-1].word;
          if (stable_wait_at[n][p-1] >= 0 && w == stable_wait_word[n][p-1]) continue;
          stable_wait_word[n][p-1] = w;
          stable_wait_at[n][p-1] = cycle;
          stable_wait_state[n][p-1] = now;
          stable_wait_unused[n][p-1] = !port_up[n][p];
          stable_wait_routes[n][p-1] = '0;
          stable_wait_routes[n][p-1][now.route] = 1'b1;
        end
      end
    endtask

    // Log of a port that came into use on a far word or on a word older than the route epoch
    function void note_taken(int unsigned n, int unsigned p);
      sr_sb_word_t     w;
      sr_epoch_state_t state;
      string           phase;
      w = stable_wait_word[n][p-1];
      state = stable_wait_state[n][p-1];
      phase = state.phase == EpochIdle ? "idle" : state.phase == EpochLabeling ? "labeling" : "draining";
      if (state.phase != EpochIdle && far_word(w.epoch, state)) begin
        if (state.phase == EpochLabeling) far_taken_labeling++;
        else far_taken_draining++;
        far_taken_at[n][p-1] = cycle;
        far_taken_state[n][p-1] = state;
        $display("%s: %s port %0d in use at cycle %0d with the stable far word of epoch %0d received at cycle %0d while %s (active %0d target %0d)",
                 test_name, node_text(n), p, cycle, w.epoch, stable_wait_at[n][p-1], phase, state.active, state.target);
      end else if (ref_epoch_newer(state.route, w.epoch)) begin
        older_taken++;
        $display("%s: %s port %0d in use at cycle %0d with the stable word of epoch %0d received at cycle %0d while %s (route %0d active %0d target %0d)",
                 test_name, node_text(n), p, cycle, w.epoch, stable_wait_at[n][p-1], phase, state.route, state.active,
                 state.target);
      end
    endfunction

    // COUNTED NEIGHBORS

    // What a router outside idle counts each live neighbor with for its target, or 0 where that is
    // open: a far neighbor, or one no word has come from, counts as safe with no word to take the
    // dead-end term's hd bits from, and a kept word of the target that is not the last word may
    // or may not still be kept
    function bit counted_view(int unsigned n, output counted_t view);
      sr_epoch_t target;
      target = epoch_state[n].target;
      view = '0;
      for (int unsigned p = 1; p <= NumNetPorts; p++) begin
        sr_sb_word_t last;
        sr_sb_word_t look;
        if (!has_port(n, p)) continue;
        if (!end_up[n][p-1] || cmd[n].fault_override[p-1]) begin
          view.faulty[p-1] = 1'b1;
          continue;
        end
        if (!rx_fresh[n][p-1]) return 0;
        last = rx_word[n][p-1];
        if (last.epoch == target) begin
          view.faulty[p-1] = last.removal;
          view.label[p-1] = last.label;
          view.usable[p-1] = last.usable;
          continue;
        end
        if (rx_epochs[n][p-1][target]) return 0;

        // No kept word of the target: removal from the last word, labels of a flagged neighbor
        // from its lookahead word
        view.uncounted[p-1] = 1'b1;
        if (last.removal) begin
          view.faulty[p-1] = 1'b1;
          continue;
        end
        if (!last.behind || !beats_epoch(target, last.epoch)) return 0;
        view.flagged[p-1] = 1'b1;
        if (last_heard(n, p, cycle, -1, 1, look)) begin
          view.label[p-1] = look.label;
          view.usable[p-1] = look.usable;
        end else begin
          for (int s = 0; s < int'(NumSubnets); s++) view.label[p-1][s] = LabelUnsafe;
        end
      end
      return 1;
    endfunction

    function bit blocked_in(int unsigned n, counted_t view, int unsigned port, int unsigned subnet);
      if (!has_port(n, port)) return 0;
      return view.faulty[port-1] || view.label[port-1][subnet] != LabelSafe;
    endfunction

    // A flagged neighbor counts as safe in the own labels, unless faulty
    function bit blocked_label(int unsigned n, counted_t view, int unsigned port, int unsigned subnet, bit look_labels);
      if (!has_port(n, port)) return 0;
      if (view.flagged[port-1] && !look_labels) return view.faulty[port-1];
      return blocked_in(n, view, port, subnet);
    endfunction

    // Labels, usable masks and alive bits by the PN rule from the counted view. With
    // look_labels set the labels of a flagged neighbor count too, as a rule the bench must
    // tell apart from the specification's.
    function sr_sb_word_t counted_word(int unsigned n, counted_t view, bit look_labels = 0);
      sr_sb_word_t w;
      sr_coords_t  node;
      node = node_coords(n);
      w = '0;
      for (int unsigned p = 1; p <= NumNetPorts; p++) w.alive[p-1] = has_port(n, p) && !view.faulty[p-1];
      for (int unsigned s = 0; s < NumSubnets; s++) begin
        int unsigned plane;
        int unsigned ld;
        int unsigned hd;
        sr_port_t    hd_port;
        plane = s / 2;
        ld = ref_ld(NumDims, plane);
        hd = ref_hd(NumDims, plane);
        hd_port = ref_dim_port(hd, s % 2 == 1);
        w.label[s] = LabelSafe;
        if (blocked_label(n, view, hd_port, s, look_labels) &&
            (blocked_label(n, view, ref_dim_port(ld, 1'b0), s, look_labels) ||
             blocked_label(n, view, ref_dim_port(ld, 1'b1), s, look_labels)))
          w.label[s] = LabelUnsafe;
        for (int unsigned b = 0; b < 4; b++) begin
          sr_port_t port;
          port = ref_dim_port(b < 2 ? ld : hd, b % 2 == 1);
          if (!has_port(n, port) || blocked_in(n, view, port, s)) continue;
          w.usable[s][b] = 1'b1;

          // Dead-end term of the last plane's ld bits
          if (b < 2 && plane == ref_last_plane(NumDims)) begin
            sr_coords_t far;
            far = ref_step(node, port);
            if ((b == 1 ? far[ld] == 0 : far[ld] == Extent[ld]) && ref_port_exists(NumDims, far, Extent, hd_port))
              w.usable[s][b] = view.usable[port-1][s][ref_usable_bit(NumDims, plane, hd_port)];
          end
        end
      end
      return w;
    endfunction

    function string ports_text(logic [MaxNetPorts-1:0] mask);
      string text;
      text = "";
      for (int unsigned p = 1; p <= NumNetPorts; p++) if (mask[p-1]) text = {text, $sformatf(" %0d", p)};
      return text == "" ? " none" : text;
    endfunction

    // A removing router may show its own labels as faulty
    function bit counted_agrees(int unsigned n, sr_sb_word_t expect_word);
      sr_sb_word_t own;
      own = own_word[n];
      if (own.alive != expect_word.alive) return 0;
      if (!used_labels_equal(own.label, expect_word.label) && !(cmd[n].removal && used_labels_equal(own.label, all_faulty())))
        return 0;
      for (int s = 0; s < int'(NumSubnets); s++) if (own.usable[s] != expect_word.usable[s]) return 0;
      return 1;
    endfunction

    // A draining router that keeps no word of its target from a live neighbor, flagged or
    // advertising removal, shows the labels, usable masks and alive bits of its counted view
    // once that view has held still for SettleCycles
    task check_uncounted(int unsigned n);
      sr_epoch_state_t now;
      sr_epoch_state_t was;
      counted_t        view;
      sr_sb_word_t     expect_word;
      sr_sb_word_t     own;
      bit              known;
      string           looks;
      now = epoch_state[n];
      was = state_prev[n];
      known = now.phase != EpochIdle && ran[n] && !joining[n] && counted_view(n, view);
      if (!known || !counted_known[n] || view != counted_prev[n] || now.target != was.target) counted_since[n] = cycle;
      counted_known[n] = known;
      counted_prev[n] = view;
      if (!known || view.uncounted == '0 || now.phase != EpochDraining || was.phase != EpochDraining) return;
      if (cycle - counted_since[n] < SettleCycles) return;

      uncounted_checks++;
      expect_word = counted_word(n, view);
      own = own_word[n];
      if (own.epoch == now.target && counted_agrees(n, expect_word)) return;
      looks = "";
      for (int unsigned p = 1; p <= NumNetPorts; p++)
        if (view.flagged[p-1]) looks = {looks, $sformatf(", port %0d lookahead %s", p, word_text(kept_word[n][p-1]))};
      check(0, $sformatf("[flagged_labels] %s draining epoch %0d, flagged ports%s, removed ports%s: own word %s usable %s alive %b, expected labels %s usable %s alive %b%s",
                         node_text(n), now.target, ports_text(view.flagged), ports_text(view.uncounted & ~view.flagged),
                         word_text(own), usable_text(own), own.alive, labels_text(expect_word.label), usable_text(expect_word),
                         expect_word.alive, looks));
    endtask

    task check_words(int unsigned n);
      sr_epoch_state_t now;
      sr_epoch_state_t was;
      now = epoch_state[n];
      was = state_prev[n];
      for (int unsigned p = 1; p <= NumNetPorts; p++) begin
        sr_sb_word_t w;
        if (!has_port(n, p) || !end_up[n][p-1]) continue;
        if (!sb_out[n][p-1].valid) begin
          longint since;
          since = tx_at[n][p-1];
          if (end_rise[n][p-1] > since) since = end_rise[n][p-1];
          if (first_run[n] > since) since = first_run[n];
          // A start pauses sends for three cycles, and a refresh due then goes out after them
          if (ran[n] && cycle - since > Refresh + ((start_at[n] >= since) ? 3 : 0))
            check_soft(0, "refresh", $sformatf("%s: no word on port %0d for %0d cycles", node_text(n), p, cycle - since));
          continue;
        end
        w = sb_out[n][p-1].word;
        if (watch == int'(n)) $display("%0d %s sends on port %0d: %s", cycle, node_text(n), p, word_text(w));
        tx_at[n][p-1] = cycle;
        adv_word[n] = w;
        adv_at[n] = cycle;
        check_soft(w.reserved == '0, "reserved bits", $sformatf("%s: reserved word bits %b", node_text(n), w.reserved));
        check_soft(!w.behind || was.phase != EpochIdle, "behind in idle",
                   $sformatf("%s: word with behind set built in idle", node_text(n)));
        if (!ran[n]) continue;
        if (now.phase != EpochIdle && was.phase != EpochIdle) begin
          check_soft(w.settled == '0, "settled outside idle", $sformatf("%s: word with settled %0d while phase %0d", node_text(n),
                                                                        w.settled, now.phase));
          check_soft(w.epoch == now.target || w.epoch == was.target, "word epoch",
                     $sformatf("%s: word of epoch %0d while labeling epoch %0d", node_text(n), w.epoch, now.target));
        end
        if (now.phase == EpochIdle && was.phase == EpochIdle)
          check_soft(w.epoch == now.active, "word epoch", $sformatf("%s: word of epoch %0d while idle in epoch %0d", node_text(n),
                                                                   w.epoch, now.active));
        check_soft(w.settled <= diameter_value + 1, "settled cap", $sformatf("%s: settled %0d over the diameter plus one", node_text(n),
                                                                              w.settled));
        begin
          longint g;
          g = gen_of(w.epoch);
          // A router that was cut off numbers its own epochs, so its words are not claims on the mesh's
          // Only stable words are final, and a router that counted a neighbor catching up as safe
          // shows lower counts while its labels change
          if (leaves_flagged_out(n)) catching[n] = 1;
          if (!was_alone[n] && gen_declared.exists(g) && gen_declared[g] < cycle && !catching[n] &&
              (w.stability == diameter_value || now.phase == EpochIdle) &&
              (!word_claimed[n].exists(g) || word_claimed[n][g] != w.label)) begin
            word_claimed[n][g] = w.label;
            add_claim(ClaimWord, n, g, w.label);
          end
        end
      end
    endtask

    function void add_claim(claim_kind_e kind, int unsigned n, longint g, logic [MaxSubnets-1:0][1:0] labels);
      claim_t c;
      // The parts number their epochs apart, so generations do not name one fault map
      if (merging) return;
      c.kind = kind;
      c.node = n;
      c.gen = g;
      c.at = cycle;
      c.labels = labels;
      claims.push_back(c);
    endfunction

    // A live neighbor whose last word is of an epoch the target beats, flagged and left out or
    // still catching up, counts as safe in the router's labels until its word of the target
    // comes, so labels shown meanwhile are not judged
    function bit leaves_flagged_out(int unsigned n);
      if (epoch_state[n].phase == EpochIdle) return 0;
      for (int unsigned p = 1; p <= NumNetPorts; p++) begin
        if (!has_port(n, p) || !end_up[n][p-1] || !rx_fresh[n][p-1]) continue;
        if (beats_epoch(epoch_state[n].target, rx_word[n][p-1].epoch)) return 1;
      end
      return 0;
    endfunction

    // Labels declared stable are the last ones the router advertised for the epoch. While a
    // neighbor's word is of an older epoch they can be less unsafe than the fixpoint, so such a
    // declaration neither counts as one for the epoch nor is judged.
    function void declare(int unsigned n);
      longint g;
      g = gen_of(epoch_state[n].target);
      if (leaves_flagged_out(n)) return;
      catching[n] = 0;
      if (!gen_declared.exists(g)) gen_declared[g] = cycle;
      if (was_alone[n] || adv_at[n] < 0 || adv_word[n].epoch != epoch_state[n].target) return;
      add_claim(ClaimDeclared, n, g, adv_word[n].label);
    endfunction

    // Removal completes in the cycle after the first cycle in which the router has run the
    // removal epoch for a cycle, no trigger is seen, every live neighbor's word shows the epoch
    // run with nothing toward this router, and the router is empty. Words count from the second
    // cycle after they arrive.
    function bit removal_ready(int unsigned n);
      if (removal_epoch_gen[n] < 0 || !ran[n] || epoch_state[n].phase != EpochIdle) return 0;
      if (state_prev[n].phase != EpochIdle) return 0;
      if (gen_of(epoch_state[n].active) < removal_epoch_gen[n]) return 0;
      if (view_change_at[n] >= cycle - 1) return 0;
      if (empty[n] != '1 || toward[n] != '0) return 0;
      for (int unsigned p = 0; p < NumPorts; p++) if (in_record[n][p].valid) return 0;
      for (int unsigned p = 0; p < NumNetPorts; p++) if (out_record[n][p].valid) return 0;
      for (int unsigned p = 1; p <= NumNetPorts; p++) begin
        sr_sb_word_t w;
        if (!has_port(n, p) || !end_up[n][p-1]) continue;
        if (!rx_known_before[n][p-1]) return 0;
        w = rx_word_before[n][p-1];
        if (w.epoch != epoch_state[n].active || w.settled == 0 || w.toward) return 0;
      end
      return 1;
    endfunction

    task check_removal(int unsigned n);
      bit done;
      bit ready;
      done = status[n].removal_done;
      if (removal_started[n] < 0) begin
        if (done && cycle - removal_cleared[n] > 2)
          check_soft(0, "removal done after clear", $sformatf("%s: removal_done still high after the command was cleared", node_text(n)));
        if (!removal_done_prev[n] && done && cycle - removal_cleared[n] > 2)
          check_soft(0, "removal done without command", $sformatf("%s: removal_done rose with no removal command", node_text(n)));
        removal_done_prev[n] = done;
        return;
      end

      if (removal_epoch_gen[n] < 0 && epoch_state[n].phase != EpochIdle && last_start[n] > removal_started[n])
        removal_epoch_gen[n] = target_gen[n];
      ready = removal_ready(n);
      if (ready) removal_ready_at[n][cycle] = 1;
      if (ready && removal_cond_at[n] < 0) begin
        removal_cond_at[n] = cycle;
        $display("%s: %s removal conditions met at cycle %0d", test_name, node_text(n), cycle);
      end

      if (done && !removal_done_prev[n]) begin
        removal_done_at[n] = cycle;
        $display("%s: %s removal_done at cycle %0d", test_name, node_text(n), cycle);
        check_soft(removal_ready_at[n].exists(cycle - 1), "removal done early",
                   $sformatf("%s: removal_done without the removal conditions in the cycle before", node_text(n)));
      end
      if (!done && removal_ready_at[n].exists(cycle - 1))
        check_soft(0, "removal done late",
                   $sformatf("%s: removal_done still low the cycle after the removal conditions held", node_text(n)));
      if (removal_done_prev[n] && !done)
        check_soft(0, "removal done fell", $sformatf("%s: removal_done fell while the command is set", node_text(n)));
      removal_done_prev[n] = done;
      if (removal_ready_at[n].exists(cycle - 2)) removal_ready_at[n].delete(cycle - 2);
    endtask

    // ONE CYCLE

    task step();
      @(negedge clk_i);
      tick();
      for (int unsigned n = 0; n < NumNodes; n++) begin
        cmd[n].override_write = 1'b0;
        view_prev[n] = view_now[n];
      end
      apply_events();
      for (int unsigned n = 0; n < NumNodes; n++)
        for (int unsigned p = 0; p < NumNetPorts; p++) begin
          rx_word_before[n][p] = rx_word_last[n][p];
          rx_known_before[n][p] = rx_known_last[n][p];
          rx_word_last[n][p] = rx_word[n][p];
          rx_known_last[n][p] = rx_fresh[n][p] && end_up[n][p];
        end
      deliver();
      drive_ports();
      drive_pops();
      drive_records();
      for (int unsigned n = 0; n < NumNodes; n++) begin
        view_now[n] = view_of(n);
        if (view_now[n] != view_prev[n]) view_change_at[n] = cycle;
      end
      #1;
      for (int unsigned n = 0; n < NumNodes; n++) if (started[n] === 1'b1) start_at[n] = cycle;
      for (int unsigned n = 0; n < NumNodes; n++) if (!in_reset[n]) track_epoch(n);

      // The removal scenarios name their own failure ahead of the counted-neighbor check
      if (removed_watch) check_removed_hidden();
      for (int unsigned n = 0; n < NumNodes; n++) check_router(n);
      check_records();

      // Words on the pins go onto the wire
      for (int unsigned n = 0; n < NumNodes; n++)
        for (int unsigned p = 1; p <= NumNetPorts; p++) begin
          wire_word_t w;
          if (!has_port(n, p) || !end_up[n][p-1] || !sb_out[n][p-1].valid) continue;
          w.word = sb_out[n][p-1].word;
          w.sent = cycle;
          w.due = cycle + Latency;
          w.lost = 0;
          wire_q[n][p-1].push_back(w);
        end

      for (int unsigned n = 0; n < NumNodes; n++) begin
        state_prev[n] = epoch_state[n];
        ec_prev[n] = epoch_change[n];
        label_prev[n] = active_label[n];
        drain_prev[n] = |drain[n];

        // The run waits while a flagged neighbor is left out, and until a round has counted
        // it again, so any flagged word that the target beats excuses a late run until the run
        if (epoch_state[n].phase == EpochIdle) begin
          flag_seen[n] = 0;
        end else begin
          for (int unsigned p = 1; p <= NumNetPorts; p++) begin
            if (has_port(n, p) && end_up[n][p-1] && rx_word[n][p-1].behind &&
                beats_epoch(epoch_state[n].target, rx_word[n][p-1].epoch))
              flag_seen[n] = 1;
          end
        end
        if (drain_until[n] >= 0 && drain_until[n] < cycle) drain_until[n] = -1;
      end
    endtask

    // DEBUG

    function string word_text(sr_sb_word_t w);
      return $sformatf("e%0d lab %s st %0d set %0d rm %0d", w.epoch, labels_text(w.label), w.stability, w.settled, w.removal);
    endfunction

    function void dump_state();
      for (int unsigned n = 0; n < NumNodes; n++) begin
        string line;
        line = $sformatf("%s phase %0d act %0d tgt %0d route %0d ec %0d inj %0d ran %0d | sent %s @%0d |", node_text(n),
                         epoch_state[n].phase, epoch_state[n].active, epoch_state[n].target, epoch_state[n].route,
                         epoch_change[n], inject_enable[n], ran[n], word_text(adv_word[n]), adv_at[n]);
        for (int unsigned p = 1; p <= NumNetPorts; p++)
          if (has_port(n, p))
            line = {line, $sformatf(" p%0d%s %s @%0d", p, end_up[n][p-1] ? "" : "(down)", word_text(rx_word[n][p-1]), rx_at[n][p-1])};
        $display("%s", line);
      end
    endfunction

    // CONVERGENCE

    function bit converged(output string why);
      int unsigned comp[NumNodes];
      int          comp_epoch[int unsigned];
      longint      comp_change[int unsigned];
      why = "";
      if (pending.size() > 0) begin
        why = "events pending";
        return 0;
      end
      components(comp);

      // Every router of a part of the mesh where a view changed runs an epoch started after that
      for (int unsigned n = 0; n < NumNodes; n++)
        if (!comp_change.exists(comp[n]) || comp_change[comp[n]] < view_change_at[n]) comp_change[comp[n]] = view_change_at[n];
      for (int unsigned n = 0; n < NumNodes; n++) begin
        if (!in_reset[n] && ran[n] && last_run[n] <= comp_change[comp[n]]) begin
          why = $sformatf("%s has run no epoch since the change at cycle %0d", node_text(n), comp_change[comp[n]]);
          return 0;
        end
        if (in_reset[n] || !ran[n] || epoch_state[n].phase != EpochIdle) begin
          why = $sformatf("%s phase %0d ran %0d", node_text(n), epoch_state[n].phase, ran[n]);
          return 0;
        end
        if (!comp_epoch.exists(comp[n])) comp_epoch[comp[n]] = int'(epoch_state[n].active);
        else if (comp_epoch[comp[n]] != int'(epoch_state[n].active)) begin
          why = $sformatf("%s runs epoch %0d, its neighbors %0d", node_text(n), epoch_state[n].active, comp_epoch[comp[n]]);
          return 0;
        end
      end
      return 1;
    endfunction

    function bit settled_all();
      for (int unsigned n = 0; n < NumNodes; n++) begin
        if (epoch_change[n]) return 0;
        if (!alone(n) && (adv_at[n] < 0 || adv_word[n].settled != diameter_value + 1)) return 0;
      end
      return 1;
    endfunction

    // Waits until every router runs the newest epoch of its part of the mesh and
    // the indications fall, then compares the whole state with the model
    task settle(string what, longint bound);
      string why;
      longint since;
      longint run_at;
      sr_epoch_state_t held[NumNodes];
      while (pending.size() > 0) step();
      since = last_change;
      forever begin
        if (converged(why)) break;
        if (cycle - since > bound) dump_state();
        if (cycle - since > bound) fail($sformatf("[run_bound] %s: not every router runs one epoch %0d cycles after the last change (%s)",
                                                  what, cycle - since, why));
        step();
      end
      run_at = cycle - since;
      check(run_at <= bound, $sformatf("[run_bound] %s: new epoch run after %0d cycles, bound %0d", what, run_at, bound));
      if (run_at > worst_run) worst_run = run_at;
      forever begin
        if (settled_all()) break;
        if (cycle - since > bound + RunBound) dump_state();
        if (cycle - since > bound + RunBound) fail($sformatf("%s: epoch_change_o still high %0d cycles after the last change",
                                                              what, cycle - since));
        step();
        if (!converged(why)) fail($sformatf("%s: a new epoch started with the fault map unchanged (%s)", what, why));
      end
      if (cycle - since > worst_settle) worst_settle = cycle - since;
      $display("%s: %s: every router ran the epoch %0d cycles after the last change, indications fell after %0d", test_name,
               what, run_at, cycle - since);

      // Quiet stretch: no new epoch, refreshes keep coming
      for (int unsigned n = 0; n < NumNodes; n++) held[n] = epoch_state[n];
      repeat (2 * Refresh + 2 * Latency) begin
        step();
        for (int unsigned n = 0; n < NumNodes; n++)
          check_soft(epoch_state[n] == held[n], "epoch in quiet", $sformatf("%s: %s: epoch state changed with the fault map unchanged",
                                                                             what, node_text(n)));
      end
      final_checks(what);
      judge_claims(what);
    endtask

    task final_checks(string what);
      int unsigned comp[NumNodes];
      refresh_map();
      components(comp);

      for (int unsigned n = 0; n < NumNodes; n++) begin
        sr_sb_word_t expect_word;
        sr_epoch_t   active;
        expect_word = map.word(n);
        active = epoch_state[n].active;
        check(labels_match(map, n, active_label[n]),
              $sformatf("%s: %s active labels %s, model %s", what, node_text(n), labels_text(active_label[n]),
                        labels_text(model_labels(map, n))));
        check(status[n].label == active_label[n], $sformatf("%s: %s status labels differ from the active labels", what, node_text(n)));
        check(!epoch_change[n] && !ordered_hold[n], $sformatf("%s: %s indication %0d ordered hold %0d after settling", what,
                                                              node_text(n), epoch_change[n], ordered_hold[n]));
        check(inject_enable[n] == !cmd[n].removal, $sformatf("%s: %s inject_enable %0d with removal command %0d", what, node_text(n),
                                                             inject_enable[n], cmd[n].removal));
        check(own_word[n].epoch == active && labels_match(map, n, own_word[n].label) && own_word[n].removal == cmd[n].removal,
              $sformatf("%s: %s own word epoch %0d labels %s removal %0d", what, node_text(n), own_word[n].epoch,
                        labels_text(own_word[n].label), own_word[n].removal));
        for (int s = 0; s < int'(NumSubnets); s++)
          check(own_word[n].usable[s] == expect_word.usable[s], $sformatf("%s: %s own usable[%0d] %b, model %b", what, node_text(n), s,
                                                                            own_word[n].usable[s], expect_word.usable[s]));
        check(own_word[n].alive == expect_word.alive, $sformatf("%s: %s own alive %b, model %b", what, node_text(n),
                                                                own_word[n].alive, expect_word.alive));
        if (!alone(n)) begin
          sr_sb_word_t w;
          w = adv_word[n];
          check(w.epoch == active && labels_match(map, n, w.label) && w.alive == expect_word.alive && w.removal == cmd[n].removal &&
                w.settled == diameter_value + 1,
                $sformatf("%s: %s advertises epoch %0d labels %s alive %b removal %0d settled %0d, expected %0d %s %b %0d %0d", what,
                          node_text(n), w.epoch, labels_text(w.label), w.alive, w.removal, w.settled, active,
                          labels_text(model_labels(map, n)), expect_word.alive, cmd[n].removal, diameter_value + 1));
          for (int s = 0; s < int'(NumSubnets); s++)
            check(w.usable[s] == expect_word.usable[s], $sformatf("%s: %s advertises usable[%0d] %b, model %b", what, node_text(n), s,
                                                                  w.usable[s], expect_word.usable[s]));
        end
        for (int unsigned p = 1; p <= NumNetPorts; p++) begin
          int unsigned m;
          sr_sb_word_t kept;
          sr_sb_word_t far_word;
          if (!has_port(n, p)) continue;
          m = far_node(n, p);
          if (!end_up[n][p-1] || !end_up[m][far_port(p)-1]) continue;
          check(port_up[n][p] == 1'b1, $sformatf("%s: %s port %0d not in use with the link up", what, node_text(n), p));
          kept = kept_word[n][p-1];
          far_word = map.word(m);
          check(kept.epoch == epoch_state[m].active && labels_match(map, m, kept.label) && kept.alive == far_word.alive &&
                kept.removal == cmd[m].removal,
                $sformatf("%s: %s kept word on port %0d: epoch %0d labels %s alive %b removal %0d, neighbor %0d %s %b %0d", what,
                          node_text(n), p, kept.epoch, labels_text(kept.label), kept.alive, kept.removal, epoch_state[m].active,
                          labels_text(model_labels(map, m)), far_word.alive, cmd[m].removal));
          for (int s = 0; s < int'(NumSubnets); s++)
            check(kept.usable[s] == far_word.usable[s], $sformatf("%s: %s kept usable[%0d] on port %0d %b, model %b", what,
                                                                  node_text(n), s, p, kept.usable[s], far_word.usable[s]));
        end
        check(run_pulses[n] == runs[n], $sformatf("%s: %s ran %0d epochs, %0d epoch_run pulses", what, node_text(n), runs[n],
                                                  run_pulses[n]));
        if (records_quiet[n]) begin
          check(int'(status[n].record_count) == run_epochs[n].size(),
                $sformatf("%s: %s record count %0d, %0d epoch runs not yet popped", what, node_text(n), status[n].record_count,
                          run_epochs[n].size()));
        end
      end
    endtask

    // Declared, run and advertised labels of earlier epochs against the fixpoint
    // of the fault map each router saw when it started that epoch
    task judge_claims(string what);
      sr_ref_label_map models[longint];
      bit              usable_gen[longint];
      foreach (claims[i]) begin
        claim_t c;
        longint g;
        c = claims[i];
        g = c.gen;
        if (!usable_gen.exists(g)) begin
          bit ok;
          ok = gen_impure.exists(g) && !gen_impure[g];
          if (ok) begin
            sr_ref_label_map m;
            m = new(NumDims, Extent);
            for (int unsigned n = 0; n < NumNodes; n++) begin
              if (entry_at[n].exists(g)) load_view(m, n, entry_view[n][g]);
              else if (alone(n)) load_view(m, n, view_now[n]);
              else ok = 0;
            end
            m.compute_labels();
            models[g] = m;
          end
          usable_gen[g] = ok;
        end
        if (!usable_gen[g]) begin
          claims_skipped++;
          continue;
        end
        claims_checked++;
        check_soft(labels_match(models[g], c.node, c.labels), "labels against fixpoint",
                   $sformatf("%s: %s %s labels %s at cycle %0d for epoch generation %0d, fixpoint %s", what, node_text(c.node),
                             c.kind == ClaimDeclared ? "declared stable" : c.kind == ClaimRun ? "ran" : "advertised after stability",
                             labels_text(c.labels), c.at, g, labels_text(model_labels(models[g], c.node))));
      end
      claims.delete();
    endtask

    // RECORD QUEUE SCENARIO

    typedef struct {
      int unsigned node;
      bit          is_out;
      int unsigned port;
      sr_record_t  record;
    } offer_t;

    offer_t      offers[$];          // not yet offered on the pins
    bit          offer_busy[NumNodes][2][NumPorts];
    offer_t      offer_now[NumNodes][2][NumPorts];
    longint      offer_since[NumNodes][2][NumPorts];
    sr_record_t  queue_model[$];
    sr_record_t  expect_push[$];     // taken and due to enter
    int unsigned expect_drops;
    int unsigned seen_drops;
    int unsigned record_node;
    int unsigned taken_total;
    bit          record_test;
    bit          pop_now;
    longint      last_queue_event;
    int unsigned epoch_pushes;

    function sr_record_t random_record(int unsigned port, bit is_out);
      sr_record_t r;
      r.kind = is_out ? (chance(50) ? RecordCut : RecordUnconfirmed) : (chance(50) ? RecordRouteFail : RecordTruncation);
      r.port = sr_port_t'(port);
      r.vc = 2'($urandom);
      r.epoch = epoch_state[record_node].active;
      r.tag = 16'($urandom);
      r.src = node_coords(urange(0, NumNodes - 1));
      r.dst = node_coords(urange(0, NumNodes - 1));
      return r;
    endfunction

    function void offer(bit is_out, int unsigned port);
      offer_t o;
      o.node = record_node;
      o.is_out = is_out;
      o.port = port;
      o.record = random_record(is_out ? port + 1 : port, is_out);
      offers.push_back(o);
    endfunction

    task drive_records();
      offer_t keep[$];
      for (int unsigned n = 0; n < NumNodes; n++) begin
        in_record[n] = '0;
        out_record[n] = '0;
      end
      if (!record_test) return;
      foreach (offers[i]) begin
        offer_t o;
        o = offers[i];
        if (offer_busy[o.node][o.is_out][o.port]) begin
          keep.push_back(o);
          continue;
        end
        o.record.epoch = epoch_state[o.node].active;
        offer_busy[o.node][o.is_out][o.port] = 1;
        offer_now[o.node][o.is_out][o.port] = o;
        offer_since[o.node][o.is_out][o.port] = cycle;
      end
      offers = keep;
      for (int unsigned p = 0; p < NumPorts; p++) begin
        if (offer_busy[record_node][0][p]) in_record[record_node][p] = '{valid: 1'b1, record: offer_now[record_node][0][p].record};
        if (p < NumNetPorts && offer_busy[record_node][1][p])
          out_record[record_node][p] = '{valid: 1'b1, record: offer_now[record_node][1][p].record};
      end
      cmd[record_node].record_pop = pop_now;
    endtask

    // Handshakes are taken from the pins, and the queue model follows the push and
    // drop pulses, because the order of records offered together is free
    task check_records();
      int unsigned taken;
      int unsigned n;
      if (!record_test) return;
      n = record_node;
      taken = 0;
      for (int unsigned p = 0; p < NumPorts; p++)
        for (int is_out = 0; is_out < 2; is_out++) begin
          bit ready;
          if (is_out && p >= NumNetPorts) continue;
          if (!offer_busy[n][is_out][p]) continue;
          ready = is_out ? out_ready[n][p] : in_ready[n][p];
          if (!ready) begin
            check_soft(cycle - offer_since[n][is_out][p] < 64, "record starved",
                       $sformatf("%s %s port %0d record offered for %0d cycles", node_text(n), is_out ? "output" : "input", p,
                                 cycle - offer_since[n][is_out][p]));
            continue;
          end
          taken++;
          taken_total++;
          expect_push.push_back(offer_now[n][is_out][p].record);
          offer_busy[n][is_out][p] = 0;
          last_queue_event = cycle;
        end
      check_soft(taken <= 1, "records per cycle", $sformatf("%s took %0d records in one cycle", node_text(n), taken));
      if (trace && (taken > 0 || status[n].record_push || status[n].record_drop || cmd[n].record_pop))
        $display("%0d queue: taken %0d push %0d drop %0d kind %0d port %0d pop %0d count %0d model %0d phase %0d", cycle, taken,
                 status[n].record_push, status[n].record_drop, status[n].event_kind, status[n].event_port, cmd[n].record_pop,
                 status[n].record_count, queue_model.size(), epoch_state[n].phase);

      if (status[n].record_push) begin
        sr_record_t r;
        int found;
        found = -1;
        last_queue_event = cycle;
        if (status[n].event_kind == RecordEpochChange) begin
          check_soft(last_run[n] >= cycle - 2 || epoch_state[n].phase == EpochDraining, "epoch record without run",
                     $sformatf("%s: epoch-change record pushed with no run", node_text(n)));
          r = '0;
          r.kind = RecordEpochChange;
          r.epoch = (epoch_state[n].phase == EpochDraining) ? epoch_state[n].target : epoch_state[n].active;
          queue_model.push_back(r);
          epoch_pushes++;
        end else begin
          foreach (expect_push[i]) if (expect_push[i].kind == status[n].event_kind && expect_push[i].port == status[n].event_port) begin
            found = i;
            break;
          end
          check_soft(found >= 0, "push without record", $sformatf("%s: push of kind %0d port %0d that no port offered", node_text(n),
                                                                  status[n].event_kind, status[n].event_port));
          if (found >= 0) begin
            queue_model.push_back(expect_push[found]);
            expect_push.delete(found);
          end
        end
      end
      if (status[n].record_drop) begin
        int found;
        found = -1;
        seen_drops++;
        last_queue_event = cycle;
        foreach (expect_push[i]) if (expect_push[i].port == status[n].event_port && expect_push[i].kind == status[n].event_kind) begin
          found = i;
          break;
        end
        check_soft(found >= 0, "drop without record", $sformatf("%s: drop of kind %0d port %0d that no port offered", node_text(n),
                                                                status[n].event_kind, status[n].event_port));
        check_soft(queue_model.size() == Depth, "drop with room", $sformatf("%s: record dropped with %0d of %0d entries in the model",
                                                                            node_text(n), queue_model.size(), Depth));
        if (found >= 0) expect_push.delete(found);
      end
      check_soft(!(status[n].record_push && status[n].record_drop), "push and drop",
                 $sformatf("%s: push and drop pulses in one cycle", node_text(n)));
      check_soft(expect_push.size() <= 1, "record taken without event",
                 $sformatf("%s: %0d taken records with no push or drop pulse", node_text(n), expect_push.size()));
    endtask

    // Compares the front and count once nothing has moved for a few cycles
    task compare_queue(string what);
      int unsigned n;
      n = record_node;
      check(expect_push.size() == 0, $sformatf("%s: %0d taken records never entered or dropped", what, expect_push.size()));
      check(int'(status[n].record_count) == queue_model.size(), $sformatf("%s: record count %0d, model %0d", what,
                                                                           status[n].record_count, queue_model.size()));
      check(status[n].record_valid == (queue_model.size() > 0), $sformatf("%s: record_valid %0d with %0d in the model", what,
                                                                           status[n].record_valid, queue_model.size()));
      if (queue_model.size() > 0) begin
        sr_record_t front;
        front = status[n].record;
        check(front == queue_model[0], $sformatf("%s: front record %h, model %h", what, front, queue_model[0]));
      end
    endtask

    task quiet_steps(int unsigned count);
      repeat (count) step();
    endtask

    task pop_one(string what);
      compare_queue(what);
      pop_now = 1;
      step();
      pop_now = 0;
      if (queue_model.size() > 0) void'(queue_model.pop_front());
      last_queue_event = cycle;
      quiet_steps(3);
      compare_queue({what, " after pop"});
    endtask

    task wait_offers();
      int unsigned guard;
      guard = 0;
      forever begin
        bit busy;
        busy = offers.size() > 0;
        for (int unsigned p = 0; p < NumPorts; p++) busy |= offer_busy[record_node][0][p] | offer_busy[record_node][1][p];
        if (!busy) break;
        step();
        guard++;
        if (guard > 500) fail("records offered were not all taken within 500 cycles");
      end
      quiet_steps(4);
    endtask

    task run_record_queue();
      int all_ports;
      int unsigned overflow_before;
      record_node = NumNodes / 2;
      records_quiet[record_node] = 0;
      record_test = 1;
      pop_now = 0;
      all_ports = NumPorts + NumNetPorts;

      // Leftover epoch-change records are popped first
      quiet_steps(4);
      while (status[record_node].record_valid) begin
        check(status[record_node].record.kind == RecordEpochChange,
              $sformatf("leftover record of kind %0d", status[record_node].record.kind));
        pop_now = 1;
        step();
        pop_now = 0;
        quiet_steps(2);
      end
      compare_queue("empty");

      // Every port offers in the same cycle, more records than the depth in 4D
      overflow_before = seen_drops;
      for (int unsigned p = 0; p < NumPorts; p++) offer(0, p);
      for (int unsigned p = 0; p < NumNetPorts; p++) offer(1, p);
      wait_offers();
      compare_queue("all ports at once");
      check(taken_total == all_ports, $sformatf("%0d of %0d records taken", taken_total, all_ports));
      check(queue_model.size() == (all_ports < Depth ? all_ports : Depth), $sformatf("%0d records entered of %0d offered",
                                                                                     queue_model.size(), all_ports));

      // Fill past the depth: the surplus is dropped and counted
      begin
        int extra;
        extra = Depth - queue_model.size() + 3;
        for (int i = 0; i < extra; i++) offer(i % 2, urange(0, NumNetPorts - 1));
      end
      wait_offers();
      compare_queue("overflow");
      check(queue_model.size() == Depth, $sformatf("queue holds %0d after overflow, depth %0d", queue_model.size(), Depth));
      check(seen_drops - overflow_before == all_ports + 3 - (all_ports < Depth ? all_ports : Depth),
            $sformatf("%0d drops on overflow, expected %0d", seen_drops - overflow_before,
                      all_ports + 3 - (all_ports < Depth ? all_ports : Depth)));
      overflow_before = seen_drops;

      // A pop in the cycle a record is offered to a full queue makes room first
      offer(0, 1);
      pop_now = 1;
      step();
      pop_now = 0;
      void'(queue_model.pop_front());
      wait_offers();
      compare_queue("pop while push at full");
      check(seen_drops == overflow_before, "record dropped although a pop made room in the same cycle");

      // Drain by pops, then a pop on the empty queue does nothing
      while (queue_model.size() > 0) pop_one("drain");
      pop_one("pop on empty");
      compare_queue("empty again");

      // Push and pop together on an empty queue: the record stays
      offer(1, 0);
      pop_now = 1;
      step();
      pop_now = 0;
      wait_offers();
      compare_queue("push with pop on empty");
      check(queue_model.size() == 1, $sformatf("%0d records after push with pop on an empty queue", queue_model.size()));
      while (queue_model.size() > 0) pop_one("drain");

      // Records keep coming while an override write starts an epoch here
      schedule(cycle + 2, EventOverride, record_node, 0, 1);
      for (int i = 0; i < 40; i++) begin
        offer(i % 2, urange(0, NumNetPorts - 1));
        quiet_steps(urange(1, 12));
        if (queue_model.size() > Depth / 2) begin
          wait_offers();
          pop_one("mixed");
        end
      end
      wait_offers();
      while (!(epoch_state[record_node].phase == EpochIdle && runs[record_node] > 0 && last_run[record_node] > last_change)) step();
      quiet_steps(8);
      compare_queue("with epoch record");
      check(epoch_pushes >= 1, "no epoch-change record entered while port records were offered");
      while (queue_model.size() > 0) pop_one("final drain");
      run_epochs[record_node].delete();
      record_test = 0;
      records_quiet[record_node] = 1;
      schedule(cycle + 1, EventOverride, record_node, 0, 0);
      settle("override cleared", RunBound);
    endtask

    // SCENARIOS

    function int unsigned node_at(int unsigned x, int unsigned y, int unsigned z, int unsigned w = 0);
      return x + SizeX * (y + SizeY * (z + SizeZ * w));
    endfunction

    function int unsigned interior_node();
      int unsigned c[MaxDims];
      for (int d = 0; d < MaxDims; d++) c[d] = (d < int'(NumDims) && Sizes[d] > 2) ? 1 : 0;
      return node_at(c[0], c[1], c[2], c[3]);
    endfunction

    task reset_all();
      for (int unsigned n = 0; n < NumNodes; n++) begin
        rst_n[n] = 1'b0;
        in_reset[n] = 1;
        reset_end[n] = 0;
        cmd[n] = '0;
        forget_router(n);
      end
      repeat (3) step();
      for (int unsigned n = 0; n < NumNodes; n++) begin
        rst_n[n] = 1'b1;
        in_reset[n] = 0;
        reset_end[n] = cycle;
      end

      // Link controllers bring every link up a few cycles later, each end on its own
      for (int unsigned n = 0; n < NumNodes; n++)
        for (int unsigned p = 1; p <= NumNetPorts; p += 2)
          if (has_port(n, p)) schedule_link(cycle + urange(1, 8), n, p, 1, urange(0, MaxSkew), chance(50));
    endtask

    task router_reset(int unsigned n);
      longint at;
      // Both ends of every link are down before the reset starts
      at = cycle + 1;
      for (int unsigned p = 1; p <= NumNetPorts; p++)
        if (has_port(n, p)) schedule_link(at, n, p, 0, urange(0, MaxSkew), chance(50));
      at += MaxSkew + 1;
      schedule(at, EventReset, n, 0, 0);
      schedule(at + 20, EventReset, n, 0, 1);
      for (int unsigned p = 1; p <= NumNetPorts; p++)
        if (has_port(n, p)) schedule_link(at + 20 + urange(1, 6), n, p, 1, urange(0, MaxSkew), chance(50));
    endtask

    // A corner router takes its target seven epochs past its active epoch with override
    // writes for its missing x- port, which change no label, and writes once more while its
    // x+ neighbor drains. That trigger starts nothing until the target runs, and the run is
    // followed by the next epoch.
    task run_drain_restart();
      int unsigned guard;
      int unsigned value;
      sr_epoch_t   held;
      restart_node = 0;
      restart_watch = far_node(0, 1);
      schedule(cycle + 1, EventDrain, restart_node, 0, 2500);
      schedule(cycle + 1, EventDrain, restart_watch, 0, 2500);
      value = 0;
      for (int i = 0; i < 7; i++) begin
        value ^= 1 << 1;
        schedule(cycle + 3 + 4 * i, EventOverride, restart_node, 0, value);
      end
      guard = 0;
      forever begin
        step();
        guard++;
        if (pending.size() == 0 && epoch_state[restart_node].phase == EpochDraining &&
            epoch_state[restart_watch].phase == EpochDraining &&
            sr_epoch_t'(epoch_state[restart_node].target - epoch_state[restart_node].active) == sr_epoch_t'(7))
          break;
        if (guard > RunBound) fail("the restarting router and its neighbor never drained together with the target seven ahead");
      end
      held = epoch_state[restart_node].target;
      $display("%s: %s and %s drain epoch %0d, trigger at cycle %0d", test_name, node_text(restart_node),
               node_text(restart_watch), held, cycle + 1);
      value ^= 1 << 1;
      schedule(cycle + 1, EventOverride, restart_node, 0, value);

      guard = 0;
      while (epoch_state[restart_node].active != held) begin
        step();
        guard++;
        check_soft(epoch_state[restart_node].target == held && !(started[restart_node] === 1'b1), "start at seven ahead",
                   $sformatf("%s: started epoch %0d while epoch %0d was seven ahead", node_text(restart_node),
                             epoch_state[restart_node].target, held));
        if (guard > RunBound + 2500) fail($sformatf("%s never ran epoch %0d once its drain bit cleared", node_text(restart_node), held));
      end
      repeat (3) begin
        step();
        if (started[restart_node] === 1'b1) break;
      end
      check(started[restart_node] === 1'b1 && epoch_state[restart_node].target == sr_epoch_t'(held + 1'b1),
            $sformatf("%s did not start epoch %0d after running %0d", node_text(restart_node), sr_epoch_t'(held + 1'b1), held));
      settle("trigger held while the target was seven ahead", RunBound + 2500);
    endtask

    // An interior router drains six epochs without running any while the rest of the mesh runs
    // them, then starts a seventh. Its z+ link falls and rises, so its neighbors label epochs
    // eight and nine past its active one, and its drain bit stays set until the z+ port is in
    // use again, as for an old head queued behind a head for that port. The router must run
    // its target, then its neighbors' epoch, and every router the newest epoch in the bound.
    task run_far_neighbor_drain();
      int unsigned guard;
      int unsigned r;
      int unsigned z_plus;
      int unsigned value;
      sr_epoch_t   base;
      sr_epoch_t   held;
      sr_epoch_t   far_epoch;
      sr_epoch_state_t seven_ahead;
      longint      rise_at;
      r = interior_node();
      z_plus = 5;
      base = epoch_state[r].active;
      port_hold[r] = z_plus;
      port_hold_fell[r] = 0;

      // Six epochs drained here and run everywhere else
      value = 0;
      for (int unsigned i = 1; i <= 6; i++) begin
        value ^= 1 << 3;
        schedule(cycle + 3, EventOverride, r, 0, value);
        guard = 0;
        forever begin
          bit others_ran;
          step();
          guard++;
          others_ran = pending.size() == 0 && epoch_state[r].target == sr_epoch_t'(base + i);
          for (int unsigned n = 0; n < NumNodes; n++)
            if (n != r && !(epoch_state[n].phase == EpochIdle && epoch_state[n].active == sr_epoch_t'(base + i))) others_ran = 0;
          if (others_ran) break;
          if (guard > RunBound) fail($sformatf("the rest of the mesh never ran epoch %0d", sr_epoch_t'(base + i)));
        end
        check(epoch_state[r].active == base && epoch_state[r].phase == EpochDraining,
              $sformatf("%s phase %0d active %0d after epoch %0d ran elsewhere, expected draining with active %0d", node_text(r),
                        epoch_state[r].phase, epoch_state[r].active, sr_epoch_t'(base + i), base));
      end

      // The seventh start, then the z+ link falls and rises at both ends
      merging = 1;
      value ^= 1 << 3;
      schedule(cycle + 1, EventOverride, r, 0, value);
      held = sr_epoch_t'(base + 7);
      guard = 0;
      while (epoch_state[r].target != held) begin
        step();
        guard++;
        if (guard > 10) fail($sformatf("%s did not start epoch %0d", node_text(r), held));
      end
      $display("%s: %s labels epoch %0d over active %0d, z+ link falls at cycle %0d", test_name, node_text(r), held, base,
               cycle + 20);
      schedule_link(cycle + 20, r, z_plus, 0, 0);
      schedule_link(cycle + 50, r, z_plus, 1, 0);
      rise_at = cycle + 50;

      // Run of the target, which the drain bit holds until the z+ port is in use
      guard = 0;
      far_epoch = held;
      while (!(epoch_state[r].phase == EpochIdle && epoch_state[r].active == held)) begin
        step();
        guard++;
        if (ref_epoch_newer(epoch_state[far_node(r, z_plus)].target, far_epoch)) far_epoch = epoch_state[far_node(r, z_plus)].target;
        check_soft(epoch_state[r].target == held, "start at seven ahead",
                   $sformatf("%s: target moved from %0d to %0d before the run", node_text(r), held, epoch_state[r].target));
        if (cycle > rise_at + RunBound) begin
          dump_state();
          fail($sformatf("%s phase %0d active %0d target %0d, z+ port in use %0d, z+ neighbor labels epoch %0d, %0d cycles after the rise",
                         node_text(r), epoch_state[r].phase, epoch_state[r].active, epoch_state[r].target, port_up[r][z_plus],
                         epoch_state[far_node(r, z_plus)].target, cycle - rise_at));
        end
      end
      check(port_hold[r] == 0, $sformatf("%s ran epoch %0d with its drain bit held", node_text(r), held));
      seven_ahead = '0;
      seven_ahead.phase = EpochDraining;
      seven_ahead.active = base;
      seven_ahead.target = held;
      seven_ahead.route = held;
      check(far_word(far_epoch, seven_ahead), $sformatf("z+ neighbor labeled epoch %0d, not far from active %0d", far_epoch, base));
      $display("%s: %s ran epoch %0d at cycle %0d, %0d cycles after the rise, its z+ neighbor labeled far epoch %0d", test_name,
               node_text(r), held, cycle, cycle - rise_at, far_epoch);

      settle("a router seven ahead with a far neighbor on a held port", RunBound);
      check(epoch_state[r].active == far_epoch || ref_epoch_newer(epoch_state[r].active, far_epoch),
            $sformatf("%s runs epoch %0d, older than its neighbors' epoch %0d", node_text(r), epoch_state[r].active, far_epoch));
      merging = 0;
    endtask

    // Steps until every router but the held one, and its live neighbors when asked, is idle in the epoch
    task wait_rest_idle(int unsigned r, bit skip_neighbors, sr_epoch_t epoch);
      int unsigned guard;
      guard = 0;
      forever begin
        bit done;
        step();
        guard++;
        done = pending.size() == 0;
        for (int unsigned n = 0; n < NumNodes; n++) begin
          bit neighbor;
          neighbor = 0;
          for (int unsigned p = 1; p <= NumNetPorts; p++)
            if (has_port(r, p) && end_up[r][p-1] && far_node(r, p) == n) neighbor = 1;
          if (n == r || (skip_neighbors && neighbor)) continue;
          if (!(epoch_state[n].phase == EpochIdle && epoch_state[n].active == epoch)) done = 0;
        end
        if (done) return;
        if (guard > RunBound) begin
          dump_state();
          fail($sformatf("the routers around %s never ran epoch %0d", node_text(r), epoch));
        end
      end
    endtask

    // An interior router drains its target seven epochs past its active one, its drain bit held
    // until its z+ port is in use again, as for an old-epoch head queued behind a head for that
    // port. Its z+ link falls and the rest of the mesh runs on until the z+ neighbor is idle seven
    // epochs after that target. The link then rises at the neighbor first, and at the router only
    // once the neighbor has started its next epoch, exactly eight after the router's target. The
    // router can neither start nor step to that epoch, so only the neighbor's stable words of it
    // can bring the port into use while the router drains.
    task run_far_eight_drain();
      int unsigned guard;
      int unsigned r;
      int unsigned m;
      int unsigned corner;
      int unsigned z_plus;
      sr_epoch_t   base;
      sr_epoch_t   held;
      sr_epoch_t   beyond;
      sr_sb_word_t look;
      r = interior_node();
      z_plus = 5;
      m = far_node(r, z_plus);
      corner = 0;

      // The epoch eight after the held target must have bit 3 set to beat it
      while ((sr_epoch_t'(epoch_state[r].active + 4'd15) & 4'd8) == 0) begin
        schedule(cycle + 3, EventOverride, corner, 0, cmd[corner].fault_override[NumNetPorts-1:0] ^ (1 << 1));
        settle("epoch number step", RunBound);
      end

      // Seven starts while the router drains, each run by every other router
      base = epoch_state[r].active;
      held = sr_epoch_t'(base + 4'd7);
      beyond = sr_epoch_t'(held + 4'd8);
      port_hold[r] = z_plus;
      port_hold_fell[r] = 0;
      for (int unsigned i = 1; i <= 7; i++) begin
        schedule(cycle + 3, EventOverride, corner, 0, cmd[corner].fault_override[NumNetPorts-1:0] ^ (1 << 1));
        wait_rest_idle(r, 0, sr_epoch_t'(base + i));
      end
      guard = 0;
      while (!(epoch_state[r].phase == EpochDraining && epoch_state[r].target == held)) begin
        step();
        guard++;
        if (guard > RunBound) fail($sformatf("%s never drained epoch %0d over active %0d", node_text(r), held, base));
      end
      check(epoch_state[r].active == base, $sformatf("%s runs epoch %0d, expected %0d", node_text(r), epoch_state[r].active, base));

      // The z+ link falls and the rest runs on to seven past the held target
      merging = 1;
      $display("%s: %s drains epoch %0d over active %0d, z+ link falls at cycle %0d", test_name, node_text(r), held, base, cycle + 5);
      schedule_link(cycle + 5, r, z_plus, 0, 0);
      wait_rest_idle(r, 1, sr_epoch_t'(held + 4'd1));
      for (int unsigned i = 2; i <= 7; i++) begin
        schedule(cycle + 3, EventOverride, corner, 0, cmd[corner].fault_override[NumNetPorts-1:0] ^ (1 << 1));
        wait_rest_idle(r, 1, sr_epoch_t'(held + i));
      end
      check(epoch_state[r].phase == EpochDraining && epoch_state[r].active == base && epoch_state[r].target == held,
            $sformatf("%s phase %0d active %0d target %0d, expected draining %0d over %0d", node_text(r), epoch_state[r].phase,
                      epoch_state[r].active, epoch_state[r].target, held, base));

      // The neighbor's idle word is sent before its own start, so the router's end rises only
      // after that word would have arrived, and it hears the new epoch alone
      $display("%s: %s is idle in epoch %0d, z+ link rises at cycle %0d there and %0d cycles later at %s", test_name, node_text(m),
               epoch_state[m].active, cycle + 1, 3 * Latency, node_text(r));
      schedule(cycle + 1, EventLink, m, far_port(z_plus), 1);
      schedule(cycle + 1 + 3 * Latency, EventLink, r, z_plus, 1);

      guard = 0;
      while (!(end_up[r][z_plus-1] && port_up[r][z_plus])) begin
        step();
        guard++;
        check_soft(epoch_state[r].target == held && epoch_state[r].active == base, "start at seven ahead",
                   $sformatf("%s: active %0d target %0d before the run of %0d", node_text(r), epoch_state[r].active,
                             epoch_state[r].target, held));
        if (guard > RunBound) begin
          dump_state();
          fail($sformatf("%s draining epoch %0d over %0d: z+ port not in use %0d cycles after the rise, last z+ word %s",
                         node_text(r), held, base, guard, word_text(rx_word[r][z_plus-1])));
        end
      end
      look = kept_word[r][z_plus-1];
      check(look.epoch == beyond && int'(look.stability) == int'(diameter_value) && far_taken_at[r][z_plus-1] == cycle &&
            far_taken_state[r][z_plus-1].phase == EpochDraining,
            $sformatf("%s: z+ port came into use with %s, expected the stable far word of epoch %0d received while draining",
                      node_text(r), word_text(look), beyond));
      $display("%s: %s z+ port in use at cycle %0d with the neighbor's stable word of epoch %0d, eight after its target %0d",
               test_name, node_text(r), cycle, beyond, held);

      // The run of the held target, then one epoch everywhere
      guard = 0;
      while (!(epoch_state[r].phase == EpochIdle && epoch_state[r].active == held)) begin
        step();
        guard++;
        if (guard > RunBound) fail($sformatf("%s never ran epoch %0d once its z+ port was in use", node_text(r), held));
      end
      settle("a router seven ahead whose z+ neighbor is eight after its target", RunBound);
      check(port_hold[r] == 0, $sformatf("%s settled with its drain bit still held", node_text(r)));
      check(epoch_state[r].active == beyond || ref_epoch_newer(epoch_state[r].active, beyond),
            $sformatf("%s runs epoch %0d, older than its z+ neighbor's epoch %0d", node_text(r), epoch_state[r].active, beyond));
      merging = 0;
    endtask

    // Cuts the mesh between x = half - 1 and x = half and runs epochs on the low side until
    // it is the given number of epochs ahead
    int unsigned join_seam[$];  // low routers of the cut links, port x+

    task split_apart(int unsigned apart);
      int unsigned half;
      int unsigned low;
      int unsigned high;
      int unsigned steps;
      int unsigned value;
      half = SizeX / 2;
      low = node_at(0, 0, 0, 0);
      high = node_at(SizeX - 1, 0, 0, 0);
      join_seam.delete();
      for (int unsigned n = 0; n < NumNodes; n++) begin
        sr_coords_t at;
        at = node_coords(n);
        if (at[0] == sr_coord_t'(half - 1)) join_seam.push_back(n);
      end
      foreach (join_seam[i]) schedule_link(cycle + 5, join_seam[i], 1, 0, urange(0, MaxSkew), chance(50));
      settle("mesh cut in two", RunBound);

      steps = (apart - int'(sr_epoch_t'(epoch_state[low].active - epoch_state[high].active))) & 15;
      $display("%s: low part runs epoch %0d, high part %0d, %0d more epochs on the low part", test_name,
               epoch_state[low].active, epoch_state[high].active, steps);
      value = 0;
      for (int unsigned i = 0; i < steps; i++) begin
        value ^= 1 << 1;
        schedule(cycle + 3, EventOverride, low, 0, value);
        settle($sformatf("low part epoch step %0d", i + 1), RunBound);
      end
      check(sr_epoch_t'(epoch_state[low].active - epoch_state[high].active) == sr_epoch_t'(apart),
            $sformatf("parts run epochs %0d and %0d, not %0d apart", epoch_state[low].active, epoch_state[high].active, apart));
    endtask

    // Joins the two parts in one cycle
    task run_join(int unsigned apart);
      split_apart(apart);
      merging = 1;
      foreach (join_seam[i]) schedule_link(cycle + 5, join_seam[i], 1, 1, 0);
      settle($sformatf("parts joined %0d epochs apart", apart), RunBound);
      merging = 0;
      $display("%s: joined parts run epoch %0d", test_name, epoch_state[0].active);
    endtask

    // Joins two parts eight epochs apart over one link, with the drain bit of its losing end held
    // until the link's port is in use, as for an old head queued behind a head for the other part.
    // The seam triggers put the winning epoch exactly eight after the losing target there. With
    // one link no other router of the losing part sees the far word and steps past it.
    task run_join_drain();
      int unsigned low;
      int unsigned high;
      int unsigned r;
      sr_epoch_t   low_next;
      sr_epoch_t   high_next;
      sr_epoch_t   apart;
      split_apart(8);
      low = join_seam[0];
      high = far_node(low, 1);
      low_next = sr_epoch_t'(epoch_state[low].active + 1'b1);
      high_next = sr_epoch_t'(epoch_state[high].active + 1'b1);
      apart = sr_epoch_t'(low_next - high_next);
      if (apart == sr_epoch_t'(8) && !low_next[3]) begin
        r = low;
        port_hold[r] = 1;
      end else begin
        r = high;
        port_hold[r] = 2;
      end
      port_hold_fell[r] = 1;
      $display("%s: parts take epochs %0d and %0d at the seam trigger, %s holds its drain until port %0d is in use", test_name,
               low_next, high_next, node_text(r), port_hold[r]);
      merging = 1;
      schedule_link(cycle + 5, low, 1, 1, 0);
      settle("parts joined 8 epochs apart over one link with a drain held at its losing end", RunBound);
      check(port_hold[r] == 0, $sformatf("%s settled with its drain bit still held", node_text(r)));
      merging = 0;
    endtask

    // Fails two links of a losing router while it labels the winning epoch seven ahead of its
    // active one. The trigger waits for that epoch to run and then starts the next.
    task run_restart_seven_ahead();
      int unsigned guard;
      int unsigned r;
      int unsigned count;
      bit          found;
      sr_epoch_t   held;
      split_apart(9);
      merging = 1;
      foreach (join_seam[i]) schedule_link(cycle + 5, join_seam[i], 1, 1, 0);
      guard = 0;
      found = 0;
      r = 0;
      while (!found) begin
        step();
        guard++;
        foreach (join_seam[i]) begin
          sr_epoch_state_t now;
          now = epoch_state[join_seam[i]];
          if (!found && now.phase != EpochIdle && sr_epoch_t'(now.target - now.active) == sr_epoch_t'(7)) begin
            found = 1;
            r = join_seam[i];
          end
        end
        if (guard > RunBound) fail("no router of the losing part labeled an epoch seven ahead of its active one");
      end
      held = epoch_state[r].target;
      $display("%s: %s labels epoch %0d seven ahead of %0d, two of its links fail at cycle %0d", test_name, node_text(r), held,
               epoch_state[r].active, cycle + 1);
      count = 0;
      for (int unsigned p = 2; p <= 4 && count < 2; p++) begin
        if (!has_port(r, p)) continue;
        schedule_link(cycle + 1, r, p, 0, 0);
        count++;
      end

      guard = 0;
      while (epoch_state[r].active != held) begin
        step();
        guard++;
        check_soft(epoch_state[r].target == held, "restart at seven ahead",
                   $sformatf("%s: target moved from %0d to %0d before the run", node_text(r), held, epoch_state[r].target));
        check_soft(!(started[r] === 1'b1), "restart at seven ahead", $sformatf("%s: epoch %0d started again", node_text(r), held));
        if (guard > RunBound) fail($sformatf("%s never ran epoch %0d", node_text(r), held));
      end
      repeat (3) begin
        step();
        if (started[r] === 1'b1) break;
      end
      check(started[r] === 1'b1 && epoch_state[r].target == sr_epoch_t'(held + 1'b1),
            $sformatf("%s did not start epoch %0d after running %0d", node_text(r), sr_epoch_t'(held + 1'b1), held));
      settle("links failed at a router seven ahead during the join", RunBound);
      merging = 0;
    endtask

    // Join order of the specification
    function bit beats_epoch(sr_epoch_t a, sr_epoch_t b);
      return ref_epoch_newer(a, b) || ((((int'(a) - int'(b)) & 15) == 8) && a[3]);
    endfunction

    // Far by the join order of the specification, with its serial comparison
    function bit far_word(sr_epoch_t word_epoch, sr_epoch_state_t state);
      int unsigned ahead;
      int unsigned past_target;
      bit          beats;
      ahead = (int'(word_epoch) - int'(state.active)) & 15;
      past_target = (int'(word_epoch) - int'(state.target)) & 15;
      beats = ref_epoch_newer(word_epoch, state.target) || (past_target == 8 && word_epoch[3]);
      return beats && ahead >= 8;
    endfunction

    // Words received on one port of one router and its epoch state, by cycle
    sr_sb_word_t     heard_word[longint];   // last word received up to that cycle
    bit              heard_new[longint];    // a word was received in that cycle
    sr_epoch_state_t heard_state[longint];

    task step_heard(int unsigned r, int unsigned port);
      step();
      heard_word[cycle] = rx_word[r][port-1];
      heard_new[cycle] = sb_in[r][port-1].valid;
      heard_state[cycle] = epoch_state[r];
    endtask

    // Epoch that a router with one live port starts on a word judged against its epoch state,
    // or -1. A word of the active epoch in idle is taken to differ from the word the epoch was
    // run with, which the bench does not see.
    function int start_offer(sr_sb_word_t w, sr_epoch_state_t state, sr_epoch_state_t earlier);
      if (state.target != earlier.target) return -1;  // first cycle of a start
      if (state.phase == EpochIdle) begin
        if (ref_epoch_newer(w.epoch, state.active)) return int'(w.epoch);
        if (far_word(w.epoch, state) || w.epoch == state.active) return int'(sr_epoch_t'(state.active + 1'b1));
        return -1;
      end
      if (far_word(w.epoch, state))
        return (sr_epoch_t'(w.epoch - state.target) == 4'd8 && sr_epoch_t'(state.target - state.active) != 4'd7) ?
               int'(sr_epoch_t'(state.target + 1'b1)) : -1;
      if (ref_epoch_newer(w.epoch, state.target) && ref_epoch_newer(w.epoch, state.active)) return int'(w.epoch);
      return -1;
    endfunction

    // A seam router of the losing part loses its other links as the seam rises, so it labels
    // with a far word on its only live port. It must still run the epoch it labels, which is
    // not always active + 1, because the first word across the seam can be newer and started.
    task run_all_far();
      int unsigned guard;
      int unsigned r;
      int unsigned seam;
      bit          only_far;
      sr_epoch_t   labeled;
      longint      at;
      longint      shown;
      int          offer;
      string       expected;
      string       around;
      split_apart(9);
      r = join_seam[0];
      seam = 1;
      merging = 1;
      at = cycle + 5;
      foreach (join_seam[i]) schedule_link(at, join_seam[i], seam, 1, 0);
      for (int unsigned p = 1; p <= NumNetPorts; p++)
        if (p != seam && has_port(r, p)) schedule_link(at, r, p, 0, 0);

      // Labeling with only a far word
      guard = 0;
      forever begin
        step_heard(r, seam);
        guard++;
        only_far = epoch_state[r].phase != EpochIdle && cycle > at && end_up[r][seam-1] && rx_fresh[r][seam-1] &&
                   far_word(rx_word[r][seam-1].epoch, epoch_state[r]);
        for (int unsigned p = 1; p <= NumNetPorts; p++)
          if (p != seam && has_port(r, p) && end_up[r][p-1]) only_far = 0;
        if (only_far) break;
        if (guard > RunBound) fail($sformatf("%s never labeled with only a far neighbor", node_text(r)));
      end
      labeled = epoch_state[r].target;
      $display("%s: %s labels epoch %0d over active %0d, its only live neighbor advertises far epoch %0d at cycle %0d",
               test_name, node_text(r), labeled, epoch_state[r].active, rx_word[r][seam-1].epoch, cycle);

      // Run of the labeled epoch
      guard = 0;
      while (!(epoch_state[r].phase == EpochIdle && epoch_state[r].active == labeled)) begin
        step_heard(r, seam);
        guard++;
        check_soft(epoch_state[r].target == labeled, "far neighbor only",
                   $sformatf("%s: target moved from %0d to %0d before the run", node_text(r), labeled, epoch_state[r].target));
        if (guard > RunBound) fail($sformatf("%s, with only a far neighbor, never ran epoch %0d", node_text(r), labeled));
      end
      $display("%s: %s ran epoch %0d with only a far neighbor at cycle %0d", test_name, node_text(r), labeled, cycle);

      // Next start, from the last word received up to three cycles before the target shows it,
      // judged against the epoch state of the cycle after that word
      guard = 0;
      while (epoch_state[r].target == labeled) begin
        step_heard(r, seam);
        guard++;
        if (guard > RunBound) fail($sformatf("%s started nothing after running epoch %0d", node_text(r), labeled));
      end
      shown = cycle;
      offer = start_offer(heard_word[shown-3], heard_state[shown-2], heard_state[shown-3]);
      expected = "no start";
      if (offer >= 0) expected = $sformatf("%0d", offer);
      around = "";
      for (longint c = shown - 6; c <= shown; c++) begin
        string how;
        how = heard_new[c] ? "received" : "last";
        around = {around, $sformatf("; cycle %0d: %s %s, phase %0d active %0d target %0d", c, how, word_text(heard_word[c]),
                                    heard_state[c].phase, heard_state[c].active, heard_state[c].target)};
      end
      $display("%s: %s shows target %0d at cycle %0d, started %0d%s", test_name, node_text(r), epoch_state[r].target, shown,
               started[r], around);
      check(offer >= 0 && epoch_state[r].target == sr_epoch_t'(offer),
            $sformatf("[far_start] seed %0d, %s port %0d: target %0d at cycle %0d after running %0d, expected %s from %s, %s%s",
                      seed, node_text(r), seam, epoch_state[r].target, shown, labeled,
                      expected, word_text(heard_word[shown-3]),
                      $sformatf("the last word up to cycle %0d, judged in cycle %0d", shown - 3, shown - 2), around));
      settle("a seam router whose only live neighbor is far", RunBound);
      merging = 0;
    endtask

    // Cuts the mesh into four quarters around the z axis, numbers their epochs four apart in
    // order around the ring, and joins them in one cycle
    task run_join_ring();
      int unsigned hx;
      int unsigned hy;
      int unsigned corner[4];
      int unsigned cuts[$];
      sr_epoch_t   base;
      hx = SizeX / 2;
      hy = SizeY / 2;
      for (int unsigned n = 0; n < NumNodes; n++) begin
        sr_coords_t at;
        at = node_coords(n);
        if (at[0] == sr_coord_t'(hx - 1)) cuts.push_back(n * 16 + 1);
        if (at[1] == sr_coord_t'(hy - 1)) cuts.push_back(n * 16 + 3);
      end
      foreach (cuts[i]) schedule_link(cycle + 5, cuts[i] / 16, cuts[i] % 16, 0, urange(0, MaxSkew), chance(50));
      settle("mesh cut in four", RunBound);

      corner[0] = node_at(0, 0, 0, 0);
      corner[1] = node_at(SizeX - 1, 0, 0, 0);
      corner[2] = node_at(SizeX - 1, SizeY - 1, 0, 0);
      corner[3] = node_at(0, SizeY - 1, 0, 0);
      base = epoch_state[corner[0]].active;
      for (int k = 1; k < 4; k++) begin
        int unsigned steps;
        int unsigned bit_index;
        steps = (int'(base) + 4 * k - int'(epoch_state[corner[k]].active)) & 15;
        bit_index = (node_coords(corner[k])[0] == 0) ? 1 : 0;  // a port off the mesh, no label changes
        for (int unsigned i = 0; i < steps; i++) begin
          schedule(cycle + 3, EventOverride, corner[k], 0, cmd[corner[k]].fault_override[NumNetPorts-1:0] ^ (1 << bit_index));
          settle($sformatf("quarter %0d epoch step %0d", k, i + 1), RunBound);
        end
      end
      $display("%s: quarters run epochs %0d %0d %0d %0d", test_name, epoch_state[corner[0]].active,
               epoch_state[corner[1]].active, epoch_state[corner[2]].active, epoch_state[corner[3]].active);

      merging = 1;
      foreach (cuts[i]) schedule_link(cycle + 5, cuts[i] / 16, cuts[i] % 16, 1, 0);
      settle("four quarters joined in a ring", RunBound);
      merging = 0;
    endtask

    // REMOVED NEIGHBOR LEFT OUT

    // The word lets a route name the port: its alive bit or a usable bit for a hop on it
    function bit shows_port(sr_sb_word_t w, int unsigned port);
      if (w.alive[port-1]) return 1;
      for (int unsigned s = 0; s < NumSubnets; s++) begin
        int b;
        b = ref_usable_bit(NumDims, s / 2, sr_port_t'(port));
        if (b >= 0 && w.usable[s][b]) return 1;
      end
      return 0;
    endfunction

    // 1 when the last word on the port is far, 2 when it is flagged and the target beats it
    function int left_out_kind(int unsigned r, int unsigned p, sr_epoch_state_t state);
      sr_sb_word_t w;
      w = rx_word[r][p-1];
      if (state.phase == EpochIdle || !end_up[r][p-1] || !rx_fresh[r][p-1]) return 0;
      if (far_word(w.epoch, state)) return 1;
      if (w.behind && beats_epoch(state.target, w.epoch)) return 2;
      return 0;
    endfunction

    function string kind_text(int kind);
      if (kind == 1) return "far";
      if (kind == 2) return "flagged";
      return "counted";
    endfunction

    // The fault map with the port marked when no word of the target epoch is kept from it
    function sr_last_word_map last_word_model(int unsigned r, int unsigned p, bit uncounted);
      sr_last_word_map m;
      m = new(NumDims, Extent);
      for (int unsigned n = 0; n < NumNodes; n++) load_view(m, n, view_now[n]);
      m.uncounted[r * MaxNetPorts + p - 1] = uncounted;
      m.last_removal[r * MaxNetPorts + p - 1] = rx_word[r][p-1].removal;
      m.compute_labels();
      return m;
    endfunction

    task compare_left_out(string what, int unsigned r, int unsigned p, bit uncounted, logic [MaxSubnets-1:0][1:0] labels,
                          sr_sb_word_t w);
      sr_last_word_map m;
      sr_sb_word_t expect_word;
      m = last_word_model(r, p, uncounted);
      expect_word = m.word(r);
      check_soft(labels_match(m, r, labels), "removed neighbor labels",
                 $sformatf("%s: %s labels %s, model %s", what, node_text(r), labels_text(labels), labels_text(model_labels(m, r))));
      check_soft(w.alive == expect_word.alive && !w.alive[p-1], "removed neighbor alive",
                 $sformatf("%s: %s alive %b, model %b with port %0d clear", what, node_text(r), w.alive, expect_word.alive, p));
      for (int s = 0; s < int'(NumSubnets); s++)
        check_soft(w.usable[s] == expect_word.usable[s], "removed neighbor usable",
                   $sformatf("%s: %s usable[%0d] %b, model %b", what, node_text(r), s, w.usable[s], expect_word.usable[s]));
    endtask

    // Neither the router's own word nor a neighbor's lookahead word of it lets a route into the
    // node. While the node's last word is neither far nor flagged and no word of the target is kept
    // from it, the node counts as faulty only through its last word's removal flag, and a failure
    // in that state or up to CountedCycles after it is named on its own. A lookahead word is
    // judged when it is taken.
    task check_removed_hidden();
      int unsigned     r;
      int unsigned     p;
      sr_epoch_state_t now;
      string           name;
      r = removed_router;
      p = removed_port;
      now = epoch_state[r];
      if (now.phase != EpochIdle && end_up[r][p-1] &&
          (!rx_fresh[r][p-1] || (left_out_kind(r, p, now) == 0 && rx_word[r][p-1].epoch != now.target)))
        removed_counted_at = cycle;
      name = (cycle - removed_counted_at <= CountedCycles) ? "removed_counted" : "removed_alive";
      check(!shows_port(own_word[r], p),
            $sformatf("[%s] %s own word of route epoch %0d shows port %0d alive %b or usable (%s), last word there %s", name,
                      node_text(r), now.route, p, own_word[r].alive, word_text(own_word[r]), word_text(rx_word[r][p-1])));
      for (int unsigned q = 1; q <= NumNetPorts; q++) begin
        int unsigned n;
        int unsigned back;
        if (!has_port(r, q) || q == p) continue;
        n = far_node(r, q);
        back = far_port(q);
        if (!port_up[n][back]) begin
          removed_look_up[q-1] = 0;
          continue;
        end
        if (!removed_look_up[q-1] || kept_word[n][back-1] != removed_look[q-1]) removed_look_name[q-1] = name;
        removed_look_up[q-1] = 1;
        removed_look[q-1] = kept_word[n][back-1];
        check(!shows_port(kept_word[n][back-1], p),
              $sformatf("[%s] %s lookahead word on port %0d (%s) shows %s port %0d alive %b or usable", removed_look_name[q-1],
                        node_text(n), back, word_text(kept_word[n][back-1]), node_text(r), p, kept_word[n][back-1].alive));
      end
    endtask

    // Override toggle on a port that a corner lacks, so one epoch runs in its part and no label changes
    task part_step(int unsigned corner, string what);
      int unsigned missing;
      missing = (node_coords(corner)[0] == 0) ? 1 : 0;
      schedule(cycle + 3, EventOverride, corner, 0, cmd[corner].fault_override[NumNetPorts-1:0] ^ (1 << missing));
      settle(what, RunBound);
    endtask

    // A node completes its removal on one side of a cut mesh, and then one link rises between it
    // and a router of the other side whose epoch is eight behind the node's. The node's next epoch
    // beats the router's next one when its bit 3 is set, so the node's words stay far there, and
    // otherwise the node falls behind and its words are flagged. Either way the router keeps no
    // word of its target epoch from the node and must count it as faulty. The router's y+ link is
    // down, so the node also decides its xy+ label.
    task run_removal_left_out(bit flagged);
      int unsigned r;
      int unsigned p;
      int unsigned x;
      int unsigned low;
      int unsigned high;
      int unsigned guard;
      int          seen_kind;
      bit          drained;
      longint      at;
      r = node_at(SizeX / 2 - 1, 1, 1, NumDims == 4 ? 1 : 0);
      p = 1;
      x = far_node(r, p);
      low = node_at(0, 0, 0, 0);
      high = node_at(SizeX - 1, 0, 0, 0);

      // Own y+ link down, then the cut
      schedule_link(cycle + 5, r, 3, 0, urange(0, MaxSkew), chance(50));
      settle("y+ link down", RunBound);
      join_seam.delete();
      for (int unsigned n = 0; n < NumNodes; n++)
        if (node_coords(n)[0] == sr_coord_t'(SizeX / 2 - 1)) join_seam.push_back(n);
      foreach (join_seam[i]) schedule_link(cycle + 5, join_seam[i], 1, 0, urange(0, MaxSkew), chance(50));
      settle("mesh cut in two", RunBound);

      // The parts number their epochs apart from here on
      merging = 1;

      // Removal on the high side
      schedule(cycle + 3, EventRemoval, x, 0, 1);
      settle("removal", RunBound);
      guard = 0;
      while (removal_done_at[x] < 0) begin
        step();
        guard++;
        if (guard > RunBound) fail($sformatf("%s never completed its removal", node_text(x)));
      end

      // Bit 3 of the node's next epoch first, then the gap of eight on the low side
      while ((sr_epoch_t'(epoch_state[x].active + 1'b1) >= 8) == flagged) part_step(high, "high part epoch step");
      while (((int'(epoch_state[x].active) - int'(epoch_state[r].active)) & 15) != 8) part_step(low, "low part epoch step");
      $display("%s: %s runs epoch %0d with its removal complete, %s runs %0d, link between them rises at cycle %0d", test_name,
               node_text(x), epoch_state[x].active, node_text(r), epoch_state[r].active, cycle + 5);

      // The join, watched until the router's first run. A drain bit from the first cycle out of
      // idle keeps the router draining for a while, so its stable words can become lookahead words.
      drain_hold[r] = 500;
      removed_router = r;
      removed_port = p;
      removed_counted_at = -1000;
      for (int q = 0; q < int'(NumNetPorts); q++) removed_look_up[q] = 0;
      removed_watch = 1;
      at = cycle + 5;
      schedule_link(at, r, p, 1, urange(0, 1), chance(50));
      drained = 0;
      seen_kind = 0;
      guard = 0;
      forever begin
        sr_epoch_state_t prior;
        int kind;
        prior = epoch_state[r];
        step();
        guard++;
        if (guard > RunBound) begin
          dump_state();
          fail($sformatf("%s ran no epoch %0d cycles after the link to %s rose", node_text(r), guard, node_text(x)));
        end
        if (cycle <= at) continue;
        kind = left_out_kind(r, p, prior);

        // Draining with the node left out: the own word is that of the target
        if (!drained && prior.phase == EpochDraining && epoch_state[r].phase == EpochDraining &&
            kind != 0 && kind == left_out_kind(r, p, epoch_state[r])) begin
          drained = 1;
          seen_kind = kind;
          $display("%s: %s drains epoch %0d at cycle %0d with %s left out as %s, last word %s", test_name, node_text(r),
                   epoch_state[r].target, cycle, node_text(x), kind_text(kind), word_text(rx_word[r][p-1]));
          check(rx_word[r][p-1].removal, $sformatf("%s: last word of %s does not advertise removal", node_text(r), node_text(x)));
          compare_left_out("draining with the removed neighbor left out", r, p, 1, own_word[r].label, own_word[r]);
        end

        // First run: active labels, and the own word of the epoch a cycle later
        if (prior.phase == EpochDraining && epoch_state[r].phase == EpochIdle) begin
          $display("%s: %s runs epoch %0d at cycle %0d, %s %s, last word %s", test_name, node_text(r), epoch_state[r].active,
                   cycle, node_text(x), kind_text(kind), word_text(rx_word[r][p-1]));
          check(!flagged || kind == 0, $sformatf("%s ran epoch %0d while it left the flagged %s out", node_text(r),
                                                 epoch_state[r].active, node_text(x)));
          check(flagged || kind == 1, $sformatf("[removal_far_state] %s ran epoch %0d without %s far", node_text(r),
                                                epoch_state[r].active, node_text(x)));
          step();
          compare_left_out("epoch run", r, p, kind != 0 || !rx_epochs[r][p-1][prior.target], active_label[r], own_word[r]);
          check(own_word[r].epoch == prior.target,
                $sformatf("%s own word of epoch %0d the cycle after running %0d", node_text(r), own_word[r].epoch, prior.target));
          break;
        end
      end
      check(drained && seen_kind == (flagged ? 2 : 1),
            $sformatf("[removal_left_out_state] %s never drained with %s left out as %s", node_text(r), node_text(x),
                      kind_text(flagged ? 2 : 1)));

      settle(flagged ? "link to a flagged removed node" : "link to a far removed node", RunBound);
      check(removal_done_at[x] >= 0 && status[x].removal_done, $sformatf("%s removal no longer complete", node_text(x)));
      merging = 0;
      removed_watch = 0;
    endtask

    // LOOKAHEAD WORDS OF ANY EPOCH

    // Steps until every router of a part (0 for x below half the mesh, 1 for the rest, -1 for
    // the whole mesh) but the held ones is idle in the epoch
    task wait_idle_except(int unsigned held[$], int part, sr_epoch_t epoch);
      int unsigned guard;
      guard = 0;
      forever begin
        bit done;
        step();
        guard++;
        done = pending.size() == 0;
        for (int unsigned n = 0; n < NumNodes; n++) begin
          bit skip;
          skip = part >= 0 && (int'(node_coords(n)[0]) >= int'(SizeX / 2)) != (part == 1);
          foreach (held[i]) if (held[i] == n) skip = 1;
          if (!skip && !(epoch_state[n].phase == EpochIdle && epoch_state[n].active == epoch)) done = 0;
        end
        if (done) return;
        if (guard > RunBound) begin
          dump_state();
          fail($sformatf("the routers of part %0d never ran epoch %0d", part, epoch));
        end
      end
    endtask

    // Override toggle on a port that a corner lacks, and the wait until its part runs the epoch
    task part_advance(int unsigned corner, int part, int unsigned held[$]);
      int unsigned missing;
      sr_epoch_t   next;
      missing = (node_coords(corner)[0] == 0) ? 1 : 0;
      next = sr_epoch_t'(epoch_state[corner].active + 1'b1);
      schedule(cycle + 3, EventOverride, corner, 0, cmd[corner].fault_override[NumNetPorts-1:0] ^ (1 << missing));
      wait_idle_except(held, part, next);
    endtask

    task wait_draining(int unsigned n, sr_epoch_t target);
      int unsigned guard;
      guard = 0;
      while (!(epoch_state[n].phase == EpochDraining && epoch_state[n].target == target)) begin
        step();
        guard++;
        if (guard > RunBound) begin
          dump_state();
          fail($sformatf("%s never drained epoch %0d", node_text(n), target));
        end
      end
    endtask

    function longint last_stable_at(int unsigned n, int unsigned p);
      for (int i = heard_q[n][p-1].size() - 1; i >= 0; i--) if (shows_stable(heard_q[n][p-1][i].word)) return heard_q[n][p-1][i].at;
      return -1;
    endfunction

    // The mesh is cut between x = half - 1 and x = half. The high router next to the seam drains
    // seven epochs ahead of its active one with its drain bit held, while the rest of its part
    // runs them, and the low part moves on to two epochs after that target. The seam link
    // between the two routers then rises. The low end starts an epoch that is far for the high
    // end, which sets behind, so the low end leaves it out as flagged. The high end's stable
    // words are older than the low end's route epoch and must bring the seam port into use. The
    // high end's drain bit is released once the low end drains with the port in use, as when a
    // head that waited there for the seam port has been ejected at the high end.
    task run_join_older();
      int unsigned half;
      int unsigned w;
      int unsigned l;
      int unsigned seam;
      int unsigned low;
      int unsigned high;
      int unsigned guard;
      int unsigned held[$];
      int unsigned none[$];
      sr_epoch_t   base;
      sr_epoch_t   losing;
      sr_sb_word_t look;
      sr_sb_word_t heard;
      longint      at;
      half = SizeX / 2;
      w = node_at(half - 1, 1, 1, NumDims == 4 ? 1 : 0);
      seam = 1;
      l = far_node(w, seam);
      low = node_at(0, 0, 0, 0);
      high = node_at(SizeX - 1, 0, 0, 0);

      join_seam.delete();
      for (int unsigned n = 0; n < NumNodes; n++) if (node_coords(n)[0] == sr_coord_t'(half - 1)) join_seam.push_back(n);
      foreach (join_seam[i]) schedule_link(cycle + 5, join_seam[i], 1, 0, urange(0, MaxSkew), chance(50));
      settle("mesh cut in two", RunBound);
      merging = 1;

      // Seven epochs of the high part while its seam router drains them
      base = epoch_state[l].active;
      losing = sr_epoch_t'(base + 4'd7);
      drain_held[l] = 1;
      held.push_back(l);
      for (int unsigned i = 1; i <= 7; i++) part_advance(high, 1, held);
      wait_draining(l, losing);
      check(epoch_state[l].active == base, $sformatf("%s runs epoch %0d, expected %0d", node_text(l), epoch_state[l].active, base));

      // The low part two epochs past that target
      while (epoch_state[w].active != sr_epoch_t'(losing + 4'd2)) part_advance(low, 0, none);
      at = cycle + 5;
      $display("%s: %s drains epoch %0d over active %0d, %s is idle in epoch %0d, seam link rises at cycle %0d", test_name,
               node_text(l), losing, base, node_text(w), epoch_state[w].active, at);
      schedule_link(at, w, seam, 1, urange(0, 1), chance(50));

      // The low end drains with the high end left out as flagged
      guard = 0;
      forever begin
        sr_epoch_state_t prior;
        prior = epoch_state[w];
        step();
        guard++;
        if (epoch_state[w].phase == EpochDraining && prior.phase == EpochDraining &&
            left_out_kind(w, seam, epoch_state[w]) == 2 && last_stable_at(w, seam) >= 0 &&
            cycle - last_stable_at(w, seam) > 1 + TakeCycles)
          break;
        if (guard > RunBound) begin
          dump_state();
          fail($sformatf("%s never drained with %s left out as flagged after the seam link rose", node_text(w), node_text(l)));
        end
      end
      look = kept_word[w][seam-1];
      void'(last_heard(w, seam, cycle, -1, 1, heard));
      check(port_up[w][seam] && look == heard && look.epoch == losing && ref_epoch_newer(epoch_state[w].route, look.epoch),
            $sformatf("[seam_lookahead] %s draining epoch %0d with %s flagged: seam port in use %0d with lookahead %s, expected the stable word %s of epoch %0d",
                      node_text(w), epoch_state[w].target, node_text(l), port_up[w][seam], word_text(look), word_text(heard), losing));
      $display("%s: %s drains epoch %0d at cycle %0d with its seam port in use on %s's stable word of epoch %0d", test_name,
               node_text(w), epoch_state[w].target, cycle, node_text(l), look.epoch);

      drain_held[l] = 0;
      settle("seam link up between a part and a router seven ahead of the other part", RunBound);
      merging = 0;
    endtask

    // A router writes OVERRIDE seven times, toggling its z- entry, while the drain bits of some of
    // its neighbors are held and every other router runs each epoch. Those neighbors then drain
    // seven epochs past their active one. The eighth write starts an epoch that is far for them,
    // so they set behind and the router leaves them out as flagged while it drains. Its labels
    // and usable masks must count them with their lookahead words, their stable words of the
    // epoch before. The case must tell that from counting them unsafe in every subnetwork, or,
    // when their words show them unsafe, from counting them safe in the labels.
    task run_flagged(int unsigned n, int unsigned held[$], bit unsafe_words, string what);
      int unsigned guard;
      int unsigned value;
      sr_epoch_t   base;
      counted_t    view;
      counted_t    other_view;
      sr_sb_word_t expect_word;
      sr_sb_word_t other_word;
      string       names;
      base = epoch_state[n].active;
      names = "";
      foreach (held[i]) begin
        drain_held[held[i]] = 1;
        names = {names, i == 0 ? "" : " and ", node_text(held[i])};
      end
      value = 0;
      for (int unsigned i = 1; i <= 7; i++) begin
        value ^= 1 << 5;
        schedule(cycle + 3, EventOverride, n, 0, value);
        wait_idle_except(held, -1, sr_epoch_t'(base + i));
      end
      foreach (held[i]) begin
        wait_draining(held[i], sr_epoch_t'(base + 4'd7));
        check(epoch_state[held[i]].active == base, $sformatf("%s runs epoch %0d, expected %0d", node_text(held[i]),
                                                              epoch_state[held[i]].active, base));
      end
      $display("%s: %s drain epoch %0d over active %0d, eighth write at %s at cycle %0d", test_name, names,
               sr_epoch_t'(base + 4'd7), base, node_text(n), cycle + 3);
      value ^= 1 << 5;
      schedule(cycle + 3, EventOverride, n, 0, value);

      // Draining with every held neighbor left out as flagged until its word has been compared
      guard = 0;
      forever begin
        sr_epoch_state_t prior;
        bit              all_flagged;
        prior = epoch_state[n];
        step();
        guard++;
        all_flagged = counted_known[n];
        foreach (held[i])
          for (int unsigned p = 1; p <= NumNetPorts; p++)
            if (has_port(n, p) && far_node(n, p) == held[i] && !counted_prev[n].flagged[p-1]) all_flagged = 0;
        if (epoch_state[n].phase == EpochDraining && prior.phase == EpochDraining &&
            epoch_state[n].target == sr_epoch_t'(base + 4'd8) && all_flagged && cycle - counted_since[n] >= SettleCycles)
          break;
        if (guard > RunBound) begin
          dump_state();
          fail($sformatf("%s never drained epoch %0d for %0d cycles with %s left out as flagged", node_text(n),
                         sr_epoch_t'(base + 4'd8), SettleCycles, names));
        end
      end

      view = counted_prev[n];
      expect_word = counted_word(n, view);
      other_view = view;
      if (!unsafe_words)
        for (int unsigned p = 1; p <= NumNetPorts; p++)
          if (view.flagged[p-1])
            for (int s = 0; s < int'(NumSubnets); s++) other_view.label[p-1][s] = LabelUnsafe;
      other_word = counted_word(n, other_view, 1);
      check(!used_labels_equal(expect_word.label, other_word.label) || (!unsafe_words && expect_word.usable != other_word.usable),
            $sformatf("%s: labels %s and usable %s do not change when the flagged neighbors count %s", node_text(n),
                      labels_text(expect_word.label), usable_text(expect_word),
                      unsafe_words ? "with their lookahead labels in the own labels" : "as unsafe in every subnetwork"));
      $display("%s: %s drains epoch %0d at cycle %0d, own word %s usable %s, expected labels %s usable %s (%s usable %s with the flagged neighbors %s)",
               test_name, node_text(n), epoch_state[n].target, cycle, word_text(own_word[n]), usable_text(own_word[n]),
               labels_text(expect_word.label), usable_text(expect_word), labels_text(other_word.label), usable_text(other_word),
               unsafe_words ? "with their lookahead labels in the own labels" : "as unsafe in every subnetwork");
      check(counted_agrees(n, expect_word),
            $sformatf("[flagged_labels] %s draining epoch %0d: own word %s usable %s alive %b, expected labels %s usable %s alive %b",
                      node_text(n), epoch_state[n].target, word_text(own_word[n]), usable_text(own_word[n]), own_word[n].alive,
                      labels_text(expect_word.label), usable_text(expect_word), expect_word.alive));

      foreach (held[i]) drain_held[held[i]] = 0;
      settle(what, RunBound);
    endtask

    // The x+ and y+ neighbors of an interior router are held, and every label is safe
    task run_flagged_pair();
      int unsigned n;
      int unsigned held[$];
      n = interior_node();
      held.push_back(far_node(n, 1));
      held.push_back(far_node(n, 3));
      run_flagged(n, held, 0, "two flagged neighbors of a draining router");
    endtask

    // The interior router is held with its x+ and y+ links down, so its words show it unsafe in
    // xy+, and its y- neighbor, whose x- link is down too, is unsafe in xy+ only by those words
    task run_flagged_unsafe();
      int unsigned f;
      int unsigned n;
      int unsigned held[$];
      f = interior_node();
      n = far_node(f, 4);
      schedule_link(cycle + 5, f, 1, 0, urange(0, MaxSkew), chance(50));
      schedule_link(cycle + 5, f, 3, 0, urange(0, MaxSkew), chance(50));
      schedule_link(cycle + 5, n, 2, 0, urange(0, MaxSkew), chance(50));
      settle("links down around the router to be held", RunBound);
      check(map.label(f, 0) == LabelUnsafe && map.label(n, 0) == LabelUnsafe,
            $sformatf("%s and %s are not both unsafe in xy+ in the model", node_text(f), node_text(n)));
      held.push_back(f);
      run_flagged(n, held, 1, "a flagged neighbor whose words show it unsafe");
    endtask

    // Runs until some router leaves idle, at most the given cycles
    task wait_phase(sr_epoch_phase_e phase, int unsigned router, int unsigned limit);
      repeat (limit) begin
        step();
        if (epoch_state[router].phase == phase) return;
      end
      fail($sformatf("%s never reached phase %0d", node_text(router), phase));
    endtask

    task run_scenario();
      int unsigned a;
      int unsigned b;
      int unsigned c;
      case (scenario)
        "reset": begin
          // Second whole reset after the first join
          reset_all();
          settle("second reset", RunBound + 4 * Refresh);
        end

        "link_interior", "link_edge", "link_corner": begin
          if (scenario == "link_interior") begin
            a = interior_node();
            b = 1;
          end else if (scenario == "link_edge") begin
            a = node_at(0, 1, 1, NumDims == 4 ? 1 : 0);
            b = 3;
          end else begin
            a = 0;
            b = 1 + 2 * urange(0, NumDims - 1);
          end
          $display("%s: link down at %s port %0d", test_name, node_text(a), b);
          schedule_link(cycle + 5, a, b, 0, urange(0, MaxSkew), chance(50));
          settle("link down", RunBound);
          schedule_link(cycle + 5, a, b, 1, urange(0, MaxSkew), chance(50));
          settle("link up again", RunBound);
          // Far end detects the fall at the contract's limit
          schedule_link(cycle + 5, a, b, 0, MaxSkew, 1);
          settle("link down, far end late", RunBound);
        end

        "node_fault": begin
          a = interior_node();
          schedule_node(cycle + 5, a, 0);
          settle("node fault", RunBound);
          c = 0;
          schedule_node(cycle + 5, c, 0);
          settle("corner node fault as well", RunBound);
          schedule_node(cycle + 5, a, 1);
          schedule_node(cycle + 5, c, 1);
          settle("nodes back", RunBound);
        end

        "two_adjacent_nodes": begin
          a = interior_node();
          b = far_node(a, 3);
          for (int unsigned p = 1; p <= NumNetPorts; p++) begin
            if (has_port(a, p)) schedule_link(cycle + 5, a, p, 0, (far_node(a, p) == b) ? 0 : urange(0, MaxSkew));
            if (has_port(b, p) && far_node(b, p) != a) schedule_link(cycle + 5, b, p, 0, urange(0, MaxSkew));
          end
          settle("two adjacent nodes", RunBound);
          a = node_at(SizeX - 1, SizeY - 1, 0, 0);
          b = far_node(a, 2);
          for (int unsigned p = 1; p <= NumNetPorts; p++) begin
            if (has_port(a, p)) schedule_link(cycle + 5, a, p, 0, 0);
            if (has_port(b, p) && far_node(b, p) != a) schedule_link(cycle + 5, b, p, 0, 0);
          end
          settle("two adjacent nodes at an edge", RunBound);
        end

        "override": begin
          a = interior_node();
          b = 1 + urange(0, NumNetPorts - 1);
          schedule(cycle + 3, EventOverride, a, 0, 1 << (b - 1));
          settle("override write", RunBound);
          begin
            sr_epoch_state_t held;
            held = epoch_state[a];
            schedule(cycle + 3, EventOverride, a, 0, 1 << (b - 1));
            repeat (4 * Refresh) step();
            check(epoch_state[a] == held, "a write of the same override value started an epoch");
          end
          c = far_node(a, 4);
          schedule(cycle + 3, EventOverride, c, 0, 1 << 2);
          settle("second override", RunBound);
          schedule(cycle + 3, EventOverride, a, 0, 0);
          schedule(cycle + 3, EventOverride, c, 0, 0);
          settle("override cleared", RunBound);
        end

        "removal": begin
          // The x+ neighbor keeps its port toward the removing router in use after the router
          // has emptied, and the router keeps one of its own output ports in use for a while
          a = interior_node();
          b = far_node(a, 1);
          schedule(cycle + 3, EventRemoval, a, 0, 1);
          schedule(cycle + 3, EventEmpty, a, 0, 700);
          schedule(cycle + 3, EventToward, a, 3, 900);
          schedule(cycle + 3, EventToward, b, far_port(1), 1000);
          settle("removal", RunBound);
          repeat (1300) begin
            step();
            if (removal_done_at[a] >= 0) break;
          end
          check(removal_done_at[a] >= 0, "removal_done never rose");
          check(removal_done_at[a] > removal_started[a] + 1000 + Latency,
                "removal_done before the neighbor's toward bit fell and reached the router");
          schedule(cycle + 3, EventRemoval, a, 0, 0);
          settle("removal cleared", RunBound);
          schedule(cycle + 3, EventRemoval, a, 0, 1);
          schedule(cycle + 3, EventRemoval, b, 0, 1);
          settle("two neighbors removed", RunBound);
          repeat (200) step();
          check(removal_done_at[a] >= 0 && removal_done_at[b] >= 0, "removal_done of two neighbors");
          schedule(cycle + 3, EventRemoval, a, 0, 0);
          schedule(cycle + 3, EventRemoval, b, 0, 0);
          settle("both removals cleared", RunBound);
        end

        "flap_skewed": begin
          a = interior_node();
          b = 3;
          // Down seen 12 cycles late at the far end, up again soon after
          schedule_link(cycle + 5, a, b, 0, MaxSkew);
          schedule_link(cycle + 5 + MaxSkew + urange(1, 30), a, b, 1, MaxSkew);
          settle("flap", RunBound);
          for (int i = 0; i < 3; i++) begin
            a = urange(0, NumNodes - 1);
            b = 1 + urange(0, NumNetPorts - 1);
            if (!has_port(a, b)) continue;
            schedule_flap(cycle + 5, a, b, urange(1, 60));
            settle($sformatf("flap %0d", i + 1), RunBound);
          end
        end

        "flap_repeated": begin
          // Back-to-back flaps of one link, each end alternating within the skew
          a = interior_node();
          for (int i = 0; i < 4; i++) begin
            schedule_link(cycle + 5 + 40 * i, a, 5, 0, urange(0, MaxSkew), chance(50));
            schedule_link(cycle + 25 + 40 * i, a, 5, 1, urange(0, MaxSkew), chance(50));
          end
          settle("repeated flaps", RunBound);
        end

        "trigger_labeling": begin
          a = interior_node();
          schedule_link(cycle + 5, a, 1, 0, urange(0, MaxSkew));
          wait_phase(EpochLabeling, a, 100);
          repeat (urange(20, 60)) step();
          c = node_at(SizeX - 1, 0, SizeZ - 1, 0);
          schedule_link(cycle + 1, c, 3, 0, urange(0, MaxSkew));
          settle("trigger during labeling", RunBound);
        end

        "trigger_draining", "drain_hold": begin
          // The corner holder is the diameter away from another corner, the
          // interior one is closer than that to every router
          a = interior_node();
          if (scenario == "drain_hold") c = node_at(SizeX - 2, SizeY - 2, SizeZ - 2, NumDims == 4 ? SizeW - 2 : 0);
          else c = node_at(SizeX - 1, SizeY - 1, SizeZ - 1, NumDims == 4 ? SizeW - 1 : 0);
          schedule(cycle + 1, EventDrain, c, 0, 600);
          schedule_link(cycle + 5, a, 1, 0, urange(0, MaxSkew));
          if (scenario == "trigger_draining") begin
            wait_phase(EpochDraining, c, RunBound);
            repeat (urange(5, 40)) step();
            check(epoch_state[c].phase == EpochDraining, "router left draining with its drain bit set");
            schedule_link(cycle + 1, c, 2, 0, urange(0, MaxSkew));
          end
          settle(scenario == "drain_hold" ? "drain hold" : "trigger during draining", RunBound + 600);
          check(first_run[c] >= 0 && last_run[c] > drain_set_at[c] + 600, "drain bit holder ran before its drain bit cleared");
        end

        "router_reset": begin
          a = interior_node();
          router_reset(a);
          settle("router reset", RunBound + 4 * Refresh);
          router_reset(0);
          settle("corner router reset", RunBound + 4 * Refresh);
        end

        "random": begin
          bit down[int unsigned];
          for (int i = 0; i < 6; i++) begin
            int unsigned count;
            bit touched[int unsigned];
            count = urange(1, 3);
            for (int j = 0; j < int'(count); j++) begin
              int unsigned key;
              a = urange(0, NumNodes - 1);
              b = 1 + 2 * urange(0, NumDims - 1);
              key = a * 16 + b;
              if (!has_port(a, b) || touched.exists(key)) continue;
              touched[key] = 1;
              schedule_link(cycle + urange(1, 150), a, b, down.exists(key), urange(0, MaxSkew), chance(50));
              if (down.exists(key)) down.delete(key);
              else down[key] = 1;
            end
            settle($sformatf("random round %0d", i + 1), RunBound);
          end
        end

        "records": run_record_queue();

        "drain_restart": run_drain_restart();

        "join_8": begin
          // The seam routers hear the other part's idle word, far, while they label
          a = far_taken_labeling;
          run_join(8);
          check(far_taken_labeling > a, "no seam router took the other part's stable far word as a lookahead word while labeling");
        end

        "join_9": run_join(9);

        "restart_seven_ahead": run_restart_seven_ahead();

        "all_far": run_all_far();

        "far_neighbor_drain": run_far_neighbor_drain();

        "join_8_drain": run_join_drain();

        "far_eight_drain": run_far_eight_drain();

        "join_ring": run_join_ring();

        "removal_far": run_removal_left_out(0);

        "removal_flagged": run_removal_left_out(1);

        "join_older_words": run_join_older();

        "flagged_pair": run_flagged_pair();

        "flagged_unsafe": run_flagged_unsafe();

        default: fail($sformatf("unknown scenario %s", scenario));
      endcase
    endtask

    // MAIN

    task main();
      start_test(60000, seed);
      if (!$value$plusargs("scenario=%s", scenario)) scenario = "reset";
      trace = $test$plusargs("trace");
      if (!$value$plusargs("watch=%d", watch)) watch = -1;
      map = new(NumDims, Extent);
      diameter_value = map.diameter;
      last_change = 0;
      gen_valid = 0;
      claims_checked = 0;
      claims_skipped = 0;
      worst_run = 0;
      worst_settle = 0;
      seen_drops = 0;
      taken_total = 0;
      record_test = 0;
      pop_now = 0;
      epoch_pushes = 0;
      merging = 0;
      far_taken_labeling = 0;
      far_taken_draining = 0;
      older_taken = 0;
      uncounted_checks = 0;
      removed_watch = 0;
      for (int unsigned n = 0; n < NumNodes; n++) begin
        rst_n[n] = 1'b0;
        cmd[n] = '0;
        records_quiet[n] = 1;
        drain_hold[n] = 0;
        drain_until[n] = -1;
        drain_held[n] = 0;
        counted_known[n] = 0;
        counted_since[n] = -1;
        port_hold[n] = 0;
        port_hold_fell[n] = 0;
        drain_set_at[n] = -1;
        empty_until[n] = -1;
        for (int unsigned p = 0; p < NumNetPorts; p++) toward_until[n][p] = -1;
        removal_ready_at[n].delete();
        removal_started[n] = -1;
        removal_epoch_gen[n] = -1;
        removal_cond_at[n] = -1;
        removal_done_at[n] = -1;
        removal_cleared[n] = -1000;
        last_run[n] = -1;
        last_start[n] = -1;
        last_pulse[n] = -1;
        pulse_due[n] = -1;
        adv_at[n] = -1;
        runs[n] = 0;
        state_prev[n] = '0;
        label_prev[n] = '0;
        drain_prev[n] = 0;
        flag_seen[n] = 0;
        view_now[n] = '0;
        view_prev[n] = '0;
        view_change_at[n] = -1;
        start_at[n] = -1;
        for (int p = 0; p < int'(NumNetPorts); p++) begin
          end_up[n][p] = 0;
          end_rise[n][p] = -1;
          link_fall[n][p] = -1;
          rx_word[n][p] = '0;
          rx_fresh[n][p] = 0;
          rx_epochs[n][p] = '0;
          rx_at[n][p] = -1;
          tx_at[n][p] = -1;
          stable_wait_at[n][p] = -1;
          far_taken_at[n][p] = -1;
          heard_q[n][p].delete();
          look_taken[n][p].delete();
          look_prev[n][p] = '0;
        end
        for (int k = 0; k < 2; k++) for (int p = 0; p < int'(NumPorts); p++) offer_busy[n][k][p] = 0;
        link_up[n] = '0;
        sb_in[n] = '0;
        drain[n] = '0;
        empty[n] = '1;
        in_record[n] = '0;
        out_record[n] = '0;
      end
      $display("%s: %0d routers, diameter %0d, scenario %s", test_name, NumNodes, diameter_value, scenario);

      reset_all();
      settle("join after reset", RunBound + 4 * Refresh);
      run_scenario();

      $display("%s: worst run %0d cycles after a change, worst indication fall %0d; %0d label claims checked against the fixpoint, %0d skipped",
               test_name, worst_run, worst_settle, claims_checked, claims_skipped);
      $display("%s: stable far words taken as lookahead words on ports out of use: %0d in labeling, %0d in draining", test_name,
               far_taken_labeling, far_taken_draining);
      $display("%s: stable words older than the route epoch taken on ports out of use: %0d; own words compared with flagged or removed neighbors uncounted: %0d",
               test_name, older_taken, uncounted_checks);
      finish_test();
    endtask

  endclass

  Bench bench;

  initial begin : run
    bench = new();
    bench.main();
  end

endmodule
