const
  SEQ_MOD: 8;
  SEQ_WINDOW: 7;
  EPISODE_MOD: 4;
  DEPTH: 4;
  CLASSES: 2;
  WRITES: 1;
  WRITE_CLASSES: 1;
  CHANNEL_DEPTH: 1;
  MAX_SKEW: 1;
  MAX_FENCE_WAIT: 2;
  MAX_FAULTS: 1;
  MAX_REQUESTS: 1;
  MAX_REPARTITIONS: 1;

  -- the liveness run uses a smaller configuration, set by the make fragment
  CHECK_LIVENESS: false;

  -- rule choices, each false reproduces the counterexample of the plan
  FENCE_BY_DELIVERY: true;
  SYNC_RESTART: true;
  EPISODES: true;
  FREEZE_GRANT: true;

  MODULE: 0;
  HOST: 1;

type
  side_t: 0..1;
  class_t: 0..CLASSES-1;
  seq_t: 0..SEQ_MOD-1;
  episode_t: 0..EPISODE_MOD-1;
  count_t: 0..DEPTH;
  write_id_t: 0..WRITES-1;
  write_count_t: 0..WRITES;
  fill_t: 0..CHANNEL_DEPTH;
  index_t: 0..CHANNEL_DEPTH-1;
  slot_index_t: 0..DEPTH-1;
  credits_t: array[class_t] of count_t;

  kind_t: enum {NOP, PAYLOAD, CONTROL};
  link_t: enum {DRAIN, CONTAIN, SYNC, ACTIVE};
  write_state_t: enum {W_IDLE, W_WIRE, W_LOST, W_BUFFER, W_MEDIA, W_DONE, W_DROPPED};
  view_t: enum {V_NONE, V_OUT, V_PERSIST, V_POISON};

  flit_t: record
    kind: kind_t;
    seq: seq_t;
    viral: boolean;
    bad: boolean;
    slot_valid: boolean;
    slot_class: class_t;
    slot_id: write_id_t;
    returns: credits_t;
    last_clean: seq_t;
    cold: boolean;
    ack: boolean;
    episode: episode_t;
    grant: credits_t;
  end;

  channel_t: record
    fill: fill_t;
    flits: array[index_t] of flit_t;
  end;

  entry_t: record
    class: class_t;
    id: write_id_t;
  end;

  end_t: record
    state: link_t;
    cold: boolean;
    tx_seq: seq_t;
    rx_expected: seq_t;
    last_clean: seq_t;
    episode: episode_t;
    stop_seq: seq_t;
    fence_wait: 0..MAX_FENCE_WAIT;
    held: boolean;
    ack_sent: boolean;
    partner_next: seq_t;
    partner_grant: credits_t;
    credits: credits_t;
    owned: credits_t;
    limit: credits_t;
    frozen: credits_t;
    pending: credits_t;
    fill: count_t;
    buffer: array[slot_index_t] of entry_t;
    commit: boolean;
    next_write: array[class_t] of write_count_t;
  end;

  write_t: record
    state: write_state_t;
    view: view_t;
    seq: seq_t;
    old: boolean;
  end;

var
  link: array[side_t] of end_t;
  wire: array[side_t] of channel_t;
  writes: array[class_t] of array[write_id_t] of write_t;
  delivered: array[class_t] of write_count_t;
  faults: 0..MAX_FAULTS;
  requests: 0..MAX_REQUESTS;
  repartitions: 0..MAX_REPARTITIONS;
  damaged: array[side_t] of boolean;
  skew: -MAX_SKEW..MAX_SKEW;

-- sequence arithmetic

function next_seq(s: seq_t): seq_t;
begin
  return (s + 1) % SEQ_MOD;
end;

function prev_seq(s: seq_t): seq_t;
begin
  return (s + SEQ_MOD - 1) % SEQ_MOD;
end;

function distance(origin: seq_t; target: seq_t): seq_t;
begin
  return (target + SEQ_MOD - origin) % SEQ_MOD;
end;

-- both transmitters run at the flit rate, so neither gets ahead by more than MAX_SKEW flits

