module tb_alloc
  import sr_pkg::*;
  import sr_unit_pkg::*;
#(
    parameter int unsigned NumDims = 3
);

  localparam sr_cfg_t Cfg = (NumDims == 4) ? SrCfg4d : SrCfg3d;
  localparam int unsigned NumPorts = 2 * NumDims + 1;

  // The last plane is (z, y) in 3D and (w, z) in 4D. Only its hd+ return and its
  // ld+ deroute at the ld = 0 face leave a network input by the arrival port.
  localparam int unsigned LastLd = NumDims - 1;
  localparam int unsigned LastHd = NumDims - 2;
  localparam sr_port_t ReturnPort = sr_port_t'(1 + 2 * LastHd);
  localparam sr_port_t DeroutePort = sr_port_t'(1 + 2 * LastLd);

  // DUT SIGNALS

  logic clk_i = 1'b0;
  logic rst_ni = 1'b0;

  sr_va_req_t   [NumPorts-1:0][NumVcs-1:0] va_req;
  sr_va_grant_t [NumPorts-1:0][NumVcs-1:0] va_grant;
  sr_va_win_t   [NumPorts-1:0][NumVcs-1:0] va_win;
  logic         [NumPorts-1:0][NumVcs-1:0] va_alloc;
  sr_sa_req_t   [NumPorts-1:0][NumVcs-1:0] sa_req;
  sr_st_grant_t [NumPorts-1:0]             st_grant;
  sr_xbar_sel_t [NumPorts-1:0]             xbar_sel;
  logic         [NumPorts-1:0][NumVcs-1:0] ovc_free;
  logic         [NumPorts-1:0][NumVcs-1:0] ovc_credit;

  always #5 clk_i = ~clk_i;

  sr_vc_alloc #(
      .Cfg(Cfg)
  ) u_vc_alloc (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .req_i     (va_req),
      .ovc_free_i(ovc_free),
      .grant_o   (va_grant),
      .win_o     (va_win),
      .alloc_o   (va_alloc)
  );

  sr_sw_alloc #(
      .Cfg(Cfg)
  ) u_sw_alloc (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .req_i       (sa_req),
      .ovc_free_i  (ovc_free),
      .ovc_credit_i(ovc_credit),
      .va_win_i    (va_win),
      .st_grant_o  (st_grant),
      .xbar_sel_o  (xbar_sel)
  );

  // INPUT VC MODEL

  typedef enum int {
    VcIdle,
    VcWaiting,
    VcActive
  } vc_state_e;

  typedef struct {
    vc_state_e          state;
    int unsigned        length;
    int unsigned        arrived;    // flits in the buffer so far, head included
    int unsigned        granted;    // flits given a switch grant
    logic [1:0]         cand_valid;
    sr_port_t           cand_port[2];
    logic [VcWidth-1:0] cand_vc[2];
    logic               equal;
    logic               pref;
    logic [AgeWidth-1:0] age;
    bit                 age_fixed;  // directed tests pin the age
    sr_port_t           out_port;
    logic [VcWidth-1:0] out_vc;
    longint             since;      // cycle the current wait began
    int unsigned        va_losses;  // grants of its target VC to others at its level
    int                 va_target;  // port * NumVcs + vc of the last target, -1 none
    int unsigned        sa_losses;
  } in_vc_t;

  in_vc_t ivc[NumPorts][NumVcs];

  // OUTPUT PORT MODEL

  bit busy  [NumPorts][NumVcs];
  int count [NumPorts][NumVcs];
  int depth [NumPorts][NumVcs];

  // One cycle of inputs kept for checking the registered results
  typedef struct {
    sr_va_req_t   va_req [NumPorts][NumVcs];
    sr_sa_req_t   sa_req [NumPorts][NumVcs];
    sr_va_win_t   win    [NumPorts][NumVcs];
    bit           free_  [NumPorts][NumVcs];
    bit           credit [NumPorts][NumVcs];
    bit           valid;
  } snapshot_t;

  snapshot_t last;

  // SCENARIO KNOBS

  string       scenario;
  int unsigned seed;
  int unsigned new_pct;
  int unsigned arrive_pct;
  int unsigned return_pct;
  int unsigned max_length;
  int unsigned two_cand_pct;
  int unsigned equal_pct;
  int unsigned turnback_pct;   // new heads on a turn-back input that may leave by their own port
  int unsigned hot_pct;        // other heads sent to the turn-back ports
  int unsigned turnback_va[NumPorts];  // VC grants back to the arrival port, per input port
  int unsigned turnback_sa[NumPorts];
  longint      end_cycle;
  int unsigned va_grants;
  int unsigned sa_grants;
  int unsigned spec_kept;
  int unsigned body_wins;
  int unsigned body_requests;
  int unsigned rounds;
  int unsigned reset_at;

  // Saturated-head roles: worm holder, head on the held VC, head on a free VC of the same port
  int          port_body;
  int          port_head;
  int          port_free;
  sr_port_t    held_out;

  // Speculative-eligibility roles: a stalled worm holds one output VC of spec_out,
  // a head waits for that VC and heads from another input port take a free one
  int          spec_out;
  int          holder_port;
  int          holder_vc;
  int          blocked_port;
  int          blocked_vc;
  int          free_port;
  int          free_vc;
  logic [VcWidth-1:0]  held_out_vc;
  logic [VcWidth-1:0]  free_out_vc;
  logic [AgeWidth-1:0] free_age;
  longint      release_at;
  int unsigned spec_alone;
  int unsigned spec_contested[2];  // ineligible rival on a lower, higher input port

  // HELPERS

  function automatic bit vc_exists(int p, int v);
    return p != 0 || v == 0 || v == 2;
  endfunction

  function automatic string ivc_text(int p, int v);
    return $sformatf("input port %0d vc %0d", p, v);
  endfunction

  // Input ports whose heads may leave by the port they arrived on. The local
  // port ejects a packet injected for its own node. The allocators take no
  // other request for the arrival port, so none is offered.
  function automatic bit turns_back(int p);
    return p == int'(PortLocal) || p == int'(ReturnPort) || p == int'(DeroutePort);
  endfunction

  function automatic logic [AgeWidth-1:0] random_age();
    case (urange(0, 3))
      0: return AgeMax;
      1: return 4'(urange(8, 15));
      default: return 4'(urange(0, 7));
    endcase
  endfunction

  function automatic void start_packet(int p, int v, int unsigned length, int unsigned cands,
                                       sr_port_t port0, logic [VcWidth-1:0] vc0, sr_port_t port1,
                                       logic [VcWidth-1:0] vc1, logic equal, logic pref,
                                       logic [AgeWidth-1:0] age, bit age_fixed);
    ivc[p][v].state = VcWaiting;
    ivc[p][v].length = length;
    ivc[p][v].arrived = 1;
    ivc[p][v].granted = 0;
    ivc[p][v].cand_valid = (cands == 2) ? 2'b11 : 2'b01;
    ivc[p][v].cand_port[0] = port0;
    ivc[p][v].cand_vc[0] = vc0;
    ivc[p][v].cand_port[1] = (cands == 2) ? port1 : '0;
    ivc[p][v].cand_vc[1] = (cands == 2) ? vc1 : '0;
    ivc[p][v].equal = equal;
    ivc[p][v].pref = equal ? pref : 1'b0;
    ivc[p][v].age = age;
    ivc[p][v].age_fixed = age_fixed;
    ivc[p][v].since = cycle;
    ivc[p][v].va_losses = 0;
    ivc[p][v].va_target = -1;
    ivc[p][v].sa_losses = 0;
  endfunction

  function automatic logic [VcWidth-1:0] random_out_vc(int v, sr_port_t port);
    if (port == PortLocal) return {v[1], 1'b0};
    return {v[1], 1'(urange(0, 1))};
  endfunction

  function automatic void random_packet(int p, int v);
    sr_port_t ports[$];
    sr_port_t a;
    sr_port_t b;
    int unsigned cands;
    logic equal;
    for (int q = 0; q < NumPorts; q++) if (q != p) ports.push_back(sr_port_t'(q));
    ports.shuffle();
    a = ports[0];
    b = ports[1];
    cands = chance(two_cand_pct) ? 2 : 1;
    equal = (cands == 2) && chance(equal_pct);

    // Turn back on either candidate
    if (turns_back(p) && chance(turnback_pct)) begin
      if (cands == 2 && chance(50)) b = sr_port_t'(p);
      else a = sr_port_t'(p);
    end else if (chance(hot_pct)) begin
      sr_port_t hot;
      hot = chance(50) ? ReturnPort : DeroutePort;
      if (int'(hot) != p && hot != b) a = hot;
    end
    start_packet(p, v, urange(1, max_length), cands, a, random_out_vc(v, a), b, random_out_vc(v, b),
                 equal, 1'(urange(0, 1)), random_age(), 0);
  endfunction

  // Output VC a waiting head asks for this cycle, -1 when none is free
  function automatic int target_cand(sr_va_req_t r, bit free_[NumPorts][NumVcs]);
    int first;
    int other;
    if (!r.valid) return -1;
    first = r.equal ? int'(r.pref) : 0;
    other = 1 - first;
    if (r.cand_valid[first] && free_[r.cand_port[first]][r.cand_vc[first]]) return first;
    if (r.cand_valid[other] && free_[r.cand_port[other]][r.cand_vc[other]]) return other;
    return -1;
  endfunction

  // CHECK REGISTERED RESULTS AGAINST THE PREVIOUS CYCLE

  task automatic check_va();
    int winner [NumPorts][NumVcs];
    bit contended[NumPorts][NumVcs];
    bit old_contender[NumPorts][NumVcs];

    for (int o = 0; o < NumPorts; o++)
      for (int w = 0; w < NumVcs; w++) begin
        winner[o][w] = -1;
        contended[o][w] = 0;
        old_contender[o][w] = 0;
      end

    for (int p = 0; p < NumPorts; p++)
      for (int v = 0; v < NumVcs; v++) begin
        sr_va_req_t r;
        int t;
        r = last.va_req[p][v];
        t = target_cand(r, last.free_);
        if (t >= 0) begin
          contended[r.cand_port[t]][r.cand_vc[t]] = 1;
          if (r.age[AgeWidth-1]) old_contender[r.cand_port[t]][r.cand_vc[t]] = 1;
        end
        check(last.win[p][v].valid == va_grant[p][v].valid,
              $sformatf("%s: win %0d but registered grant %0d", ivc_text(p, v), last.win[p][v].valid, va_grant[p][v].valid));
        if (!va_grant[p][v].valid) continue;
        va_grants++;
        check(r.valid, $sformatf("%s: VC grant without a request", ivc_text(p, v)));
        check(r.cand_valid[va_grant[p][v].cand], $sformatf("%s: VC grant names a missing candidate", ivc_text(p, v)));
        begin
          int c;
          sr_port_t port;
          logic [VcWidth-1:0] vc;
          c = va_grant[p][v].cand;
          port = r.cand_port[c];
          vc = r.cand_vc[c];
          if (int'(port) == p) turnback_va[p]++;
          check(last.win[p][v].port == port, $sformatf("%s: win port %0d, granted candidate port %0d",
                                                      ivc_text(p, v), last.win[p][v].port, port));
          check(last.free_[port][vc], $sformatf("%s: granted output port %0d vc %0d that was not free", ivc_text(p, v), port, vc));
          check(vc[1] == v[1], $sformatf("%s: granted output vc %0d of the other class", ivc_text(p, v), vc));
          check(c == t, $sformatf("%s: granted candidate %0d, the rule picks %0d (equal %0d pref %0d)",
                                  ivc_text(p, v), c, t, r.equal, r.pref));
          check(winner[port][vc] < 0, $sformatf("output port %0d vc %0d granted to two input VCs", port, vc));
          winner[port][vc] = p * NumVcs + v;
        end
      end

    for (int o = 0; o < NumPorts; o++)
      for (int w = 0; w < NumVcs; w++) begin
        check(va_alloc[o][w] == (winner[o][w] >= 0),
              $sformatf("output port %0d vc %0d alloc %0d, grant %0d", o, w, va_alloc[o][w], winner[o][w] >= 0));
        if (contended[o][w])
          check(winner[o][w] >= 0, $sformatf("free output port %0d vc %0d had requests and no grant", o, w));
        if (old_contender[o][w] && winner[o][w] >= 0) begin
          int p = winner[o][w] / NumVcs;
          int v = winner[o][w] % NumVcs;
          check(last.va_req[p][v].age[AgeWidth-1],
                $sformatf("output port %0d vc %0d went to young %s over an old head", o, w, ivc_text(p, v)));
        end
      end

    // Round-robin bound among requesters of one level
    for (int p = 0; p < NumPorts; p++)
      for (int v = 0; v < NumVcs; v++) begin
        sr_va_req_t r;
        int t;
        int key;
        r = last.va_req[p][v];
        t = target_cand(r, last.free_);
        if (t < 0 || va_grant[p][v].valid) continue;
        key = int'(r.cand_port[t]) * NumVcs + int'(r.cand_vc[t]);
        if (key != ivc[p][v].va_target) ivc[p][v].va_losses = 0;
        ivc[p][v].va_target = key;
        begin
          int wp = winner[r.cand_port[t]][r.cand_vc[t]] / NumVcs;
          int wv = winner[r.cand_port[t]][r.cand_vc[t]] % NumVcs;
          if (last.va_req[wp][wv].age[AgeWidth-1] == r.age[AgeWidth-1]) ivc[p][v].va_losses++;
        end
        // In the fairness scenario NumPorts - 2 heads of one age share each output VC
        check(ivc[p][v].va_losses <= ((scenario == "fair") ? NumPorts - 3 : 2 * NumPorts - 2),
              $sformatf("%s: lost output port %0d vc %0d %0d times in a row to heads of its own age level",
                        ivc_text(p, v), r.cand_port[t], r.cand_vc[t], ivc[p][v].va_losses));
      end
  endtask

  // Input VC whose request is eligible at the given level
  function automatic bit eligible(int p, int v, bit spec);
    sr_sa_req_t r;
    r = last.sa_req[p][v];
    if (!r.valid || r.spec != spec) return 0;
    if (!last.credit[r.port][r.vc]) return 0;
    if (!spec) return 1;
    return last.free_[r.port][r.vc] && last.win[p][v].valid && last.win[p][v].port == r.port;
  endfunction

  // The output or the input port went to a normal request of the same age level
  function automatic bit same_level_loss(int p, int v, int granted_in[NumPorts]);
    sr_sa_req_t r;
    int g;
    r = last.sa_req[p][v];
    g = granted_in[r.port];
    if (g >= 0 && !last.sa_req[g][st_grant[g].vc].spec && last.sa_req[g][st_grant[g].vc].age[AgeWidth-1] == r.age[AgeWidth-1])
      return 1;
    if (st_grant[p].valid && !last.sa_req[p][st_grant[p].vc].spec &&
        last.sa_req[p][st_grant[p].vc].age[AgeWidth-1] == r.age[AgeWidth-1])
      return 1;
    return 0;
  endfunction

  // Request that takes part in switch arbitration for its output port
  function automatic bit competes(sr_sa_req_t r);
    if (!r.valid || !last.credit[r.port][r.vc]) return 0;
    return !r.spec || last.free_[r.port][r.vc];
  endfunction

  // A speculative head that won its output VC must keep the switch when its
  // input port has no other request and every rival for the output is ineligible
  task automatic check_spec_eligible();
    for (int p = 0; p < NumPorts; p++)
      for (int v = 0; v < NumVcs; v++) begin
        sr_sa_req_t r;
        bit alone;
        bit below;
        bit above;
        r = last.sa_req[p][v];
        if (!r.spec || !competes(r) || !last.win[p][v].valid || last.win[p][v].port != r.port) continue;
        alone = 1;
        below = 0;
        above = 0;
        for (int q = 0; q < NumPorts; q++)
          for (int u = 0; u < NumVcs; u++) begin
            sr_sa_req_t s;
            s = last.sa_req[q][u];
            if (!s.valid || (q == p && u == v)) continue;
            if (q == p || (s.port == r.port && competes(s))) alone = 0;
            else if (s.port == r.port && q < p) below = 1;
            else if (s.port == r.port) above = 1;
          end
        if (!alone) continue;

        spec_alone++;
        if (below) spec_contested[0]++;
        if (above) spec_contested[1]++;
        check(st_grant[p].valid && st_grant[p].vc == 2'(v) && st_grant[p].port == r.port,
              $sformatf("%s: speculative head won output port %0d vc %0d and lost the switch to ineligible heads (crossbar select valid %0d from input port %0d)",
                        ivc_text(p, v), r.port, r.vc, xbar_sel[r.port].valid, xbar_sel[r.port].in_port));
      end
  endtask

  task automatic check_sa();
    int granted_in[NumPorts];

    for (int o = 0; o < NumPorts; o++) granted_in[o] = -1;

    for (int p = 0; p < NumPorts; p++) begin
      sr_sa_req_t r;
      int v;
      if (!st_grant[p].valid) continue;
      sa_grants++;
      v = st_grant[p].vc;
      r = last.sa_req[p][v];
      check(r.valid && r.port == st_grant[p].port,
            $sformatf("%s: switch grant to port %0d without a matching request", ivc_text(p, v), st_grant[p].port));
      check(granted_in[r.port] < 0, $sformatf("output port %0d granted to input ports %0d and %0d", r.port, granted_in[r.port], p));
      granted_in[r.port] = p;
      check(xbar_sel[r.port].valid && xbar_sel[r.port].in_port == sr_port_t'(p) && xbar_sel[r.port].vc == r.vc,
            $sformatf("%s: crossbar select of port %0d does not match the grant", ivc_text(p, v), r.port));
      check(last.credit[r.port][r.vc], $sformatf("%s: switch grant to port %0d vc %0d without a credit", ivc_text(p, v), r.port, r.vc));
      if (int'(r.port) == p) turnback_sa[p]++;
      if (r.spec) begin
        spec_kept++;
        check(last.free_[r.port][r.vc], $sformatf("%s: speculative grant to a held output VC", ivc_text(p, v)));
        check(last.win[p][v].valid && last.win[p][v].port == r.port && va_grant[p][v].valid,
              $sformatf("%s: speculative switch grant kept without a VC win on port %0d", ivc_text(p, v), r.port));
        for (int u = 0; u < NumVcs; u++)
          check(!eligible(p, u, 0), $sformatf("%s: speculative grant over the normal request of vc %0d", ivc_text(p, v), u));
      end
      if (!r.age[AgeWidth-1])
        for (int u = 0; u < NumVcs; u++)
          check(!(eligible(p, u, r.spec) && last.sa_req[p][u].age[AgeWidth-1]),
                $sformatf("%s: young grant over the old request of vc %0d at the same level", ivc_text(p, v), u));
    end

    for (int o = 0; o < NumPorts; o++) begin
      if (xbar_sel[o].valid)
        check(st_grant[xbar_sel[o].in_port].valid && st_grant[xbar_sel[o].in_port].port == sr_port_t'(o),
              $sformatf("output port %0d crossbar select without a switch grant", o));
      else check(granted_in[o] < 0, $sformatf("output port %0d granted with no crossbar select", o));
    end

    // Output stage: an input port whose every normal request is eligible and
    // names one output bids normal there, old when all its old ones do so too.
    for (int p = 0; p < NumPorts; p++) begin
      int  port;
      bit  all_one;
      bit  any;
      int  old_port;
      bit  old_one;
      bit  any_old;
      port = -1;
      all_one = 1;
      any = 0;
      old_port = -1;
      old_one = 1;
      any_old = 0;
      for (int v = 0; v < NumVcs; v++) begin
        sr_sa_req_t r;
        r = last.sa_req[p][v];
        if (!r.valid || r.spec) continue;
        if (!eligible(p, v, 0)) all_one = 0;
        if (port >= 0 && port != int'(r.port)) all_one = 0;
        port = r.port;
        any = 1;
        if (r.age[AgeWidth-1]) begin
          if (!eligible(p, v, 0)) old_one = 0;
          if (old_port >= 0 && old_port != int'(r.port)) old_one = 0;
          old_port = r.port;
          any_old = 1;
        end
      end
      if (any && all_one) begin
        int g = granted_in[port];
        check(g >= 0, $sformatf("output port %0d: input port %0d bid normal and the port granted nothing", port, p));
        check(!last.sa_req[g][st_grant[g].vc].spec,
              $sformatf("output port %0d: input port %0d bid normal and the port granted a speculative request", port, p));
      end
      if (any_old && old_one) begin
        int g = granted_in[old_port];
        check(g >= 0 && !last.sa_req[g][st_grant[g].vc].spec && last.sa_req[g][st_grant[g].vc].age[AgeWidth-1],
              $sformatf("output port %0d: input port %0d bid old normal and lost to a younger or speculative request",
                        old_port, p));
      end
    end

    // Round-robin bound for streaming body flits
    for (int p = 0; p < NumPorts; p++)
      for (int v = 0; v < NumVcs; v++) begin
        if (!eligible(p, v, 0)) begin
          ivc[p][v].sa_losses = 0;
          continue;
        end
        if (st_grant[p].valid && st_grant[p].vc == 2'(v)) ivc[p][v].sa_losses = 0;
        else if (same_level_loss(p, v, granted_in)) ivc[p][v].sa_losses++;
        check(ivc[p][v].sa_losses < 4 * NumPorts * NumVcs,
              $sformatf("%s: eligible normal request waited %0d cycles", ivc_text(p, v), ivc[p][v].sa_losses));
      end
  endtask

  // The worm's body flits beat the saturated speculative heads every time
  task automatic check_saturated();
    int v;
    if (scenario != "saturated" || port_body < 0) return;
    v = 0;
    if (!last.sa_req[port_body][v].valid || last.sa_req[port_body][v].spec) return;
    if (last.sa_req[port_body][v].port != held_out || !last.credit[held_out][0]) return;
    for (int p = 0; p < NumPorts; p++)
      for (int u = 0; u < NumVcs; u++)
        if (p != port_body && last.sa_req[p][u].valid && !last.sa_req[p][u].spec && last.sa_req[p][u].port == held_out)
          return;
    body_requests++;
    check(st_grant[port_body].valid && st_grant[port_body].vc == 2'(v) && st_grant[port_body].port == held_out,
          $sformatf("saturated head: body flit of %s lost output port %0d (xbar select from input port %0d, speculative %0d)",
                    ivc_text(port_body, v), held_out, xbar_sel[held_out].in_port,
                    xbar_sel[held_out].valid ? last.sa_req[xbar_sel[held_out].in_port][xbar_sel[held_out].vc].spec : 0));
    body_wins++;
  endtask

  // APPLY RESULTS TO THE MODELS

  task automatic apply_results();
    // Output side: a VC allocated and left by a one-flit packet in the same cycle ends free
    for (int o = 0; o < NumPorts; o++)
      for (int w = 0; w < NumVcs; w++) if (va_alloc[o][w]) busy[o][w] = 1;
    for (int o = 0; o < NumPorts; o++) begin
      if (xbar_sel[o].valid) begin
        int p;
        int v;
        bit tail;
        p = xbar_sel[o].in_port;
        if (p >= NumPorts) continue;
        v = st_grant[p].vc;
        tail = (ivc[p][v].granted + 1 == ivc[p][v].length);
        count[o][xbar_sel[o].vc]--;
        check(count[o][xbar_sel[o].vc] >= 0, $sformatf("output port %0d vc %0d credit count below zero", o, xbar_sel[o].vc));
        if (tail) busy[o][xbar_sel[o].vc] = 0;
      end
    end

    // Input side
    for (int p = 0; p < NumPorts; p++)
      for (int v = 0; v < NumVcs; v++) if (va_grant[p][v].valid) begin
        int c = va_grant[p][v].cand;
        check(ivc[p][v].state == VcWaiting, $sformatf("%s: VC grant while not waiting", ivc_text(p, v)));
        ivc[p][v].state = VcActive;
        ivc[p][v].out_port = ivc[p][v].cand_port[c];
        ivc[p][v].out_vc = ivc[p][v].cand_vc[c];
      end
    for (int p = 0; p < NumPorts; p++) if (st_grant[p].valid) begin
      int v = st_grant[p].vc;
      check(ivc[p][v].state == VcActive && ivc[p][v].granted < ivc[p][v].arrived,
            $sformatf("%s: switch grant with no flit", ivc_text(p, v)));
      check(ivc[p][v].out_port == st_grant[p].port,
            $sformatf("%s: switch grant to port %0d, VC held on port %0d", ivc_text(p, v), st_grant[p].port, ivc[p][v].out_port));
      ivc[p][v].granted++;
      if (ivc[p][v].granted == ivc[p][v].length) ivc[p][v].state = VcIdle;
    end
  endtask

  // DRIVE ONE CYCLE

  task automatic drive_outputs_model();
    for (int o = 0; o < NumPorts; o++)
      for (int w = 0; w < NumVcs; w++) begin
        bit pending;
        pending = xbar_sel[o].valid && xbar_sel[o].vc == 2'(w);
        if (o == 0 && (w == 1 || w == 3)) begin
          ovc_free[o][w] = 1'b0;
          ovc_credit[o][w] = 1'b0;
        end else begin
          ovc_free[o][w] = !busy[o][w] && !va_alloc[o][w];
          ovc_credit[o][w] = (count[o][w] - (pending ? 1 : 0)) > 0;
        end
      end
  endtask

  task automatic drive_requests();
    for (int p = 0; p < NumPorts; p++)
      for (int v = 0; v < NumVcs; v++) begin
        va_req[p][v] = '0;
        sa_req[p][v] = '0;
        if (!vc_exists(p, v)) continue;
        if (ivc[p][v].state == VcWaiting) begin
          int c;
          va_req[p][v].valid = 1'b1;
          va_req[p][v].equal = ivc[p][v].equal;
          va_req[p][v].pref = ivc[p][v].pref;
          va_req[p][v].cand_valid = ivc[p][v].cand_valid;
          for (int i = 0; i < 2; i++) begin
            va_req[p][v].cand_port[i] = ivc[p][v].cand_port[i];
            va_req[p][v].cand_vc[i] = ivc[p][v].cand_vc[i];
          end
          va_req[p][v].age = ivc[p][v].age;
          c = ivc[p][v].pref;
          sa_req[p][v] = '{valid: 1'b1, spec: 1'b1, port: ivc[p][v].cand_port[c], vc: ivc[p][v].cand_vc[c],
                           age: ivc[p][v].age};
        end else if (ivc[p][v].state == VcActive && ivc[p][v].arrived > ivc[p][v].granted) begin
          sa_req[p][v] = '{valid: 1'b1, spec: 1'b0, port: ivc[p][v].out_port, vc: ivc[p][v].out_vc, age: ivc[p][v].age};
        end
      end
  endtask

  // Traffic, credits and ages move on at the end of the cycle
  task automatic advance_models();
    for (int o = 0; o < NumPorts; o++)
      for (int w = 0; w < NumVcs; w++)
        if (count[o][w] < depth[o][w] && chance(return_pct)) count[o][w]++;

    for (int p = 0; p < NumPorts; p++)
      for (int v = 0; v < NumVcs; v++) begin
        if (!vc_exists(p, v)) continue;
        case (ivc[p][v].state)
          VcIdle:
          if (scenario != "saturated" && scenario != "fair" && scenario != "spec_eligible" && cycle < end_cycle &&
              chance(new_pct))
            random_packet(p, v);
          VcWaiting: if (!ivc[p][v].age_fixed && ivc[p][v].age != AgeMax) ivc[p][v].age++;
          default: ;
        endcase
        if (ivc[p][v].state != VcIdle && ivc[p][v].arrived < ivc[p][v].length && chance(arrive_pct))
          ivc[p][v].arrived++;
        if (ivc[p][v].state == VcWaiting && cycle - ivc[p][v].since > 3000) begin
          string holders;
          holders = "";
          for (int i = 0; i < 2; i++) if (ivc[p][v].cand_valid[i]) begin
            sr_port_t o = ivc[p][v].cand_port[i];
            logic [VcWidth-1:0] w = ivc[p][v].cand_vc[i];
            holders = {holders, $sformatf(" cand %0d port %0d vc %0d free %0d busy %0d count %0d;", i, o, w,
                                          ovc_free[o][w], busy[o][w], count[o][w])};
            for (int q = 0; q < NumPorts; q++)
              for (int u = 0; u < NumVcs; u++)
                if (ivc[q][u].state == VcActive && ivc[q][u].out_port == o && ivc[q][u].out_vc == w)
                  holders = {holders, $sformatf(" held by %s (%0d of %0d granted, %0d arrived)", ivc_text(q, u),
                                                ivc[q][u].granted, ivc[q][u].length, ivc[q][u].arrived)};
          end
          fail($sformatf("%s: head waited 3000 cycles for a VC (age %0d):%s", ivc_text(p, v), ivc[p][v].age, holders));
        end
      end
  endtask

  // DIRECTED SCENARIOS

  task automatic saturated_control();
    // A worm on input port body, VC 0, holds output held_out VC 0 for a long stretch.
    // Two saturated heads wait: one for that VC, one for the free VC 1 of the same port.
    if (port_body < 0 || (ivc[port_body][0].state == VcIdle && ivc[port_head][0].state == VcIdle &&
                             ivc[port_free][0].state == VcIdle)) begin
      sr_port_t ports[$];
      if (cycle >= end_cycle) return;
      for (int q = 1; q < NumPorts; q++) ports.push_back(sr_port_t'(q));
      ports.shuffle();
      held_out = ports[0];
      port_body = ports[1];
      port_head = ports[2];
      port_free = ports[3];
      start_packet(port_body, 0, urange(30, 80), 1, held_out, 2'd0, '0, '0, 0, 0, 4'(urange(0, 7)), 1);
      ivc[port_body][0].arrived = ivc[port_body][0].length;
      rounds++;
    end else if (ivc[port_body][0].state == VcActive && ivc[port_head][0].state == VcIdle &&
                 ivc[port_body][0].granted > 0) begin
      start_packet(port_head, 0, 4, 1, held_out, 2'd0, '0, '0, 0, 0, AgeMax, 1);
      ivc[port_head][0].arrived = 4;
      start_packet(port_free, 0, 4, 1, held_out, 2'd1, '0, '0, 0, 0, AgeMax, 1);
      ivc[port_free][0].arrived = 4;
    end
  endtask

  // Every requester asks for the same output VC with one-flit packets at one age
  task automatic fair_control();
    if (cycle >= end_cycle) return;
    for (int p = 2; p < NumPorts; p++)
      for (int v = 0; v < 2; v++)
        if (ivc[p][v].state == VcIdle) begin
          start_packet(p, v, urange(1, 3), 1, 1, {1'b0, v[0]}, '0, '0, 0, 0, 4'd3, 1);
          ivc[p][v].arrived = ivc[p][v].length;
        end
  endtask

  // Input VC of the given class on an input port, the local port has one per class
  function automatic int class_vc(int p, logic cls);
    return (p == 0) ? int'({cls, 1'b0}) : int'({cls, 1'(urange(0, 1))});
  endfunction

  function automatic void start_free_head();
    start_packet(free_port, free_vc, urange(1, 3), 1, sr_port_t'(spec_out), free_out_vc, '0, '0, 0, 0, free_age, 1);
    ivc[free_port][free_vc].arrived = ivc[free_port][free_vc].length;
  endfunction

  // The VC allocator ignores an input VC in the cycle after its grant, so a new
  // head starts on an input VC one cycle after the previous head was granted.
  task automatic spec_eligible_control();
    if (spec_out < 0 || (ivc[holder_port][holder_vc].state == VcIdle && ivc[blocked_port][blocked_vc].state == VcIdle &&
                         ivc[free_port][free_vc].state == VcIdle)) begin
      sr_port_t ports[$];
      logic [AgeWidth-1:0] blocked_age;
      if (cycle >= end_cycle) return;
      for (int p = 0; p < NumPorts; p++)
        for (int v = 0; v < NumVcs; v++) if (va_grant[p][v].valid) return;
      spec_out = urange(1, NumPorts - 1);
      for (int q = 0; q < NumPorts; q++) if (q != spec_out) ports.push_back(sr_port_t'(q));
      ports.shuffle();
      holder_port = ports[0];
      blocked_port = ports[1];
      free_port = ports[2];

      // Alternate which head sits on the lower input port so the round-robin order flips
      if ((blocked_port < free_port) != rounds[0]) begin
        blocked_port = ports[2];
        free_port = ports[1];
      end

      held_out_vc = 2'(urange(0, NumVcs - 1));
      free_out_vc = 2'((int'(held_out_vc) + urange(1, NumVcs - 1)) % NumVcs);
      holder_vc = class_vc(holder_port, held_out_vc[1]);
      blocked_vc = class_vc(blocked_port, held_out_vc[1]);
      free_vc = class_vc(free_port, free_out_vc[1]);
      case (urange(0, 2))
        0: begin
          blocked_age = AgeMax;
          free_age = 4'(urange(0, 7));
        end
        1: begin
          blocked_age = 4'(urange(0, 15));
          free_age = blocked_age;
        end
        default: begin
          blocked_age = 4'(urange(0, 7));
          free_age = AgeMax;
        end
      endcase

      // Worm whose head left earlier and whose body has not arrived yet
      start_packet(holder_port, holder_vc, urange(2, 6), 1, sr_port_t'(spec_out), held_out_vc, '0, '0, 0, 0, 4'd0, 1);
      ivc[holder_port][holder_vc].state = VcActive;
      ivc[holder_port][holder_vc].out_port = sr_port_t'(spec_out);
      ivc[holder_port][holder_vc].out_vc = held_out_vc;
      ivc[holder_port][holder_vc].granted = 1;
      busy[spec_out][held_out_vc] = 1;

      start_packet(blocked_port, blocked_vc, urange(1, 3), 1, sr_port_t'(spec_out), held_out_vc, '0, '0, 0, 0,
                   blocked_age, 1);
      ivc[blocked_port][blocked_vc].arrived = ivc[blocked_port][blocked_vc].length;
      start_free_head();
      release_at = cycle + urange(20, 60);
      rounds++;
    end else if (cycle < release_at) begin
      if (ivc[free_port][free_vc].state == VcIdle && !va_grant[free_port][free_vc].valid) start_free_head();
    end else if (cycle == release_at) begin
      ivc[holder_port][holder_vc].arrived = ivc[holder_port][holder_vc].length;
    end
  endtask

  // SETUP AND RESET

  task automatic setup_scenario();
    if (!$value$plusargs("scenario=%s", scenario)) scenario = "random";
    new_pct = urange(2, 30);
    arrive_pct = urange(40, 100);
    return_pct = urange(20, 100);
    max_length = urange(1, 10);
    two_cand_pct = 60;
    equal_pct = 40;
    turnback_pct = 10;
    hot_pct = 0;
    end_cycle = 8000;
    reset_at = 0;
    port_body = -1;
    spec_out = -1;
    case (scenario)
      "random": reset_at = urange(2000, 4000);
      "busy": begin
        new_pct = 60;
        arrive_pct = 100;
        return_pct = urange(10, 40);
      end
      "saturated": begin
        arrive_pct = 100;
        return_pct = 100;
      end
      "fair": begin
        arrive_pct = 100;
        return_pct = 100;
      end
      "spec_eligible": begin
        arrive_pct = 0;
        return_pct = 100;
      end
      "turnback": begin
        new_pct = urange(20, 50);
        turnback_pct = 60;
        hot_pct = 50;
      end
      default: fail($sformatf("unknown scenario %s", scenario));
    endcase
    for (int o = 0; o < NumPorts; o++)
      for (int w = 0; w < NumVcs; w++) begin
        depth[o][w] = (o == 0) ? Cfg.EjectDepth : urange(1, 8);
        if (scenario == "saturated" || scenario == "fair" || scenario == "spec_eligible") depth[o][w] = 30;
      end
    $display("%s: scenario %s new %0d%% arrive %0d%% return %0d%% max length %0d turn back %0d%%",
             test_name, scenario, new_pct, arrive_pct, return_pct, max_length, turnback_pct);
  endtask

  task automatic clear_models();
    for (int p = 0; p < NumPorts; p++)
      for (int v = 0; v < NumVcs; v++) begin
        ivc[p][v].state = VcIdle;
        ivc[p][v].length = 0;
        ivc[p][v].arrived = 0;
        ivc[p][v].granted = 0;
        ivc[p][v].va_target = -1;
        ivc[p][v].va_losses = 0;
        ivc[p][v].sa_losses = 0;
        busy[p][v] = 0;
        count[p][v] = depth[p][v];
      end
    last.valid = 0;
  endtask

  task automatic check_quiet();
    for (int p = 0; p < NumPorts; p++) begin
      check(!st_grant[p].valid && !xbar_sel[p].valid, $sformatf("switch grant on port %0d during reset", p));
      for (int v = 0; v < NumVcs; v++)
        check(!va_grant[p][v].valid && !va_alloc[p][v], $sformatf("%s: VC grant during reset", ivc_text(p, v)));
    end
  endtask

  task automatic apply_reset(int unsigned length);
    #1 rst_ni = 1'b0;
    va_req = '0;
    sa_req = '0;
    for (int i = 0; i < int'(length); i++) begin
      @(negedge clk_i);
      tick();
      ovc_free = {$urandom, $urandom, $urandom};
      ovc_credit = {$urandom, $urandom, $urandom};
      #1 check_quiet();
    end
    #2 rst_ni = 1'b1;
    clear_models();
  endtask

  function automatic bit idle();
    for (int p = 0; p < NumPorts; p++)
      for (int v = 0; v < NumVcs; v++) if (ivc[p][v].state != VcIdle) return 0;
    return 1;
  endfunction

  // MAIN

  initial begin : main
    start_test(40000, seed);
    setup_scenario();
    va_req = '0;
    sa_req = '0;
    ovc_free = '0;
    ovc_credit = '0;
    clear_models();
    va_grants = 0;
    sa_grants = 0;
    spec_kept = 0;
    body_wins = 0;
    body_requests = 0;
    rounds = 0;
    port_head = -1;
    port_free = -1;
    spec_alone = 0;
    spec_contested = '{0, 0};
    turnback_va = '{default: 0};
    turnback_sa = '{default: 0};

    @(negedge clk_i);
    apply_reset(urange(2, 5));

    forever begin
      @(negedge clk_i);
      tick();

      if (last.valid) begin
        check_va();
        check_sa();
        check_saturated();
        check_spec_eligible();
      end
      apply_results();
      if (scenario == "saturated") saturated_control();
      if (scenario == "fair") fair_control();
      if (scenario == "spec_eligible") spec_eligible_control();
      drive_outputs_model();
      drive_requests();
      #1;
      for (int p = 0; p < NumPorts; p++)
        for (int v = 0; v < NumVcs; v++) begin
          last.va_req[p][v] = va_req[p][v];
          last.sa_req[p][v] = sa_req[p][v];
          last.win[p][v] = va_win[p][v];
          last.free_[p][v] = ovc_free[p][v];
          last.credit[p][v] = ovc_credit[p][v];
        end
      last.valid = 1;
      advance_models();

      if (reset_at != 0 && cycle == reset_at) begin
        $display("%s: reset at cycle %0d", test_name, cycle);
        apply_reset(urange(1, 3));
        continue;
      end

      if (cycle > end_cycle && idle()) begin
        $display("%s: %0d VC grants, %0d switch grants, %0d speculative grants kept", test_name, va_grants, sa_grants,
                 spec_kept);
        check(va_grants > 50 && sa_grants > 200, "too few grants for a meaningful run");
        if (scenario == "random" || scenario == "busy") check(spec_kept > 20, "too few speculative grants kept");
        foreach (turnback_va[p]) if (turns_back(p)) begin
          int unsigned least;
          least = (scenario == "turnback") ? 100 : (scenario == "random" || scenario == "busy") ? 5 : 0;
          $display("%s: input port %0d: %0d VC grants and %0d switch grants back to the arrival port", test_name, p,
                   turnback_va[p], turnback_sa[p]);
          check(turnback_va[p] >= least, $sformatf("input port %0d: too few VC grants back to the arrival port", p));
        end
        if (scenario == "saturated") begin
          $display("%s: saturated-head rounds %0d, body requests %0d, won %0d", test_name, rounds, body_requests, body_wins);
          check(rounds >= 5 && body_requests > 100, "too few saturated-head rounds");
        end
        $display("%s: %0d won speculative heads without an eligible rival, %0d against a rival on a lower input port, %0d on a higher one",
                 test_name, spec_alone, spec_contested[0], spec_contested[1]);
        if (scenario == "spec_eligible")
          check(rounds >= 50 && spec_contested[0] >= 100 && spec_contested[1] >= 100,
                "too few speculative heads against an ineligible rival");
        finish_test();
      end
      if (cycle > end_cycle + 5000) fail("requests did not drain");
    end
  end

endmodule
