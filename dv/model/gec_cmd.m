-- table commands from the host through gec_csr, gec_ing, the lanes and the owning units

const
  CMD_MAX: 3;
  FRAME_MAX: 3;
  VALUE_MAX: 1;
  INPUT_MAX: 4;
  -- design variants that the model rejects, 0 for the plan
  -- the token request takes its own path into gec_ing
  SPLIT_PATH: 0;
  -- a command completes at its owner's report alone, without the token exit
  DONE_ONLY: 0;
  -- gec_out and the counter banks decode a token from the command register when they reach it
  LATE_DECODE: 0;
  -- the owner takes the entry from DATA rather than the holding register
  DATA_DIRECT: 0;

  -- parser tables, criteria, rules, actions, default action, counters
  T_PTB: 0;
  T_CRT: 1;
  T_RUL: 2;
  T_ACT: 3;
  T_DFLT: 4;
  T_CNT: 5;

type
  value_t: 0..VALUE_MAX;
  cmd_cnt_t: 0..CMD_MAX;
  cmd_id_t: 1..CMD_MAX;
  frame_cnt_t: 0..FRAME_MAX;
  frame_id_t: 0..FRAME_MAX - 1;
  op_t: enum { OP_READ, OP_WRITE };

  -- owning units in the order in which the token reaches them, each at its own access point
  table_t: 0..T_CNT;
  station_t: 0..T_CNT;

  item_kind_t: enum { ITEM_SOP, ITEM_TOK_REQ };
  slot_kind_t: enum { SLOT_EMPTY, SLOT_FRAME, SLOT_TOKEN };

  item_t: record
    kind: item_kind_t;
    frame: frame_id_t;
  end;

  input_t: record
    count: 0..INPUT_MAX;
    entry: array [0..INPUT_MAX - 1] of item_t;
  end;

  slot_t: record
    kind: slot_kind_t;
    frame: frame_id_t;
    id: cmd_id_t;
    -- owner latched by gec_out as the token leaves gec_act
    owner_valid: boolean;
    owner: table_t;
  end;

var
  -- host
  host_cmds: cmd_cnt_t;
  host_frames: frame_cnt_t;

  -- gec_csr
  data_buf: value_t;
  busy: boolean;
  cmd_table: table_t;
  cmd_op: op_t;
  hold_value: value_t;
  done_seen: boolean;
  exit_seen: boolean;

  -- gec_ing input and the token request path
  ing_in: input_t;
  tok_req: boolean;

  -- lanes and output section
  station: array [station_t] of slot_t;

  -- owning units
  table: array [table_t] of value_t;

  -- reference
  ref_table: array [table_t] of value_t;
  ref_rdata: value_t;
  frame_expect: array [frame_id_t] of array [table_t] of value_t;
  accepted: cmd_cnt_t;
  completed: cmd_cnt_t;

procedure push(kind: item_kind_t; frame: frame_id_t);
begin
  assert ing_in.count < INPUT_MAX "gec_ing input overflow";
  ing_in.entry[ing_in.count].kind := kind;
  if kind = ITEM_SOP then
    ing_in.entry[ing_in.count].frame := frame;
  end;
  ing_in.count := ing_in.count + 1;
end;

procedure pop();
begin
  for i: 0..INPUT_MAX - 2 do
    ing_in.entry[i] := ing_in.entry[i + 1];
  end;
  undefine ing_in.entry[INPUT_MAX - 1];
  ing_in.count := ing_in.count - 1;
end;

procedure clear_slot(var s: slot_t);
begin
  s.kind := SLOT_EMPTY;
  undefine s.frame;
  undefine s.id;
  undefine s.owner_valid;
  undefine s.owner;
end;

function in_lanes(s: station_t): boolean;
begin
  return s <= T_ACT;
end;

function lane_tokens(): 0..CMD_MAX + 1;
var n: 0..CMD_MAX + 1;
begin
  n := 0;
  if tok_req then n := n + 1; end;
  for i: 0..INPUT_MAX - 1 do
    if i < ing_in.count & ing_in.entry[i].kind = ITEM_TOK_REQ then n := n + 1; end;
  end;
  for s: station_t do
    if in_lanes(s) & station[s].kind = SLOT_TOKEN then n := n + 1; end;
  end;
  return n;
end;

procedure try_complete();
begin
  if busy & done_seen & (exit_seen | DONE_ONLY = 1) then
    busy := false;
    completed := completed + 1;
    undefine cmd_table;
    undefine cmd_op;
    undefine hold_value;
    undefine ref_rdata;
    done_seen := false;
    exit_seen := false;
  end;
end;

-- owner applies or samples the entry and reports
procedure unit_acts(t: table_t; id: cmd_id_t);
begin
  if id != accepted then
    error "unit acts on the token of another command";
  end;
  if done_seen then
    error "second report for one command";
  end;
  if cmd_op = OP_WRITE & DATA_DIRECT = 1 then
    table[t] := data_buf;
  elsif cmd_op = OP_WRITE then
    table[t] := hold_value;
  else
    assert table[t] = ref_rdata "read data differs from the entry at acceptance";
  end;
  done_seen := true;
  try_complete();
end;

-- host

