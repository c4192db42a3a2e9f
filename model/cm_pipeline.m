const
  UNIT_BANK : true;
  LINES : 2;
  IDS : 3;
  QUEUE_DEPTH : 2;
  ENTRIES : 2;
  MSHRS : 2;
  VERSIONS : 3;
  LOOKUPS : 3;
  LOC_LINES : 3;

  -- false removes one bypass or check
  FIX_DIR_BYPASS : true;
  FIX_DROP_BEHIND : true;
  FIX_MSHR_AHEAD : true;
  FIX_VICTIM_EVENT : true;
  FIX_START_VICTIM : true;
  FIX_START_ANSWER : true;

type
  Line : 0..LINES-1;
  LocLine : 0..LOC_LINES-1;
  Id : 0..IDS-1;
  Version : 0..VERSIONS-1;
  QueueId : 0..1;
  EntryId : 0..ENTRIES-1;
  MshrId : 0..MSHRS-1;
  BankId : 0..1;

  -- queue 0 holds near probes and queue 1 commands, and source 2 is a pass of a table entry
  Source : 0..2;
  Kind : enum { KIND_SIMPLE, KIND_OPEN };
  Step : enum { STEP_REQUEST, STEP_CLOSE };
  EntryState : enum { ENTRY_WAIT, ENTRY_READY, ENTRY_ISSUED, ENTRY_OPEN };
  Place : enum { PLACE_FREE, PLACE_QUEUE, PLACE_TABLE, PLACE_DONE };
  Decision : enum { DECIDE_FORWARD, DECIDE_MISS, DECIDE_QUEUE, DECIDE_START, DECIDE_REFUSE };

  Op : record
    id : Id;
    line : Line;
    kind : Kind;
  end;

  Queue : record
    count : 0..QUEUE_DEPTH;
    issued : 0..QUEUE_DEPTH;
    entry : array [0..QUEUE_DEPTH-1] of Op;
  end;

  TxnEntry : record
    valid : boolean;
    op : Op;
    state : EntryState;
    step : Step;
    wait_on : EntryId;
    successor : boolean;
  end;

  Pass : record
    valid : boolean;
    source : Source;
    index : EntryId;
    op : Op;
  end;

  DirWrite : record
    valid : boolean;
    line : Line;
    version : Version;
    done : boolean;
    id : Id;
  end;

  Entry : record
    valid : boolean;
    line : LocLine;
  end;

  Table : array [BankId] of Entry;

  Lookup : record
    valid : boolean;
    replay : boolean;
    start : boolean;
    line : LocLine;
    read : Table;
    fresh : boolean;
    decision : Decision;
    bank : BankId;
  end;

  Mshr : record
    valid : boolean;
    line : LocLine;
    bank : BankId;
    reported : boolean;
    victim_active : boolean;
    victim_line : LocLine;
  end;

  TableWrite : record
    valid : boolean;
    bank : BankId;
    erase : boolean;
    line : LocLine;
  end;

var
  -- bank tag path
  queue : array [QueueId] of Queue;
  blocked : array [QueueId] of boolean;
  stage_tag : Pass;
  stage_data : DirWrite;
  stage_write : DirWrite;
  dir : array [Line] of Version;
  golden : array [Line] of Version;
  txn : array [EntryId] of TxnEntry;
  place : array [Id] of Place;

  -- locator lookup
  entry : Table;
  mshr : array [MshrId] of Mshr;
  stage_compare : Lookup;
  stage_act : Lookup;
  waiting : array [LocLine] of 0..LOOKUPS;
  golden_mshr : array [LocLine] of boolean;
  mshr_count : array [LocLine] of 0..MSHRS;
  migrating : array [LocLine] of boolean;
  answering : array [BankId] of boolean;

-- bank tag path

function free_entries() : 0..ENTRIES;
var n : 0..ENTRIES;
begin
  n := 0;
  for e : EntryId do
    if !txn[e].valid then n := n + 1; end;
  end;
  return n;
end;

-- the last free entry is kept for near probes
function room(source : Source) : boolean;
begin
  if source = 0 then return free_entries() >= 1; end;
  return free_entries() >= 2;
end;

function line_tail(l : Line; source : Source; index : EntryId) : 0..ENTRIES;
begin
  for e : EntryId do
    if txn[e].valid & txn[e].op.line = l & !txn[e].successor & !(source = 2 & index = e) then
      return e;
    end;
  end;
  return ENTRIES;
