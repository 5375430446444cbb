-- CONSTANTS
const
  XS: 2;
  YS: 2;
  ZS: 3;
  NODES: XS * YS * ZS;
  DIAMETER: XS + YS + ZS - 3;
  EPOCHS: 16;           -- 4-bit epoch
  HALF: 8;
  START_EPOCH: 14;      -- wraps during the run
  EVENTS: 2;            -- outside events of a run, such as a fault and the link back up
  FIRST_MODE: 0;        -- runs checked, see START
  LAST_MODE: 14;
  MOVES: 1;             -- head forwards between routers
  MAX_HEADS: 3;         -- one more for the head that leaves a held port
  LOG_SIZE: 4;
  LATE_MAX: 12;         -- far end of a link sees the change this many cycles late
  SETTLE: 80;           -- cycles from the last event to every router running its epoch
  SETTLE_JOIN: 200;     -- the same for two parts that join

-- TYPES
type
  Node: 0..NODES-1;
  Port: 0..5;           -- x+ x- y+ y- z+ z-
  Sub: 0..3;            -- xy+ xy- zy+ zy-
  Epoch: 0..EPOCHS-1;
  Count: 0..DIAMETER;
  Heads: 0..MAX_HEADS;
  Phase: enum { Idle, Labeling, Drain };
  Labels: array [Sub] of boolean;   -- true when unsafe
  PortFlags: array [Port] of boolean;

  Word: record
    epoch: Epoch;
    unsafe: Labels;
    count: Count;
    removed: boolean;
    behind: boolean;                  -- outside idle with a far port
    settled: boolean;                 -- idle, settled count at least 1
    node_alive: boolean;              -- alive bit toward the removed node, set only in the watched word
  end;

  Kept: record
    unsafe: Labels;
    count: Count;
    node_alive: boolean;
  end;

  Look: record                        -- a lookahead word
    epoch: Epoch;
    unsafe: Labels;
    removed: boolean;
    node_alive: boolean;
  end;

  Router: record
    epoch: Epoch;                     -- newest epoch known
    active: Epoch;                    -- epoch being run
    phase: Phase;
    removed: boolean;
    act: Labels;
    shadow: Labels;
    count: Count;
    fresh: array [Port] of boolean;
    kept_new: array [Port] of Kept;
    kept_active: array [Port] of Labels;
    neighbor_removed: array [Port] of boolean;  -- in the kept word of the target
    active_removed: array [Port] of boolean;    -- in the kept word of the active epoch
    last_removed: array [Port] of boolean;      -- in the last word received, undefined before one
    run_alive: array [Port] of boolean;         -- alive bit of the active word as the epoch ran
    pending: array [Port] of boolean;
    link_up: array [Port] of boolean;
    old_heads: Heads;                 -- drain count
    new_heads: Heads;
    parked: boolean;                  -- head whose only port is down
    held: boolean;                    -- drain held by a worm that waits elsewhere
    deferred: boolean;                -- trigger held until a target seven ahead runs
    far: array [Port] of Epoch;       -- far word heard on the port, else undefined
    behind_word: array [Port] of Epoch;  -- epoch of a flagged word heard on the port, else undefined
    flagged: boolean;                 -- behind flag of the last word built
    flag_seen: boolean;               -- a port was left out as flagged since the last round ended
    look: array [Port] of Look;       -- lookahead word by the second rule
    recent: array [Port] of Look;     -- last word on the port when it showed stable labels
    kept_look: array [Port] of Look;  -- kept word of the active epoch when it shows stable labels
    heard: array [Port] of Epoch;     -- epoch of the last settled word, removed routers only
    removal_epoch: Epoch;             -- first epoch started with the removal command set
    complete: boolean;                -- removal complete
  end;

  TriggerEntry: record
    node: Node;
    port: Port;
    removal: boolean;
    up: boolean;
    epoch: Epoch;
  end;

  LabelMap: array [Node] of Labels;

  LinkSite: 0..6;       -- site 4 only during a join, sites 5 and 6 only in their own runs
  Skew: 0..3;
  Mode: 0..14;

-- STATE
var
  router: array [Node] of Router;
  inbox: array [Node] of array [Port] of Word;    -- read next cycle
  wire: array [Node] of array [Port] of Word;     -- second slot of a slow direction
  latency_pattern: 0..1;
  late_node: Node;                                -- far end of a link change, not yet seen
  late_port: Port;
  late_delay: 0..LATE_MAX;                        -- cycles left
  alive: array [Node] of array [Port] of boolean;
  trigger_log: array [0..LOG_SIZE-1] of TriggerEntry;
  log_count: 0..LOG_SIZE;
  events_left: 0..EVENTS;
  quiet: 0..SETTLE_JOIN;                          -- cycles since the last event
  moves_left: 0..MOVES;
  join: boolean;                                  -- the z = 0 layer is cut off and joins
  join_fault: boolean;                            -- a link of the losing part may still fail
  ahead_run: boolean;                             -- a router seven ahead drains on a held port
  removal_run: boolean;                           -- the router seven ahead is being removed
  mode: Mode;
  hold_node: Node;                                -- hold that the waiting head ends, else undefined
  wait_node: Node;                                -- head waiting for a port there, else undefined
  hold_port: Port;                                -- the port it waits for
  hold_fallen: boolean;                           -- that port's link has fallen
  probe_at: Node;                                 -- head bound for the removed node, else undefined
  probe_tag: Epoch;
  probe_names: boolean;                           -- its route names the removed node
  probe_stale: boolean;                           -- decoded older than active, waits for a re-route
  probe_sent: boolean;                            -- it has been routed once
  diag_at: Node;                                  -- head for the far corner of the xy square, else undefined
  diag_old: boolean;                              -- it holds the drain of its router
  diag_sent: boolean;                             -- it has arrived once
  late_head: boolean;                             -- a head entered a removed node after completion
  unordered_head: boolean;                        -- a head arrived newer than the target there
  lost_head: boolean;                             -- a head for a reachable node was sunk

-- MESH
function coord_x(n: Node): 0..XS-1; begin return n % XS; end;
function coord_y(n: Node): 0..YS-1; begin return (n / XS) % YS; end;
function coord_z(n: Node): 0..ZS-1; begin return n / (XS * YS); end;

function has_port(n: Node; p: Port): boolean;
begin
  switch p
    case 0: return coord_x(n) < XS - 1;
    case 1: return coord_x(n) > 0;
    case 2: return coord_y(n) < YS - 1;
    case 3: return coord_y(n) > 0;
    case 4: return coord_z(n) < ZS - 1;
    else return coord_z(n) > 0;
  endswitch;
end;

function neighbor(n: Node; p: Port): Node;
begin
  switch p
    case 0: return n + 1;
    case 1: return n - 1;
    case 2: return n + XS;
    case 3: return n - XS;
    case 4: return n + XS * YS;
    else return n - XS * YS;
  endswitch;
end;

function opposite(p: Port): Port;
begin
  if p % 2 = 0 then return p + 1; else return p - 1; endif;
end;

function ld_plus(s: Sub): Port; begin if s < 2 then return 0; else return 4; endif; end;
function ld_minus(s: Sub): Port; begin if s < 2 then return 1; else return 5; endif; end;
function hd_port(s: Sub): Port; begin if s % 2 = 0 then return 2; else return 3; endif; end;

function node_at(x: 0..XS-1; y: 0..YS-1; z: 0..ZS-1): Node;
begin
  return x + XS * y + XS * YS * z;
end;

