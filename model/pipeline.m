-- Flufftail-AMO execute pipeline, one rule firing per clock cycle

const
  LINES: 2;
  BANKS: 1;
  TRACKERS: 3;

  -- Ops waiting or in flight, accumulate adds included. Five hold adds n to
  -- n+4, or three long ops in flight beside an older add and a short op.
  OPS_LIMIT: 5;
  GROUPS: 2;
  INT_DEPTH: 3;
  FP_DEPTH: 6;

  -- Every op adds one to its byte group, so a lost or repeated update flips
  -- the value
  VALUES: 2;

  -- Rules under test, each set false (or FP_GAP lowered) to reproduce its
  -- counterexample
  FP_GAP: 4;
  RD_TAKES_WB: true;
  EX_FORWARD: true;
  F1_TAKES_LANDED: true;
  WB_RESERVE: true;
  ORDERED_WB_RULE: true;
  BUSY_COUNTS_ISSUE: true;
  BANK_BLOCK: true;
  INT_BEHIND_FP_ANY_BYTES: true;
  INT_WAIT_STOPS_FP: true;
  SHORT_TURN: true;
  ACC_HOLDS_OTHERS: true;

  -- Accumulate manager rules under test. The manager takes the stop from a
  -- register of its own, its release hold covers a pending request of the
  -- trackers, and a drain is decided only with no add of its line in RD.
  -- Its holds are registered from the state before the action of their
  -- cycle, and a victim is drained only once its line is held. The pick
  -- registers the request of the line and grants it in the next cycle.
  STOP_REGISTERED: true;
  HOLD_COVERS_REQUEST: true;
  DRAIN_AFTER_RD: true;
  HOLD_BEFORE_ACTION: true;
  VICTIM_WAITS_HOLD: true;
  PICK_REGISTERED: true;

  -- Accumulate adds of one line go round this many partials. Below four,
  -- an add meets the last add of its partial before that one's F4.
  PARTIALS: 4;

  -- Longest run of cycles from a short op's first stall for its WB slot
  -- until a short op issues
  WAIT_BOUND: 3;

  -- Longest run of cycles in which work is held up and nothing moves. The
  -- rules hold work for six cycles at most, so only a deadlock reaches it.
  STALL_BOUND: 12;

  -- Manager frames by cycles after their decision. An open frame lets adds
  -- issue from OPEN_READY and ends at OPEN_END. A combine of one half
  -- issues its first inner pass at FRAME_LEAD and ends at COMBINE_END, the
  -- cycle after the WB of its outer pass.
  FRAME_LEAD: 2;
  OPEN_READY: 7;
  OPEN_END: 10;
  COMBINE_END: 14;

type
  -- Line l sits in slot l, which is in bank l mod BANKS. One bank makes the
  -- two slots share their RAM ports.
  line_t: 0..LINES-1;
  bank_t: 0..BANKS-1;
  group_t: 0..GROUPS-1;
  value_t: 0..VALUES-1;
  image_t: array [group_t] of value_t;
  age_t: 1..FP_DEPTH;
  partial_t: 0..3;
  seq_t: 0..OPS_LIMIT;
  class_t: enum { OP_INT, OP_FP, OP_ACC };

  -- before is the line as a sequential replay in acceptance order shows it
  -- to the op, so it is also the fetch data the op must return. An
  -- accumulate add leaves the line image alone and uses the partial fields
  -- instead, which it takes at issue because a drain restarts the turn.
  -- seq counts the older ops of its line not yet committed.
  op_t: record
    valid: boolean;
    class: class_t;
    line: line_t;
    group: group_t;
    ordered: boolean;
    order_seq: value_t;
    seq: seq_t;
    before: image_t;
    data: image_t;
    partial: partial_t;
    partial_before: value_t;
    partial_data: value_t;
  end;

  slot_state_t: enum { SLOT_OPEN, SLOT_STOPPED, SLOT_READ, SLOT_RELEASED };

  -- Accumulate slot bound to line 0, ACC_FREE when the line is not in
  -- accumulate mode
  acc_state_t: enum { ACC_FREE, ACC_OPEN, ACC_RUN, ACC_COMBINE };
  prep_t: enum { PREP_NONE, PREP_OPEN, PREP_DRAIN };
  action_t: enum { ACT_NONE, ACT_CLEAR, ACT_OPEN, ACT_COMBINE, ACT_DISCARD, ACT_VICTIM };