end;

-- directory value that the decision stage reads, with the same-set bypass
function read_dir(l : Line) : Version;
var v : Version;
begin
  v := dir[l];
  if FIX_DIR_BYPASS then
    if stage_write.valid & stage_write.line = l then v := stage_write.version; end;
    if stage_data.valid & stage_data.line = l then v := stage_data.version; end;
  end;
  return v;
end;

function head_ready(q : QueueId) : boolean;
begin
  return !blocked[q] & queue[q].issued < queue[q].count;
end;

procedure commit(q : QueueId; i : Id);
begin
  assert queue[q].issued > 0 & queue[q].entry[0].id = i "commit pops a different request";
  for k : 0..QUEUE_DEPTH-1 do
    if k + 1 < queue[q].count then
      queue[q].entry[k] := queue[q].entry[k + 1];
    end;
  end;
  undefine queue[q].entry[queue[q].count - 1];
  queue[q].count := queue[q].count - 1;
  queue[q].issued := queue[q].issued - 1;
end;

function free_id() : 0..IDS;
begin
  for i : Id do
    if place[i] = PLACE_FREE then return i; end;
  end;
  return IDS;
end;

-- locator lookup

-- two lines share bank 0, so a fill of one evicts the other
function static_bank(l : LocLine) : BankId;
begin
  return l % 2;
end;

function mshr_file(l : LocLine) : boolean;
begin
  return exists m : MshrId do mshr[m].valid & mshr[m].line = l end;
end;

function victim_file(l : LocLine) : boolean;
begin
  return exists m : MshrId do mshr[m].valid & mshr[m].victim_active & mshr[m].victim_line = l end;
end;

function miss_ahead(l : LocLine) : boolean;
begin
  return stage_act.valid & stage_act.decision = DECIDE_MISS & stage_act.line = l;
end;

function replay_line() : 0..LOC_LINES;
begin
  for l : LocLine do
    if waiting[l] > 0 & !mshr_file(l) & !victim_file(l) & !miss_ahead(l) & !migrating[l] then
      return l;
    end;
  end;
  return LOC_LINES;
end;

function lookups() : 0..LOOKUPS + 2;
var n : 0..LOOKUPS + 2;
begin
  n := 0;
  for l : LocLine do n := n + waiting[l]; end;
  if stage_compare.valid then n := n + 1; end;
  if stage_act.valid then n := n + 1; end;
  return n;
end;

procedure apply_write(var e : Table; w : TableWrite);
begin
  if w.valid then
    e[w.bank].valid := !w.erase;
    if w.erase then undefine e[w.bank].line; else e[w.bank].line := w.line; end;
  end;
end;

function resident_in(e : Table; l : LocLine; b : BankId) : boolean;
begin
  return e[b].valid & e[b].line = l;
end;

startstate "reset"
begin
  for q : QueueId do
    undefine queue[q];
    queue[q].count := 0;
    queue[q].issued := 0;
    blocked[q] := false;
  end;
  undefine stage_tag;
  stage_tag.valid := false;
  undefine stage_data;
  stage_data.valid := false;
  undefine stage_write;
  stage_write.valid := false;
  for l : Line do
    dir[l] := 0;
    golden[l] := 0;
  end;
  for l : LocLine do
    waiting[l] := 0;
    golden_mshr[l] := false;
    mshr_count[l] := 0;
    migrating[l] := false;
  end;
  for b : BankId do
    answering[b] := false;
  end;
  for e : EntryId do
    undefine txn[e];
    txn[e].valid := false;
  end;
  for i : Id do
    place[i] := PLACE_FREE;
  end;
  for b : BankId do
    undefine entry[b];
    entry[b].valid := false;
  end;
  for m : MshrId do
    undefine mshr[m];
    mshr[m].valid := false;
  end;
  undefine stage_compare;
  stage_compare.valid := false;
  undefine stage_act;
  stage_act.valid := false;
end;

-- the decision stage reads the directory and writes it two cycles later
procedure access(l : Line; done : boolean; i : Id; var w : DirWrite);
begin
  assert read_dir(l) = golden[l] "decision stage read a stale directory state";
  golden[l] := (read_dir(l) + 1) % VERSIONS;
  w.valid := true;
  w.line := l;
  w.version := golden[l];
  w.done := done;
  if done then
    w.id := i;
    place[i] := PLACE_DONE;
  end;
