-- block commit, rewind and abort drain of one job
-- blocks are dispatched in order to lanes, decoded out of order, committed in
-- order through the result ring's speculative tail, and rolled back when flagged;
-- the merge's intervals and markers reach the write dma through the pattern unit

const
  MARKERS: true;
  RESTORED_COMMIT: true;
  BLOCKS: 3;
  LANES: 2;
  CREDITS: 2;
  RECORDS: 2;
  QUEUE: 3;
  RING: 3;
  WRITES: 12;
  ITEMS: 3;

type
  block_t: 0..BLOCKS - 1;
  block_count_t: 0..BLOCKS;
  lane_t: 0..LANES - 1;
  credit_t: 0..CREDITS;
  record_count_t: 0..RECORDS;
  queue_index_t: 0..QUEUE - 1;
  queue_count_t: 0..QUEUE;
  pointer_t: 0..31;
  slot_t: 0..RING - 1;
  write_index_t: 0..WRITES - 1;
  write_count_t: 0..WRITES;
  item_index_t: 0..ITEMS - 1;
  item_count_t: 0..ITEMS;

  status_t: enum { StatusNone, StatusOk, StatusFlag, StatusAborted };

  -- long is a hold of at least T, or a recovery within U of the waiting hold
  interval_t: record
    valid: boolean;
    first: block_t;
    last: block_t;
    recovery: boolean;
    long: boolean;
  end;

  item_kind_t: enum { ItemInterval, ItemStart, ItemCommit, ItemRewind };

  item_t: record
    kind: item_kind_t;
    interval: interval_t;
  end;

  waiting_t: record
    valid: boolean;
    first: block_t;
  end;

  restored_t: enum { RestoredNone, RestoredInterval, RestoredEpisode };

  entry_t: record
    block: block_t;
    is_end: boolean;
    flagged: boolean;
  end;

  -- an outstanding write, or a commit marker that carries a visible tail
  pending_t: record
    is_marker: boolean;
    pointer: pointer_t;
  end;

var
  dispatch_next: block_count_t;
  credits: array [lane_t] of credit_t;
  lane_of: array [block_t] of lane_t;
  read_outstanding: array [block_t] of boolean;

  -- lane decode state
  lane_blocks: array [lane_t] of array [0..CREDITS - 1] of block_t;
  lane_block_count: array [lane_t] of 0..CREDITS;
  lane_records: array [lane_t] of record_count_t;
  queue: array [lane_t] of array [queue_index_t] of entry_t;
  queue_count: array [lane_t] of queue_count_t;

  -- reorder
  order_head: block_count_t;
  head_started: boolean;
  status: array [block_t] of status_t;

  -- merge
  open: interval_t;
  open_copy: interval_t;
  last_ok: 0..BLOCKS;
  items: array [item_index_t] of item_t;
  item_count: item_count_t;

  -- pattern unit, and what the last restored close wrote
  waiting: waiting_t;
  waiting_copy: waiting_t;
  start_tail: pointer_t;
  owed: boolean;
  rewound: boolean;
  restored: restored_t;
  second_rewind: restored_t;

  -- write dma
  ring: array [slot_t] of interval_t;
  spec_tail: pointer_t;
  committed_tail: pointer_t;
  visible_tail: pointer_t;
  host_head: pointer_t;
  pending: array [write_index_t] of pending_t;
  pending_count: write_count_t;
  slot_written: array [slot_t] of boolean;
  slot_owner: array [slot_t] of pointer_t;
  slot_acked: array [slot_t] of boolean;

  -- job
  pattern: boolean;
  acked_upto: pointer_t;
  dropped: 0..7;
  aborting: boolean;
  finishing: boolean;
  finished: boolean;
  rest: boolean;

function ring_full(): boolean;
begin
  return spec_tail - host_head >= RING;
end;

function block_final(b: block_t): boolean;
begin
  return status[b] != StatusNone;
end;

procedure push_write(iv: interval_t);
var slot: slot_t;
begin
  slot := spec_tail % RING;
  ring[slot] := iv;
  slot_written[slot] := true;
  slot_owner[slot] := spec_tail;
  slot_acked[slot] := false;
  pending[pending_count].is_marker := false;
  pending[pending_count].pointer := spec_tail;
  pending_count := pending_count + 1;
  spec_tail := spec_tail + 1;
