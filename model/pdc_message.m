const
  DEPTH: 3;
  ADDRS: 2;
  WRITES: 3;
  READS: 1;
  FLUSHES: 2;
  ERRORS: 2;
  DISCARDS: 1;
  RETRY_LIMIT: 1;
  PF_RETRIES: 1;
  CAPACITY: 2;

  -- the run without a power failure is the one that finds a hang in normal operation
  POWER_FAIL: true;

  -- rule choices, each false reproduces a counterexample
  RELEASED_ONLY: true;
  SUPERSEDE_WHEN_YOUNGER_ISSUED: true;
  SUPERSEDE_ONLY_IF_ISSUED: true;
  FAIL_ALL_WAITING: true;
  DISCARD_FAILS_FLUSHES: true;
  DISCARD_CLAMPS_MARKS: true;
  PROTECT_WITHIN_CAPACITY: true;
  PF_RETRY_CAP: true;
  UNPROTECTED_IN_POWER_FAIL: true;
  PF_OVER_CAPACITY_WAITS: true;

  ERROR_DATA: WRITES + 1;

type
  addr_t: scalarset(ADDRS);
  entry_t: 0..DEPTH-1;
  pointer_t: 0..2*DEPTH-1;
  count_t: 0..DEPTH;
  write_t: 1..WRITES;
  write_count_t: 0..WRITES;
  line_t: 0..ERROR_DATA;
  read_t: 0..READS-1;
  flush_t: 0..FLUSHES-1;

  write_state_t: enum {W_HELD, W_RELEASED, W_DROPPED, W_DURABLE, W_LOST};
  drain_t: enum {D_WAITING, D_ISSUED, D_RETRY, D_SUPERSEDED, D_DURABLE, D_LOST};
  step_t: enum {IDLE, STOP, DRAIN, RECORDING, DONE};
  read_state_t: enum {R_NONE, R_HIT, R_MISS, R_MEDIA, R_DONE};
  flush_state_t: enum {F_NONE, F_WAITING, F_DONE};

  -- what the source sent, in acceptance order
  log_t: record
    addr: addr_t;
    state: write_state_t;
    promised: boolean;
  end;

  entry_state_t: record
    write: write_t;
    youngest: boolean;
    youngest_released: boolean;
    newer_valid: boolean;
    newer: entry_t;
    drain: drain_t;
    retries: 0..RETRY_LIMIT;
    successor: entry_t;
    holds: 0..READS;
  end;

  read_state_rec_t: record
    state: read_state_t;
    addr: addr_t;
    expected: write_count_t;
    entry: entry_t;
    mark: pointer_t;
  end;

  flush_rec_t: record
    state: flush_state_t;
    barrier: pointer_t;
    barrier_write: write_count_t;
    failed: boolean;
    loss_seen: boolean;
  end;

  media_write_t: record
    busy: boolean;
    failing: boolean;
  end;

  media_read_t: record
    busy: boolean;
    data: line_t;
  end;

var
  protect: boolean;

  log: array[write_t] of log_t;
  sent: write_count_t;

  entries: array[entry_t] of entry_state_t;
  head: pointer_t;
  issue: pointer_t;
  commit: pointer_t;
  tail: pointer_t;
  reads: array[read_t] of read_state_rec_t;
  flushes: array[flush_t] of flush_rec_t;

  step: step_t;
  pf_retries: 0..PF_RETRIES;
  pf_issued: 0..CAPACITY;
  energy: 0..CAPACITY+PF_RETRIES;
  pf_loss: boolean;
  dirty: boolean;

  errors: 0..ERRORS;
  discards: 0..DISCARDS;

  line: array[addr_t] of line_t;
  last_issued: array[addr_t] of write_count_t;
  media_writes: array[entry_t] of media_write_t;
  media_reads: array[read_t] of media_read_t;
  record_busy: boolean;

-- pointers

function distance(origin: pointer_t; target: pointer_t): 0..2*DEPTH-1;
begin
  return (target + 2*DEPTH - origin) % (2*DEPTH);
end;

function offset(e: entry_t): count_t;
begin
  return (e + DEPTH - head % DEPTH) % DEPTH;
end;

function valid(e: entry_t): boolean;
begin
  return offset(e) < distance(head, tail);
