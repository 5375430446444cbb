-- CONSTANTS
const
  PORTS: 2;             -- corner router: ld+ and hd+ of one subnetwork
  DIAMETER: 2;
  EPOCHS: 16;           -- 4-bit epoch
  HALF: 8;
  START_EPOCH: 14;      -- wraps during the run
  TRIGGERS: 2;          -- local link changes
  ADVANCES: 2;          -- neighbor epoch changes

-- TYPES
type
  Port: 0..PORTS-1;     -- 0 is ld+, 1 is hd+
  Bank: 0..1;
  Epoch: 0..EPOCHS-1;
  Count: 0..DIAMETER;
  Phase: enum { Idle, Labeling, Drain };
  Action: enum { Quiet, Resend, MarkUnsafe, Advance };

  Word: record
    epoch: Epoch;
    unsafe: boolean;
    count: Count;
  end;

  Entry: record         -- one kept neighbor word
    epoch: Epoch;
    unsafe: boolean;
    count: Count;
  end;

  -- logical view, compared against the reference
  View: record
    epoch: Epoch;
    active: Epoch;
    phase: Phase;
    shadow: boolean;
    act: boolean;
    count: Count;
    fresh: array [Port] of boolean;
    link_up: array [Port] of boolean;
    kept_new: array [Port] of Entry;
    kept_active: array [Port] of Entry;
  end;

  -- physical tables
  Tables: record
    epoch: Epoch;
    active: Epoch;
    phase: Phase;
    shadow: boolean;
    act: boolean;
    count: Count;
    fresh: array [Port] of boolean;
    link_up: array [Port] of boolean;
    active_bank: Bank;
    kept: array [Bank] of array [Port] of Entry;
  end;

  -- stage 2 register: scalars in full, kept entries as writes
  WriteBack: record
    epoch: Epoch;
    active: Epoch;
    phase: Phase;
    shadow: boolean;
    act: boolean;
    count: Count;
    fresh: array [Port] of boolean;
    link_up: array [Port] of boolean;
    active_bank: Bank;
    wipe: boolean;                    -- flash clear of the new bank
    wipe_bank: Bank;
    write_enable: array [Bank] of array [Port] of boolean;
    write_entry: array [Bank] of array [Port] of Entry;
  end;

  Inputs: record
    word_valid: array [Port] of boolean;
    word: array [Port] of Word;
    link_change: array [Port] of boolean;
    drained: boolean;   -- drain count is zero
  end;

  Neighbor: record
    epoch: Epoch;
    unsafe: boolean;
  end;

-- STATE
var
  table: Tables;
  write_valid: boolean;          -- stage 2 holds a result
  write_data: WriteBack;
  write_inputs: Inputs;          -- the bundle behind that result
  reference: View;
  neighbor: array [Port] of Neighbor;
  link: array [Port] of boolean; -- physical link state
  triggers_left: 0..TRIGGERS;
  advances_left: 0..ADVANCES;

-- EPOCH ARITHMETIC
function newer(a: Epoch; b: Epoch): boolean;
var d: 0..EPOCHS-1;
begin
  d := (a + EPOCHS - b) % EPOCHS;
  return d > 0 & d < HALF;
end;

-- PN RULE, CORNER NODE
function pn_unsafe(up: array [Port] of boolean; kept: array [Port] of Entry; e: Epoch): boolean;
var bad: array [Port] of boolean;
begin
  for p: Port do
    if !up[p] then
      bad[p] := true;
    elsif isundefined(kept[p].epoch) then
      bad[p] := false;
    else
      assert kept[p].epoch = e "label read from a word of another epoch";
      bad[p] := kept[p].unsafe;
    endif;
  endfor;
  return bad[0] & bad[1];
end;

-- ONE BUNDLE, ATOMIC
-- Used by the reference and by stage 1. Order inside a cycle: link changes,
-- words in port order, round end, run.
procedure step(var v: View; bundle: Inputs);
var
  changed: boolean;
  trigger: boolean;
  complete: boolean;
  next: Count;
  labels: boolean;