-- faults present before the run: (0,0,1)-(0,0,2) and (0,0,0)-(0,1,0), and in
-- the join runs every link between z = 0 and z = 1
function initially_up(n: Node; p: Port): boolean;
begin
  if !has_port(n, p) then return false; endif;
  if join & ((coord_z(n) = 0 & p = 4) | (coord_z(n) = 1 & p = 5)) then return false; endif;
  if (n = node_at(0, 0, 1) & p = 4) | (n = node_at(0, 0, 2) & p = 5) then return false; endif;
  if (n = node_at(0, 0, 0) & p = 2) | (n = node_at(0, 1, 0) & p = 3) then return false; endif;
  return true;
end;

-- fault events sit around (0,0,1) and (0,1,1) to bound the state space
function site_node(k: LinkSite): Node;
begin
  switch k
    case 0: return node_at(0, 0, 1);    -- y+ to (0,1,1)
    case 1: return node_at(0, 0, 1);    -- x+ to (1,0,1)
    case 2: return node_at(0, 0, 0);    -- z+ to (0,0,1)
    case 3: return node_at(0, 1, 1);    -- z+ to (0,1,2)
    case 4: return node_at(0, 0, 0);    -- x+ to (1,0,0)
    case 5: return node_at(1, 0, 0);    -- z+ to (1,0,1)
    else return node_at(0, 0, 1);       -- z+ to (0,0,2)
  endswitch;
end;

function site_port(k: LinkSite): Port;
begin
  switch k
    case 0: return 2;
    case 1: return 0;
    case 4: return 0;
    else return 4;
  endswitch;
end;

-- sites whose link can fall, and rise, as the outside events of each run
function down_site(k: LinkSite): boolean;
begin
  switch mode
    case 0: return k < 4;
    case 6, 8, 9: return k = 3;
    case 10: return k = 1;
    case 14: return (events_left = EVENTS & k = 2) | (events_left < EVENTS & k = 5);
    else return false;
  endswitch;
end;

function up_site(k: LinkSite): boolean;
begin
  switch mode
    case 0, 1, 2, 3, 4, 5, 7, 13: return k < 4;
    case 6, 8, 9: return k = 3;
    case 11: return k = 2 | k = 5;
    case 12: return k = 6;
    else return false;
  endswitch;
end;

function removal_site(n: Node): boolean;
begin
  return n = node_at(0, 0, 1) | n = node_at(0, 1, 1);
end;

-- removal runs: in the first (1,1,2) is removed, (0,1,2) leaves it out, and (0,0,2) routes a
-- head toward it over (0,1,2). No label depends on (1,1,2), so its catching up starts no
-- relabel. In the second (0,0,0) has completed its removal in the z = 0 layer, its link to
-- (0,0,1) rises, and (1,0,1) routes a head toward it over (0,0,1).
function removed_node(): Node;
begin
  if mode = 13 then return node_at(0, 0, 0); else return node_at(1, 1, 2); endif;
end;

function near_node(): Node;
begin
  if mode = 13 then return node_at(0, 0, 1); else return node_at(0, 1, 2); endif;
end;

function near_port(): Port;
begin
  if mode = 13 then return 5; else return 0; endif;
end;

function upstream_node(): Node;
begin
  if mode = 13 then return node_at(1, 0, 1); else return node_at(0, 0, 2); endif;
end;

function upstream_port(): Port;
begin
  if mode = 13 then return 1; else return 2; endif;
end;

-- flagged run: (1,0,1) and (0,1,1) are held seven ahead, and (0,0,1) re-routes a head for (1,1,1)
function diag_router(): Node; begin return node_at(0, 0, 1); end;
function diag_dest(): Node; begin return node_at(1, 1, 1); end;

-- ports whose lookahead word is modeled, where heads move
function watched(n: Node; p: Port): boolean;
begin
  switch mode
    case 10, 13:
      return (n = near_node() & p = near_port()) | (n = upstream_node() & p = upstream_port());
    case 6, 8, 9:
      return n = node_at(0, 1, 1) & p = 4;
    case 11:
      return n = node_at(0, 0, 1) & p = 5;
    case 12:
      return n = diag_router() & (p = 0 | p = 2);
    else
      return n = node_at(0, 0, 1) | n = node_at(0, 1, 1) | (mode = 7 & n = node_at(0, 0, 0) & p = 4);
  endswitch;
end;


-- EPOCH ARITHMETIC
function distance(a: Epoch; b: Epoch): 0..EPOCHS-1;
begin
  return (a + EPOCHS - b) % EPOCHS;
end;

function newer(a: Epoch; b: Epoch): boolean;
begin
  return distance(a, b) > 0 & distance(a, b) < HALF;
end;

function not_newer(a: Epoch; b: Epoch): boolean;
begin
  return a = b | newer(b, a);
end;

-- exactly one of two different epochs beats the other
function beats(a: Epoch; b: Epoch): boolean;
begin
  return newer(a, b) | (distance(a, b) = HALF & a >= HALF);
end;

function is_far(n: Node; e: Epoch): boolean;
begin
  return beats(e, router[n].epoch) & distance(e, router[n].active) >= HALF;
end;

-- runs whose labels can count a neighbor as safe before it catches up
function relaxed(): boolean;
begin
  return join | ahead_run;
end;

function settle_bound(): 0..SETTLE_JOIN;
begin
  if relaxed() then return SETTLE_JOIN; else return SETTLE; endif;
end;

-- a port whose last word is flagged and beaten by the target
function behind_out(n: Node; p: Port): boolean;
begin
  return !isundefined(router[n].behind_word[p]) & beats(router[n].epoch, router[n].behind_word[p]);
end;

-- far and flagged ports are left out of the rounds
function left_out(n: Node; p: Port): boolean;
begin
  return !isundefined(router[n].far[p]) | behind_out(n, p);
end;

function any_behind_out(n: Node): boolean;
begin
  return exists p: Port do router[n].link_up[p] & behind_out(n, p) endexists;
end;

function holds(n: Node): boolean;
begin
  return router[n].held;
end;

function route_epoch(n: Node): Epoch;
begin
  if router[n].phase = Drain then return router[n].epoch; else return router[n].active; endif;
end;

-- ports whose lookahead word is kept, for heads and for flagged neighbors
function tracked(n: Node; p: Port): boolean;
begin
  return has_port(n, p);
end;

-- LOOKAHEAD WORDS
-- the kept word of the route epoch, when it shows stable labels, or in draining a count
-- of at least the diameter minus one
function kept_route_word(n: Node; p: Port): Look;
var word: Look;
begin
  undefine word;
  if router[n].phase = Drain then
    if !isundefined(router[n].kept_new[p].count) then
      if router[n].kept_new[p].count + 1 >= DIAMETER then
        word.epoch := router[n].epoch;
        word.unsafe := router[n].kept_new[p].unsafe;
        word.removed := router[n].neighbor_removed[p];
        word.node_alive := router[n].kept_new[p].node_alive;
      endif;
    endif;
  else
    word := router[n].kept_look[p];
  endif;
  return word;
end;

function lookahead(n: Node; p: Port): Look;
var word: Look;
begin
  word := kept_route_word(n, p);
  if isundefined(word.epoch) then word := router[n].look[p]; endif;
  return word;
end;

function in_use(n: Node; p: Port): boolean;
var word: Look;
begin
  if !watched(n, p) | !router[n].link_up[p] then return false; endif;
  word := lookahead(n, p);
  return !isundefined(word.epoch);
end;

-- the lookahead word shows the removed node alive
function shows_alive(n: Node; p: Port): boolean;
var word: Look;
begin
  word := lookahead(n, p);
  return !isundefined(word.node_alive) & word.node_alive;
end;

-- a forwarded head carries the epoch of the lookahead word its next-hop route was made from
function head_tag(n: Node; p: Port): Epoch;
var word: Look;
begin
  word := lookahead(n, p);
  return word.epoch;
end;

