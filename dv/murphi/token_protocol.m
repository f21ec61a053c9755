const
  lane_count: 2;
  row_count: 2;
  fifo_depth: 3;
  batch_max: 2;
  command_budget: 4;
  key_budget: 2;
  result_depth: 2;
  completion_depth: 3;

type
  lane_t: scalarset(lane_count);
  row_t: scalarset(row_count);
  id_t: 0..command_budget - 1;
  count_t: 0..command_budget;
  fifo_count_t: 0..fifo_depth;
  result_count_t: 0..result_depth;
  completion_count_t: 0..completion_depth;

  op_t: enum { op_write, op_fence, op_flush };
  exit_t: enum { exit_fence, exit_flush };

  token_t: record
    op: op_t;
    row: row_t;
    id: id_t;
    more: boolean;
  end;

  slot_kind_t: enum { slot_bubble, slot_key, slot_token, slot_scrub_read, slot_scrub_write };

  slot_t: record
    kind: slot_kind_t;
    token: token_t;
    row: row_t;
    found: boolean;
    early: array [exit_t] of boolean;
  end;

  hold_t: record
    waiting: boolean;
    ahead: result_count_t;
  end;

  scrub_t: enum { scrub_idle, scrub_reading, scrub_holding, scrub_writing };

  lane_state_t: record
    fifo: array [0..fifo_depth - 1] of token_t;
    fifo_count: fifo_count_t;
    fifo_committed: fifo_count_t;
    slot: slot_t;
    in_batch: boolean;
    applied: count_t;
    last_more: boolean;
    corrupt: array [row_t] of boolean;
    results: array [0..result_depth - 1] of array [exit_t] of boolean;
    result_count: result_count_t;
    keys_left: 0..key_budget;
    scrub: scrub_t;
    scrub_row: row_t;
    scrub_cancel: boolean;
    row_rewritten: boolean;
    hold: array [exit_t] of hold_t;
    flush_reading: boolean;
    flush_waits: 0..2;
  end;

  tracker_t: record
    active: boolean;
    id: id_t;
    exited: array [lane_t] of boolean;
    done: array [lane_t] of boolean;
  end;

  completion_t: record
    op: op_t;
    done: boolean;
  end;

var
  lane: array [lane_t] of lane_state_t;
  next_id: count_t;
  committed_id: count_t;
  commands_left: count_t;
  batch_left: 0..batch_max;
  batch_fails: boolean;
  tracker: array [exit_t] of tracker_t;
  completion: array [0..completion_depth - 1] of completion_t;
  completion_count: completion_count_t;
  upsets_left: 0..1;
  issued: array [id_t] of token_t;

-- command processor

function can_issue(): boolean;
begin
  if completion_count = completion_depth then
    return false;
  end;
  for l: lane_t do
    if lane[l].fifo_count = fifo_depth then
      return false;
    end;
  end;
  return true;
end;

procedure push_completion(op: op_t; done: boolean);
begin
  assert completion_count < completion_depth "completion buffer overflow";
  completion[completion_count].op := op;
  completion[completion_count].done := done;
  completion_count := completion_count + 1;
end;

procedure finish_completion(op: op_t);
var found: boolean;
begin
  found := false;
  for i: 0..completion_depth - 1 do
    if !found & i < completion_count then
      if completion[i].op = op & !completion[i].done then
        completion[i].done := true;
        found := true;
      end;
    end;
  end;
  assert found "completion without a pending entry";
end;

procedure write_token(var token: token_t);
begin
  token.id := next_id;
  for l: lane_t do
    assert lane[l].fifo_count < fifo_depth "token fifo overflow";
    lane[l].fifo[lane[l].fifo_count] := token;
    lane[l].fifo_count := lane[l].fifo_count + 1;
  end;
  issued[next_id] := token;
  next_id := next_id + 1;
end;

procedure write_command(row: row_t; more: boolean);
var token: token_t;
begin
  undefine token;
  token.op := op_write;
  token.row := row;
  token.more := more;
  write_token(token);
  push_completion(op_write, false);
end;

