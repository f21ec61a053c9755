const
  flow_count: 2;
  write_stage: 3;
  hit_budget: 3;

type
  flow_t: scalarset(flow_count);
  value_t: 0..hit_budget;
  stage_t: 1..write_stage;

  kind_t: enum { op_hit, op_sweep, op_flush };

  op_t: record
    valid: boolean;
    kind: kind_t;
    flow: flow_t;
    data: value_t;
    value: value_t;
    carried: value_t;
    expected: value_t;
  end;

  write_t: record
    valid: boolean;
    flow: flow_t;
    value: value_t;
  end;

  sweep_t: enum { sweep_idle, sweep_reading, sweep_holding, sweep_writing };
  flush_t: enum { flush_none, flush_reading, flush_completing };

var
  phase: 0..1;
  pipe: array [stage_t] of op_t;
  recent: array [1..write_stage - 2] of write_t;
  bank: array [flow_t] of value_t;
  sweep: sweep_t;
  sweep_flow: flow_t;
  sweep_delta: value_t;
  flush: array [flow_t] of flush_t;
  flush_sum: array [flow_t] of value_t;
  hits_left: value_t;
  logical: array [flow_t] of value_t;
  hits: array [flow_t] of value_t;
  exported: array [flow_t] of value_t;

-- results leaving the write stage

procedure sweep_data(op: op_t);
begin
  assert sweep = sweep_reading & sweep_flow = op.flow "unexpected sweep data";
  if op.carried > 0 then
    sweep := sweep_holding;
    sweep_delta := op.carried;
  else
    sweep := sweep_idle;
    undefine sweep_flow;
  end;
end;

-- the flush takes over a record the sweep holds for the same flow, and waits
-- for one whose ring write was already issued
procedure flush_data(op: op_t);
begin
  assert flush[op.flow] = flush_reading "unexpected flush data";
  flush_sum[op.flow] := op.carried;
  if sweep = sweep_holding then
    if sweep_flow = op.flow then
      flush_sum[op.flow] := flush_sum[op.flow] + sweep_delta;
      sweep := sweep_idle;
      undefine sweep_flow;
      undefine sweep_delta;
    end;
  end;
  flush[op.flow] := flush_completing;
end;

-- one clock of the bank: write back, add with forwarding, shift, read

procedure clock(issue: op_t);
var written: write_t;
    base: value_t;
    forwarded: boolean;
begin
  undefine written;
  written.valid := false;

  -- write back
  alias op: pipe[write_stage] do
    if op.valid then
      assert phase = 1 "write in the read phase";
      bank[op.flow] := op.value;
      written.valid := true;
      written.flow := op.flow;
      written.value := op.value;
      switch op.kind
      case op_sweep:
        sweep_data(op);
      case op_flush:
        flush_data(op);
      else
      end;
    end;
  end;

  -- add, youngest forwarded write first
  alias op: pipe[write_stage - 1] do
    if op.valid then
      base := op.data;
      forwarded := false;
      for i: 1..write_stage - 2 do
        if !forwarded & recent[i].valid then
          if recent[i].flow = op.flow then
            base := recent[i].value;
            forwarded := true;
          end;
        end;
      end;
      if op.kind = op_hit then
        assert base < hit_budget "counter overflow";
        op.value := base + 1;
        assert op.value = op.expected "increment lost or duplicated";
      else
        op.carried := base;
        op.value := 0;
        assert op.carried = op.expected "clear returns a wrong count";
      end;
    end;
  end;

  -- shift
  for s := write_stage to 2 by -1 do
    pipe[s] := pipe[s - 1];
  end;
  for i: 1..write_stage - 2 do
    if write_stage - 1 - i >= 2 then
      recent[write_stage - 1 - i] := recent[write_stage - 2 - i];
    end;
  end;
  recent[1] := written;

  -- read
  pipe[1] := issue;
  if issue.valid then
    assert phase = 0 "read in the write phase";
    assert !written.valid "bank read and written in one cycle";
    pipe[1].data := bank[issue.flow];
  end;

  phase := 1 - phase;