end;

function released(e: entry_t): boolean;
begin
  return offset(e) < distance(head, commit);
end;

function finished(e: entry_t): boolean;
begin
  return entries[e].drain = D_DURABLE | entries[e].drain = D_LOST;
end;

-- pointers are compared back from tail, because a flush barrier may lie behind head
-- while its response waits
function beyond(p: pointer_t; e: entry_t): boolean;
begin
  return distance(p, tail) < distance(head, tail) - offset(e);
end;

function after(p: pointer_t; q: pointer_t): boolean;
begin
  return distance(p, tail) < distance(q, tail);
end;

function addr_of(e: entry_t): addr_t;
begin
  return log[entries[e].write].addr;
end;

function youngest_count(a: addr_t): count_t;
var n: count_t;
begin
  n := 0;
  for e: entry_t do
    if valid(e) then
      if entries[e].youngest & addr_of(e) = a then
        n := n + 1;
      end;
    end;
  end;
  return n;
end;

function in_flight(e: entry_t): boolean;
begin
  if entries[e].drain = D_SUPERSEDED then
    return entries[entries[e].successor].drain = D_ISSUED;
  end;
  return entries[e].drain = D_ISSUED;
end;

function usage(): count_t;
var n: count_t;
begin
  n := 0;
  for e: entry_t do
    if valid(e) & released(e) & !finished(e) then
      n := n + 1;
    end;
  end;
  return n;
end;

-- part of the hold-up energy is spent once the sequence has started, so usage within
-- the capacity no longer shows that the rest is covered
function protected(): boolean;
begin
  return protect & (usage() <= CAPACITY | !PROTECT_WITHIN_CAPACITY)
         & (step = IDLE | !UNPROTECTED_IN_POWER_FAIL);
end;

function spec_protected(): boolean;
begin
  return protect & usage() <= CAPACITY & step = IDLE;
end;

function pf_started(): boolean;
begin
  return step != IDLE;
end;

function oldest_miss(): 0..READS;
begin
  for r: read_t do
    if reads[r].state = R_MISS then
      return r;
    end;
  end;
  return READS;
end;

function retry_waiting(): boolean;
begin
  return exists e: entry_t do valid(e) & entries[e].drain = D_RETRY end;
end;

function retry_possible(): boolean;
begin
  return retry_waiting() & (pf_retries < PF_RETRIES | !PF_RETRY_CAP);
end;

function media_busy(): boolean;
begin
  return record_busy
         | exists e: entry_t do media_writes[e].busy end
         | exists r: read_t do media_reads[r].busy end;
end;

-- losses

procedure fail_flushes(e: entry_t);
var first: boolean;
begin
  first := true;
  for f: flush_t do
    if flushes[f].state = F_WAITING & beyond(flushes[f].barrier, e) then
      if first | FAIL_ALL_WAITING then
        flushes[f].failed := true;
      end;
      first := false;
    end;
  end;
end;

procedure note_loss(w: write_t);
begin
  for f: flush_t do
    if flushes[f].state = F_WAITING & w <= flushes[f].barrier_write then
      flushes[f].loss_seen := true;
    end;
  end;
end;

procedure make_lost(e: entry_t);
begin
  entries[e].drain := D_LOST;
  undefine entries[e].retries;
  undefine entries[e].successor;
  log[entries[e].write].state := W_LOST;
  note_loss(entries[e].write);
  fail_flushes(e);
  if pf_started() then
    pf_loss := true;
  end;
end;

procedure make_durable(e: entry_t);
begin
  entries[e].drain := D_DURABLE;
  undefine entries[e].retries;
  undefine entries[e].successor;
  log[entries[e].write].state := W_DURABLE;
end;

-- entries that wait on e take its outcome
procedure hand_on(e: entry_t);
begin
  for o: entry_t do
    if o != e & valid(o) & entries[o].drain = D_SUPERSEDED & entries[o].successor = e then
      if entries[e].drain = D_DURABLE then
        make_durable(o);
      elsif entries[e].drain = D_LOST then
        make_lost(o);
      elsif entries[e].drain = D_SUPERSEDED then
        entries[o].successor := entries[e].successor;
      end;
    end;
  end;