-- a neighbor counts as removed in the target from its kept word, and without one from the
-- last word received, whatever its epoch
function target_removed(n: Node; p: Port): boolean;
begin
  if router[n].neighbor_removed[p] then return true; endif;
  return isundefined(router[n].kept_new[p].count) & !isundefined(router[n].last_removed[p]) &
         router[n].last_removed[p];
end;

-- alive bit of port p in the router's word of the active or the target epoch
function alive_bit(n: Node; p: Port; active_word: boolean): boolean;
begin
  if !router[n].link_up[p] then return false; endif;
  if active_word then return router[n].run_alive[p]; endif;
  return !target_removed(n, p);
end;

-- a candidate toward a neighbor dead in the route epoch counts as down
function counts_down(n: Node; p: Port): boolean;
begin
  return !alive_bit(n, p, router[n].phase != Drain);
end;

-- PN RULE
function pn_unsafe(self_removed: boolean; bad: PortFlags; s: Sub): boolean;
begin
  return !self_removed & bad[hd_port(s)] & (bad[ld_minus(s)] | bad[ld_plus(s)]);
end;

-- CENTRAL FIXPOINT
procedure fixpoint(e: Epoch; var result: LabelMap);
var
  up: array [Node] of array [Port] of boolean;
  gone: array [Node] of boolean;
  bad: PortFlags;
  changed: boolean;
  value: boolean;
begin
  for n: Node do
    gone[n] := false;
    for p: Port do up[n][p] := initially_up(n, p); endfor;
  endfor;
  for i: 0..LOG_SIZE-1 do
    if i < log_count then
      if relaxed() | not_newer(trigger_log[i].epoch, e) then
        if trigger_log[i].removal then
          gone[trigger_log[i].node] := true;
        else
          up[trigger_log[i].node][trigger_log[i].port] := trigger_log[i].up;
        endif;
      endif;
    endif;
  endfor;

  for n: Node do
    for s: Sub do result[n][s] := false; endfor;
  endfor;
  changed := true;
  while changed do
    changed := false;
    for n: Node do
      for s: Sub do
        for p: Port do
          bad[p] := has_port(n, p) & (!up[n][p] | gone[neighbor(n, p)] | result[neighbor(n, p)][s]);
        endfor;
        value := pn_unsafe(gone[n], bad, s);
        if value != result[n][s] then
          result[n][s] := value;
          changed := true;
        endif;
      endfor;
    endfor;
  endwhile;
end;

-- ROUTER HELPERS
function word_of(n: Node): Word;
var w: Word;
begin
  w.epoch := router[n].epoch;
  w.removed := router[n].removed;
  w.behind := router[n].phase != Idle & exists p: Port do router[n].link_up[p] & !isundefined(router[n].far[p]) endexists;
  w.settled := router[n].phase = Idle;
  w.node_alive := removal_run & n = near_node() & alive_bit(n, near_port(), router[n].phase = Idle);
  if router[n].phase = Idle then
    w.unsafe := router[n].act;
    w.count := DIAMETER;
  else
    w.unsafe := router[n].shadow;
    w.count := router[n].count;
  endif;
  return w;
end;

procedure mark_pending(n: Node);
begin
  for p: Port do
    if router[n].link_up[p] then router[n].pending[p] := true; endif;
  endfor;
end;


-- a neighbor as the target labels count it: faulty, or unsafe in subnetwork s. A neighbor
-- with no kept word of the target counts as safe, flagged or not.
function neighbor_bad(n: Node; p: Port; s: Sub): boolean;
begin
  if !has_port(n, p) then return false; endif;
  if !router[n].link_up[p] | target_removed(n, p) then return true; endif;
  if !isundefined(router[n].kept_new[p].count) then return router[n].kept_new[p].unsafe[s]; endif;
  return false;
end;

-- the same for the usable masks toward the port. A flagged neighbor with no kept word counts
-- with its lookahead word, and as unsafe while it has none.
function mask_bad(n: Node; p: Port; s: Sub): boolean;
var word: Look;
begin
  if neighbor_bad(n, p, s) then return true; endif;
  if !router[n].link_up[p] | !isundefined(router[n].kept_new[p].count) | !behind_out(n, p) then
    return false;
  endif;
  word := lookahead(n, p);
  if isundefined(word.epoch) then return true; endif;
  return word.unsafe[s];
end;

-- recompute own shadow labels from the kept new-epoch words
function own_labels(n: Node): Labels;
var
  bad: PortFlags;
  result: Labels;
begin
  for s: Sub do
    for p: Port do bad[p] := neighbor_bad(n, p, s); endfor;
    result[s] := pn_unsafe(router[n].removed, bad, s);
  endfor;
  return result;
end;

-- bit of port p in subnetwork s of the usable masks of the router's word of the route epoch
function usable(n: Node; p: Port; s: Sub): boolean;
begin
  if !router[n].link_up[p] then return false; endif;
  if router[n].phase = Drain then return !mask_bad(n, p, s); endif;
  if !router[n].run_alive[p] then return false; endif;
  return isundefined(router[n].kept_active[p][s]) | !router[n].kept_active[p][s];
end;

-- a change of the own labels clears the count and the round
procedure recount(n: Node);
var labels: Labels;
begin
  if router[n].phase = Idle then return; endif;
  labels := own_labels(n);
  if labels != router[n].shadow then
    router[n].shadow := labels;
    router[n].count := 0;
    for q: Port do router[n].fresh[q] := false; endfor;
    mark_pending(n);
    router[n].phase := Labeling;
  endif;
end;

procedure check_declaration(n: Node);
var
  fix: LabelMap;
  reach: array [Node] of boolean;
  grew: boolean;
begin
  -- the parts number their epochs apart, and a flagged neighbor is counted as safe until
  -- it catches up, so these runs check labels once settled
  if relaxed() then return; endif;
  fixpoint(router[n].epoch, fix);
  assert router[n].shadow = fix[n] "stable labels differ from the PN fixpoint";
  for p: Port do
    if router[n].link_up[p] & !router[n].neighbor_removed[p] then
      assert router[n].kept_new[p].unsafe = fix[neighbor(n, p)] "kept neighbor labels differ from the PN fixpoint";
    endif;
  endfor;

  -- routers joined to this one by live links
  for m: Node do reach[m] := m = n; endfor;
  grew := true;
  while grew do
    grew := false;
    for m: Node do
      for p: Port do
        if reach[m] & has_port(m, p) & router[m].link_up[p] & alive[m][p] & !reach[neighbor(m, p)] then
          reach[neighbor(m, p)] := true;
          grew := true;
        endif;
      endfor;
    endfor;
  endwhile;

  -- every joined router in a shared plane has caught up and settled
  for m: Node do
    if reach[m] & (coord_z(m) = coord_z(n) | coord_x(m) = coord_x(n)) then
      assert not_newer(router[n].epoch, router[m].epoch) "stable while a plane neighbor is still in an older epoch";
    endif;
    for s: Sub do
      if reach[m] & ((s < 2 & coord_z(m) = coord_z(n)) | (s >= 2 & coord_x(m) = coord_x(n))) then
        if router[m].epoch = router[n].epoch & router[m].phase != Idle then
          assert router[m].shadow[s] = fix[m][s] "stable while a change is still propagating";
        endif;
      endif;
    endfor;
  endfor;
end;

procedure round_check(n: Node);
var
  complete: boolean;
  next: Count;
begin
  if router[n].phase = Idle then return; endif;
  complete := true;
  next := DIAMETER;
  if router[n].count < DIAMETER then next := router[n].count + 1; endif;
  for p: Port do
    if router[n].link_up[p] & !left_out(n, p) then
      if !router[n].fresh[p] then
        complete := false;
      elsif router[n].kept_new[p].count < next then
        next := router[n].kept_new[p].count + 1;
      endif;
    endif;
  endfor;
  if !complete then return; endif;

  for p: Port do router[n].fresh[p] := false; endfor;
  router[n].flag_seen := any_behind_out(n);
  if next != router[n].count then
    router[n].count := next;
    mark_pending(n);
  endif;

  -- a router that leaves a flagged neighbor out drains, and only its run waits
  if router[n].count = DIAMETER & router[n].phase = Labeling then
    check_declaration(n);
    router[n].phase := Drain;
    router[n].parked := false;        -- re-routed with the new labels, tagged new
  endif;
