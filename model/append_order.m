-- two appending jobs of sequence A and one of sequence B, in ring order
-- job 0 appends position 16 and, in one of the two start states, opens page P
-- job 1 appends position 17 into page P and reads line 16 and scale pair P
-- job 2 appends into page Q, which it did not open

const
  JOB_COUNT: 3;
  TRACKER_ENTRIES: 2;
  BYPASS_SLOTS: 2;
  FAULT_LIMIT: 2;
  ABORT_LIMIT: 1;
  NOBODY: JOB_COUNT;
  CORRUPT: JOB_COUNT + 1;

type
  job_t: 0 .. JOB_COUNT - 1;
  writer_t: 0 .. JOB_COUNT;
  sequence_t: enum { SEQUENCE_A, SEQUENCE_B };
  address_t: enum { SCALE_P, LINE_16, LINE_17, SCALE_Q, LINE_Q, LINE_OLD, SOURCE_TOKENS };
  request_t: enum { SOURCE_READ, SCALE_READ, SCALE_WRITE, LINE_WRITE, WALK_READ, KV_READ };
  request_state_t: enum { REQUEST_IDLE, REQUEST_PENDING, REQUEST_SENT, REQUEST_DONE, REQUEST_DROPPED };
  job_state_t: enum { JOB_QUEUED, JOB_RUNNING, JOB_COMPLETE };
  append_state_t: enum { APPEND_WAITING, APPEND_RESERVED, APPEND_COMMITTED, APPEND_FAILED };
  status_t: enum { STATUS_NONE, STATUS_OK, STATUS_ERROR, STATUS_DEPENDENCY, STATUS_ABORTED };
  outcome_t: enum { OUTCOME_OKAY, OUTCOME_SLVERR, OUTCOME_BAD_VALUE };
  -- 0 is the content before the model starts, j + 1 a write by job j
  version_t: 0 .. CORRUPT;

var
  opens_page: boolean;
  job_state: array [job_t] of job_state_t;
  append_state: array [job_t] of append_state_t;
  request: array [job_t] of array [request_t] of request_state_t;
  in_flight: array [job_t] of array [request_t] of boolean;
  read_value: array [job_t] of array [request_t] of version_t;
  fetch_killed: array [job_t] of boolean;
  cause: array [job_t] of status_t;
  dependency_failed: array [job_t] of boolean;

  reserved: array [address_t] of boolean;
  bypass_held: array [job_t] of boolean;
  token_taken: array [job_t] of boolean;
  -- append-failed flag, kept as the ring position of the oldest failed append
  failed_from: array [sequence_t] of writer_t;
  release_gate: array [job_t] of boolean;
  reservation_note: array [job_t] of boolean;

  memory: array [address_t] of version_t;
  faults_left: 0 .. FAULT_LIMIT;
  aborts_left: 0 .. ABORT_LIMIT;
  aborts_per_run: 0 .. ABORT_LIMIT;

  -- observer state, never read by the protocol
  own_failure: array [job_t] of boolean;
  append_fault: array [job_t] of boolean;
  aborted_after_reservation: array [job_t] of boolean;

-- static job table

function sequence_of(j: job_t): sequence_t;
begin
  if j = 2 then
    return SEQUENCE_B;
  end;
  return SEQUENCE_A;
end;

function uses(j: job_t; k: request_t): boolean;
begin
  switch k
  case SOURCE_READ, LINE_WRITE, KV_READ:
    return true;
  case SCALE_WRITE:
    return j = 0 & opens_page;
  case SCALE_READ:
    return j != 0 | !opens_page;
  case WALK_READ:
    return j = 1;
  end;
  return false;
end;

function target(j: job_t; k: request_t): address_t;
begin
  switch k
  case SOURCE_READ:
    return SOURCE_TOKENS;
  case SCALE_WRITE:
    return SCALE_P;
  case SCALE_READ:
    if j = 2 then
      return SCALE_Q;
    end;
    return SCALE_P;
  case WALK_READ:
    return SCALE_P;
  case LINE_WRITE:
    if j = 0 then
      return LINE_16;
    elsif j = 1 then
      return LINE_17;
    end;
    return LINE_Q;
  case KV_READ:
    if j = 1 then
      return LINE_16;
    end;
    return LINE_OLD;
  end;
  return LINE_OLD;
