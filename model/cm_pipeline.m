const
  UNIT_BANK : true;
  LINES : 2;
  IDS : 2;
  QUEUE_DEPTH : 2;
  TABLE_DEPTH : 1;
  MSHRS : 2;
  VERSIONS : 3;
  LOOKUPS : 3;

  -- false removes one bypass or check
  FIX_DIR_BYPASS : true;
  FIX_BUSY_AHEAD : true;
  FIX_TABLE_BYPASS : true;
  FIX_MSHR_AHEAD : true;

type
  Line : 0..LINES-1;
  Id : 0..IDS-1;
  Version : 0..VERSIONS-1;
  QueueId : 0..1;
  MshrId : 0..MSHRS-1;
  BankId : 0..1;

  Kind : enum { KIND_SIMPLE, KIND_OPEN, KIND_CLOSE };
  Place : enum { PLACE_FREE, PLACE_QUEUE, PLACE_PIPE, PLACE_TABLE };
  Decision : enum { DECIDE_FORWARD, DECIDE_MISS, DECIDE_QUEUE };

  Op : record
    valid : boolean;
    id : Id;
    line : Line;
    kind : Kind;
    version : Version;
  end;

  Queue : record
    count : 0..QUEUE_DEPTH;
    entry : array [0..QUEUE_DEPTH-1] of Op;
  end;

  Entry : record
    valid : boolean;
    line : Line;
  end;

  Table : array [BankId] of Entry;

  Lookup : record
    valid : boolean;
    replay : boolean;
    line : Line;
    read : Table;
    decision : Decision;
    bank : BankId;
  end;

  Mshr : record
    valid : boolean;
    line : Line;
  end;

  TableWrite : record
    valid : boolean;
    bank : BankId;
    erase : boolean;
    line : Line;
  end;

var
  -- bank tag path
  queue : array [QueueId] of Queue;
  stage_tag : Op;
  stage_data : Op;
  stage_write : Op;
  dir : array [Line] of Version;
  golden : array [Line] of Version;
  open : array [Line] of boolean;
  close_pending : array [Line] of boolean;
  table : array [0..TABLE_DEPTH-1] of Op;
  place : array [Id] of Place;

  -- locator lookup
  entry : Table;
  mshr : array [MshrId] of Mshr;
  stage_compare : Lookup;
  stage_act : Lookup;
  waiting : array [Line] of 0..LOOKUPS;
  last_write : TableWrite;
  golden_entry : Table;
  golden_mshr : array [Line] of boolean;
  mshr_count : array [Line] of 0..MSHRS;

-- bank tag path

function table_free() : 0..TABLE_DEPTH;
var n : 0..TABLE_DEPTH;
begin
  n := 0;
  for i : 0..TABLE_DEPTH-1 do
    if !table[i].valid then n := n + 1; end;
  end;
  return n;
end;

function parks(o : Op) : boolean;
begin
  return o.valid & o.kind != KIND_CLOSE & open[o.line];
end;

-- the arbiter leaves a queue head in place while its line is busy and the table is full
function may_issue(o : Op) : boolean;
var busy : boolean; room : 0..TABLE_DEPTH;
begin
  busy := open[o.line];
  room := table_free();
  if FIX_BUSY_AHEAD then
    -- a transaction opening in the tag stage and a waiter about to park count already
    busy := busy | (stage_tag.valid & stage_tag.line = o.line & stage_tag.kind = KIND_OPEN);
    if parks(stage_tag) & room > 0 then room := room - 1; end;
  end;
  return !busy | room > 0;
end;

-- directory value that a request in the tag stage reads, with the same-set bypass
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

procedure push(q : QueueId; o : Op);
begin
  assert queue[q].count < QUEUE_DEPTH "input queue overflow";
  queue[q].entry[queue[q].count] := o;
  queue[q].count := queue[q].count + 1;
  place[o.id] := PLACE_QUEUE;
end;

procedure pop(q : QueueId);
begin
  for i : 0..QUEUE_DEPTH-1 do
    if i + 1 < queue[q].count then
      queue[q].entry[i] := queue[q].entry[i + 1];
    end;
  end;
  undefine queue[q].entry[queue[q].count - 1];
  queue[q].count := queue[q].count - 1;
end;

function free_id() : 0..IDS;
begin
  for i : Id do
    if place[i] = PLACE_FREE then return i; end;
  end;
  return IDS;
end;

-- locator lookup

-- each line fills its own bank, so a miss has no victim; an eviction is an input of its own
function static_bank(l : Line) : BankId;
begin
  return l;
end;

function resident_in(e : Table; l : Line; b : BankId) : boolean;
begin
  return e[b].valid & e[b].line = l;
end;

function mshr_file(l : Line) : boolean;
begin
  return exists m : MshrId do mshr[m].valid & mshr[m].line = l end;
end;

function replay_line() : 0..LINES;
begin
  for l : Line do
    if waiting[l] > 0 & !mshr_file(l) &
       !(stage_act.valid & stage_act.line = l & stage_act.decision = DECIDE_MISS) then
      return l;
    end;
  end;
  return LINES;
