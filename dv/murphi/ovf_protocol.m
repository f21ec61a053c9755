const
  lane_count: 2;
  entry_count: 2;
  fifo_depth: 3;
  mask_depth: 2;
  batch_max: 2;
  command_budget: 3;
  write_budget: 3;
  upset_budget: 3;

type
  lane_t: scalarset(lane_count);
  entry_t: scalarset(entry_count);
  fifo_count_t: 0..fifo_depth;
  mask_count_t: 0..mask_depth;
  write_id_t: 1..write_budget;
  data_t: 0..write_budget;
  weight_t: 0..3;

  -- a tree write stands for every token that has no mask half
  op_t: enum { op_tree, op_ovf };

  token_t: record
    op: op_t;
    entry: entry_t;
    id: write_id_t;
    more: boolean;
  end;

  slot_kind_t: enum { slot_empty, slot_token, slot_scrub_read };

  slot_t: record
    kind: slot_kind_t;
    token: token_t;
    entry: entry_t;
    mask: write_id_t;
  end;

  -- a codeword is the write whose data it holds and its count of flipped
  -- bits, and three flips are taken to decode as a single error
  stored_t: record
    data: data_t;
    weight: weight_t;
  end;

  decode_t: record
    busy: boolean;
    entry: entry_t;
    found: weight_t;
    data: data_t;
    behind: 0..4;
    cancel: boolean;
  end;

  lane_state_t: record
    fifo: array [0..fifo_depth - 1] of token_t;
    fifo_count: fifo_count_t;
    fifo_committed: fifo_count_t;
    mask: array [0..mask_depth - 1] of write_id_t;
    mask_count: mask_count_t;
    mask_committed: mask_count_t;
    root: slot_t;
    overflow: slot_t;
    in_batch: boolean;
    table: array [entry_t] of stored_t;
    bad: array [entry_t] of boolean;
    decode: decode_t;
    scrub_waiting: boolean;
    applied: data_t;
    last_write: array [entry_t] of data_t;
  end;

  write_t: record
    entry: entry_t;
    committed: boolean;
  end;

var
  lane: array [lane_t] of lane_state_t;
  commands_left: 0..command_budget;
  next_id: 1..write_budget + 1;
  batch_left: 0..batch_max;
  batch_fails: boolean;
  next_op: op_t;
  next_entry: entry_t;
  issued: array [write_id_t] of write_t;
  upsets_left: 0..upset_budget;

-- command processor

function has_space(op: op_t): boolean;
begin
  for l: lane_t do
    if lane[l].fifo_count = fifo_depth then
      return false;
    end;
    if op = op_ovf & lane[l].mask_count = mask_depth then
      return false;
    end;
  end;
  return op = op_tree | next_id <= write_budget;
end;

procedure push(op: op_t; entry: entry_t; more: boolean);
var token: token_t;
begin
  undefine token;
  token.op := op;
  token.more := more;
  if op = op_ovf then
    token.entry := entry;
    token.id := next_id;
    issued[next_id].entry := entry;
    issued[next_id].committed := false;
  end;

  for l: lane_t do
    alias ln: lane[l] do
      assert ln.fifo_count < fifo_depth "token fifo overflow";
      ln.fifo[ln.fifo_count] := token;
      ln.fifo_count := ln.fifo_count + 1;
      if op = op_ovf then
        assert ln.mask_count < mask_depth "mask fifo overflow";
        ln.mask[ln.mask_count] := next_id;
        ln.mask_count := ln.mask_count + 1;
      end;
    end;
  end;

  if op = op_ovf then
    next_id := next_id + 1;
  end;
end;