function may_send(s: side_t): boolean;
begin
  return wire[s].fill < CHANNEL_DEPTH
         & ((s = MODULE & skew < MAX_SKEW) | (s = HOST & skew > -MAX_SKEW));
end;

function newer(theirs: episode_t; ours: episode_t): boolean;
begin
  return EPISODES & (theirs + EPISODE_MOD - ours) % EPISODE_MOD = 1;
end;

function class_fill(s: side_t; c: class_t): count_t;
var n: count_t;
begin
  n := 0;
  for i: slot_index_t do
    if i < link[s].fill & link[s].buffer[i].class = c then
      n := n + 1;
    end;
  end;
  return n;
end;

function wire_slots(s: side_t; c: class_t): count_t;
var n: count_t;
begin
  n := 0;
  for i: index_t do
    if i < wire[s].fill & !wire[s].flits[i].bad & wire[s].flits[i].kind = PAYLOAD
       & wire[s].flits[i].slot_valid & wire[s].flits[i].slot_class = c then
      n := n + 1;
    end;
  end;
  return n;
end;

function wire_returns(s: side_t; c: class_t): count_t;
var n: count_t;
begin
  n := 0;
  for i: index_t do
    if i < wire[s].fill & !wire[s].flits[i].bad & wire[s].flits[i].kind != CONTROL then
      n := n + wire[s].flits[i].returns[c];
    end;
  end;
  return n;
end;

function owned_total(s: side_t): 0..DEPTH*CLASSES;
var n: 0..DEPTH*CLASSES;
begin
  n := 0;
  for c: class_t do
    n := n + link[s].owned[c];
  end;
  return n;
end;

function write_outstanding(): boolean;
begin
  return exists c: class_t do exists i: write_id_t do writes[c][i].view = V_OUT end end;
end;

-- containment entry

procedure enter_contain(s: side_t; episode: episode_t);
begin
  alias e: link[s] do
    if e.state = ACTIVE & s = HOST & write_outstanding() then
      e.stop_seq := e.tx_seq;
    end;
    e.state := CONTAIN;
    e.fence_wait := 0;
    damaged[1 - s] := false;
    if s = MODULE & !e.cold then
      e.last_clean := prev_seq(e.rx_expected);
    end;
    e.episode := episode;
    e.held := false;
    e.ack_sent := false;
    undefine e.partner_next;
    undefine e.partner_grant;
    undefine e.credits;
    undefine e.frozen;
    undefine e.rx_expected;
    for c: class_t do
      e.pending[c] := 0;
    end;
  end;
end;

procedure trigger(s: side_t);
begin
  enter_contain(s, (link[s].episode + 1) % EPISODE_MOD);
end;

-- sender resolves its outstanding writes on the first message it holds

procedure resolve_writes(s: side_t; f: flit_t);
var lost: boolean;
    window: seq_t;
begin
  if s = HOST then
    alias e: link[s] do
      if isundefined(e.stop_seq) then
        for c: class_t do
          for i: write_id_t do
            assert writes[c][i].view != V_OUT "write outstanding without a payload stop";
          end;
        end;
        return;
      end;
      if !f.cold then
        window := distance(f.last_clean, e.stop_seq);
      end;
      for c: class_t do
        for i: write_id_t do
          alias w: writes[c][i] do
            if w.view = V_OUT then
              lost := f.cold
                      | (!w.old & window < SEQ_WINDOW & distance(f.last_clean, w.seq) != 0
                         & distance(f.last_clean, w.seq) < window);
              if lost then
                assert w.state != W_BUFFER & w.state != W_MEDIA & w.state != W_DONE
                  "write taken as lost reached the module";
                w.view := V_POISON;
              else
                assert w.state = W_DONE "write taken as persistent was not committed";
                w.view := V_PERSIST;
              end;
              undefine w.seq;
              undefine w.old;
            end;
          end;
        end;
      end;
      undefine e.stop_seq;
    end;
  end;
end;

procedure leave_sync(s: side_t);
begin
  alias e: link[s] do
    e.state := ACTIVE;
    if s = HOST then
      e.credits := e.partner_grant;
    else
      e.cold := false;
    end;
    e.rx_expected := e.partner_next;
    if !FREEZE_GRANT then
      e.owned := e.limit;
    end;
    e.held := false;
    e.ack_sent := false;
    undefine e.partner_next;
    undefine e.partner_grant;
    undefine e.frozen;
    undefine e.last_clean;
    undefine e.stop_seq;
  end;
