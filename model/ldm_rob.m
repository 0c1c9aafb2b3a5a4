-- Read engine messages: reorder slots, reservation, hazard table and write responses.

const
  OLD_RULE: false;  -- true: only the last free slot is held, for one idle active client

  NSLOT: 2;         -- reorder slots (memory port IDs)
  BEATS: 2;         -- beats of one burst
  NREQ: 2;          -- requests of the largest client
  MAXVER: 2;        -- write-backs of row X

type
  SlotId: scalarset(NSLOT);
  Client: enum { BAG, OROW, CMD };
  ReqNum: 0..NREQ;
  BeatNum: 0..BEATS;
  Version: 0..MAXVER;

  Slot: record
    busy: boolean;
    owner: Client;    -- below are undefined while the slot is free
    req: ReqNum;
    issued: boolean;
    arrived: BeatNum;
    handed: BeatNum;
    data: Version;    -- row X as read, optimizer rows only
  end;

  MemRead: record
    pending: boolean;
    sent: BeatNum;    -- undefined while idle
  end;

  WriteState: enum { W_IDLE, W_WANT, W_ACCEPTED, W_ISSUED, W_RESPONDED };

var
  slot: array [SlotId] of Slot;
  mem_read: array [SlotId] of MemRead;  -- read bursts the memory still owes, by ID

  active: array [Client] of boolean;   -- job_rd_active
  wanted: array [Client] of ReqNum;    -- requests raised by the client
  taken: array [Client] of ReqNum;     -- requests that hold or held a slot
  done: array [Client] of ReqNum;      -- requests whose last word was handed over
  want_req: array [Client] of boolean; -- a request waits for a slot
  next_beat: array [Client] of BeatNum;

  -- OPTIMIZER AND WRITE ENGINE
  mem_x: Version;        -- row X in memory
  held_x: boolean;       -- hazard entry of the row the optimizer holds
  write_x: boolean;      -- hazard entry of an accepted write of row X
  write_state: WriteState;
  write_value: Version;  -- undefined while idle
  mem_write: boolean;    -- the memory holds the write of row X
  written: ReqNum;       -- write-backs acknowledged
  job_over: boolean;

-- HELPERS

function need(c: Client): ReqNum;
begin
  switch c
    case BAG: return NREQ;
    case OROW: return NREQ;
    case CMD: return 1;
  endswitch;
end;

function holds_slot(c: Client): boolean;
begin
  for s: SlotId do
    if slot[s].busy & slot[s].owner = c then
      return true;
    endif;
  endfor;
  return false;
end;

function free_slots(): 0..NSLOT;
var n: 0..NSLOT;
begin
  n := 0;
  for s: SlotId do
    if !slot[s].busy then
      n := n + 1;
    endif;
  endfor;
  return n;
end;

function idle_active_others(c: Client): 0..3;
var n: 0..3;
begin
  n := 0;
  for d: Client do
    if d != c & active[d] & !holds_slot(d) then
      n := n + 1;
    endif;
  endfor;
  return n;
end;

-- Slot reservation. The new rule keeps one free slot for every other active
-- client that holds none. The old rule keeps only the last one.
function may_take(c: Client): boolean;
var free: 0..NSLOT;
begin
  free := free_slots();
  if free = 0 then
    return false;
  endif;
  if OLD_RULE then
    if free >= 2 then
      return true;
    endif;
    return (active[c] & !holds_slot(c)) | idle_active_others(c) = 0;
  endif;
  return free - 1 >= idle_active_others(c);
end;

-- The bag stream's consumer holds later bags until the optimizer has its rows.
-- Descriptor prefetch data waits for the end of the job.
function consumer_ready(c: Client): boolean;
begin
  switch c
    case BAG: return done[OROW] > done[BAG];
    case OROW: return true;
    case CMD: return job_over;
  endswitch;
end;

function reads_x(c: Client): boolean;
begin
  return c = OROW;
end;

procedure free_slot(s: SlotId);
begin
  slot[s].busy := false;
  undefine slot[s].owner;
  undefine slot[s].req;
  undefine slot[s].issued;
  undefine slot[s].arrived;
  undefine slot[s].handed;
  undefine slot[s].data;
end;

procedure init();
begin
  for s: SlotId do
    free_slot(s);
    mem_read[s].pending := false;
    undefine mem_read[s].sent;
  endfor;
  for c: Client do
    active[c] := c != CMD;
    wanted[c] := 0;
    taken[c] := 0;
    done[c] := 0;
    want_req[c] := false;
    next_beat[c] := 0;
  endfor;
  mem_x := 0;
  held_x := false;
  write_x := false;
  write_state := W_IDLE;
  undefine write_value;
  mem_write := false;
  written := 0;
  job_over := false;
end;

startstate "reset"
  init();
endstartstate;

-- CLIENTS

ruleset c: Client do
  rule "client raises a request"
    !want_req[c] & wanted[c] < need(c)
  ==>
  begin
    want_req[c] := true;
    wanted[c] := wanted[c] + 1;
  endrule;
endruleset;

-- RESERVATION AND ISSUE

