-- table command messages between host, gec_csr, gec_ing and the owning unit

const
  CMD_MAX: 3;
  FRAME_MAX: 3;
  VALUE_MAX: 2;
  QUEUE_MAX: 4;
  -- 1 gives the token request its own channel into gec_ing
  SPLIT_PATH: 0;

type
  value_t: 0..VALUE_MAX;
  cmd_cnt_t: 0..CMD_MAX;
  frame_cnt_t: 0..FRAME_MAX;
  frame_id_t: 0..FRAME_MAX - 1;
  op_t: enum { OP_READ, OP_WRITE };
  wr_kind_t: enum { WR_DATA, WR_CMD };
  resp_t: enum { RESP_OKAY, RESP_SLVERR };
  item_kind_t: enum { ITEM_SOP, ITEM_TOK_REQ, ITEM_FRAME, ITEM_TOKEN };

  item_t: record
    kind: item_kind_t;
    frame: frame_id_t;
  end;

  queue_t: record
    count: 0..QUEUE_MAX;
    entry: array [0..QUEUE_MAX - 1] of item_t;
  end;

var
  -- host
  host_cmds: cmd_cnt_t;
  host_frames: frame_cnt_t;
  wr_pending: boolean;
  wr_kind: wr_kind_t;
  wr_op: op_t;
  wr_value: value_t;
  resp_pending: boolean;
  resp: resp_t;

  -- gec_csr
  data_buf: value_t;
  busy: boolean;
  hold_op: op_t;
  hold_value: value_t;
  rdata_buf: value_t;
  irq_done: boolean;
  irq_refused: boolean;

  -- paths into gec_ing and through the lanes
  ing_in: queue_t;
  tok_req: boolean;
  lane: queue_t;

  -- owning unit
  table_value: value_t;
  done_pending: boolean;
  done_rdata: value_t;

  -- reference
  ref_value: value_t;
  ref_rdata: value_t;
  frame_expect: array [frame_id_t] of value_t;
  accepted: cmd_cnt_t;
  completed: cmd_cnt_t;

procedure push(var q: queue_t; kind: item_kind_t; frame: frame_id_t);
begin
  assert q.count < QUEUE_MAX "queue overflow";
  q.entry[q.count].kind := kind;
  if kind = ITEM_SOP | kind = ITEM_FRAME then
    q.entry[q.count].frame := frame;
  end;
  q.count := q.count + 1;
end;

procedure pop(var q: queue_t);
begin
  for i: 0..QUEUE_MAX - 2 do
    q.entry[i] := q.entry[i + 1];
  end;
  undefine q.entry[QUEUE_MAX - 1];
  q.count := q.count - 1;
end;

function tokens_in_flight(): 0..3;
var n: 0..3;
begin
  n := 0;
  if tok_req then n := n + 1; end;
  for i: 0..QUEUE_MAX - 1 do
    if i < ing_in.count & ing_in.entry[i].kind = ITEM_TOK_REQ then n := n + 1; end;
    if i < lane.count & lane.entry[i].kind = ITEM_TOKEN then n := n + 1; end;
  end;
  if done_pending then n := n + 1; end;
  return n;
end;

-- host

ruleset v: value_t do
  rule "host stages data"
    !wr_pending & !resp_pending
  ==>
    wr_pending := true;
    wr_kind := WR_DATA;
    wr_value := v;
  end;
endruleset;

ruleset op: op_t do
  rule "host writes command"
    !wr_pending & !resp_pending & host_cmds < CMD_MAX
  ==>
    wr_pending := true;
    wr_kind := WR_CMD;
    wr_op := op;
    host_cmds := host_cmds + 1;
  end;
endruleset;

rule "host takes response"
  resp_pending
==>
  resp_pending := false;
  undefine resp;
end;

rule "frame starts on the bus"
  host_frames < FRAME_MAX