end;

function writer_of(a: address_t): writer_t;
begin
  switch a
  case SCALE_P:
    if opens_page then
      return 0;
    end;
  case LINE_16:
    return 0;
  case LINE_17:
    return 1;
  case LINE_Q:
    return 2;
  end;
  return NOBODY;
end;

function write_kind(a: address_t): request_t;
begin
  if a = SCALE_P then
    return SCALE_WRITE;
  end;
  return LINE_WRITE;
end;

function is_write(k: request_t): boolean;
begin
  return k = SCALE_WRITE | k = LINE_WRITE;
end;

function is_fetch(k: request_t): boolean;
begin
  return k = WALK_READ | k = KV_READ;
end;

function expected_value(j: job_t; a: address_t): version_t;
begin
  if writer_of(a) < j then
    return writer_of(a) + 1;
  end;
  return 0;
end;

function entries_needed(j: job_t): 0 .. TRACKER_ENTRIES;
var n: 0 .. TRACKER_ENTRIES;
begin
  n := 0;
  for k: request_t do
    if is_write(k) & uses(j, k) then
      n := n + 1;
    end;
  end;
  return n;
end;

function entries_used(): 0 .. TRACKER_ENTRIES;
var n: 0 .. TRACKER_ENTRIES;
begin
  n := 0;
  for a: address_t do
    if reserved[a] then
      n := n + 1;
    end;
  end;
  return n;
end;

function bypass_used(): 0 .. JOB_COUNT;
var n: 0 .. JOB_COUNT;
begin
  n := 0;
  for j: job_t do
    if bypass_held[j] then
      n := n + 1;
    end;
  end;
  return n;
end;

-- tracker check: only reservations of older jobs hold a read
function held(j: job_t; a: address_t): boolean;
begin
  return reserved[a] & writer_of(a) < j;
end;

-- observer: an older job still has a write to a that is unsent or unanswered
function older_write_open(j: job_t; a: address_t): boolean;
var w: writer_t;
begin
  w := writer_of(a);
  if w >= j then
    return false;
  end;
  return request[w][write_kind(a)] = REQUEST_IDLE
       | request[w][write_kind(a)] = REQUEST_SENT;
end;

function older_append_failed(j: job_t): boolean;
begin
  return exists i: job_t do
    i < j & sequence_of(i) = sequence_of(j) & own_failure[i]
  end;
end;

function quiet(j: job_t): boolean;
begin
  return forall k: request_t do !in_flight[j][k] end;
end;

function fetch_finished(j: job_t): boolean;
begin
  return forall k: request_t do
    !is_fetch(k) | !uses(j, k)
    | request[j][k] = REQUEST_DONE | request[j][k] = REQUEST_DROPPED
  end;
end;

-- a job ends once its fetch is done and the merge has taken its appended
-- token, or a kill token has replaced it; the slot of a job that was not
-- killed is freed only after the take
function job_ended(j: job_t): boolean;
begin
  return fetch_finished(j) & (token_taken[j] | fetch_killed[j] | !bypass_held[j]);
end;

function append_reads_answered(j: job_t): boolean;
begin
  return !in_flight[j][SOURCE_READ] & !in_flight[j][SCALE_READ];
end;

-- append_done: every write answered, or the append failed and released
function append_done(j: job_t): boolean;
begin
  if append_state[j] = APPEND_COMMITTED then
    return true;
  end;
  return append_state[j] = APPEND_FAILED
       & forall k: request_t do
           !is_write(k) | !uses(j, k) | (!in_flight[j][k] & !reserved[target(j, k)])
         end;
end;