end;

procedure start_epoch(n: Node; e: Epoch);
begin
  assert newer(e, router[n].epoch) "epoch went backward";
  router[n].epoch := e;
  router[n].deferred := false;
  router[n].phase := Labeling;
  router[n].old_heads := router[n].old_heads + router[n].new_heads;
  router[n].new_heads := 0;
  router[n].count := 0;
  for p: Port do
    router[n].fresh[p] := false;
    undefine router[n].kept_new[p];
    router[n].neighbor_removed[p] := false;
  endfor;
  router[n].shadow := own_labels(n);
  mark_pending(n);
  if !isundefined(diag_at) & diag_at = n then diag_old := true; endif;
end;

-- a trigger while target is seven ahead waits for the run, and the live link state
-- still reaches the labels of the target
procedure local_trigger(n: Node; p: Port; removal: boolean);
var labels: Labels;
begin
  if router[n].phase != Idle & distance(router[n].epoch, router[n].active) = HALF - 1 then
    router[n].deferred := true;
    labels := own_labels(n);
    if labels != router[n].shadow then
      router[n].shadow := labels;
      router[n].count := 0;
      router[n].phase := Labeling;
      for q: Port do router[n].fresh[q] := false; endfor;
      mark_pending(n);
    endif;
  else
    start_epoch(n, (router[n].epoch + 1) % EPOCHS);
  endif;
  assert log_count < LOG_SIZE "trigger log full";
  trigger_log[log_count].node := n;
  trigger_log[log_count].port := p;
  trigger_log[log_count].removal := removal;
  trigger_log[log_count].up := !removal & router[n].link_up[p];
  trigger_log[log_count].epoch := router[n].epoch;
  if router[n].deferred then
    trigger_log[log_count].epoch := (router[n].epoch + 1) % EPOCHS;
  endif;
  log_count := log_count + 1;
end;

procedure observe_link(n: Node; p: Port; park: boolean);
begin
  router[n].link_up[p] := alive[n][p];
  router[n].pending[p] := alive[n][p];
  router[n].neighbor_removed[p] := false;
  router[n].active_removed[p] := false;
  undefine router[n].last_removed[p];
  undefine router[n].far[p];
  undefine router[n].behind_word[p];
  undefine router[n].look[p];
  undefine router[n].recent[p];
  undefine router[n].kept_look[p];
  undefine router[n].heard[p];
  if !isundefined(wait_node) & n = wait_node & p = hold_port & !alive[n][p] then hold_fallen := true; endif;
  if !alive[n][p] then
    undefine router[n].kept_active[p];
    if park then
      assert router[n].old_heads + router[n].new_heads > 0;
      if router[n].new_heads > 0 then
        router[n].new_heads := router[n].new_heads - 1;
      else
        router[n].old_heads := router[n].old_heads - 1;
      endif;
      router[n].parked := true;
    endif;
  endif;
  local_trigger(n, p, false);
  round_check(n);
end;

procedure receive(n: Node; p: Port);
var
  w: Word;
  previous: Labels;
  labels: Labels;
  changed: boolean;
begin
  w := inbox[n][p];
  undefine inbox[n][p];
  if !router[n].link_up[p] then return; endif;   -- link controller drops it

  if router[n].removed then
    if w.settled then router[n].heard[p] := w.epoch; else undefine router[n].heard[p]; endif;
  endif;
  router[n].last_removed[p] := w.removed;

  -- a word that shows stable labels is a lookahead word whatever its epoch
  if tracked(n, p) then
    if w.count = DIAMETER then
      router[n].recent[p].epoch := w.epoch;
      router[n].recent[p].unsafe := w.unsafe;
      router[n].recent[p].removed := w.removed;
      router[n].recent[p].node_alive := w.node_alive;
      router[n].look[p] := router[n].recent[p];
    else
      undefine router[n].recent[p];
    endif;
    if w.epoch = router[n].active then router[n].kept_look[p] := router[n].recent[p]; endif;
  endif;

  if w.behind then router[n].behind_word[p] := w.epoch; else undefine router[n].behind_word[p]; endif;
  undefine router[n].far[p];
  if is_far(n, w.epoch) then
    router[n].far[p] := w.epoch;     -- kept until it can be started
    return;
  endif;
  if newer(w.epoch, router[n].epoch) then
    start_epoch(n, w.epoch);
  endif;
  if w.epoch != router[n].epoch then
    recount(n);                      -- own labels changed by a removal in the last word
    round_check(n);                  -- older word, sender catches up or is left out
    return;
  endif;

  -- a word of the active epoch that differs from the one run with starts a relabel,
  -- a port left out of the run counting as safe
  if router[n].phase = Idle then
    if isundefined(router[n].kept_active[p][0]) then
      assert relaxed() "word on a port that was down when the epoch ran";
      for s: Sub do previous[s] := false; endfor;
    else
      previous := router[n].kept_active[p];
    endif;
    if w.removed != router[n].active_removed[p] | previous != w.unsafe then
      assert relaxed() "neighbor labels changed in an epoch already run";
      router[n].kept_active[p] := w.unsafe;
      router[n].active_removed[p] := w.removed;
      start_epoch(n, (router[n].epoch + 1) % EPOCHS);
    endif;
    return;
  endif;

  changed := w.removed != router[n].neighbor_removed[p];
  router[n].neighbor_removed[p] := w.removed;

  if isundefined(router[n].kept_new[p].count) then
    for s: Sub do previous[s] := false; endfor;
  else
    previous := router[n].kept_new[p].unsafe;
  endif;
  changed := changed | previous != w.unsafe;
  router[n].kept_new[p].unsafe := w.unsafe;
  router[n].kept_new[p].count := w.count;
  router[n].kept_new[p].node_alive := w.node_alive;
  router[n].fresh[p] := true;

  labels := own_labels(n);
  changed := changed | labels != router[n].shadow;
  if changed then
    -- during a join a held trigger can change the labels of a draining epoch
    assert relaxed() | router[n].phase = Labeling "labels changed after stability was declared";
    router[n].phase := Labeling;
    router[n].shadow := labels;
    router[n].count := 0;
    for q: Port do router[n].fresh[q] := false; endfor;
    router[n].fresh[p] := true;
    mark_pending(n);
  endif;
  round_check(n);
end;

procedure run_epoch(n: Node);
begin
  assert !router[n].parked "parked head left at run";
  router[n].active := router[n].epoch;
  router[n].act := router[n].shadow;
  for p: Port do
    if isundefined(router[n].kept_new[p].count) then
      undefine router[n].kept_active[p];
    else
      router[n].kept_active[p] := router[n].kept_new[p].unsafe;
    endif;
    router[n].active_removed[p] := router[n].neighbor_removed[p];
    router[n].run_alive[p] := router[n].link_up[p] & !target_removed(n, p);

    -- a kept word that was the lookahead word in draining stays one
    if tracked(n, p) then
      undefine router[n].kept_look[p];
      if !isundefined(router[n].kept_new[p].count) then
        if router[n].kept_new[p].count + 1 >= DIAMETER then
          router[n].look[p].epoch := router[n].epoch;
          router[n].look[p].unsafe := router[n].kept_new[p].unsafe;
          router[n].look[p].removed := router[n].neighbor_removed[p];
          router[n].look[p].node_alive := router[n].kept_new[p].node_alive;
        endif;
        if router[n].kept_new[p].count = DIAMETER then router[n].kept_look[p] := router[n].look[p]; endif;
      endif;
    endif;

    -- the word changes with the settled count, and only a removed neighbor reads it
    if router[n].link_up[p] & !router[n].run_alive[p] then router[n].pending[p] := true; endif;
  endfor;
  router[n].phase := Idle;
  router[n].flag_seen := false;
  undefine router[n].shadow;
  undefine router[n].count;
  undefine router[n].fresh;
  undefine router[n].kept_new;
  if router[n].deferred then
    router[n].deferred := false;
    start_epoch(n, (router[n].epoch + 1) % EPOCHS);
  endif;