end;

-- a discard, or the drop at the start of the power-fail drain
procedure drop_unreleased();
var p: pointer_t;
    e: entry_t;
begin
  p := commit;
  while p != tail do
    e := p % DEPTH;
    log[entries[e].write].state := W_DROPPED;
    note_loss(entries[e].write);
    if entries[e].holds = 0 then
      undefine entries[e].write;
    end;
    undefine entries[e].youngest;
    undefine entries[e].youngest_released;
    undefine entries[e].newer_valid;
    undefine entries[e].newer;
    undefine entries[e].drain;
    undefine entries[e].retries;
    undefine entries[e].successor;
    p := (p + 1) % (2*DEPTH);
  end;

  for f: flush_t do
    if flushes[f].state = F_WAITING & after(flushes[f].barrier, commit) & DISCARD_FAILS_FLUSHES then
      flushes[f].failed := true;
    end;
  end;

  for r: read_t do
    if reads[r].state = R_MISS & after(reads[r].mark, commit) & DISCARD_CLAMPS_MARKS then
      reads[r].mark := commit;
    end;
  end;

  tail := commit;
  for o: entry_t do
    if valid(o) then
      entries[o].youngest := entries[o].youngest_released;
      if entries[o].newer_valid then
        if !valid(entries[o].newer) then
          entries[o].newer_valid := false;
          undefine entries[o].newer;
        end;
      end;
    end;
  end;
end;

-- a retry decided before the power failure counts against the reserve too, so every
-- waiting retry is given up once the reserve is spent
procedure give_up_retries();
begin
  if pf_started() & pf_retries >= PF_RETRIES & PF_RETRY_CAP then
    for e: entry_t do
      if valid(e) then
        if entries[e].drain = D_RETRY then
          make_lost(e);
          hand_on(e);
        end;
      end;
    end;
  end;
end;

procedure start_drain();
begin
  drop_unreleased();
  step := DRAIN;
end;

-- media command port

procedure send_write(e: entry_t; failing: boolean);
var w: write_t;
    a: addr_t;
begin
  w := entries[e].write;
  a := log[w].addr;
  assert log[w].state = W_RELEASED "unreleased write reached the media";
  assert last_issued[a] <= w "writes to one address reached the media out of order";
  assert !media_writes[e].busy "write id reused while in flight";
  media_writes[e].busy := true;
  media_writes[e].failing := failing;
  last_issued[a] := w;
  if failing then
    line[a] := ERROR_DATA;
    errors := errors + 1;
  else
    line[a] := w;
  end;
  entries[e].drain := D_ISSUED;
  if pf_started() then
    assert energy > 0 "write issued with the hold-up energy spent";
    energy := energy - 1;
  end;
end;

function may_issue(): boolean;
var r: 0..READS;
begin
  if issue = (RELEASED_ONLY ? commit : tail) | retry_waiting() then
    return false;
  end;
  if step = RECORDING | step = DONE | (pf_started() & energy = 0) then
    return false;
  end;
  -- past the capacity a line waits for every earlier outcome, so that it never spends
  -- the energy of a retry that a promised line may still need
  if pf_started() & pf_issued = CAPACITY & PF_OVER_CAPACITY_WAITS then
    for e: entry_t do
      if valid(e) & offset(e) < distance(head, issue) & !finished(e) then
        return false;
      end;
    end;
  end;
  r := oldest_miss();
  if r < READS then
    if distance(head, issue) >= distance(head, reads[r].mark) then
      return false;
    end;
  end;
  return true;
end;

procedure respond_read(r: read_t; data: line_t);
var expected: write_count_t;
begin
  assert reads[r].state = R_HIT | reads[r].state = R_MEDIA "read response for a read not waiting";
  expected := reads[r].expected;
  if data = ERROR_DATA then
    assert expected != 0 & log[expected].state = W_LOST
      "read returned an error although its latest earlier write is not lost";
  else
    assert data = expected "read did not return the latest earlier write";
  end;
  reads[r].state := R_DONE;
  undefine reads[r].addr;
  undefine reads[r].expected;
  undefine reads[r].entry;
  undefine reads[r].mark;
end;

