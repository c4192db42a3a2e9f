const
  CORES : 3;
  LINES : 2;
  WAYS : 1;
  MSHRS : 1;
  FILL_BUFFERS : 1;
  CMD_DEPTH : 2;
  WB_DEPTH : 2;
  SLOTS : 1;
  YARD_CORE : 0;
  OPEN_REQUESTS : 2;
  LAST_CORE_OPEN : 1;
  LAST_CORE_READS : false;
  LAST_CORE_LINES : LINES;
  REQUESTS : 0;

  MIGRATIONS : 1;
  PARITY_ERRORS : 1;
  -- a tag fault may strike a valid line as a bank reads it, or an empty way
  VALID_FAULTS : true;
  EMPTY_FAULTS : false;
  MAINTS : 0;
  LINE1_IN_YARD : true;
  PRELOAD : false;
  LINE0_START_IN_YARD : false;
  -- a miss may fill either bank, which covers local and static placement
  FILL_ANY_BANK : false;
  -- a WriteBack may wait on the request channel and a snoop at the core
  CORE_WAITS : false;

  -- false selects the rule that the fix replaced
  FIX_KEEP : true;
  FIX_FILL_ID : true;
  FIX_VICTIM_FENCE : true;
  FIX_PARITY_FENCE : true;
  FIX_INV_ORDERED : true;
  FIX_WB_CREDIT : true;
  FIX_MIGRATION_FENCE : true;
  FIX_RELEASE : true;
  FIX_VICTIM_CHECK : true;
  FIX_PARK : true;
  FIX_PULLED_DATA : true;
  FIX_PARITY_WAIT : true;
  FIX_PARITY_REPAIR : true;
  FIX_WB_RESERVE : true;
  FIX_VICTIM_NACK : true;
  FIX_MAINT_LOCK : true;
  FIX_MAINT_FENCE : true;
  FIX_MAINT_OWNER : true;
  FIX_MAINT_WAIT : true;
  FIX_MAINT_DRAIN : true;
  FIX_SHARER_UNIQUE : true;
  -- without it the L1 answers every snoop from its WriteBack data, and the adapter strips the data
  -- of an answer when an earlier snoop was delivered while the WriteBack held its slot
  FIX_GIVE_ONCE : true;
  -- without it a parity eviction writes the line back in every case, poisoned unless an L1
  -- returns data
  FIX_PARITY_WRITEBACK : true;

type
  Core : 0..CORES-1;
  Line : 0..LINES-1;
  Way : 0..WAYS-1;
  Mshr : 0..MSHRS-1;
  FillId : 0..FILL_BUFFERS-1;
  SlotId : 0..SLOTS-1;
  Bank : enum { YARD, HUB };
  -- CORES stands for the maintenance unit in a conflict queue
  Requester : 0..CORES;

  -- true when the copy equals the last value written to its line
  Value : boolean;

  Mesi : enum { MESI_I, MESI_S, MESI_E, MESI_M };
  Req : enum { REQ_READ_SHARED, REQ_READ_UNIQUE, REQ_UPGRADE, REQ_WRITEBACK, REQ_EVICT };
  RspOp : enum { OP_RSP_DATA, OP_RSP_ACK, OP_RSP_RETRY, OP_RSP_PULL, OP_INV_ORDERED };
  SnpOp : enum { OP_SNP_INVALIDATE, OP_SNP_DOWNGRADE };
  CmdOp : enum { OP_REQ_FWD, OP_ALLOCATE, OP_LOCK, OP_LOCK_VICTIM, OP_INSTALL, OP_RELEASE,
                 OP_UNLOCK, OP_PARITY_EVICT, OP_MAINT_WAY, OP_PARITY_REPAIR };
  Lock : enum { LOCK_NONE, LOCK_VICTIM, LOCK_MIGRATION, LOCK_PARITY, LOCK_MAINT };
  Job : enum { JOB_NONE, JOB_SNOOP, JOB_PULL, JOB_EVICT, JOB_PARITY, JOB_MAINT };
  Maint : enum { MAINT_CLEAN, MAINT_INVALIDATE };
  MaintPhase : enum { MAINT_IDLE, MAINT_SENT, MAINT_QUEUED, MAINT_BANK, MAINT_DRAIN };
  Stage : enum { STAGE_NEAR, STAGE_FAR };
  Answer : enum { ANSWER_NONE, ANSWER_DATA, ANSWER_EMPTY, ANSWER_NACK };
  Phase : enum { MIG_IDLE, MIG_START, MIG_LOCKING, MIG_CLOSING };

  Dir : record
    state : Mesi;
    sharers : array [Core] of boolean;
    dirty : boolean;
    data : Value;
  end;

  L1Line : record
    state : Mesi;
    data : Value;
    writeback : boolean;
    writeback_data : Value;
    -- the WriteBack is on the request channel and not yet accepted by the adapter
    queued : boolean;
  end;

  Request : record
    active : boolean;
    req : Req;
    stage : Stage;
    near : array [Bank] of boolean;
    probe : array [Bank] of boolean;
    hit : boolean;
    answered : boolean;
    with_data : boolean;
    grant : Mesi;
    data : Value;
    snoop : boolean;
    snoop_op : SnpOp;
    snoop_bank : Bank;
    snoop_after : boolean;
    -- a snoop was delivered while this WriteBack was in the adapter
    given : boolean;
  end;

  Fences : record
    bank : array [Bank] of boolean;
    engine : boolean;
  end;

  Adapter : record
    slot : array [Line] of Request;
    fence : array [Line] of Fences;
    order : array [0..LINES-1] of Line;
    count : 0..LINES;
  end;

  Response : record
    op : RspOp;
    grant : Mesi;
    data : Value;
  end;

  ResponseQueue : record
    count : 0..2;
    entry : array [0..1] of Response;
  end;

  Snoop : record
    valid : boolean;
    op : SnpOp;
    owner : boolean;
  end;

  CoreSnoop : record
    valid : boolean;
    op : SnpOp;
    bank : Bank;
    strip : boolean;
  end;

  SnoopAnswer : record
    keep : boolean;
    dirty : boolean;
    data : Value;
  end;

  Carry : record
    valid : boolean;
    line : Line;
    data : Value;
  end;

  Command : record
    op : CmdOp;
    line : Line;
    core : Core;
    way : Way;
    mshr : Mshr;
    fill : FillId;
    slot : SlotId;
    maint : Maint;
    grant : Mesi;
  end;

  CommandQueue : record
    count : 0..CMD_DEPTH;
    entry : array [0..CMD_DEPTH-1] of Command;
  end;

  WayState : record
    valid : boolean;
    line : Line;
    lock : Lock;
    dir : Dir;
    job : Job;
    job_core : Core;
    job_req : Req;
    wait : array [Core] of boolean;
    fence : array [Core] of boolean;
    fill : FillId;
    slot : SlotId;
    maint : Maint;
  end;

  FillBuffer : record
    allocated : boolean;
    line : Line;
    core : Core;
    mshr : Mshr;
    grant : Mesi;
    chosen : boolean;
    way : Way;
    present : boolean;
    data_line : Line;
    data : Value;
  end;

  BankState : record
    way : array [Way] of WayState;
    fill : array [FillId] of FillBuffer;
    victim_slot : array [SlotId] of boolean;
    waiting : array [Core] of array [Line] of boolean;
    waiting_way : array [Core] of array [Line] of Way;
  end;

  Entry : record
    valid : boolean;
    line : Line;
  end;

  MshrState : record
    valid : boolean;
    line : Line;
    bank : Bank;
    fill : FillId;
    victim_known : boolean;
    victim_done : boolean;
    fill_sent : boolean;
    way : Way;
    victim_valid : boolean;
    victim_line : Line;
    credit_back : boolean;
  end;

  ConflictQueue : record
    count : 0..CORES+1;
    core : array [0..CORES] of Requester;
  end;

  VictimReport : record
    valid : boolean;
    mshr : Mshr;
    way : Way;
    valid_line : boolean;
    line : Line;
    dirty : boolean;
    owned : boolean;
  end;

  VictimDone : record
    valid : boolean;
    dirty : boolean;
  end;

  LocatorState : record
    table : array [Bank] of array [Way] of Entry;
    mshr : array [Mshr] of MshrState;
    queue : array [Line] of ConflictQueue;
    evicting : array [Line] of boolean;
    parity : array [Line] of boolean;
    maint : array [Line] of boolean;
    parity_pending : array [Bank] of array [Way] of boolean;
    repair_pending : array [Bank] of array [Way] of boolean;
    victim_pending : array [Bank] of boolean;
    fill_free : array [Bank] of array [FillId] of boolean;
    wb_credits : 0..WB_DEPTH;
  end;

  Migration : record
    phase : Phase;
    line_a : Line;
    bank_x : Bank;
    way_x : Way;
    lock_sent : boolean;
    victim_sent : boolean;
    answer_a : Answer;
    answer_b : Answer;
    line_b : Line;
    way_z : Way;
    known_b : boolean;
    valid_b : boolean;
    holds_a : boolean;
    holds_b : boolean;
    dir_a : Dir;
    dir_b : Dir;
    fence_sent : boolean;
    fence_wait : array [Line] of boolean;
    cancel : boolean;
    pending_x : boolean;
    pending_z : boolean;
  end;

  MaintOp : record
    phase : MaintPhase;
    line : Line;
    kind : Maint;
    -- write-back buffer entries that must reach memory before DONE
    drain : array [0..WB_DEPTH-1] of boolean;
    -- the line was written after the locator finished the operation
    stored : boolean;
  end;

  MemoryRead : record
    valid : boolean;
    line : Line;
    bank : Bank;
    fill : FillId;
  end;

var
  l1 : array [Core] of array [Line] of L1Line;
  adapter : array [Core] of Adapter;
  core_snoop : array [Core] of array [Line] of CoreSnoop;

  response : array [Bank] of array [Core] of array [Line] of ResponseQueue;
  snoop : array [Bank] of array [Core] of array [Line] of Snoop;
  far : array [Core] of array [Line] of boolean;
  command : array [Bank] of CommandQueue;
  victim_report : array [Bank] of VictimReport;
  victim_done : array [Mshr] of VictimDone;
  parity_error : array [Bank] of array [Way] of boolean;

  bank : array [Bank] of BankState;
  locator : LocatorState;
  migration : array [SlotId] of Migration;
  maint : MaintOp;
  maint_budget : 0..MAINTS;

  memory : array [Line] of Value;
  buffer : array [0..WB_DEPTH-1] of Carry;
  read : array [Mshr] of MemoryRead;
  fill_data : array [Bank] of array [FillId] of Carry;
  parity_budget : 0..PARITY_ERRORS;
  migration_budget : 0..MIGRATIONS;
  request_budget : 0..REQUESTS;

-- helpers

function other(b : Bank) : Bank;
begin
  if b = YARD then return HUB; else return YARD; end;
end;