end;

-- the receiver orders the epoch a head carries against its own
procedure check_arrival(n: Node; tag: Epoch);
begin
  if router[n].complete then late_head := true; endif;
  if !not_newer(tag, router[n].epoch) then unordered_head := true; endif;
end;

procedure head_arrives(n: Node; tag: Epoch);
begin
  check_arrival(n, tag);
  if tag = router[n].epoch | newer(tag, router[n].epoch) then
    router[n].new_heads := router[n].new_heads + 1;
  elsif router[n].phase = Idle then
    router[n].new_heads := router[n].new_heads + 1;      -- re-routed locally
  else
    router[n].old_heads := router[n].old_heads + 1;
  endif;
end;

-- a far word is started once it is newer than active, and in idle it starts a step. Outside
-- idle a far word eight after the target starts target + 1 unless the target is seven ahead.
procedure look_far(n: Node);
var
  best: Epoch;
  found: boolean;
  any_far: boolean;
  any_eight: boolean;
begin
  found := false;
  any_far := false;
  any_eight := false;
  for p: Port do
    if !isundefined(router[n].far[p]) then
      if newer(router[n].far[p], router[n].epoch) & newer(router[n].far[p], router[n].active) then
        if !found | distance(router[n].far[p], router[n].active) > distance(best, router[n].active) then
          best := router[n].far[p];
        endif;
        found := true;
        undefine router[n].far[p];
      elsif is_far(n, router[n].far[p]) then
        any_far := true;
        any_eight := any_eight | distance(router[n].far[p], router[n].epoch) = HALF;
      else
        undefine router[n].far[p];
      endif;
    endif;
  endfor;
  if found then
    start_epoch(n, best);
  elsif any_far & router[n].phase = Idle then
    start_epoch(n, (router[n].active + 1) % EPOCHS);
  elsif any_eight & router[n].phase != Idle & distance(router[n].epoch, router[n].active) < HALF - 1 then
    start_epoch(n, (router[n].epoch + 1) % EPOCHS);
  endif;
end;

-- routers joined by live links
function same_part(a: Node; b: Node): boolean;
var
  reach: array [Node] of boolean;
  grew: boolean;
begin
  for m: Node do reach[m] := m = a; endfor;
  grew := true;
  while grew do
    grew := false;
    for m: Node do
      for p: Port do
        if reach[m] & has_port(m, p) & alive[m][p] & !reach[neighbor(m, p)] then
          reach[neighbor(m, p)] := true;
          grew := true;
        endif;
      endfor;
    endfor;
  endwhile;
  return reach[b];
end;

-- every router idle in the epoch of its part, with no old-epoch head
function all_settled(): boolean;
begin
  return forall a: Node do
    router[a].phase = Idle & router[a].old_heads = 0 &
    forall b: Node do router[b].active = router[a].active | (join & !same_part(a, b)) endforall
  endforall;
end;

-- once a relaxed run has settled every router runs the fixpoint of the joined mesh. A run
-- that has not settled fails the settle bound instead.
procedure check_joined();
var fix: LabelMap;
begin
  if !all_settled() then return; endif;
  fixpoint(router[0].active, fix);
  for n: Node do
    assert router[n].act = fix[n] "labels after the join differ from the PN fixpoint";
  endfor;
end;

-- a lookahead word by the first rule stays the port's lookahead word, and the last stable
-- word takes its place again when it is refreshed
procedure refresh_looks(n: Node);
var word: Look;
begin
  for p: Port do
    if tracked(n, p) & router[n].link_up[p] then
      word := kept_route_word(n, p);
      if !isundefined(word.epoch) then
        router[n].look[p] := word;
      elsif !isundefined(router[n].recent[p].epoch) then
        router[n].look[p] := router[n].recent[p];
      endif;
    endif;
  endfor;
end;

-- the head waiting for the held port leaves once the port has fallen and is in use again,
-- and the old-epoch head behind it reaches the front
procedure cross_held_port(n: Node);
var
  m: Node;
  q: Port;
begin
  m := neighbor(n, hold_port);
  q := opposite(hold_port);
  if hold_fallen & in_use(n, hold_port) & !counts_down(n, hold_port) & alive[n][hold_port] &
     router[m].link_up[q] then
    head_arrives(m, head_tag(n, hold_port));
    router[hold_node].held := false;
    undefine hold_node;
    undefine wait_node;
    undefine hold_port;
    hold_fallen := false;
  endif;
end;

-- the head for (1,1,1) is re-routed in draining or idle from the router's own word of the
-- route epoch, and again in every such cycle while its candidate is down. In the xy+
-- subnetwork it is offered x+, and y+ only when x+ is not usable, because (0,1,1) has no
-- escape in that network. With neither it is sunk.
procedure diag_step(n: Node);
var
  p: Port;
  m: Node;
begin
  if router[n].phase = Labeling then return; endif;
  if usable(n, 0, 0) then
    p := 0;
  elsif usable(n, 2, 0) then
    p := 2;
  else
    if same_part(n, diag_dest()) then lost_head := true; endif;
    undefine diag_at;
    undefine diag_old;
    return;
  endif;
  diag_old := false;

  m := neighbor(n, p);
  if in_use(n, p) & !counts_down(n, p) & alive[n][p] & router[m].link_up[opposite(p)] then
    head_arrives(m, head_tag(n, p));
    undefine diag_at;
    undefine diag_old;
  endif;
end;

-- the head bound for the removed node waits at the near router while its candidate is down,
-- and is re-routed there from the router's own word in draining or idle
procedure probe_waits(n: Node);
begin
  if router[n].phase = Labeling then return; endif;
  if probe_stale | (router[n].phase = Drain & newer(router[n].epoch, probe_tag)) |
     !in_use(n, near_port()) | counts_down(n, near_port()) then
    probe_names := alive_bit(n, near_port(), router[n].phase = Idle);
    probe_tag := route_epoch(n);
    probe_stale := false;
    if !probe_names then undefine probe_at; endif;    -- routed around it or sunk
  endif;
end;

-- removal is complete by the terms of Node removal that the model holds
function removal_complete(n: Node): boolean;
begin
  if !router[n].removed | router[n].phase != Idle | router[n].deferred then return false; endif;
  if isundefined(router[n].removal_epoch) then return false; endif;
  if !not_newer(router[n].removal_epoch, router[n].active) then return false; endif;
  if router[n].old_heads + router[n].new_heads > 0 | router[n].parked then return false; endif;
  return forall p: Port do
    router[n].link_up[p] = alive[n][p] &
    (router[n].link_up[p] -> (!isundefined(router[n].heard[p]) & router[n].heard[p] = router[n].active))
  endforall;
end;

-- the flag change is sent like any other change of the word
procedure update_flag(n: Node);
var w: Word;
begin
  w := word_of(n);
  if w.behind != router[n].flagged then
    router[n].flagged := w.behind;
    mark_pending(n);
  endif;
end;

-- CYCLE
function slow(n: Node; p: Port): boolean;   -- two-slot direction into n on port p
begin
  return latency_pattern = 1 & coord_x(n) = 0 & coord_y(n) = 0;
end;