begin
  -- link changes
  trigger := false;
  for p: Port do
    if bundle.link_change[p] then
      v.link_up[p] := !v.link_up[p];
      undefine v.kept_active[p];
      trigger := true;
    endif;
  endfor;
  if trigger then
    v.epoch := (v.epoch + 1) % EPOCHS;
    v.phase := Labeling;
    v.count := 0;
    for p: Port do v.fresh[p] := false; endfor;
    undefine v.kept_new;
    v.shadow := pn_unsafe(v.link_up, v.kept_new, v.epoch);
  endif;

  -- neighbor words
  for p: Port do
    if bundle.word_valid[p] & v.link_up[p] then
      assert (bundle.word[p].epoch + EPOCHS - v.epoch) % EPOCHS != HALF "epoch too far apart to compare";
      if newer(bundle.word[p].epoch, v.epoch) then
        assert v.phase = Idle | v.epoch != bundle.word[p].epoch "epoch went backward";
        v.epoch := bundle.word[p].epoch;
        v.phase := Labeling;
        v.count := 0;
        for q: Port do v.fresh[q] := false; endfor;
        undefine v.kept_new;
        v.shadow := pn_unsafe(v.link_up, v.kept_new, v.epoch);
      endif;
      if bundle.word[p].epoch = v.epoch & v.phase != Idle then
        changed := isundefined(v.kept_new[p].epoch) & bundle.word[p].unsafe |
                   !isundefined(v.kept_new[p].epoch) & v.kept_new[p].unsafe != bundle.word[p].unsafe;
        v.kept_new[p].epoch := bundle.word[p].epoch;
        v.kept_new[p].unsafe := bundle.word[p].unsafe;
        v.kept_new[p].count := bundle.word[p].count;
        v.fresh[p] := true;
        labels := pn_unsafe(v.link_up, v.kept_new, v.epoch);
        if changed | labels != v.shadow then
          v.shadow := labels;
          v.count := 0;
          if v.phase = Drain then v.phase := Labeling; endif;
          for q: Port do v.fresh[q] := q = p; endfor;
        endif;
      elsif bundle.word[p].epoch = v.active then
        v.kept_active[p].epoch := bundle.word[p].epoch;
        v.kept_active[p].unsafe := bundle.word[p].unsafe;
        v.kept_active[p].count := bundle.word[p].count;
      endif;
    endif;
  endfor;

  -- round end
  if v.phase != Idle then
    complete := true;
    if v.count < DIAMETER then next := v.count + 1; else next := DIAMETER; endif;
    for p: Port do
      if v.link_up[p] then
        if !v.fresh[p] then
          complete := false;
        elsif v.kept_new[p].count < next then
          next := v.kept_new[p].count + 1;
        endif;
      endif;
    endfor;
    if complete then
      for p: Port do v.fresh[p] := false; endfor;
      v.count := next;
      if v.count = DIAMETER & v.phase = Labeling then v.phase := Drain; endif;
    endif;
  endif;

  -- run the new epoch
  if v.phase = Drain & bundle.drained then
    v.phase := Idle;
    v.active := v.epoch;
    v.act := v.shadow;
    v.kept_active := v.kept_new;
    undefine v.kept_new;
    v.shadow := false;
    v.count := 0;
    for p: Port do v.fresh[p] := false; endfor;
  endif;
end;

