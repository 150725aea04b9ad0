-- one read port, one rule firing per clock cycle
-- job 0 has reserved scale pair P and line 16; its source read follows later
-- job 1 (same sequence) is released later; its walker and append path read
-- scale pair P and its KV stream reads line 16, all behind job 0's writes
-- job 2 (another sequence) sends a walker read that may queue behind job 1's
-- the job queue and the query loader hold their answers until job 0's writes
-- and job 1's partition are done, while job 0's source read needs a region

const
  PORT_LIMIT: 8;
  KV_GUARANTEED: 4;
  METADATA_LIMIT: PORT_LIMIT - KV_GUARANTEED;
  REORDER_SLOTS: 8;
  QUEUE_DEPTH: 2;
  KV_BEFORE: 2;
  KV_AFTER: 7;
  KV_BURSTS: KV_BEFORE + 1 + KV_AFTER;
  TRACKED_BURST: KV_BEFORE;
  OTHER_READS: 1;
  META_REGIONS: 2;
  HOLDING_REGION_CAP: META_REGIONS - 1;

type
  kv_index_t: 0 .. KV_BURSTS;
  kv_count_t: 0 .. PORT_LIMIT;
  queue_count_t: 0 .. QUEUE_DEPTH;
  queue_index_t: 0 .. QUEUE_DEPTH - 1;
  other_count_t: 0 .. OTHER_READS;
  region_count_t: 0 .. META_REGIONS + 1;

  -- metadata reads followed one by one; an arrived answer waits in its
  -- region until its requester reads it out
  read_t: enum { SOURCE_0, SOURCE_1, APPEND_SCALE_1, WALK_SCALE_1, WALK_2,
                 DESCRIPTOR, QUERY };
  read_state_t: enum { READ_ABSENT, READ_WAITING, READ_QUEUED, READ_OUTSTANDING,
                       READ_ARRIVED, READ_RETURNED };
  queue_entry_t: enum { ENTRY_SOURCE_0, ENTRY_SOURCE_1, ENTRY_APPEND_SCALE_1,
                        ENTRY_WALK_SCALE_1, ENTRY_WALK_2, ENTRY_DESCRIPTOR,
                        ENTRY_QUERY, ENTRY_OTHER };
  requester_t: enum { REQUESTER_SOURCE, REQUESTER_APPEND, REQUESTER_WALKER, REQUESTER_KV };
  range_t: enum { RANGE_SCALE_P, RANGE_LINE_16, RANGE_LINE_17 };
  write_state_t: enum { WRITE_WAITING, WRITE_SENT, WRITE_ACKED };

  read_return_t: enum { RETURN_NONE, RETURN_KV, RETURN_OTHER,
                        RETURN_SOURCE_0, RETURN_SOURCE_1, RETURN_APPEND_SCALE_1,
                        RETURN_WALK_SCALE_1, RETURN_WALK_2, RETURN_DESCRIPTOR,
                        RETURN_QUERY };
  write_return_t: enum { ACK_NONE, ACK_SCALE_P, ACK_LINE_16, ACK_LINE_17 };

var
  -- requesters
  read_state: array [read_t] of read_state_t;
  walk_2_first: boolean;
  kv_entered: kv_index_t;
  others_waiting: other_count_t;
  holding: array [requester_t] of boolean;

  -- port queues and limits
  metadata_queue: array [queue_index_t] of queue_entry_t;
  metadata_count: queue_count_t;
  kv_issued: kv_index_t;
  kv_returned: kv_index_t;
  kv_consumed: kv_index_t;
  others_outstanding: other_count_t;
  others_arrived: other_count_t;
  prefer_metadata: boolean;
  metadata_passed: 0 .. 2;
  kv_passed: 0 .. 2;

  -- write tracker and write port
  reserved: array [range_t] of boolean;
  write_state: array [range_t] of write_state_t;
  scale_p_written: boolean;
  line_16_written: boolean;

  job_1_released: boolean;

-- static read table

function read_of(e: queue_entry_t): read_t;
begin
  switch e
  case ENTRY_SOURCE_0: return SOURCE_0;
  case ENTRY_SOURCE_1: return SOURCE_1;
  case ENTRY_APPEND_SCALE_1: return APPEND_SCALE_1;
  case ENTRY_WALK_SCALE_1: return WALK_SCALE_1;
  case ENTRY_DESCRIPTOR: return DESCRIPTOR;
  case ENTRY_QUERY: return QUERY;
  end;
  return WALK_2;
end;

