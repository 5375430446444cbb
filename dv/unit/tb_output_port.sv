module tb_output_port
  import sr_pkg::*;
  import sr_unit_pkg::*;
#(
    parameter int unsigned NumDims = 3
);

  localparam sr_cfg_t Cfg = (NumDims == 4) ? SrCfg4d : SrCfg3d;
  localparam int NumNetPorts = 2 * NumDims;
  localparam int NumPorts = NumNetPorts + 1;
  localparam int Reserved = Cfg.ReservedPerVc;
  localparam int PoolSlots = Cfg.BufDepth - NumVcs * Cfg.ReservedPerVc;
  localparam int PoolBit = NumVcs;
  localparam int Window = Cfg.LinkLatency + Cfg.LinkSkew;
  localparam int Skew = Cfg.LinkSkew;

  // Largest pool share of one VC: it takes a slot only while its share is below
  // twice the free pool, and its own share is part of the pool in use
  function automatic int largest_share();
    int share;
    share = 0;
    for (int i = 0; i < PoolSlots; i++) if (share < 2 * (PoolSlots - share)) share++;
    return share;
  endfunction

  localparam int ShareMax = largest_share();

  // Receiver cycles from a flit at its pins to its credit at its own pins
  localparam int ForwardDelay = 3;

  // Every record must be offered within this many cycles of its link falling
  localparam int RecordDeadline = 400;

  // DUT SIGNALS

  logic                                            clk_i = 1'b0;
  logic                                            rst_ni = 1'b1;
  logic            [  NumPorts-1:0]                link_up;
  sr_credit_t      [  NumPorts-1:0]                credit_in;
  sr_flit_t        [  NumPorts-1:0]                flit_out;
  sr_flit_t        [  NumPorts-1:0]                in_flit;
  sr_xbar_sel_t    [  NumPorts-1:0]                sel;
  sr_flit_t        [  NumPorts-1:0]                xbar_flit;
  logic            [  NumPorts-1:0][   NumVcs-1:0] alloc;
  logic            [  NumPorts-1:0][   NumVcs-1:0] ovc_free;
  logic            [  NumPorts-1:0][   NumVcs-1:0] ovc_credit;
  sr_record_req_t  [  NumPorts-1:0]                record;
  logic            [  NumPorts-1:0]                record_ready;
  logic            [NumClasses-1:0]                eject_valid;
  logic            [NumClasses-1:0]                eject_ready;
  sr_local_flit_t  [NumClasses-1:0]                eject_flit;

  always #5 clk_i = ~clk_i;

  sr_crossbar #(
      .Cfg(Cfg)
  ) u_crossbar (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .in_flit_i (in_flit),
      .sel_i     (sel),
      .out_flit_o(xbar_flit)
  );

  sr_local_output #(
      .Cfg(Cfg)
  ) u_local_output (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .xbar_flit_i  (xbar_flit[0]),
      .sel_i        (sel[0]),
      .alloc_i      (alloc[0]),
      .ovc_free_o   (ovc_free[0]),
      .ovc_credit_o (ovc_credit[0]),
      .eject_valid_o(eject_valid),
      .eject_ready_i(eject_ready),
      .eject_flit_o (eject_flit)
  );

  for (genvar p = 1; p < NumPorts; p++) begin : g_output
    sr_output_port #(
        .Cfg      (Cfg),
        .PortIndex(sr_port_t'(p)),
        .flit_t   (sr_flit_t),
        .credit_t (sr_credit_t)
    ) u_output_port (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .link_up_i     (link_up[p]),
        .credit_i      (credit_in[p]),
        .flit_o        (flit_out[p]),
        .xbar_flit_i   (xbar_flit[p]),
        .sel_i         (sel[p]),
        .alloc_i       (alloc[p]),
        .ovc_free_o    (ovc_free[p]),
        .ovc_credit_o  (ovc_credit[p]),
        .record_o      (record[p]),
        .record_ready_i(record_ready[p])
    );
  end

  assign record[0] = '0;
  assign flit_out[0] = '0;

  // Loop bounds held in variables keep Verilator from unrolling the model
  int port_count;
  int vc_count;
  int class_count;

  // PACKETS

  class Packet;
    int         id;
    int         port;
    int         vc;
    int         in_port;
    int         length;
    int         granted;    // flits given a switch grant
    int         avail;      // flits present in the input VC
    longint     alloc_at;   // cycle its output VC allocation reaches the port
    bit         head_sent;
    sr_record_t unconfirmed;  // what an unconfirmed record of it holds
    sr_flit_t   flits[$];
  endclass

  Packet  pending[NumPorts][NumVcs][$];
  Packet  active[NumPorts][NumVcs];
  Packet  sel_packet[NumPorts];
  Packet  sel_packet_next[NumPorts];
  int     packet_ids;

  // SENDER MODEL

  int     outstanding[NumPorts][NumVcs];  // flits sent and not yet credited
  bit     vc_ready[NumPorts][NumVcs];     // credit-init bit taken
  bit     pool_ready[NumPorts];
  longint vc_ready_at[NumPorts][NumVcs];
  longint pool_ready_at[NumPorts];
  bit     held[NumPorts][NumVcs];
  sr_credit_t credit_q[NumPorts];         // credit input of the last cycle

  // Flit due on the pins in the next cycle
  bit       pin_due[NumPorts];
  sr_flit_t pin_flit[NumPorts];
  Packet    pin_packet[NumPorts];

  typedef struct {
    longint     cycle;
    sr_record_t record;
  } stamped_record_t;

  stamped_record_t tail_history[NumPorts][$];
  stamped_record_t expected_records[NumPorts][$];
  sr_record_req_t  record_last[NumPorts];
  bit              record_ready_last[NumPorts];

  // LINK MODEL

  // Each end is down from its fall up to its rise
  longint near_fall_at[NumPorts];
  longint near_rise_at[NumPorts];
  longint far_fall_at[NumPorts];
  longint far_rise_at[NumPorts];
  longint last_fall[NumPorts];
  longint next_flap[NumPorts];
  bit     near_up_q[NumPorts];
  bit     far_up_q[NumPorts];
  int     latency;

  typedef struct {
    longint   sent;
    longint   arrive;
    sr_flit_t flit;
  } wire_flit_t;

  typedef struct {
    longint     sent;
    longint     arrive;
    sr_credit_t credit;
  } wire_credit_t;

  wire_flit_t   flit_wire[NumPorts][$];
  wire_credit_t credit_wire[NumPorts][$];

  // RECEIVER MODEL

  typedef struct {
    longint arrived;
    bit     stale;   // arrived before the link last went down, returns no credit
  } slot_t;

  slot_t  rx_slots[NumPorts][NumVcs][$];
  bit     rx_arrived[NumPorts][NumVcs];
  bit     rx_pool_touched[NumPorts];
  bit     rx_blocked[NumPorts][NumVcs];
  int     rx_share_peak[NumPorts][NumVcs];
  int     drain_pct[NumPorts];
  bit     drain_fast;

  // LOCAL EJECT MODEL

  sr_local_flit_t eject_q[NumClasses][$];
  bit             eject_valid_last[NumClasses];
  bit             eject_ready_last[NumClasses];
  sr_local_flit_t eject_flit_last[NumClasses];

  // NEXT INPUTS

  logic         [NumPorts-1:0][NumVcs-1:0] alloc_next;
  sr_xbar_sel_t [NumPorts-1:0]             sel_next;
  sr_flit_t     [NumPorts-1:0]             in_flit_next;

  // SCENARIO

  string  scenario;
  int     new_pct;
  int     avail_pct;
  int     va_pct;
  int     spec_pct;
  int     sa_pct;
  int     flap_permille;
  int     eject_ready_pct;
  int     record_ready_pct;
  int     record_period;     // record_ready every this many cycles from record_phase, random when 0
  longint record_phase;
  int     length_max;
  bit     traffic_on;
  bit     in_reset;
  longint reset_end;
  int     first_cycle_accesses;
  int     resets_done;
  bit     port_enabled[NumPorts];
  bit     vc_enabled[NumPorts][NumVcs];
  int     sent_count[NumPorts][NumVcs];
  int     eject_count[NumClasses];
  int     records_taken;
  int     repeated_inits;   // init bits seen after they were taken
  int     pool_withheld;    // cycles a VC was held to its reserved slots
  int     cuts;
  int     rewinds;

  function automatic bit vc_exists(int o, int v);
    return (o != 0) || (v % VcsPerClass == 0);
  endfunction

  function automatic bit near_is_up(int o, longint c);
    if (o == 0) return 1'b1;
    return !(near_fall_at[o] >= 0 && c >= near_fall_at[o] && (near_rise_at[o] < 0 || c < near_rise_at[o]));
  endfunction

  function automatic bit far_is_up(int o, longint c);
    return !(far_fall_at[o] >= 0 && c >= far_fall_at[o] && (far_rise_at[o] < 0 || c < far_rise_at[o]));
  endfunction

  // Port up as the input VCs see it, through a register
  function automatic bit port_up_seen(int o);
    return (o == 0) || near_is_up(o, cycle - 1);
  endfunction

  // SENDER RULE

  function automatic int pool_in_use(int o);
    int sum;
    sum = 0;
    for (int v = 0; v < vc_count; v++) if (outstanding[o][v] > Reserved) sum += outstanding[o][v] - Reserved;
    return sum;
  endfunction

  function automatic bit rule_allows(int o, int v);
    int share;
    if (!vc_ready[o][v]) return 1'b0;
    if (outstanding[o][v] < Reserved) return 1'b1;
    if (!pool_ready[o]) return 1'b0;
    share = outstanding[o][v] - Reserved;
    return share < 2 * (PoolSlots - pool_in_use(o));
  endfunction

  // Unconfirmed records of a link drop not yet taken, which hold the port
  function automatic bit records_waiting(int o);
    return (o != 0) && expected_records[o].size() > 0;
  endfunction

  function automatic void clear_sender(int o);
    for (int v = 0; v < vc_count; v++) begin
      outstanding[o][v] = 0;
      vc_ready[o][v] = 1'b0;
      held[o][v] = 1'b0;
    end
    pool_ready[o] = 1'b0;
  endfunction

  function automatic string vc_text(int o, int v);
    return $sformatf("port %0d VC %0d", o, v);
  endfunction

  // PACKET SOURCE

  function automatic Packet new_packet(int o, int v, int length);
    Packet      pkt;
    sr_header_t header;
    pkt = new();
    pkt.id = packet_ids++;
    pkt.port = o;
    pkt.vc = v;
    do pkt.in_port = urange(0, NumPorts - 1); while (pkt.in_port == o && o != 0);
    pkt.length = length;
    pkt.granted = 0;
    pkt.avail = (avail_pct >= 100) ? length : 1;
    pkt.head_sent = 1'b0;
    for (int i = 0; i < length; i++) begin
      sr_flit_t flit;
      flit.valid = 1'b1;
      flit.vc = VcWidth'(v);
      flit.head = (i == 0);
      flit.tail = (i == length - 1);
      flit.poison = 1'b0;
      if (flit.tail) flit.poison = chance(5);
      flit.data = {$urandom, $urandom, $urandom, $urandom};
      pkt.flits.push_back(flit);
    end
    header = pkt.flits[0].data[HeaderWidth-1:0];
    pkt.unconfirmed = '0;
    pkt.unconfirmed.kind = RecordUnconfirmed;
    pkt.unconfirmed.port = sr_port_t'(o);
    pkt.unconfirmed.vc = VcWidth'(v);
    pkt.unconfirmed.tag = header.tag;
    pkt.unconfirmed.src = header.src;
    pkt.unconfirmed.dst = header.dst;
    return pkt;
  endfunction

  function automatic int random_length();
    int pick;
    int length;
    pick = urange(0, 99);
    if (pick < 30) length = 1;
    else if (pick < 50) length = urange(2, 4);
    else if (pick < 80) length = urange(5, 9);
    else length = length_max;
    return (length < length_max) ? length : length_max;
  endfunction

  function automatic void generate_packets();
    for (int o = 0; o < port_count; o++)
      for (int v = 0; v < vc_count; v++)
        if (active[o][v] != null && active[o][v].avail < active[o][v].length && chance(avail_pct))
          active[o][v].avail++;
    if (!traffic_on) return;
    for (int o = 0; o < port_count; o++)
      for (int v = 0; v < vc_count; v++)
        if (port_enabled[o] && vc_enabled[o][v] && vc_exists(o, v) && pending[o][v].size() < 2 && chance(new_pct))
          pending[o][v].push_back(new_packet(o, v, random_length()));
  endfunction

  // CHECKS AT THE PINS

  task automatic check_pins(int o);
    sr_flit_t seen;
    seen = flit_out[o];
    if (!pin_due[o]) begin
      check(!seen.valid, $sformatf("port %0d: flit on the pins with none due (vc %0d head %0d tail %0d)", o, seen.vc,
                                   seen.head, seen.tail));
      return;
    end
    check(seen.valid, $sformatf("%s: flit granted in the last cycle missing on the pins", vc_text(o, pin_flit[o].vc)));
    check(seen == pin_flit[o], $sformatf("%s: flit on the pins differs: expected %h, seen %h", vc_text(o, pin_flit[o].vc),
                                         pin_flit[o], seen));
    if (!link_up[o]) begin
      unsent(o);
      return;
    end

    // Sent
    sent_count[o][seen.vc]++;
    if (seen.head) pin_packet[o].head_sent = 1'b1;
    if (seen.tail) tail_history[o].push_back('{cycle: cycle, record: pin_packet[o].unconfirmed});
    if (far_is_up(o, cycle)) flit_wire[o].push_back('{sent: cycle, arrive: cycle + latency, flit: seen});
  endtask

  // A head caught unsent leaves its packet whole for a new allocation. A packet still
  // being read is rewound when its VC sees the port down, so only one whose every flit
  // was read, a single-flit packet included, goes back here. An unsent tail after a
  // sent head is a cut.
  task automatic unsent(int o);
    Packet pkt;
    int    v;
    pkt = pin_packet[o];
    v = pkt.vc;
    if (pin_flit[o].head && active[o][v] != pkt) begin
      pkt.granted = 0;
      pending[o][v].push_front(pkt);
      rewinds++;
    end else if (pin_flit[o].tail && !pin_flit[o].head && pkt.head_sent) begin
      cuts++;
    end
  endtask

  // SENDER LINK AND CREDITS

  task automatic sender_link(int o, bit up, bit up_before);
    if (up_before && !up) begin
      // Unconfirmed records for tails sent in the window before the fall
      int count;
      count = 0;
      foreach (tail_history[o][i])
        if (tail_history[o][i].cycle >= cycle - Window && tail_history[o][i].cycle < cycle) begin
          expected_records[o].push_back('{cycle: cycle + RecordDeadline, record: tail_history[o][i].record});
          count++;
        end
      if (count > 0) $display("%s: cycle %0d port %0d falls, %0d unconfirmed records due", test_name, cycle, o, count);
    end
    if (!up) clear_sender(o);
    while (tail_history[o].size() > 0 && tail_history[o][0].cycle < cycle - Window - 4) void'(tail_history[o].pop_front());
  endtask

  task automatic take_credit(int o);
    sr_credit_t credit;
    credit = credit_q[o];
    if (!link_up[o]) return;
    if (credit.valid) begin
      check(outstanding[o][credit.vc] > 0, $sformatf("%s: link partner returned a credit with no flit out (bench)",
                                                      vc_text(o, credit.vc)));
      outstanding[o][credit.vc]--;
    end
    for (int v = 0; v < vc_count; v++) if (credit.init[v] && vc_ready[o][v]) repeated_inits++;
    if (pool_ready[o] == 1'b0) for (int v = 0; v < vc_count; v++) if (vc_ready[o][v] && outstanding[o][v] == Reserved) pool_withheld++;
    for (int v = 0; v < vc_count; v++)
      if (credit.init[v] && !vc_ready[o][v]) begin
        vc_ready[o][v] = 1'b1;
        vc_ready_at[o][v] = cycle;
        check(outstanding[o][v] == 0, $sformatf("%s: credit-init while flits are out", vc_text(o, v)));
      end
    if (credit.init[PoolBit] && !pool_ready[o]) begin
      pool_ready[o] = 1'b1;
      pool_ready_at[o] = cycle;
    end
  endtask

  // FREE, CREDIT AND THE GRANTED FLIT

  task automatic check_port(int o, bit skip);
    bit held_before[NumVcs];
    bit waiting;
    bit taking_last;
    for (int v = 0; v < vc_count; v++) held_before[v] = held[o][v];

    // Allocations of this cycle
    for (int v = 0; v < vc_count; v++)
      if (alloc[o][v]) begin
        check(vc_exists(o, v), $sformatf("%s: bench allocated a VC the port lacks", vc_text(o, v)));
        check(!held[o][v], $sformatf("%s: allocated while held", vc_text(o, v)));
        if (link_up[o] || o == 0) held[o][v] = 1'b1;
      end

    // A VC is never offered while held. A port may hold its VCs back while its link is down.
    // While unconfirmed records of a link drop wait, the port offers no VC at all. In the
    // cycle the last of them is taken an offer is allowed, since its allocation lands later.
    waiting = records_waiting(o);
    taking_last = waiting && expected_records[o].size() == 1 && record[o].valid && record_ready[o];
    if (!skip)
      for (int v = 0; v < vc_count; v++) begin
        bit want;
        want = vc_exists(o, v) && !held_before[v] && !alloc[o][v];
        if (waiting && !taking_last)
          check(!ovc_free[o][v], $sformatf("%s: ovc_free_o high while %0d unconfirmed records wait", vc_text(o, v),
                                           expected_records[o].size()));
        else if (waiting)
          check(!ovc_free[o][v] || want, $sformatf("%s: ovc_free_o high while held", vc_text(o, v)));
        else if (o == 0 || (link_up[o] && near_up_q[o]))
          check(ovc_free[o][v] == want, $sformatf("%s: ovc_free_o %0d, expected %0d (held %0d, allocated now %0d)",
                                                  vc_text(o, v), ovc_free[o][v], want, held_before[v], alloc[o][v]));
        else
          check(!ovc_free[o][v] || want, $sformatf("%s: ovc_free_o high while held", vc_text(o, v)));
      end

    // Flit granted in the last cycle
    pin_due[o] = 1'b0;
    if (sel[o].valid) begin
      int     v;
      Packet  pkt;
      v = sel[o].vc;
      pkt = sel_packet[o];
      if (held[o][v] && (o == 0 || link_up[o])) begin
        if (o != 0) begin
          check(rule_allows(o, v), $sformatf("%s: flit granted beyond the credit rule (out %0d, pool %0d of %0d, init %0d pool init %0d)",
                                             vc_text(o, v), outstanding[o][v], pool_in_use(o), PoolSlots, vc_ready[o][v],
                                             pool_ready[o]));
          outstanding[o][v]++;
          pin_due[o] = 1'b1;
          pin_flit[o] = in_flit[sel[o].in_port];
          pin_flit[o].vc = VcWidth'(v);
          pin_packet[o] = pkt;
        end else begin
          sr_local_flit_t flit;
          flit.head = in_flit[sel[o].in_port].head;
          flit.tail = in_flit[sel[o].in_port].tail;
          flit.poison = in_flit[sel[o].in_port].poison;
          flit.data = in_flit[sel[o].in_port].data;
          eject_q[v / VcsPerClass].push_back(flit);
        end
        if (in_flit[sel[o].in_port].tail) held[o][v] = 1'b0;
      end
    end

    if (o == 0) begin
      for (int c = 0; c < class_count; c++)
        if (!skip && eject_q[c].size() <= 1)
          check_soft(ovc_credit[0][c * VcsPerClass], "eject credit withheld",
                     $sformatf("class %0d: ovc_credit_o low with %0d flits in the eject queue", c, eject_q[c].size()));
      return;
    end

    if (skip) return;
    for (int v = 0; v < vc_count; v++) begin
      bit want;
      want = rule_allows(o, v);
      if (ovc_credit[o][v] && !want)
        fail($sformatf("%s: ovc_credit_o high where the credit rule allows no flit (out %0d, pool %0d, init %0d pool init %0d, link %0d)",
                       vc_text(o, v), outstanding[o][v], pool_in_use(o), vc_ready[o][v], pool_ready[o], link_up[o]));
      if (!ovc_credit[o][v] && want && !waiting && vc_ready_at[o][v] != cycle && pool_ready_at[o] != cycle)
        check_soft(1'b0, "credit withheld", $sformatf("%s: ovc_credit_o low where the credit rule allows a flit (out %0d, pool %0d)",
                                                      vc_text(o, v), outstanding[o][v], pool_in_use(o)));
      else checks++;
    end
  endtask

  // RECORDS

  task automatic check_records(int o);
    sr_record_req_t seen;
    seen = record[o];
    if (record_last[o].valid && !record_ready_last[o])
      check(seen == record_last[o], $sformatf("port %0d: record changed or withdrawn before it was taken", o));
    if (seen.valid && record_ready[o]) begin
      int found;
      found = -1;
      foreach (expected_records[o][i]) begin
        sr_record_t want;
        sr_record_t got;
        want = expected_records[o][i].record;
        got = seen.record;
        got.epoch = '0;
        if (found < 0 && got == want) found = i;
      end
      check(found >= 0, $sformatf("port %0d: unexpected record kind %0d vc %0d tag %h src %h dst %h", o,
                                  seen.record.kind, seen.record.vc, seen.record.tag, seen.record.src, seen.record.dst));
      expected_records[o].delete(found);
      records_taken++;
    end
    foreach (expected_records[o][i])
      if (expected_records[o][i].cycle < cycle)
        fail($sformatf("port %0d: unconfirmed record for vc %0d tag %h not offered within %0d cycles of the fall", o,
                       expected_records[o][i].record.vc, expected_records[o][i].record.tag, RecordDeadline));
    record_last[o] = seen;
    record_ready_last[o] = record_ready[o];
  endtask

  // EJECTION

  task automatic check_eject();
    for (int c = 0; c < class_count; c++) begin
      if (eject_valid_last[c] && !eject_ready_last[c])
        check(eject_valid[c] && eject_flit[c] == eject_flit_last[c],
              $sformatf("class %0d: eject flit dropped or changed while not taken", c));
      check(eject_valid[c] == (eject_q[c].size() > 0),
            $sformatf("class %0d: eject_valid_o %0d with %0d flits due", c, eject_valid[c], eject_q[c].size()));
      if (eject_valid[c] && eject_q[c].size() > 0) begin
        check(eject_flit[c] == eject_q[c][0], $sformatf("class %0d: ejected flit differs: expected %h, seen %h", c,
                                                      eject_q[c][0], eject_flit[c]));
        if (eject_ready[c]) begin
          void'(eject_q[c].pop_front());
          eject_count[c]++;
        end
      end
      eject_valid_last[c] = eject_valid[c];
      eject_ready_last[c] = eject_ready[c];
      eject_flit_last[c] = eject_flit[c];
    end
  endtask

  // RECEIVER

  task automatic receiver(int o);
    bit          up;
    int          drained;
    sr_credit_t  word;
    up = far_is_up(o, cycle);

    // Link changes at the far end
    if (far_up_q[o] && !up)
      for (int v = 0; v < vc_count; v++) foreach (rx_slots[o][v][i]) rx_slots[o][v][i].stale = 1'b1;
    if (!far_up_q[o] && up) begin
      for (int v = 0; v < vc_count; v++) rx_arrived[o][v] = 1'b0;
      rx_pool_touched[o] = 1'b0;
    end
    far_up_q[o] = up;

    // Arrivals, placed in the reserved slots or the pool as the sender counts them
    while (flit_wire[o].size() > 0 && flit_wire[o][0].arrive <= cycle) begin
      wire_flit_t item;
      item = flit_wire[o].pop_front();
      if (item.arrive == cycle && last_fall[o] < item.sent && up) begin
        int v;
        int in_pool;
        int total;
        v = item.flit.vc;
        if (rx_slots[o][v].size() >= Reserved) rx_pool_touched[o] = 1'b1;
        rx_slots[o][v].push_back('{arrived: cycle, stale: 1'b0});
        rx_arrived[o][v] = 1'b1;
        in_pool = 0;
        total = 0;
        for (int u = 0; u < vc_count; u++) begin
          if (rx_slots[o][u].size() > Reserved) in_pool += rx_slots[o][u].size() - Reserved;
          total += rx_slots[o][u].size();
        end
        check(in_pool <= PoolSlots && total <= int'(Cfg.BufDepth),
              $sformatf("%s: receiver buffer overrun (pool %0d, total %0d)", vc_text(o, v), in_pool, total));
        if (rx_slots[o][v].size() > Reserved) begin
          int share;
          share = rx_slots[o][v].size() - Reserved;
          check(share <= ShareMax, $sformatf("%s: pool share %0d above %0d", vc_text(o, v), share, ShareMax));
          if (share > rx_share_peak[o][v]) rx_share_peak[o][v] = share;
        end
      end
    end

    // One flit leaves per cycle
    drained = -1;
    begin
      int start;
      start = urange(0, NumVcs - 1);
      for (int i = 0; i < vc_count; i++) begin
        int v;
        v = (start + i) % NumVcs;
        if (drained >= 0 || rx_blocked[o][v] || rx_slots[o][v].size() == 0) continue;
        if (rx_slots[o][v][0].arrived > cycle - ForwardDelay) continue;
        if (drain_fast || chance(drain_pct[o])) drained = v;
      end
    end
    word = '0;
    if (drained >= 0) begin
      slot_t slot;
      slot = rx_slots[o][drained].pop_front();
      if (!slot.stale && up) begin
        word.valid = 1'b1;
        word.vc = VcWidth'(drained);
      end
    end

    // Credit-init bits on the credit register
    if (up) begin
      bit pool_free;
      pool_free = !rx_pool_touched[o];
      for (int v = 0; v < vc_count; v++) begin
        word.init[v] = (rx_slots[o][v].size() == 0) && !rx_arrived[o][v];
        if (rx_slots[o][v].size() > Reserved) pool_free = 1'b0;
      end
      word.init[PoolBit] = pool_free;
    end
    if ((word.valid || word.init != '0) && far_is_up(o, cycle + 1) && near_is_up(o, cycle + 1))
      credit_wire[o].push_back('{sent: cycle + 1, arrive: cycle + 1 + latency, credit: word});
  endtask

  // ALLOCATION MODEL

  task automatic resolve_cut_worms(int o);
    if (o == 0 || port_up_seen(o)) return;
    for (int v = 0; v < vc_count; v++)
      if (active[o][v] != null) begin
        Packet pkt;
        pkt = active[o][v];
        active[o][v] = null;
        if (pkt.head_sent) begin
          cuts++;
        end else begin
          pkt.granted = 0;
          pending[o][v].push_front(pkt);
          rewinds++;
        end
      end
  endtask

  task automatic decide_allocation();
    bit     input_taken[NumPorts];
    bit     spec_ok[NumPorts][NumVcs];
    bit     first;
    int     order[$];

    alloc_next = '0;
    sel_next = '0;
    for (int p = 0; p < port_count; p++) begin
      in_flit_next[p] = '0;
      in_flit_next[p].data = {$urandom, $urandom, $urandom, $urandom};
      in_flit_next[p].vc = VcWidth'($urandom);
      input_taken[p] = 1'b0;
      sel_packet_next[p] = null;
    end

    // In the last reset cycle every local VC is free and the eject queues are empty,
    // so the first cycle after reset gets allocations and a speculative head there.
    // Network ports see allocations only from the second cycle after their link rises.
    first = in_reset && (cycle + 1 == reset_end);
    if (in_reset && !first) return;

    // VC allocation on free VCs, registered into the next cycle
    for (int o = 0; o < port_count; o++)
      for (int v = 0; v < vc_count; v++) begin
        bit free;
        bit up;
        spec_ok[o][v] = 1'b0;
        free = first || ovc_free[o][v];
        up = first ? (o == 0) : port_up_seen(o);
        if (!vc_exists(o, v) || active[o][v] != null || pending[o][v].size() == 0) continue;
        if (!free || !up || !chance(va_pct)) continue;
        active[o][v] = pending[o][v].pop_front();
        active[o][v].alloc_at = cycle + 1;
        alloc_next[o][v] = 1'b1;
        spec_ok[o][v] = 1'b1;
      end

    // Switch allocation, one flit per output and one read per input
    for (int o = 0; o < port_count; o++) order.push_back(o);
    order.shuffle();
    foreach (order[i]) begin
      int o;
      int normal[$];
      int spec[$];
      int v;
      Packet pkt;
      o = order[i];
      if (!(first && o == 0) && (!port_up_seen(o) || !chance(sa_pct))) continue;
      for (int u = 0; u < vc_count; u++) begin
        bit credit;
        pkt = active[o][u];
        credit = (first && o == 0) || ovc_credit[o][u];
        if (pkt == null || !credit || input_taken[pkt.in_port] || pkt.granted >= pkt.avail) continue;
        if (pkt.alloc_at <= cycle) normal.push_back(u);
        else if (spec_ok[o][u] && pkt.granted == 0 && chance(spec_pct)) spec.push_back(u);
      end
      if (normal.size() > 0) v = normal[urange(0, normal.size() - 1)];
      else if (spec.size() > 0) v = spec[urange(0, spec.size() - 1)];
      else continue;
      pkt = active[o][v];
      input_taken[pkt.in_port] = 1'b1;
      sel_next[o] = '{valid: 1'b1, in_port: sr_port_t'(pkt.in_port), vc: VcWidth'(v)};
      in_flit_next[pkt.in_port] = pkt.flits[pkt.granted];
      sel_packet_next[o] = pkt;
      pkt.granted++;
      if (pkt.granted == pkt.length) active[o][v] = null;
      on_grant(o, v, pkt);
    end
  endtask

  // LINK SCHEDULE

  function automatic void schedule_flap(int o, longint near_at, longint far_at);
    longint both;
    near_fall_at[o] = near_at;
    far_fall_at[o] = far_at;
    both = (near_at > far_at) ? near_at : far_at;
    near_rise_at[o] = both + urange(1, 3) + (chance(30) ? urange(0, 60) : 0);
    if (near_rise_at[o] < near_at + 2) near_rise_at[o] = near_at + 2;
    far_rise_at[o] = both + urange(1, 3) + (chance(30) ? urange(0, 60) : 0);
    next_flap[o] = ((near_rise_at[o] > far_rise_at[o]) ? near_rise_at[o] : far_rise_at[o]) + Window + 1;
  endfunction

  function automatic void random_flaps();
    for (int o = 1; o < port_count; o++) begin
      longint near_at;
      if (!port_enabled[o] || cycle + 1 < next_flap[o] || !traffic_on) continue;
      if (urange(0, 999) >= flap_permille) continue;
      near_at = cycle + 1;
      schedule_flap(o, near_at, near_at + urange(0, Skew) - (chance(50) ? urange(0, 1) : 0));
    end
  endfunction

  // DRIVE AND STEP

  task automatic drive_inputs();
    for (int o = 1; o < port_count; o++) begin
      bit near;
      bit far;
      near = in_reset ? 1'b0 : near_is_up(o, cycle);
      far = far_is_up(o, cycle);
      if ((near_up_q[o] && !near) || (far_up_q[o] && !far)) last_fall[o] = cycle;
      link_up[o] = near;
      credit_in[o] = '0;
      while (credit_wire[o].size() > 0 && credit_wire[o][0].arrive <= cycle) begin
        wire_credit_t item;
        item = credit_wire[o].pop_front();
        if (item.arrive == cycle && last_fall[o] < item.sent && near) credit_in[o] = item.credit;
      end
    end
    link_up[0] = 1'b0;
    credit_in[0] = '0;
    alloc = in_reset ? '0 : alloc_next;
    sel = in_reset ? '0 : sel_next;
    for (int o = 0; o < port_count; o++) sel_packet[o] = sel_packet_next[o];
    in_flit = in_flit_next;
    for (int c = 0; c < class_count; c++) eject_ready[c] = chance(eject_ready_pct);
    for (int o = 0; o < port_count; o++)
      record_ready[o] = (record_period > 0) ? (cycle >= record_phase && (cycle - record_phase) % record_period == 0) :
                                              chance(record_ready_pct);
  endtask

  task automatic step();
    // Outputs must be quiet while in reset
    if (!rst_ni) begin
      for (int o = 1; o < port_count; o++)
        check(!flit_out[o].valid && !record[o].valid, $sformatf("port %0d: flit or record driven in reset", o));
      check(eject_valid == '0, "eject_valid_o high in reset");
    end

    for (int o = 1; o < port_count; o++) begin
      step_port(o);
    end
    if (rst_ni) begin
      check_eject();
      check_port(0, 1'b0);
    end

    for (int o = 1; o < port_count; o++) begin
      receiver(o);
      near_up_q[o] = link_up[o];
      credit_q[o] = credit_in[o];
    end

    for (int o = 0; o < port_count; o++) resolve_cut_worms(o);
    generate_packets();
    random_flaps();
  endtask

  task automatic step_port(int o);
    bit fall_cycle;
    if (!rst_ni) begin
      pin_due[o] = 1'b0;
      return;
    end
    check_pins(o);
    fall_cycle = near_up_q[o] && !link_up[o];
    sender_link(o, link_up[o], near_up_q[o]);
    take_credit(o);
    check_port(o, fall_cycle);
    check_records(o);
  endtask

  // Hook for directed scenarios
  int     watch_packet;
  int     watch_flit;
  int     watch_variant;
  longint watch_fall;

  task automatic on_grant(int o, int v, Packet pkt);
    if (pkt.id == watch_packet && pkt.granted - 1 == watch_flit && watch_fall < 0) begin
      // The flit reaches the pins in two cycles
      longint at;
      at = cycle + 2 + watch_variant;
      watch_fall = at;
      schedule_flap(o, at, at + urange(0, Skew) - (watch_variant ? urange(0, 1) : 0));
    end
  endtask

  // RESET

  task automatic reset_models();
    for (int o = 0; o < port_count; o++) begin
      clear_sender(o);
      pin_due[o] = 1'b0;
      tail_history[o].delete();
      expected_records[o].delete();
      record_last[o] = '0;
      record_ready_last[o] = 1'b0;
      credit_q[o] = '0;
      for (int v = 0; v < vc_count; v++) begin
        vc_ready_at[o][v] = -1;
        if (active[o][v] != null) cuts++;
        active[o][v] = null;
      end
      pool_ready_at[o] = -1;
    end
    for (int c = 0; c < class_count; c++) begin
      eject_q[c].delete();
      eject_valid_last[c] = 1'b0;
      eject_ready_last[c] = 1'b0;
    end
  endtask

  // Reset in the middle of a cycle, with both ends of every link down meanwhile
  task automatic start_reset(int length);
    in_reset = 1'b1;
    reset_end = cycle + length + 1;
    for (int o = 1; o < port_count; o++) begin
      if (far_is_up(o, cycle + 1)) far_fall_at[o] = cycle + 1;
      if (near_is_up(o, cycle + 1)) near_fall_at[o] = cycle + 1;
      near_rise_at[o] = reset_end + (chance(50) ? 0 : urange(1, 20));
      far_rise_at[o] = reset_end + (chance(50) ? 0 : urange(1, 20));
      next_flap[o] = near_rise_at[o] + 200;
    end
    #2 rst_ni = 1'b0;
    link_up = '0;
    $display("%s: reset in cycle %0d for %0d cycles", test_name, cycle, length);
    reset_models();
    resets_done++;
  endtask

  // MEASUREMENT

  function automatic int sent_on(int o, int vcs_mask);
    int sum;
    sum = 0;
    for (int v = 0; v < vc_count; v++) if (vcs_mask[v]) sum += sent_count[o][v];
    return sum;
  endfunction

  function automatic bit idle();
    for (int o = 0; o < port_count; o++) begin
      if (pin_due[o] || expected_records[o].size() > 0) return 1'b0;
      for (int v = 0; v < vc_count; v++) if (active[o][v] != null || pending[o][v].size() > 0) return 1'b0;
    end
    for (int c = 0; c < class_count; c++) if (eject_q[c].size() > 0) return 1'b0;
    return 1'b1;
  endfunction

  // Every link up at both ends, no flap pending
  function automatic bit links_settled();
    for (int o = 1; o < port_count; o++)
      if (!near_is_up(o, cycle) || !far_is_up(o, cycle) || near_fall_at[o] > cycle || far_fall_at[o] > cycle)
        return 1'b0;
    return 1'b1;
  endfunction

  // TRACE

  int trace_port;
  int trace_from;
  int trace_to;

  task automatic trace_cycle();
    int o;
    string line;
    o = trace_port;
    if (cycle < trace_from || cycle > trace_to) return;
    line = $sformatf("%0d rst %0d up %0d far %0d alloc %b sel %0d:%0d<%0d free %b credit %b | pins %0d vc%0d h%0d t%0d | cr %0d vc%0d init %b",
                     cycle, rst_ni, link_up[o], far_is_up(o, cycle), alloc[o], sel[o].valid, sel[o].vc, sel[o].in_port,
                     ovc_free[o], ovc_credit[o], flit_out[o].valid, flit_out[o].vc, flit_out[o].head, flit_out[o].tail,
                     credit_in[o].valid, credit_in[o].vc, credit_in[o].init);
    for (int v = 0; v < vc_count; v++)
      line = {line, $sformatf(" | v%0d held %0d out %0d init %0d", v, held[o][v], outstanding[o][v], vc_ready[o][v])};
    line = {line, $sformatf(" pool %0d | rec %0d rdy %0d due %0d", pool_ready[o], record[o].valid, record_ready[o],
                            expected_records[o].size())};
    if (o == 0)
      for (int c = 0; c < class_count; c++)
        line = {line, $sformatf(" | ej%0d v%0d r%0d q%0d", c, eject_valid[c], eject_ready[c], eject_q[c].size())};
    $display("%s", line);
  endtask

  // One process runs every cycle, so the model code is elaborated once
  event cycle_done;
  bit   engine_on = 1'b0;

  initial begin : engine
    forever begin
      @(negedge clk_i);
      if (!engine_on) continue;
      tick();
      if (in_reset && cycle >= reset_end) begin
        rst_ni = 1'b1;
        in_reset = 1'b0;
      end
      drive_inputs();
      #1;
      trace_cycle();
      step();
      decide_allocation();
      if (rst_ni && cycle == reset_end && alloc != '0) first_cycle_accesses++;
      ->cycle_done;
    end
  end

  task automatic run_cycles(int count);
    repeat (count) @(cycle_done);
  endtask

  // Stop traffic and wait for every packet, flit and record to leave
  task automatic drain(int limit);
    longint start;
    traffic_on = 1'b0;
    start = cycle;
    va_pct = 100;
    sa_pct = 100;
    avail_pct = 100;
    for (int o = 0; o < port_count; o++) begin
      for (int v = 0; v < vc_count; v++) begin
        rx_blocked[o][v] = 1'b0;
        if (active[o][v] != null) active[o][v].avail = active[o][v].length;
      end
      drain_pct[o] = 100;
    end
    eject_ready_pct = 100;
    record_ready_pct = 100;
    while (!(idle() && links_settled())) begin
      run_cycles(1);
      if (cycle - start > limit) begin
        string what;
        what = "";
        for (int o = 0; o < port_count; o++)
          for (int v = 0; v < vc_count; v++)
            if (active[o][v] != null || pending[o][v].size() > 0)
              what = {what, $sformatf(" %s(active %0d pending %0d out %0d init %0d pool %0d free %0d credit %0d)",
                                      vc_text(o, v), active[o][v] != null, pending[o][v].size(), outstanding[o][v],
                                      vc_ready[o][v], pool_ready[o], ovc_free[o][v], ovc_credit[o][v])};
        fail($sformatf("traffic did not drain within %0d cycles:%s", limit, what));
      end
    end
    traffic_on = 1'b1;
  endtask

  // The drain above ends when the sender side is idle, while the far receiver can still
  // hold flits and owe credits. A scenario that blocks a VC downstream waits here first,
  // because flits left in a blocked VC would keep their pool slots for good. Credit-init
  // words stay on the wire until a flit arrives, so only flits and counts are waited for.
  task automatic empty_receiver(int o, int limit);
    longint start;
    start = cycle;
    forever begin
      bit busy;
      busy = flit_wire[o].size() > 0;
      for (int v = 0; v < vc_count; v++) busy |= outstanding[o][v] != 0 || rx_slots[o][v].size() > 0;
      if (!busy) break;
      if (cycle - start > limit) fail($sformatf("port %0d: receiver still holds flits %0d cycles after the drain", o, limit));
      run_cycles(1);
    end
  endtask

  // SCENARIOS

  function automatic void defaults();
    new_pct = 20;
    avail_pct = 70;
    va_pct = 80;
    spec_pct = 50;
    sa_pct = 90;
    flap_permille = 0;
    eject_ready_pct = 80;
    record_ready_pct = 70;
    record_period = 0;
    length_max = 17;
    drain_fast = 1'b0;
    traffic_on = 1'b1;
    for (int o = 0; o < port_count; o++) begin
      port_enabled[o] = 1'b1;
      drain_pct[o] = urange(40, 100);
      for (int v = 0; v < vc_count; v++) begin
        vc_enabled[o][v] = 1'b1;
        rx_blocked[o][v] = 1'b0;
      end
    end
  endfunction

  function automatic void only_port(int port, int vcs_mask);
    for (int o = 0; o < port_count; o++) begin
      port_enabled[o] = (o == port);
      for (int v = 0; v < vc_count; v++) vc_enabled[o][v] = (o == port) && vcs_mask[v];
    end
  endfunction

  // Random traffic everywhere with backpressure, blocked VCs and link drops
  task automatic scenario_random(int length, bit with_resets);
    flap_permille = 8;
    for (int chunk = 0; chunk < length / 500; chunk++) begin
      for (int o = 1; o < port_count; o++) begin
        drain_pct[o] = chance(20) ? urange(5, 30) : urange(40, 100);
        for (int v = 0; v < vc_count; v++) rx_blocked[o][v] = chance(8);
      end
      eject_ready_pct = chance(25) ? urange(5, 40) : urange(60, 100);
      record_ready_pct = chance(25) ? urange(5, 40) : urange(60, 100);
      new_pct = urange(5, 60);
      avail_pct = chance(30) ? 100 : urange(30, 95);
      if (with_resets && chance(50)) begin
        run_cycles(urange(1, 400));
        start_reset(urange(1, 5));
        va_pct = 100;
        run_cycles(urange(4, 6));
        va_pct = 80;
      end else begin
        run_cycles(500);
      end
    end
    flap_permille = 0;
    drain(6000);
  endtask

  // Long worm fed from its own input port, every flit present
  function automatic Packet stream_packet(int port, int v, int length);
    Packet pkt;
    pkt = new_packet(port, v, length);
    pkt.in_port = (port + 1 + v) % NumPorts;
    pkt.avail = length;
    return pkt;
  endfunction

  // Ends every worm after its next flit
  function automatic void cut_worms_short();
    for (int o = 0; o < port_count; o++)
      for (int v = 0; v < vc_count; v++) begin
        pending[o][v].delete();
        if (active[o][v] != null) begin
          active[o][v].length = active[o][v].granted + 1;
          active[o][v].flits[active[o][v].length - 1].tail = 1'b1;
        end
      end
  endfunction

  // Streams without end on one port: the flit rate the share limit gives
  task automatic scenario_rate();
    int     masks[4] = '{4'b0001, 4'b0101, 4'b0111, 4'b1111};
    real    table_rate[4] = '{18.0 / 27.0, 24.0 / 27.0, 1.0, 1.0};
    int     port;
    port = urange(1, NumNetPorts);
    drain_fast = 1'b1;
    avail_pct = 100;
    va_pct = 100;
    sa_pct = 100;
    spec_pct = 100;
    for (int k = 0; k < 4; k++) begin
      int  baseline;
      real rate;
      traffic_on = 1'b0;
      for (int v = 0; v < vc_count; v++)
        if (masks[k][v] && active[port][v] == null && pending[port][v].size() == 0)
          pending[port][v].push_back(stream_packet(port, v, 8000));
      run_cycles(400);
      baseline = sent_on(port, 4'b1111);
      run_cycles(27 * 40);
      rate = real'(sent_on(port, 4'b1111) - baseline) / real'(27 * 40);
      $display("MEASURE output_rate_%0dvc %.3f flits per cycle, spec %.3f", k + 1, rate, table_rate[k]);
      check(rate > table_rate[k] - 0.01 && rate < table_rate[k] + 0.01,
            $sformatf("port %0d: %0d VCs streaming send %.3f flits per cycle, the specification gives %.3f", port, k + 1,
                      rate, table_rate[k]));
    end
    cut_worms_short();
    drain(2000);

    // Ejection streams at one flit per cycle in each class alone
    for (int c = 0; c < class_count; c++) begin
      int baseline;
      traffic_on = 1'b0;
      eject_ready_pct = 100;
      pending[0][c * VcsPerClass].push_back(stream_packet(0, c * VcsPerClass, 2000));
      run_cycles(50);
      baseline = eject_count[c];
      run_cycles(500);
      check(eject_count[c] - baseline == 500, $sformatf("class %0d: %0d flits ejected in 500 cycles with ready high", c,
                                                        eject_count[c] - baseline));
      cut_worms_short();
      drain(2000);
    end

    // A 17-flit packet on an idle port leaves on 17 consecutive cycles
    begin
      int baseline;
      traffic_on = 1'b0;
      pending[port][0].push_back(stream_packet(port, 0, 17));
      baseline = sent_on(port, 4'b0001);
      run_cycles(19);
      check(sent_on(port, 4'b0001) - baseline == 17, $sformatf("port %0d: %0d of 17 flits sent in the 17 cycles after the head",
                                                             port, sent_on(port, 4'b0001) - baseline));
    end
    drain(2000);
  endtask

  // Two VCs of one class blocked downstream, the other class keeps moving
  task automatic scenario_blocked();
    int  port;
    int  baseline;
    real rate;
    port = urange(1, NumNetPorts);
    drain_fast = 1'b1;
    avail_pct = 100;
    va_pct = 100;
    sa_pct = 100;
    spec_pct = 100;
    traffic_on = 1'b0;
    only_port(port, 4'b1111);
    empty_receiver(port, 500);
    for (int v = 0; v < vc_count; v++) rx_share_peak[port][v] = 0;
    rx_blocked[port][0] = 1'b1;
    rx_blocked[port][1] = 1'b1;
    pending[port][0].push_back(stream_packet(port, 0, 8000));
    run_cycles(200);
    pending[port][1].push_back(stream_packet(port, 1, 8000));
    run_cycles(200);
    check(rx_share_peak[port][0] == ShareMax, $sformatf("blocked VC 0 holds %0d pool slots, the rule gives %0d",
                                                        rx_share_peak[port][0], ShareMax));
    check(rx_share_peak[port][1] == 6, $sformatf("second blocked VC holds %0d pool slots, the rule gives 6",
                                                 rx_share_peak[port][1]));
    pending[port][2].push_back(stream_packet(port, 2, 8000));
    pending[port][3].push_back(stream_packet(port, 3, 8000));
    run_cycles(400);
    baseline = sent_on(port, 4'b1100);
    run_cycles(27 * 40);
    rate = real'(sent_on(port, 4'b1100) - baseline) / real'(27 * 40);
    $display("MEASURE output_blocked_class_rate %.3f flits per cycle, spec %.3f", rate, 6.0 / 27.0);
    check(rate > 6.0 / 27.0 - 0.01 && rate < 6.0 / 27.0 + 0.01,
          $sformatf("port %0d: the free class moves %.3f flits per cycle, the rule gives %.3f", port, rate, 6.0 / 27.0));

    // Release and finish the worms
    cut_worms_short();
    drain(3000);
  endtask

  // Link down at every flit of packets of 1, 2, 5 and 17 flits, unsent or lost on the wire
  task automatic scenario_cut();
    int lengths[4] = '{1, 2, 5, 17};
    int port;
    port = urange(1, NumNetPorts);
    drain_fast = 1'b1;
    avail_pct = 100;
    length_max = 1;

    // Single-flit packets on every cycle: the window holds exactly its length in tails
    only_port(port, 4'b1111);
    va_pct = 100;
    sa_pct = 100;
    spec_pct = 100;
    new_pct = 100;
    run_cycles(300);
    begin
      int baseline;
      int sent_window;
      baseline = sent_on(port, 4'b1111);
      run_cycles(Window);
      sent_window = sent_on(port, 4'b1111) - baseline;
      check(sent_window == Window, $sformatf("single-flit packets filled %0d of %0d cycles", sent_window, Window));
      schedule_flap(port, cycle + 1, cycle + 1 + urange(0, Skew));
      run_cycles(1);
      check(expected_records[port].size() == Window, $sformatf("%0d unconfirmed records due, expected %0d",
                                                               expected_records[port].size(), Window));
    end
    drain(3000);

    new_pct = 30;
    va_pct = 80;
    sa_pct = 90;
    spec_pct = 50;
    length_max = 9;
    drain_fast = 1'b0;
    foreach (lengths[l])
      for (int k = 0; k < lengths[l]; k++)
        for (int variant = 0; variant < 2; variant++) begin
          Packet pkt;
          int    v;
          v = urange(0, NumVcs - 1);
          only_port(port, 4'b1111);
          traffic_on = 1'b1;
          run_cycles(urange(10, 40));
          pkt = new_packet(port, v, lengths[l]);
          pending[port][v].push_back(pkt);
          watch_packet = pkt.id;
          watch_flit = k;
          watch_variant = variant;
          watch_fall = -1;
          while (watch_fall < 0 || cycle < watch_fall + 2) run_cycles(1);
          traffic_on = 1'b0;
          drain(3000);
        end
    watch_packet = -1;
  endtask

  // The controller's worst case for one source: every record taken in the last cycle of a
  // full round of the record sources. The held port must offer no VC and no credit with its
  // link up again, offer its records back to back, and be free again in cycle
  // d + 2 + k * S after the fall in cycle d.
  task automatic scenario_hold();
    int port;
    int sources;
    int held_up_cycles;
    port = urange(1, NumNetPorts);
    sources = NumPorts + NumNetPorts;
    drain_fast = 1'b1;
    avail_pct = 100;
    length_max = 1;
    held_up_cycles = 0;
    for (int round = 0; round < 3; round++) begin
      longint fall;
      longint last_take;
      int     due;
      bit     up_before;
      only_port(port, 4'b1111);
      va_pct = 100;
      sa_pct = 100;
      spec_pct = 100;
      new_pct = 100;
      traffic_on = 1'b1;
      run_cycles(300);
      fall = cycle + 1;
      schedule_flap(port, fall, fall + urange(0, Skew));
      record_period = sources;
      record_phase = fall + 1 + sources;
      run_cycles(1);
      due = expected_records[port].size();
      check(due == Window, $sformatf("%0d unconfirmed records due, expected %0d", due, Window));
      last_take = -1;
      do begin
        run_cycles(1);
        check(ovc_free[port] == '0 && ovc_credit[port] == '0,
              $sformatf("port %0d: free %b credit %b while held for its records", port, ovc_free[port],
                        ovc_credit[port]));
        if (cycle == fall + 1) check(!record[port].valid, "record offered in the first cycle after the fall");
        else check(record[port].valid, $sformatf("port %0d: no record offered in cycle %0d of the hold", port,
                                                 cycle - fall));
        if (link_up[port] && vc_ready[port][0]) held_up_cycles++;
        if (record[port].valid && record_ready[port]) last_take = cycle;
      end while (records_waiting(port));
      check(last_take == fall + 1 + longint'(due) * sources,
            $sformatf("port %0d: last record taken %0d cycles after the fall, expected %0d", port, last_take - fall,
                      1 + due * sources));
      up_before = link_up[port];
      run_cycles(1);
      check(!(up_before && link_up[port]) || ovc_free[port] != '0,
            $sformatf("port %0d: no VC free in cycle d + %0d", port, cycle - fall));
      $display("MEASURE output_hold_end %0d cycles after the fall, bound %0d", cycle - fall, 2 + due * sources);
      record_period = 0;
      traffic_on = 1'b0;
      drain(3000);
    end
    check(held_up_cycles > 0, "the link never came back up with credits during a hold");
  endtask

  // MAIN

  initial begin : main
    int unsigned seed;
    start_test(400000, seed);
    if (!$value$plusargs("trace_port=%d", trace_port)) trace_port = 1;
    if (!$value$plusargs("trace_from=%d", trace_from)) trace_from = -1;
    if (!$value$plusargs("trace_to=%d", trace_to)) trace_to = -1;
    port_count = NumPorts;
    vc_count = NumVcs;
    class_count = NumClasses;
    if (!$value$plusargs("scenario=%s", scenario)) scenario = "random";
    if (!$value$plusargs("latency=%d", latency)) latency = Cfg.LinkLatency;
    check(latency >= 1 && latency <= int'(Cfg.LinkLatency), "link latency outside the link contract");
    defaults();
    packet_ids = 0;
    watch_packet = -1;
    watch_fall = -1;
    first_cycle_accesses = 0;
    resets_done = 0;
    records_taken = 0;
    repeated_inits = 0;
    pool_withheld = 0;
    cuts = 0;
    rewinds = 0;
    in_reset = 1'b1;
    reset_end = 3;
    for (int o = 0; o < port_count; o++) begin
      near_fall_at[o] = 0;
      far_fall_at[o] = 0;
      near_rise_at[o] = 3 + urange(0, 8);
      far_rise_at[o] = 3 + urange(0, 8);
      next_flap[o] = 200;
      last_fall[o] = 0;
      near_up_q[o] = 1'b0;
      far_up_q[o] = 1'b0;
      for (int v = 0; v < vc_count; v++) begin
        sent_count[o][v] = 0;
        rx_arrived[o][v] = 1'b0;
        rx_share_peak[o][v] = 0;
        active[o][v] = null;
      end
      rx_pool_touched[o] = 1'b0;
    end
    for (int c = 0; c < class_count; c++) eject_count[c] = 0;
    reset_models();
    alloc_next = '0;
    sel_next = '0;
    in_flit_next = '0;
    link_up = '0;
    credit_in = '0;
    alloc = '0;
    sel = '0;
    in_flit = '0;
    eject_ready = '0;
    record_ready = '0;

    // The first cycle after reset gets an allocation on every free VC
    for (int o = 0; o < port_count; o++) begin
      if (o != 0 && chance(50)) near_rise_at[o] = reset_end;
      for (int v = 0; v < vc_count; v++) if (vc_exists(o, v)) pending[o][v].push_back(new_packet(o, v, random_length()));
    end
    va_pct = 100;

    // A falling edge, so the flops reset before the first clock edge
    #1 rst_ni = 1'b0;
    engine_on = 1'b1;
    run_cycles(8);
    va_pct = 80;
    drain(3000);

    case (scenario)
      "random": begin
        scenario_random(20000, 1'b0);
        check(repeated_inits > 0 && pool_withheld > 0, "no repeated credit-init or withheld pool bit was seen");
      end
      "reset": begin
        scenario_random(20000, 1'b1);
        check(resets_done > 0, "no reset in mid-traffic");
      end
      "rate": scenario_rate();
      "blocked": scenario_blocked();
      "cut": scenario_cut();
      "hold": scenario_hold();
      default: fail($sformatf("unknown scenario %s", scenario));
    endcase

    check(first_cycle_accesses > 0, "no allocation in the first cycle after a reset");
    $display("%s: %0d packets, %0d cut, %0d rewound, %0d records taken, %0d resets, %0d first-cycle accesses", test_name,
             packet_ids, cuts, rewinds, records_taken, resets_done, first_cycle_accesses);
    $display("%s: %0d init bits repeated after being taken, %0d VC cycles held to the reserved slots", test_name,
             repeated_inits, pool_withheld);
    finish_test();
  end

endmodule