-- every pending write belongs to the open batch
procedure close_batch(commit: boolean);
begin
  for l: lane_t do
    if commit then
      lane[l].fifo_committed := lane[l].fifo_count;
    else
      for i: 0..fifo_depth - 1 do
        if i >= lane[l].fifo_committed then
          undefine lane[l].fifo[i];
        end;
      end;
      lane[l].fifo_count := lane[l].fifo_committed;
    end;
  end;
  if commit then
    committed_id := next_id;
  else
    for i: id_t do
      if i >= committed_id then
        undefine issued[i];
      end;
    end;
    next_id := committed_id;
  end;
  for i: 0..completion_depth - 1 do
    if i < completion_count then
      if completion[i].op = op_write then
        completion[i].done := true;
      end;
    end;
  end;
end;

function op_of(e: exit_t): op_t;
begin
  return e = exit_fence ? op_fence : op_flush;
end;

procedure open_tracker(e: exit_t);
var token: token_t;
begin
  tracker[e].active := true;
  tracker[e].id := next_id;
  for l: lane_t do
    tracker[e].exited[l] := false;
    tracker[e].done[l] := false;
  end;
  undefine token;
  token.op := op_of(e);
  token.more := false;
  write_token(token);
  push_completion(op_of(e), false);
  close_batch(true);
end;

ruleset row: row_t do
  rule "single write"
    batch_left = 0 & commands_left > 0 & can_issue()
  ==>
    commands_left := commands_left - 1;
    write_command(row, false);
    close_batch(true);
  end;

  ruleset fails: boolean do
    rule "batch first write"
      batch_left = 0 & commands_left >= batch_max & can_issue()
    ==>
      commands_left := commands_left - batch_max;
      write_command(row, true);
      batch_left := fails ? batch_max : batch_max - 1;
      batch_fails := fails;
    end;
  end;

  rule "batch next write"
    batch_left > 0 & (batch_left > 1 | !batch_fails) & can_issue()
  ==>
    write_command(row, batch_left > 1);
    batch_left := batch_left - 1;
    if batch_left = 0 then
      close_batch(true);
      undefine batch_fails;
    end;
  end;
end;

-- a failing batch chains one command past the largest batch, which holds the
-- most tokens and completions before the rollback
rule "batch command rejected"
  batch_left = 1 & batch_fails & completion_count < completion_depth
==>
  close_batch(false);
  push_completion(op_write, true);
  batch_left := 0;
  undefine batch_fails;
end;

-- one fence and one flush open at a time
ruleset e: exit_t do
  rule "fence or flow flush"
    batch_left = 0 & commands_left > 0 & !tracker[e].active & can_issue()
  ==>
    commands_left := commands_left - 1;
    open_tracker(e);
  end;
end;

rule "completion written"
  completion_count > 0 & completion[0].done
==>
  for i: 0..completion_depth - 1 do
    if i + 1 < completion_count then
      completion[i] := completion[i + 1];
    end;
  end;
  undefine completion[completion_count - 1];
  completion_count := completion_count - 1;
end;

-- fence and flush completion

procedure lane_done(l: lane_t; e: exit_t);
begin
  alias t: tracker[e] do
    assert t.active & t.exited[l] & !t.done[l] "unexpected fence or flush done";
    t.done[l] := true;
    if forall k: lane_t do t.done[k] end then
      for k: lane_t do
        assert lane[k].applied > t.id "completed before an earlier token was applied";
        assert !(lane[k].slot.kind = slot_key & lane[k].slot.early[e]) "completed before an earlier key left the lane";
        for i: 0..result_depth - 1 do
          if i < lane[k].result_count then
            assert !lane[k].results[i][e] "completed before an earlier result was accepted";
          end;
        end;
      end;
      finish_completion(op_of(e));
      undefine t;
      t.active := false;
    end;
  end;
end;

-- a flush is done in a lane once it is released and its counter read is back
procedure flush_step(l: lane_t);
begin
  lane[l].flush_waits := lane[l].flush_waits - 1;
  if lane[l].flush_waits = 0 then
    undefine lane[l].flush_waits;
    lane_done(l, exit_flush);
  end;
end;

procedure release(l: lane_t; e: exit_t);
begin
  if e = exit_fence then
    lane_done(l, e);
  else
    flush_step(l);
  end;
end;

-- a lane slot accesses the table and leaves one step after its admission