var
  -- Trackers not yet issued, oldest first
  waiting_count: 0..TRACKERS;
  waiting: array [0..TRACKERS-1] of op_t;

  -- pipe[k] holds the op issued k cycles ago
  pipe: array [age_t] of op_t;

  -- FP ops to lines outside the model by age, and the burst that issues them.
  -- They are dropped once their WB cycle is out of reach of an integer op
  -- issued now, because they touch nothing else here.
  other_fp: array [1..INT_DEPTH] of boolean;
  burst: boolean;

  -- reserved[d] is set when a writeback is due d cycles from now
  reserved: array [0..FP_DEPTH-1] of boolean;

  -- Cycles since a short op was first held for its WB slot, while no short
  -- op has issued, and whether one was held in the last cycle
  slot_wait: 0..WAIT_BOUND + 1;
  held_last: boolean;

  -- Cycles in a row in which an op waits or a release is under way, no slot
  -- is released, no op issues and no slot moves on
  stall: 0..STALL_BOUND + 1;

  ram: array [line_t] of image_t;
  slot_state: array [line_t] of slot_state_t;
  busy: array [line_t] of boolean;

  -- Sequential reference, counted from the last commit of each byte group
  -- and of the ordered stream
  accepted: array [line_t] of image_t;
  issued: array [line_t] of image_t;
  order_accepted: value_t;
  pending: array [line_t] of seq_t;

  -- Partials of line 0, the only line that takes accumulate adds, counted
  -- at issue. They are numbered from the one the next add goes to, which is
  -- always partial 0.
  partial_ram: array [partial_t] of value_t;
  partial_issued: array [partial_t] of value_t;

  -- Accumulate manager for line 0. acc_age counts cycles since the frame
  -- was decided. prep is the request of the trackers, and stop_q the stop
  -- as the manager's register holds it.
  acc_state: acc_state_t;
  acc_age: 0..COMBINE_END;
  acc_live: boolean;
  acc_victim: boolean;
  prep: prep_t;
  stop_q: boolean;

  -- Request of line 0 in the pick register, and whether it was made under
  -- the stop, which a stop raised since does not drop
  want_q: action_t;
  want_stopped_q: boolean;

  -- The manager's holds on line 0 towards the trackers and the release
  -- read, as their registers hold them
  trk_hold_q: boolean;
  release_hold_q: boolean;

  -- Accumulate result written by last cycle's WB, for the add that read its
  -- row in the same cycle
  landed_valid: boolean;
  landed_partial: partial_t;
  landed_data: value_t;

function depth(class: class_t): age_t;
begin
  if class = OP_INT then
    return INT_DEPTH;
  end;
  return FP_DEPTH;
end;

function bank(l: line_t): bank_t;
begin
  return l % BANKS;
end;

function same_image(a: image_t; b: image_t): boolean;
begin
  for g: group_t do
    if a[g] != b[g] then
      return false;
    end;
  end;
  return true;
end;

-- Accumulate adds in flight hold no tracker here. The design has 64, so a
-- hot accumulate line never waits for one, and with three in the model add
-- n+4 could never be in flight beside add n.
function trackers_in_use(): 0..TRACKERS + FP_DEPTH;
var
  n: 0..TRACKERS + FP_DEPTH;
begin
  n := waiting_count;
  for k: age_t do
    if pipe[k].valid then
      if pipe[k].class != OP_ACC then
        n := n + 1;
      end;
    end;
  end;
  return n;
end;

function acc_in_use(): boolean;
begin
  return exists i: 0..TRACKERS-1 do i < waiting_count & waiting[i].class = OP_ACC end
         | exists k: age_t do pipe[k].valid & pipe[k].class = OP_ACC end;
end;

function add_in_rd(): boolean;
begin
  return pipe[1].valid & pipe[1].class = OP_ACC;
end;

-- The manager's stop of line 0, straight from the home interface or from
-- its own register
function stop_seen(): boolean;
begin
  if STOP_REGISTERED then
    return stop_q;
  end;
  return slot_state[0] = SLOT_STOPPED;
end;

-- Holds on line 0 as the present state gives them
function trackers_held_now(): boolean;
begin
  if prep != PREP_NONE then
    return true;
  end;
  switch acc_state
    case ACC_FREE:
      return false;
    case ACC_OPEN:
      return acc_age < OPEN_READY;
    case ACC_RUN:
      return acc_victim;
  end;
  return true;
end;

function release_hold_now(): boolean;
begin
  return acc_state != ACC_FREE | HOLD_COVERS_REQUEST & prep != PREP_NONE;
end;

-- Nothing may issue to line 0. A hold made from the whole next state is a
-- function of the present one. A hold made before the action of its cycle
-- is a register, and it misses the action of the last cycle.
function trackers_held(): boolean;
begin
  if HOLD_BEFORE_ACTION then
    return trk_hold_q;
  end;
  return trackers_held_now();
end;

-- The manager's hold on the release read. In the first stopped cycle it was
-- made before the manager saw the stop.
function release_hold(l: line_t): boolean;
begin
  if l != 0 then
    return false;
  end;
  if HOLD_BEFORE_ACTION then
    return release_hold_q;
  end;
  return release_hold_now();
end;

procedure clear_partials();
begin
  for p: partial_t do
    partial_ram[p] := 0;
    partial_issued[p] := 0;
  end;
end;

-- Partials take turns, so renumbering them all by one step changes nothing
-- that is checked. We renumber after every add issue so that the next add
-- always goes to partial 0, which folds the four turns into one state.
procedure rotate_partials();
var
  first_ram: value_t;
  first_issued: value_t;
begin
  first_ram := partial_ram[0];
  first_issued := partial_issued[0];
  for p := 0 to PARTIALS - 2 do
    partial_ram[p] := partial_ram[p + 1];
    partial_issued[p] := partial_issued[p + 1];
  end;
  partial_ram[PARTIALS - 1] := first_ram;
  partial_issued[PARTIALS - 1] := first_issued;

  for k: age_t do
    if pipe[k].valid then
      if pipe[k].class = OP_ACC then
        pipe[k].partial := (pipe[k].partial + PARTIALS - 1) % PARTIALS;
      end;
    end;
  end;
  if landed_valid then
    landed_partial := (landed_partial + PARTIALS - 1) % PARTIALS;
  end;