-- TABLES AS SEEN BY LOGIC
function view_of(t: Tables): View;
var v: View;
begin
  v.epoch := t.epoch;
  v.active := t.active;
  v.phase := t.phase;
  v.shadow := t.shadow;
  v.act := t.act;
  v.count := t.count;
  v.fresh := t.fresh;
  v.link_up := t.link_up;
  undefine v.kept_new;
  undefine v.kept_active;
  for p: Port do
    -- each bank entry is tagged with its epoch, so the bank follows from the tag
    if !isundefined(t.kept[t.active_bank][p].epoch) then
      if t.kept[t.active_bank][p].epoch = t.active then
        v.kept_active[p] := t.kept[t.active_bank][p];
      endif;
    endif;
    if t.phase != Idle & !isundefined(t.kept[1 - t.active_bank][p].epoch) then
      if t.kept[1 - t.active_bank][p].epoch = t.epoch then
        v.kept_new[p] := t.kept[1 - t.active_bank][p];
      endif;
    endif;
  endfor;
  return v;
end;

function tables_of(v: View; bank: Bank): Tables;
var t: Tables;
begin
  t.epoch := v.epoch;
  t.active := v.active;
  t.phase := v.phase;
  t.shadow := v.shadow;
  t.act := v.act;
  t.count := v.count;
  t.fresh := v.fresh;
  t.link_up := v.link_up;
  t.active_bank := bank;
  undefine t.kept;
  for p: Port do
    if !isundefined(v.kept_active[p].epoch) then t.kept[bank][p] := v.kept_active[p]; endif;
    if !isundefined(v.kept_new[p].epoch) then t.kept[1 - bank][p] := v.kept_new[p]; endif;
  endfor;
  return t;
end;

