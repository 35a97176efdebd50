const
  SEQ_MOD: 4;
  DEPTH: 4;
  CLASSES: 2;
  SLOTS: 2;
  FLIT_CYCLES: 3;
  RETURN_MAX: 3;
  MAX_TRIGGERS: 2;

  -- rule choices, each false reproduces a counterexample
  FENCE_WAITS_FOR_WRITES: true;
  FREE_AT_BOUNDARY_KEPT: true;

type
  seq_t: 0..SEQ_MOD-1;
  class_t: 0..CLASSES-1;
  count_t: 0..DEPTH;
  slot_t: 0..SLOTS-1;
  pattern_t: 0..8;
  state_t: enum {ACTIVE, CONTAIN, FENCED};
  credits_t: array[class_t] of count_t;

  entry_t: record
    class: class_t;
    seq: seq_t;
  end;

  buffer_entry_t: record
    class: class_t;
  end;

var
  state: state_t;
  expected: seq_t;
  gap: 0..FLIT_CYCLES;
  tx_phase: 0..FLIT_CYCLES-1;
  triggers: 0..MAX_TRIGGERS;

  -- slots of the last clean flit between the flit check and the buffer
  staged: array[slot_t] of entry_t;
  staged_valid: array[slot_t] of boolean;

  buffer: array[0..DEPTH-1] of buffer_entry_t;
  fill: count_t;

  owned: credits_t;
  limit: credits_t;
  pending: credits_t;
  returns_wire: credits_t;
  partner_credits: credits_t;

  commit_valid: boolean;
  fence_valid: boolean;

function staged_count(c: class_t): count_t;
var n: count_t;
begin
  n := 0;
  for i: slot_t do
    if staged_valid[i] & staged[i].class = c then
      n := n + 1;
    end;
  end;
  return n;
end;

function held(c: class_t): count_t;
var n: count_t;
begin
  n := 0;
  for i: 0..DEPTH-1 do
    if i < fill & buffer[i].class = c then
      n := n + 1;
    end;
  end;
  return n;
end;

function staged_empty(): boolean;
begin
  return forall i: slot_t do !staged_valid[i] end;
end;

-- slot pattern of a flit: 0 none, 1..2 one slot of class p-1, 3..6 two slots

function pattern_slots(p: pattern_t; i: slot_t): 0..CLASSES;
begin
  if p = 0 then
    return CLASSES;
  elsif p <= 2 then
    if i = 0 then return p - 1; else return CLASSES; end;
  elsif p <= 6 then
    if i = 0 then return (p - 3) / 2; else return (p - 3) % 2; end;
  else
    return CLASSES;
  end;
end;

function pattern_fits(p: pattern_t): boolean;
begin
  return p <= 6
         & forall c: class_t do
             (pattern_slots(p, 0) = c ? 1 : 0) + (pattern_slots(p, 1) = c ? 1 : 0) <= partner_credits[c]
           end;
end;

procedure enter_contain();
var last_clean: seq_t;
begin
  state := CONTAIN;
  last_clean := (expected + SEQ_MOD - 1) % SEQ_MOD;
  -- staged slots come from the last clean flit or the one before it
  for i: slot_t do
    if staged_valid[i] then
      assert staged[i].seq = last_clean | (staged[i].seq + 1) % SEQ_MOD = last_clean
        "slot after the last clean sequence staged";
    end;
  end;
  triggers := triggers + 1;
end;

-- one clock cycle; verdict: 0 none, 1 clean, 2 uncorrectable

