const
  SEQ_MOD: 4;
  MARKER_PERIOD: 2;
  SWITCH_MARGIN: 1;
  MAX_SKEW: 1;
  MAX_BAD: 2;
  MAPS: 3;

  -- rule choices, each false reproduces the counterexample of the plan
  MARKER_ALIGNED: true;
  GRANT_UNTIL_ANNOUNCED: true;
  REQUEST_NUMBERED: true;
  MARKER_ANNOUNCES: true;
  BUSY_UNTIL_RECEIVED: true;

  MODULE: 0;
  HOST: 1;

type
  side_t: 0..1;
  seq_t: 0..SEQ_MOD-1;
  map_t: 0..MAPS-1;
  opcode_t: enum {OP_NONE, OP_REQUEST, OP_GRANT, OP_REJECT, OP_SWITCH};
  role_t: enum {IDLE, REQUESTING, GRANTED, SWITCHING};

  flit_t: record
    seq: seq_t;
    map: map_t;
    marker_map: map_t;
    bad: boolean;
    viral: boolean;
    opcode: opcode_t;
    op_map: map_t;
    op_seq: seq_t;
  end;

  end_t: record
    tx_seq: seq_t;
    tx_map: map_t;
    rx_map: map_t;
    role: role_t;
    target: map_t;
    switch_seq: seq_t;
    switched: boolean;
    announced: boolean;
    reject: boolean;
    rejected: seq_t;
    request: seq_t;
    contain: boolean;
    requested: boolean;
  end;

var
  link: array[side_t] of end_t;
  wire: array[side_t] of record
    full: boolean;
    flit: flit_t;
  end;
  bad_flits: 0..MAX_BAD;
  skew: -MAX_SKEW..MAX_SKEW;

-- first flit after a marker at least the margin ahead

function switch_point(s: seq_t): seq_t;
var n: seq_t;
begin
  n := (s + SWITCH_MARGIN) % SEQ_MOD;
  if MARKER_ALIGNED then
    while n % MARKER_PERIOD != 0 do
      n := (n + 1) % SEQ_MOD;
    end;
  end;
  return n;
end;

function may_send(s: side_t): boolean;
begin
  return !wire[s].full
         & ((s = MODULE & skew < MAX_SKEW) | (s = HOST & skew > -MAX_SKEW));
end;

procedure grant(s: side_t; m: map_t);
begin
  alias e: link[s] do
    e.role := GRANTED;
    e.target := m;
    e.switch_seq := switch_point(e.tx_seq);
    e.switched := false;
    e.announced := false;
    undefine e.request;
  end;
end;

procedure finish(s: side_t);
begin
  alias e: link[s] do
    e.role := IDLE;
    undefine e.target;
    undefine e.switch_seq;
    undefine e.switched;
    undefine e.announced;
    undefine e.request;
  end;
end;

-- both directions on the new map, or only the own transmitter in the rule of
-- the earlier draft

function settled(e: end_t): boolean;
begin
  return e.switched & (e.rx_map = e.target | !BUSY_UNTIL_RECEIVED);
end;

procedure receive(s: side_t; f: flit_t);
begin
  alias e: link[s] do
    -- markers are read lane by lane, so a bad flit does not hide them
    if f.seq % MARKER_PERIOD = 0 then
      e.rx_map := f.marker_map;
      if MARKER_ANNOUNCES & e.role = GRANTED & f.marker_map = e.target then
        e.announced := true;
      end;
      if (e.role = GRANTED & e.announced | e.role = SWITCHING) & settled(e) then
        finish(s);
      end;
    end;
    assert f.map = e.rx_map "flit decoded with another lane map than it was sent with";

    if f.bad then
      e.contain := true;
      return;
    end;

    -- a clean viral flit still carries its reconfiguration message
    if f.viral then
      e.contain := true;
    end;

    switch f.opcode
    case OP_REQUEST:
      if REQUEST_NUMBERED & !isundefined(e.rejected) & e.rejected = f.op_seq then
        e.reject := true;
      elsif e.role = IDLE & !e.contain then
        grant(s, f.op_map);
      elsif e.role = REQUESTING & s = MODULE then
        grant(s, f.op_map);
      elsif e.role = REQUESTING | (e.role = GRANTED & e.target = f.op_map & (GRANT_UNTIL_ANNOUNCED | !e.switched)) then
        -- the host waits for the module to yield, and a granter keeps granting
      else
        e.reject := true;
        e.rejected := f.op_seq;
      end;
    case OP_GRANT:
      if e.role = REQUESTING & e.target = f.op_map then
        e.role := SWITCHING;
        e.switch_seq := switch_point(e.tx_seq);
        e.switched := false;
        undefine e.request;
      end;
    case OP_SWITCH:
      if e.role = GRANTED & e.target = f.op_map then
        e.announced := true;
        if settled(e) then
          finish(s);
        end;
      end;
    case OP_REJECT:
      if e.role = REQUESTING & (e.request = f.op_seq | !REQUEST_NUMBERED) then
        finish(s);
      end;
    end;
  end;