-- every uncommitted entry of both fifos belongs to the open batch
procedure close_batch(commit: boolean);
begin
  for l: lane_t do
    alias ln: lane[l] do
      if commit then
        ln.fifo_committed := ln.fifo_count;
        ln.mask_committed := ln.mask_count;
      else
        for i: 0..fifo_depth - 1 do
          if i >= ln.fifo_committed then
            undefine ln.fifo[i];
          end;
        end;
        for i: 0..mask_depth - 1 do
          if i >= ln.mask_committed then
            undefine ln.mask[i];
          end;
        end;
        ln.fifo_count := ln.fifo_committed;
        ln.mask_count := ln.mask_committed;
      end;
    end;
  end;

  -- rolled-back ids are not reused, so a stale mask cannot pass for a new one
  for i: write_id_t do
    if i < next_id & !isundefined(issued[i].committed) then
      if !issued[i].committed then
        if commit then
          issued[i].committed := true;
        else
          undefine issued[i];
        end;
      end;
    end;
  end;
end;

function follows(left: 0..batch_max; fails: boolean): boolean;
begin
  return left > 1 | (left = 1 & !fails);
end;

function ids(op: op_t): 0..1;
begin
  return op = op_ovf ? 1 : 0;
end;

procedure choose_next(op: op_t; entry: entry_t);
begin
  if follows(batch_left, batch_fails) then
    next_op := op;
    if op = op_ovf then
      next_entry := entry;
    else
      undefine next_entry;
    end;
  else
    undefine next_op;
    undefine next_entry;
  end;
end;

ruleset op: op_t; entry: entry_t do
  rule "single write"
    batch_left = 0 & commands_left > 0 & has_space(op)
  ==>
    commands_left := commands_left - 1;
    push(op, entry, false);
    close_batch(true);
  end;

  -- the next command of a batch is parsed before there is room for it, so
  -- it cannot be chosen to fit the fifos
  ruleset fails: boolean; then_op: op_t; then_entry: entry_t do
    rule "batch first write"
      batch_left = 0 & commands_left >= batch_max & has_space(op)
      & next_id + ids(op) + ids(then_op) <= write_budget + 1
    ==>
      commands_left := commands_left - batch_max;
      push(op, entry, true);
      batch_left := fails ? batch_max : batch_max - 1;
      batch_fails := fails;
      choose_next(then_op, then_entry);
    end;
  end;
end;

ruleset then_op: op_t; then_entry: entry_t do
  rule "batch next write"
    batch_left > 0 & (batch_left > 1 | !batch_fails) & has_space(next_op)
    & (!follows(batch_left - 1, batch_fails) | next_id + ids(next_op) + ids(then_op) <= write_budget + 1)
  ==>
    if next_op = op_ovf then
      push(op_ovf, next_entry, batch_left > 1);
    else
      push(op_tree, then_entry, batch_left > 1);
    end;
    batch_left := batch_left - 1;
    choose_next(then_op, then_entry);
    if batch_left = 0 then
      close_batch(true);
      undefine batch_fails;
    end;
  end;
end;

-- the command that fails a batch comes after a whole largest batch, so the
-- rollback meets the fullest fifos
rule "batch command rejected"
  batch_left = 1 & batch_fails
==>
  close_batch(false);
  batch_left := 0;
  undefine batch_fails;
end;

-- overflow table position

procedure mark(l: lane_t; e: entry_t; data: data_t);
begin
  assert lane[l].table[e].data = data "mark lands on a later write";
  lane[l].bad[e] := true;
end;

procedure finish_decode(l: lane_t);
begin
  assert lane[l].scrub_waiting "scrub report without a scrub read";
  lane[l].scrub_waiting := false;
  undefine lane[l].decode;
  lane[l].decode.busy := false;
end;