function entry_of(r: read_t): queue_entry_t;
begin
  switch r
  case SOURCE_0: return ENTRY_SOURCE_0;
  case SOURCE_1: return ENTRY_SOURCE_1;
  case APPEND_SCALE_1: return ENTRY_APPEND_SCALE_1;
  case WALK_SCALE_1: return ENTRY_WALK_SCALE_1;
  case DESCRIPTOR: return ENTRY_DESCRIPTOR;
  case QUERY: return ENTRY_QUERY;
  end;
  return ENTRY_WALK_2;
end;

function return_of(r: read_t): read_return_t;
begin
  switch r
  case SOURCE_0: return RETURN_SOURCE_0;
  case SOURCE_1: return RETURN_SOURCE_1;
  case APPEND_SCALE_1: return RETURN_APPEND_SCALE_1;
  case WALK_SCALE_1: return RETURN_WALK_SCALE_1;
  case DESCRIPTOR: return RETURN_DESCRIPTOR;
  case QUERY: return RETURN_QUERY;
  end;
  return RETURN_WALK_2;
end;

function reads_scale_p(r: read_t): boolean;
begin
  return r = APPEND_SCALE_1 | r = WALK_SCALE_1;
end;

-- the job queue and the query loader may stop taking answers
function is_holding_reader(r: read_t): boolean;
begin
  return r = DESCRIPTOR | r = QUERY;
end;

function job_0_written(): boolean;
begin
  return write_state[RANGE_SCALE_P] = WRITE_ACKED
       & write_state[RANGE_LINE_16] = WRITE_ACKED;
end;

-- the job table stays full until job 0 ends, and both Q sets of the query
-- loader stay in use until compute ends job 1's partition
function answer_taken(r: read_t): boolean;
begin
  switch r
  case DESCRIPTOR: return job_0_written();
  case QUERY: return kv_consumed = KV_BURSTS;
  end;
  return true;
end;

function holds_region(r: read_t): boolean;
begin
  return read_state[r] = READ_QUEUED | read_state[r] = READ_OUTSTANDING
       | read_state[r] = READ_ARRIVED;
end;

function others_queued(): other_count_t;
var n: other_count_t;
begin
  n := 0;
  for i: queue_index_t do
    if i < metadata_count then
      if metadata_queue[i] = ENTRY_OTHER then
        n := n + 1;
      end;
    end;
  end;
  return n;
end;

function regions_used(): region_count_t;
var n: region_count_t;
begin
  n := others_queued() + others_outstanding + others_arrived;
  for r: read_t do
    if holds_region(r) then
      n := n + 1;
    end;
  end;
  return n;
end;

function holding_regions(): region_count_t;
var n: region_count_t;
begin
  n := 0;
  for r: read_t do
    if is_holding_reader(r) & holds_region(r) then
      n := n + 1;
    end;
  end;
  return n;
end;

-- a hub issue needs room in the address queue and a free region, and a
-- holding reader also needs room under the cap
function region_free(): boolean;
begin
  return regions_used() < META_REGIONS;
end;

function holding_may_issue(): boolean;
begin
  return region_free() & holding_regions() < HOLDING_REGION_CAP;
end;

-- tracker check; every tracked range belongs to a job older than job 1
-- and job 2, and no read here is of its own job's range
function scale_p_held(): boolean;
begin
  return reserved[RANGE_SCALE_P];
end;

function line_16_held(): boolean;
begin
  return reserved[RANGE_LINE_16];
end;

function read_held(r: read_t): boolean;
begin
  return reads_scale_p(r) & scale_p_held();
end;

-- head of each requester, in its own issue order

function walker_head(): read_t;
begin
  if walk_2_first then
    if read_state[WALK_2] = READ_WAITING then
      return WALK_2;
    end;
    return WALK_SCALE_1;
  end;
  if read_state[WALK_SCALE_1] = READ_WAITING then
    return WALK_SCALE_1;
  end;
  return WALK_2;
end;

function walker_ready(): boolean;
begin
  return read_state[walker_head()] = READ_WAITING;
end;

function source_head(): read_t;
begin
  if read_state[SOURCE_0] = READ_WAITING then
    return SOURCE_0;
  end;
  return SOURCE_1;
end;

function kv_available(): boolean;
begin
  if kv_entered >= KV_BURSTS then
    return false;
  end;
  if kv_entered >= TRACKED_BURST & !job_1_released then
    return false;
  end;
  return true;
end;

function kv_outstanding(): kv_count_t;
begin
  return kv_issued - kv_returned;