end;

-- clean in-sequence flit in active

procedure accept_flit(s: side_t; f: flit_t);
begin
  alias e: link[s] do
    e.rx_expected := next_seq(e.rx_expected);
    if s = HOST then
      for c: class_t do
        assert e.credits[c] + f.returns[c] <= DEPTH "credit return overflow";
        e.credits[c] := e.credits[c] + f.returns[c];
      end;
    end;
    if f.kind = PAYLOAD & f.slot_valid then
      assert class_fill(s, f.slot_class) < e.owned[f.slot_class] "slot beyond its class credit";
      assert e.fill < DEPTH "slot buffer overflow";
      assert writes[f.slot_class][f.slot_id].view != V_POISON "poisoned write entered the buffer";
      e.buffer[e.fill].class := f.slot_class;
      e.buffer[e.fill].id := f.slot_id;
      e.fill := e.fill + 1;
      writes[f.slot_class][f.slot_id].state := W_BUFFER;
    end;
    if s = MODULE then
      e.commit := true;
    end;
  end;
end;

procedure drop_flit(f: flit_t);
begin
  if !f.bad & f.kind = PAYLOAD & f.slot_valid then
    writes[f.slot_class][f.slot_id].state := W_LOST;
  end;
end;

procedure receive(s: side_t; f: flit_t);
begin
  alias e: link[s] do
    switch e.state
    case ACTIVE:
      if f.bad | f.seq != e.rx_expected then
        drop_flit(f);
        trigger(s);
      elsif f.kind = CONTROL then
        if newer(f.episode, e.episode) then
          enter_contain(s, f.episode);
        else
          e.rx_expected := next_seq(e.rx_expected);
        end;
      elsif f.viral then
        drop_flit(f);
        trigger(s);
      else
        accept_flit(s, f);
      end;

    case DRAIN, CONTAIN:
      drop_flit(f);
      if !f.bad & f.kind = CONTROL & newer(f.episode, e.episode) then
        e.episode := f.episode;
      end;

    case SYNC:
      if f.bad then
        drop_flit(f);
      elsif f.kind = CONTROL then
        if newer(f.episode, e.episode) then
          e.episode := f.episode;
          e.held := false;
          e.ack_sent := false;
        end;
        if f.episode = e.episode | !EPISODES then
          e.held := true;
          e.partner_next := next_seq(f.seq);
          if s = HOST then
            e.partner_grant := f.grant;
          end;
          resolve_writes(s, f);
          if f.ack & e.ack_sent then
            leave_sync(s);
          end;
        end;
      elsif e.held & !f.viral & f.seq = e.partner_next then
        leave_sync(s);
        accept_flit(s, f);
      elsif e.held & !f.viral & SYNC_RESTART then
        drop_flit(f);
        e.rx_expected := e.partner_next;
        trigger(s);
      else
        drop_flit(f);
      end;
    end;
  end;
end;

-- transmit

procedure age_writes(s: side_t);
begin
  if s = HOST then
    for c: class_t do
      for i: write_id_t do
        if writes[c][i].view = V_OUT & distance(writes[c][i].seq, link[s].tx_seq) >= SEQ_WINDOW then
          writes[c][i].old := true;
        end;
      end;
    end;
  end;
end;