function static_bank(l : Line) : Bank;
begin
  if l = 1 & LINE1_IN_YARD then return YARD; else return HUB; end;
end;

-- cores other than YARD_CORE have their yard outside the model and probe the hub only
function probes(c : Core; b : Bank) : boolean;
begin
  return b = HUB | c = YARD_CORE;
end;

function open_limit(c : Core) : 0..LINES;
begin
  if c = CORES - 1 then return LAST_CORE_OPEN; end;
  if c = YARD_CORE then return LINES; end;
  return OPEN_REQUESTS;
end;

function writer(c : Core) : boolean;
begin
  return c != CORES - 1 | !LAST_CORE_READS;
end;

function owner_state(s : Mesi) : boolean;
begin
  return s = MESI_E | s = MESI_M;
end;

function no_sharers(d : Dir) : boolean;
begin
  return forall o : Core do !d.sharers[o] end;
end;

function near_open(c : Core; l : Line) : boolean;
begin
  return adapter[c].slot[l].active &
         (adapter[c].slot[l].near[YARD] | adapter[c].slot[l].near[HUB]);
end;

-- a store leaves every other copy of its line stale
procedure stale(l : Line);
begin
  memory[l] := false;
  if maint.phase = MAINT_DRAIN then
    if maint.line = l then maint.stored := true; end;
  end;
  for i : 0..WB_DEPTH-1 do
    if buffer[i].valid & buffer[i].line = l then buffer[i].data := false; end;
  end;
  for b : Bank do
    for w : Way do
      if bank[b].way[w].valid & bank[b].way[w].line = l then bank[b].way[w].dir.data := false; end;
    end;
    for f : FillId do
      if bank[b].fill[f].present & bank[b].fill[f].data_line = l then
        bank[b].fill[f].data := false;
      end;
      if fill_data[b][f].valid & fill_data[b][f].line = l then fill_data[b][f].data := false; end;
    end;
    for c : Core do
      for i : 0..1 do
        if i < response[b][c][l].count then
          if response[b][c][l].entry[i].op = OP_RSP_DATA then
            response[b][c][l].entry[i].data := false;
          end;
        end;
      end;
    end;
  end;
  for c : Core do
    if l1[c][l].state != MESI_I then l1[c][l].data := false; end;
    if l1[c][l].writeback then
      if !isundefined(l1[c][l].writeback_data) then l1[c][l].writeback_data := false; end;
    end;
    if adapter[c].slot[l].active then
      if adapter[c].slot[l].answered then
        if adapter[c].slot[l].with_data then adapter[c].slot[l].data := false; end;
      end;
    end;
  end;
  for s : SlotId do
    if migration[s].holds_a then
      if migration[s].line_a = l then migration[s].dir_a.data := false; end;
    end;
    if migration[s].holds_b then
      if migration[s].line_b = l then migration[s].dir_b.data := false; end;
    end;
  end;
end;

-- fabric

procedure respond(b : Bank; c : Core; l : Line; op : RspOp; grant : Mesi);
var m : Response;
begin
  undefine m;
  m.op := op;
  if op = OP_RSP_ACK then m.grant := grant; end;
  assert response[b][c][l].count < 2 "response queue overflow";
  response[b][c][l].entry[response[b][c][l].count] := m;
  response[b][c][l].count := response[b][c][l].count + 1;
end;

procedure respond_data(b : Bank; c : Core; l : Line; grant : Mesi; data : Value);
var m : Response;
begin
  assert data "read returns a stale value";
  m.op := OP_RSP_DATA;
  m.grant := grant;
  m.data := data;
  assert response[b][c][l].count < 2 "response queue overflow";
  response[b][c][l].entry[response[b][c][l].count] := m;
  response[b][c][l].count := response[b][c][l].count + 1;
end;

procedure send_snoop(b : Bank; c : Core; l : Line; op : SnpOp; owner : boolean);
begin
  assert !snoop[b][c][l].valid "second snoop in flight";
  snoop[b][c][l].valid := true;
  snoop[b][c][l].op := op;
  snoop[b][c][l].owner := owner;
end;

function command_space(b : Bank) : boolean;
begin
  return command[b].count < CMD_DEPTH;
end;

procedure push_command(b : Bank; m : Command);
begin
  assert command[b].count < CMD_DEPTH "command queue overflow";
  command[b].entry[command[b].count] := m;
  command[b].count := command[b].count + 1;
end;

procedure pop_command(b : Bank);
begin
  for i : 0..CMD_DEPTH-1 do
    if i + 1 < command[b].count then
      command[b].entry[i] := command[b].entry[i + 1];
    end;
  end;
  undefine command[b].entry[CMD_DEPTH - 1];
  command[b].count := command[b].count - 1;
end;

procedure return_wb_credit();
begin
  assert locator.wb_credits < WB_DEPTH "write-back credit returned twice";
  locator.wb_credits := locator.wb_credits + 1;
end;

-- write-back buffer of the memory interface
procedure memory_write(l : Line; data : Value);
var placed : boolean;
begin
  placed := false;
  for i : 0..WB_DEPTH-1 do
    if buffer[i].valid & buffer[i].line = l then
      buffer[i].data := data;
      placed := true;
      return_wb_credit();
    end;
  end;
  for i : 0..WB_DEPTH-1 do
    if !placed & !buffer[i].valid then
      buffer[i].valid := true;
      buffer[i].line := l;
      buffer[i].data := data;
      placed := true;
    end;
  end;
  assert placed "write-back buffer overflow";
end;

-- memory or the write-back buffer holds the last written value
function memory_current(l : Line) : boolean;
begin
  for i : 0..WB_DEPTH-1 do
    if buffer[i].valid & buffer[i].line = l then return buffer[i].data; end;
  end;
  return memory[l];
end;

-- bank directory

procedure grant(b : Bank; w : Way; c : Core; r : Req);
begin
  alias way : bank[b].way[w] do
    if r = REQ_READ_SHARED then
      if forall o : Core do o = c | !way.dir.sharers[o] end then
        way.dir.state := MESI_E;
      else
        way.dir.state := MESI_S;
      end;
      way.dir.sharers[c] := true;
      respond_data(b, c, way.line, way.dir.state, way.dir.data);
    elsif r = REQ_UPGRADE & way.dir.sharers[c] then
      way.dir.state := MESI_M;
      respond(b, c, way.line, OP_RSP_ACK, MESI_M);
    else
      for o : Core do way.dir.sharers[o] := (o = c); end;
      way.dir.state := MESI_M;
      respond_data(b, c, way.line, MESI_M, way.dir.data);
    end;
  end;
end;

procedure clear_way_job(b : Bank; w : Way);
begin
  alias way : bank[b].way[w] do
    way.job := JOB_NONE;
    undefine way.job_core;
    undefine way.job_req;
    for c : Core do way.wait[c] := false; way.fence[c] := false; end;
  end;
end;

procedure invalidate_way(b : Bank; w : Way);
begin
  alias way : bank[b].way[w] do
    way.valid := false;
    undefine way.line;
    undefine way.dir;
  end;
end;

function job_done(b : Bank; w : Way) : boolean;
begin
  return forall c : Core do !bank[b].way[w].wait[c] & !bank[b].way[w].fence[c] end;
end;

-- snoop answers and WriteBack data reach the bank in the step that sends them
procedure bank_answer(c : Core; b : Bank; l : Line; answer : SnoopAnswer);
var found : boolean;
begin
  found := false;
  for w : Way do
    alias way : bank[b].way[w] do
      if way.valid & way.line = l & way.wait[c] then
        found := true;
        way.wait[c] := false;
        if answer.dirty then
          way.dir.data := answer.data;
          way.dir.dirty := true;
        end;
        if way.job = JOB_SNOOP & way.job_req = REQ_READ_SHARED then
          if answer.keep | !FIX_KEEP then
            way.dir.state := MESI_S;
          else
            way.dir.sharers[c] := false;
          end;
        elsif way.job = JOB_SNOOP | way.job = JOB_EVICT then
          assert !answer.keep "Invalidate answered with keep";
          way.dir.sharers[c] := false;
        elsif way.job = JOB_MAINT then
          if answer.keep then
            assert way.maint = MAINT_CLEAN "Invalidate answered with keep";
            way.dir.state := MESI_S;
          else
            way.dir.sharers[c] := false;
            if no_sharers(way.dir) then way.dir.state := MESI_I; end;
          end;
        end;
        if way.job = JOB_SNOOP & job_done(b, w) then
          way.job := JOB_NONE;
          grant(b, w, way.job_core, way.job_req);
          undefine way.job_core;
          undefine way.job_req;
        end;
      end;
    end;
  end;
  assert found "unexpected snoop answer";
end;

procedure bank_writeback_data(c : Core; b : Bank; l : Line; data : Value);
var found : boolean;
begin
  found := false;
  for w : Way do
    alias way : bank[b].way[w] do
      if way.valid & way.line = l & way.job = JOB_PULL & way.job_core = c then
        found := true;
        way.dir.data := data;
        way.dir.dirty := true;
        way.dir.sharers[c] := false;
        if no_sharers(way.dir) then way.dir.state := MESI_I; end;
        clear_way_job(b, w);
        respond(b, c, l, OP_RSP_ACK, MESI_I);
      end;
    end;
  end;
  assert found "unexpected WriteBack data";
end;

-- core answers a snoop at once from the state it holds

procedure l1_snoop(c : Core; l : Line; op : SnpOp; var answer : SnoopAnswer);
begin
  undefine answer;
  answer.dirty := false;
  answer.keep := false;
  if l1[c][l].state = MESI_I then
    if l1[c][l].writeback then
      if !isundefined(l1[c][l].writeback_data) then
        cover "channel: snoop takes data of a WriteBack not accepted" l1[c][l].queued;
        -- the held WriteBack data is given out once, so that no later snoop returns it stale
        answer.dirty := true;
        answer.data := l1[c][l].writeback_data;
        if FIX_GIVE_ONCE then
          undefine l1[c][l].writeback_data;
        end;
      end;
    end;
  else
    if l1[c][l].state = MESI_M then
      answer.dirty := true;
      answer.data := l1[c][l].data;
    end;
    if op = OP_SNP_DOWNGRADE then
      l1[c][l].state := MESI_S;
      answer.keep := true;
    else
      l1[c][l].state := MESI_I;
      undefine l1[c][l].data;
    end;
  end;
end;

procedure strip_answer(strip : boolean; var answer : SnoopAnswer);
begin
  if strip then
    answer.dirty := false;
    undefine answer.data;
  end;
end;