end;

procedure push_marker();
begin
  pending[pending_count].is_marker := true;
  pending[pending_count].pointer := committed_tail;
  pending_count := pending_count + 1;
end;

procedure pop_pending();
begin
  for i: write_index_t do
    if i < pending_count - 1 then
      pending[i] := pending[i + 1];
    end;
  end;
  undefine pending[pending_count - 1];
  pending_count := pending_count - 1;
end;

procedure pop_queue(l: lane_t);
begin
  for i: queue_index_t do
    if i < queue_count[l] - 1 then
      queue[l][i] := queue[l][i + 1];
    end;
  end;
  undefine queue[l][queue_count[l] - 1];
  queue_count[l] := queue_count[l] - 1;
end;

procedure pop_lane_block(l: lane_t);
begin
  if lane_block_count[l] > 1 then
    lane_blocks[l][0] := lane_blocks[l][1];
  end;
  undefine lane_blocks[l][lane_block_count[l] - 1];
  lane_block_count[l] := lane_block_count[l] - 1;
  lane_records[l] := 0;
end;

procedure push_item(kind: item_kind_t; iv: interval_t);
begin
  items[item_count].kind := kind;
  if kind = ItemInterval then
    items[item_count].interval := iv;
  else
    undefine items[item_count].interval;
  end;
  item_count := item_count + 1;
end;

procedure push_marker_item(kind: item_kind_t);
var none: interval_t;
begin
  undefine none;
  push_item(kind, none);
end;

procedure pop_item();
begin
  for i: item_index_t do
    if i < item_count - 1 then
      items[i] := items[i + 1];
    end;
  end;
  undefine items[item_count - 1];
  item_count := item_count - 1;
end;

function item_room(): item_count_t;
begin
  return ITEMS - item_count;
end;

-- close the open interval into the item stream
procedure close_open();
begin
  if open.valid then
    push_item(ItemInterval, open);
    undefine open;
    open.valid := false;
  end;
end;

-- write dma commit, on the commit item
procedure commit();
begin
  if spec_tail != committed_tail then
    committed_tail := spec_tail;
    if MARKERS then
      push_marker();
    end;
  end;
end;

procedure open_record(b: block_t; recovery: boolean; long: boolean);
begin
  open.valid := true;
  open.first := b;
  open.last := b;
  open.recovery := recovery;
  open.long := long;
end;

-- a plain job or a pattern job
ruleset job_pattern: boolean do
  startstate
  begin
    pattern := job_pattern;
    dispatch_next := 0;
    for l: lane_t do
      credits[l] := CREDITS;
      lane_block_count[l] := 0;
      lane_records[l] := 0;
      queue_count[l] := 0;
      undefine lane_blocks[l];
      undefine queue[l];
    end;
    undefine lane_of;
    for b: block_t do
      read_outstanding[b] := false;
      status[b] := StatusNone;
    end;
    order_head := 0;
    head_started := false;
    undefine open;
    open.valid := false;
    undefine open_copy;
    open_copy.valid := false;
    last_ok := BLOCKS;
    undefine items;
    item_count := 0;
    undefine waiting;
    waiting.valid := false;
    undefine waiting_copy;
    waiting_copy.valid := false;
    start_tail := 0;
    owed := false;
    rewound := false;
    restored := RestoredNone;
    second_rewind := RestoredNone;
    undefine ring;
    spec_tail := 0;
    committed_tail := 0;
    visible_tail := 0;
    host_head := 0;
    undefine pending;
    pending_count := 0;
    for s: slot_t do
      slot_written[s] := false;
      slot_acked[s] := false;
    end;
    undefine slot_owner;
    acked_upto := 0;
    dropped := 0;
    aborting := false;
    finishing := false;
    finished := false;
    undefine rest;
  end;
end;

-- dispatch in block order to any lane with credit
ruleset l: lane_t do
  rule "dispatch"
    !aborting & dispatch_next < BLOCKS & credits[l] > 0
  ==>
  begin
    lane_of[dispatch_next] := l;
    read_outstanding[dispatch_next] := true;
    lane_blocks[l][lane_block_count[l]] := dispatch_next;
    lane_block_count[l] := lane_block_count[l] + 1;
    credits[l] := credits[l] - 1;
    dispatch_next := dispatch_next + 1;
  end;