-- slots behind a scrub read advance its decode
procedure decode_step(l: lane_t; writes: boolean; rewrites: boolean);
begin
  alias d: lane[l].decode; ln: lane[l] do
    if rewrites then
      d.cancel := true;
    end;
    if d.behind < 4 then
      d.behind := d.behind + 1;
    end;

    -- an entry marked bad is never corrected and is reported as uncorrectable
    if d.behind = 3 & d.found != 0 & !d.cancel then
      if ln.bad[d.entry] then
        d.found := 2;
      end;
    end;

    switch d.found
    case 0:
      if d.behind = 3 then
        finish_decode(l);
      end;
    case 1, 3:
      if d.behind = 4 & !writes then
        if !d.cancel then
          assert d.data = ln.last_write[d.entry] "correction lands over a token write";
          assert d.found = 1 "triple error miscorrected";
          ln.table[d.entry].data := d.data;
          ln.table[d.entry].weight := 0;
        end;
        finish_decode(l);
      end;
    case 2:
      if d.behind = 3 then
        if !d.cancel then
          mark(l, d.entry, d.data);
        end;
        finish_decode(l);
      end;
    end;
  end;
end;

procedure apply_write(l: lane_t; token: token_t; mask: write_id_t);
begin
  alias ln: lane[l] do
    assert issued[token.id].committed "uncommitted overflow write applied";
    assert token.entry = issued[token.id].entry "overflow write to the wrong entry";
    assert mask = token.id "overflow write with another write's mask";
    assert token.id > ln.applied "overflow write applied twice or out of order";
    for i: write_id_t do
      if i > ln.applied & i < token.id then
        assert isundefined(issued[i].committed) "overflow write skipped";
      end;
    end;

    ln.applied := token.id;
    ln.last_write[token.entry] := token.id;
    ln.table[token.entry].data := token.id;
    ln.table[token.entry].weight := 0;
    ln.bad[token.entry] := false;
  end;
end;

procedure overflow_stage(l: lane_t);
var writes: boolean;
    rewrites: boolean;
begin
  alias slot: lane[l].overflow; ln: lane[l] do
    writes := false;
    if slot.kind = slot_token then
      writes := slot.token.op = op_ovf;
    end;

    if ln.decode.busy then
      rewrites := false;
      if writes then
        rewrites := slot.token.entry = ln.decode.entry;
      end;
      decode_step(l, writes, rewrites);
    end;

    switch slot.kind
    case slot_token:
      if writes then
        apply_write(l, slot.token, slot.mask);
      end;
    case slot_scrub_read:
      assert !ln.decode.busy "scrub read while a decode is in progress";
      assert ln.scrub_waiting "scrub read the scrubber did not send";
      ln.decode.busy := true;
      ln.decode.entry := slot.entry;
      ln.decode.found := ln.table[slot.entry].weight;
      ln.decode.data := ln.table[slot.entry].data;
      ln.decode.behind := 0;
      ln.decode.cancel := false;
    else
    end;
  end;
end;

-- in one lane cycle the table position acts, the root slot moves on and pops
-- its mask, and a new slot leaves admission
procedure step(l: lane_t; slot: slot_t);
begin
  alias ln: lane[l] do
    overflow_stage(l);

    ln.overflow := ln.root;
    if ln.overflow.kind = slot_token & ln.overflow.token.op = op_ovf then
      assert ln.mask_count > 0 "mask fifo empty at an overflow write";
      assert ln.mask_committed > 0 "uncommitted mask popped";
      ln.overflow.mask := ln.mask[0];
      for i: 0..mask_depth - 1 do
        if i + 1 < ln.mask_count then
          ln.mask[i] := ln.mask[i + 1];
        end;
      end;
      undefine ln.mask[ln.mask_count - 1];
      ln.mask_count := ln.mask_count - 1;
      ln.mask_committed := ln.mask_committed - 1;
    end;

    ln.root := slot;
  end;
end;

procedure empty(var slot: slot_t);
begin
  undefine slot;
  slot.kind := slot_empty;
end;

function idle(l: lane_t): boolean;
begin
  return lane[l].root.kind = slot_empty & lane[l].overflow.kind = slot_empty & !lane[l].decode.busy;
end;

