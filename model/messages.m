-- Flufftail-AMO ownership, recall and retry-credit messages

const
  LINES: 2;
  SLOTS: 1;
  TRACKERS: 2;
  REQUESTERS: 2;
  STREAM: 2;
  -- Every write adds one, so a lost or repeated update flips the value
  VALUES: 2;
  -- Values are kept relative to the latest value of their line. A write
  -- moves every other copy one step back, so the count of writes is not
  -- part of the state.
  LATEST: 0;
  REQ_DEPTH: 2;
  B_DEPTH: 2;
  C_DEPTH: 2;
  CORE_LINES: 1;

  -- Rules under test, each set false to reproduce its counterexample
  E_SAME_CYCLE: true;
  HOME_TAKES_EARLY_RELEASE: true;
  RECALL_WAITS_FOR_FIRST_OP: true;
  RETRY_ORDERED_WHILE_UNSENT: true;
  C_LINE_ORDER: true;
  RETRY_IN_ORDER: true;
  CREDIT_TO_OWNER: true;

type
  line_t: 0..LINES-1;
  slot_t: 0..SLOTS-1;
  slot_ref_t: 0..SLOTS;
  tracker_t: scalarset(TRACKERS);
  requester_t: 0..REQUESTERS-1;
  index_t: 0..STREAM-1;
  count_t: 0..STREAM;
  value_t: 0..VALUES-1;
  ahead_t: 0..TRACKERS-1;

  request_state_t: enum {
    REQUEST_UNSENT, REQUEST_SENT, REQUEST_ACCEPTED, REQUEST_RETRY_WIRE,
    REQUEST_RETRIED, REQUEST_DONE
  };

  requester_entry_t: record
    next: count_t;
    state: array [index_t] of request_state_t;
    line: array [index_t] of line_t;
    credits: count_t;
    credit_wire: count_t;
    retry_count: count_t;
    retry_queue: array [index_t] of index_t;
  end;

  req_flit_t: record
    requester: requester_t;
    index: index_t;
    credit: boolean;
  end;

  tracker_entry_t: record
    live: boolean;
    requester: requester_t;
    index: index_t;
    line: line_t;
    ordered: boolean;
    line_prev_live: boolean;
    line_prev: tracker_t;
    order_prev_live: boolean;
    order_prev: tracker_t;
    acquiring: boolean;
    home_error: boolean;
    -- Live trackers of the same line accepted earlier
    ahead: ahead_t;
  end;

  slot_entry_t: record
    valid: boolean;
    line: line_t;
    data: value_t;
    dirty: boolean;
    first_op: boolean;
    recall: boolean;
  end;

  c_kind_t: enum { WB_DIRTY, EVICT_CLEAN, RACK_DATA, RACK_CLEAN, RACK_NOTHELD };

  c_msg_t: record
    valid: boolean;
    kind: c_kind_t;
    data: value_t;
  end;

  a_msg_t: record
    tracker: tracker_t;
    line: line_t;
  end;

  b_kind_t: enum { B_RECALL, B_NOTICE };

  b_msg_t: record
    kind: b_kind_t;
    line: line_t;
  end;

  d_msg_t: record
    valid: boolean;
    failed: boolean;
    data: value_t;
  end;

  owner_t: enum { OWNER_NONE, OWNER_UNIT, OWNER_CORE };
  home_state_t: enum { HOME_IDLE, HOME_WAIT_ACK, HOME_RECALL };

  home_entry_t: record
    owner: owner_t;
    memory: value_t;
    state: home_state_t;
    waiter: tracker_t;
    core_write: boolean;
  end;

  core_entry_t: record
    holds: boolean;
    data: value_t;
  end;