end;

function metadata_outstanding(): kv_count_t;
var n: kv_count_t;
begin
  n := others_outstanding;
  for r: read_t do
    if read_state[r] = READ_OUTSTANDING then
      n := n + 1;
    end;
  end;
  return n;
end;

function all_done(): boolean;
begin
  return kv_consumed = KV_BURSTS
       & others_waiting = 0 & others_outstanding = 0 & others_arrived = 0
       & metadata_count = 0
       & (forall r: read_t do read_state[r] = READ_RETURNED end)
       & (forall w: range_t do write_state[w] = WRITE_ACKED end);
end;

procedure push_metadata(e: queue_entry_t);
begin
  assert "metadata queue overflow" metadata_count < QUEUE_DEPTH;
  assert "hub issue without a free region" region_free();
  if e = ENTRY_DESCRIPTOR | e = ENTRY_QUERY then
    assert "holding reader issues over its region cap" holding_may_issue();
  end;
  metadata_queue[metadata_count] := e;
  metadata_count := metadata_count + 1;
  if e != ENTRY_OTHER then
    read_state[read_of(e)] := READ_QUEUED;
  end;
end;

procedure pop_metadata();
begin
  if metadata_count = 2 then
    metadata_queue[0] := metadata_queue[1];
  end;
  undefine metadata_queue[metadata_count - 1];
  metadata_count := metadata_count - 1;
end;

procedure reset_model();
begin
  for r: read_t do
    read_state[r] := READ_ABSENT;
  end;
  read_state[DESCRIPTOR] := READ_WAITING;
  read_state[QUERY] := READ_WAITING;
  walk_2_first := false;
  kv_entered := 0;
  others_waiting := OTHER_READS;
  for q: requester_t do
    holding[q] := false;
  end;
  for i: queue_index_t do
    undefine metadata_queue[i];
  end;
  metadata_count := 0;
  kv_issued := 0;
  kv_returned := 0;
  kv_consumed := 0;
  others_outstanding := 0;
  others_arrived := 0;
  prefer_metadata := false;
  metadata_passed := 0;
  kv_passed := 0;
  reserved[RANGE_SCALE_P] := true;
  reserved[RANGE_LINE_16] := true;
  reserved[RANGE_LINE_17] := false;
  for w: range_t do
    write_state[w] := WRITE_WAITING;
  end;
  scale_p_written := false;
  line_16_written := false;
  job_1_released := false;
end;

startstate "reservation of job 0 written"
begin
  reset_model();
end;

ruleset read_return: read_return_t; write_return: write_return_t;
        release_job_1: boolean; send_source_0: boolean; send_walk_2: boolean do
rule "clock"
  -- inputs from memory and the scheduler that are possible in this state
  (read_return != RETURN_KV | kv_outstanding() > 0)
  & (read_return != RETURN_OTHER | others_outstanding > 0)
  & (forall r: read_t do
       read_return != return_of(r) | read_state[r] = READ_OUTSTANDING
     end)
  & (write_return != ACK_SCALE_P | write_state[RANGE_SCALE_P] = WRITE_SENT)
  & (write_return != ACK_LINE_16 | write_state[RANGE_LINE_16] = WRITE_SENT)
  & (write_return != ACK_LINE_17 | write_state[RANGE_LINE_17] = WRITE_SENT)
  & (!release_job_1 | !job_1_released)
  & (!send_source_0 | read_state[SOURCE_0] = READ_ABSENT)
  & (!send_walk_2 | read_state[WALK_2] = READ_ABSENT)
  & !all_done()
==>
var
  issue_kv: boolean;
  issue_metadata: boolean;
  kv_may: boolean;
  metadata_may: boolean;
  metadata_free: boolean;
  entered: boolean;
  head: read_t;
  write_sent: boolean;
  region_open: boolean;
  read_out: boolean;