-- lanes step independently, so every drift that the fifos allow occurs
ruleset l: lane_t do

  rule "admit token"
    lane[l].fifo_committed > 0
  ==>
  var slot: slot_t;
  begin
    alias ln: lane[l] do
      empty(slot);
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
      step(l, slot);
    end;
  end;

  -- keys and bubbles write nothing here, so one empty slot stands for both
  rule "admit empty slot"
    !lane[l].in_batch & !idle(l)
  ==>
  var slot: slot_t;
  begin
    empty(slot);
    step(l, slot);
  end;

  ruleset entry: entry_t do
    rule "admit scrub read"
      !lane[l].in_batch & !lane[l].scrub_waiting & lane[l].table[entry].weight > 0
    ==>
    var slot: slot_t;
    begin
      empty(slot);
      slot.kind := slot_scrub_read;
      slot.entry := entry;
      lane[l].scrub_waiting := true;
      step(l, slot);
    end;

    -- a third flip lands only on an entry already marked bad, because SECDED
    -- promises nothing for three flips that no scrub has seen
    rule "upset"
      upsets_left > 0
      & (lane[l].table[entry].weight < 2 | lane[l].table[entry].weight = 2 & lane[l].bad[entry])
    ==>
      upsets_left := upsets_left - 1;
      lane[l].table[entry].weight := lane[l].table[entry].weight + 1;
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
      ln.mask_count := 0;
      ln.mask_committed := 0;
      ln.root.kind := slot_empty;
      ln.overflow.kind := slot_empty;
      ln.in_batch := false;
      for e: entry_t do
        ln.table[e].data := 0;
        ln.table[e].weight := 0;
        ln.bad[e] := false;
        ln.last_write[e] := 0;
      end;
      ln.decode.busy := false;
      ln.scrub_waiting := false;
      ln.applied := 0;
    end;
  end;
  commands_left := command_budget;
  next_id := 1;
  batch_left := 0;
  undefine batch_fails;
  undefine next_op;
  undefine next_entry;
  undefine issued;
  upsets_left := upset_budget;
end;

startstate
  start_run();
end;

function drained(): boolean;
begin
  if batch_left > 0 then
    return false;
  end;
  for l: lane_t do
    if lane[l].fifo_count > 0 | lane[l].mask_count > 0 | !idle(l) | lane[l].scrub_waiting then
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
  for e: entry_t do
    for l: lane_t do
      for k: lane_t do
        assert lane[l].table[e].data = lane[k].table[e].data "lanes hold different overflow entries";
      end;
    end;
  end;
  for l: lane_t do
    for i: write_id_t do
      if !isundefined(issued[i].committed) then
        assert lane[l].applied >= i "committed overflow write not applied";
      end;
    end;
  end;
  start_run();
end;

-- an overflow write in the root slot has not popped its mask yet
function masks_in_order(l: lane_t): boolean;
var count: 0..mask_depth;
    committed: 0..mask_depth;
begin
  alias ln: lane[l] do
    count := 0;
    committed := 0;
    if ln.root.kind = slot_token & ln.root.token.op = op_ovf then
      if ln.mask_count = 0 then
        return false;
      end;
      if ln.mask[0] != ln.root.token.id then
        return false;
      end;
      count := 1;
      committed := 1;
    end;
    for i: 0..fifo_depth - 1 do
      if i < ln.fifo_count then
        if ln.fifo[i].op = op_ovf then
          if count = ln.mask_count then
            return false;
          end;
          if ln.mask[count] != ln.fifo[i].id then
            return false;
          end;
          count := count + 1;
          if i < ln.fifo_committed then
            committed := committed + 1;
          end;
        end;
      end;
    end;
    return count = ln.mask_count & committed = ln.mask_committed;
  end;
end;

invariant "mask fifo holds the masks of the lane's overflow writes in order"
  forall l: lane_t do
    masks_in_order(l)
  end;

invariant "marked entry holds an uncorrectable error"
  forall l: lane_t do
    forall e: entry_t do
      lane[l].bad[e] -> lane[l].table[e].weight >= 2
    end
  end;

invariant "clean entry holds the last write to it"
  forall l: lane_t do
    forall e: entry_t do
      lane[l].table[e].weight = 0 -> lane[l].table[e].data = lane[l].last_write[e]
    end
  end;
