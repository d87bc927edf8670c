-- block commit, rewind and abort drain of one job
-- blocks are dispatched in order to lanes, decoded out of order, committed in
-- order through the result ring's speculative tail, and rolled back when flagged

const
  MARKERS: true;
  BLOCKS: 3;
  LANES: 2;
  CREDITS: 2;
  RECORDS: 2;
  QUEUE: 3;
  RING: 3;
  WRITES: 12;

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

  status_t: enum { StatusNone, StatusOk, StatusFlag, StatusAborted };

  interval_t: record
    valid: boolean;
    first: block_t;
    last: block_t;
  end;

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

-- close the open interval into the ring, or drop it during an abort
procedure close_open();
begin
  if open.valid then
    push_write(open);
    undefine open;
    open.valid := false;
  end;
end;

procedure commit();
begin
  if spec_tail != committed_tail then
    committed_tail := spec_tail;
    if MARKERS then
      push_marker();
    end;
  end;
end;

-- during an abort a record that finds the ring full is dropped and counted
procedure close_or_drop();
begin
  if open.valid then
    if ring_full() then
      undefine open;
      open.valid := false;
      dropped := dropped + 1;
    else
      close_open();
    end;
  end;
end;

startstate
begin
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

-- reorder starts the head block and snapshots the open interval
rule "head start"
  !aborting & !finishing & order_head < dispatch_next & !head_started
==>
begin
  head_started := true;
  open_copy := open;
  if open.valid & (last_ok = BLOCKS | order_head != last_ok + 1) then
    -- index gap: the open interval cannot join
    if !ring_full() then
      close_open();
      open_copy := open;
    else
      head_started := false;
    end;
  end;
end;

-- stream one record of the head block, joining or closing the open interval
ruleset join: boolean do
  rule "head record"
    !aborting & head_started & queue_count[lane_of[order_head]] > 0
    & !queue[lane_of[order_head]][0].is_end
  ==>
  var l: lane_t;
  begin
    l := lane_of[order_head];
    assert queue[l][0].block = order_head "head lane queue holds another block";
    if join & open.valid then
      open.last := order_head;
      pop_queue(l);
    elsif !open.valid then
      open.valid := true;
      open.first := order_head;
      open.last := order_head;
      pop_queue(l);
    elsif !ring_full() then
      close_open();
      open.valid := true;
      open.first := order_head;
      open.last := order_head;
      pop_queue(l);
    end;
  end;
end;

-- block end of the head: commit, or rewind and close the restored copy
-- a flagged head must find room for the restored interval behind the committed tail
rule "head end"
  !aborting & head_started & queue_count[lane_of[order_head]] > 0
  & queue[lane_of[order_head]][0].is_end
  & (!queue[lane_of[order_head]][0].flagged | !open_copy.valid
     | committed_tail - host_head < RING)
==>
var l: lane_t;
begin
  l := lane_of[order_head];
  assert queue[l][0].block = order_head "head end of another block";
  if !queue[l][0].flagged then
    commit();
    status[order_head] := StatusOk;
    last_ok := order_head;
  else
    spec_tail := committed_tail;
    open := open_copy;
    close_open();
    commit();
    status[order_head] := StatusFlag;
  end;
  pop_queue(l);
  credits[l] := credits[l] + 1;
  order_head := order_head + 1;
  head_started := false;
end;

-- host abort between commits, rolling back a streaming head first
rule "host abort"
  !aborting & !finishing
==>
begin
  aborting := true;
  if head_started then
    spec_tail := committed_tail;
    open := open_copy;
    head_started := false;
  end;
  close_or_drop();
  commit();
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
  !finishing & !aborting & order_head = BLOCKS & !ring_full()
==>
begin
  finishing := true;
  close_open();
  commit();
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
  (finishing | aborting) & !finished & pending_count = 0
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