-- the merge takes a ready token, and a slot is freed, in the step in which
-- the last condition is met; a later take or free only delays younger grants
procedure advance_bypass();
begin
  for j: job_t do
    if job_state[j] = JOB_RUNNING & bypass_held[j] & !token_taken[j]
       & !fetch_killed[j] & fetch_finished(j)
       & request[j][SOURCE_READ] = REQUEST_DONE
       & (!uses(j, SCALE_READ) | request[j][SCALE_READ] = REQUEST_DONE)
       & (append_state[j] = APPEND_RESERVED | append_state[j] = APPEND_COMMITTED) then
      token_taken[j] := true;
    end;
    if bypass_held[j] & append_done(j) & append_reads_answered(j)
       & (token_taken[j] | (fetch_killed[j] & fetch_finished(j))) then
      cover "bypass slot freed before the completion record"
        job_state[j] = JOB_RUNNING;
      bypass_held[j] := false;
      token_taken[j] := false;
    end;
  end;
end;

-- failure handling

procedure kill_fetch(j: job_t);
begin
  fetch_killed[j] := true;
  for k: request_t do
    if is_fetch(k) & uses(j, k) then
      if request[j][k] = REQUEST_IDLE | request[j][k] = REQUEST_PENDING then
        request[j][k] := REQUEST_DROPPED;
      end;
    end;
  end;
end;

procedure drop_unsent(j: job_t);
begin
  for k: request_t do
    if uses(j, k) & !is_fetch(k) then
      if request[j][k] = REQUEST_IDLE | request[j][k] = REQUEST_PENDING then
        request[j][k] := REQUEST_DROPPED;
      end;
    end;
  end;
end;

-- a range whose write is in flight stays reserved until its response
procedure release_idle_reservations(j: job_t);
begin
  for k: request_t do
    if is_write(k) & uses(j, k) & request[j][k] != REQUEST_SENT then
      reserved[target(j, k)] := false;
    end;
  end;
end;

procedure fail_dependent(j: job_t);
begin
  dependency_failed[j] := true;
  if cause[j] = STATUS_NONE then
    cause[j] := STATUS_DEPENDENCY;
  end;
  kill_fetch(j);
  if append_state[j] = APPEND_RESERVED then
    cover "dependency fails a reserved append" true;
    release_idle_reservations(j);
  end;
  if append_state[j] = APPEND_WAITING | append_state[j] = APPEND_RESERVED then
    append_state[j] := APPEND_FAILED;
    drop_unsent(j);
  end;
end;

-- the flag is set and younger jobs are failed before any reservation is released
procedure fail_append(j: job_t; why: status_t);
begin
  if cause[j] = STATUS_NONE then
    cause[j] := why;
  end;
  own_failure[j] := true;
  if j < failed_from[sequence_of(j)] then
    failed_from[sequence_of(j)] := j;
  end;
  for k: job_t do
    if k > j & sequence_of(k) = sequence_of(j) then
      release_gate[k] := true;
      if job_state[k] != JOB_COMPLETE then
        fail_dependent(k);
      end;
    end;
  end;
  kill_fetch(j);
  if append_state[j] = APPEND_RESERVED then
    release_idle_reservations(j);
  end;
  append_state[j] := APPEND_FAILED;
  drop_unsent(j);
end;

procedure fail_fetch(j: job_t; why: status_t);
begin
  if append_state[j] = APPEND_WAITING then
    fail_append(j, why);
  else
    if cause[j] = STATUS_NONE then
      cause[j] := why;
    end;
    kill_fetch(j);
  end;
end;

-- completion record