end;

procedure release(e : EntryId);
begin
  undefine txn[e];
  txn[e].valid := false;
  for k : EntryId do
    if txn[k].valid & txn[k].state = ENTRY_WAIT then
      if txn[k].wait_on = e then
        txn[k].state := ENTRY_READY;
        undefine txn[k].wait_on;
      end;
    end;
  end;
  for q : QueueId do blocked[q] := false; end;
end;

function free_entry() : 0..ENTRIES;
begin
  for e : EntryId do
    if !txn[e].valid then return e; end;
  end;
  return ENTRIES;
end;

-- one clock of the bank tag path; arrivals, the end of a transaction and the arbiter's pick are inputs
ruleset arrive : 0..2; arrive_line : Line; arrive_open : boolean; close : 0..ENTRIES; pick : QueueId do
  rule "bank clock"
    UNIT_BANK &
    (arrive = 0 | (free_id() < IDS & queue[arrive - 1].count < QUEUE_DEPTH)) &
    (arrive != 0 | (arrive_line = 0 & !arrive_open)) &
    (close = ENTRIES | (txn[close].valid & txn[close].state = ENTRY_OPEN))
  ==>
  var issue : Pass; tag : Pass; written : DirWrite; tail : 0..ENTRIES; e : 0..ENTRIES;
      q : QueueId; found : boolean;
  begin
    -- a request pushed this cycle can issue at once
    if arrive != 0 then
      alias incoming : queue[arrive - 1].entry[queue[arrive - 1].count] do
        incoming.id := free_id();
        incoming.line := arrive_line;
        if arrive_open then incoming.kind := KIND_OPEN; else incoming.kind := KIND_SIMPLE; end;
        place[incoming.id] := PLACE_QUEUE;
      end;
      queue[arrive - 1].count := queue[arrive - 1].count + 1;
    end;
    if close != ENTRIES then
      txn[close].state := ENTRY_READY;
      txn[close].step := STEP_CLOSE;
    end;

    -- arbiter: ready table entries first, then the two queues in turn
    undefine issue;
    issue.valid := false;
    found := false;
    for k : EntryId do
      if !found & txn[k].valid & txn[k].state = ENTRY_READY then
        found := true;
        issue.valid := true;
        issue.source := 2;
        issue.index := k;
        issue.op := txn[k].op;
        txn[k].state := ENTRY_ISSUED;
      end;
    end;
    for turn : 0..1 do
      q := (pick + turn) % 2;
      if !issue.valid & head_ready(q) then
        issue.valid := true;
        issue.source := q;
        issue.op := queue[q].entry[queue[q].issued];
        queue[q].issued := queue[q].issued + 1;
      end;
    end;

    -- decision stage
    tag := stage_tag;
    undefine written;
    written.valid := false;
    if tag.valid & tag.source = 2 then
      e := tag.index;
      if txn[e].step = STEP_CLOSE then
        access(tag.op.line, true, tag.op.id, written);
        release(e);
      elsif tag.op.kind = KIND_OPEN then
        access(tag.op.line, false, tag.op.id, written);
        txn[e].state := ENTRY_OPEN;
      else
        access(tag.op.line, true, tag.op.id, written);
        release(e);
      end;
    elsif tag.valid then
      q := tag.source;
      tail := line_tail(tag.op.line, tag.source, 0);
      if (tail != ENTRIES | tag.op.kind = KIND_OPEN) & !room(q) then
        -- rejected: the queue rewinds to this request and waits for a released entry
        cover "bank: a full table rejects a request" true;
        queue[q].issued := 0;
        blocked[q] := true;
        if FIX_DROP_BEHIND & issue.valid & issue.source = q then
          undefine issue;
          issue.valid := false;
        end;
      else
        commit(q, tag.op.id);
        if tail != ENTRIES | tag.op.kind = KIND_OPEN then
          e := free_entry();
          txn[e].valid := true;
          txn[e].op := tag.op;
          txn[e].step := STEP_REQUEST;
          txn[e].successor := false;
          place[tag.op.id] := PLACE_TABLE;
          if tail != ENTRIES then
            cover "bank: a request waits behind an open transaction" true;
            txn[e].state := ENTRY_WAIT;
            txn[e].wait_on := tail;
            txn[tail].successor := true;
          else
            access(tag.op.line, false, tag.op.id, written);
            txn[e].state := ENTRY_OPEN;
          end;
        else
          access(tag.op.line, true, tag.op.id, written);
        end;
      end;
    end;

    -- directory write two stages after the decision
    if stage_write.valid then
      dir[stage_write.line] := stage_write.version;
      if stage_write.done then
        place[stage_write.id] := PLACE_FREE;
      end;
    end;

    stage_write := stage_data;
    stage_data := written;
    stage_tag := issue;
  end;