procedure deliver_snoop(c : Core; l : Line; b : Bank; op : SnpOp);
var answer : SnoopAnswer; strip : boolean;
begin
  strip := false;
  if !FIX_GIVE_ONCE then
    alias slot : adapter[c].slot[l] do
      if slot.active & slot.req = REQ_WRITEBACK then
        strip := slot.given;
        slot.given := true;
      end;
    end;
  end;
  if CORE_WAITS then
    assert !core_snoop[c][l].valid "second snoop waiting at the core";
    core_snoop[c][l].valid := true;
    core_snoop[c][l].op := op;
    core_snoop[c][l].bank := b;
    if !FIX_GIVE_ONCE then core_snoop[c][l].strip := strip; end;
  else
    l1_snoop(c, l, op, answer);
    strip_answer(strip, answer);
    bank_answer(c, b, l, answer);
  end;
end;

-- adapter

function older_answered(c : Core; l : Line) : boolean;
begin
  for i : 0..LINES-1 do
    if i < adapter[c].count then
      if adapter[c].order[i] = l then return true; end;
      if !adapter[c].slot[adapter[c].order[i]].answered then return false; end;
    end;
  end;
  return true;
end;

function head(c : Core; l : Line) : boolean;
begin
  return adapter[c].count > 0 & adapter[c].order[0] = l;
end;

-- a snoop that met an answered request
procedure resolve_snoop(c : Core; l : Line);
var answer : SnoopAnswer;
begin
  alias slot : adapter[c].slot[l] do
    if older_answered(c, l) then
      slot.snoop_after := true;
    else
      cover "lines: held snoop lowers a buffered grant" true;
      l1_snoop(c, l, slot.snoop_op, answer);
      if FIX_KEEP then
        if slot.snoop_op = OP_SNP_DOWNGRADE & slot.grant != MESI_I then
          slot.grant := MESI_S;
          answer.keep := true;
        else
          slot.grant := MESI_I;
          answer.keep := false;
        end;
      else
        slot.grant := l1[c][l].state;
      end;
      bank_answer(c, slot.snoop_bank, l, answer);
      slot.snoop := false;
      undefine slot.snoop_op;
      undefine slot.snoop_bank;
      undefine slot.snoop_after;
    end;
  end;
end;

-- snoop and response table of the adapter
procedure adapter_snoop(c : Core; l : Line; b : Bank; op : SnpOp; owner : boolean; ordered : boolean);
begin
  alias slot : adapter[c].slot[l] do
    if !slot.active | slot.req = REQ_WRITEBACK | slot.req = REQ_EVICT then
      deliver_snoop(c, l, b, op);
    elsif ordered & !slot.answered then
      deliver_snoop(c, l, b, op);
    elsif (slot.req = REQ_UPGRADE | (FIX_SHARER_UNIQUE & slot.req = REQ_READ_UNIQUE)) &
          !slot.answered & !owner then
      -- a core in S asks for M with an Upgrade or a ReadUnique, served after this snoop
      deliver_snoop(c, l, b, op);
    else
      assert !slot.snoop "second held snoop";
      slot.snoop := true;
      slot.snoop_op := op;
      slot.snoop_bank := b;
      slot.snoop_after := false;
      if slot.answered then
        resolve_snoop(c, l);
      end;
    end;
  end;
end;

procedure clear_request(c : Core; l : Line);
begin
  undefine adapter[c].slot[l];
  adapter[c].slot[l].active := false;
end;

procedure apply_response(c : Core; l : Line);
begin
  alias slot : adapter[c].slot[l] do
  alias line : l1[c][l] do
    if slot.req = REQ_WRITEBACK then
      assert !slot.with_data & slot.grant = MESI_I "unexpected answer to WriteBack";
      line.writeback := false;
      undefine line.writeback_data;
    elsif slot.req = REQ_EVICT then
      assert !slot.with_data & slot.grant = MESI_I "unexpected answer to Evict";
    elsif slot.with_data then
      if slot.grant != MESI_I then
        assert line.state = MESI_I | slot.req != REQ_READ_SHARED "data for a core holding the line";
        assert slot.req != REQ_READ_SHARED | slot.grant != MESI_M "ReadShared granted M";
        line.state := slot.grant;
        line.data := slot.data;
      end;
    else
      assert slot.req = REQ_UPGRADE "dataless grant to a read";
      if slot.grant = MESI_M then
        assert line.state = MESI_S "Upgrade granted without data to a core without the line";
        line.state := MESI_M;
      else
        assert line.state = slot.grant "lowered Upgrade grant does not match the core";
      end;
    end;
    -- the store that asked for ownership is done at the grant
    if line.state = MESI_M then
      stale(l);
      line.data := true;
    end;
  end;
  end;
end;

-- responses go to the core in request order once both near answers are in
function retirable(c : Core) : boolean;
begin
  if adapter[c].count = 0 then return false; end;
  alias slot : adapter[c].slot[adapter[c].order[0]] do
    return slot.answered & !slot.near[YARD] & !slot.near[HUB] & (!slot.snoop | slot.snoop_after);
  end;
end;

procedure retire(c : Core);
var l : Line; after : boolean; op : SnpOp; b : Bank;
begin
  while retirable(c) do
    l := adapter[c].order[0];
    after := adapter[c].slot[l].snoop;
    if after then
      op := adapter[c].slot[l].snoop_op;
      b := adapter[c].slot[l].snoop_bank;
    end;
    apply_response(c, l);
    clear_request(c, l);
    if adapter[c].count > 1 then
      adapter[c].order[0] := adapter[c].order[1];
    end;
    undefine adapter[c].order[LINES - 1];
    adapter[c].count := adapter[c].count - 1;
    if after then
      deliver_snoop(c, l, b, op);
    end;
  end;
end;

-- bank request service

procedure serve(b : Bank; w : Way; c : Core; r : Req);
var targets : boolean;
begin
  alias way : bank[b].way[w] do
    assert way.valid & way.lock = LOCK_NONE & way.job = JOB_NONE "serve on a busy way";
    if r = REQ_WRITEBACK then
      if way.dir.sharers[c] then
        way.job := JOB_PULL;
        way.job_core := c;
        respond(b, c, way.line, OP_RSP_PULL, MESI_I);
      else
        respond(b, c, way.line, OP_RSP_ACK, MESI_I);
      end;
    elsif r = REQ_EVICT then
      way.dir.sharers[c] := false;
      if no_sharers(way.dir) then way.dir.state := MESI_I; end;
      respond(b, c, way.line, OP_RSP_ACK, MESI_I);
    else
      targets := false;
      for o : Core do
        if o != c & way.dir.sharers[o] then
          if r = REQ_READ_SHARED then
            if owner_state(way.dir.state) then
              send_snoop(b, o, way.line, OP_SNP_DOWNGRADE, true);
              way.wait[o] := true;
              targets := true;
            end;
          else
            send_snoop(b, o, way.line, OP_SNP_INVALIDATE, owner_state(way.dir.state));
            way.wait[o] := true;
            targets := true;
          end;
        end;
      end;
      if targets then
        way.job := JOB_SNOOP;
        way.job_core := c;
        way.job_req := r;
      else
        grant(b, w, c, r);
      end;
    end;
  end;
end;

-- a fence is answered at once unless a near probe of the core for the line is open
procedure start_fences(b : Bank; w : Way; enabled : boolean);
begin
  if enabled then
    for c : Core do
      if probes(c, b) & near_open(c, bank[b].way[w].line) then
        cover "departure: bank fence waits for a near probe" true;
        adapter[c].fence[bank[b].way[w].line].bank[b] := true;
        bank[b].way[w].fence[c] := true;
      end;
    end;
  end;
end;

procedure snoop_sharers(b : Bank; w : Way; op : SnpOp);
begin
  alias way : bank[b].way[w] do
    for c : Core do
      if way.dir.sharers[c] then
        send_snoop(b, c, way.line, op, owner_state(way.dir.state));
        way.wait[c] := true;
      end;
    end;
  end;
end;

function victim_way_ok(b : Bank; w : Way) : boolean;
begin
  alias way : bank[b].way[w] do
    if way.lock != LOCK_NONE | way.job != JOB_NONE then return false; end;
    if way.valid then
      return forall v : Way do bank[b].way[v].valid | bank[b].way[v].lock != LOCK_NONE end;
    end;
    return true;
  end;
end;

function victim_possible(b : Bank) : boolean;
begin
  return exists w : Way do victim_way_ok(b, w) end;
end;

-- locator

function resident(l : Line) : boolean;
begin
  return exists b : Bank do exists w : Way do
    locator.table[b][w].valid & locator.table[b][w].line = l end end;
end;

function in_slot(s : SlotId; l : Line) : boolean;
begin
  return migration[s].phase = MIG_LOCKING &
         (migration[s].line_a = l | (migration[s].known_b & migration[s].valid_b & migration[s].line_b = l));
end;

function migrating(l : Line) : boolean;
begin
  return exists s : SlotId do in_slot(s, l) end;
end;

function transient(l : Line) : boolean;
begin
  return locator.evicting[l] | locator.parity[l] | locator.maint[l] | migrating(l) |
         exists m : Mshr do locator.mshr[m].valid & locator.mshr[m].line = l end;
end;

procedure cancel_migrations(l : Line);
begin
  for s : SlotId do
    if in_slot(s, l) then
      migration[s].cancel := true;
    end;
  end;
end;

-- one write-back credit stays with the locator for parity evictions
function wb_reserve() : 0..1;
begin
  if FIX_WB_RESERVE & PARITY_ERRORS > 0 then return 1; else return 0; end;
end;

function misses(c : Core; l : Line) : boolean;
begin
  return !resident(l) & adapter[c].slot[l].req != REQ_WRITEBACK &
         adapter[c].slot[l].req != REQ_EVICT;
end;

-- the fill bank of a miss, and HUB alone for every other lookup so that it is taken once
function fill_bank_ok(c : Core; l : Line; b : Bank) : boolean;
begin
  if !misses(c, l) then return b = HUB; end;
  return FILL_ANY_BANK | b = static_bank(l);
end;

function can_process(c : Core; l : Line; sb : Bank) : boolean;
begin
  if !fill_bank_ok(c, l, sb) then return false; end;
  for b : Bank do
    for w : Way do
      if locator.table[b][w].valid & locator.table[b][w].line = l then
        return command_space(b);
      end;
    end;
  end;
  if adapter[c].slot[l].req = REQ_WRITEBACK | adapter[c].slot[l].req = REQ_EVICT then
    return true;
  end;
  return (exists m : Mshr do !locator.mshr[m].valid end) &
         (exists f : FillId do locator.fill_free[sb][f] end) &
         command_space(sb) & locator.wb_credits > wb_reserve() & !locator.victim_pending[sb];
end;