procedure write_completion(j: job_t);
var committed: boolean; reported_status: status_t;
begin
  assert "completion written twice" job_state[j] != JOB_COMPLETE;
  assert "completion with a transfer outstanding" quiet(j);
  assert "completion with a range still reserved"
    forall k: request_t do !is_write(k) | !uses(j, k) | !reserved[target(j, k)] end;

  -- a dependency failure clears committed even after the last write response
  committed := append_state[j] = APPEND_COMMITTED & !dependency_failed[j];
  if cause[j] = STATUS_NONE then
    reported_status := STATUS_OK;
  else
    reported_status := cause[j];
  end;

  -- data
  if reported_status = STATUS_OK then
    for k: request_t do
      if is_fetch(k) & uses(j, k) then
        assert "stale or unwritten data used"
          read_value[j][k] = expected_value(j, target(j, k));
      end;
    end;
  end;

  -- append committed rule
  if committed then
    assert "committed append used a stale scale"
      !uses(j, SCALE_READ)
      | read_value[j][SCALE_READ] = expected_value(j, target(j, SCALE_READ));
    assert "committed append not in memory"
      forall k: request_t do
        !is_write(k) | !uses(j, k) | memory[target(j, k)] = j + 1
      end;
    assert "committed append after a failed older append"
      forall i: job_t do
        i >= j | sequence_of(i) != sequence_of(j) | append_state[i] = APPEND_COMMITTED
      end;
  end;
  assert "dependency status reported with a committed append"
    !(reported_status = STATUS_DEPENDENCY & committed);
  assert "dependency status without a failed older append"
    reported_status != STATUS_DEPENDENCY | older_append_failed(j);
  assert "reserved append lost to an abort"
    !aborted_after_reservation[j] | append_fault[j] | older_append_failed(j) | committed;

  cover "abort after reservation reported committed"
    aborted_after_reservation[j] & committed;
  cover "dependency status" reported_status = STATUS_DEPENDENCY;
  cover "error status" reported_status = STATUS_ERROR;
  cover "younger job completes OK after reading the appended line"
    j = 1 & reported_status = STATUS_OK;

  assert "completion record before the bypass slot is freed" !bypass_held[j];

  -- fields that no later step reads are cleared to keep the state space small
  job_state[j] := JOB_COMPLETE;
  undefine dependency_failed[j];
  undefine append_fault[j];
  undefine aborted_after_reservation[j];
  for k: request_t do
    undefine read_value[j][k];
    if uses(j, k) then
      request[j][k] := REQUEST_DONE;
    end;
  end;
end;

procedure receive(j: job_t; k: request_t; outcome: outcome_t; value: version_t);
begin
  if request[j][k] != REQUEST_SENT then
    error "response to a request that is not outstanding";
  end;
  request[j][k] := REQUEST_DONE;

  switch k
  case SOURCE_READ, SCALE_READ:
    if append_state[j] = APPEND_RESERVED then
      if outcome != OUTCOME_OKAY then
        cover "scale read fails the append after the next job is released"
          k = SCALE_READ & j = 0 & job_state[1] != JOB_QUEUED;
        append_fault[j] := true;
        fail_append(j, STATUS_ERROR);
      elsif k = SCALE_READ then
        read_value[j][k] := value;
      end;
    elsif append_state[j] != APPEND_FAILED then
      error "append read response in an unexpected append state";
    end;

  case SCALE_WRITE, LINE_WRITE:
    if !reserved[target(j, k)] then
      error "write response for a range that is not reserved";
    end;
    reserved[target(j, k)] := false;
    if append_state[j] = APPEND_RESERVED then
      if outcome != OUTCOME_OKAY then
        append_fault[j] := true;
        fail_append(j, STATUS_ERROR);
      elsif forall w: request_t do
              !is_write(w) | !uses(j, w) | request[j][w] = REQUEST_DONE
            end then
        append_state[j] := APPEND_COMMITTED;
      end;
    elsif append_state[j] != APPEND_FAILED then
      error "write response in an unexpected append state";
    end;

  case WALK_READ, KV_READ:
    if !fetch_killed[j] then
      if outcome != OUTCOME_OKAY then
        fail_fetch(j, STATUS_ERROR);
      else
        read_value[j][k] := value;
      end;
    end;
  end;
end;

procedure clear_job(j: job_t);
begin
  job_state[j] := JOB_QUEUED;
  append_state[j] := APPEND_WAITING;
  fetch_killed[j] := false;
  cause[j] := STATUS_NONE;
  dependency_failed[j] := false;
  bypass_held[j] := false;
  token_taken[j] := false;
  release_gate[j] := j != 1;
  reservation_note[j] := false;
  own_failure[j] := false;
  append_fault[j] := false;
  aborted_after_reservation[j] := false;
  for k: request_t do
    request[j][k] := REQUEST_IDLE;
    in_flight[j][k] := false;
    undefine read_value[j][k];
  end;
end;