var
  -- Requesters and ingress
  requesters: array [requester_t] of requester_entry_t;
  req_count: 0..REQ_DEPTH;
  req_queue: array [0..REQ_DEPTH-1] of req_flit_t;
  owed: array [requester_t] of count_t;
  unsent: array [requester_t] of count_t;
  owed_count: 0..REQUESTERS;
  owed_queue: array [0..REQUESTERS-1] of requester_t;
  reserved: 0..TRACKERS;

  -- Unit
  trackers: array [tracker_t] of tracker_entry_t;
  slots: array [slot_t] of slot_entry_t;
  c_pending: array [line_t] of c_msg_t;

  -- Home channels
  a_count: 0..TRACKERS;
  a_queue: array [0..TRACKERS-1] of a_msg_t;
  b_count: 0..B_DEPTH;
  b_queue: array [0..B_DEPTH-1] of b_msg_t;
  c_count: array [line_t] of 0..C_DEPTH;
  c_queue: array [line_t] of array [0..C_DEPTH-1] of c_msg_t;
  d_wire: array [tracker_t] of d_msg_t;
  e_wire: array [tracker_t] of boolean;

  -- Home and the other agent
  home: array [line_t] of home_entry_t;
  core: array [line_t] of core_entry_t;

  -- Reference state for the checks
  -- Set by a grant to a head with no ordering hold, cleared by a commit
  wasted: array [line_t] of boolean;

-- Lookups

function is_ordered(r: requester_t): boolean;
begin
  return r = 0;
end;

function slot_of(l: line_t): slot_ref_t;
begin
  for s: slot_t do
    if slots[s].valid & slots[s].line = l then
      return s;
    end;
  end;
  return SLOTS;
end;

function free_slot(): slot_ref_t;
begin
  for s: slot_t do
    if !slots[s].valid then
      return s;
    end;
  end;
  return SLOTS;
end;

function free_trackers(): 0..TRACKERS;
var
  n: 0..TRACKERS;
begin
  n := 0;
  for t: tracker_t do
    if !trackers[t].live then
      n := n + 1;
    end;
  end;
  return n;
end;

function is_line_tail(u: tracker_t; l: line_t): boolean;
begin
  return trackers[u].live & trackers[u].line = l
         & !exists v: tracker_t do
              trackers[v].live & trackers[v].line_prev_live & trackers[v].line_prev = u
            end;
end;

function is_order_tail(u: tracker_t; r: requester_t): boolean;
begin
  return trackers[u].live & trackers[u].ordered & trackers[u].requester = r
         & !exists v: tracker_t do
              trackers[v].live & trackers[v].order_prev_live & trackers[v].order_prev = u
            end;
end;

function in_owed_queue(r: requester_t): boolean;
begin
  for i := 0 to REQUESTERS - 1 do
    if i < owed_count then
      if owed_queue[i] = r then
        return true;
      end;
    end;
  end;
  return false;
end;

function retried_outstanding(r: requester_t): count_t;
var
  n: count_t;
begin
  n := 0;
  for i: index_t do
    if requesters[r].state[i] = REQUEST_RETRY_WIRE | requesters[r].state[i] = REQUEST_RETRIED then
      n := n + 1;
    end;
  end;
  return n;
end;

function oldest_retried(r: requester_t): count_t;
begin
  for i: index_t do
    if requesters[r].state[i] = REQUEST_RETRIED then
      return i;
    end;
  end;
  return STREAM;
end;

function release_in_flight(l: line_t): boolean;
begin
  for i := 0 to C_DEPTH - 1 do
    if i < c_count[l] then
      if c_queue[l][i].kind = WB_DIRTY | c_queue[l][i].kind = EVICT_CLEAN
         | c_queue[l][i].kind = RACK_DATA | c_queue[l][i].kind = RACK_CLEAN then
        return true;
      end;
    end;
  end;
  return false;
end;

function is_release(kind: c_kind_t): boolean;
begin
  return kind = WB_DIRTY | kind = EVICT_CLEAN;
end;

function is_ack(kind: c_kind_t): boolean;
begin
  return kind = RACK_DATA | kind = RACK_CLEAN | kind = RACK_NOTHELD;
end;

