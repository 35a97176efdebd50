const
  DEPTH: 3;
  ADDRS: 2;
  READS: 2;

  -- rule choices, each false reproduces a counterexample
  MISS_MARK: true;
  DISCARD_QUIET: true;
  COMMIT_COPIES_UPDATED: true;
  HIT_HOLD: true;
  CLAMP_INTAKE_MARKS: true;

type
  addr_t: scalarset(ADDRS);
  entry_t: 0..DEPTH-1;
  pointer_t: 0..2*DEPTH-1;
  count_t: 0..DEPTH;
  read_count_t: 0..READS;
  queue_t: 0..READS-1;
  stage_t: enum {S_NONE, S_WRITE, S_READ};

  entry_state_t: record
    valid: boolean;
    addr: addr_t;
    youngest: boolean;
    youngest_released: boolean;
    newer_valid: boolean;
    newer: entry_t;
    holds: read_count_t;
    issued: boolean;
    finished: boolean;
    -- toggles at each allocation, so that a reused entry can be told apart
    generation: boolean;
  end;

  -- a read from acceptance until it is a hit or issued to the media
  read_t: record
    addr: addr_t;
    mark: pointer_t;
    expected_valid: boolean;
    expected: entry_t;
    expected_generation: boolean;
    later: array[entry_t] of boolean;
  end;

  lookup_t: record
    kind: stage_t;
    addr: addr_t;
    entry: entry_t;
    read: read_t;
  end;

  index_t: record
    valid: boolean;
    read: read_t;
    match: array[entry_t] of boolean;
  end;

  hit_t: record
    entry: entry_t;
    generation: boolean;
  end;

var
  entries: array[entry_t] of entry_state_t;
  head: pointer_t;
  issue: pointer_t;
  commit: pointer_t;
  tail: pointer_t;

  lookup: lookup_t;
  index: index_t;
  hits: array[queue_t] of hit_t;
  hit_count: read_count_t;
  misses: array[queue_t] of read_t;
  miss_count: read_count_t;

function distance(origin: pointer_t; target: pointer_t): 0..2*DEPTH-1;
begin
  return (target + 2*DEPTH - origin) % (2*DEPTH);
end;

function next_pointer(p: pointer_t): pointer_t;
begin
  return (p + 1) % (2*DEPTH);
end;

function after(p: pointer_t; q: pointer_t): boolean;
begin
  return distance(p, tail) < distance(q, tail);
end;

function reads_waiting(): read_count_t;
var n: read_count_t;
begin
  n := hit_count + miss_count;
  if index.valid then
    n := n + 1;
  end;
  if lookup.kind = S_READ then
    n := n + 1;
  end;
  return n;
end;

function youngest_count(a: addr_t; released_only: boolean): count_t;
var n: count_t;
begin
  n := 0;
  for e: entry_t do
    if entries[e].valid then
      if entries[e].addr = a & (released_only ? entries[e].youngest_released : entries[e].youngest) then
        n := n + 1;
      end;
    end;
  end;
  return n;
end;

function position(e: entry_t): count_t;
begin
  return (e + DEPTH - head % DEPTH) % DEPTH;
end;

-- a read that has not matched and is not yet at the media
function read_to_media(r: read_t): boolean;
begin
  if !r.expected_valid then
    return true;
  end;
  return !entries[r.expected].valid | entries[r.expected].generation != r.expected_generation;
end;

procedure check_issue(e: entry_t);
begin
  if lookup.kind = S_READ then
    if read_to_media(lookup.read) then
      assert !(lookup.read.addr = entries[e].addr & lookup.read.later[e])
        "write reached the media ahead of an earlier read miss";
    end;
  end;
  if index.valid then
    if forall o: entry_t do !index.match[o] end then
      assert !(index.read.addr = entries[e].addr & index.read.later[e])
        "write reached the media ahead of an earlier read miss";
    end;
  end;
  for q: queue_t do
    if q < miss_count then
      assert !(misses[q].addr = entries[e].addr & misses[q].later[e])
        "write reached the media ahead of an earlier read miss";
    end;
  end;
end;

procedure clamp(var r: read_t);
begin
  if after(r.mark, commit) then
    r.mark := commit;
  end;
end;

-- a hold outlives the entry, which is then not reused until the hit has its data
procedure clear_entry(e: entry_t);
var generation: boolean;
    holds: read_count_t;
begin
  generation := entries[e].generation;
  holds := entries[e].holds;
  undefine entries[e];
  entries[e].valid := false;
  entries[e].generation := generation;
  entries[e].holds := holds;