procedure check_promises();
begin
  for w: write_t do
    if w <= sent & log[w].promised then
      assert log[w].state = W_DURABLE | log[w].state = W_LOST
             | exists e: entry_t do valid(e) & entries[e].write = w & in_flight(e) end
        "promised write left unwritten when the hold-up energy ran out";
    end;
  end;
end;

-- a write lost before the power failure was reported then and leaves its line reading an error
procedure check_clean_end();
var latest: write_count_t;
begin
  for w: write_t do
    if w <= sent & log[w].state != W_DROPPED then
      assert log[w].state = W_DURABLE | log[w].state = W_LOST "released write not durable at a clean end";
    end;
  end;
  for a: addr_t do
    latest := 0;
    for w: write_t do
      if w <= sent & log[w].addr = a & log[w].state != W_DROPPED then
        latest := w;
      end;
    end;
    if latest = 0 then
      assert line[a] = 0 "media line written with no write to it";
    elsif log[latest].state = W_LOST then
      assert line[a] = ERROR_DATA "media line of a lost write reads without an error";
    else
      assert line[a] = latest "media does not hold the latest write at a clean end";
    end;
  end;
end;

-- a flush takes its status in the cycle its condition holds, and only its response
-- waits for the port, so completion is evaluated after every step
procedure settle_flushes();
begin
  for f: flush_t do
    if flushes[f].state = F_WAITING then
      if flushes[f].failed then
        assert flushes[f].loss_seen "flush failed with no write before it lost";
        flushes[f].state := F_DONE;
      elsif distance(flushes[f].barrier, tail) >= distance(head, tail)
            | (protected() & distance(flushes[f].barrier, tail) >= distance(commit, tail)) then
        assert !flushes[f].loss_seen "flush completed OK after a write before it was lost";
        for w: write_t do
          if w <= flushes[f].barrier_write & log[w].state != W_DROPPED & log[w].state != W_LOST then
            assert log[w].state = W_DURABLE | (spec_protected() & log[w].state = W_RELEASED)
              "flush completed OK while a write before it can be lost";
            log[w].promised := true;
          end;
        end;
        flushes[f].state := F_DONE;
      end;
      if flushes[f].state = F_DONE then
        undefine flushes[f].barrier;
        undefine flushes[f].barrier_write;
        undefine flushes[f].failed;
        undefine flushes[f].loss_seen;
      end;
    end;
  end;
end;

-- request port

ruleset a: addr_t do
  rule "write accepted"
    step = IDLE & sent < WRITES & distance(head, tail) < DEPTH & entries[tail % DEPTH].holds = 0
  ==>
  var e: entry_t;
  begin
    sent := sent + 1;
    log[sent].addr := a;
    log[sent].state := W_HELD;
    log[sent].promised := false;
    e := tail % DEPTH;
    for o: entry_t do
      if valid(o) then
        if entries[o].youngest & addr_of(o) = a then
          entries[o].youngest := false;
          entries[o].newer_valid := true;
          entries[o].newer := e;
        end;
      end;
    end;
    entries[e].write := sent;
    entries[e].youngest := true;
    entries[e].youngest_released := false;
    entries[e].newer_valid := false;
    undefine entries[e].newer;
    entries[e].drain := D_WAITING;
    entries[e].retries := 0;
    undefine entries[e].successor;
    tail := (tail + 1) % (2*DEPTH);
    settle_flushes();
  end;
end;

ruleset r: read_t; a: addr_t do
  rule "read accepted"
    step = IDLE & reads[r].state = R_NONE & (r = 0 | reads[r = 0 ? 0 : r - 1].state != R_NONE)
  ==>
  var hits: count_t;
  begin
    reads[r].addr := a;
    reads[r].expected := 0;
    for w: write_t do
      if w <= sent & log[w].addr = a & log[w].state != W_DROPPED then
        reads[r].expected := w;
      end;
    end;

    hits := 0;
    for e: entry_t do
      if valid(e) then
        if entries[e].youngest & addr_of(e) = a then
          hits := hits + 1;
          reads[r].entry := e;
        end;
      end;
    end;
    assert hits <= 1 "two youngest entries for one address";
    if hits = 1 then
      reads[r].state := R_HIT;
      entries[reads[r].entry].holds := entries[reads[r].entry].holds + 1;
    else
      reads[r].state := R_MISS;
      reads[r].mark := tail;
    end;
    settle_flushes();
  end;