begin
  -- port arbitration on start-of-cycle state; the limits give KV 4 slots
  -- and share 4, and the two queues alternate when both can issue
  kv_may := kv_entered > kv_issued
          & kv_outstanding() + metadata_outstanding() < PORT_LIMIT
          & kv_issued - kv_consumed < REORDER_SLOTS;
  metadata_may := metadata_count > 0
                & metadata_outstanding() < METADATA_LIMIT
                & kv_outstanding() + metadata_outstanding() < PORT_LIMIT;
  issue_kv := kv_may & (!metadata_may | !prefer_metadata);
  issue_metadata := metadata_may & !issue_kv;
  if kv_may & metadata_may then
    prefer_metadata := !prefer_metadata;
  end;

  -- bounded overtaking between the two queues
  if metadata_may & issue_kv then
    metadata_passed := metadata_passed + 1;
  else
    metadata_passed := 0;
  end;
  if kv_may & issue_metadata then
    kv_passed := kv_passed + 1;
  else
    kv_passed := 0;
  end;
  assert "metadata read passed by two KV bursts" metadata_passed <= 1;
  assert "KV burst passed by two metadata reads" kv_passed <= 1;

  -- requesters check the tracker and enter a port queue, one per queue
  -- per cycle; a held read stays in its requester's holding slot
  metadata_free := metadata_count < QUEUE_DEPTH & region_free();
  entered := false;

  holding[REQUESTER_SOURCE] := false;
  if read_state[SOURCE_0] = READ_WAITING | read_state[SOURCE_1] = READ_WAITING then
    if metadata_free & !entered then
      push_metadata(entry_of(source_head()));
      entered := true;
    end;
  end;

  holding[REQUESTER_APPEND] := read_state[APPEND_SCALE_1] = READ_WAITING & read_held(APPEND_SCALE_1);
  if read_state[APPEND_SCALE_1] = READ_WAITING & !read_held(APPEND_SCALE_1) then
    if metadata_free & !entered then
      push_metadata(ENTRY_APPEND_SCALE_1);
      entered := true;
    end;
  end;

  if walker_ready() then
    head := walker_head();
    holding[REQUESTER_WALKER] := read_held(head);
    if !read_held(head) & metadata_free & !entered then
      push_metadata(entry_of(head));
      entered := true;
    end;
  else
    holding[REQUESTER_WALKER] := false;
  end;

  if others_waiting > 0 & metadata_free & !entered then
    push_metadata(ENTRY_OTHER);
    others_waiting := others_waiting - 1;
    entered := true;
  end;

  region_open := holding_may_issue();
  for r: read_t do
    if is_holding_reader(r) & read_state[r] = READ_WAITING then
      if metadata_free & region_open & !entered then
        push_metadata(entry_of(r));
        entered := true;
      end;
    end;
  end;

  holding[REQUESTER_KV] := kv_available() & kv_entered = TRACKED_BURST & line_16_held();
  if kv_available() & !holding[REQUESTER_KV] & kv_entered - kv_issued < QUEUE_DEPTH then
    kv_entered := kv_entered + 1;
  end;

  -- read address channel
  if issue_kv then
    if kv_issued = TRACKED_BURST then
      assert "line 16 read issued before its write response"
        write_state[RANGE_LINE_16] = WRITE_ACKED;
    end;
    kv_issued := kv_issued + 1;
  end;
  if issue_metadata then
    if metadata_queue[0] = ENTRY_OTHER then
      others_outstanding := others_outstanding + 1;
    else
      if reads_scale_p(read_of(metadata_queue[0])) then
        assert "scale pair read issued before its write response"
          write_state[RANGE_SCALE_P] = WRITE_ACKED;
      end;
      read_state[read_of(metadata_queue[0])] := READ_OUTSTANDING;
    end;
    pop_metadata();
  end;

  -- reorder output: in token order, the tracked burst also needs its scale
  if kv_consumed < kv_returned then
    if kv_consumed != TRACKED_BURST | read_state[WALK_SCALE_1] = READ_RETURNED then
      kv_consumed := kv_consumed + 1;
    end;
  end;

  -- buffer read-out, one answer per cycle; a holding reader leaves its
  -- answer in the region until it can take it
  read_out := false;
  for r: read_t do
    if read_state[r] = READ_ARRIVED & answer_taken(r) & !read_out then
      read_state[r] := READ_RETURNED;
      read_out := true;
    end;
  end;
  if others_arrived > 0 & !read_out then
    others_arrived := others_arrived - 1;
    read_out := true;
  end;

  -- write address and data channels, one write per cycle
  write_sent := false;
  if read_state[SOURCE_0] = READ_RETURNED then
    for w: range_t do
      if w != RANGE_LINE_17 & write_state[w] = WRITE_WAITING & !write_sent then
        assert "write without its reservation" reserved[w];
        write_state[w] := WRITE_SENT;
        write_sent := true;
      end;
    end;
  end;
  if read_state[SOURCE_1] = READ_RETURNED & read_state[APPEND_SCALE_1] = READ_RETURNED
     & write_state[RANGE_LINE_17] = WRITE_WAITING & !write_sent then
    assert "write without its reservation" reserved[RANGE_LINE_17];
    write_state[RANGE_LINE_17] := WRITE_SENT;
    write_sent := true;
  end;

  -- memory responses; a write response frees its range for the next cycle
  switch read_return
  case RETURN_KV:
    if kv_returned = TRACKED_BURST then
      assert "line 16 read returned stale data" line_16_written;
    end;
    kv_returned := kv_returned + 1;
  case RETURN_OTHER:
    others_outstanding := others_outstanding - 1;
    others_arrived := others_arrived + 1;
  case RETURN_NONE:
  else
    for r: read_t do
      if read_return = return_of(r) then
        if reads_scale_p(r) then
          assert "scale pair read returned stale data" scale_p_written;
        end;
        read_state[r] := READ_ARRIVED;
      end;
    end;
  end;

  switch write_return
  case ACK_SCALE_P:
    write_state[RANGE_SCALE_P] := WRITE_ACKED;
    reserved[RANGE_SCALE_P] := false;
    scale_p_written := true;
  case ACK_LINE_16:
    write_state[RANGE_LINE_16] := WRITE_ACKED;
    reserved[RANGE_LINE_16] := false;
    line_16_written := true;
  case ACK_LINE_17:
    write_state[RANGE_LINE_17] := WRITE_ACKED;
    reserved[RANGE_LINE_17] := false;
  end;

  -- jobs; the append path takes job 1 only after job 0's source read
  if job_1_released & read_state[SOURCE_0] != READ_ABSENT
     & read_state[SOURCE_1] = READ_ABSENT then
    reserved[RANGE_LINE_17] := true;
    read_state[SOURCE_1] := READ_WAITING;
    read_state[APPEND_SCALE_1] := READ_WAITING;
  end;
  if release_job_1 then
    walk_2_first := read_state[WALK_2] = READ_WAITING;
    job_1_released := true;
    read_state[WALK_SCALE_1] := READ_WAITING;
  end;
  if send_walk_2 then
    read_state[WALK_2] := READ_WAITING;
  end;
  if send_source_0 then
    read_state[SOURCE_0] := READ_WAITING;
  end;
  if read_state[WALK_2] != READ_WAITING | read_state[WALK_SCALE_1] != READ_WAITING then
    walk_2_first := false;
  end;