function quiescent(l: line_t): boolean;
begin
  if home[l].state != HOME_IDLE | c_count[l] != 0 | c_pending[l].valid then
    return false;
  end;
  for i := 0 to TRACKERS - 1 do
    if i < a_count then
      if a_queue[i].line = l then
        return false;
      end;
    end;
  end;
  for i := 0 to B_DEPTH - 1 do
    if i < b_count then
      if b_queue[i].kind = B_RECALL & b_queue[i].line = l then
        return false;
      end;
    end;
  end;
  for t: tracker_t do
    if d_wire[t].valid & trackers[t].live then
      if trackers[t].line = l then
        return false;
      end;
    end;
  end;
  return true;
end;

function all_done(): boolean;
begin
  return forall r: requester_t do
           forall i: index_t do requesters[r].state[i] = REQUEST_DONE end
         end;
end;

-- Queue helpers

procedure push_request(r: requester_t; i: index_t; credit: boolean);
begin
  req_queue[req_count].requester := r;
  req_queue[req_count].index := i;
  req_queue[req_count].credit := credit;
  req_count := req_count + 1;
end;

procedure pop_request();
begin
  for i := 0 to REQ_DEPTH - 2 do
    req_queue[i] := req_queue[i + 1];
  end;
  undefine req_queue[REQ_DEPTH - 1];
  req_count := req_count - 1;
end;

procedure push_b(kind: b_kind_t; l: line_t);
begin
  b_queue[b_count].kind := kind;
  b_queue[b_count].line := l;
  b_count := b_count + 1;
end;

procedure pop_b();
begin
  for i := 0 to B_DEPTH - 2 do
    b_queue[i] := b_queue[i + 1];
  end;
  undefine b_queue[B_DEPTH - 1];
  b_count := b_count - 1;
end;

procedure pop_a();
begin
  for i := 0 to TRACKERS - 2 do
    a_queue[i] := a_queue[i + 1];
  end;
  undefine a_queue[TRACKERS - 1];
  a_count := a_count - 1;
end;

procedure pop_c(l: line_t; position: 0..C_DEPTH-1);
begin
  for i := 0 to C_DEPTH - 2 do
    if i >= position then
      c_queue[l][i] := c_queue[l][i + 1];
    end;
  end;
  undefine c_queue[l][C_DEPTH - 1];
  c_count[l] := c_count[l] - 1;
end;

procedure pop_owed();
begin
  for i := 0 to REQUESTERS - 2 do
    if i + 1 < owed_count then
      owed_queue[i] := owed_queue[i + 1];
    end;
  end;
  undefine owed_queue[owed_count - 1];
  owed_count := owed_count - 1;
end;

procedure push_owed(r: requester_t);
begin
  owed_queue[owed_count] := r;
  owed_count := owed_count + 1;
end;

-- Unit actions

procedure allocate(t: tracker_t; r: requester_t; i: index_t);
var
  l: line_t;
  ahead: 0..TRACKERS;
begin
  l := requesters[r].line[i];
  assert requesters[r].state[i] = REQUEST_SENT "request accepted twice";
  assert !trackers[t].live "request takes a live tracker";
  trackers[t].line_prev_live := false;
  trackers[t].order_prev_live := false;
  ahead := 0;
  for u: tracker_t do
    if is_line_tail(u, l) then
      trackers[t].line_prev_live := true;
      trackers[t].line_prev := u;
    end;
    if is_ordered(r) & is_order_tail(u, r) then
      trackers[t].order_prev_live := true;
      trackers[t].order_prev := u;
    end;
    if trackers[u].live & trackers[u].line = l then
      ahead := ahead + 1;
    end;
  end;
  trackers[t].live := true;
  trackers[t].requester := r;
  trackers[t].index := i;
  trackers[t].line := l;
  trackers[t].ordered := is_ordered(r);
  trackers[t].acquiring := false;
  trackers[t].home_error := false;
  trackers[t].ahead := ahead;
  requesters[r].state[i] := REQUEST_ACCEPTED;
end;