procedure process(c : Core; l : Line; sb : Bank);
var m : Command; id : Mshr; f : FillId; found : boolean;
begin
  undefine m;
  for b : Bank do
    for w : Way do
      if locator.table[b][w].valid & locator.table[b][w].line = l then
        m.op := OP_REQ_FWD;
        m.line := l;
        m.core := c;
        m.way := w;
        push_command(b, m);
        return;
      end;
    end;
  end;

  -- a WriteBack or Evict of a line that left the L2 is stale
  if adapter[c].slot[l].req = REQ_WRITEBACK | adapter[c].slot[l].req = REQ_EVICT then
    alias slot : adapter[c].slot[l] do
      assert slot.active & slot.stage = STAGE_FAR & !slot.answered "unexpected stale answer";
      slot.answered := true;
      slot.with_data := false;
      slot.grant := MESI_I;
    end;
    retire(c);
    return;
  end;

  -- miss
  found := false;
  for i : Mshr do
    if !found & !locator.mshr[i].valid then id := i; found := true; end;
  end;
  found := false;
  for i : FillId do
    if !found & locator.fill_free[sb][i] then f := i; found := true; end;
  end;
  alias e : locator.mshr[id] do
    undefine e;
    e.valid := true;
    e.line := l;
    e.bank := sb;
    e.fill := f;
    e.victim_known := false;
    e.victim_done := false;
    e.fill_sent := false;
    e.credit_back := false;
  end;
  locator.fill_free[sb][f] := false;
  locator.wb_credits := locator.wb_credits - 1;
  locator.victim_pending[sb] := true;
  m.op := OP_ALLOCATE;
  m.line := l;
  m.core := c;
  m.mshr := id;
  m.fill := f;
  if adapter[c].slot[l].req = REQ_READ_SHARED then m.grant := MESI_E; else m.grant := MESI_M; end;
  push_command(sb, m);
  assert !read[id].valid "memory read in flight for a free MSHR";
  read[id].valid := true;
  read[id].line := l;
  read[id].bank := sb;
  read[id].fill := f;
end;

-- migration

function slot_holds(s : SlotId; b : Bank; w : Way) : boolean;
begin
  return bank[b].way[w].lock = LOCK_MIGRATION & bank[b].way[w].slot = s;
end;

-- The locator gives an OP_CMD_DONE from a bank and way to a slot that waits for one there before
-- any other command's answer, so no other answer may come from that way while a slot waits.
function answer_pending(b : Bank; w : Way) : boolean;
begin
  return exists s : SlotId do
    migration[s].phase = MIG_CLOSING &
    ((migration[s].pending_x & migration[s].bank_x = b & migration[s].way_x = w) |
     (migration[s].pending_z & other(migration[s].bank_x) = b & migration[s].way_z = w))
  end;
end;

-- the lock data reaches the engine in the step that locks the way
function z_answered(s : SlotId) : boolean;
begin
  return migration[s].answer_b = ANSWER_DATA | migration[s].answer_b = ANSWER_EMPTY;
end;

procedure lock_answer(b : Bank; w : Way; s : SlotId; is_a : boolean);
begin
  alias way : bank[b].way[w] do
  alias slot : migration[s] do
    way.lock := LOCK_MIGRATION;
    way.slot := s;
    if is_a then
      slot.answer_a := ANSWER_DATA;
      slot.holds_a := true;
      slot.dir_a := way.dir;
    elsif way.valid then
      slot.answer_b := ANSWER_DATA;
      slot.holds_b := true;
      slot.line_b := way.line;
      slot.dir_b := way.dir;
      slot.way_z := w;
    else
      slot.answer_b := ANSWER_EMPTY;
      slot.way_z := w;
    end;

    -- probe fences go out once both lines are locked
    if !slot.cancel & slot.answer_a = ANSWER_DATA & z_answered(s) then
      slot.fence_sent := true;
      for l : Line do
        if FIX_MIGRATION_FENCE & near_open(YARD_CORE, l) &
           (l = slot.line_a | (slot.answer_b = ANSWER_DATA & l = slot.line_b)) then
          cover "migration: fence waits for a near probe" true;
          adapter[YARD_CORE].fence[l].engine := true;
          slot.fence_wait[l] := true;
        end;
      end;
    end;
  end;
  end;
end;

procedure free_slot(s : SlotId);
begin
  undefine migration[s];
  migration[s].phase := MIG_IDLE;
  migration[s].holds_a := false;
  migration[s].holds_b := false;
end;

-- bank commands

procedure choose_fill_victim(b : Bank; f : FillId; w : Way);
begin
  alias way : bank[b].way[w] do
  alias fb : bank[b].fill[f] do
    fb.chosen := true;
    fb.way := w;
    assert !victim_report[b].valid "second victim report in flight";
    undefine victim_report[b];
    victim_report[b].valid := true;
    victim_report[b].mshr := fb.mshr;
    victim_report[b].way := w;
    victim_report[b].valid_line := way.valid;
    way.lock := LOCK_VICTIM;
    way.fill := f;
    if way.valid then
      victim_report[b].line := way.line;
      victim_report[b].dirty := way.dir.dirty;
      victim_report[b].owned := way.dir.state = MESI_E | way.dir.state = MESI_M;
      way.job := JOB_EVICT;
      start_fences(b, w, FIX_VICTIM_FENCE);
      snoop_sharers(b, w, OP_SNP_INVALIDATE);
    end;
  end;
  end;
end;

-- the engine sits beside the locator, so the LockVictim answer reaches both in one step
procedure choose_migration_victim(b : Bank; s : SlotId; w : Way);
begin
  bank[b].victim_slot[s] := false;
  locator.victim_pending[b] := false;
  alias slot : migration[s] do
    assert slot.phase = MIG_LOCKING & slot.victim_sent & !slot.known_b "unexpected migration victim";
    slot.known_b := true;
    slot.valid_b := bank[b].way[w].valid;
    if slot.valid_b then
      if exists m : Mshr do locator.mshr[m].valid & locator.mshr[m].line = bank[b].way[w].line end then
        -- a line whose miss is not closed yet is not moved
        slot.cancel := true;
      else
        assert locator.table[b][w].valid & locator.table[b][w].line = bank[b].way[w].line
               "migration victim differs from the locator copy";
      end;
      if FIX_VICTIM_CHECK then
        for other_slot : SlotId do
          if other_slot != s & in_slot(other_slot, bank[b].way[w].line) then
            migration[other_slot].cancel := true;
          end;
        end;
      end;
    end;
  end;
  lock_answer(b, w, s, false);
end;

-- a LockVictim that finds no way to choose cancels its migration instead of waiting
procedure victim_nack(b : Bank; s : SlotId);
begin
  locator.victim_pending[b] := false;
  alias slot : migration[s] do
    assert slot.phase = MIG_LOCKING & slot.victim_sent & !slot.known_b "unexpected migration victim";
    slot.known_b := true;
    slot.valid_b := false;
    slot.answer_b := ANSWER_NACK;
  end;
end;

procedure bank_forward(b : Bank; m : Command; fault : boolean);
begin
  alias way : bank[b].way[m.way] do
    if way.valid & way.line = m.line & way.lock = LOCK_NONE then
      if way.job != JOB_NONE then
        bank[b].waiting[m.core][m.line] := true;
        bank[b].waiting_way[m.core][m.line] := m.way;
      elsif fault then
        parity_budget := parity_budget - 1;
        way.lock := LOCK_PARITY;
        parity_error[b][m.way] := true;
        respond(b, m.core, m.line, OP_RSP_RETRY, MESI_I);
      else
        serve(b, m.way, m.core, adapter[m.core].slot[m.line].req);
      end;
    elsif way.lock = LOCK_VICTIM & bank[b].fill[way.fill].line = m.line then
      cover "miss: forwarded request waits behind an allocation" true;
      alias fb : bank[b].fill[way.fill] do
        cover "forward: next request of the filling core waits" fb.present & fb.core = m.core;
        cover "forward: request of another core waits" fb.present & fb.core != m.core;
      end;
      bank[b].waiting[m.core][m.line] := true;
      bank[b].waiting_way[m.core][m.line] := m.way;
    else
      respond(b, m.core, m.line, OP_RSP_RETRY, MESI_I);
    end;
  end;
end;

-- the fill goes to the requester once both the Allocate and the data are in, with the grant
-- decided at allocation, and the line is installed later
procedure forward_fill(b : Bank; f : FillId);
begin
  alias fb : bank[b].fill[f] do
    assert fb.data_line = fb.line "fill data of another line";
    cover "overlap: fill sent before its victim left" fb.chosen & bank[b].way[fb.way].valid;
    respond_data(b, fb.core, fb.line, fb.grant, fb.data);
  end;
end;

procedure bank_allocate(b : Bank; m : Command);
begin
  alias fb : bank[b].fill[m.fill] do
    assert !fb.allocated "Allocate for a fill buffer in use";
    cover "miss: fill data before its Allocate" fb.present;
    fb.allocated := true;
    fb.line := m.line;
    fb.core := m.core;
    fb.mshr := m.mshr;
    fb.grant := m.grant;
    fb.chosen := false;
  end;
  for w : Way do
    if !bank[b].fill[m.fill].chosen & victim_way_ok(b, w) then
      choose_fill_victim(b, m.fill, w);
    end;
  end;
  if bank[b].fill[m.fill].present then
    forward_fill(b, m.fill);
  end;
end;

procedure bank_lock(b : Bank; m : Command);
begin
  alias way : bank[b].way[m.way] do
    if way.valid & way.line = m.line & way.lock = LOCK_NONE then
      lock_answer(b, m.way, m.slot, true);
    else
      cover "nack: Lock answers Nack" true;
      migration[m.slot].answer_a := ANSWER_NACK;
    end;
  end;
end;

procedure bank_install(b : Bank; m : Command);
begin
  alias way : bank[b].way[m.way] do
  alias slot : migration[m.slot] do
    assert slot_holds(m.slot, b, m.way) "Install into a way the slot does not hold";
    way.valid := true;
    way.line := m.line;
    way.lock := LOCK_NONE;
    undefine way.slot;
    if b != slot.bank_x then
      assert slot.holds_a & m.line = slot.line_a "Install of a line the slot does not hold";
      way.dir := slot.dir_a;
      slot.holds_a := false;
      undefine slot.dir_a;
      slot.pending_z := false;
    else
      assert slot.holds_b & m.line = slot.line_b "Install of a line the slot does not hold";
      way.dir := slot.dir_b;
      slot.holds_b := false;
      undefine slot.dir_b;
      slot.pending_x := false;
    end;
  end;
  end;
end;

procedure bank_release(b : Bank; m : Command);
begin
  alias way : bank[b].way[m.way] do
    assert slot_holds(m.slot, b, m.way) "Release of a way the slot does not hold";
    invalidate_way(b, m.way);
    way.lock := LOCK_NONE;
    undefine way.slot;
    migration[m.slot].pending_x := false;
  end;
end;

procedure bank_unlock(b : Bank; m : Command);
begin
  alias way : bank[b].way[m.way] do
  alias slot : migration[m.slot] do
    assert slot_holds(m.slot, b, m.way) "Unlock of a way the slot does not hold";
    way.lock := LOCK_NONE;
    undefine way.slot;
    if b = slot.bank_x then
      slot.holds_a := false;
      undefine slot.dir_a;
      slot.pending_x := false;
    else
      slot.holds_b := false;
      undefine slot.dir_b;
      slot.pending_z := false;
    end;
  end;
  end;