function wants_word(n: Node; p: Port): boolean;   -- router n needs a word on port p
begin
  return router[n].phase != Idle & router[n].link_up[p] & !router[n].fresh[p];
end;

procedure send_words();
var
  m: Node;
  q: Port;
begin
  for n: Node do
    for p: Port do
      if has_port(n, p) then
        m := neighbor(n, p);
        q := opposite(p);
        if router[n].link_up[p] & alive[n][p] &
           (router[n].pending[p] | (router[m].epoch = router[n].epoch & wants_word(m, q))) then
          if slow(m, q) then
            if isundefined(wire[m][q].epoch) then
              wire[m][q] := word_of(n);
              router[n].pending[p] := false;
            endif;
          elsif isundefined(inbox[m][q].epoch) then
            inbox[m][q] := word_of(n);
            router[n].pending[p] := false;
          endif;
        endif;
      endif;
    endfor;
  endfor;
end;

-- the far end sees the change 0, 1, 4 or 12 cycles after the near end
procedure far_end(k: LinkSite; skew: Skew);
begin
  if skew = 0 then
    observe_link(neighbor(site_node(k), site_port(k)), opposite(site_port(k)), false);
  else
    late_node := neighbor(site_node(k), site_port(k));
    late_port := opposite(site_port(k));
    switch skew
      case 1: late_delay := 1;
      case 2: late_delay := 4;
      else late_delay := LATE_MAX;
    endswitch;
  endif;
end;

procedure tick();
begin
  if !isundefined(late_node) then
    if late_delay > 1 then
      late_delay := late_delay - 1;
    else
      observe_link(late_node, late_port, false);
      quiet := 0;
      undefine late_node;
      undefine late_port;
      undefine late_delay;
    endif;
  endif;

  for n: Node do
    for p: Port do
      if !isundefined(inbox[n][p].epoch) then receive(n, p); endif;
    endfor;
  endfor;

  -- an old head in a stable router is allocated within a cycle, as the
  -- old routing function is deadlock-free
  for n: Node do
    look_far(n);
  endfor;

  for n: Node do
    -- a router whose every live neighbor is left out ends a round every cycle
    if router[n].phase = Labeling &
       forall p: Port do !router[n].link_up[p] | left_out(n, p) endforall then
      round_check(n);
    endif;
    refresh_looks(n);
    recount(n);
    if !isundefined(wait_node) & wait_node = n then cross_held_port(n); endif;
    if !isundefined(probe_at) & probe_at = n & n = near_node() then probe_waits(n); endif;
    if !isundefined(diag_at) & diag_at = n then diag_step(n); endif;
    if mode = 14 & n = node_at(1, 0, 0) & router[n].phase = Drain then
      router[node_at(0, 0, 0)].held := false;      -- a head there waited for a re-route
    endif;
    if router[n].phase = Drain & router[n].old_heads > 0 then
      router[n].old_heads := router[n].old_heads - 1;
    endif;
    if router[n].phase != Idle & any_behind_out(n) then router[n].flag_seen := true; endif;
    if router[n].phase = Drain & router[n].old_heads = 0 & !holds(n) & !router[n].flag_seen &
       (isundefined(diag_at) | diag_at != n | !diag_old) then
      run_epoch(n);
    endif;
  endfor;
  if quiet < settle_bound() then
    quiet := quiet + 1;
    if relaxed() & quiet = settle_bound() & events_left = 0 then check_joined(); endif;
  endif;

  for n: Node do
    for p: Port do
      if !isundefined(wire[n][p].epoch) then
        inbox[n][p] := wire[n][p];
        undefine wire[n][p];
      endif;
    endfor;
  endfor;

  for n: Node do update_flag(n); endfor;
  send_words();

  for n: Node do
    if !router[n].complete & removal_complete(n) then router[n].complete := true; endif;
  endfor;
end;

procedure kill_link(n: Node; p: Port);
begin
  alive[n][p] := false;
  alive[neighbor(n, p)][opposite(p)] := false;
  undefine inbox[n][p];
  undefine wire[n][p];
  undefine inbox[neighbor(n, p)][opposite(p)];
  undefine wire[neighbor(n, p)][opposite(p)];
end;

procedure forward_head(n: Node; p: Port; old: boolean);
begin
  moves_left := moves_left - 1;
  if old then
    router[n].old_heads := router[n].old_heads - 1;
  else
    router[n].new_heads := router[n].new_heads - 1;
  endif;
  head_arrives(neighbor(n, p), head_tag(n, p));
end;

-- RULES
-- One firing is one clock cycle of the whole mesh: at most one outside
-- event, then every router receives, runs and sends.
rule "quiet cycle"
  true
==>
begin
  tick();
end;

ruleset k: LinkSite; skew: Skew; park: boolean do
  rule "link goes down"
    down_site(k) & (events_left = EVENTS | ((mode = 10 | mode = 14) & events_left > 0)) &
    alive[site_node(k)][site_port(k)] & isundefined(late_node) &
    router[site_node(k)].link_up[site_port(k)] &
    router[neighbor(site_node(k), site_port(k))].link_up[opposite(site_port(k))] &
    (park -> router[site_node(k)].old_heads + router[site_node(k)].new_heads > 0)
  ==>
  begin
    events_left := events_left - 1;
    quiet := 0;
    kill_link(site_node(k), site_port(k));
    observe_link(site_node(k), site_port(k), park);
    far_end(k, skew);
    tick();
  end;

  rule "link comes up"
    up_site(k) & events_left > 0 & skew < 2 & !alive[site_node(k)][site_port(k)] &
    isundefined(late_node) & !park &
    !router[site_node(k)].link_up[site_port(k)] &
    !router[neighbor(site_node(k), site_port(k))].link_up[opposite(site_port(k))]
  ==>
  begin
    events_left := events_left - 1;
    quiet := 0;
    alive[site_node(k)][site_port(k)] := true;
    alive[neighbor(site_node(k), site_port(k))][opposite(site_port(k))] := true;
    observe_link(site_node(k), site_port(k), false);
    far_end(k, skew);
    tick();
  end;
endruleset;

-- the x+ link of (0,0,0) fails after the join while one of its ends is seven ahead
ruleset skew: 0..1 do
  rule "link fails during the join"
    join_fault & events_left = 0 & isundefined(late_node) & alive[site_node(4)][site_port(4)] &
    router[site_node(4)].link_up[site_port(4)] &
    (distance(router[site_node(4)].epoch, router[site_node(4)].active) = HALF - 1 |
     distance(router[neighbor(site_node(4), site_port(4))].epoch,
              router[neighbor(site_node(4), site_port(4))].active) = HALF - 1)
  ==>
  begin
    join_fault := false;
    quiet := 0;
    kill_link(site_node(4), site_port(4));
    observe_link(site_node(4), site_port(4), false);
    far_end(4, skew);
    tick();
  end;
endruleset;

ruleset n: Node do
  rule "node removal"
    mode = 0 & events_left = EVENTS & removal_site(n) & !router[n].removed
  ==>
  begin
    events_left := events_left - 1;
    quiet := 0;
    router[n].removed := true;
    local_trigger(n, 0, true);
    router[n].removal_epoch := router[n].epoch;
    tick();
  end;

  rule "old head leaves"
    router[n].old_heads > 0 & router[n].phase = Labeling
  ==>
  begin
    router[n].old_heads := router[n].old_heads - 1;
    tick();
  end;
endruleset;

rule "adjacent nodes removed in one cycle"
  mode = 0 & events_left = EVENTS & !router[node_at(0, 0, 1)].removed & !router[node_at(0, 1, 1)].removed