end;

function fp_in_use(): boolean;
begin
  return exists i: 0..TRACKERS-1 do i < waiting_count & waiting[i].class = OP_FP end
         | exists k: age_t do pipe[k].valid & pipe[k].class = OP_FP end;
end;

function ordered_in_use(): boolean;
begin
  return exists i: 0..TRACKERS-1 do i < waiting_count & waiting[i].ordered end
         | exists k: age_t do pipe[k].valid & pipe[k].ordered end;
end;

function ops_in_use(): 0..TRACKERS + FP_DEPTH;
var
  n: 0..TRACKERS + FP_DEPTH;
begin
  n := waiting_count;
  for k: age_t do
    if pipe[k].valid then
      n := n + 1;
    end;
  end;
  return n;
end;

-- Age of the youngest in-flight op on a line, 0 if none
function youngest_on_line(l: line_t): 0..FP_DEPTH;
begin
  for k: age_t do
    if pipe[k].valid then
      if pipe[k].line = l then
        return k;
      end;
    end;
  end;
  return 0;
end;

function youngest_ordered(): 0..FP_DEPTH;
begin
  for k: age_t do
    if pipe[k].valid then
      if pipe[k].ordered then
        return k;
      end;
    end;
  end;
  return 0;
end;

function writeback_age(): 0..FP_DEPTH;
var
  found: 0..FP_DEPTH;
begin
  found := 0;
  for k: age_t do
    if pipe[k].valid then
      if k = depth(pipe[k].class) then
        if found != 0 then
          error "two writebacks in one cycle";
        end;
        found := k;
      end;
    end;
  end;
  return found;
end;

-- Every issue condition except the WB slot and the bank block, which stops
-- the picked op only
function eligible(i: 0..TRACKERS-1): boolean;
var
  l: line_t;
  k: 0..FP_DEPTH;
begin
  l := waiting[i].line;
  if slot_state[l] != SLOT_OPEN then
    return false;
  end;

  -- Only accumulate adds issue to a line in accumulate mode, and only once
  -- it is open
  if l = 0 then
    if trackers_held() then
      return false;
    end;
    if waiting[i].class = OP_ACC then
      if acc_state != ACC_RUN & acc_state != ACC_OPEN then
        return false;
      end;
    elsif acc_state != ACC_FREE then
      return false;
    end;
  end;

  -- Line chain and ordered stream
  for j := 0 to TRACKERS - 1 do
    if j < i then
      if waiting[j].line = l then
        return false;
      end;
      if waiting[i].ordered & waiting[j].ordered then
        return false;
      end;
    end;
  end;

  -- Same-line hazard behind a long op. Accumulate adds take turns on the
  -- partials and do not wait for each other.
  for k: age_t do
    if pipe[k].valid & k < FP_GAP then
      if pipe[k].line = l & pipe[k].class = OP_ACC then
        if waiting[i].class = OP_ACC | !ACC_HOLDS_OTHERS then
        else
          return false;
        end;
      elsif pipe[k].line = l & pipe[k].class = OP_FP then
        if waiting[i].class != OP_INT | INT_BEHIND_FP_ANY_BYTES
           | pipe[k].group = waiting[i].group then
          return false;
        end;
      end;
    end;
  end;

  -- An ordered op must not write back before its predecessor
  if ORDERED_WB_RULE & waiting[i].ordered then
    k := youngest_ordered();
    if k != 0 then
      if depth(waiting[i].class) <= depth(pipe[k].class) - k then
        return false;
      end;
    end;
  end;
  return true;
end;

function slot_taken(i: 0..TRACKERS-1): boolean;
begin
  if WB_RESERVE & waiting[i].class = OP_INT then
    return reserved[INT_DEPTH] | other_fp[INT_DEPTH];
  end;
  return false;
end;

-- Values are kept relative to the last commit, so a commit takes one off
-- every count and image of its byte group. This keeps the committed count
-- out of the state.
procedure shift_group(l: line_t; g: group_t);
begin
  if slot_state[l] != SLOT_RELEASED then
    ram[l][g] := (ram[l][g] + VALUES - 1) % VALUES;
  end;
  accepted[l][g] := (accepted[l][g] + VALUES - 1) % VALUES;
  issued[l][g] := (issued[l][g] + VALUES - 1) % VALUES;
  for i := 0 to TRACKERS - 1 do
    if i < waiting_count then
      if waiting[i].line = l & waiting[i].class != OP_ACC then
        waiting[i].before[g] := (waiting[i].before[g] + VALUES - 1) % VALUES;
      end;
    end;
  end;
  for k: age_t do
    if pipe[k].valid then
      if pipe[k].line = l & pipe[k].class != OP_ACC then
        pipe[k].before[g] := (pipe[k].before[g] + VALUES - 1) % VALUES;
        if k > 1 then
          pipe[k].data[g] := (pipe[k].data[g] + VALUES - 1) % VALUES;
        end;
      end;
    end;
  end;
end;