end;
end;

rule "restart"
  all_done()
==>
begin
  reset_model();
end;

invariant "source read in a holding slot"
  !holding[REQUESTER_SOURCE];

invariant "metadata over its share of the port"
  metadata_outstanding() <= METADATA_LIMIT;

invariant "port over its outstanding limit"
  kv_outstanding() + metadata_outstanding() <= PORT_LIMIT;

invariant "response regions over capacity"
  regions_used() <= META_REGIONS;

invariant "holding readers over their region cap"
  holding_regions() <= HOLDING_REGION_CAP;

invariant "every region held by a holding reader while the source read waits"
  !(read_state[SOURCE_0] = READ_WAITING | read_state[SOURCE_1] = READ_WAITING)
  | holding_regions() < META_REGIONS;

invariant "held read in a port queue"
  forall i: queue_index_t do
    i >= metadata_count
    | !reads_scale_p(read_of(metadata_queue[i])) | metadata_queue[i] = ENTRY_OTHER
    | !scale_p_held()
  end;

cover "walker read of job 2 waits behind job 1's held read"
  holding[REQUESTER_WALKER] & !walk_2_first & read_state[WALK_2] = READ_WAITING;

cover "KV stream held at line 16"
  holding[REQUESTER_KV];

cover "append scale read held"
  holding[REQUESTER_APPEND];

cover "metadata waits for a shared slot"
  metadata_count > 0 & kv_outstanding() > KV_GUARANTEED
  & kv_outstanding() + metadata_outstanding() = PORT_LIMIT;

cover "reorder slots full behind the tracked burst"
  kv_issued - kv_consumed = REORDER_SLOTS & kv_consumed = TRACKED_BURST;

cover "source read waits for a region"
  (read_state[SOURCE_0] = READ_WAITING | read_state[SOURCE_1] = READ_WAITING)
  & !region_free();

cover "holding reader waits at its region cap"
  (read_state[DESCRIPTOR] = READ_WAITING | read_state[QUERY] = READ_WAITING)
  & region_free() & holding_regions() = HOLDING_REGION_CAP;

cover "answer left in its region by a holding reader"
  exists r: read_t do
    is_holding_reader(r) & read_state[r] = READ_ARRIVED & !answer_taken(r)
  end;