==>
begin
  events_left := events_left - 1;
  quiet := 0;
  router[node_at(0, 0, 1)].removed := true;
  local_trigger(node_at(0, 0, 1), 0, true);
  router[node_at(0, 0, 1)].removal_epoch := router[node_at(0, 0, 1)].epoch;
  router[node_at(0, 1, 1)].removed := true;
  local_trigger(node_at(0, 1, 1), 0, true);
  router[node_at(0, 1, 1)].removal_epoch := router[node_at(0, 1, 1)].epoch;
  tick();
end;

ruleset n: Node; p: Port; old: boolean do
  rule "head forwarded"
    moves_left > 0 & has_port(n, p) &
    (old -> router[n].old_heads > 0) & (!old -> router[n].new_heads > 0) &
    in_use(n, p) & !counts_down(n, p) & alive[n][p] & router[neighbor(n, p)].link_up[opposite(p)] &
    router[neighbor(n, p)].old_heads + router[neighbor(n, p)].new_heads < MAX_HEADS - 1
  ==>
  begin
    forward_head(n, p, old);
    tick();
  end;
endruleset;

-- the held drains end, as when the worm ahead of the old-epoch head leaves
rule "held drain ends"
  (mode = 10 | mode = 12) & events_left > 0 & exists n: Node do holds(n) endexists
==>
begin
  events_left := events_left - 1;
  quiet := 0;
  for n: Node do router[n].held := false; endfor;
  tick();
end;

-- a head for (1,1,1) routed from the word of (0,0,1) of the epoch before its active one
-- reaches (0,0,1), in any cycle
rule "head for the far corner arrives"
  mode = 12 & !diag_sent
==>
begin
  diag_sent := true;
  diag_at := diag_router();
  diag_old := true;
  check_arrival(diag_router(), (START_EPOCH + 6) % EPOCHS);
  tick();
end;

-- the upstream router routes a head for the removed node from a lookahead word of the near
-- router that shows it alive, and sends it later
rule "head routed toward the removed node"
  removal_run & !probe_sent & in_use(upstream_node(), upstream_port()) &
  !counts_down(upstream_node(), upstream_port()) &
  shows_alive(upstream_node(), upstream_port())
==>
begin
  probe_sent := true;
  probe_at := upstream_node();
  probe_tag := head_tag(upstream_node(), upstream_port());
  probe_names := true;
  probe_stale := false;
  tick();
end;

rule "head sent to the near router"
  !isundefined(probe_at) & probe_at = upstream_node() &
  in_use(upstream_node(), upstream_port()) & !counts_down(upstream_node(), upstream_port()) &
  router[near_node()].link_up[opposite(upstream_port())]
==>
begin
  check_arrival(near_node(), probe_tag);
  probe_at := near_node();
  probe_stale := newer(router[near_node()].active, probe_tag);
  tick();
end;

rule "head sent into the removed node"
  !isundefined(probe_at) & probe_at = near_node() & probe_names & !probe_stale &
  in_use(near_node(), near_port()) & !counts_down(near_node(), near_port()) &
  router[removed_node()].link_up[opposite(near_port())]
==>
begin
  check_arrival(removed_node(), head_tag(near_node(), near_port()));
  undefine probe_at;                              -- ejected there
  tick();
end;

-- START
-- mode 0 is the fault run. Modes 1 to 4 cut z = 0 off with its epoch 8 or 9
-- after the rest (1, 2) or before it (3, 4), and the link back is the one event.
-- Mode 5 is mode 2 with a link of the losing part failing during the join.
-- Mode 6 starts (0,1,1) labeling 7 epochs ahead of its active one while the rest runs
-- the epoch before, with a head waiting for its z+ port until that port has fallen and
-- is in use again, and an old-epoch head behind it holding the drain.
-- The fault and the link back up are the two events, on that port.
-- Mode 7 is mode 1 with the drain of (0,0,0) held in the same way on its seam port.
-- Modes 8 and 9 are mode 6 with the rest running the epoch five or six after the target
-- of (0,1,1).
-- Mode 10 starts (1,1,2) draining 7 epochs ahead with its removal command set and its drain
-- held, while the rest has run that target with it removed. The fault of the x+ link of
-- (0,0,1) and the end of the hold are the two events.
-- Mode 11 cuts z = 0 off two epochs behind the rest, with (0,0,0) draining 7 epochs ahead
-- of its active one. Its drain is held until a head at (0,0,1) has crossed the seam link
-- into it. The seam link and the link from (1,0,0) to (1,0,1) come up, in either order.
-- Mode 12 starts (1,0,1) and (0,1,1) draining 7 epochs ahead with their drains held, while
-- the rest has run that target. The link from (0,0,1) to (0,0,2) comes up and the holds end,
-- in either order, and a head for (1,1,1) that needs a re-route reaches (0,0,1).
-- Mode 13 is mode 1 with (0,0,0) removed, its removal complete in the z = 0 layer, and a
-- head routed toward it from (1,0,1) over (0,0,1).
-- Mode 14 starts (0,0,0) draining 6 epochs ahead with its drain held until (1,0,0) drains,
-- while the rest has run that target. Its z+ link falls, which makes it unsafe in zy+,
-- and then the z+ link of (1,0,0), so (1,0,0) leaves it out as flagged.
procedure start_run(pattern: 0..1; start_mode: Mode);
var
  fix: LabelMap;
  r: Node;
  m: Node;
  w: Word;