end;

-- OP_PARITY_EVICT with valid_line = 0 rewrites an empty way in error, and its OP_CMD_DONE needs
-- nothing at the locator
procedure bank_parity_repair(b : Bank; m : Command);
begin
  alias way : bank[b].way[m.way] do
    assert way.lock = LOCK_PARITY & !way.valid & way.job = JOB_NONE
           "parity repair of a way that is not empty and in error";
    assert !answer_pending(b, m.way) "parity repair OP_CMD_DONE ahead of a migration slot's answer";
    cover "repair: an empty way in tag parity error is repaired" true;
    way.lock := LOCK_NONE;
  end;
end;

procedure bank_parity_evict(b : Bank; m : Command);
begin
  alias way : bank[b].way[m.way] do
    assert way.lock = LOCK_PARITY & way.valid & way.line = m.line & way.job = JOB_NONE
           "PARITY_EVICT for a way that is not in error";
    way.job := JOB_PARITY;
    cover "parity: eviction of a line dirty in the L2 alone" way.dir.dirty & no_sharers(way.dir);
    -- A poisoned beat is a value that the line never held. The replaced rule writes it unless an
    -- L1 answer brings data, which bank_answer puts in its place.
    if !FIX_PARITY_WRITEBACK then
      way.dir.data := false;
      way.dir.dirty := true;
    end;
    start_fences(b, m.way, FIX_PARITY_FENCE);
    -- the sharer vector is not trusted, so every core is asked
    for c : Core do
      way.wait[c] := true;
      if FIX_INV_ORDERED then
        respond(b, c, m.line, OP_INV_ORDERED, MESI_I);
      else
        send_snoop(b, c, m.line, OP_SNP_INVALIDATE, false);
      end;
    end;
  end;
end;

-- DONE is raised once memory holds every write-back the operation caused
procedure maint_complete();
begin
  assert maint.stored | memory[maint.line] "maintenance done before memory holds the line";
  undefine maint;
  maint.phase := MAINT_IDLE;
end;

-- The locator has answered OP_MAINT_DONE. The maintenance unit marks every entry of the
-- write-back buffer and waits until the marked entries have reached memory.
procedure maint_finish();
begin
  maint.stored := false;
  if FIX_MAINT_DRAIN then
    maint.phase := MAINT_DRAIN;
    for i : 0..WB_DEPTH-1 do
      maint.drain[i] := buffer[i].valid;
    end;
  else
    maint_complete();
  end;
end;

-- the locator ends the maintenance state with the OP_CMD_DONE
procedure maint_done(l : Line; b : Bank; w : Way; wrote : boolean; removed : boolean);
begin
  assert maint.phase = MAINT_BANK & maint.line = l & locator.maint[l] "unexpected OP_CMD_DONE";
  assert !answer_pending(b, w) "maintenance OP_CMD_DONE ahead of a migration slot's answer";
  locator.maint[l] := false;
  if removed then
    undefine locator.table[b][w];
    locator.table[b][w].valid := false;
  end;
  if !wrote then return_wb_credit(); end;
  maint_finish();
end;

procedure bank_maint(b : Bank; m : Command);
begin
  alias way : bank[b].way[m.way] do
    if !(way.valid & way.line = m.line & way.lock = LOCK_NONE) then
      -- a way locked by a tag parity error is left to its parity eviction
      assert way.lock = LOCK_PARITY "maintenance completes without reaching its line";
      maint_done(m.line, b, m.way, false, false);
    else
      way.job := JOB_MAINT;
      way.maint := m.maint;
      if m.maint = MAINT_INVALIDATE then
        if FIX_MAINT_LOCK then way.lock := LOCK_MAINT; end;
        start_fences(b, m.way, FIX_MAINT_FENCE);
        snoop_sharers(b, m.way, OP_SNP_INVALIDATE);
      elsif FIX_MAINT_OWNER & owner_state(way.dir.state) then
        cover "maint: clean downgrades the owner" true;
        snoop_sharers(b, m.way, OP_SNP_DOWNGRADE);
      end;
    end;
  end;
end;

procedure accept(c : Core; l : Line; r : Req);
begin
  alias slot : adapter[c].slot[l] do
    undefine slot;
    slot.active := true;
    slot.req := r;
    slot.stage := STAGE_NEAR;
    for b : Bank do
      slot.near[b] := probes(c, b);
      slot.probe[b] := probes(c, b);
    end;
    slot.hit := false;
    slot.answered := false;
    slot.snoop := false;
    if !FIX_GIVE_ONCE & r = REQ_WRITEBACK then slot.given := false; end;
  end;
  adapter[c].order[adapter[c].count] := l;
  adapter[c].count := adapter[c].count + 1;
end;

startstate "reset"
var start : Bank;
begin
  for c : Core do
    for l : Line do
      undefine l1[c][l];
      l1[c][l].state := MESI_I;
      l1[c][l].writeback := false;
      l1[c][l].queued := false;
      undefine core_snoop[c][l];
      core_snoop[c][l].valid := false;
      clear_request(c, l);
      adapter[c].fence[l].bank[YARD] := false;
      adapter[c].fence[l].bank[HUB] := false;
      adapter[c].fence[l].engine := false;
      far[c][l] := false;
      for b : Bank do
        undefine response[b][c][l];
        response[b][c][l].count := 0;
        undefine snoop[b][c][l];
        snoop[b][c][l].valid := false;
      end;
    end;
    undefine adapter[c].order;
    adapter[c].count := 0;
  end;

  for l : Line do
    memory[l] := true;
    undefine locator.queue[l];
    locator.queue[l].count := 0;
    locator.evicting[l] := false;
    locator.parity[l] := false;
    locator.maint[l] := false;
  end;

  for b : Bank do
    undefine command[b];
    command[b].count := 0;
    undefine victim_report[b];
    victim_report[b].valid := false;
    locator.victim_pending[b] := false;
    for w : Way do
      parity_error[b][w] := false;
      locator.parity_pending[b][w] := false;
      locator.repair_pending[b][w] := false;
      undefine locator.table[b][w];
      locator.table[b][w].valid := false;
      undefine bank[b].way[w];
      bank[b].way[w].valid := false;
      bank[b].way[w].lock := LOCK_NONE;
      bank[b].way[w].job := JOB_NONE;
      for c : Core do
        bank[b].way[w].wait[c] := false;
        bank[b].way[w].fence[c] := false;
      end;
    end;
    for f : FillId do
      locator.fill_free[b][f] := true;
      undefine fill_data[b][f];
      fill_data[b][f].valid := false;
      undefine bank[b].fill[f];
      bank[b].fill[f].allocated := false;
      bank[b].fill[f].present := false;
    end;
    for s : SlotId do
      bank[b].victim_slot[s] := false;
    end;
    for c : Core do
      for l : Line do
        bank[b].waiting[c][l] := false;
      end;
    end;
    undefine bank[b].waiting_way;
  end;

  for m : Mshr do
    undefine locator.mshr[m];
    locator.mshr[m].valid := false;
    undefine victim_done[m];
    victim_done[m].valid := false;
    undefine read[m];
    read[m].valid := false;
  end;
  locator.wb_credits := WB_DEPTH;
  parity_budget := PARITY_ERRORS;
  migration_budget := MIGRATIONS;
  request_budget := REQUESTS;
  maint_budget := MAINTS;
  undefine maint;
  maint.phase := MAINT_IDLE;

  for i : 0..WB_DEPTH-1 do
    undefine buffer[i];
    buffer[i].valid := false;
  end;

  for s : SlotId do
    free_slot(s);
  end;

  -- optionally start with every line resident in its static bank
  if PRELOAD then
    for l : Line do
      start := static_bank(l);
      if l = 0 & LINE0_START_IN_YARD then start := YARD; end;
      alias way : bank[start].way[0] do
      if !way.valid then
        way.valid := true;
        way.line := l;
        way.dir.state := MESI_I;
        for c : Core do way.dir.sharers[c] := false; end;
        way.dir.dirty := false;
        way.dir.data := true;
        locator.table[start][0].valid := true;
        locator.table[start][0].line := l;
      end;
      end;
    end;
  end;
end;

-- cores and adapters

