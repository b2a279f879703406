-- one counter bank: read-modify-write pipeline, cycle by cycle

const
  RULE_NUM: 2;
  COUNT_MOD: 4;
  -- forwarding source left out, 0 for the plan: 1 write-back, 2 previous write, 3 entry ahead
  FWD_DROP: 0;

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

  written_t: record
    valid: boolean;
    index: rule_t;
    sum: count_t;
  end;

var
  ra: stage_t;
  rd: stage_t;
  ad: stage_t;
  wb: stage_t;
  written: written_t;

  ram: array [rule_t] of count_t;
  ram_valid: array [rule_t] of boolean;

  ref_count: array [rule_t] of count_t;

procedure clear_stage(var s: stage_t);
begin
  s.valid := false;
  undefine s.item;
  undefine s.data;
  undefine s.data_valid;
  undefine s.sum;
end;

procedure step(issue: boolean; kind: item_kind_t; index: rule_t);
var operand: count_t;
begin
  -- add stage, the entry directly ahead is now in write-back
  if ad.valid then
    if FWD_DROP != 3 & wb.valid & wb.item.index = ad.item.index then
      operand := wb.sum;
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
    case TOK_CLEAR:
      ad.sum := 0;
    case TOK_WRITE:
      ad.sum := ad.item.value;
    endswitch;
    undefine ad.data;
    undefine ad.data_valid;
    undefine ad.item.kind;
    undefine ad.item.value;
    undefine ad.item.expect;
  end;

  -- ram data stage, the read missed this cycle's and the previous cycle's writes
  if rd.valid then
    if FWD_DROP != 1 & wb.valid & wb.item.index = rd.item.index then
      rd.data := wb.sum;
      rd.data_valid := true;
    elsif FWD_DROP != 2 & written.valid & written.index = rd.item.index then
      rd.data := written.sum;
      rd.data_valid := true;
    end;
  end;

  -- read address stage, the 1r1w ram returns the contents before this cycle's write
  if ra.valid then
    ra.data := ram[ra.item.index];
    ra.data_valid := ram_valid[ra.item.index];
  end;

  -- write back
  written.valid := wb.valid;
  if wb.valid then
    ram[wb.item.index] := wb.sum;
    ram_valid[wb.item.index] := true;
    written.index := wb.item.index;
    written.sum := wb.sum;
  else
    undefine written.index;
    undefine written.sum;
  end;

  -- advance
  wb := ad;
  ad := rd;
  rd := ra;
  clear_stage(ra);
  if issue then
    ra.valid := true;
    ra.item.kind := kind;
    ra.item.index := index;
    if kind = HIT then
      ra.item.value := 1;
    elsif kind = TOK_WRITE then
      ra.item.value := 2;
    end;
    ra.item.expect := ref_count[index];
    switch kind
    case HIT:
      ref_count[index] := (ref_count[index] + 1) % COUNT_MOD;
    case TOK_CLEAR:
      ref_count[index] := 0;
    case TOK_WRITE:
      ref_count[index] := 2;
    else
    endswitch;
  end;
end;

rule "idle cycle"
begin
  step(false, HIT, 0);
end;

ruleset kind: item_kind_t; r: rule_t do
  rule "cycle with an entry"
  begin
    step(true, kind, r);
  end;
endruleset;

ruleset garbage0: count_t; garbage1: count_t do
  startstate
  begin
    clear_stage(ra);
    clear_stage(rd);
    clear_stage(ad);
    clear_stage(wb);
    written.valid := false;
    undefine written.index;
    undefine written.sum;
    ram[0] := garbage0;
    ram[1] := garbage1;
    for r: rule_t do
      ram_valid[r] := false;
      ref_count[r] := 0;
    end;
  end;
endruleset;

invariant "bank matches reference when drained"
  (!ra.valid & !rd.valid & !ad.valid & !wb.valid) ->
  forall r: rule_t do
    (ram_valid[r] ? ram[r] : 0) = ref_count[r]
  endforall;