procedure access(l: lane_t);
begin
  alias slot: lane[l].slot; ln: lane[l] do
    switch slot.kind
    case slot_token:
      assert slot.token.id = ln.applied "token applied out of order, lost or duplicated";
      assert slot.token = issued[slot.token.id] "lanes apply different tokens";
      ln.applied := ln.applied + 1;
      ln.last_more := slot.token.more;
      if forall k: lane_t do lane[k].applied > slot.token.id end then
        undefine issued[slot.token.id];
      end;
      if slot.token.op = op_write then
        ln.corrupt[slot.token.row] := false;
        if ln.scrub != scrub_idle & ln.scrub != scrub_reading then
          if slot.token.row = ln.scrub_row then
            ln.row_rewritten := true;
          end;
        end;
      end;
    case slot_key:
      assert !ln.last_more "key between the tokens of a batch";
    case slot_scrub_read:
      slot.found := ln.corrupt[slot.row];
    case slot_scrub_write:
      assert !ln.row_rewritten "scrub write overwrites token data";
      ln.corrupt[slot.row] := false;
    else
    end;
  end;
end;

procedure leave(l: lane_t);
var e: exit_t;
begin
  alias slot: lane[l].slot; ln: lane[l] do
    switch slot.kind
    case slot_key:
      assert ln.result_count < result_depth "result without a credit";
      ln.results[ln.result_count] := slot.early;
      ln.result_count := ln.result_count + 1;
    case slot_token:
      if slot.token.op != op_write then
        e := slot.token.op = op_fence ? exit_fence : exit_flush;
        alias t: tracker[e] do
          assert t.active & t.id = slot.token.id & !t.exited[l] "unexpected fence or flush exit";
          t.exited[l] := true;
        end;
        if e = exit_flush then
          assert !ln.flush_reading "flush read already pending";
          ln.flush_reading := true;
          ln.flush_waits := 2;
        end;
        if ln.result_count = 0 then
          release(l, e);
        else
          ln.hold[e].waiting := true;
          ln.hold[e].ahead := ln.result_count;
        end;
      end;
    case slot_scrub_read:
      assert ln.scrub = scrub_reading "unexpected scrub read return";
      if slot.found then
        ln.scrub := scrub_holding;
        ln.row_rewritten := false;
      else
        ln.scrub := scrub_idle;
        undefine ln.scrub_row;
        undefine ln.scrub_cancel;
      end;
    case slot_scrub_write:
      assert ln.scrub = scrub_writing "unexpected scrub write exit";
      ln.scrub := scrub_idle;
      undefine ln.scrub_row;
      undefine ln.scrub_cancel;
      undefine ln.row_rewritten;
    else
    end;
  end;
end;

procedure step(l: lane_t; slot: slot_t);
begin
  access(l);
  leave(l);
  lane[l].slot := slot;
end;

procedure bubble(var slot: slot_t);
begin
  undefine slot;
  slot.kind := slot_bubble;
end;