end;

-- one clock cycle; request 0 none, 1 write, 2 read; port 0 hit and miss, 1 drain, 2 stall;
-- commit port 0 idle, 1 commit, 2 discard

ruleset request: 0..2; a: addr_t; port: 0..2; command: 0..2 do
  rule "cycle"
    (request != 1 | (distance(head, tail) < DEPTH
                     & (entries[tail % DEPTH].holds = 0 | !HIT_HOLD) & command != 2))
    & (request != 2 | (reads_waiting() < READS & command != 2))
    & (command != 1 | commit != tail)
    & (command != 2 | (commit != tail & (lookup.kind != S_WRITE | !DISCARD_QUIET)))
  ==>
  var youngest_next: array[entry_t] of boolean;
      newer_valid_next: array[entry_t] of boolean;
      newer_next: array[entry_t] of entry_t;
      match: array[entry_t] of boolean;
      matches: count_t;
      tail_start: pointer_t;
      read: read_t;
      e: entry_t;
      p: pointer_t;
      oldest_mark: pointer_t;
      held: boolean;
  begin
    tail_start := tail;
    for o: entry_t do
      if entries[o].valid then
        youngest_next[o] := entries[o].youngest;
        newer_valid_next[o] := entries[o].newer_valid;
        if entries[o].newer_valid then
          newer_next[o] := entries[o].newer;
        end;
      end;
    end;

    -- discard restores the released flags
    if command = 2 then
      p := commit;
      while p != tail do
        youngest_next[p % DEPTH] := false;
        p := next_pointer(p);
      end;
      for o: entry_t do
        if entries[o].valid & position(o) < distance(head, commit) then
          youngest_next[o] := entries[o].youngest_released;
        end;
      end;
    end;

    -- lookup stage
    if lookup.kind = S_WRITE then
      for o: entry_t do
        if o != lookup.entry & entries[o].valid then
          if entries[o].youngest & entries[o].addr = lookup.addr then
            youngest_next[o] := false;
            newer_valid_next[o] := true;
            newer_next[o] := lookup.entry;
          end;
        end;
      end;
      youngest_next[lookup.entry] := true;
    elsif lookup.kind = S_READ then
      matches := 0;
      for o: entry_t do
        match[o] := false;
        if entries[o].valid then
          if entries[o].youngest & entries[o].addr = lookup.read.addr then
            match[o] := true;
            matches := matches + 1;
          end;
        end;
      end;
      assert matches <= 1 "read matched two entries";
      if read_to_media(lookup.read) then
        assert matches = 0 "read matched an entry other than its latest earlier write";
      else
        assert matches = 1 & match[lookup.read.expected] "read lookup missed its latest earlier write";
      end;
    end;

    -- index stage
    if index.valid then
      held := false;
      for o: entry_t do
        if index.match[o] then
          hits[hit_count].entry := o;
          hits[hit_count].generation := index.read.expected_generation;
          held := true;
        end;
      end;
      if held then
        hit_count := hit_count + 1;
      else
        misses[miss_count] := index.read;
        miss_count := miss_count + 1;
      end;
    end;

    -- data RAM and media command port
    if port = 0 then
      if hit_count > 0 then
        e := hits[0].entry;
        assert entries[e].generation = hits[0].generation "hit read an entry reused by a later write";
        if HIT_HOLD then
          entries[e].holds := entries[e].holds - 1;
        end;
        for q: queue_t do
          if q + 1 < hit_count then
            hits[q] := hits[q + 1];
          end;
        end;
        hit_count := hit_count - 1;
        undefine hits[hit_count];
      end;
      if miss_count > 0 then
        for q: queue_t do
          if q + 1 < miss_count then
            misses[q] := misses[q + 1];
          end;
        end;
        miss_count := miss_count - 1;
        undefine misses[miss_count];
      end;
    elsif port = 1 & issue != commit then
      oldest_mark := tail;
      if miss_count > 0 & MISS_MARK then
        oldest_mark := misses[0].mark;
      end;
      if miss_count = 0 | !MISS_MARK | distance(head, issue) < distance(head, oldest_mark) then
        e := issue % DEPTH;
        check_issue(e);
        entries[e].issued := true;
        issue := next_pointer(issue);
      end;
    end;

    -- retirement
    if head != issue then
      e := head % DEPTH;
      if entries[e].finished then
        youngest_next[e] := false;
        newer_valid_next[e] := false;
        clear_entry(e);
        head := next_pointer(head);
      end;
    end;

    -- flags
    for o: entry_t do
      if entries[o].valid then
        if command = 1 then
          entries[o].youngest_released := COMMIT_COPIES_UPDATED ? youngest_next[o] : entries[o].youngest;
        end;
        entries[o].youngest := youngest_next[o];
        entries[o].newer_valid := newer_valid_next[o];
        if newer_valid_next[o] then
          entries[o].newer := newer_next[o];
        end;
      end;
    end;

    -- the hold is taken from the match vector as it is registered
    if lookup.kind = S_READ & HIT_HOLD then
      for o: entry_t do
        if match[o] then
          entries[o].holds := entries[o].holds + 1;
        end;
      end;
    end;

    -- commit port
    if command = 1 then
      commit := tail;
    elsif command = 2 then
      p := commit;
      while p != tail do
        e := p % DEPTH;
        clear_entry(e);
        p := next_pointer(p);
      end;
      for o: entry_t do
        if entries[o].valid then
          if entries[o].newer_valid then
            if !entries[entries[o].newer].valid then
              entries[o].newer_valid := false;
              undefine entries[o].newer;
            end;
          end;
        end;
      end;
      for q: queue_t do
        if q < miss_count then
          clamp(misses[q]);
        end;
      end;
      if CLAMP_INTAKE_MARKS then
        if lookup.kind = S_READ then
          clamp(lookup.read);
        end;
        if index.valid then
          clamp(index.read);
        end;
      end;
      tail := commit;
    end;

    -- pipeline registers advance
    if lookup.kind = S_READ then
      index.valid := true;
      index.read := lookup.read;
      for o: entry_t do
        index.match[o] := match[o];
      end;
    else
      index.valid := false;
      undefine index.read;
      undefine index.match;
    end;
    undefine lookup;
    lookup.kind := S_NONE;

    -- intake
    if request = 1 then
      e := tail_start % DEPTH;
      assert !entries[e].valid "write allocated a valid entry";
      entries[e].valid := true;
      entries[e].addr := a;
      entries[e].youngest := false;
      entries[e].youngest_released := false;
      entries[e].newer_valid := false;
      entries[e].issued := false;
      entries[e].finished := false;
      entries[e].generation := !entries[e].generation;
      if index.valid then
        index.read.later[e] := index.read.addr = a;
      end;
      for q: queue_t do
        if q < miss_count then
          misses[q].later[e] := misses[q].addr = a;
        end;
      end;
      lookup.kind := S_WRITE;
      lookup.addr := a;
      lookup.entry := e;
      tail := next_pointer(tail_start);
    elsif request = 2 then
      read.addr := a;
      read.mark := tail_start;
      read.expected_valid := false;
      for o: entry_t do
        read.later[o] := false;
      end;
      p := head;
      while p != tail_start do
        if entries[p % DEPTH].valid then
          if entries[p % DEPTH].addr = a then
            read.expected_valid := true;
            read.expected := p % DEPTH;
            read.expected_generation := entries[p % DEPTH].generation;
          end;
        end;
        p := next_pointer(p);
      end;
      lookup.kind := S_READ;
      lookup.read := read;
    end;
  end;