procedure retry(r: requester_t; i: index_t);
begin
  assert requesters[r].state[i] = REQUEST_SENT "retry of a request not in flight";
  owed[r] := owed[r] + 1;
  unsent[r] := unsent[r] + 1;
  if !in_owed_queue(r) then
    push_owed(r);
  end;
  requesters[r].state[i] := REQUEST_RETRY_WIRE;
  requesters[r].retry_queue[requesters[r].retry_count] := i;
  requesters[r].retry_count := requesters[r].retry_count + 1;
end;

procedure grant_credit(target: requester_t);
var
  r: requester_t;
begin
  r := owed_queue[0];
  owed[r] := owed[r] - 1;
  reserved := reserved + 1;
  requesters[target].credit_wire := requesters[target].credit_wire + 1;
  pop_owed();
  if owed[r] > 0 then
    push_owed(r);
  end;
end;

procedure step_back(var value: value_t);
begin
  if !isundefined(value) then
    value := (value + VALUES - 1) % VALUES;
  end;
end;

procedure write_line(l: line_t);
begin
  for s: slot_t do
    if slots[s].valid & slots[s].line = l then
      step_back(slots[s].data);
    end;
  end;
  step_back(c_pending[l].data);
  for i := 0 to C_DEPTH - 1 do
    step_back(c_queue[l][i].data);
  end;
  for t: tracker_t do
    if d_wire[t].valid & trackers[t].live then
      if trackers[t].line = l then
        step_back(d_wire[t].data);
      end;
    end;
  end;
  step_back(home[l].memory);
  step_back(core[l].data);
end;

procedure core_write(l: line_t);
begin
  assert home[l].memory = LATEST "core write starts from stale data";
  home[l].owner := OWNER_CORE;
  core[l].holds := true;
  write_line(l);
  core[l].data := LATEST;
end;

procedure release_line(s: slot_t; recall: boolean);
var
  l: line_t;
begin
  l := slots[s].line;
  assert !c_pending[l].valid "second release queued for one line";
  c_pending[l].valid := true;
  if slots[s].dirty then
    c_pending[l].data := slots[s].data;
    if recall then
      c_pending[l].kind := RACK_DATA;
    else
      c_pending[l].kind := WB_DIRTY;
    end;
  else
    if recall then
      c_pending[l].kind := RACK_CLEAN;
    else
      c_pending[l].kind := EVICT_CLEAN;
    end;
  end;
  undefine slots[s];
  slots[s].valid := false;
end;

procedure finish_recall(l: line_t);
begin
  if home[l].core_write then
    core_write(l);
  else
    assert home[l].memory = LATEST "core reads stale data";
  end;
  home[l].state := HOME_IDLE;
  undefine home[l].core_write;
end;

procedure home_take_ack(t: tracker_t);
var
  found: boolean;
begin
  found := false;
  for l: line_t do
    if home[l].state = HOME_WAIT_ACK then
      if home[l].waiter = t then
        if found then
          error "grant ack matches two grants";
        end;
        home[l].state := HOME_IDLE;
        undefine home[l].waiter;
        found := true;
      end;
    end;
  end;
  if !found then
    error "grant ack for no grant";
  end;
end;

startstate
begin
  for r: requester_t do
    requesters[r].next := 0;
    for i: index_t do
      requesters[r].state[i] := REQUEST_UNSENT;
    end;
    requesters[r].credits := 0;
    requesters[r].credit_wire := 0;
    requesters[r].retry_count := 0;
    owed[r] := 0;
    unsent[r] := 0;
  end;
  req_count := 0;
  owed_count := 0;
  reserved := 0;
  for t: tracker_t do
    trackers[t].live := false;
    d_wire[t].valid := false;
    e_wire[t] := false;
  end;
  for s: slot_t do
    slots[s].valid := false;
  end;
  a_count := 0;
  b_count := 0;
  for l: line_t do
    c_pending[l].valid := false;
    c_count[l] := 0;
    home[l].owner := OWNER_NONE;
    home[l].memory := LATEST;
    home[l].state := HOME_IDLE;
    core[l].holds := false;
    wasted[l] := false;
  end;
end;

-- Requesters