procedure shift_line(l: line_t);
begin
  pending[l] := pending[l] - 1;
  for i := 0 to TRACKERS - 1 do
    if i < waiting_count then
      if waiting[i].line = l & waiting[i].seq != 0 then
        waiting[i].seq := waiting[i].seq - 1;
      end;
    end;
  end;
  for k: age_t do
    if pipe[k].valid then
      if pipe[k].line = l & pipe[k].seq != 0 then
        pipe[k].seq := pipe[k].seq - 1;
      end;
    end;
  end;
end;

procedure shift_partial(p: partial_t);
begin
  partial_ram[p] := (partial_ram[p] + VALUES - 1) % VALUES;
  partial_issued[p] := (partial_issued[p] + VALUES - 1) % VALUES;
  for k: age_t do
    if pipe[k].valid then
      if pipe[k].class = OP_ACC then
        if pipe[k].partial = p then
          pipe[k].partial_before := (pipe[k].partial_before + VALUES - 1) % VALUES;
          if k > 1 then
            pipe[k].partial_data := (pipe[k].partial_data + VALUES - 1) % VALUES;
          end;
        end;
      end;
    end;
  end;
  if landed_valid & landed_partial = p then
    landed_data := (landed_data + VALUES - 1) % VALUES;
  end;
end;

procedure shift_ordered();
begin
  order_accepted := (order_accepted + VALUES - 1) % VALUES;
  for i := 0 to TRACKERS - 1 do
    if i < waiting_count then
      if waiting[i].ordered then
        waiting[i].order_seq := (waiting[i].order_seq + VALUES - 1) % VALUES;
      end;
    end;
  end;
  for k: age_t do
    if pipe[k].valid then
      if pipe[k].ordered then
        pipe[k].order_seq := (pipe[k].order_seq + VALUES - 1) % VALUES;
      end;
    end;
  end;
end;

procedure remove_waiting(i: 0..TRACKERS-1);
begin
  for j := 0 to TRACKERS - 2 do
    if j >= i & j + 1 < waiting_count then
      waiting[j] := waiting[j + 1];
    end;
  end;
  undefine waiting[waiting_count - 1];
  waiting[waiting_count - 1].valid := false;
  waiting_count := waiting_count - 1;
end;

startstate
begin
  waiting_count := 0;
  for i := 0 to TRACKERS - 1 do
    waiting[i].valid := false;
  end;
  for k: age_t do
    pipe[k].valid := false;
  end;
  for k := 1 to INT_DEPTH do
    other_fp[k] := false;
  end;
  for d := 0 to FP_DEPTH - 1 do
    reserved[d] := false;
  end;
  burst := false;
  slot_wait := 0;
  held_last := false;
  stall := 0;
  landed_valid := false;
  clear_partials();
  acc_state := ACC_FREE;
  prep := PREP_NONE;
  stop_q := false;
  want_q := ACT_NONE;
  trk_hold_q := false;
  release_hold_q := false;
  for l: line_t do
    slot_state[l] := SLOT_OPEN;
    busy[l] := false;
    for g: group_t do
      ram[l][g] := 0;
      accepted[l][g] := 0;
      issued[l][g] := 0;
    end;
  end;
  order_accepted := 0;
  for l: line_t do
    pending[l] := 0;
  end;
end;