end;

function lookups() : 0..LOOKUPS + 2;
var n : 0..LOOKUPS + 2;
begin
  n := 0;
  for l : Line do n := n + waiting[l]; end;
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

startstate "reset"
begin
  for q : QueueId do
    undefine queue[q];
    queue[q].count := 0;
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
    open[l] := false;
    close_pending[l] := false;
    waiting[l] := 0;
    golden_mshr[l] := false;
    mshr_count[l] := 0;
  end;
  for i : 0..TABLE_DEPTH-1 do
    undefine table[i];
    table[i].valid := false;
  end;
  for i : Id do
    place[i] := PLACE_FREE;
  end;
  for b : BankId do
    undefine entry[b];
    entry[b].valid := false;
    undefine golden_entry[b];
    golden_entry[b].valid := false;
  end;
  for m : MshrId do
    undefine mshr[m];
    mshr[m].valid := false;
  end;
  undefine stage_compare;
  stage_compare.valid := false;
  undefine stage_act;
  stage_act.valid := false;
  undefine last_write;
  last_write.valid := false;
end;

-- one clock of the bank tag path; arrivals, the end of a transaction and the arbiter's pick are inputs
ruleset arrive : 0..2; arrive_line : Line; arrive_open : boolean; close : 0..LINES; pick : QueueId do
  rule "bank clock"
    UNIT_BANK &
    (arrive = 0 | (free_id() < IDS & queue[arrive - 1].count < QUEUE_DEPTH)) &
    (arrive != 0 | (arrive_line = 0 & !arrive_open)) &
    (close = LINES | (open[close] & !close_pending[close]))
  ==>
  var issue : Op; incoming : Op; through : boolean; found : boolean; tag : Op;
  begin
    undefine incoming;
    incoming.valid := false;
    if arrive != 0 then
      incoming.valid := true;
      incoming.id := free_id();
      incoming.line := arrive_line;
      if arrive_open then incoming.kind := KIND_OPEN; else incoming.kind := KIND_SIMPLE; end;
    end;
    if close != LINES then
      close_pending[close] := true;
    end;

    -- arbiter: a closing transaction first, then waiters, then queue heads
    undefine issue;
    issue.valid := false;
    through := false;
    for l : Line do
      if !issue.valid & close_pending[l] &
         !(stage_tag.valid & stage_tag.line = l & stage_tag.kind = KIND_CLOSE) then
        issue.valid := true;
        issue.line := l;
        issue.kind := KIND_CLOSE;
        close_pending[l] := false;
      end;
    end;
    for i : 0..TABLE_DEPTH-1 do
      if !issue.valid & table[i].valid & !open[table[i].line] &
         !(stage_tag.valid & stage_tag.line = table[i].line & stage_tag.kind = KIND_OPEN) then
        issue := table[i];
        undefine table[i];
        table[i].valid := false;
      end;
    end;
    if !issue.valid then
      if queue[pick].count > 0 & may_issue(queue[pick].entry[0]) then
        issue := queue[pick].entry[0];
        pop(pick);
      elsif queue[1 - pick].count > 0 & may_issue(queue[1 - pick].entry[0]) then
        issue := queue[1 - pick].entry[0];
        pop(1 - pick);
      elsif incoming.valid & queue[0].count = 0 & queue[1].count = 0 & may_issue(incoming) then
        -- an idle arbiter passes the new request straight to the tag macro
        issue := incoming;
        through := true;
      end;
    end;

    -- tag read and compare
    tag := stage_tag;
    if parks(tag) then
      found := false;
      for i : 0..TABLE_DEPTH-1 do
        if !found & !table[i].valid then
          table[i] := tag;
          found := true;
        end;
      end;
      assert found "busy request reached the tag stage with the transaction table full";
      place[tag.id] := PLACE_TABLE;
      undefine tag;
      tag.valid := false;
    elsif tag.valid then
      assert read_dir(tag.line) = golden[tag.line] "tag stage read a stale directory state";
      tag.version := (read_dir(tag.line) + 1) % VERSIONS;
      golden[tag.line] := tag.version;
      if tag.kind = KIND_OPEN then
        open[tag.line] := true;
      elsif tag.kind = KIND_CLOSE then
        open[tag.line] := false;
      end;
    end;

    -- directory write two stages after the tag read
    if stage_write.valid then
      dir[stage_write.line] := stage_write.version;
      if stage_write.kind != KIND_CLOSE then
        place[stage_write.id] := PLACE_FREE;
      end;
    end;

    stage_write := stage_data;
    stage_data := tag;
    stage_tag := issue;
    if issue.valid & issue.kind != KIND_CLOSE then
      place[issue.id] := PLACE_PIPE;
    end;
    if incoming.valid & !through then
      push(arrive - 1, incoming);
    end;
  end;
end;