end;

ruleset f: flush_t do
  rule "flush accepted"
    step = IDLE & flushes[f].state = F_NONE & (f = 0 | flushes[f = 0 ? 0 : f - 1].state != F_NONE)
  ==>
  begin
    flushes[f].state := F_WAITING;
    flushes[f].barrier := tail;
    flushes[f].barrier_write := sent;
    flushes[f].failed := false;
    flushes[f].loss_seen := false;
    settle_flushes();
  end;
end;

-- commit port

rule "commit accepted"
  (step = IDLE & commit != tail) | step = STOP
==>
var p: pointer_t;
begin
  p := commit;
  while p != tail do
    log[entries[p % DEPTH].write].state := W_RELEASED;
    p := (p + 1) % (2*DEPTH);
  end;
  commit := tail;
  for e: entry_t do
    if valid(e) then
      entries[e].youngest_released := entries[e].youngest;
    end;
  end;
  if step = STOP then
    start_drain();
  end;
  settle_flushes();
end;

rule "discard accepted"
  (step = IDLE | step = STOP) & discards < DISCARDS & commit != tail
==>
begin
  discards := discards + 1;
  drop_unreleased();
  if step = STOP then
    step := DRAIN;
  end;
  settle_flushes();
end;

-- drain

ruleset failing: boolean do
  rule "drain issues a write"
    may_issue() & (!failing | errors < ERRORS)
  ==>
  var e: entry_t;
  begin
    e := issue % DEPTH;
    send_write(e, failing);
    issue := (issue + 1) % (2*DEPTH);
    if pf_started() & pf_issued < CAPACITY then
      pf_issued := pf_issued + 1;
    end;
    settle_flushes();
  end;

  ruleset e: entry_t do
    rule "drain retries a write"
      valid(e) & entries[e].drain = D_RETRY & (!failing | errors < ERRORS)
      & step != RECORDING & step != DONE & (!pf_started() | energy > 0)
      & (!pf_started() | pf_retries < PF_RETRIES | !PF_RETRY_CAP)
    ==>
    begin
      entries[e].retries := entries[e].retries + 1;
      if pf_started() & pf_retries < PF_RETRIES then
        pf_retries := pf_retries + 1;
      end;
      send_write(e, failing);
      give_up_retries();
      settle_flushes();
    end;
  end;
end;

ruleset e: entry_t do
  rule "media acknowledges a write"
    media_writes[e].busy
  ==>
  var newer: entry_t;
      supersede: boolean;
  begin
    assert valid(e) "write acknowledge for a free entry";
    assert entries[e].drain = D_ISSUED "write acknowledge for an entry not issued";
    media_writes[e].busy := false;

    if !media_writes[e].failing then
      make_durable(e);
    else
      supersede := false;
      if entries[e].newer_valid then
        newer := entries[e].newer;
        supersede := (SUPERSEDE_WHEN_YOUNGER_ISSUED & entries[newer].drain != D_WAITING)
                     | (!SUPERSEDE_ONLY_IF_ISSUED);
      end;
      if supersede then
        if entries[newer].drain = D_DURABLE then
          make_durable(e);
        elsif entries[newer].drain = D_LOST then
          make_lost(e);
        else
          entries[e].drain := D_SUPERSEDED;
          undefine entries[e].retries;
          if entries[newer].drain = D_SUPERSEDED then
            entries[e].successor := entries[newer].successor;
          else
            entries[e].successor := newer;
          end;
        end;
      elsif entries[e].retries < RETRY_LIMIT & step != RECORDING & step != DONE
            & (!pf_started() | pf_retries < PF_RETRIES | !PF_RETRY_CAP) then
        entries[e].drain := D_RETRY;
      else
        make_lost(e);
      end;
    end;
    undefine media_writes[e].failing;
    hand_on(e);
    settle_flushes();
  end;
end;

rule "head retires"
  head != issue & finished(head % DEPTH)