ruleset c : Core; l : Line do

  rule "core writes an exclusive line"
    l1[c][l].state = MESI_E & writer(c)
  ==>
  begin
    stale(l);
    l1[c][l].state := MESI_M;
    l1[c][l].data := true;
  end;

  ruleset r : Req do
    rule "core sends a request"
      !adapter[c].slot[l].active & adapter[c].count < open_limit(c) & !l1[c][l].queued &
      (writer(c) | r = REQ_READ_SHARED | r = REQ_EVICT) & (REQUESTS = 0 | request_budget > 0) &
      (c != CORES - 1 | l < LAST_CORE_LINES) &
      ((l1[c][l].state = MESI_I & (r = REQ_READ_SHARED | r = REQ_READ_UNIQUE)) |
       (l1[c][l].state = MESI_S & (r = REQ_UPGRADE | r = REQ_READ_UNIQUE | r = REQ_EVICT)) |
       (l1[c][l].state = MESI_E & r = REQ_EVICT) |
       (l1[c][l].state = MESI_M & r = REQ_WRITEBACK))
    ==>
    begin
      if REQUESTS > 0 then
        request_budget := request_budget - 1;
      end;
      if r = REQ_WRITEBACK then
        l1[c][l].writeback := true;
        l1[c][l].writeback_data := l1[c][l].data;
      end;
      if r = REQ_WRITEBACK | r = REQ_EVICT then
        l1[c][l].state := MESI_I;
        undefine l1[c][l].data;
      end;
      if r = REQ_WRITEBACK & CORE_WAITS then
        l1[c][l].queued := true;
      else
        accept(c, l, r);
      end;
    end;
  end;

  rule "adapter accepts a WriteBack"
    l1[c][l].queued & !adapter[c].slot[l].active & adapter[c].count < open_limit(c)
  ==>
  begin
    l1[c][l].queued := false;
    accept(c, l, REQ_WRITEBACK);
  end;

  rule "core answers a snoop"
    core_snoop[c][l].valid
  ==>
  var answer : SnoopAnswer; op : SnpOp; b : Bank; strip : boolean;
  begin
    op := core_snoop[c][l].op;
    b := core_snoop[c][l].bank;
    strip := false;
    if !FIX_GIVE_ONCE then strip := core_snoop[c][l].strip; end;
    undefine core_snoop[c][l];
    core_snoop[c][l].valid := false;
    l1_snoop(c, l, op, answer);
    strip_answer(strip, answer);
    bank_answer(c, b, l, answer);
  end;

  ruleset b : Bank do
    rule "adapter takes a response"
      response[b][c][l].count > 0
    ==>
    var m : Response;
    begin
      m := response[b][c][l].entry[0];
      response[b][c][l].entry[0] := response[b][c][l].entry[1];
      undefine response[b][c][l].entry[1];
      response[b][c][l].count := response[b][c][l].count - 1;
      alias slot : adapter[c].slot[l] do
        if m.op = OP_INV_ORDERED then
          cover "parity: ordered Invalidate meets an unanswered request" slot.active & !slot.answered;
          adapter_snoop(c, l, b, OP_SNP_INVALIDATE, false, true);
        elsif m.op = OP_RSP_RETRY then
          assert slot.active & slot.stage = STAGE_FAR & !slot.answered & !far[c][l] "unexpected Retry";
          far[c][l] := true;
        elsif m.op = OP_RSP_PULL then
          assert slot.active & slot.req = REQ_WRITEBACK & !slot.answered "unexpected Pull";
          if slot.near[b] then
            assert !slot.hit "two near probes hit";
            slot.near[b] := false;
            slot.hit := true;
          end;
          assert !isundefined(l1[c][l].writeback_data) "Pull after the WriteBack data went to a snoop";
          bank_writeback_data(c, b, l, l1[c][l].writeback_data);
          -- pulled data is gone, so an ordered Invalidate before the Ack gets no data
          if FIX_PULLED_DATA then
            undefine l1[c][l].writeback_data;
          end;
        else
          assert slot.active & !slot.answered "unexpected response";
          if slot.near[b] then
            assert !slot.hit "two near probes hit";
            slot.near[b] := false;
            slot.hit := true;
          else
            assert slot.stage = STAGE_FAR | (slot.req = REQ_WRITEBACK & slot.hit)
                   "response to a request that is not with the locator";
          end;
          slot.answered := true;
          slot.with_data := (m.op = OP_RSP_DATA);
          slot.grant := m.grant;
          if m.op = OP_RSP_DATA then slot.data := m.data; end;
          if slot.snoop then
            resolve_snoop(c, l);
          end;
        end;
      end;
      retire(c);
    end;

    rule "adapter takes a snoop"
      snoop[b][c][l].valid
    ==>
    var op : SnpOp; owner : boolean;
    begin
      op := snoop[b][c][l].op;
      owner := snoop[b][c][l].owner;
      undefine snoop[b][c][l];
      snoop[b][c][l].valid := false;
      adapter_snoop(c, l, b, op, owner, false);
      retire(c);
    end;

    rule "adapter answers a bank fence"
      adapter[c].fence[l].bank[b] & !near_open(c, l)
    ==>
    var found : boolean;
    begin
      adapter[c].fence[l].bank[b] := false;
      found := false;
      for w : Way do
        if bank[b].way[w].valid & bank[b].way[w].line = l & bank[b].way[w].fence[c] then
          bank[b].way[w].fence[c] := false;
          found := true;
        end;
      end;
      assert found "unexpected fence answer";
    end;
  end;

  rule "adapter answers an engine fence"
    adapter[c].fence[l].engine & !near_open(c, l)
  ==>
  var found : boolean;
  begin
    adapter[c].fence[l].engine := false;
    found := false;
    for s : SlotId do
      if migration[s].phase = MIG_LOCKING & migration[s].fence_wait[l] then
        migration[s].fence_wait[l] := false;
        found := true;
      end;
    end;
    assert found "unexpected fence answer";
  end;

end;

-- banks

ruleset b : Bank; c : Core; l : Line do

  ruleset fault : boolean do
    rule "bank takes a near probe"
      adapter[c].slot[l].active & adapter[c].slot[l].probe[b] & (!fault | VALID_FAULTS & parity_budget > 0) &
      (forall w : Way do !(bank[b].way[w].valid & bank[b].way[w].line = l &
                          bank[b].way[w].lock = LOCK_NONE & bank[b].way[w].job != JOB_NONE) end)
    ==>
    var hit : boolean;
    begin
      alias slot : adapter[c].slot[l] do
        slot.probe[b] := false;
        hit := false;
        for w : Way do
          if bank[b].way[w].valid & bank[b].way[w].line = l & bank[b].way[w].lock = LOCK_NONE then
            if fault then
              parity_budget := parity_budget - 1;
              bank[b].way[w].lock := LOCK_PARITY;
              parity_error[b][w] := true;
            else
              hit := true;
              serve(b, w, c, slot.req);
            end;
          end;
        end;

        -- a Miss reaches the adapter in the same step
        if !hit then
          slot.near[b] := false;
          if !slot.near[other(b)] & !slot.hit then
            slot.stage := STAGE_FAR;
            far[c][l] := true;
          end;
        end;
      end;
      retire(c);
    end;
  end;

  rule "bank serves a held forwarded request"
    bank[b].waiting[c][l] &
    !(bank[b].way[bank[b].waiting_way[c][l]].valid &
      bank[b].way[bank[b].waiting_way[c][l]].line = l &
      bank[b].way[bank[b].waiting_way[c][l]].lock = LOCK_NONE &
      bank[b].way[bank[b].waiting_way[c][l]].job != JOB_NONE) &
    !(bank[b].way[bank[b].waiting_way[c][l]].lock = LOCK_VICTIM &
      bank[b].fill[bank[b].way[bank[b].waiting_way[c][l]].fill].line = l)
  ==>
  var w : Way;
  begin
    w := bank[b].waiting_way[c][l];
    bank[b].waiting[c][l] := false;
    undefine bank[b].waiting_way[c][l];
    if bank[b].way[w].valid & bank[b].way[w].line = l & bank[b].way[w].lock = LOCK_NONE then
      serve(b, w, c, adapter[c].slot[l].req);
    else
      respond(b, c, l, OP_RSP_RETRY, MESI_I);
    end;
  end;

end;

ruleset b : Bank do

  ruleset fault : boolean do
    rule "bank takes a command"
      command[b].count > 0 & (!fault | VALID_FAULTS & parity_budget > 0) &
      (!fault | command[b].entry[0].op = OP_REQ_FWD) &
      ((command[b].entry[0].op != OP_LOCK & command[b].entry[0].op != OP_MAINT_WAY) |
       bank[b].way[command[b].entry[0].way].job = JOB_NONE) &
      -- like a forwarded request, a maintenance operation waits behind the allocation of its line
      !(command[b].entry[0].op = OP_MAINT_WAY &
        bank[b].way[command[b].entry[0].way].lock = LOCK_VICTIM &
        bank[b].fill[bank[b].way[command[b].entry[0].way].fill].line = command[b].entry[0].line) &
      ((command[b].entry[0].op != OP_ALLOCATE & command[b].entry[0].op != OP_LOCK_VICTIM) |
       FIX_PARK | victim_possible(b))
    ==>
    var m : Command;
    begin
      m := command[b].entry[0];
      pop_command(b);
      if m.op = OP_REQ_FWD then
        bank_forward(b, m, fault);
      elsif m.op = OP_ALLOCATE then
        bank_allocate(b, m);
      elsif m.op = OP_LOCK then
        bank_lock(b, m);
      elsif m.op = OP_LOCK_VICTIM then
        if FIX_VICTIM_NACK & !victim_possible(b) then
          cover "slots: LockVictim answers Nack" true;
          cover "busy: LockVictim finds the only way busy" SLOTS = 1;
          victim_nack(b, m.slot);
        else
          bank[b].victim_slot[m.slot] := true;
          for w : Way do
            if bank[b].victim_slot[m.slot] & victim_way_ok(b, w) then
              choose_migration_victim(b, m.slot, w);
            end;
          end;
        end;
      elsif m.op = OP_MAINT_WAY then
        bank_maint(b, m);
      elsif m.op = OP_INSTALL then
        bank_install(b, m);
      elsif m.op = OP_RELEASE then
        bank_release(b, m);
      elsif m.op = OP_UNLOCK then
        bank_unlock(b, m);
      elsif m.op = OP_PARITY_REPAIR then
        bank_parity_repair(b, m);
      else
        bank_parity_evict(b, m);
      end;
    end;
  end;

  ruleset f : FillId; w : Way do
    rule "bank chooses a fill victim"
      bank[b].fill[f].allocated & !bank[b].fill[f].chosen & victim_way_ok(b, w)
    ==>
    begin
      choose_fill_victim(b, f, w);
    end;
  end;

  ruleset s : SlotId; w : Way do
    rule "bank chooses a migration victim"
      bank[b].victim_slot[s] & victim_way_ok(b, w)
    ==>
    begin
      choose_migration_victim(b, s, w);
    end;
  end;

  ruleset w : Way do
    rule "bank finishes an eviction"
      (bank[b].way[w].job = JOB_EVICT | bank[b].way[w].job = JOB_PARITY) & job_done(b, w)
    ==>
    var l : Line;
    begin
      alias way : bank[b].way[w] do
        l := way.line;
        if way.job = JOB_PARITY then
          assert !answer_pending(b, w) "parity OP_CMD_DONE ahead of a migration slot's answer";
          -- An L1 answer with data has set the dirty bit. A clean line is not written, and its
          -- OP_CMD_DONE with dirty = 0 returns the write-back credit.
          cover "parity: eviction writes nothing" !way.dir.dirty;
          cover "parity: eviction writes dirty data" way.dir.dirty;
          if way.dir.dirty then
            -- the write-back and its acknowledgment are one step
            memory_write(l, way.dir.data);
          else
            return_wb_credit();
          end;
          assert memory_current(l) "parity eviction leaves memory without the last write";
          locator.parity[l] := false;
          undefine locator.table[b][w];
          locator.table[b][w].valid := false;
          way.lock := LOCK_NONE;
        else
          cover "overlap: victim evicted after the fill was sent" bank[b].fill[way.fill].present;
          assert !victim_done[bank[b].fill[way.fill].mshr].valid "second VictimDone";
          victim_done[bank[b].fill[way.fill].mshr].valid := true;
          victim_done[bank[b].fill[way.fill].mshr].dirty := way.dir.dirty;
          if way.dir.dirty then
            memory_write(l, way.dir.data);
          end;
        end;
        invalidate_way(b, w);
        clear_way_job(b, w);
      end;
    end;
  end;

  ruleset w : Way do
    rule "bank finishes a maintenance operation"
      bank[b].way[w].job = JOB_MAINT & job_done(b, w)
    ==>
    var l : Line; wrote : boolean; removed : boolean;
    begin
      alias way : bank[b].way[w] do
        l := way.line;
        wrote := way.dir.dirty;
        -- the write-back and its acknowledgment are one step
        if wrote then memory_write(l, way.dir.data); end;
        assert memory_current(l) "maintenance leaves memory without the last write";
        removed := (way.maint = MAINT_INVALIDATE);
        if removed then
          cover "maint: invalidate removes a line" true;
          invalidate_way(b, w);
          way.lock := LOCK_NONE;
        else
          way.dir.dirty := false;
        end;
        undefine way.maint;
        clear_way_job(b, w);
        maint_done(l, b, w, wrote, removed);
      end;
    end;
  end;

  ruleset f : FillId do
    rule "bank takes fill data"
      fill_data[b][f].valid
    ==>
    begin
      assert !bank[b].fill[f].present "fill data for a full fill buffer";
      bank[b].fill[f].present := true;
      bank[b].fill[f].data_line := fill_data[b][f].line;
      bank[b].fill[f].data := fill_data[b][f].data;
      undefine fill_data[b][f];
      fill_data[b][f].valid := false;
      if bank[b].fill[f].allocated then
        forward_fill(b, f);
      end;
    end;

    rule "bank installs a fill"
      bank[b].fill[f].allocated & bank[b].fill[f].chosen & bank[b].fill[f].present &
      !bank[b].way[bank[b].fill[f].way].valid & bank[b].way[bank[b].fill[f].way].job = JOB_NONE
    ==>
    begin
      alias fb : bank[b].fill[f] do
      alias way : bank[b].way[fb.way] do
        assert way.lock = LOCK_VICTIM & way.fill = f "install into a way not allocated to the fill";
        cover "forward: install after the request retired" !adapter[fb.core].slot[fb.line].active;
        way.valid := true;
        way.line := fb.line;
        way.lock := LOCK_NONE;
        undefine way.fill;
        undefine way.dir;
        way.dir.dirty := false;
        way.dir.data := fb.data;
        for o : Core do way.dir.sharers[o] := (o = fb.core); end;
        way.dir.state := fb.grant;
        undefine fb;
        fb.allocated := false;
        fb.present := false;
        if FIX_FILL_ID then
          locator.fill_free[b][f] := true;
        end;
      end;
      end;
    end;
  end;