ruleset verdict: 0..2; p: pattern_t; request: boolean; ready: boolean; land: boolean do
  rule "cycle"
    (verdict = 0 | gap = 0)
    & (verdict = 1 | p = 0)
    & (verdict != 1 | state != ACTIVE | pattern_fits(p))
    & (!request | (state = ACTIVE & triggers < MAX_TRIGGERS))
    & (verdict != 2 | triggers < MAX_TRIGGERS)
  ==>
  var head: buffer_entry_t;
      freed: 0..CLASSES;
      boundary: boolean;
      write_index: 0..SLOTS;
  begin
    -- media request stream takes the head of the buffer
    freed := CLASSES;
    if ready & fill > 0 then
      head := buffer[0];
      for i: 0..DEPTH-2 do
        if i + 1 < fill then
          buffer[i] := buffer[i + 1];
        end;
      end;
      fill := fill - 1;
      undefine buffer[fill];
      freed := head.class;
    end;

    -- one staged slot enters the buffer, valid slots first
    write_index := SLOTS;
    for i: slot_t do
      if write_index = SLOTS & staged_valid[i] then
        write_index := i;
      end;
    end;
    if write_index < SLOTS then
      assert fill < DEPTH "slot buffer overflow";
      assert held(staged[write_index].class) < owned[staged[write_index].class] | state != ACTIVE
        "slot beyond its class credit";
      buffer[fill].class := staged[write_index].class;
      fill := fill + 1;
      staged_valid[write_index] := false;
      undefine staged[write_index];
    end;

    -- credit return for the freed entry, or withholding while a class shrinks
    boundary := tx_phase = 0;
    if freed < CLASSES & state = ACTIVE then
      if owned[freed] > limit[freed] then
        owned[freed] := owned[freed] - 1;
      elsif boundary & !FREE_AT_BOUNDARY_KEPT then
        -- the snapshot below overwrites this increment
      else
        pending[freed] := pending[freed] + 1;
      end;
    end;

    -- flit formation takes the pending returns
    if boundary & state = ACTIVE then
      for c: class_t do
        assert returns_wire[c] + pending[c] <= DEPTH "return overflow";
        returns_wire[c] := returns_wire[c] + pending[c];
        pending[c] := 0;
      end;
    end;
    tx_phase := (tx_phase + 1) % FLIT_CYCLES;

    -- partner receives returns
    if land then
      for c: class_t do
        partner_credits[c] := partner_credits[c] + returns_wire[c];
        returns_wire[c] := 0;
      end;
    end;

    -- verdict of the next flit
    if verdict != 0 then
      gap := FLIT_CYCLES - 1;
    elsif gap > 0 then
      gap := gap - 1;
    end;
    if verdict = 1 & state = ACTIVE then
      for i: slot_t do
        if pattern_slots(p, i) < CLASSES then
          assert !staged_valid[i] "staged slot overwritten";
          staged_valid[i] := true;
          staged[i].class := pattern_slots(p, i);
          staged[i].seq := expected;
          partner_credits[pattern_slots(p, i)] := partner_credits[pattern_slots(p, i)] - 1;
        end;
      end;
      commit_valid := true;
      expected := (expected + 1) % SEQ_MOD;
    elsif verdict = 2 & state = ACTIVE then
      enter_contain();
    end;

    -- a software request in the same cycle as a clean verdict follows it
    if request & state = ACTIVE then
      enter_contain();
    end;

    -- fence once nothing at or below the last clean sequence is left to write
    if state = CONTAIN & fill = 0 & (staged_empty() | !FENCE_WAITS_FOR_WRITES) then
      fence_valid := true;
      state := FENCED;
    end;
  end;
end;

rule "media accepts commit"
  commit_valid & !fence_valid
==>
begin
  commit_valid := false;
end;

rule "media accepts fence, resync completes"
  fence_valid
==>
begin
  assert fill = 0 & staged_empty() "fence accepted with slots still to deliver";
  fence_valid := false;
  commit_valid := false;
  state := ACTIVE;
  owned := limit;
  partner_credits := limit;
  for c: class_t do
    pending[c] := 0;
    returns_wire[c] := 0;
  end;
end;

ruleset c: class_t do
  rule "limits committed at a flit boundary"
    tx_phase = 0 & limit[c] = DEPTH / CLASSES
  ==>
  begin
    limit[c] := DEPTH / CLASSES + 1;
    limit[1 - c] := DEPTH / CLASSES - 1;
  end;

  rule "class grows from unowned entries"
    state = ACTIVE & owned[c] < limit[c] & owned[0] + owned[1] < DEPTH
  ==>
  begin
    owned[c] := owned[c] + 1;
    pending[c] := pending[c] + 1;
  end;
end;

startstate
begin
  state := ACTIVE;
  expected := 0;
  gap := 0;
  tx_phase := 0;
  triggers := 0;
  undefine staged;
  for i: slot_t do
    staged_valid[i] := false;
  end;
  undefine buffer;
  fill := 0;
  for c: class_t do
    owned[c] := DEPTH / CLASSES;
    limit[c] := DEPTH / CLASSES;
    pending[c] := 0;
    returns_wire[c] := 0;
    partner_credits[c] := DEPTH / CLASSES;
  end;
  commit_valid := false;
  fence_valid := false;
end;

invariant "credits conserved while active"
  state = ACTIVE ->
  forall c: class_t do
    partner_credits[c] + staged_count(c) + held(c) + pending[c] + returns_wire[c] = owned[c]
  end;

invariant "owned credits never exceed the buffer"
  owned[0] + owned[1] <= DEPTH;

liveness "fence reached after a trigger"
  state = ACTIVE;