ruleset r: requester_t; l: line_t do
  rule "requester sends"
    requesters[r].next < STREAM & req_count < REQ_DEPTH
  ==>
  begin
    requesters[r].line[requesters[r].next] := l;
    requesters[r].state[requesters[r].next] := REQUEST_SENT;
    push_request(r, requesters[r].next, false);
    requesters[r].next := requesters[r].next + 1;
  end;
end;

ruleset r: requester_t do
  rule "requester resends"
    requesters[r].credits > 0 & oldest_retried(r) != STREAM & req_count < REQ_DEPTH
  ==>
  var
    i: index_t;
  begin
    i := oldest_retried(r);
    requesters[r].state[i] := REQUEST_SENT;
    requesters[r].credits := requesters[r].credits - 1;
    push_request(r, i, true);
  end;

  rule "requester takes credit"
    requesters[r].credit_wire > 0
  ==>
  begin
    requesters[r].credit_wire := requesters[r].credit_wire - 1;
    requesters[r].credits := requesters[r].credits + 1;
  end;
end;

ruleset r: requester_t; position: index_t do
  rule "requester takes retry"
    position < requesters[r].retry_count & (RETRY_IN_ORDER -> position = 0)
  ==>
  var
    i: index_t;
  begin
    i := requesters[r].retry_queue[position];
    if requesters[r].state[i] != REQUEST_RETRY_WIRE then
      error "retry for a request that was not retried";
    end;
    requesters[r].state[i] := REQUEST_RETRIED;
    for k := 0 to STREAM - 2 do
      if k >= position & k + 1 < requesters[r].retry_count then
        requesters[r].retry_queue[k] := requesters[r].retry_queue[k + 1];
      end;
    end;
    undefine requesters[r].retry_queue[requesters[r].retry_count - 1];
    requesters[r].retry_count := requesters[r].retry_count - 1;
  end;
end;

-- Ingress

-- Any free tracker may be taken, which keeps the trackers interchangeable
-- for symmetry reduction. The error for a resend that finds no free tracker
-- fires from every instance, so the guard cannot hide it.
ruleset t: tracker_t do
  rule "ingress takes resend"
    req_count > 0 & req_queue[0].credit & (!trackers[t].live | free_trackers() = 0)
  ==>
  var
    r: requester_t;
  begin
    r := req_queue[0].requester;
    if unsent[r] <= owed[r] then
      error "credit used by a requester that holds no grant";
    end;
    if reserved = 0 | trackers[t].live then
      error "granted credit finds no reserved tracker";
    end;
    cover "resend takes a reserved tracker" true;
    reserved := reserved - 1;
    unsent[r] := unsent[r] - 1;
    allocate(t, r, req_queue[0].index);
    pop_request();
  end;

  rule "ingress accepts"
    req_count > 0 & !req_queue[0].credit & owed_count = 0
    & !(RETRY_ORDERED_WHILE_UNSENT & is_ordered(req_queue[0].requester)
         & unsent[req_queue[0].requester] > 0)
    & free_trackers() > reserved & !trackers[t].live
  ==>
  begin
    allocate(t, req_queue[0].requester, req_queue[0].index);
    pop_request();
  end;
end;

-- The hold window is not timed. A header that finds no tracker may wait
-- or be retried at any step, which covers every window length.
rule "ingress retries"
  req_count > 0 & !req_queue[0].credit
  & (owed_count > 0
     | (RETRY_ORDERED_WHILE_UNSENT & is_ordered(req_queue[0].requester)
        & unsent[req_queue[0].requester] > 0)
     | free_trackers() <= reserved)
==>
begin
  if owed_count = 0 & free_trackers() > reserved then
    cover "ordered request retried behind its own retry" true;
  end;
  retry(req_queue[0].requester, req_queue[0].index);
  pop_request();
end;

-- A grant rides on whichever RSP flit leaves next, which goes to target
ruleset target: requester_t do
  rule "ingress grants credit"
    owed_count > 0 & free_trackers() > reserved
    & (CREDIT_TO_OWNER -> target = owed_queue[0])
  ==>
  begin
    grant_credit(target);
  end;
end;

-- Trackers

