-- parser table writes through one lane, cycle by cycle

const
  STAGE_NUM: 3;
  POS_NUM: 3 * STAGE_NUM;
  LAST_READ: 3 * (STAGE_NUM - 1) + 1;
  -- cycles from command acceptance to the earliest lane input (dispatch a + 2, lane input D + 2)
  TOK_DELAY: 4;
  -- design variants that the model rejects, 0 for the plan
  STAGE_FLAG: 0;
  EARLY_DONE: 0;

type
  pos_t: 0..POS_NUM - 1;
  ver_t: 0..3;
  kind_t: enum { K_START, K_UCODE, K_JUMP };
  op_t: enum { OP_NONE, OP_READ, OP_WRITE };
  slot_kind_t: enum { SLOT_EMPTY, SLOT_FRAME, SLOT_TOKEN };

  slot_t: record
    kind: slot_kind_t;
    expect: array [kind_t] of ver_t;
  end;

var
  lane: array [pos_t] of slot_t;

  -- gec_csr
  busy: boolean;
  cmd_op: op_t;
  cmd_kind: kind_t;
  cmd_value: ver_t;
  tok_age: 0..TOK_DELAY;
  tok_sent: boolean;

  -- gec_ptb
  table: array [kind_t] of ver_t;
  shadow_valid: boolean;
  shadow_kind: kind_t;
  shadow_value: ver_t;
  track_valid: boolean;
  track_pos: pos_t;
  stage_passed: array [0..STAGE_NUM - 1] of boolean;

  -- reference
  ref_table: array [kind_t] of ver_t;

function reads_at(p: pos_t; k: kind_t): boolean;
begin
  switch k
  case K_START: return p = 0;
  case K_UCODE: return p % 3 = 0;
  case K_JUMP: return p % 3 = 1;
  endswitch;
end;

function served(p: pos_t; k: kind_t): ver_t;
var passed: boolean;
begin
  if STAGE_FLAG = 1 then
    passed := stage_passed[p / 3];
  else
    passed := track_valid & track_pos > p;
  end;
  if shadow_valid & shadow_kind = k & passed then
    return shadow_value;
  end;
  return table[k];
end;

procedure clear_slot(var s: slot_t);
begin
  s.kind := SLOT_EMPTY;
  undefine s.expect;
end;

procedure complete();
begin
  busy := false;
  cmd_op := OP_NONE;
  undefine cmd_kind;
  undefine cmd_value;
  undefine tok_age;
  tok_sent := false;
end;

ruleset input: slot_kind_t; host: op_t; host_kind: kind_t do
  rule "cycle"
    (input != SLOT_TOKEN | (busy & !tok_sent & tok_age = TOK_DELAY))
    & (host = OP_NONE | !busy)
    & (host != OP_NONE | host_kind = K_START)
  ==>
  var incoming: slot_t;
  var commit: boolean;
  begin
    -- read points
    for p: pos_t do
      if lane[p].kind = SLOT_FRAME then
        for k: kind_t do
          if reads_at(p, k) then
            assert served(p, k) = lane[p].expect[k] "frame reads the wrong side of the token";
          end;
        end;
      end;
    end;

    -- commit after the last read point
    commit := track_valid & track_pos = LAST_READ;
    if commit then
      if shadow_valid then
        table[shadow_kind] := shadow_value;
      end;
      shadow_valid := false;
      undefine shadow_kind;
      undefine shadow_value;
    end;

    -- completion once the token leaves the lane
    if lane[POS_NUM - 1].kind = SLOT_TOKEN & EARLY_DONE = 0 then
      complete();
    end;

    -- lane advances
    for i: 1..POS_NUM - 1 do
      lane[POS_NUM - i] := lane[POS_NUM - i - 1];
    end;
    if STAGE_FLAG = 1 then
      for s: 0..STAGE_NUM - 1 do
        stage_passed[s] := false;
      end;
    end;
    if track_valid then
      if commit then
        track_valid := false;
        undefine track_pos;
      else
        track_pos := track_pos + 1;
        if STAGE_FLAG = 1 then
          for s: 0..STAGE_NUM - 1 do
            stage_passed[s] := track_pos >= 3 * s;
          end;
        end;
      end;
    end;

    -- lane input
    switch input
    case SLOT_EMPTY:
      clear_slot(incoming);
    case SLOT_FRAME:
      incoming.kind := SLOT_FRAME;
      incoming.expect := ref_table;
    case SLOT_TOKEN:
      clear_slot(incoming);
      incoming.kind := SLOT_TOKEN;
      tok_sent := true;
      if track_valid then
        error "second token while the first is tracked";
      end;
      for p: 1..POS_NUM - 1 do
        if lane[p].kind = SLOT_TOKEN then
          error "second token while the first is in the lane";
        end;
      end;
      track_valid := true;
      track_pos := 0;
      if cmd_op = OP_WRITE then
        if shadow_valid then
          error "shadow entry overwritten before commit";
        end;
        ref_table[cmd_kind] := cmd_value;
        shadow_valid := true;
        shadow_kind := cmd_kind;
        shadow_value := cmd_value;
      end;
      if EARLY_DONE = 1 then
        complete();
      end;
    endswitch;
    lane[0] := incoming;

    -- tracker and lane agree
    for p: pos_t do
      if lane[p].kind = SLOT_TOKEN & p <= LAST_READ & EARLY_DONE = 0 then
        assert track_valid & track_pos = p "token tracker lost the token";
      end;
    end;

    -- command acceptance
    if busy & !tok_sent & tok_age < TOK_DELAY then
      tok_age := tok_age + 1;
    end;
    if host != OP_NONE then
      busy := true;
      cmd_op := host;
      cmd_kind := host_kind;
      cmd_value := (ref_table[host_kind] + 1) % 4;
      tok_age := 0;
      tok_sent := false;
    end;
  end;
endruleset;

startstate
begin
  for p: pos_t do
    clear_slot(lane[p]);
  end;
  busy := false;
  cmd_op := OP_NONE;
  tok_sent := false;
  for k: kind_t do
    table[k] := 0;
    ref_table[k] := 0;
  end;
  shadow_valid := false;
  track_valid := false;
  for s: 0..STAGE_NUM - 1 do
    stage_passed[s] := false;
  end;
end;

invariant "table matches reference when idle"
  (!busy & EARLY_DONE = 0) -> forall k: kind_t do table[k] = ref_table[k] endforall;