end;

-- payload reads return in any order, also during an abort
ruleset b: block_t do
  rule "read returns"
    read_outstanding[b]
  ==>
  begin
    read_outstanding[b] := false;
  end;
end;

-- a lane produces records of its current block, then its block end
ruleset l: lane_t do
  rule "lane record"
    !aborting & lane_block_count[l] > 0 & lane_records[l] < RECORDS & queue_count[l] < QUEUE
  ==>
  begin
    queue[l][queue_count[l]].block := lane_blocks[l][0];
    queue[l][queue_count[l]].is_end := false;
    queue[l][queue_count[l]].flagged := false;
    queue_count[l] := queue_count[l] + 1;
    lane_records[l] := lane_records[l] + 1;
  end;

  ruleset flag: boolean do
    rule "lane block end"
      !aborting & lane_block_count[l] > 0 & queue_count[l] < QUEUE
      & !read_outstanding[lane_blocks[l][0]]
    ==>
    begin
      queue[l][queue_count[l]].block := lane_blocks[l][0];
      queue[l][queue_count[l]].is_end := true;
      queue[l][queue_count[l]].flagged := flag;
      queue_count[l] := queue_count[l] + 1;
      pop_lane_block(l);
    end;
  end;
end;

-- reorder starts the head block and snapshots the open interval; the start item
-- goes ahead of the close that an index gap causes
rule "head start"
  !aborting & !finishing & order_head < dispatch_next & !head_started & item_room() >= 2
==>
begin
  head_started := true;
  push_marker_item(ItemStart);
  open_copy := open;
  if open.valid & (last_ok = BLOCKS | order_head != last_ok + 1) then
    close_open();
    open_copy := open;
  end;
end;

-- stream one record of the head block, joining an open interval of its class or
-- closing it; plain jobs have only the hold class, and the record's length and
-- timing are chosen freely
ruleset join: boolean; recovery: boolean; long: boolean do
  rule "head record"
    !aborting & head_started & queue_count[lane_of[order_head]] > 0
    & !queue[lane_of[order_head]][0].is_end & (pattern | !recovery & !long)
  ==>
  var l: lane_t;
  begin
    l := lane_of[order_head];
    assert queue[l][0].block = order_head "head lane queue holds another block";
    if join & open.valid & open.recovery = recovery then
      open.last := order_head;
      open.long := long;
      pop_queue(l);
    elsif !open.valid then
      open_record(order_head, recovery, long);
      pop_queue(l);
    elsif item_room() >= 1 then
      close_open();
      open_record(order_head, recovery, long);
      pop_queue(l);
    end;
  end;
end;

-- block end of the head: commit, or rewind and close the restored copy, which
-- the merge commits on its own
rule "head end"
  !aborting & head_started & queue_count[lane_of[order_head]] > 0
  & queue[lane_of[order_head]][0].is_end
  & item_room() >= (queue[lane_of[order_head]][0].flagged ? 3 : 1)
==>
var l: lane_t;
begin
  l := lane_of[order_head];
  assert queue[l][0].block = order_head "head end of another block";
  if !queue[l][0].flagged then
    push_marker_item(ItemCommit);
    status[order_head] := StatusOk;
    last_ok := order_head;
  else
    push_marker_item(ItemRewind);
    open := open_copy;
    close_open();
    if RESTORED_COMMIT then
      push_marker_item(ItemCommit);
    end;
    status[order_head] := StatusFlag;
  end;
  pop_queue(l);
  credits[l] := credits[l] + 1;
  order_head := order_head + 1;
  head_started := false;
end;

-- host abort between commits, rolling back a streaming head first
rule "host abort"
  !aborting & !finishing & item_room() >= 3
==>
begin
  aborting := true;
  if head_started then
    push_marker_item(ItemRewind);
    open := open_copy;
    head_started := false;
  end;
  close_open();
  push_marker_item(ItemCommit);
  for b: block_t do
    if status[b] = StatusNone then
      status[b] := StatusAborted;
    end;
  end;
  for l: lane_t do
    queue_count[l] := 0;
    undefine queue[l];
    lane_block_count[l] := 0;
    lane_records[l] := 0;
    undefine lane_blocks[l];
  end;
end;

-- end of the job: close the open interval after the last commit
rule "finish"
  !finishing & !aborting & order_head = BLOCKS & item_room() >= 2