procedure send(s: side_t; kind: kind_t; c: class_t);
var f: flit_t;
begin
  alias e: link[s] do
    undefine f;
    f.kind := kind;
    f.seq := e.tx_seq;
    f.viral := e.state != ACTIVE;
    f.bad := false;
    f.slot_valid := false;
    if kind = CONTROL then
      f.ack := e.held;
      f.episode := e.episode;
      e.ack_sent := e.ack_sent | e.held;

      -- the module has no writes of its own in the model, so it reads only the ack and episode of the host
      if s = MODULE then
        f.cold := e.cold;
        if !e.cold then
          f.last_clean := e.last_clean;
        end;
        if FREEZE_GRANT then
          f.grant := e.frozen;
        else
          f.grant := e.limit;
        end;
      end;
    else
      for k: class_t do
        f.returns[k] := 0;
      end;
      if e.state = ACTIVE then
        f.returns := e.pending;
        for k: class_t do
          e.pending[k] := 0;
        end;
      end;
      if kind = PAYLOAD then
        f.slot_valid := true;
        f.slot_class := c;
        f.slot_id := e.next_write[c];
        e.credits[c] := e.credits[c] - 1;
        alias w: writes[c][e.next_write[c]] do
          w.state := W_WIRE;
          w.view := V_OUT;
          w.seq := e.tx_seq;
          w.old := false;
        end;
        e.next_write[c] := e.next_write[c] + 1;
      end;
    end;
    wire[s].flits[wire[s].fill] := f;
    wire[s].fill := wire[s].fill + 1;
    e.tx_seq := next_seq(e.tx_seq);
    if e.state = CONTAIN | e.state = DRAIN then
      e.fence_wait := e.fence_wait + 1;
    end;
    if s = MODULE then
      skew := skew + 1;
    else
      skew := skew - 1;
    end;
    if e.state = ACTIVE then
      age_writes(s);
    end;
  end;
end;

procedure pop(s: side_t; i: index_t);
begin
  for k: index_t do
    if k >= i & k + 1 < wire[s].fill then
      wire[s].flits[k] := wire[s].flits[k + 1];
    end;
  end;
  wire[s].fill := wire[s].fill - 1;
  undefine wire[s].flits[wire[s].fill];
end;

-- rules

ruleset s: side_t do
  -- the media side accepts a fence within a few flits, which bounds the viral flits before it
  rule "send nop"
    may_send(s) & link[s].state != SYNC
    & (link[s].state = ACTIVE | link[s].fence_wait < MAX_FENCE_WAIT)
  ==>
  begin
    send(s, NOP, 0);
  end;

  rule "send control"
    may_send(s) & link[s].state = SYNC
  ==>
  begin
    send(s, CONTROL, 0);
  end;

  rule "receive"
    wire[1 - s].fill > 0
  ==>
  var f: flit_t;
  begin
    f := wire[1 - s].flits[0];
    pop(1 - s, 0);
    receive(s, f);
  end;

  rule "fence accepted"
    (link[s].state = CONTAIN | link[s].state = DRAIN) & link[s].fill = 0
  ==>
  begin
    alias e: link[s] do
      if s = MODULE then
        for c: class_t do
          for i: write_id_t do
            alias w: writes[c][i] do
              if w.state = W_MEDIA then
                if e.state = DRAIN then
                  w.state := W_DROPPED;
                elsif FENCE_BY_DELIVERY | w.seq <= e.last_clean then
                  w.state := W_DONE;
                else
                  w.state := W_DROPPED;
                end;
              end;
            end;
          end;
        end;
      end;
      e.commit := false;
      e.state := SYNC;
      undefine e.fence_wait;
      e.frozen := e.limit;
      e.owned := e.frozen;
      for c: class_t do
        e.pending[c] := 0;
      end;
    end;
  end;

  rule "software containment request"
    s = MODULE & link[s].state = ACTIVE & requests < MAX_REQUESTS
  ==>
  begin
    requests := requests + 1;
    trigger(s);
  end;

  ruleset i: index_t do
    -- one fault kind per direction keeps the run within five minutes
    rule "flit corrupted"
      s = MODULE & i < wire[s].fill & faults < MAX_FAULTS & !wire[s].flits[i].bad
    ==>
    begin
      faults := faults + 1;
      damaged[s] := true;
      drop_flit(wire[s].flits[i]);
      undefine wire[s].flits[i];
      wire[s].flits[i].bad := true;
    end;

    rule "flit lost"
      s = HOST & i < wire[s].fill & faults < MAX_FAULTS
    ==>
    begin
      faults := faults + 1;
      damaged[s] := true;
      drop_flit(wire[s].flits[i]);
      pop(s, i);
    end;
  end;
end;