ruleset t: tracker_t do
  rule "tracker acquires"
    trackers[t].live & !trackers[t].line_prev_live & !trackers[t].acquiring
    & !trackers[t].home_error & slot_of(trackers[t].line) = SLOTS
    & !c_pending[trackers[t].line].valid & a_count < TRACKERS
  ==>
  begin
    a_queue[a_count].tracker := t;
    a_queue[a_count].line := trackers[t].line;
    a_count := a_count + 1;
    trackers[t].acquiring := true;
  end;

  rule "tracker issues"
    trackers[t].live & !trackers[t].line_prev_live & !trackers[t].order_prev_live
    & (trackers[t].home_error | slot_of(trackers[t].line) != SLOTS)
  ==>
  var
    l: line_t;
    s: slot_ref_t;
    r: requester_t;
  begin
    l := trackers[t].line;
    r := trackers[t].requester;

    -- Order checks
    assert trackers[t].ahead = 0 "line order broken";
    for u: tracker_t do
      if u != t & trackers[u].live & trackers[u].line = l then
        trackers[u].ahead := trackers[u].ahead - 1;
      end;
    end;
    if trackers[t].ordered then
      for i: index_t do
        if i < trackers[t].index & requesters[r].state[i] != REQUEST_DONE then
          error "ordered stream commits out of order";
        end;
      end;
    end;
    assert requesters[r].state[trackers[t].index] = REQUEST_ACCEPTED "request executed twice";
    requesters[r].state[trackers[t].index] := REQUEST_DONE;
    undefine requesters[r].line[trackers[t].index];

    -- Line update
    if !trackers[t].home_error then
      s := slot_of(l);
      assert slots[s].data = LATEST "atomic reads stale data";
      write_line(l);
      slots[s].data := LATEST;
      slots[s].dirty := true;
      slots[s].first_op := false;
      wasted[l] := false;
      if slots[s].recall then
        release_line(s, true);
      end;
    end;

    -- Wake successors
    for u: tracker_t do
      if trackers[u].live & trackers[u].line_prev_live & trackers[u].line_prev = t then
        trackers[u].line_prev_live := false;
        undefine trackers[u].line_prev;
      end;
      if trackers[u].live & trackers[u].order_prev_live & trackers[u].order_prev = t then
        trackers[u].order_prev_live := false;
        undefine trackers[u].order_prev;
      end;
    end;
    undefine trackers[t];
    trackers[t].live := false;
  end;
end;

-- Line buffer and home interface

ruleset s: slot_t do
  rule "unit evicts"
    slots[s].valid & !slots[s].first_op & !c_pending[slots[s].line].valid
  ==>
  begin
    release_line(s, false);
  end;
end;

ruleset l: line_t do
  rule "unit sends on C"
    c_pending[l].valid & c_count[l] < C_DEPTH
  ==>
  begin
    c_queue[l][c_count[l]] := c_pending[l];
    c_count[l] := c_count[l] + 1;
    undefine c_pending[l];
    c_pending[l].valid := false;
  end;
end;

ruleset t: tracker_t do
  rule "unit takes grant"
    d_wire[t].valid & (d_wire[t].failed | free_slot() != SLOTS)
  ==>
  var
    l: line_t;
    s: slot_ref_t;
  begin
    if !trackers[t].live then
      error "grant for a free tracker";
    end;
    if !trackers[t].acquiring then
      error "grant for a tracker that is not acquiring";
    end;
    if e_wire[t] then
      error "grant while the previous grant ack is still in flight";
    end;
    l := trackers[t].line;
    if d_wire[t].failed then
      cover "grant error" true;
      for u: tracker_t do
        if trackers[u].live & trackers[u].line = l then
          trackers[u].home_error := true;
        end;
      end;
    else
      if slot_of(l) != SLOTS then
        error "grant for a line the unit already holds";
      end;
      assert d_wire[t].data = LATEST "grant carries stale data";
      s := free_slot();
      slots[s].valid := true;
      slots[s].line := l;
      slots[s].data := d_wire[t].data;
      slots[s].dirty := false;
      slots[s].first_op := RECALL_WAITS_FOR_FIRST_OP & !trackers[t].order_prev_live;
      slots[s].recall := false;
      if !trackers[t].order_prev_live then
        if wasted[l] then
          error "line granted twice to a ready atomic without progress";
        end;
        wasted[l] := true;
      end;
    end;
    trackers[t].acquiring := false;
    if E_SAME_CYCLE then
      home_take_ack(t);
    else
      e_wire[t] := true;
    end;
    undefine d_wire[t];
    d_wire[t].valid := false;
  end;