-- one clock of the locator lookup; arrivals, VictimDone and MSHR releases are inputs
ruleset arrive : 0..LINES; event : 0..2; which : 0..1 do
  rule "locator clock"
    !UNIT_BANK &
    (arrive = LINES | replay_line() = LINES) &
    (event != 2 | mshr[which].valid) &
    (event != 1 | (entry[which].valid & !mshr_file(entry[which].line))) &
    (event != 0 | which = 0) &
    (arrive = LINES | lookups() < LOOKUPS)
  ==>
  var written : TableWrite; compare : Lookup; after : Table;
      found : boolean; l : Line; r : 0..LINES; fetch : Lookup;
  begin
    -- one table write per cycle: VictimDone clears a line, an MSHR release writes its line
    undefine written;
    written.valid := false;
    if event = 1 then
      written.valid := true;
      written.bank := which;
      written.erase := true;
    elsif event = 2 then
      written.valid := true;
      written.bank := static_bank(mshr[which].line);
      written.erase := false;
      written.line := mshr[which].line;
    end;
    after := golden_entry;
    apply_write(after, written);

    -- compare stage: table data read last cycle, writes since then, MSHRs, requests ahead
    compare := stage_compare;
    if compare.valid then
      l := compare.line;
      if FIX_TABLE_BYPASS then
        apply_write(compare.read, last_write);
        apply_write(compare.read, written);
      end;
      if mshr_file(l) | (waiting[l] > 0 & !compare.replay) |
         (FIX_MSHR_AHEAD & stage_act.valid & stage_act.line = l & stage_act.decision = DECIDE_MISS) then
        compare.decision := DECIDE_QUEUE;
      else
        found := false;
        for b : BankId do
          if !found & compare.read[b].valid then
            if compare.read[b].line = l then
              found := true;
              compare.bank := b;
            end;
          end;
        end;
        if found then compare.decision := DECIDE_FORWARD; else compare.decision := DECIDE_MISS; end;
      end;

      -- reference: the same lookup made at once on the architectural state
      if compare.decision = DECIDE_FORWARD then
        assert resident_in(after, l, compare.bank) "lookup forwarded to a stale table entry";
      elsif compare.decision = DECIDE_MISS then
        assert !golden_mshr[l] "lookup missed an MSHR or a miss ahead of it";
        assert !(exists b : BankId do resident_in(after, l, b) end) "lookup missed a table write";
        golden_mshr[l] := true;
      end;
    end;

    -- act stage: allocate the MSHR or park the request in the conflict queue
    if stage_act.valid then
      if stage_act.decision = DECIDE_MISS then
        found := false;
        for m : MshrId do
          if !found & !mshr[m].valid then
            mshr[m].valid := true;
            mshr[m].line := stage_act.line;
            found := true;
          end;
        end;
        assert found "no free MSHR";
        mshr_count[stage_act.line] := mshr_count[stage_act.line] + 1;
      elsif stage_act.decision = DECIDE_QUEUE then
        waiting[stage_act.line] := waiting[stage_act.line] + 1;
      end;
    end;

    -- read stage: a replay from the conflict queue goes first
    r := replay_line();
    undefine fetch;
    fetch.valid := false;
    if r != LINES then
      waiting[r] := waiting[r] - 1;
      fetch.valid := true;
      fetch.replay := true;
      fetch.line := r;
    elsif arrive != LINES then
      fetch.valid := true;
      fetch.replay := false;
      fetch.line := arrive;
    end;
    if fetch.valid then
      -- the RAM returns its contents from before this cycle's write
      fetch.read := entry;
    end;

    -- end of cycle
    if event = 2 then
      golden_mshr[mshr[which].line] := false;
      mshr_count[mshr[which].line] := mshr_count[mshr[which].line] - 1;
      undefine mshr[which];
      mshr[which].valid := false;
    end;
    apply_write(entry, written);
    golden_entry := after;
    last_write := written;
    stage_act := compare;
    stage_compare := fetch;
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
  for k : 0..TABLE_DEPTH-1 do
    if table[k].valid then
      if table[k].id = i then n := n + 1; end;
    end;
  end;
  if stage_tag.valid & stage_tag.kind != KIND_CLOSE then
    if stage_tag.id = i then n := n + 1; end;
  end;
  if stage_data.valid & stage_data.kind != KIND_CLOSE then
    if stage_data.id = i then n := n + 1; end;
  end;
  if stage_write.valid & stage_write.kind != KIND_CLOSE then
    if stage_write.id = i then n := n + 1; end;
  end;
  return n;
end;

invariant "no request is lost or duplicated in the bank"
  UNIT_BANK -> forall i : Id do occurrences(i) = (place[i] = PLACE_FREE ? 0 : 1) end;

invariant "a line has at most one MSHR"
  !UNIT_BANK -> forall l : Line do mshr_count[l] <= 1 end;

liveness "every bank request can complete"
  !UNIT_BANK | forall i : Id do place[i] = PLACE_FREE end;

liveness "every locator lookup can complete"
  UNIT_BANK | forall l : Line do waiting[l] = 0 end;