end;

procedure send(s: side_t);
var f: flit_t;
begin
  alias e: link[s] do
    undefine f;
    if (e.role = GRANTED | e.role = SWITCHING) & !e.switched & e.tx_seq = e.switch_seq then
      e.tx_map := e.target;
      e.switched := true;
      if (e.role = SWITCHING | e.announced) & settled(e) then
        finish(s);
      elsif e.role = SWITCHING then
        undefine e.switch_seq;
      end;
    end;

    f.seq := e.tx_seq;
    f.map := e.tx_map;
    if e.tx_seq % MARKER_PERIOD = 0 then
      f.marker_map := e.tx_map;
    end;
    f.bad := false;
    f.viral := e.contain;
    f.opcode := OP_NONE;
    switch e.role
    case REQUESTING:
      f.opcode := OP_REQUEST;
      f.op_map := e.target;
      f.op_seq := e.request;
    case GRANTED:
      if (GRANT_UNTIL_ANNOUNCED & !e.announced) | (!GRANT_UNTIL_ANNOUNCED & !e.switched) then
        f.opcode := OP_GRANT;
        f.op_map := e.target;
        f.op_seq := e.switch_seq;
      end;
    case SWITCHING:
      if !e.switched then
        f.opcode := OP_SWITCH;
        f.op_map := e.target;
        f.op_seq := e.switch_seq;
      end;
    end;
    -- a reject takes one flit from any other message, which repeats anyway
    if e.reject then
      f.opcode := OP_REJECT;
      f.op_seq := e.rejected;
      e.reject := false;
    end;

    wire[s].full := true;
    wire[s].flit := f;
    e.tx_seq := (e.tx_seq + 1) % SEQ_MOD;
    if s = MODULE then
      skew := skew + 1;
    else
      skew := skew - 1;
    end;
  end;
end;

ruleset s: side_t do
  rule "send"
    may_send(s)
  ==>
  begin
    send(s);
  end;

  rule "receive"
    wire[1 - s].full
  ==>
  var f: flit_t;
  begin
    f := wire[1 - s].flit;
    wire[1 - s].full := false;
    undefine wire[1 - s].flit;
    receive(s, f);
  end;

  rule "flit uncorrectable"
    wire[s].full & !wire[s].flit.bad & bad_flits < MAX_BAD
  ==>
  begin
    bad_flits := bad_flits + 1;
    wire[s].flit.bad := true;
    undefine wire[s].flit.opcode;
    undefine wire[s].flit.op_map;
    undefine wire[s].flit.op_seq;
    undefine wire[s].flit.viral;
  end;

  -- the requested map differs per side so that a collision is visible
  rule "lane health requests a degrade"
    link[s].role = IDLE & !link[s].contain & !link[s].requested
  ==>
  begin
    link[s].requested := true;
    link[s].role := REQUESTING;
    link[s].target := s + 1;
    link[s].request := link[s].tx_seq;
  end;
end;

-- the handshake itself is checked in the containment model
rule "resync completes"
  link[MODULE].contain & link[HOST].contain
==>
begin
  link[MODULE].contain := false;
  link[HOST].contain := false;
end;

startstate
begin
  for s: side_t do
    undefine link[s];
    link[s].tx_seq := 0;
    link[s].tx_map := 0;
    link[s].rx_map := 0;
    link[s].role := IDLE;
    link[s].reject := false;
    link[s].contain := false;
    link[s].requested := false;
    wire[s].full := false;
    undefine wire[s].flit;
  end;
  bad_flits := 0;
  skew := 0;
end;

invariant "both directions on one map when neither side is switching"
  (link[MODULE].role = IDLE & link[HOST].role = IDLE)
  -> link[MODULE].tx_map = link[HOST].tx_map;

invariant "an idle side has both directions on one map"
  BUSY_UNTIL_RECEIVED -> forall s: side_t do link[s].role = IDLE -> link[s].tx_map = link[s].rx_map end;

liveness "switch settles"
  link[MODULE].role = IDLE & link[HOST].role = IDLE & !link[MODULE].reject & !link[HOST].reject
  & !link[MODULE].contain & !link[HOST].contain;