end;

rule "unit takes recall"
  b_count > 0 & b_queue[0].kind = B_RECALL
==>
var
  l: line_t;
  s: slot_ref_t;
begin
  l := b_queue[0].line;
  s := slot_of(l);
  if s != SLOTS then
    if c_pending[l].valid then
      error "recall finds a held line with a release queued";
    end;
    if slots[s].first_op then
      if slots[s].recall then
        error "second recall for a held line";
      end;
      cover "recall waits for the first op" true;
      slots[s].recall := true;
    else
      release_line(s, true);
    end;
  elsif c_pending[l].valid then
    cover "recall turns a queued eviction into its ack" true;
    switch c_pending[l].kind
      case WB_DIRTY:
        c_pending[l].kind := RACK_DATA;
      case EVICT_CLEAN:
        c_pending[l].kind := RACK_CLEAN;
      else
        error "recall finds a recall ack queued";
    end;
  else
    cover "recall finds the line gone" true;
    c_pending[l].valid := true;
    c_pending[l].kind := RACK_NOTHELD;
  end;
  pop_b();
end;

rule "unit takes notice"
  b_count > 0 & b_queue[0].kind = B_NOTICE
==>
begin
  pop_b();
end;

-- Home

ruleset e: boolean do
  rule "home answers acquire"
    a_count > 0 & home[a_queue[0].line].state = HOME_IDLE
    & home[a_queue[0].line].owner != OWNER_UNIT
  ==>
  var
    t: tracker_t;
    l: line_t;
  begin
    t := a_queue[0].tracker;
    l := a_queue[0].line;
    if d_wire[t].valid then
      error "second acquire from one tracker";
    end;
    if home[l].owner = OWNER_CORE then
      home[l].memory := core[l].data;
      undefine core[l];
      core[l].holds := false;
      home[l].owner := OWNER_NONE;
    end;
    d_wire[t].valid := true;
    d_wire[t].failed := e;
    if !e then
      d_wire[t].data := home[l].memory;
      home[l].owner := OWNER_UNIT;
    end;
    home[l].state := HOME_WAIT_ACK;
    home[l].waiter := t;
    pop_a();
  end;
end;

ruleset t: tracker_t do
  rule "home takes grant ack"
    e_wire[t]
  ==>
  begin
    home_take_ack(t);
    e_wire[t] := false;
  end;
end;

ruleset l: line_t; position: 0..C_DEPTH-1 do
  rule "home takes C"
    position < c_count[l] & (C_LINE_ORDER -> position = 0)
  ==>
  var
    message: c_msg_t;
  begin
    message := c_queue[l][position];
    pop_c(l, position);
    switch message.kind
      case WB_DIRTY, EVICT_CLEAN:
        if home[l].owner != OWNER_UNIT then
          error "release from a unit that does not own the line";
        end;
        if home[l].state = HOME_WAIT_ACK & !HOME_TAKES_EARLY_RELEASE then
          error "release arrives before the grant ack";
        end;
        if home[l].state = HOME_RECALL then
          cover "release crosses a recall" true;
        end;
        if message.kind = WB_DIRTY then
          home[l].memory := message.data;
        end;
        home[l].owner := OWNER_NONE;
      case RACK_DATA, RACK_CLEAN:
        if home[l].state != HOME_RECALL then
          error "recall ack without a recall";
        end;
        if home[l].owner != OWNER_UNIT then
          error "recall ack with data from a unit that does not own the line";
        end;
        if message.kind = RACK_DATA then
          home[l].memory := message.data;
        end;
        home[l].owner := OWNER_NONE;
        finish_recall(l);
        if exists m: line_t do
             m != l & c_count[m] > 0 & is_release(c_queue[m][0].kind)
           end then
          cover "recall ack leaves ahead of a release of another line" true;
        end;
      case RACK_NOTHELD:
        if home[l].state != HOME_RECALL then
          error "not-held ack without a recall";
        end;
        if home[l].owner = OWNER_UNIT then
          error "not-held ack overtakes the release of the line";
        end;
        finish_recall(l);
    end;
  end;