ruleset c: class_t do
  rule "host sends write"
    c < WRITE_CLASSES & link[HOST].state = ACTIVE & may_send(HOST)
    & link[HOST].credits[c] > 0 & link[HOST].next_write[c] < WRITES
  ==>
  begin
    send(HOST, PAYLOAD, c);
  end;
end;

rule "module delivers slot"
  link[MODULE].fill > 0
==>
var head: entry_t;
begin
  alias e: link[MODULE] do
    head := e.buffer[0];
    for i: slot_index_t do
      if i + 1 < e.fill then
        e.buffer[i] := e.buffer[i + 1];
      end;
    end;
    e.fill := e.fill - 1;
    undefine e.buffer[e.fill];
    assert head.id >= delivered[head.class] "slot delivered out of order or twice";
    delivered[head.class] := head.id + 1;
    writes[head.class][head.id].state := W_MEDIA;
    if e.state = ACTIVE then
      if e.owned[head.class] > e.limit[head.class] then
        e.owned[head.class] := e.owned[head.class] - 1;
      else
        e.pending[head.class] := e.pending[head.class] + 1;
      end;
    end;
  end;
end;

rule "module media accepts commit"
  link[MODULE].commit
==>
begin
  link[MODULE].commit := false;
  for c: class_t do
    for i: write_id_t do
      if writes[c][i].state = W_MEDIA then
        writes[c][i].state := W_DONE;
      end;
    end;
  end;
end;

ruleset c: class_t do
  rule "module grows class"
    link[MODULE].state = ACTIVE & link[MODULE].owned[c] < link[MODULE].limit[c]
    & owned_total(MODULE) < DEPTH
  ==>
  begin
    link[MODULE].owned[c] := link[MODULE].owned[c] + 1;
    link[MODULE].pending[c] := link[MODULE].pending[c] + 1;
  end;

  -- limits change in active in the pipeline model, here only where they meet resync
  rule "module commits new limits"
    repartitions < MAX_REPARTITIONS & link[MODULE].state = SYNC
  ==>
  begin
    repartitions := repartitions + 1;
    link[MODULE].limit[c] := DEPTH / CLASSES + 1;
    link[MODULE].limit[1 - c] := DEPTH / CLASSES - 1;
  end;
end;

startstate
begin
  for s: side_t do
    alias e: link[s] do
      undefine e;
      e.state := DRAIN;
      e.fence_wait := 0;
      e.tx_seq := 0;
      e.episode := 0;
      e.held := false;
      e.ack_sent := false;
      e.fill := 0;
      e.commit := false;
      for c: class_t do
        e.limit[c] := DEPTH / CLASSES;
        e.owned[c] := 0;
        e.pending[c] := 0;
        e.next_write[c] := 0;
      end;
    end;
    undefine wire[s];
    wire[s].fill := 0;
    damaged[s] := false;
  end;
  link[MODULE].cold := true;
  for c: class_t do
    delivered[c] := 0;
    for i: write_id_t do
      undefine writes[c][i];
      writes[c][i].state := W_IDLE;
      writes[c][i].view := V_NONE;
    end;
  end;
  faults := 0;
  skew := 0;
  requests := 0;
  repartitions := 0;
end;

-- properties

invariant "owned credits never exceed the buffer"
  forall s: side_t do owned_total(s) <= DEPTH end;

invariant "credits conserved while both sides are active"
  (link[MODULE].state = ACTIVE & link[HOST].state = ACTIVE & !damaged[HOST] & !damaged[MODULE])
  ->
  forall c: class_t do
    link[HOST].credits[c] + wire_slots(HOST, c) + class_fill(MODULE, c)
    + link[MODULE].pending[c] + wire_returns(MODULE, c) = link[MODULE].owned[c]
  end;

invariant "poisoned write never committed"
  forall c: class_t do forall i: write_id_t do
    writes[c][i].view = V_POISON -> writes[c][i].state != W_DONE
  end end;

invariant "episodes differ by at most one"
  (link[0].episode + EPISODE_MOD - link[1].episode) % EPISODE_MOD != 2;

liveness "link returns to active"
  !CHECK_LIVENESS | (link[MODULE].state = ACTIVE & link[HOST].state = ACTIVE);
