-- Flufftail-AMO execute pipeline, one rule firing per clock cycle

const
  LINES: 2;
  BANKS: 1;
  TRACKERS: 3;
  INT_DEPTH: 3;
  FP_DEPTH: 6;

  -- Every op adds one, so a lost or repeated update flips the value
  VALUES: 2;

  -- Rules under test, each set false (or FP_GAP lowered) to reproduce its
  -- counterexample
  FP_GAP: 4;
  RD_TAKES_WB: true;
  EX_FORWARD: true;
  WB_RESERVE: true;
  ORDERED_WB_RULE: true;
  BUSY_COUNTS_ISSUE: true;
  BANK_BLOCK: true;

type
  -- Line l sits in slot l, which is in bank l mod BANKS. One bank makes the
  -- two slots share their RAM ports.
  line_t: 0..LINES-1;
  bank_t: 0..BANKS-1;
  value_t: 0..VALUES-1;
  age_t: 1..FP_DEPTH;
  class_t: enum { OP_INT, OP_FP };

  op_t: record
    valid: boolean;
    class: class_t;
    line: line_t;
    ordered: boolean;
    seq: value_t;
    order_seq: value_t;
    data: value_t;
  end;

  slot_state_t: enum { SLOT_OPEN, SLOT_STOPPED, SLOT_READ, SLOT_RELEASED };

var
  -- Trackers not yet issued, oldest first
  waiting_count: 0..TRACKERS;
  waiting: array [0..TRACKERS-1] of op_t;

  -- pipe[k] holds the op issued k cycles ago
  pipe: array [age_t] of op_t;

  -- reserved[d] is set when a writeback is due d cycles from now
  reserved: array [0..FP_DEPTH-1] of boolean;

  ram: array [line_t] of value_t;
  slot_state: array [line_t] of slot_state_t;
  busy: array [line_t] of boolean;

  -- Sequential reference
  accepted: array [line_t] of value_t;
  issued: array [line_t] of value_t;
  committed: array [line_t] of value_t;
  order_accepted: value_t;
  order_committed: value_t;

function depth(class: class_t): age_t;
begin
  if class = OP_FP then
    return FP_DEPTH;
  end;
  return INT_DEPTH;
end;

function bank(l: line_t): bank_t;
begin
  return l % BANKS;
end;

function trackers_in_use(): 0..TRACKERS + FP_DEPTH;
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

function can_issue(i: 0..TRACKERS-1; read_bank: 0..BANKS): boolean;
var
  l: line_t;
  k: 0..FP_DEPTH;
begin
  l := waiting[i].line;
  if slot_state[l] != SLOT_OPEN then
    return false;
  end;
  if BANK_BLOCK & read_bank = bank(l) then
    return false;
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

  -- Writeback slot
  if WB_RESERVE & depth(waiting[i].class) < FP_DEPTH then
    if reserved[depth(waiting[i].class)] then
      return false;
    end;
  end;

  -- Same-line hazard behind an FP op
  k := youngest_on_line(l);
  if k != 0 then
    if pipe[k].class = OP_FP & k < FP_GAP then
      return false;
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
  for d := 0 to FP_DEPTH - 1 do
    reserved[d] := false;
  end;
  for l: line_t do
    ram[l] := 0;
    slot_state[l] := SLOT_OPEN;
    busy[l] := false;
    accepted[l] := 0;
    issued[l] := 0;
    committed[l] := 0;
  end;
  order_accepted := 0;
  order_committed := 0;
end;