-- RULES
-- One rule firing is one clock cycle. Stage 2 writes the result of the
-- previous bundle while stage 1 reads and computes the bundle sampled now.
ruleset a0: Action; c0: 0..1; a1: Action; c1: 0..1; change0: boolean; change1: boolean; drained: boolean do
  rule "cycle"
    (a0 = Quiet -> c0 = 0) & (a1 = Quiet -> c1 = 0) &
    (a0 = MarkUnsafe -> !neighbor[0].unsafe) & (a1 = MarkUnsafe -> !neighbor[1].unsafe) &
    (a0 = Advance -> neighbor[0].epoch = reference.epoch) &
    (a1 = Advance -> neighbor[1].epoch = reference.epoch) &
    (a0 = Advance -> a1 != Advance) &
    ((a0 = Advance | a1 = Advance) -> advances_left > 0) &
    ((change0 | change1) -> triggers_left > 0) &
    !(change0 & change1)
  ==>
  var
    bundle: Inputs;
    operand: Tables;
    v: View;
    bank: Bank;
    target: Tables;
    result: WriteBack;
    current: Entry;
  begin
    -- environment for this cycle
    for p: Port do
      bundle.link_change[p] := false;
      bundle.word_valid[p] := false;
      undefine bundle.word[p];
    endfor;
    bundle.drained := drained;
    if change0 then bundle.link_change[0] := true; link[0] := !link[0]; triggers_left := triggers_left - 1; endif;
    if change1 then bundle.link_change[1] := true; link[1] := !link[1]; triggers_left := triggers_left - 1; endif;
    for p: Port do
      switch (p = 0 ? a0 : a1)
        case Quiet:
        case Resend:
          bundle.word_valid[p] := true;
        case MarkUnsafe:
          neighbor[p].unsafe := true;
          bundle.word_valid[p] := true;
        case Advance:
          advances_left := advances_left - 1;
          neighbor[p].epoch := (neighbor[p].epoch + 1) % EPOCHS;
          neighbor[p].unsafe := false;
          bundle.word_valid[p] := true;
      endswitch;
      if bundle.word_valid[p] then
        bundle.word[p].epoch := neighbor[p].epoch;
        bundle.word[p].unsafe := neighbor[p].unsafe;
        bundle.word[p].count := (p = 0 ? c0 : c1) * DIAMETER;   -- counts 0 and full only
        if !link[p] then bundle.word_valid[p] := false; undefine bundle.word[p]; endif;
      endif;
    endfor;

    -- stage 1 operands, with the stage 2 result bypassed
    operand := table;
    if write_valid then
      operand.epoch := write_data.epoch;
      operand.active := write_data.active;
      operand.phase := write_data.phase;
      operand.shadow := write_data.shadow;
      operand.act := write_data.act;
      operand.count := write_data.count;
      operand.fresh := write_data.fresh;
      operand.link_up := write_data.link_up;
      operand.active_bank := write_data.active_bank;
      for b: Bank do
        for p: Port do
          if write_data.write_enable[b][p] then
            operand.kept[b][p] := write_data.write_entry[b][p];
          elsif write_data.wipe & write_data.wipe_bank = b then
            undefine operand.kept[b][p];
          endif;
        endfor;
      endfor;
    endif;

    -- stage 1 compute
    v := view_of(operand);
    step(v, bundle);
    bank := operand.active_bank;
    if operand.phase != Idle & v.phase = Idle then bank := 1 - bank; endif;
    target := tables_of(v, bank);
    result.epoch := v.epoch;
    result.active := v.active;
    result.phase := v.phase;
    result.shadow := v.shadow;
    result.act := v.act;
    result.count := v.count;
    result.fresh := v.fresh;
    result.link_up := v.link_up;
    result.active_bank := bank;
    result.wipe := v.epoch != operand.epoch;
    result.wipe_bank := 1 - bank;
    if !result.wipe then undefine result.wipe_bank; endif;
    for b: Bank do
      for p: Port do
        result.write_enable[b][p] := false;
        undefine result.write_entry[b][p];
        if result.wipe & b = result.wipe_bank then
          undefine current;
        else
          current := operand.kept[b][p];
        endif;
        if !isundefined(target.kept[b][p].epoch) then
          if isundefined(current.epoch) then
            result.write_enable[b][p] := true;
          elsif current != target.kept[b][p] then
            result.write_enable[b][p] := true;
          endif;
          if result.write_enable[b][p] then
            result.write_entry[b][p] := target.kept[b][p];
          endif;
        elsif !isundefined(current.epoch) & (b = bank) then
          -- active-bank entry dropped when its link went down
          result.write_enable[b][p] := true;
        endif;
      endfor;
    endfor;

    -- stage 2 write and reference check
    if write_valid then
      table.epoch := write_data.epoch;
      table.active := write_data.active;
      table.phase := write_data.phase;
      table.shadow := write_data.shadow;
      table.act := write_data.act;
      table.count := write_data.count;
      table.fresh := write_data.fresh;
      table.link_up := write_data.link_up;
      table.active_bank := write_data.active_bank;
      if write_data.wipe then undefine table.kept[write_data.wipe_bank]; endif;
      for b: Bank do
        for p: Port do
          if write_data.write_enable[b][p] then
            table.kept[b][p] := write_data.write_entry[b][p];
          endif;
        endfor;
      endfor;
      step(reference, write_inputs);
      assert view_of(table) = reference "pipeline tables differ from the reference";
    endif;

    write_valid := true;
    write_data := result;
    write_inputs := bundle;
  end;
endruleset;

-- START
startstate
begin
  triggers_left := TRIGGERS;
  advances_left := ADVANCES;
  for p: Port do
    link[p] := true;
    neighbor[p].epoch := START_EPOCH;
    neighbor[p].unsafe := false;
  endfor;

  reference.epoch := START_EPOCH;
  reference.active := START_EPOCH;
  reference.phase := Idle;
  reference.act := false;
  reference.shadow := false;
  reference.count := 0;
  for p: Port do reference.fresh[p] := false; endfor;
  undefine reference.kept_new;
  for p: Port do
    reference.link_up[p] := true;
    reference.kept_active[p].epoch := START_EPOCH;
    reference.kept_active[p].unsafe := false;
    reference.kept_active[p].count := DIAMETER;
  endfor;

  table := tables_of(reference, 0);
  write_valid := false;
  undefine write_data;
  undefine write_inputs;
end;

-- PROPERTIES
invariant "active epoch not newer than the newest"
  reference.active = reference.epoch | newer(reference.epoch, reference.active);