==>
  frame_expect[host_frames] := ref_value;
  push(ing_in, ITEM_SOP, host_frames);
  host_frames := host_frames + 1;
end;

-- gec_csr

rule "csr takes write"
  wr_pending & !resp_pending
==>
  resp_pending := true;
  if wr_kind = WR_DATA then
    data_buf := wr_value;
    resp := RESP_OKAY;
  elsif busy then
    resp := RESP_SLVERR;
    irq_refused := true;
  else
    busy := true;
    hold_op := wr_op;
    hold_value := data_buf;
    accepted := accepted + 1;
    if wr_op = OP_WRITE then
      ref_value := data_buf;
    end;
    ref_rdata := ref_value;
    resp := RESP_OKAY;
    if SPLIT_PATH = 1 then
      tok_req := true;
    else
      push(ing_in, ITEM_TOK_REQ, 0);
    end;
  end;
  wr_pending := false;
  undefine wr_kind;
  undefine wr_op;
  undefine wr_value;
end;

rule "csr takes completion"
  done_pending
==>
  if !busy then
    error "completion without a command";
  end;
  rdata_buf := done_rdata;
  busy := false;
  irq_done := true;
  completed := completed + 1;
  assert rdata_buf = ref_rdata "read data differs from the entry at acceptance";
  undefine hold_op;
  undefine hold_value;
  undefine ref_rdata;
  done_pending := false;
  undefine done_rdata;
end;

-- gec_ing

rule "ing takes bus item"
  ing_in.count > 0
==>
  switch ing_in.entry[0].kind
  case ITEM_SOP:
    push(lane, ITEM_FRAME, ing_in.entry[0].frame);
  case ITEM_TOK_REQ:
    if tokens_in_flight() > 1 then
      error "token request with a token in flight";
    end;
    push(lane, ITEM_TOKEN, 0);
  else
    error "unexpected item at gec_ing";
  endswitch;
  pop(ing_in);
end;

rule "ing takes token request"
  tok_req
==>
  if tokens_in_flight() > 1 then
    error "token request with a token in flight";
  end;
  push(lane, ITEM_TOKEN, 0);
  tok_req := false;
end;

-- owning unit at its access point

rule "item passes access point"
  lane.count > 0
==>
  switch lane.entry[0].kind
  case ITEM_FRAME:
    assert table_value = frame_expect[lane.entry[0].frame]
      "frame sees the wrong side of the token";
  case ITEM_TOKEN:
    if done_pending then
      error "second completion before the first was taken";
    end;
    if !busy then
      error "token without a command";
    end;
    if hold_op = OP_WRITE then
      table_value := hold_value;
    end;
    done_pending := true;
    done_rdata := table_value;
  else
    error "unexpected item in the lane";
  endswitch;
  pop(lane);
end;

rule "quiescent"
  host_cmds = CMD_MAX & host_frames = FRAME_MAX & !wr_pending & !resp_pending
  & !busy & ing_in.count = 0 & lane.count = 0
==>
end;

startstate
begin
  host_cmds := 0;
  host_frames := 0;
  wr_pending := false;
  resp_pending := false;
  data_buf := 0;
  busy := false;
  rdata_buf := 0;
  irq_done := false;
  irq_refused := false;
  ing_in.count := 0;
  tok_req := false;
  lane.count := 0;
  table_value := 0;
  done_pending := false;
  ref_value := 0;
  accepted := 0;
  completed := 0;
  for i: frame_id_t do
    frame_expect[i] := 0;
  end;
end;

invariant "one command in flight"
  tokens_in_flight() = (busy ? 1 : 0);

invariant "every accepted command completes once"
  accepted = completed + (busy ? 1 : 0);

invariant "holding register keeps the accepted data"
  busy -> (hold_op = OP_READ | hold_value = ref_value);

invariant "table matches reference when idle"
  !busy -> table_value = ref_value;

liveness "command completes"
  !busy;