-- arrival 0 is no request, otherwise it encodes line, class, ordered bit and
-- byte group. Ordered ops touch group 0 only, because the ordered rule does
-- not look at bytes. arrival 13 is an unordered accumulate add to line 0.
-- event 0 is no home event, otherwise a recall or grant of line
-- event - 1. other starts a burst of FP ops to lines outside the model,
-- younger than every tracker here and in the other bank. Requests wait while
-- the burst runs. Accumulate adds never share the pipeline with ordered or
-- direct FP ops, and while line 0 is in accumulate mode only accumulate adds
-- arrive for it and only unordered integer ops for line 1, which keeps the
-- run within five minutes. victim makes line 0 the victim of an opening of a
-- line outside the model, when it may be one.
ruleset arrival: 0..13; event: 0..LINES; other: boolean; victim: boolean do
  rule "clock"
    (other -> arrival = 0 & !burst)
    & (burst -> arrival = 0)
    & (victim -> acc_state = ACC_RUN & !acc_victim & prep = PREP_NONE & !stop_seen()
                 & !add_in_rd() & want_q = ACT_NONE)
    & (event = 0 | slot_state[event - 1] = SLOT_OPEN
       | slot_state[event - 1] = SLOT_RELEASED)
    & (arrival != 0 & arrival < 13 & (arrival - 1) % 2 = 0 -> acc_state = ACC_FREE)
    & (arrival > 4 & arrival < 9 -> acc_state = ACC_FREE & !acc_in_use())
    & (arrival != 0 & arrival < 13 & (arrival % 4 = 3 | arrival % 4 = 0)
       -> acc_state = ACC_FREE & !acc_in_use())
    & (arrival = 13 -> !ordered_in_use() & !fp_in_use())
    & (arrival = 0 | trackers_in_use() < TRACKERS & ops_in_use() < OPS_LIMIT)
  ==>
  var
    wb: 0..FP_DEPTH;
    producer: 0..FP_DEPTH;
    read_bank: 0..BANKS;
    wb_bank: 0..BANKS;
    pick: 0..TRACKERS;
    blocked: boolean;
    int_held: boolean;
    short_eligible: boolean;
    long_stopped: boolean;
    offered: boolean;
    ready: boolean;
    fresh: op_t;
    l: line_t;
    next_state: array [line_t] of slot_state_t;
    moved: boolean;
    settled: boolean;
    action: action_t;
    want: action_t;
    request: prep_t;
    head: 0..TRACKERS;
    read_line0: boolean;
    stop_now: boolean;
    rd_add: boolean;
  begin
    for m: line_t do
      next_state[m] := slot_state[m];
    end;

    -- Manager request, from the state at the start of the cycle. A drain
    -- needs its line settled, with no add in RD.
    stop_now := slot_state[0] = SLOT_STOPPED;
    rd_add := add_in_rd();
    settled := acc_state = ACC_RUN & (!DRAIN_AFTER_RD | !rd_add);
    want := ACT_NONE;
    if stop_seen() then
      if settled then
        want := acc_live ? ACT_COMBINE : ACT_DISCARD;
      elsif prep != PREP_NONE then
        want := ACT_CLEAR;
      end;
    elsif acc_state = ACC_RUN & acc_victim then
      if settled & (!VICTIM_WAITS_HOLD | trackers_held()) then
        want := acc_live ? ACT_COMBINE : ACT_DISCARD;
      end;
    elsif prep = PREP_OPEN then
      if acc_state != ACC_FREE then
        want := ACT_CLEAR;
      elsif !busy[0] then
        want := ACT_OPEN;
      end;
    elsif prep = PREP_DRAIN then
      if acc_state = ACC_FREE then
        want := ACT_CLEAR;
      elsif settled then
        want := acc_live ? ACT_COMBINE : ACT_DISCARD;
      end;
    end;

    -- Grant of last cycle's request. A drain is dropped when an add is in
    -- RD now, and a request made without the stop when the stop has come
    -- up since. A dropped request is asked for again from this cycle's
    -- state, but a granted one is not, because the state does not show the
    -- action yet. The victim choice stands for the grant of another line's
    -- request, so it needs an empty register here.
    if PICK_REGISTERED then
      action := want_q;
      if (action = ACT_COMBINE | action = ACT_DISCARD) & DRAIN_AFTER_RD & rd_add then
        action := ACT_NONE;
      elsif action != ACT_NONE & !want_stopped_q & stop_seen() then
        action := ACT_NONE;
        cover "request dropped for a stop raised after it" true;
      end;
      if action != ACT_NONE then
        want := ACT_NONE;
      elsif want_q = ACT_NONE & victim then
        action := ACT_VICTIM;
      end;
    else
      action := want;
      want := ACT_NONE;
      if action = ACT_NONE & victim then
        action := ACT_VICTIM;
      end;
    end;
    if action = ACT_OPEN & slot_state[0] = SLOT_STOPPED then
      cover "line opened in the cycle its stop is raised" true;
    end;
    if action = ACT_VICTIM & slot_state[0] = SLOT_STOPPED then
      cover "stopped line chosen as a victim before the manager sees the stop" true;
    end;
    if action = ACT_COMBINE then
      if slot_state[0] = SLOT_STOPPED then
        cover "drain of a stopped line" true;
      elsif prep = PREP_DRAIN then
        cover "drain for an op that is not an accumulate add" true;
      end;
    end;

    -- The first inner pass of a drain must find every add of its line in
    -- WB, in the landed register or in the partial RAM
    if acc_state = ACC_COMBINE & acc_age = FRAME_LEAD then
      for k := 1 to 3 do
        if pipe[k].valid & pipe[k].class = OP_ACC then
          error "drain starts within four cycles of the last add";
        end;
      end;
      if pipe[5].valid & pipe[5].class = OP_ACC then
        cover "drain starts five cycles after the last add" true;
      end;
    end;

    -- Request of the trackers for the head of line 0, which is sent only
    -- while the slot is owned and not held
    request := PREP_NONE;
    head := TRACKERS;
    for i := 0 to TRACKERS - 1 do
      if head = TRACKERS & i < waiting_count then
        if waiting[i].line = 0 then
          head := i;
        end;
      end;
    end;
    if head != TRACKERS & slot_state[0] = SLOT_OPEN & !trackers_held() then
      if !(waiting[head].ordered
           & exists j: 0..TRACKERS-1 do j < head & waiting[j].ordered end) then
        if waiting[head].class = OP_ACC & acc_state = ACC_FREE then
          request := PREP_OPEN;
        elsif waiting[head].class != OP_ACC & acc_state != ACC_FREE then
          request := PREP_DRAIN;
        end;
      end;
    end;

    -- WB
    wb := writeback_age();
    if wb != 0 then
      alias op: pipe[wb] do
        if op.seq != 0 then
          error "ops on one line commit out of acceptance order";
        end;
        if op.class = OP_ACC then
          if op.partial_data != (op.partial_before + 1) % VALUES then
            error "partial sum differs from the sequential reference";
          end;
          if acc_state = ACC_FREE then
            error "partial written after its line left accumulate mode";
          end;
        else
          for g: group_t do
            if op.data[g] != (op.before[g] + (g = op.group ? 1 : 0)) % VALUES then
              error "op result differs from the sequential reference";
            end;
          end;
        end;
        if op.ordered & op.order_seq != 0 then
          error "ordered ops commit out of order";
        end;
        if slot_state[op.line] != SLOT_OPEN & slot_state[op.line] != SLOT_STOPPED then
          error "writeback to a line that is being released";
        end;
      end;
      shift_line(pipe[wb].line);
      if pipe[wb].class = OP_ACC then
        shift_partial(pipe[wb].partial);
      else
        shift_group(pipe[wb].line, pipe[wb].group);
      end;
      if pipe[wb].ordered then
        shift_ordered();
      end;
    end;
    if WB_RESERVE & (wb != 0) != reserved[0] then
      error "writeback reservation does not match the pipeline";
    end;

    -- Release read of the RAM, accepted last cycle
    read_bank := BANKS;
    for m: line_t do
      if slot_state[m] = SLOT_READ then
        if youngest_on_line(m) != 0 then
          error "release read while an issued op has not committed";
        end;
        if !same_image(ram[m], issued[m]) then
          error "release read misses a committed op";
        end;
        if pipe[1].valid then
          if bank(pipe[1].line) = bank(m) then
            error "release read and RD share a bank read port";
          end;
        end;
        next_state[m] := SLOT_RELEASED;
      end;
    end;

    -- RD, from the line RAM or for an accumulate add from its partial. The
    -- partial RAM returns the old row while it is written, and the row is
    -- used at F1.
    if pipe[1].valid then
      if pipe[1].class = OP_ACC then
        pipe[1].partial_data := partial_ram[pipe[1].partial];
      else
        pipe[1].data := ram[pipe[1].line];
        if RD_TAKES_WB & wb != 0 then
          if pipe[wb].line = pipe[1].line & pipe[wb].class != OP_ACC then
            pipe[1].data := pipe[wb].data;
          end;
        end;
      end;
    end;

    -- EX and F1 take the result of the youngest older op on the line, or
    -- on the partial for an accumulate add, which may also come from the
    -- landed register
    if pipe[2].valid then
      producer := 0;
      for k: age_t do
        if producer = 0 & k > 2 then
          if pipe[k].valid then
            if pipe[k].line = pipe[2].line
               & (pipe[2].class = OP_ACC) = (pipe[k].class = OP_ACC) then
              if pipe[2].class != OP_ACC then
                producer := k;
              elsif pipe[k].partial = pipe[2].partial then
                producer := k;
              end;
            end;
          end;
        end;
      end;
      if pipe[2].class = OP_ACC then
        if producer != 0 & producer < FP_DEPTH then
          error "accumulate adds overlap on one partial";
        end;
        if EX_FORWARD & producer != 0 then
          pipe[2].partial_data := pipe[producer].partial_data;
        elsif F1_TAKES_LANDED & landed_valid then
          if landed_partial = pipe[2].partial then
            pipe[2].partial_data := landed_data;
          end;
        end;
        pipe[2].partial_data := (pipe[2].partial_data + 1) % VALUES;
      else
        if EX_FORWARD & producer != 0 & producer = wb then
          pipe[2].data := pipe[wb].data;
        end;
        pipe[2].data[pipe[2].group] := (pipe[2].data[pipe[2].group] + 1) % VALUES;
      end;
    end;

    -- Line RAM write, whole line, or partial RAM write
    wb_bank := BANKS;
    landed_valid := false;
    undefine landed_partial;
    undefine landed_data;
    if wb != 0 then
      if pipe[wb].class = OP_ACC then
        partial_ram[pipe[wb].partial] := pipe[wb].partial_data;
        landed_valid := true;
        landed_partial := pipe[wb].partial;
        landed_data := pipe[wb].partial_data;
      else
        ram[pipe[wb].line] := pipe[wb].data;
        wb_bank := bank(pipe[wb].line);
      end;
    end;

    -- Home interface accepts a release read of a stopped, idle slot that
    -- the manager does not hold
    read_line0 := false;
    for m: line_t do
      if read_bank = BANKS & slot_state[m] = SLOT_STOPPED & !busy[m] & !release_hold(m) then
        next_state[m] := SLOT_READ;
        read_bank := bank(m);
        if m = 0 then
          read_line0 := true;
          if acc_state != ACC_FREE then
            error "release read while the line is in accumulate mode";
          end;
        end;
      end;
    end;
    if action != ACT_NONE & action != ACT_CLEAR
       & (read_line0 | slot_state[0] = SLOT_READ | slot_state[0] = SLOT_RELEASED) then
      error "manager acts on a line whose release was read";
    end;

    -- An integer op held only for its WB slot stops long issue for the
    -- cycle, and in the cycle after such a hold short ops go first
    int_held := false;
    short_eligible := false;
    for i := 0 to TRACKERS - 1 do
      if i < waiting_count then
        if waiting[i].class = OP_INT & eligible(i) then
          short_eligible := true;
          if slot_taken(i) then
            int_held := true;
          end;
        end;
      end;
    end;
    long_stopped := INT_WAIT_STOPS_FP & int_held
                    | SHORT_TURN & held_last & short_eligible;

    -- A burst offers an FP op in every cycle for as long as an integer op
    -- waits on an open slot. A new one starts only once the last is out of
    -- reach.
    offered := (burst | other & forall k: 1..INT_DEPTH do !other_fp[k] end
                & forall m: line_t do slot_state[m] = SLOT_OPEN end & !acc_in_use())
               & exists i: 0..TRACKERS-1 do
                   i < waiting_count & waiting[i].class = OP_INT
                   & slot_state[waiting[i].line] = SLOT_OPEN
                 end;

    -- IS picks the oldest ready tracker, then the FP op of another line
    pick := TRACKERS;
    for i := 0 to TRACKERS - 1 do
      if pick = TRACKERS & i < waiting_count then
        ready := !slot_taken(i) & eligible(i);
        if waiting[i].class != OP_INT & long_stopped then
          ready := false;
        end;
        if ready then
          pick := i;
        end;
      end;
    end;
    blocked := false;
    if pick != TRACKERS then
      if BANK_BLOCK & read_bank = bank(waiting[pick].line) then
        pick := TRACKERS;
        blocked := true;
      end;
    end;

    -- Pipeline advance
    for k := FP_DEPTH to 2 by -1 do
      pipe[k] := pipe[k - 1];
      if pipe[k].valid then
        if k > depth(pipe[k].class) then
          undefine pipe[k];
          pipe[k].valid := false;
        end;
      end;
    end;
    for k := INT_DEPTH to 2 by -1 do
      other_fp[k] := other_fp[k - 1];
    end;
    undefine pipe[1];
    pipe[1].valid := false;
    other_fp[1] := false;
    for d := 0 to FP_DEPTH - 2 do
      reserved[d] := reserved[d + 1];
    end;
    reserved[FP_DEPTH - 1] := false;

    -- Wait of the short ops since the first hold
    if pick != TRACKERS & waiting[pick].class = OP_INT then
      slot_wait := 0;
      for i := 0 to TRACKERS - 1 do
        if i < pick & waiting[i].class != OP_INT then
          if eligible(i) & held_last then
            cover "short op goes ahead of an older long op after a hold" true;
          end;
        end;
      end;
    elsif int_held | slot_wait != 0 & short_eligible then
      -- A cycle lost to a release read is no hold for the WB slot
      if slot_wait <= WAIT_BOUND & !blocked then
        slot_wait := slot_wait + 1;
      end;
    else
      slot_wait := 0;
    end;
    held_last := int_held;

    if pick != TRACKERS then
      pipe[1] := waiting[pick];
      l := waiting[pick].line;
      if waiting[pick].class = OP_ACC then
        if acc_state != ACC_RUN & acc_state != ACC_OPEN then
          error "accumulate add issues to a line not in accumulate mode";
        end;
        pipe[1].partial := 0;
        pipe[1].partial_before := partial_issued[0];
        partial_issued[0] := (partial_issued[0] + 1) % VALUES;
        undefine pipe[1].partial_data;
        rotate_partials();
      else
        undefine pipe[1].data;
        issued[l][waiting[pick].group] := (issued[l][waiting[pick].group] + 1) % VALUES;
      end;
      if reserved[depth(waiting[pick].class) - 1] & WB_RESERVE then
        error "writeback slot reserved twice";
      end;
      reserved[depth(waiting[pick].class) - 1] := true;
      remove_waiting(pick);
    elsif offered & !long_stopped & !blocked then
      other_fp[1] := true;
    end;
    burst := offered;

    -- The landed register is read only by an add at F1 in the next cycle, so
    -- we clear it when no add is there to avoid a state apart for a value
    -- that is never used
    if landed_valid & !(pipe[2].valid & pipe[2].class = OP_ACC) then
      landed_valid := false;
      undefine landed_partial;
      undefine landed_data;
    end;

    -- Busy is registered, so it sees this cycle's issue only from the next cycle on
    for m: line_t do
      busy[m] := false;
      for k: age_t do
        if pipe[k].valid & (BUSY_COUNTS_ISSUE | k > 1) then
          if pipe[k].line = m then
            busy[m] := true;
          end;
        end;
      end;
    end;

    -- Home events
    if event != 0 then
      l := event - 1;
      if slot_state[l] = SLOT_OPEN then
        next_state[l] := SLOT_STOPPED;
      elsif wb_bank != bank(l) then
        ram[l] := issued[l];
        next_state[l] := SLOT_OPEN;
      end;
    end;
    moved := false;
    for m: line_t do
      if next_state[m] = SLOT_RELEASED then
        undefine ram[m];
      end;
      if next_state[m] != slot_state[m] then
        moved := true;
      end;
      slot_state[m] := next_state[m];
    end;

    -- New request
    if arrival = 13 then
      fresh.valid := true;
      fresh.line := 0;
      fresh.class := OP_ACC;
      fresh.ordered := false;
      fresh.group := 0;
    elsif arrival != 0 then
      fresh.valid := true;
      fresh.line := (arrival - 1) % 2;
      if ((arrival - 1) / 2) % 2 = 0 then
        fresh.class := OP_INT;
      else
        fresh.class := OP_FP;
      end;
      fresh.ordered := ((arrival - 1) / 4) % 2 = 1;
      fresh.group := (arrival - 1) / 8;
      fresh.before := accepted[fresh.line];
      accepted[fresh.line][fresh.group] := (accepted[fresh.line][fresh.group] + 1) % VALUES;
      if fresh.ordered then
        fresh.order_seq := order_accepted;
        order_accepted := (order_accepted + 1) % VALUES;
      end;
    end;
    if arrival != 0 then
      fresh.seq := pending[fresh.line];
      pending[fresh.line] := pending[fresh.line] + 1;
      waiting[waiting_count] := fresh;
      waiting_count := waiting_count + 1;
    end;

    -- Manager state. Frames run out first, then the request of the trackers
    -- and the action granted in this cycle, which goes last and wins. An add
    -- sets the live bit in RD.
    if rd_add then
      acc_live := true;
    end;
    if acc_state = ACC_OPEN | acc_state = ACC_COMBINE then
      acc_age := acc_age + 1;
      if acc_state = ACC_OPEN & acc_age = OPEN_END then
        acc_state := ACC_RUN;
        undefine acc_age;
      elsif acc_state = ACC_COMBINE & acc_age = COMBINE_END then
        acc_state := ACC_FREE;
        undefine acc_age;
        undefine acc_live;
        undefine acc_victim;
        clear_partials();
      end;
    end;
    if request != PREP_NONE then
      prep := request;
    end;
    want_q := want;
    if want = ACT_NONE then
      undefine want_stopped_q;
    else
      want_stopped_q := stop_seen();
    end;
    if HOLD_BEFORE_ACTION then
      trk_hold_q := trackers_held_now();
      release_hold_q := release_hold_now();
    end;
    switch action
      case ACT_CLEAR:
        prep := PREP_NONE;
      case ACT_OPEN:
        prep := PREP_NONE;
        acc_state := ACC_OPEN;
        acc_age := 1;
        acc_live := false;
        acc_victim := false;
        clear_partials();
      case ACT_COMBINE:
        prep := PREP_NONE;
        acc_state := ACC_COMBINE;
        acc_age := 1;
      case ACT_DISCARD:
        prep := PREP_NONE;
        acc_state := ACC_FREE;
        undefine acc_age;
        undefine acc_live;
        undefine acc_victim;
        clear_partials();
      case ACT_VICTIM:
        acc_victim := true;
    end;

    -- A drain runs the same whether its line was a victim or had live adds,
    -- so we drop both bits while it runs
    if acc_state = ACC_COMBINE then
      undefine acc_live;
      undefine acc_victim;
    end;

    -- The manager can act on the stop only while line 0 is running or a
    -- request waits, so we keep the register low otherwise to avoid a state
    -- apart for the first stopped cycle
    stop_q := STOP_REGISTERED & stop_now
              & (acc_state = ACC_RUN | prep != PREP_NONE | want_q != ACT_NONE);

    -- Progress. A released slot waits for its grant, which the home may
    -- delay for any time, so the count is cleared while one is out. A
    -- frame of the manager runs for a fixed time and counts as progress.
    if pick != TRACKERS | moved | action != ACT_NONE
       | acc_state = ACC_OPEN | acc_state = ACC_COMBINE
       | exists m: line_t do slot_state[m] = SLOT_RELEASED end
       | waiting_count = 0 & forall m: line_t do slot_state[m] = SLOT_OPEN end then
      stall := 0;
    elsif stall <= STALL_BOUND then
      stall := stall + 1;
    end;
  end;