ruleset v: value_t do
  rule "host stages data"
    data_buf != v & host_cmds < CMD_MAX
  ==>
    data_buf := v;
  end;
endruleset;

ruleset t: table_t; op: op_t do
  rule "host writes command"
    host_cmds < CMD_MAX
  ==>
    host_cmds := host_cmds + 1;
    if !busy then
      -- accepted, a refused command changes nothing that is modelled
      busy := true;
      cmd_table := t;
      cmd_op := op;
      hold_value := data_buf;
      done_seen := false;
      exit_seen := false;
      accepted := accepted + 1;
      ref_rdata := ref_table[t];
      if op = OP_WRITE then
        ref_table[t] := data_buf;
      end;
      if SPLIT_PATH = 1 then
        tok_req := true;
      else
        push(ITEM_TOK_REQ, 0);
      end;
    end;
  end;
endruleset;

rule "frame starts on the bus"
  host_frames < FRAME_MAX
==>
  frame_expect[host_frames] := ref_table;
  push(ITEM_SOP, host_frames);
  host_frames := host_frames + 1;
end;

-- gec_ing puts frames and the token into the lane order

rule "ing dispatches bus item"
  ing_in.count > 0 & station[T_PTB].kind = SLOT_EMPTY
==>
  switch ing_in.entry[0].kind
  case ITEM_SOP:
    station[T_PTB].kind := SLOT_FRAME;
    station[T_PTB].frame := ing_in.entry[0].frame;
  case ITEM_TOK_REQ:
    station[T_PTB].kind := SLOT_TOKEN;
    station[T_PTB].id := accepted;
    station[T_PTB].owner_valid := false;
  endswitch;
  pop();
end;

rule "ing dispatches token"
  tok_req & station[T_PTB].kind = SLOT_EMPTY
==>
  station[T_PTB].kind := SLOT_TOKEN;
  station[T_PTB].id := accepted;
  station[T_PTB].owner_valid := false;
  tok_req := false;
end;

-- an item passes each access point in order

ruleset s: station_t do
  rule "item passes access point"
    station[s].kind != SLOT_EMPTY
    & (s = T_CNT | station[s = T_CNT ? T_CNT : s + 1].kind = SLOT_EMPTY)
  ==>
  var t: table_t;
  var item: slot_t;
  var keep: boolean;
  begin
    t := s;
    item := station[s];
    keep := true;

    if item.kind = SLOT_FRAME then
      assert table[t] = frame_expect[item.frame][t] "frame sees the wrong side of the token";
      if s = T_CNT then
        undefine frame_expect[item.frame];
      end;
    elsif in_lanes(s) then
      -- units in the lanes decode the token from the command register
      if busy & cmd_table = t then
        unit_acts(t, item.id);
      end;

      -- token exit from gec_act, gec_out latches the owner
      if s = T_ACT then
        item.owner_valid := busy & (cmd_table = T_DFLT | cmd_table = T_CNT);
        if item.owner_valid then
          item.owner := cmd_table;
        end;
        if busy & DONE_ONLY = 0 then
          if exit_seen then
            error "second token exit for one command";
          end;
          exit_seen := true;
          try_complete();
        end;
      end;
    elsif LATE_DECODE = 1 then
      if busy & cmd_table = t then
        unit_acts(t, item.id);
      end;
    else
      if item.owner_valid & item.owner = t then
        unit_acts(t, item.id);
      end;
      -- only counter tokens enter the counter queues
      keep := item.owner_valid & item.owner = T_CNT;
    end;

    clear_slot(station[s]);
    if s != T_CNT & keep then
      station[s + 1] := item;
    end;
  end;
endruleset;

rule "quiescent"
  host_cmds = CMD_MAX & host_frames = FRAME_MAX & !busy & ing_in.count = 0 & !tok_req
  & forall s: station_t do station[s].kind = SLOT_EMPTY endforall
==>
end;

startstate
begin
  host_cmds := 0;
  host_frames := 0;
  data_buf := 0;
  busy := false;
  undefine cmd_table;
  undefine cmd_op;
  undefine hold_value;
  done_seen := false;
  exit_seen := false;
  ing_in.count := 0;
  undefine ing_in.entry;
  tok_req := false;
  for s: station_t do
    clear_slot(station[s]);
  end;
  for t: table_t do
    table[t] := 0;
    ref_table[t] := 0;
  end;
  undefine ref_rdata;
  undefine frame_expect;
  accepted := 0;
  completed := 0;
end;

invariant "one token in the lanes"
  lane_tokens() <= 1;

invariant "a token in the lanes belongs to the command in flight"
  forall s: station_t do
    (in_lanes(s) & station[s].kind = SLOT_TOKEN) -> (busy & station[s].id = accepted)
  endforall;

invariant "every accepted command completes once"
  accepted = completed + (busy ? 1 : 0);

invariant "holding register keeps the accepted data"
  busy -> (cmd_op = OP_READ | hold_value = ref_table[cmd_table]);

invariant "tables match the reference when idle"
  !busy -> forall t: table_t do table[t] = ref_table[t] endforall;

liveness "command completes"
  !busy;

liveness "lanes drain"
  ing_in.count = 0 & !tok_req & forall s: station_t do station[s].kind = SLOT_EMPTY endforall;