procedure reset_model();
begin
  for j: job_t do
    clear_job(j);
  end;
  for a: address_t do
    reserved[a] := false;
    memory[a] := 0;
  end;
  for s: sequence_t do
    failed_from[s] := NOBODY;
  end;
  faults_left := FAULT_LIMIT;
  aborts_left := aborts_per_run;
end;

-- the run without an abort keeps the deadlock check from being hidden by a pending abort
ruleset opens: boolean; abort_budget: 0 .. ABORT_LIMIT do
  startstate "reset"
  begin
    opens_page := opens;
    aborts_per_run := abort_budget;
    reset_model();
  end;
end;

ruleset j: job_t do

  -- scheduler; the grant of an append job waits for a free bypass slot and
  -- takes it, and a job that is dropped at its start is never granted
  rule "admit"
    job_state[j] = JOB_QUEUED & release_gate[j]
    & (failed_from[sequence_of(j)] < j | fetch_killed[j] | bypass_used() < BYPASS_SLOTS)
  ==>
  begin
    job_state[j] := JOB_RUNNING;
    if failed_from[sequence_of(j)] < j then
      fail_dependent(j);
    elsif !fetch_killed[j] then
      bypass_held[j] := true;
      for k: request_t do
        if is_fetch(k) & uses(j, k) then
          request[j][k] := REQUEST_PENDING;
        end;
      end;
    end;
  end;

  rule "reservation note reaches scheduler"
    reservation_note[j]
  ==>
  begin
    reservation_note[j] := false;
    for k: job_t do
      if k > j & sequence_of(k) = sequence_of(j) then
        -- a note for a job that has already been ended is dropped
        if job_state[k] = JOB_QUEUED | cause[k] != STATUS_NONE then
          release_gate[k] := true;
        else
          error "reservation note for a job already released";
        end;
      end;
    end;
  end;

  -- append path
  rule "reserve"
    job_state[j] = JOB_RUNNING & append_state[j] = APPEND_WAITING
    & entries_used() + entries_needed(j) <= TRACKER_ENTRIES
  ==>
  begin
    assert "reservation without a bypass slot" bypass_held[j];
    for k: request_t do
      if is_write(k) & uses(j, k) then
        assert "range reserved twice" !reserved[target(j, k)];
        reserved[target(j, k)] := true;
      end;
    end;
    append_state[j] := APPEND_RESERVED;
    if exists k: job_t do k > j & sequence_of(k) = sequence_of(j) end then
      reservation_note[j] := true;
    end;
    request[j][SOURCE_READ] := REQUEST_SENT;
    in_flight[j][SOURCE_READ] := true;
    if uses(j, SCALE_READ) then
      request[j][SCALE_READ] := REQUEST_PENDING;
    end;
  end;

  ruleset k: request_t do

    rule "write"
      is_write(k) & uses(j, k)
      & append_state[j] = APPEND_RESERVED & request[j][k] = REQUEST_IDLE
      & request[j][SOURCE_READ] = REQUEST_DONE
      & (k = SCALE_WRITE | !uses(j, SCALE_READ) | request[j][SCALE_READ] = REQUEST_DONE)
    ==>
    begin
      assert "write to a range the job does not own" reserved[target(j, k)];
      assert "write after the bypass slot was freed" bypass_held[j];
      request[j][k] := REQUEST_SENT;
      in_flight[j][k] := true;
    end;

    -- tracker check; a read that fails it stays parked in its holding slot
    rule "checked read issues"
      (k = SCALE_READ | is_fetch(k))
      & request[j][k] = REQUEST_PENDING & !held(j, target(j, k))
    ==>
    begin
      assert "job reads a range it writes" writer_of(target(j, k)) != j;
      if k = SCALE_READ then
        assert "append read after the bypass slot was freed" bypass_held[j];
      end;
      assert "read overtakes an older write" !older_write_open(j, target(j, k));
      if is_fetch(k) then
        assert "KV data read after an older append failed" !older_append_failed(j);
      end;
      request[j][k] := REQUEST_SENT;
      in_flight[j][k] := true;
    end;

    -- memory performs the request and its response arrives
    ruleset outcome: outcome_t do
      rule "response"
        in_flight[j][k]
        & (outcome = OUTCOME_OKAY | faults_left > 0)
        & (outcome != OUTCOME_BAD_VALUE | k = SOURCE_READ | k = SCALE_READ | k = WALK_READ)
      ==>
      var a: address_t; value: version_t;
      begin
        in_flight[j][k] := false;
        if outcome != OUTCOME_OKAY then
          faults_left := faults_left - 1;
        end;
        a := target(j, k);
        value := memory[a];
        if is_write(k) then
          if outcome = OUTCOME_OKAY then
            memory[a] := j + 1;
          else
            memory[a] := CORRUPT;
          end;
        end;
        receive(j, k, outcome, value);
        advance_bypass();
      end;
    end;

  end;

  -- completion records of one sequence are written in ring order
  rule "complete"
    job_state[j] = JOB_RUNNING & quiet(j) & job_ended(j)
    & (append_state[j] = APPEND_COMMITTED | append_state[j] = APPEND_FAILED)
    & forall i: job_t do
        i >= j | sequence_of(i) != sequence_of(j) | job_state[i] = JOB_COMPLETE
      end
  ==>
  begin
    write_completion(j);
  end;

  rule "abort"
    aborts_left > 0 & job_state[j] != JOB_COMPLETE
  ==>
  begin
    aborts_left := aborts_left - 1;
    if append_state[j] = APPEND_WAITING then
      fail_append(j, STATUS_ABORTED);
      release_gate[j] := true;
    else
      if append_state[j] = APPEND_RESERVED then
        aborted_after_reservation[j] := true;
      end;
      if cause[j] = STATUS_NONE then
        cause[j] := STATUS_ABORTED;
      end;
      kill_fetch(j);
    end;
    advance_bypass();
  end;