==>
var e: entry_t;
begin
  e := head % DEPTH;
  if entries[e].holds = 0 then
    undefine entries[e].write;
  end;
  undefine entries[e].youngest;
  undefine entries[e].youngest_released;
  undefine entries[e].newer_valid;
  undefine entries[e].newer;
  undefine entries[e].drain;
  undefine entries[e].retries;
  undefine entries[e].successor;
  head := (head + 1) % (2*DEPTH);
  settle_flushes();
end;

-- reads

ruleset r: read_t do
  rule "hit data returned"
    reads[r].state = R_HIT
  ==>
  var e: entry_t;
  begin
    e := reads[r].entry;
    assert entries[e].holds > 0 "hit without a hold on its entry";
    respond_read(r, entries[e].write);
    entries[e].holds := entries[e].holds - 1;
    if entries[e].holds = 0 & !valid(e) then
      undefine entries[e].write;
    end;
    settle_flushes();
  end;

  rule "miss issued"
    reads[r].state = R_MISS & oldest_miss() = r & step != RECORDING & step != DONE
  ==>
  begin
    assert !media_reads[r].busy "read id reused while in flight";
    media_reads[r].busy := true;
    media_reads[r].data := line[reads[r].addr];
    reads[r].state := R_MEDIA;
    undefine reads[r].mark;
    settle_flushes();
  end;

  rule "media returns read data"
    media_reads[r].busy
  ==>
  begin
    assert reads[r].state = R_MEDIA "read data for a read not in flight";
    respond_read(r, media_reads[r].data);
    media_reads[r].busy := false;
    undefine media_reads[r].data;
    settle_flushes();
  end;
end;

-- power failure

rule "power fails"
  POWER_FAIL & step = IDLE
==>
begin
  step := STOP;
  energy := CAPACITY + PF_RETRIES;
  give_up_retries();
  settle_flushes();
end;

rule "commit wait expires"
  step = STOP
==>
begin
  start_drain();
  settle_flushes();
end;

rule "drain finished, record issued"
  step = DRAIN & issue = commit & !retry_waiting()
  & forall e: entry_t do !valid(e) | !released(e) | finished(e) end
==>
begin
  step := RECORDING;
  record_busy := true;
  settle_flushes();
end;

rule "hold-up energy runs out"
  (step = STOP | step = DRAIN) & energy = 0 & (issue != commit | retry_possible())
==>
begin
  check_promises();
  dirty := true;
  step := RECORDING;
  record_busy := true;
  settle_flushes();
end;

rule "media acknowledges the record"
  record_busy
==>
begin
  assert step = RECORDING "record acknowledge outside the record step";
  record_busy := false;
  step := DONE;
  if !dirty & !pf_loss then
    check_clean_end();
  end;
  settle_flushes();
end;

-- nothing left to do
rule "quiet"
  !media_busy()
  & ((step = IDLE & head = tail & forall r: read_t do reads[r].state = R_NONE | reads[r].state = R_DONE end
      & forall f: flush_t do flushes[f].state != F_WAITING end)
     | step = DONE)
==>
begin
end;

ruleset p: boolean do
  startstate
  begin
    protect := p;
    undefine log;
    sent := 0;
    undefine entries;
    for e: entry_t do
      entries[e].holds := 0;
    end;
    head := 0;
    issue := 0;
    commit := 0;
    tail := 0;
    undefine reads;
    for r: read_t do
      reads[r].state := R_NONE;
    end;
    undefine flushes;
    for f: flush_t do
      flushes[f].state := F_NONE;
    end;
    step := IDLE;
    pf_retries := 0;
    pf_issued := 0;
    energy := 0;
    pf_loss := false;
    dirty := false;
    errors := 0;
    discards := 0;
    for a: addr_t do
      line[a] := 0;
      last_issued[a] := 0;
    end;
    undefine media_writes;
    for e: entry_t do
      media_writes[e].busy := false;
    end;
    undefine media_reads;
    for r: read_t do
      media_reads[r].busy := false;
    end;
    record_busy := false;
  end;
end;

invariant "issue between head and commit"
  distance(head, issue) <= distance(head, tail)
  & (!RELEASED_ONLY | distance(head, issue) <= distance(head, commit))
  & distance(head, commit) <= distance(head, tail);

invariant "at most one youngest entry per address"
  forall a: addr_t do youngest_count(a) <= 1 end;