end;

procedure read_op(var op: op_t; kind: kind_t; flow: flow_t);
begin
  undefine op;
  op.valid := true;
  op.kind := kind;
  op.flow := flow;
  if kind = op_hit then
    logical[flow] := logical[flow] + 1;
    op.expected := logical[flow];
  else
    op.expected := logical[flow];
    logical[flow] := 0;
  end;
end;

-- requests in the read phase: a hit or a flush from the lane slot, or the
-- sweep when the slot left the bank idle

ruleset flow: flow_t do

  rule "hit"
    phase = 0 & hits_left > 0 & flush[flow] = flush_none
  ==>
  var op: op_t;
  begin
    read_op(op, op_hit, flow);
    hits_left := hits_left - 1;
    hits[flow] := hits[flow] + 1;
    clock(op);
  end;

  rule "flow flush"
    phase = 0 & flush[flow] = flush_none
  ==>
  var op: op_t;
  begin
    read_op(op, op_flush, flow);
    flush[flow] := flush_reading;
    clock(op);
  end;

  rule "flush completion"
    flush[flow] = flush_completing & !(sweep = sweep_writing & sweep_flow = flow)
  ==>
    assert hits[flow] = exported[flow] + flush_sum[flow] "flush sum misses counts of the old flow";
    assert logical[flow] = 0 "flow counts after its flush";

    -- index reused
    hits[flow] := 0;
    exported[flow] := 0;
    flush[flow] := flush_none;
    undefine flush_sum[flow];
  end;

  rule "sweep read and clear"
    phase = 0 & sweep = sweep_idle & flush[flow] = flush_none
  ==>
  var op: op_t;
  begin
    read_op(op, op_sweep, flow);
    sweep := sweep_reading;
    sweep_flow := flow;
    clock(op);
  end;

end;

rule "no request"
  true
==>
var op: op_t;
begin
  undefine op;
  op.valid := false;
  clock(op);
end;

rule "export write issued"
  sweep = sweep_holding
==>
  sweep := sweep_writing;
end;

rule "export write response"
  sweep = sweep_writing
==>
  exported[sweep_flow] := exported[sweep_flow] + sweep_delta;
  sweep := sweep_idle;
  undefine sweep_flow;
  undefine sweep_delta;
end;

startstate
begin
  phase := 0;
  for s: stage_t do
    undefine pipe[s];
    pipe[s].valid := false;
  end;
  for i: 1..write_stage - 2 do
    undefine recent[i];
    recent[i].valid := false;
  end;
  for f: flow_t do
    bank[f] := 0;
    flush[f] := flush_none;
    undefine flush_sum[f];
    logical[f] := 0;
    hits[f] := 0;
    exported[f] := 0;
  end;
  sweep := sweep_idle;
  undefine sweep_flow;
  undefine sweep_delta;
  hits_left := hit_budget;
end;

-- ghost accounting: counts of the current use of each flow index

function in_flight(f: flow_t): value_t;
var sum: value_t;
begin
  sum := 0;
  for s: stage_t do
    if pipe[s].valid then
      if pipe[s].flow = f & pipe[s].kind != op_hit then
        sum := sum + pipe[s].expected;
      end;
    end;
  end;
  return sum;
end;

function held(f: flow_t): value_t;
begin
  if sweep = sweep_holding | sweep = sweep_writing then
    if sweep_flow = f then
      return sweep_delta;
    end;
  end;
  return 0;
end;

invariant "every increment is counted once"
  forall f: flow_t do
    hits[f] = logical[f] + in_flight(f) + held(f) + exported[f]
              + (flush[f] = flush_completing ? flush_sum[f] : 0)
  end;

invariant "bank holds the count once its updates retire"
  forall f: flow_t do
    (forall s: stage_t do !(pipe[s].valid & pipe[s].flow = f) end) -> bank[f] = logical[f]
  end;