end;

-- the read stage can take an arrival this cycle
function read_free(stall : boolean) : boolean;
begin
  return !stage_compare.valid | (stage_compare.fresh & (!stage_act.valid | !stall));
end;

-- input events that the state allows, with which naming an MSHR or a bank
function event_valid(event : 0..6; which : MshrId) : boolean;
begin
  switch event
  case 1:
    return mshr[which].valid & !mshr[which].reported;
  case 2:
    return mshr[which].valid & mshr[which].victim_active;
  case 3:
    return mshr[which].valid & mshr[which].reported & !mshr[which].victim_active;
  case 4:
    return entry[which].valid & !migrating[entry[which].line] & !victim_file(entry[which].line);
  case 5:
    return exists l : LocLine do migrating[l] end;
  case 6:
    return answering[which];
  else
    return true;
  end;
end;

-- No other state names an MSHR by its index, so the file is kept sorted (valid entries first, by
-- line) and states that differ only in the order of their MSHRs are one state.
procedure sort_mshrs();
var spare : Mshr;
begin
  for pass : 1..MSHRS-1 do
    for m : 0..MSHRS-2 do
      if (!mshr[m].valid & mshr[m + 1].valid) |
         (mshr[m].valid & mshr[m + 1].valid & mshr[m].line > mshr[m + 1].line) then
        spare := mshr[m];
        mshr[m] := mshr[m + 1];
        mshr[m + 1] := spare;
      end;
    end;
  end;
end;