end;

rule "restart after every completion"
  forall j: job_t do job_state[j] = JOB_COMPLETE & !bypass_held[j] end
==>
begin
  reset_model();
end;

-- ownership

invariant "tracker over capacity"
  entries_used() <= TRACKER_ENTRIES;

invariant "bypass buffer over capacity"
  bypass_used() <= BYPASS_SLOTS;

invariant "write in flight without its reservation"
  forall j: job_t do forall k: request_t do
    !(is_write(k) & in_flight[j][k]) | reserved[target(j, k)]
  end end;

invariant "reservation held by a job without a reserved append"
  forall a: address_t do
    !reserved[a]
    | (writer_of(a) != NOBODY
       & (append_state[writer_of(a)] = APPEND_RESERVED | append_state[writer_of(a)] = APPEND_FAILED))
  end;

invariant "append-failed flag does not name the oldest failed append"
  forall s: sequence_t do
    (failed_from[s] = NOBODY
       | (own_failure[failed_from[s]] & sequence_of(failed_from[s]) = s))
    & forall j: job_t do
        sequence_of(j) != s | !own_failure[j] | failed_from[s] <= j
      end
  end;

cover "appended line read parked behind the older reservation"
  request[1][KV_READ] = REQUEST_PENDING & held(1, LINE_16);

cover "append scale read parked behind the older scale write"
  request[1][SCALE_READ] = REQUEST_PENDING & held(1, SCALE_P);

cover "reservation waits for tracker entries"
  exists j: job_t do
    job_state[j] = JOB_RUNNING & append_state[j] = APPEND_WAITING
    & entries_used() + entries_needed(j) > TRACKER_ENTRIES
  end;

cover "grant waits for a bypass slot"
  exists j: job_t do
    job_state[j] = JOB_QUEUED & release_gate[j] & !fetch_killed[j]
    & failed_from[sequence_of(j)] >= j & bypass_used() = BYPASS_SLOTS
  end;

cover "bypass slot taken by a younger job before an older record"
  exists i: job_t do exists j: job_t do
    i < j & job_state[i] = JOB_RUNNING & !bypass_held[i] & bypass_held[j]
    & bypass_used() = BYPASS_SLOTS
  end end;

cover "held job released by the append-failed flag"
  job_state[1] = JOB_QUEUED & release_gate[1] & failed_from[SEQUENCE_A] = 0;