end;

-- maintenance at the locator

function can_maint(l : Line) : boolean;
begin
  for b : Bank do
    for w : Way do
      if locator.table[b][w].valid & locator.table[b][w].line = l then
        return command_space(b) & locator.wb_credits > wb_reserve() &
               (!FIX_MAINT_WAIT | !locator.victim_pending[b]);
      end;
    end;
  end;
  return true;
end;

procedure maint_process(l : Line);
var m : Command;
begin
  assert maint.phase = MAINT_QUEUED | maint.phase = MAINT_SENT "unexpected maintenance request";
  for b : Bank do
    for w : Way do
      if locator.table[b][w].valid & locator.table[b][w].line = l then
        locator.maint[l] := true;
        locator.wb_credits := locator.wb_credits - 1;
        undefine m;
        m.op := OP_MAINT_WAY;
        m.line := l;
        m.way := w;
        m.maint := maint.kind;
        cover "cancel: maintenance follows an unanswered migration command" answer_pending(b, w);
        push_command(b, m);
        maint.phase := MAINT_BANK;
        return;
      end;
    end;
  end;
  -- a line that no bank holds completes with no effect at the locator
  for i : 0..WB_DEPTH-1 do
    if buffer[i].valid & buffer[i].line = l then
      cover "drain: an operation finds its line only in the write-back buffer" true;
    end;
  end;
  maint_finish();
end;

-- locator

ruleset c : Core; l : Line do

  rule "locator queues a request behind a transient line"
    far[c][l] & (transient(l) | locator.queue[l].count > 0)
  ==>
  begin
    far[c][l] := false;
    if migrating(l) then
      cover "migration: demand request cancels a migration" true;
    end;
    cancel_migrations(l);
    assert locator.queue[l].count <= CORES "conflict queue overflow";
    locator.queue[l].core[locator.queue[l].count] := c;
    locator.queue[l].count := locator.queue[l].count + 1;
  end;

  ruleset sb : Bank do
    rule "locator looks up a request"
      far[c][l] & !transient(l) & locator.queue[l].count = 0 & can_process(c, l, sb)
    ==>
    begin
      far[c][l] := false;
      process(c, l, sb);
    end;
  end;

end;

ruleset l : Line; sb : Bank do
  rule "locator replays the conflict queue"
    locator.queue[l].count > 0 & !transient(l) &
    (locator.queue[l].core[0] = CORES | can_process(locator.queue[l].core[0], l, sb)) &
    (locator.queue[l].core[0] != CORES | (can_maint(l) & sb = HUB))
  ==>
  var c : Requester;
  begin
    c := locator.queue[l].core[0];
    for i : 0..CORES-1 do
      if i + 1 < locator.queue[l].count then
        locator.queue[l].core[i] := locator.queue[l].core[i + 1];
      end;
    end;
    undefine locator.queue[l].core[locator.queue[l].count - 1];
    locator.queue[l].count := locator.queue[l].count - 1;
    if c = CORES then
      maint_process(l);
    else
      process(c, l, sb);
    end;
  end;
end;

ruleset b : Bank do
  rule "locator takes a victim report"
    victim_report[b].valid
  ==>
  var r : VictimReport;
  begin
    r := victim_report[b];
    undefine victim_report[b];
    victim_report[b].valid := false;
    locator.victim_pending[b] := false;
    alias e : locator.mshr[r.mshr] do
      assert e.valid & e.bank = b & !e.victim_known "unexpected victim report";
      e.victim_known := true;
      e.way := r.way;
      e.victim_valid := r.valid_line;
      if !r.valid_line then
        e.victim_done := true;
        e.credit_back := true;
        return_wb_credit();
      else
        e.victim_line := r.line;
        assert locator.table[b][r.way].valid & locator.table[b][r.way].line = r.line
               "victim differs from the locator copy";
        locator.evicting[r.line] := true;
        if FIX_VICTIM_CHECK then
          if migrating(r.line) then
            cover "victim: fill victim cancels a migration" true;
            cover "victim: sent fill's victim cancels a migration" bank[b].fill[e.fill].present;
          end;
          cancel_migrations(r.line);
        end;
        -- A clean victim with no E or M owner can produce no write-back, so its credit returns
        -- now. The replaced rule also returns it for a clean victim that an L1 owns.
        cover "buffer: clean victim returns its credit with the report" !r.dirty & !r.owned;
        cover "buffer: clean victim owned by an L1 keeps its credit" !r.dirty & r.owned;
        if !r.dirty & (!r.owned | !FIX_WB_CREDIT) then
          e.credit_back := true;
          return_wb_credit();
        end;
      end;
    end;
  end;

  ruleset w : Way do
    -- the report follows the bank's earlier victim reports, and an error on a way that a fill has
    -- just written waits until the MSHR has written the locator copy
    rule "locator takes a parity error"
      parity_error[b][w] & !victim_report[b].valid &
      !(exists m : Mshr do victim_done[m].valid & locator.mshr[m].valid & locator.mshr[m].bank = b end) &
      (!FIX_PARITY_WAIT | locator.table[b][w].valid | EMPTY_FAULTS) &
      !(FIX_PARITY_WAIT & exists m : Mshr do locator.mshr[m].valid & locator.mshr[m].bank = b &
                           locator.mshr[m].victim_known & locator.mshr[m].way = w end)
    ==>
    begin
      parity_error[b][w] := false;
      if locator.table[b][w].valid then
        locator.parity[locator.table[b][w].line] := true;
        locator.parity_pending[b][w] := true;
        cancel_migrations(locator.table[b][w].line);
      else
        assert EMPTY_FAULTS "parity error on a way the locator holds empty";
        -- the rule that the repair replaced drops the report
        locator.repair_pending[b][w] := FIX_PARITY_REPAIR;
      end;
    end;

    rule "locator sends a parity repair"
      locator.repair_pending[b][w] & command_space(b)
    ==>
    var m : Command;
    begin
      locator.repair_pending[b][w] := false;
      undefine m;
      m.op := OP_PARITY_REPAIR;
      m.way := w;
      push_command(b, m);
    end;

    rule "a tag fault strikes an empty way"
      EMPTY_FAULTS & parity_budget > 0 & !bank[b].way[w].valid &
      bank[b].way[w].lock = LOCK_NONE & bank[b].way[w].job = JOB_NONE
    ==>
    begin
      parity_budget := parity_budget - 1;
      bank[b].way[w].lock := LOCK_PARITY;
      parity_error[b][w] := true;
    end;

    rule "locator sends a parity eviction"
      locator.parity_pending[b][w] & !migrating(locator.table[b][w].line) &
      command_space(b) & locator.wb_credits > 0
    ==>
    var m : Command;
    begin
      locator.parity_pending[b][w] := false;
      locator.wb_credits := locator.wb_credits - 1;
      undefine m;
      m.op := OP_PARITY_EVICT;
      m.line := locator.table[b][w].line;
      m.way := w;
      push_command(b, m);
    end;
  end;
end;

ruleset m : Mshr do
  rule "locator takes VictimDone"
    victim_done[m].valid & locator.mshr[m].valid & locator.mshr[m].victim_known
  ==>
  begin
    alias e : locator.mshr[m] do
      assert e.victim_valid & !e.victim_done "unexpected VictimDone";
      e.victim_done := true;
      locator.evicting[e.victim_line] := false;
      undefine locator.table[e.bank][e.way];
      locator.table[e.bank][e.way].valid := false;
      assert !(victim_done[m].dirty & e.credit_back) "write-back of a victim whose credit returned";
      if !victim_done[m].dirty & !e.credit_back then
        e.credit_back := true;
        return_wb_credit();
      end;
    end;
    undefine victim_done[m];
    victim_done[m].valid := false;
  end;

  rule "locator frees an MSHR"
    locator.mshr[m].valid & locator.mshr[m].victim_known & locator.mshr[m].victim_done &
    locator.mshr[m].fill_sent
  ==>
  begin
    alias e : locator.mshr[m] do
      locator.table[e.bank][e.way].valid := true;
      locator.table[e.bank][e.way].line := e.line;
      if !FIX_FILL_ID then
        locator.fill_free[e.bank][e.fill] := true;
      end;
    end;
    undefine locator.mshr[m];
    locator.mshr[m].valid := false;
  end;

  rule "memory serves a read"
    read[m].valid
  ==>
  var data : Value;
  begin
    alias rd : read[m] do
      data := memory[rd.line];
      for i : 0..WB_DEPTH-1 do
        if buffer[i].valid & buffer[i].line = rd.line then
          cover "buffer: read served from the write-back buffer" true;
          data := buffer[i].data;
        end;
      end;
      assert !fill_data[rd.bank][rd.fill].valid "fill data for a busy fill id";
      fill_data[rd.bank][rd.fill].valid := true;
      fill_data[rd.bank][rd.fill].line := rd.line;
      fill_data[rd.bank][rd.fill].data := data;
    end;
    -- FillSent travels on a sideband and may arrive before the data
    locator.mshr[m].fill_sent := true;
    undefine read[m];
    read[m].valid := false;
  end;
end;