-- one clock of the locator lookup; arrivals, migration starts, victim reports of fills and of
-- LockVictims, VictimDone, MSHR releases, migration ends, the bank's answers to them and a held
-- command port are inputs. An arrival that the read stage does not take leads to the same state as
-- no arrival, so it is offered only in a cycle that takes it.
ruleset arrive : 0..LOC_LINES; start : boolean; event : 0..6; which : MshrId; stall : boolean do
  rule "locator clock"
    !UNIT_BANK &
    ((event != 0 & event != 5) | which = 0) &
    (!start | arrive != LOC_LINES) &
    (arrive = LOC_LINES | event != 1) &
    event_valid(event, which) &
    (!stall | (stage_act.valid & stage_act.decision = DECIDE_FORWARD)) &
    (arrive = LOC_LINES | (read_free(stall) & lookups() < LOOKUPS & replay_line() = LOC_LINES))
  ==>
  var written : TableWrite; after : Table; compare : Lookup; advance : boolean;
      found : boolean; l : LocLine; r : 0..LOC_LINES; fetch : Lookup; victim_now : boolean;
      victim_line : LocLine; b : BankId; act_done : boolean; lock_now : boolean;
      lock_line : LocLine; start_taken : boolean; start_line : LocLine;
  begin
    -- the victim report writes the new line into its way, hidden behind its MSHR
    undefine written;
    written.valid := false;
    victim_now := false;
    if event = 1 then
      b := mshr[which].bank;
      written.valid := true;
      written.bank := b;
      written.erase := false;
      written.line := mshr[which].line;
      if entry[b].valid then
        victim_now := true;
        victim_line := entry[b].line;
      end;
    end;
    after := entry;
    apply_write(after, written);

    -- a LockVictim report names a resident line, which is migrating from the next cycle
    lock_now := false;
    if event = 4 then
      b := which;
      lock_now := true;
      lock_line := entry[b].line;
    end;

    act_done := !stall;

    -- act stage of a migration start: queued requests, a victim report of this cycle and a way
    -- still waiting for the answer of an ending slot refuse it
    start_taken := false;
    if stage_act.valid & stage_act.decision = DECIDE_START then
      start_line := stage_act.line;
      start_taken := waiting[start_line] = 0 &
                     !(FIX_START_VICTIM & victim_now & victim_line = start_line) &
                     !(FIX_START_VICTIM & lock_now & lock_line = start_line) &
                     !(FIX_START_ANSWER & answering[stage_act.bank]);
      if start_taken then
        assert !migrating[start_line] & !(lock_now & lock_line = start_line)
               "migration start taken for a migrating line";
        assert !answering[stage_act.bank]
               "migration start taken on a way that waits for an answer";
        assert !mshr_file(start_line) & !victim_file(start_line) &
               !(victim_now & victim_line = start_line)
               "migration start taken for a transient line";
        assert exists k : BankId do resident_in(after, start_line, k) end
               "migration start taken for a line that is not resident";
      end;
      cover "locator: a migration start is taken" start_taken;
      cover "locator: a start meets a LockVictim report in the act stage" lock_now & lock_line = start_line;
      cover "locator: a start meets a fill victim report in the act stage" victim_now & victim_line = start_line;
      cover "locator: a start meets a way that waits for an answer" answering[stage_act.bank];
    end;

    -- compare stage: table data read last cycle and this cycle's write, MSHRs, requests ahead
    compare := stage_compare;
    advance := compare.valid & compare.fresh & (!stage_act.valid | act_done);
    if advance then
      l := compare.line;
      apply_write(compare.read, written);
      found := false;
      for k : BankId do
        if !found & compare.read[k].valid then
          if compare.read[k].line = l then
            found := true;
            compare.bank := k;
          end;
        end;
      end;
      if compare.start then
        if !found | mshr_file(l) | victim_file(l) | migrating[l] |
           (victim_now & victim_line = l) | (FIX_START_VICTIM & lock_now & lock_line = l) |
           miss_ahead(l) | (start_taken & start_line = l) then
          compare.decision := DECIDE_REFUSE;
        else
          compare.decision := DECIDE_START;
        end;
        cover "locator: a start meets a LockVictim report in the compare stage" lock_now & lock_line = l;
      elsif mshr_file(l) | victim_file(l) | (waiting[l] > 0 & !compare.replay) |
            migrating[l] | (start_taken & start_line = l) |
            (FIX_VICTIM_EVENT & victim_now & victim_line = l) |
            (FIX_MSHR_AHEAD & miss_ahead(l)) then
        compare.decision := DECIDE_QUEUE;
      elsif found then
        compare.decision := DECIDE_FORWARD;
      else
        compare.decision := DECIDE_MISS;
      end;

      -- reference: the same lookup made at once on the architectural state
      if compare.decision = DECIDE_FORWARD then
        assert resident_in(after, l, compare.bank) & !mshr_file(l) & !golden_mshr[l]
               "lookup forwarded to a stale or hidden table entry";
        assert !victim_file(l) & !(victim_now & victim_line = l) "lookup forwarded to a victim";
        assert !migrating[l] & !(start_taken & start_line = l) "lookup forwarded a migrating line";
      elsif compare.decision = DECIDE_MISS then
        assert !golden_mshr[l] "lookup missed an MSHR or a miss ahead of it";
        assert !(exists k : BankId do resident_in(after, l, k) end) "lookup missed a table write";
        assert !victim_file(l) & !(victim_now & victim_line = l) "lookup missed a victim eviction";
        golden_mshr[l] := true;
      end;
      if !compare.start then
        cover "locator: a lookup meets the victim report of its line" victim_now & victim_line = l;
        cover "locator: a lookup meets a miss one stage ahead" miss_ahead(l);
      end;
    end;

    -- act stage: allocate the MSHR, park the request or send the forward
    if stage_act.valid & act_done then
      if stage_act.decision = DECIDE_MISS then
        found := false;
        for m : MshrId do
          if !found & !mshr[m].valid then
            undefine mshr[m];
            mshr[m].valid := true;
            mshr[m].line := stage_act.line;
            mshr[m].bank := static_bank(stage_act.line);
            mshr[m].reported := false;
            mshr[m].victim_active := false;
            found := true;
          end;
        end;
        if found then
          mshr_count[stage_act.line] := mshr_count[stage_act.line] + 1;
        else
          golden_mshr[stage_act.line] := false;
          waiting[stage_act.line] := waiting[stage_act.line] + 1;
        end;
      elsif stage_act.decision = DECIDE_QUEUE then
        waiting[stage_act.line] := waiting[stage_act.line] + 1;
      end;
    end;

    -- read stage: a replay from the conflict queue goes first, and no read in a write cycle
    undefine fetch;
    fetch.valid := false;
    if (!compare.valid | advance) & !written.valid then
      r := replay_line();
      if r != LOC_LINES then
        waiting[r] := waiting[r] - 1;
        fetch.valid := true;
        fetch.replay := true;
        fetch.start := false;
        fetch.line := r;
      elsif arrive != LOC_LINES then
        fetch.valid := true;
        fetch.replay := false;
        fetch.start := start;
        fetch.line := arrive;
      end;
      if fetch.valid then
        -- the RAM returns its contents from before this cycle's write
        fetch.read := entry;
        fetch.fresh := true;
      end;
    elsif compare.valid & !advance then
      -- a held compare stage reads its set again, except in a write cycle
      cover "locator: a held compare stage misses a read in a write cycle" written.valid;
      fetch := stage_compare;
      fetch.fresh := !written.valid;
      if written.valid then undefine fetch.read; else fetch.read := entry; end;
    end;

    -- end of cycle
    if event = 1 then
      mshr[which].reported := true;
      if victim_now then
        mshr[which].victim_active := true;
        mshr[which].victim_line := victim_line;
      end;
    elsif event = 2 then
      mshr[which].victim_active := false;
      undefine mshr[which].victim_line;
    elsif event = 3 then
      golden_mshr[mshr[which].line] := false;
      mshr_count[mshr[which].line] := mshr_count[mshr[which].line] - 1;
      undefine mshr[which];
      mshr[which].valid := false;
    elsif event = 4 then
      migrating[lock_line] := true;
    elsif event = 5 then
      -- every way of an ending migration waits for its Install, Release or Unlock answer,
      -- whether the migration committed or was cancelled
      for k : BankId do
        if entry[k].valid then
          if migrating[entry[k].line] then answering[k] := true; end;
        end;
      end;
      for k : LocLine do migrating[k] := false; end;
    elsif event = 6 then
      answering[which] := false;
    end;
    if start_taken then
      migrating[start_line] := true;
    end;
    sort_mshrs();
    entry := after;
    if !stage_act.valid | act_done then
      if advance then
        stage_act := compare;

        -- fields that the act stage does not read
        undefine stage_act.read;
        undefine stage_act.fresh;
        undefine stage_act.replay;
        undefine stage_act.start;
        if compare.decision != DECIDE_START then
          undefine stage_act.bank;
        end;
        if compare.decision = DECIDE_FORWARD | compare.decision = DECIDE_REFUSE then
          undefine stage_act.line;
        end;
      else
        undefine stage_act;
        stage_act.valid := false;
      end;
    end;
    stage_compare := fetch;
    if !fetch.valid then
      undefine stage_compare;
      stage_compare.valid := false;
    end;
  end;
end;

function occurrences(i : Id) : 0..8;
var n : 0..8;
begin
  n := 0;
  for q : QueueId do
    for k : 0..QUEUE_DEPTH-1 do
      if k < queue[q].count then
        if queue[q].entry[k].id = i then n := n + 1; end;
      end;
    end;
  end;
  for e : EntryId do
    if txn[e].valid then
      if txn[e].op.id = i then n := n + 1; end;
    end;
  end;
  if stage_data.valid & stage_data.done then
    if stage_data.id = i then n := n + 1; end;
  end;
  if stage_write.valid & stage_write.done then
    if stage_write.id = i then n := n + 1; end;
  end;
  return n;
end;

invariant "no request is lost or duplicated in the bank"
  UNIT_BANK -> forall i : Id do occurrences(i) = (place[i] = PLACE_FREE ? 0 : 1) end;

invariant "a line has at most one MSHR"
  !UNIT_BANK -> forall l : LocLine do mshr_count[l] <= 1 end;

liveness "every bank request can complete"
  !UNIT_BANK | forall i : Id do place[i] = PLACE_FREE end;

liveness "every locator lookup can complete"
  UNIT_BANK | forall l : LocLine do waiting[l] = 0 end;