end;

-- Core

ruleset l: line_t; write: boolean do
  rule "core asks the home"
    l < CORE_LINES & home[l].state = HOME_IDLE & !core[l].holds & b_count < B_DEPTH
    & (home[l].owner = OWNER_UNIT | write)
  ==>
  begin
    if home[l].owner = OWNER_UNIT then
      push_b(B_RECALL, l);
      home[l].state := HOME_RECALL;
      home[l].core_write := write;
    else
      core_write(l);
    end;
  end;
end;

ruleset l: line_t do
  rule "core writes back"
    core[l].holds & home[l].state = HOME_IDLE & b_count < B_DEPTH
  ==>
  begin
    home[l].memory := core[l].data;
    home[l].owner := OWNER_NONE;
    undefine core[l];
    core[l].holds := false;
    push_b(B_NOTICE, l);
  end;
end;

-- Ownership

invariant "unit and core never both hold a line"
  forall l: line_t do !(slot_of(l) != SLOTS & core[l].holds) end;

invariant "one slot per line"
  forall s: slot_t do forall u: slot_t do
    (s != u & slots[s].valid & slots[u].valid) -> slots[s].line != slots[u].line
  end end;

invariant "home record agrees when quiescent"
  forall l: line_t do
    quiescent(l) ->
      ((home[l].owner = OWNER_UNIT) = (slot_of(l) != SLOTS)
       & (home[l].owner = OWNER_CORE) = core[l].holds)
  end;

invariant "acquire of a line the home gives to the unit has a release ahead"
  forall i: 0..TRACKERS-1 do
    i < a_count -> (home[a_queue[i].line].owner = OWNER_UNIT -> release_in_flight(a_queue[i].line))
  end;

-- The C queue of the unit holds at most one message per line, so the order
-- of a line is the order of its channel queue with the unit's message last
invariant "no recall ack is ahead of a release of its own line"
  forall l: line_t do
    forall i: 0..C_DEPTH-1 do
      (i < c_count[l] & is_ack(c_queue[l][i].kind))
      -> (forall j: 0..C_DEPTH-1 do
            (j > i & j < c_count[l]) -> !is_release(c_queue[l][j].kind)
          end
          & (c_pending[l].valid -> !is_release(c_pending[l].kind)))
    end
  end;

-- Data

invariant "held copy is the latest value"
  forall s: slot_t do slots[s].valid -> slots[s].data = LATEST end
  & forall l: line_t do core[l].holds -> core[l].data = LATEST end;

invariant "home memory is the latest value when nobody holds the line"
  forall l: line_t do
    (quiescent(l) & home[l].owner = OWNER_NONE) -> home[l].memory = LATEST
  end;

-- Retry credits

invariant "reserved trackers are free"
  reserved <= free_trackers();

invariant "credits never exceed retried requests"
  forall r: requester_t do
    unsent[r] >= owed[r]
    & requesters[r].credits + requesters[r].credit_wire <= retried_outstanding(r)
  end;

-- Progress

liveness "every request completes"
  all_done();

liveness "every line returns home with its latest value"
  forall l: line_t do
    home[l].state = HOME_IDLE & home[l].owner = OWNER_NONE & home[l].memory = LATEST
  end;

cover "grant waits for a free slot"
  exists t: tracker_t do d_wire[t].valid & !d_wire[t].failed & free_slot() = SLOTS end;

cover "two retried requests owed"
  owed[0] + owed[1] = 2;