-- arrival 0 is no request, otherwise it encodes line, class and ordered bit.
-- event 0 is no home event, otherwise a recall or grant of line event - 1.
ruleset arrival: 0..8; event: 0..LINES do
  rule "clock"
    (arrival = 0 | trackers_in_use() < TRACKERS)
    & (event = 0 | slot_state[event - 1] = SLOT_OPEN
       | slot_state[event - 1] = SLOT_RELEASED)
  ==>
  var
    wb: 0..FP_DEPTH;
    producer: 0..FP_DEPTH;
    read_bank: 0..BANKS;
    wb_bank: 0..BANKS;
    pick: 0..TRACKERS;
    fresh: op_t;
    l: line_t;
    next_state: array [line_t] of slot_state_t;
  begin
    for m: line_t do
      next_state[m] := slot_state[m];
    end;

    -- WB
    wb := writeback_age();
    if wb != 0 then
      alias op: pipe[wb] do
        if op.data != (op.seq + 1) % VALUES then
          error "op result differs from the sequential reference";
        end;
        if op.seq != committed[op.line] then
          error "ops on one line commit out of issue order";
        end;
        committed[op.line] := (committed[op.line] + 1) % VALUES;
        if op.ordered then
          if op.order_seq != order_committed then
            error "ordered ops commit out of order";
          end;
          order_committed := (order_committed + 1) % VALUES;
        end;
        if slot_state[op.line] != SLOT_OPEN & slot_state[op.line] != SLOT_STOPPED then
          error "writeback to a line that is being released";
        end;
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
        if ram[m] != issued[m] then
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

    -- RD
    if pipe[1].valid then
      pipe[1].data := ram[pipe[1].line];
      if RD_TAKES_WB & wb != 0 then
        if pipe[wb].line = pipe[1].line then
          pipe[1].data := pipe[wb].data;
        end;
      end;
    end;

    -- EX and F1 take the result of the youngest older op on the line
    if pipe[2].valid then
      if EX_FORWARD & wb != 0 then
        producer := 0;
        for k: age_t do
          if producer = 0 & k > 2 then
            if pipe[k].valid then
              if pipe[k].line = pipe[2].line then
                producer := k;
              end;
            end;
          end;
        end;
        if producer = wb then
          pipe[2].data := pipe[wb].data;
        end;
      end;
      pipe[2].data := (pipe[2].data + 1) % VALUES;
    end;

    -- Line RAM write
    wb_bank := BANKS;
    if wb != 0 then
      ram[pipe[wb].line] := pipe[wb].data;
      wb_bank := bank(pipe[wb].line);
    end;

    -- Home interface accepts a release read of a stopped, idle slot
    for m: line_t do
      if read_bank = BANKS & slot_state[m] = SLOT_STOPPED & !busy[m] then
        next_state[m] := SLOT_READ;
        read_bank := bank(m);
      end;
    end;

    -- IS picks the oldest ready tracker
    pick := TRACKERS;
    for i := 0 to TRACKERS - 1 do
      if pick = TRACKERS & i < waiting_count then
        if can_issue(i, read_bank) then
          pick := i;
        end;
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
    undefine pipe[1];
    pipe[1].valid := false;
    for d := 0 to FP_DEPTH - 2 do
      reserved[d] := reserved[d + 1];
    end;
    reserved[FP_DEPTH - 1] := false;

    if pick != TRACKERS then
      pipe[1] := waiting[pick];
      undefine pipe[1].data;
      l := waiting[pick].line;
      issued[l] := (issued[l] + 1) % VALUES;
      if reserved[depth(waiting[pick].class) - 1] & WB_RESERVE then
        error "writeback slot reserved twice";
      end;
      reserved[depth(waiting[pick].class) - 1] := true;
      remove_waiting(pick);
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
    for m: line_t do
      if next_state[m] = SLOT_RELEASED then
        undefine ram[m];
      end;
      slot_state[m] := next_state[m];
    end;

    -- New request
    if arrival != 0 then
      fresh.valid := true;
      fresh.line := (arrival - 1) % 2;
      if ((arrival - 1) / 2) % 2 = 0 then
        fresh.class := OP_INT;
      else
        fresh.class := OP_FP;
      end;
      fresh.ordered := (arrival - 1) / 4 = 1;
      fresh.seq := accepted[fresh.line];
      accepted[fresh.line] := (accepted[fresh.line] + 1) % VALUES;
      if fresh.ordered then
        fresh.order_seq := order_accepted;
        order_accepted := (order_accepted + 1) % VALUES;
      end;
      waiting[waiting_count] := fresh;
      waiting_count := waiting_count + 1;
    end;
  end;
end;

liveness "every accepted op commits"
  waiting_count = 0 & forall k: age_t do !pipe[k].valid end;

cover "integer ops issue back to back on one line"
  pipe[1].valid & pipe[2].valid & pipe[1].line = pipe[2].line
  & pipe[1].class = OP_INT & pipe[2].class = OP_INT;

cover "FP op forwards to an integer op"
  pipe[1].valid & pipe[5].valid & pipe[1].line = pipe[5].line
  & pipe[1].class = OP_INT & pipe[5].class = OP_FP
  & forall k: 2..4 do !pipe[k].valid | pipe[k].line != pipe[1].line end;

cover "ordered integer op held behind an ordered FP op"
  waiting_count > 0 & waiting[0].ordered & waiting[0].class = OP_INT
  & pipe[1].valid & pipe[1].ordered & pipe[1].class = OP_FP;

cover "release read"
  slot_state[0] = SLOT_READ;