begin
  mode := start_mode;
  switch mode
    case 1, 2, 3, 4, 5, 7, 11, 13: join := true;
    else join := false;
  endswitch;
  switch mode
    case 6, 8, 9, 10, 12, 14: ahead_run := true;
    else ahead_run := false;
  endswitch;
  removal_run := mode = 10 | mode = 13;
  join_fault := mode = 5;
  latency_pattern := pattern;
  if mode >= 10 then latency_pattern := 0; endif;
  undefine wire;
  undefine late_node;
  undefine late_port;
  undefine late_delay;
  if join & mode != 11 then events_left := 1; else events_left := EVENTS; endif;
  quiet := settle_bound();
  if mode <= 5 | mode = 7 then moves_left := MOVES; else moves_left := 0; endif;
  undefine hold_node;
  undefine wait_node;
  undefine hold_port;
  hold_fallen := false;
  undefine probe_at;
  undefine probe_tag;
  undefine probe_names;
  undefine probe_stale;
  probe_sent := false;
  undefine diag_at;
  undefine diag_old;
  diag_sent := false;
  late_head := false;
  unordered_head := false;
  lost_head := false;
  log_count := 0;
  undefine trigger_log;
  if removal_run then
    trigger_log[0].node := removed_node();
    trigger_log[0].port := 0;
    trigger_log[0].removal := true;
    trigger_log[0].up := false;
    trigger_log[0].epoch := (START_EPOCH + 7) % EPOCHS;
    if mode = 13 then trigger_log[0].epoch := (START_EPOCH + 8) % EPOCHS; endif;
    log_count := 1;
  endif;
  undefine inbox;
  fixpoint(START_EPOCH, fix);
  for n: Node do
    for p: Port do
      alive[n][p] := initially_up(n, p);
    endfor;
  endfor;
  for n: Node do
    router[n].epoch := START_EPOCH;
    switch mode
      case 1, 7, 13: if coord_z(n) = 0 then router[n].epoch := (START_EPOCH + 8) % EPOCHS; endif;
      case 2, 5: if coord_z(n) = 0 then router[n].epoch := (START_EPOCH + 9) % EPOCHS; endif;
      case 3: if coord_z(n) != 0 then router[n].epoch := (START_EPOCH + 8) % EPOCHS; endif;
      case 4: if coord_z(n) != 0 then router[n].epoch := (START_EPOCH + 9) % EPOCHS; endif;
      case 6: router[n].epoch := (START_EPOCH + 6) % EPOCHS;
      case 8: router[n].epoch := (START_EPOCH + 12) % EPOCHS;
      case 9: router[n].epoch := (START_EPOCH + 13) % EPOCHS;
      case 10, 12, 14: router[n].epoch := (START_EPOCH + 7) % EPOCHS;
      case 11: if coord_z(n) = 0 then router[n].epoch := (START_EPOCH + 14) % EPOCHS; endif;
    endswitch;
    router[n].active := router[n].epoch;
    undefine router[n].far;
    router[n].phase := Idle;
    router[n].removed := removal_run & n = removed_node();
    router[n].act := fix[n];
    undefine router[n].shadow;
    undefine router[n].count;
    undefine router[n].fresh;
    undefine router[n].kept_new;
    undefine router[n].look;
    undefine router[n].recent;
    undefine router[n].kept_look;
    undefine router[n].last_removed;
    undefine router[n].heard;
    undefine router[n].removal_epoch;
    router[n].complete := false;
    for p: Port do
      router[n].link_up[p] := alive[n][p];
      router[n].pending[p] := false;
      router[n].neighbor_removed[p] := false;
      router[n].active_removed[p] := removal_run & alive[n][p] & neighbor(n, p) = removed_node();
      router[n].run_alive[p] := alive[n][p] & !router[n].active_removed[p];
      if alive[n][p] then
        router[n].kept_active[p] := fix[neighbor(n, p)];
      else
        undefine router[n].kept_active[p];
      endif;
    endfor;
    router[n].old_heads := 0;
    router[n].new_heads := 0;
    router[n].parked := false;
    router[n].held := false;
    router[n].deferred := false;
    undefine router[n].behind_word;
    router[n].flagged := false;
    router[n].flag_seen := false;
  endfor;

  switch mode
    case 10:
      -- the target was labeled with the removal set, and the rest has run it
      r := removed_node();
      router[r].active := START_EPOCH;
      router[r].removal_epoch := router[r].epoch;
      router[r].phase := Drain;
      router[r].count := DIAMETER;
      for p: Port do
        router[r].fresh[p] := false;
        if alive[r][p] then
          router[r].kept_new[p].unsafe := fix[neighbor(r, p)];
          router[r].kept_new[p].count := DIAMETER;
          router[r].kept_new[p].node_alive := false;
        endif;
      endfor;
      router[r].shadow := own_labels(r);
      router[r].held := true;

      -- a head for it routed before the removal from a word of the near router
      probe_sent := true;
      probe_at := upstream_node();
      probe_tag := (START_EPOCH + 6) % EPOCHS;
      probe_names := true;
      probe_stale := false;
    case 6, 8, 9:
      -- the six epochs before were drained here and run by the rest, and the seventh starts
      r := node_at(0, 1, 1);
      router[r].active := START_EPOCH;
      router[r].epoch := (START_EPOCH + 6) % EPOCHS;
      start_epoch(r, (START_EPOCH + 7) % EPOCHS);
      router[r].held := true;
      hold_node := r;
      wait_node := r;
      hold_port := 4;
    case 11:
      -- the seven epochs before were drained here and run by the rest of the layer
      r := node_at(0, 0, 0);
      router[r].active := (START_EPOCH + 7) % EPOCHS;
      router[r].phase := Drain;
      router[r].count := DIAMETER;
      for p: Port do
        router[r].fresh[p] := false;
        if alive[r][p] then
          router[r].kept_new[p].unsafe := fix[neighbor(r, p)];
          router[r].kept_new[p].count := DIAMETER;
          router[r].kept_new[p].node_alive := false;
        endif;
      endfor;
      router[r].shadow := own_labels(r);
      router[r].held := true;
      hold_node := r;
      wait_node := node_at(0, 0, 1);
      hold_port := 5;
      hold_fallen := true;
    case 12:
      for n: Node do
        if n = node_at(1, 0, 1) | n = node_at(0, 1, 1) then
          router[n].active := START_EPOCH;
          router[n].phase := Drain;
          router[n].count := DIAMETER;
          for p: Port do
            router[n].fresh[p] := false;
            if alive[n][p] then
              router[n].kept_new[p].unsafe := fix[neighbor(n, p)];
              router[n].kept_new[p].count := DIAMETER;
              router[n].kept_new[p].node_alive := false;
            endif;
          endfor;
          router[n].shadow := own_labels(n);
          router[n].held := true;
        endif;
      endfor;
    case 14:
      r := node_at(0, 0, 0);
      router[r].active := (START_EPOCH + 1) % EPOCHS;
      router[r].phase := Drain;
      router[r].count := DIAMETER;
      for p: Port do
        router[r].fresh[p] := false;
        if alive[r][p] then
          router[r].kept_new[p].unsafe := fix[neighbor(r, p)];
          router[r].kept_new[p].count := DIAMETER;
          router[r].kept_new[p].node_alive := false;
        endif;
      endfor;
      router[r].shadow := own_labels(r);
      router[r].held := true;
    case 13:
      -- the removal completed while the layer was cut off
      r := removed_node();
      router[r].removal_epoch := router[r].active;
      for p: Port do
        if alive[r][p] then router[r].heard[p] := router[r].active; endif;
      endfor;
      router[r].complete := true;
    case 0, 1, 2, 3, 4, 5, 7:
      router[node_at(0, 0, 1)].new_heads := 1;
      router[node_at(0, 1, 1)].new_heads := 1;
  endswitch;
  if mode = 7 then
    r := node_at(0, 0, 0);
    router[r].held := true;
    hold_node := r;
    wait_node := r;
    hold_port := 4;
    hold_fallen := true;
  endif;

  -- words last received on each live port, and the lookahead words taken from them
  for n: Node do
    for p: Port do
      if alive[n][p] then
        m := neighbor(n, p);
        w := word_of(m);
        router[n].last_removed[p] := w.removed;
        if tracked(n, p) then
          if w.count = DIAMETER then
            router[n].recent[p].epoch := w.epoch;
            router[n].recent[p].unsafe := w.unsafe;
            router[n].recent[p].removed := w.removed;
            router[n].recent[p].node_alive := w.node_alive;
          endif;
          router[n].kept_look[p].epoch := router[n].active;
          router[n].kept_look[p].unsafe := fix[m];
          router[n].kept_look[p].removed := router[n].active_removed[p];
          router[n].kept_look[p].node_alive := false;      -- the removed node is dead in that epoch
          router[n].look[p] := kept_route_word(n, p);
          if isundefined(router[n].look[p].epoch) then router[n].look[p] := router[n].kept_look[p]; endif;
        endif;
      endif;
    endfor;
  endfor;
end;

ruleset pattern: 0..1; start_mode: FIRST_MODE..LAST_MODE do
startstate
begin
  start_run(pattern, start_mode);
end;
endruleset;

-- PROPERTIES
invariant "no old-epoch head after the epoch ran"
  forall n: Node do
    router[n].phase = Idle ->
      (router[n].old_heads = 0 & !router[n].parked & (isundefined(diag_at) | diag_at != n | !diag_old))
  endforall;

invariant "epochs stay comparable"
  forall a: Node do forall b: Node do
    (relaxed() | distance(router[a].epoch, router[b].epoch) != HALF) &
    not_newer(router[a].active, router[a].epoch)
  endforall endforall;

invariant "every router runs the newest epoch within the settle bound"
  quiet = settle_bound() & (relaxed() -> events_left = 0) -> all_settled();

invariant "every head arrives with an epoch of the receiver's own"
  !unordered_head;

invariant "no head enters a removed node after its removal is complete"
  !late_head;

invariant "no head for a reachable node is sunk"
  !lost_head;

invariant "a removed node is dead in its neighbors' words of the route epoch once its removal is complete"
  forall n: Node do forall p: Port do
    (router[n].complete & has_port(n, p)) ->
      !alive_bit(neighbor(n, p), opposite(p), router[neighbor(n, p)].phase != Drain)
  endforall endforall;