==>
begin
  finishing := true;
  close_open();
  push_marker_item(ItemCommit);
end;

-- the pattern unit takes one item: a plain job writes each interval, a pattern job
-- writes an episode for a recovery in time behind a long hold; a record waits for
-- ring space, or is dropped and counted during an abort
rule "pattern item"
  item_count > 0
  & (items[0].kind != ItemInterval | !ring_full() | aborting
     | pattern & (!items[0].interval.recovery | !waiting.valid | !items[0].interval.long))
==>
var iv: interval_t;
var result: interval_t;
var send: boolean;
begin
  send := false;
  switch items[0].kind
  case ItemInterval:
    iv := items[0].interval;
    if !pattern then
      result := iv;
      send := true;
    elsif !iv.recovery then
      waiting.valid := iv.long;
      if iv.long then
        waiting.first := iv.first;
      else
        undefine waiting.first;
      end;
    else
      if waiting.valid & iv.long then
        result := iv;
        result.first := waiting.first;
        result.recovery := false;
        result.long := false;
        send := true;
      end;
      undefine waiting;
      waiting.valid := false;
    end;
    if send then
      if !ring_full() then
        push_write(result);
      else
        dropped := dropped + 1;
      end;
      if owed then
        restored := pattern ? RestoredEpisode : RestoredInterval;
      end;
    end;
  case ItemStart:
    waiting_copy := waiting;
    start_tail := spec_tail;
  case ItemCommit:
    commit();
    if !owed then
      rewound := false;
    end;
    owed := false;
  case ItemRewind:
    assert start_tail <= committed_tail "a rewind erases a record written before its block started";
    if rewound then
      second_rewind := restored;
    end;
    waiting := waiting_copy;
    spec_tail := committed_tail;
    owed := true;
    rewound := true;
    restored := RestoredNone;
  end;
  pop_item();
end;

-- write responses return in order, markers move the visible tail
rule "write response"
  pending_count > 0
==>
var s: slot_t;
begin
  if pending[0].is_marker then
    visible_tail := pending[0].pointer;
  else
    s := pending[0].pointer % RING;
    if slot_owner[s] = pending[0].pointer then
      slot_acked[s] := true;
    end;
    if !MARKERS then
      acked_upto := pending[0].pointer + 1;
      if acked_upto < committed_tail then
        visible_tail := acked_upto;
      else
        visible_tail := committed_tail;
      end;
    end;
  end;
  pop_pending();
end;

-- the host consumes visible records
rule "host consume"
  host_head < visible_tail
==>
begin
  host_head := host_head + 1;
end;

rule "complete"
  (finishing | aborting) & !finished & pending_count = 0 & item_count = 0
  & forall b: block_t do !read_outstanding[b] end
==>
begin
  finished := true;
end;

-- a finished job rests, which keeps the final state from reading as a deadlock
rule "rest"
  finished
==>
begin
  rest := isundefined(rest) | !rest;
end;

-- ownership: a visible slot holds the data of its last write, which has been acknowledged
invariant "visible slots are written and acknowledged"
  forall p: pointer_t do
    (p >= host_head & p < visible_tail) ->
      (slot_written[p % RING] & slot_owner[p % RING] = p & slot_acked[p % RING])
  end;

-- data: a visible interval covers only blocks that committed without a flag
invariant "visible intervals come from ok blocks"
  forall p: pointer_t do
    (p >= host_head & p < visible_tail) ->
      (status[ring[p % RING].first] = StatusOk & status[ring[p % RING].last] = StatusOk)
  end;

-- order: blocks before the head all have their status
invariant "commit in order"
  forall b: block_t do
    (b < order_head) -> block_final(b)
  end;

invariant "tails ordered"
  visible_tail <= committed_tail & committed_tail <= spec_tail & host_head <= visible_tail;

invariant "every block ends with one status"
  finished -> forall b: block_t do status[b] != StatusNone end;

invariant "no read outlives the job"
  finished -> forall b: block_t do !read_outstanding[b] end;

-- two flagged head blocks in a row, behind the restored close of an interval and
-- of an episode
cover "second rewind behind a restored interval" second_rewind = RestoredInterval;

cover "second rewind behind a restored episode" second_rewind = RestoredEpisode;