ruleset i : 0..WB_DEPTH-1 do
  rule "memory drains the write-back buffer"
    buffer[i].valid
  ==>
  begin
    memory[buffer[i].line] := buffer[i].data;
    undefine buffer[i];
    buffer[i].valid := false;
    return_wb_credit();
    if maint.phase = MAINT_DRAIN then maint.drain[i] := false; end;
  end;
end;

-- maintenance unit, one operation at a time

ruleset l : Line; k : Maint do
  rule "maintenance unit sends an operation"
    maint_budget > 0 & maint.phase = MAINT_IDLE
  ==>
  begin
    maint_budget := maint_budget - 1;
    maint.phase := MAINT_SENT;
    maint.line := l;
    maint.kind := k;
  end;
end;

rule "locator queues a maintenance operation"
  maint.phase = MAINT_SENT & (transient(maint.line) | locator.queue[maint.line].count > 0)
==>
begin
  if migrating(maint.line) then
    cover "cancel: maintenance cancels a migration" true;
  end;
  cancel_migrations(maint.line);
  assert locator.queue[maint.line].count <= CORES "conflict queue overflow";
  locator.queue[maint.line].core[locator.queue[maint.line].count] := CORES;
  locator.queue[maint.line].count := locator.queue[maint.line].count + 1;
  maint.phase := MAINT_QUEUED;
end;

rule "locator looks up a maintenance operation"
  maint.phase = MAINT_SENT & !transient(maint.line) & locator.queue[maint.line].count = 0 &
  can_maint(maint.line)
==>
begin
  maint_process(maint.line);
end;

rule "maintenance unit raises DONE"
  maint.phase = MAINT_DRAIN & (forall i : 0..WB_DEPTH-1 do !maint.drain[i] end)
==>
begin
  maint_complete();
end;

-- migration engine

function can_lock(s : SlotId) : boolean;
begin
  return migration[s].phase = MIG_LOCKING & !migration[s].cancel & !migration[s].lock_sent &
         (!FIX_VICTIM_CHECK | !locator.victim_pending[migration[s].bank_x]) &
         command_space(migration[s].bank_x);
end;

function can_lock_victim(s : SlotId) : boolean;
begin
  return migration[s].phase = MIG_LOCKING & !migration[s].cancel & !migration[s].victim_sent &
         migration[s].answer_a != ANSWER_NACK &
         !locator.victim_pending[other(migration[s].bank_x)] &
         command_space(other(migration[s].bank_x));
end;

procedure send_lock(s : SlotId);
var m : Command;
begin
  undefine m;
  m.op := OP_LOCK;
  m.line := migration[s].line_a;
  m.way := migration[s].way_x;
  m.slot := s;
  push_command(migration[s].bank_x, m);
  migration[s].lock_sent := true;
end;

procedure send_lock_victim(s : SlotId);
var m : Command;
begin
  undefine m;
  m.op := OP_LOCK_VICTIM;
  m.slot := s;
  push_command(other(migration[s].bank_x), m);
  locator.victim_pending[other(migration[s].bank_x)] := true;
  migration[s].victim_sent := true;
end;

-- a candidate is a hint that may be stale by the time the locator looks it up
ruleset s : SlotId; b : Bank; w : Way; l : Line do
  rule "engine takes a candidate"
    migration_budget > 0 & migration[s].phase = MIG_IDLE &
    (forall t : SlotId do t >= s | migration[t].phase != MIG_IDLE end)
  ==>
  begin
    migration_budget := migration_budget - 1;
    alias slot : migration[s] do
      undefine slot;
      slot.phase := MIG_START;
      slot.line_a := l;
      slot.bank_x := b;
      slot.way_x := w;
      slot.holds_a := false;
      slot.holds_b := false;
    end;
  end;
end;

ruleset s : SlotId do
  rule "locator starts a migration"
    migration[s].phase = MIG_START
  ==>
  begin
    alias slot : migration[s] do
      if !(locator.table[slot.bank_x][slot.way_x].valid &
           locator.table[slot.bank_x][slot.way_x].line = slot.line_a) |
         transient(slot.line_a) | locator.queue[slot.line_a].count > 0 then
        cover "migration: locator refuses a start" true;
        free_slot(s);
      else
        slot.phase := MIG_LOCKING;
        slot.lock_sent := false;
        slot.victim_sent := false;
        slot.answer_a := ANSWER_NONE;
        slot.answer_b := ANSWER_NONE;
        slot.known_b := false;
        slot.holds_a := false;
        slot.holds_b := false;
        slot.fence_sent := false;
        for l : Line do slot.fence_wait[l] := false; end;
        slot.cancel := false;
        slot.pending_x := false;
        slot.pending_z := false;
      end;
    end;
  end;
end;

ruleset s : SlotId do

  rule "locator sends Lock"
    can_lock(s)
  ==>
  begin
    send_lock(s);
  end;

  rule "locator sends LockVictim"
    can_lock_victim(s)
  ==>
  begin
    send_lock_victim(s);
  end;

  rule "locator commits a migration"
    migration[s].phase = MIG_LOCKING & !migration[s].cancel & migration[s].fence_sent &
    migration[s].known_b & migration[s].answer_b != ANSWER_NACK & (forall l : Line do !migration[s].fence_wait[l] end) &
    command_space(YARD) & command_space(HUB)
  ==>
  var m : Command; x : Bank; z : Bank;
  begin
    alias slot : migration[s] do
      x := slot.bank_x;
      z := other(x);
      undefine m;
      m.op := OP_INSTALL;
      m.line := slot.line_a;
      m.way := slot.way_z;
      m.slot := s;
      push_command(z, m);
      slot.pending_z := true;
      locator.table[z][slot.way_z].valid := true;
      locator.table[z][slot.way_z].line := slot.line_a;
      if slot.answer_b = ANSWER_DATA then
        cover "spill: a hub line spills to the yard slot" z = HUB;
        m.line := slot.line_b;
        m.way := slot.way_x;
        push_command(x, m);
        slot.pending_x := true;
        locator.table[x][slot.way_x].line := slot.line_b;
      else
        cover "move: move into an empty way" true;
        if FIX_RELEASE then
          m.op := OP_RELEASE;
          m.way := slot.way_x;
          undefine m.line;
          push_command(x, m);
          slot.pending_x := true;
        end;
        undefine locator.table[x][slot.way_x];
        locator.table[x][slot.way_x].valid := false;
      end;
      slot.phase := MIG_CLOSING;
    end;
  end;

  rule "engine abandons a migration"
    migration[s].phase = MIG_LOCKING &
    (migration[s].cancel | migration[s].answer_a = ANSWER_NACK |
     migration[s].answer_b = ANSWER_NACK) &
    (!migration[s].lock_sent | migration[s].answer_a != ANSWER_NONE) &
    (!migration[s].victim_sent | migration[s].known_b) &
    (forall l : Line do !migration[s].fence_wait[l] end) &
    (migration[s].answer_a != ANSWER_DATA | command_space(migration[s].bank_x)) &
    (!z_answered(s) | command_space(other(migration[s].bank_x)))
  ==>
  var m : Command;
  begin
    alias slot : migration[s] do
      undefine m;
      m.op := OP_UNLOCK;
      m.slot := s;
      cover "unlock: a cancelled migration unlocks both lines" slot.answer_a = ANSWER_DATA & z_answered(s);
      if slot.answer_a = ANSWER_DATA then
        m.way := slot.way_x;
        push_command(slot.bank_x, m);
        slot.pending_x := true;
      end;
      if z_answered(s) then
        m.way := slot.way_z;
        push_command(other(slot.bank_x), m);
        slot.pending_z := true;
      end;
      slot.phase := MIG_CLOSING;
    end;
  end;

  rule "engine frees a slot"
    migration[s].phase = MIG_CLOSING & !migration[s].pending_x & !migration[s].pending_z
  ==>
  begin
    free_slot(s);
  end;

end;

-- properties

function quiet() : boolean;
begin
  return (forall c : Core do forall l : Line do
            !adapter[c].slot[l].active & !l1[c][l].queued & !core_snoop[c][l].valid end end) &
         (forall m : Mshr do !locator.mshr[m].valid end) &
         (forall s : SlotId do migration[s].phase = MIG_IDLE end) & maint.phase = MAINT_IDLE &
         (forall b : Bank do forall w : Way do bank[b].way[w].lock = LOCK_NONE end end);
end;

-- keeps the deadlock check quiet once a bounded run has used up its requests
rule "system is idle"
  quiet()
==>
begin
end;

function copies(l : Line) : 0..4;
var n : 0..4;
begin
  n := 0;
  for b : Bank do
    for w : Way do
      if bank[b].way[w].valid & bank[b].way[w].line = l & bank[b].way[w].lock != LOCK_MIGRATION then
        n := n + 1;
      end;
    end;
    for f : FillId do
      if bank[b].fill[f].allocated & bank[b].fill[f].line = l then n := n + 1; end;
    end;
  end;
  for s : SlotId do
    if migration[s].holds_a & migration[s].line_a = l then n := n + 1; end;
    if migration[s].holds_b & migration[s].line_b = l then n := n + 1; end;
  end;
  return n;
end;

function sharer_bit(l : Line; c : Core) : boolean;
begin
  for b : Bank do
    for w : Way do
      if bank[b].way[w].valid & bank[b].way[w].line = l & bank[b].way[w].lock != LOCK_MIGRATION then
        return bank[b].way[w].dir.sharers[c];
      end;
    end;
  end;
  for s : SlotId do
    if migration[s].holds_a & migration[s].line_a = l then return migration[s].dir_a.sharers[c]; end;
    if migration[s].holds_b & migration[s].line_b = l then return migration[s].dir_b.sharers[c]; end;
  end;
  -- until the install the miss holds the copy for its requester
  for b : Bank do
    for f : FillId do
      if bank[b].fill[f].allocated & bank[b].fill[f].line = l then return bank[b].fill[f].core = c; end;
    end;
  end;
  return false;
end;

invariant "single writer or many readers"
  forall l : Line do forall c : Core do
    owner_state(l1[c][l].state) ->
      forall o : Core do o = c | l1[o][l].state = MESI_I end
  end end;

invariant "every cached copy holds the last write"
  forall l : Line do forall c : Core do
    l1[c][l].state != MESI_I -> l1[c][l].data
  end end;

invariant "at most one valid L2 copy"
  forall l : Line do copies(l) <= 1 end;

-- the locator learns of a fill victim only from its report
invariant "a resident line has exactly one valid L2 copy"
  forall b : Bank do forall w : Way do
    locator.table[b][w].valid & !transient(locator.table[b][w].line) & !locator.victim_pending[b] ->
      copies(locator.table[b][w].line) = 1
  end end;

invariant "every cached copy has its sharer bit set"
  forall l : Line do forall c : Core do
    l1[c][l].state != MESI_I -> sharer_bit(l, c)
  end end;

liveness "every request can complete"
  forall c : Core do forall l : Line do !adapter[c].slot[l].active & !l1[c][l].queued end end;

liveness "the locator and the engine can go idle"
  quiet();