-- lanes step independently and drift as far as the token fifos allow
ruleset l: lane_t do

  rule "admit key"
    !lane[l].in_batch & lane[l].keys_left > 0
    & (lane[l].slot.kind = slot_key ? 1 : 0) + lane[l].result_count < result_depth
  ==>
  var slot: slot_t;
  begin
    bubble(slot);
    slot.kind := slot_key;
    for e: exit_t do
      slot.early[e] := false;
    end;
    lane[l].keys_left := lane[l].keys_left - 1;
    step(l, slot);
  end;

  rule "admit token"
    lane[l].fifo_committed > 0
  ==>
  var slot: slot_t;
      e: exit_t;
  begin
    alias ln: lane[l] do
      bubble(slot);
      slot.kind := slot_token;
      slot.token := ln.fifo[0];
      for i: 0..fifo_depth - 1 do
        if i + 1 < ln.fifo_count then
          ln.fifo[i] := ln.fifo[i + 1];
        end;
      end;
      undefine ln.fifo[ln.fifo_count - 1];
      ln.fifo_count := ln.fifo_count - 1;
      ln.fifo_committed := ln.fifo_committed - 1;
      ln.in_batch := slot.token.more;

      -- scrub cancel
      if (ln.scrub = scrub_reading | ln.scrub = scrub_holding) & slot.token.op = op_write then
        if slot.token.row = ln.scrub_row then
          ln.scrub_cancel := true;
        end;
      end;

      -- mark keys ahead of a fence or flush
      if slot.token.op != op_write then
        e := slot.token.op = op_fence ? exit_fence : exit_flush;
        if ln.slot.kind = slot_key then
          ln.slot.early[e] := true;
        end;
        for i: 0..result_depth - 1 do
          if i < ln.result_count then
            ln.results[i][e] := true;
          end;
        end;
      end;

      step(l, slot);
    end;
  end;

  ruleset row: row_t do
    rule "admit scrub read"
      !lane[l].in_batch & lane[l].scrub = scrub_idle & lane[l].corrupt[row]
    ==>
    var slot: slot_t;
    begin
      bubble(slot);
      slot.kind := slot_scrub_read;
      slot.row := row;
      lane[l].scrub := scrub_reading;
      lane[l].scrub_row := row;
      lane[l].scrub_cancel := false;
      step(l, slot);
    end;
  end;

  rule "admit scrub write"
    !lane[l].in_batch & lane[l].scrub = scrub_holding & !lane[l].scrub_cancel
  ==>
  var slot: slot_t;
  begin
    bubble(slot);
    slot.kind := slot_scrub_write;
    slot.row := lane[l].scrub_row;
    lane[l].scrub := scrub_writing;
    step(l, slot);
  end;

  rule "drop correction"
    lane[l].scrub = scrub_holding & lane[l].scrub_cancel
  ==>
    lane[l].scrub := scrub_idle;
    undefine lane[l].scrub_row;
    undefine lane[l].scrub_cancel;
    undefine lane[l].row_rewritten;
  end;

  rule "bubble"
    !lane[l].in_batch & lane[l].slot.kind != slot_bubble
  ==>
  var slot: slot_t;
  begin
    bubble(slot);
    step(l, slot);
  end;

  rule "result accepted"
    lane[l].result_count > 0
  ==>
    alias ln: lane[l] do
      for i: 0..result_depth - 1 do
        if i + 1 < ln.result_count then
          ln.results[i] := ln.results[i + 1];
        end;
      end;
      undefine ln.results[ln.result_count - 1];
      ln.result_count := ln.result_count - 1;
      for e: exit_t do
        if ln.hold[e].waiting then
          ln.hold[e].ahead := ln.hold[e].ahead - 1;
          if ln.hold[e].ahead = 0 then
            ln.hold[e].waiting := false;
            undefine ln.hold[e].ahead;
            release(l, e);
          end;
        end;
      end;
    end;
  end;

  rule "flush counters read"
    lane[l].flush_reading
  ==>
    lane[l].flush_reading := false;
    flush_step(l);
  end;

  ruleset row: row_t do
    rule "upset"
      upsets_left > 0
    ==>
      upsets_left := 0;
      lane[l].corrupt[row] := true;
    end;
  end;

end;

-- runs

procedure start_run();
begin
  undefine lane;
  for l: lane_t do
    alias ln: lane[l] do
      ln.fifo_count := 0;
      ln.fifo_committed := 0;
      ln.slot.kind := slot_bubble;
      ln.in_batch := false;
      ln.applied := 0;
      ln.last_more := false;
      for r: row_t do
        ln.corrupt[r] := false;
      end;
      ln.result_count := 0;
      ln.keys_left := key_budget;
      ln.scrub := scrub_idle;
      for e: exit_t do
        ln.hold[e].waiting := false;
      end;
      ln.flush_reading := false;
    end;
  end;
  next_id := 0;
  committed_id := 0;
  commands_left := command_budget;
  batch_left := 0;
  undefine batch_fails;
  undefine tracker;
  for e: exit_t do
    tracker[e].active := false;
  end;
  undefine completion;
  completion_count := 0;
  upsets_left := 1;
  undefine issued;
end;

startstate
  start_run();
end;

function drained(): boolean;
begin
  if batch_left > 0 | completion_count > 0 | exists e: exit_t do tracker[e].active end then
    return false;
  end;
  for l: lane_t do
    if lane[l].fifo_count > 0 | lane[l].slot.kind != slot_bubble | lane[l].result_count > 0
       | lane[l].scrub != scrub_idle | lane[l].flush_reading then
      return false;
    end;
  end;
  return true;
end;

-- runs are finite and start over once drained, so a state that can never
-- drain shows as a deadlock
rule "run complete"
  drained()
==>
  for l: lane_t do
    assert lane[l].applied = committed_id "committed token not applied";
  end;
  start_run();
end;

invariant "open batch has its next token committed"
  forall l: lane_t do
    lane[l].in_batch -> lane[l].fifo_committed > 0
  end;

invariant "lanes apply only committed tokens"
  forall l: lane_t do
    lane[l].applied <= committed_id
  end;