ruleset c: Client; s: SlotId do
  rule "request takes a slot"
    want_req[c] & !slot[s].busy & may_take(c)
  ==>
  begin
    slot[s].busy := true;
    slot[s].owner := c;
    slot[s].req := taken[c];
    slot[s].issued := false;
    slot[s].arrived := 0;
    slot[s].handed := 0;
    taken[c] := taken[c] + 1;
    want_req[c] := false;
  endrule;
endruleset;

-- A client's bursts go out in its request order. A later burst that passed a
-- hazard-blocked earlier one would hold the entry that the earlier one waits on.
function earlier_unissued(s: SlotId): boolean;
begin
  for t: SlotId do
    if t != s & slot[t].busy & slot[t].owner = slot[s].owner
       & slot[t].req < slot[s].req & !slot[t].issued then
      return true;
    endif;
  endfor;
  return false;
end;

ruleset s: SlotId do
  rule "burst issued on the memory port"
    slot[s].busy & !slot[s].issued & !earlier_unissued(s)
    & !(reads_x(slot[s].owner) & (held_x | write_x))
  ==>
  begin
    assert !mem_read[s].pending "ID reused while the memory still owes beats";
    if reads_x(slot[s].owner) then
      assert !mem_write & write_state != W_ISSUED
        "read of row X issued while a write of it is in flight";
      held_x := true;
    endif;
    slot[s].issued := true;
    mem_read[s].pending := true;
    mem_read[s].sent := 0;
  endrule;
endruleset;

-- MEMORY

ruleset s: SlotId do
  rule "memory returns a beat"
    mem_read[s].pending
  ==>
  begin
    if !slot[s].busy then
      error "beat for a free slot";
    elsif !slot[s].issued | slot[s].arrived = BEATS then
      error "beat the slot does not expect";
    endif;
    if reads_x(slot[s].owner) then
      if slot[s].arrived = 0 then
        slot[s].data := mem_x;
      else
        assert slot[s].data = mem_x "row X torn between beats";
      endif;
    endif;
    slot[s].arrived := slot[s].arrived + 1;
    mem_read[s].sent := mem_read[s].sent + 1;
    if mem_read[s].sent = BEATS then
      mem_read[s].pending := false;
      undefine mem_read[s].sent;
    endif;
  endrule;
endruleset;

rule "memory completes the write"
  mem_write
==>
begin
  if write_state != W_ISSUED then
    error "write response the write engine does not expect";
  endif;
  mem_x := write_value;
  mem_write := false;
  write_x := false;
  write_state := W_RESPONDED;
endrule;

-- HAND-OVER IN CLIENT ORDER

ruleset c: Client; s: SlotId do
  rule "word handed to the client"
    slot[s].busy & slot[s].owner = c & slot[s].req = done[c]
    & slot[s].handed < slot[s].arrived & consumer_ready(c)
  ==>
  begin
    assert slot[s].handed = next_beat[c] "word out of order";
    for t: SlotId do
      if t != s & slot[t].busy & slot[t].owner = c then
        assert slot[t].req > slot[s].req "an earlier request is still held";
      endif;
    endfor;
    slot[s].handed := slot[s].handed + 1;
    next_beat[c] := next_beat[c] + 1;
    if slot[s].handed = BEATS then
      if reads_x(c) then
        assert slot[s].data = slot[s].req "optimizer read lost an earlier write-back";
        write_state := W_WANT;
        write_value := slot[s].data + 1;
      endif;
      done[c] := done[c] + 1;
      next_beat[c] := 0;
      free_slot(s);
    endif;
  endrule;
endruleset;

-- WRITE ENGINE

rule "write request accepted"
  write_state = W_WANT
==>
begin
  write_x := true;
  write_state := W_ACCEPTED;
endrule;

rule "write issued on the memory port"
  write_state = W_ACCEPTED
==>
begin
  mem_write := true;
  write_state := W_ISSUED;
endrule;

rule "write acknowledged to the optimizer"
  write_state = W_RESPONDED
==>
begin
  write_state := W_IDLE;
  undefine write_value;
  held_x := false;
  written := written + 1;
endrule;

-- JOB END

rule "job ends"
  !job_over & done[BAG] = need(BAG) & done[OROW] = need(OROW)
  & written = need(OROW) & write_state = W_IDLE
==>
begin
  job_over := true;
  active[BAG] := false;
  active[OROW] := false;
endrule;

rule "next job"
  job_over & done[CMD] = need(CMD)
==>
begin
  for s: SlotId do
    assert !slot[s].busy "slot still held after every word was handed over";
  endfor;
  assert mem_x = need(OROW) "row X lost a write-back";
  init();
endrule;

-- PROPERTIES

invariant "hazard entry covers every write in flight"
  (write_state = W_ACCEPTED | write_state = W_ISSUED) -> write_x;

invariant "no read of X in flight beside a write of X"
  forall s: SlotId do
    (mem_read[s].pending & slot[s].busy & reads_x(slot[s].owner))
      -> !(mem_write | write_state = W_ISSUED)
  endforall;

invariant "words never exceed beats"
  forall s: SlotId do
    slot[s].busy -> (slot[s].handed <= slot[s].arrived & slot[s].arrived <= BEATS)
  endforall;
