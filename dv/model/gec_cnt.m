-- one counter bank: update queue and read-modify-write pipeline, cycle by cycle

const
  RULE_NUM: 2;
  COUNT_MOD: 4;
  QUEUE_MAX: 2;
  -- 0 forwards only from the write-back stage
  FWD_WRITTEN: 1;

type
  rule_t: 0..RULE_NUM - 1;
  count_t: 0..COUNT_MOD - 1;
  item_kind_t: enum { HIT, TOK_READ, TOK_CLEAR, TOK_WRITE };

  item_t: record
    kind: item_kind_t;
    index: rule_t;
    value: count_t;
    expect: count_t;
  end;

  stage_t: record
    valid: boolean;
    item: item_t;
    data: count_t;
    data_valid: boolean;
    sum: count_t;
  end;

var
  queue_count: 0..QUEUE_MAX;
  queue: array [0..QUEUE_MAX - 1] of item_t;

  rd: stage_t;
  ad: stage_t;
  wb: stage_t;
  written: stage_t;

  ram: array [rule_t] of count_t;
  ram_valid: array [rule_t] of boolean;

  ref_count: array [rule_t] of count_t;
  rdata: count_t;
  rdata_valid: boolean;

procedure clear_stage(var s: stage_t);
begin
  s.valid := false;
  undefine s.item;
  undefine s.data;
  undefine s.data_valid;
  undefine s.sum;
end;

procedure push(kind: item_kind_t; index: rule_t; value: count_t);
begin
  assert queue_count < QUEUE_MAX "queue overflow";
  queue[queue_count].kind := kind;
  queue[queue_count].index := index;
  if kind = HIT | kind = TOK_WRITE then
    queue[queue_count].value := value;
  else
    undefine queue[queue_count].value;
  end;
  undefine queue[queue_count].expect;
  queue_count := queue_count + 1;
end;

procedure step();
var operand: count_t;
var head: item_t;
begin
  -- add stage with forwarding, newest first
  if ad.valid then
    if wb.valid & wb.item.index = ad.item.index then
      operand := wb.sum;
    elsif FWD_WRITTEN = 1 & written.valid & written.item.index = ad.item.index then
      operand := written.sum;
    elsif ad.data_valid then
      operand := ad.data;
    else
      operand := 0;
    end;
    assert operand = ad.item.expect "counter operand differs from the reference";
    switch ad.item.kind
    case HIT:
      ad.sum := (operand + ad.item.value) % COUNT_MOD;
    case TOK_READ:
      ad.sum := operand;
      rdata := operand;
      rdata_valid := true;
    case TOK_CLEAR:
      ad.sum := 0;
      rdata := operand;
      rdata_valid := true;
    case TOK_WRITE:
      ad.sum := ad.item.value;
    endswitch;
    undefine ad.data;
    undefine ad.data_valid;
    undefine ad.item.kind;
    undefine ad.item.value;
    undefine ad.item.expect;
  end;

  -- read stage samples the ram before this cycle's write
  if rd.valid then
    rd.data := ram[rd.item.index];
    rd.data_valid := ram_valid[rd.item.index];
  end;

  -- write back
  if wb.valid then
    ram[wb.item.index] := wb.sum;
    ram_valid[wb.item.index] := true;
  end;

  -- advance
  if FWD_WRITTEN = 1 then
    written := wb;
  end;
  wb := ad;
  ad := rd;
  clear_stage(rd);
  if queue_count > 0 then
    head := queue[0];
    head.expect := ref_count[head.index];
    switch head.kind
    case HIT:
      ref_count[head.index] := (ref_count[head.index] + head.value) % COUNT_MOD;
    case TOK_CLEAR:
      ref_count[head.index] := 0;
    case TOK_WRITE:
      ref_count[head.index] := head.value;
    else
    endswitch;
    rd.valid := true;
    rd.item := head;
    for i: 0..QUEUE_MAX - 2 do
      queue[i] := queue[i + 1];
    end;
    undefine queue[QUEUE_MAX - 1];
    queue_count := queue_count - 1;
  end;
end;

rule "idle cycle"
begin
  step();
  undefine rdata;
  rdata_valid := false;
end;

ruleset kind: item_kind_t; r: rule_t do
  rule "cycle with one entry"
    queue_count < QUEUE_MAX
  ==>
    undefine rdata;
    rdata_valid := false;
    step();
    push(kind, r, (kind = TOK_WRITE ? 2 : 1));
  end;
endruleset;

ruleset r0: rule_t; r1: rule_t do
  rule "cycle with two hits"
    queue_count = 0
  ==>
    undefine rdata;
    rdata_valid := false;
    step();
    push(HIT, r0, 1);
    push(HIT, r1, 1);
  end;
endruleset;

ruleset garbage0: count_t; garbage1: count_t do
  startstate
  begin
    queue_count := 0;
    for i: 0..QUEUE_MAX - 1 do
      undefine queue[i];
    end;
    clear_stage(rd);
    clear_stage(ad);
    clear_stage(wb);
    clear_stage(written);
    ram[0] := garbage0;
    ram[1] := garbage1;
    for r: rule_t do
      ram_valid[r] := false;
      ref_count[r] := 0;
    end;
    undefine rdata;
    rdata_valid := false;
  end;
endruleset;

invariant "bank matches reference when drained"
  (queue_count = 0 & !rd.valid & !ad.valid & !wb.valid) ->
  forall r: rule_t do
    (ram_valid[r] ? ram[r] : 0) = ref_count[r]
  endforall;