end;

ruleset e: entry_t do
  rule "media acknowledges a write"
    entries[e].valid & entries[e].issued & !entries[e].finished
  ==>
  begin
    entries[e].finished := true;
  end;
end;

startstate
begin
  undefine entries;
  for e: entry_t do
    entries[e].valid := false;
    entries[e].holds := 0;
    entries[e].generation := false;
  end;
  head := 0;
  issue := 0;
  commit := 0;
  tail := 0;
  undefine lookup;
  lookup.kind := S_NONE;
  undefine index;
  index.valid := false;
  undefine hits;
  hit_count := 0;
  undefine misses;
  miss_count := 0;
end;

invariant "at most one youngest entry per address"
  forall a: addr_t do youngest_count(a, false) <= 1 & youngest_count(a, true) <= 1 end;

invariant "pointers in order"
  distance(head, issue) <= distance(head, commit)
  & distance(head, commit) <= distance(head, tail)
  & distance(head, tail) <= DEPTH;

invariant "entries valid between head and tail"
  forall e: entry_t do
    entries[e].valid = (position(e) < distance(head, tail))
  end;

invariant "newer link names a younger entry of the same address"
  forall e: entry_t do
    entries[e].valid ->
      (entries[e].newer_valid ->
         (entries[entries[e].newer].valid & entries[entries[e].newer].addr = entries[e].addr
          & position(entries[e].newer) > position(e)))
  end;