end;

invariant "a short op issues within the bound of its first hold"
  slot_wait <= WAIT_BOUND;

-- rumur proves a liveness property here far too slowly, so deadlock
-- freedom is checked as bounded progress instead
invariant "held-up work moves on within the stall bound"
  stall <= STALL_BOUND;

cover "integer ops issue back to back on one line"
  pipe[1].valid & pipe[2].valid & pipe[1].line = pipe[2].line
  & pipe[1].class = OP_INT & pipe[2].class = OP_INT;

cover "FP op forwards to an integer op"
  pipe[1].valid & pipe[5].valid & pipe[1].line = pipe[5].line
  & pipe[1].class = OP_INT & pipe[5].class = OP_FP
  & forall k: 2..4 do !pipe[k].valid | pipe[k].line != pipe[1].line end;

cover "FP and integer ops on one line and different bytes in flight together"
  pipe[1].valid & pipe[5].valid & pipe[1].line = pipe[5].line
  & pipe[1].group != pipe[5].group
  & pipe[1].class = OP_INT & pipe[5].class = OP_FP;

cover "ordered integer op held behind an ordered FP op"
  waiting_count > 0 & waiting[0].ordered & waiting[0].class = OP_INT
  & pipe[1].valid & pipe[1].ordered & pipe[1].class = OP_FP;

cover "integer op held for its WB slot for the whole bound"
  slot_wait = WAIT_BOUND;

cover "release read"
  slot_state[0] = SLOT_READ;

cover "accumulate adds issue back to back on one line"
  pipe[1].valid & pipe[2].valid & pipe[1].class = OP_ACC & pipe[2].class = OP_ACC;

cover "accumulate add takes the last add of its partial from WB at F1"
  pipe[2].valid & pipe[FP_DEPTH].valid & pipe[2].class = OP_ACC
  & pipe[FP_DEPTH].class = OP_ACC & pipe[2].partial = pipe[FP_DEPTH].partial;

cover "accumulate add takes the last add of its partial from the landed register"
  pipe[2].valid & pipe[2].class = OP_ACC & landed_valid
  & landed_partial = pipe[2].partial;

cover "release read while an op waits"
  exists m: line_t do slot_state[m] = SLOT_READ end
  & waiting_count > 0;
