-- Deduplicator and slot pipeline, one rule firing per clock cycle.

const
  FLAG_AT_COMPARE: true;  -- false: the write-instead-of-add flag is a per-slot flop read at issue
  EVICT_AHEAD: false;     -- true: later victims are read out while an earlier one waits

  NSET: 2;
  NWAY: 2;
  NSLOT: 4;               -- NSET * NWAY
  NROW: 3;
  NLOOK: 6;               -- three bags of two lookups
  NBUF: 2;                -- optimizer row buffers
  FIFO_DEPTH: 3;
  RQ_DEPTH: 2;            -- lookups between compare and action, one per set at most
  MAXFAIL: 1;             -- failed write-backs and other job failures per round
  ADD_STAGES: 2;          -- adder stages between the slot read and its write

type
  SetId: 0..NSET-1;
  Way: 0..NWAY-1;
  SlotNum: 0..NSLOT-1;
  SlotCount: 0..NSLOT;
  Row: scalarset(NROW);
  LookNum: 0..NLOOK-1;
  LookCount: 0..NLOOK;
  BufId: 0..NBUF-1;
  FifoCount: 0..FIFO_DEPTH;
  RqCount: 0..RQ_DEPTH;
  FailCount: 0..MAXFAIL;
  AddStage: 1..ADD_STAGES;
  Mask: array [LookNum] of boolean;  -- contributions by lookup number

  Failure: enum { NONE, WRITE_FAIL, JOB_STOP };
  Action: enum { HIT, ALLOC, EVICT };
  EvictState: enum { E_IDLE, E_SENT, E_FREED, E_FAILED };
  OpKind: enum { CONTRIB, READOUT };
  BufState: enum { B_FREE, B_WAIT, B_HOLD, B_READ, B_WRITE };
  Phase: enum { BACKWARD, FLUSH, DONE };

  -- Lookup pipeline: read the set, compare, then act in lookup order
  Lookup: record
    valid: boolean;
    row: Row;
    look: LookNum;
    snap: array [Way] of Row;    -- tags as read, at compare
    way: Way;                    -- from compare
    action: Action;
    victim: Row;
    evict: EvictState;
  end;

  Op: record
    valid: boolean;
    kind: OpKind;
    slot: SlotNum;
    row: Row;
    look: LookNum;    -- contributions
    first: boolean;   -- contributions: write instead of add
    flush: boolean;   -- read-outs
    buf: BufId;       -- read-outs, after issue
    value: Mask;      -- slot word as read
  end;

  Buffer: record
    state: BufState;
    row: Row;
    slot: SlotNum;
    flush: boolean;
    age: BufId;       -- older buffers still busy
    value: Mask;
  end;

var
  phase: Phase;
  hash: array [Row] of SetId;
  stop: boolean;    -- the job failed and applies or starts nothing more
  fails: FailCount;

  -- TAG STORE
  tag: array [SetId] of array [Way] of Row;   -- RAM, not reset
  vld: array [SetId] of array [Way] of boolean;
  ptr: array [SetId] of Way;
  first_flop: array [SlotNum] of boolean;

  -- LOOKUP SOURCE AND PIPELINE
  offered: LookCount;
  applied: LookCount;                         -- ghost, COUNT and LOOKUP of the status
  src_valid: boolean;
  src_row: Row;
  look_row: array [LookNum] of Row;           -- ghost
  stage_read: Lookup;
  stage_cmp: Lookup;
  rq: array [RqCount] of Lookup;              -- entry RQ_DEPTH stays empty
  rq_count: RqCount;

  -- ACCUMULATOR
  fifo: array [FifoCount] of Op;              -- entry FIFO_DEPTH stays empty
  fifo_count: FifoCount;
  acc_r: Op;
  acc_x: array [AddStage] of Op;
  acc_w: Op;
  slot_val: array [SlotNum] of Mask;          -- RAM, not reset

  -- OPTIMIZER AND MEMORY
  buf: array [BufId] of Buffer;
  mem: array [Row] of Mask;
  flush_next: SlotCount;

-- HELPERS

function slot_of(s: SetId; w: Way): SlotNum;
begin
  return s * NWAY + w;
end;

function set_of(n: SlotNum): SetId;
begin
  return n / NWAY;
end;

function way_of(n: SlotNum): Way;
begin
  return n % NWAY;
end;

procedure clear_lookup(var l: Lookup);
begin
  l.valid := false;
  undefine l.row;
  undefine l.look;
  undefine l.snap;
  undefine l.way;
  undefine l.action;
  undefine l.victim;
  undefine l.evict;
end;

procedure clear_op(var o: Op);
begin
  o.valid := false;
  undefine o.kind;
  undefine o.slot;
  undefine o.row;
  undefine o.look;
  undefine o.first;
  undefine o.flush;
  undefine o.buf;
  undefine o.value;
end;

procedure clear_buffer(var b: Buffer);
begin
  b.state := B_FREE;
  undefine b.row;
  undefine b.slot;
  undefine b.flush;
  undefine b.age;
  undefine b.value;
end;

procedure empty_mask(var m: Mask);
begin
  for k: LookNum do
    m[k] := false;
  endfor;
end;

-- Adds b into a; a contribution present in both is a duplicate.
procedure merge(var a: Mask; b: Mask);
begin
  for k: LookNum do
    if b[k] then
      assert !a[k] "contribution applied twice";
      a[k] := true;
    endif;
  endfor;
end;

function acc_idle(): boolean;
begin
  return fifo_count = 0 & !acc_r.valid & !acc_w.valid
    & forall a: AddStage do !acc_x[a].valid endforall
    & forall b: BufId do buf[b].state = B_FREE endforall;
end;

function lookups_idle(): boolean;
begin
  return !src_valid & !stage_read.valid & !stage_cmp.valid & rq_count = 0;
end;

procedure push(o: Op);
begin
  assert fifo_count < FIFO_DEPTH "accumulator FIFO overflow";
  fifo[fifo_count] := o;
  fifo_count := fifo_count + 1;
end;

procedure pop();
begin
  for i: FifoCount do
    if i + 1 < fifo_count then
      fifo[i] := fifo[i + 1];
    endif;
  endfor;
  fifo_count := fifo_count - 1;
  clear_op(fifo[fifo_count]);
end;

procedure rq_pop();
begin
  for i: RqCount do
    if i + 1 < rq_count then
      rq[i] := rq[i + 1];
    endif;
  endfor;
  rq_count := rq_count - 1;
  clear_lookup(rq[rq_count]);
end;

procedure push_readout(n: SlotNum; r: Row; flush: boolean);
var o: Op;
begin
  clear_op(o);
  o.valid := true;
  o.kind := READOUT;
  o.slot := n;
  o.row := r;
  o.flush := flush;
  push(o);
end;

-- Allocation of the way chosen at compare, with the lookup's contribution.
procedure apply(l: Lookup);
var
  set: SetId;
  n: SlotNum;
  o: Op;
begin
  set := hash[l.row];
  n := slot_of(set, l.way);
  if l.action != HIT then
    assert !vld[set][l.way] "way given away while still valid";
    tag[set][l.way] := l.row;
    vld[set][l.way] := true;
    first_flop[n] := true;
  endif;
  assert l.look = applied "lookups applied out of order";
  applied := applied + 1;
  clear_op(o);
  o.valid := true;
  o.kind := CONTRIB;
  o.slot := n;
  o.row := l.row;
  o.look := l.look;
  if FLAG_AT_COMPARE then
    o.first := l.action != HIT;
  endif;
  push(o);
end;

-- Slot free from the optimizer, in read-out order.
procedure slot_free(n: SlotNum; flush: boolean; ok: boolean);
var
  i: RqCount;
  found: boolean;
begin
  if flush then
    assert phase = FLUSH "flush write-back outside UPDATE";
    if ok then
      vld[set_of(n)][way_of(n)] := false;
    else
      stop := true;
    endif;
  else
    found := false;
    for j: RqCount do
      if !found & j < rq_count then
        if rq[j].action = EVICT & rq[j].evict = E_SENT then
          found := true;
          i := j;
        endif;
      endif;
    endfor;
    assert found "victim write-back without its lookup";
    assert slot_of(hash[rq[i].row], rq[i].way) = n "victim write-backs out of lookup order";
    if ok then
      vld[set_of(n)][way_of(n)] := false;
      ptr[set_of(n)] := (ptr[set_of(n)] + 1) % NWAY;
      rq[i].evict := E_FREED;
    else
      rq[i].evict := E_FAILED;
      stop := true;
    endif;
  endif;
end;

-- Every applied contribution sits in its row or in a valid slot of its row,
-- exactly once, and nothing else is anywhere.
procedure check_account();
var
  places: 0..NROW + NSLOT;
  n: SlotNum;
begin
  for k: LookNum do
    places := 0;
    for q: Row do
      if mem[q][k] then
        assert k < applied "lookup not applied reached memory";
        assert look_row[k] = q "contribution in another row";
        places := places + 1;
      endif;
    endfor;
    for s: SetId do
      for w: Way do
        if vld[s][w] then
          n := slot_of(s, w);
          assert !isundefined(slot_val[n][0]) "valid slot never written";
          if slot_val[n][k] then
            assert k < applied "lookup not applied reached a slot";
            assert look_row[k] = tag[s][w] "contribution in another row's slot";
            places := places + 1;
          endif;
        endif;
      endfor;
    endfor;
    if k < applied then
      assert places = 1 "contribution lost or held twice";
    endif;
  endfor;
end;

procedure start_update();
begin
  phase := FLUSH;
  stop := false;
  flush_next := 0;
  for s: SetId do
    ptr[s] := 0;
  endfor;
end;

procedure init();
begin
  phase := BACKWARD;
  stop := false;
  fails := 0;
  for s: SetId do
    for w: Way do
      undefine tag[s][w];
      vld[s][w] := false;
    endfor;
    ptr[s] := 0;
  endfor;
  for n: SlotNum do
    first_flop[n] := false;
    undefine slot_val[n];
  endfor;
  offered := 0;
  applied := 0;
  src_valid := false;
  undefine src_row;
  undefine look_row;
  clear_lookup(stage_read);
  clear_lookup(stage_cmp);
  for i: RqCount do
    clear_lookup(rq[i]);
  endfor;
  rq_count := 0;
  for i: FifoCount do
    clear_op(fifo[i]);
  endfor;
  fifo_count := 0;
  clear_op(acc_r);
  for a: AddStage do
    clear_op(acc_x[a]);
  endfor;
  clear_op(acc_w);
  for b: BufId do
    clear_buffer(buf[b]);
  endfor;
  for r: Row do
    empty_mask(mem[r]);
  endfor;
  flush_next := NSLOT;
end;

-- Every assignment of the three rows to the two sets is a start state.
ruleset h0: SetId; h1: SetId; h2: SetId do
  startstate "reset"
  var n: 0..NROW;
  begin
    init();
    n := 0;
    for r: Row do
      if n = 0 then
        hash[r] := h0;
      elsif n = 1 then
        hash[r] := h1;
      else
        hash[r] := h2;
      endif;
      n := n + 1;
    endfor;
  endstartstate;
endruleset;

-- CLOCK CYCLE
-- offer: the index fetcher offers a new lookup for row r when it has none.
-- answer0, answer1: the memory answers optimizer buffer 0 or 1 in this cycle.
-- err: a write-back acknowledged in this cycle fails (sf_ok low), or the job
-- fails for another reason, such as a read error.
-- A parameter that cannot act in a state is held false or NONE there, so the
-- same step is not fired several times.

function answer_acts(b: BufId): boolean;
begin
  return buf[b].state = B_READ | buf[b].state = B_WRITE;
end;

function write_back_ends(answer0: boolean; answer1: boolean): boolean;
begin
  return (answer0 & buf[0].state = B_WRITE & buf[0].age = 0)
    | (answer1 & buf[1].state = B_WRITE & buf[1].age = 0);
end;

ruleset offer: boolean; r: Row; answer0: boolean; answer1: boolean; err: Failure do
  rule "cycle"
    phase != DONE & (err = NONE | fails < MAXFAIL)
    & (!answer0 | answer_acts(0)) & (!answer1 | answer_acts(1))
    & (err != WRITE_FAIL | write_back_ends(answer0, answer1))
    & (err != JOB_STOP | !stop)
    & (!offer | (!src_valid & offered < NLOOK & phase = BACKWARD & !stop))
    & (!offer | isundefined(look_row[offered]) | r = look_row[offered])
  ==>
  var
    answer: array [BufId] of boolean;
    issue: Op;
    can_issue: boolean;
    free_buf: 0..NBUF;
    busy: 0..NBUF;
    found: boolean;
    pushed: boolean;
    acked: boolean;
    fail: boolean;
    cmp: Lookup;
    rd: Lookup;
    hit: boolean;
    set: SetId;
    n: SlotNum;
  begin
    answer[0] := answer0;
    answer[1] := answer1;
    acked := false;
    fail := err = WRITE_FAIL;

    -- OPTIMIZER BUFFERS
    -- Reads return in any order, write-backs end in read-out order.
    for b: BufId do
      switch buf[b].state
        case B_READ:
          if answer[b] then
            merge(buf[b].value, mem[buf[b].row]);
            buf[b].state := B_WRITE;
          endif;
        case B_WRITE:
          if answer[b] & buf[b].age = 0 & !acked then
            acked := true;
            -- A failed row is undefined in memory until software restores it,
            -- which leaves it as it was before the write-back.
            if !fail then
              mem[buf[b].row] := buf[b].value;
            else
              fails := fails + 1;
            endif;
            slot_free(buf[b].slot, buf[b].flush, !fail);
            for c: BufId do
              if c != b & buf[c].state != B_FREE then
                buf[c].age := buf[c].age - 1;
              endif;
            endfor;
            clear_buffer(buf[b]);
          endif;
        case B_HOLD:
          buf[b].state := B_READ;
      else
      endswitch;
    endfor;

    -- ACCUMULATOR READ STAGE, BEFORE THE WRITE OF THIS CYCLE
    if acc_r.valid & !(acc_r.kind = CONTRIB & acc_r.first) then
      if isundefined(slot_val[acc_r.slot][0]) then
        error "slot word read before it was written";
      endif;
      acc_r.value := slot_val[acc_r.slot];
    endif;

    -- ACCUMULATOR WRITE STAGE
    if acc_w.valid then
      if acc_w.kind = CONTRIB then
        if acc_w.first then
          empty_mask(slot_val[acc_w.slot]);
        else
          slot_val[acc_w.slot] := acc_w.value;
        endif;
        assert !slot_val[acc_w.slot][acc_w.look] "contribution applied twice";
        slot_val[acc_w.slot][acc_w.look] := true;
      else
        assert buf[acc_w.buf].state = B_WAIT "read-out without its buffer";
        buf[acc_w.buf].value := acc_w.value;
        buf[acc_w.buf].state := B_HOLD;
      endif;
    endif;

    -- ISSUE FROM THE FIFO HEAD, WITH THE SLOT INTERLOCK
    can_issue := false;
    clear_op(issue);
    free_buf := NBUF;
    if fifo_count > 0 then
      issue := fifo[0];
      can_issue := !(acc_r.valid & acc_r.slot = issue.slot)
        & forall a: AddStage do !(acc_x[a].valid & acc_x[a].slot = issue.slot) endforall;
      if can_issue & issue.kind = READOUT then
        for b: BufId do
          if buf[b].state != B_FREE & buf[b].row = issue.row then
            can_issue := false;
          endif;
          if buf[b].state = B_FREE & free_buf = NBUF then
            free_buf := b;
          endif;
        endfor;
        if free_buf = NBUF then
          can_issue := false;
        endif;
      endif;
    endif;

    acc_w := acc_x[ADD_STAGES];
    for a: AddStage do
      if a < ADD_STAGES then
        acc_x[ADD_STAGES - a + 1] := acc_x[ADD_STAGES - a];
      endif;
    endfor;
    acc_x[1] := acc_r;
    if can_issue then
      pop();
      if issue.kind = READOUT then
        busy := 0;
        for b: BufId do
          if buf[b].state != B_FREE then
            busy := busy + 1;
          endif;
        endfor;
        issue.buf := free_buf;
        buf[free_buf].state := B_WAIT;
        buf[free_buf].row := issue.row;
        buf[free_buf].slot := issue.slot;
        buf[free_buf].flush := issue.flush;
        buf[free_buf].age := busy;
      elsif !FLAG_AT_COMPARE then
        issue.first := first_flop[issue.slot];
        first_flop[issue.slot] := false;
      endif;
      -- Row and flush flag are not read past the issue.
      undefine issue.row;
      undefine issue.flush;
      acc_r := issue;
    else
      clear_op(acc_r);
    endif;

    -- ACTION STAGE, ONE SLOT OPERATION PER CYCLE
    pushed := false;
    if rq_count > 0 then
      if stop then
        -- Applies nothing more, but a victim whose write-back is under way
        -- is still freed when it succeeds.
        if !(rq[0].action = EVICT & rq[0].evict = E_SENT) then
          rq_pop();
        endif;
      elsif fifo_count < FIFO_DEPTH then
        if rq[0].action != EVICT | rq[0].evict = E_FREED then
          apply(rq[0]);
          rq_pop();
          pushed := true;
        elsif rq[0].evict = E_IDLE then
          push_readout(slot_of(hash[rq[0].row], rq[0].way), rq[0].victim, false);
          rq[0].evict := E_SENT;
          pushed := true;
        endif;
      endif;
    endif;

    if EVICT_AHEAD & !pushed & !stop & fifo_count < FIFO_DEPTH then
      found := false;
      for i: RqCount do
        if !found & i < rq_count then
          if rq[i].action = EVICT & rq[i].evict = E_IDLE then
            found := true;
            push_readout(slot_of(hash[rq[i].row], rq[i].way), rq[i].victim, false);
            rq[i].evict := E_SENT;
          endif;
        endif;
      endfor;
    endif;

    -- COMPARE
    -- The set is not elsewhere in the pipeline, so its flops stand still
    -- until this lookup acts.
    clear_lookup(cmp);
    if stage_cmp.valid then
      cmp := stage_cmp;
      set := hash[cmp.row];
      hit := false;
      for w: Way do
        if !hit & vld[set][w] then
          if cmp.snap[w] = cmp.row then
            hit := true;
            cmp.way := w;
            cmp.action := HIT;
          endif;
        endif;
      endfor;
      if !hit then
        found := false;
        for w: Way do
          if !found & !vld[set][w] then
            found := true;
            cmp.way := w;
            cmp.action := ALLOC;
          endif;
        endfor;
        if !found then
          cmp.way := ptr[set];
          cmp.action := EVICT;
          cmp.victim := cmp.snap[cmp.way];
          cmp.evict := E_IDLE;
        endif;
      endif;
      assert rq_count < RQ_DEPTH "action queue overflow";
      rq[rq_count] := cmp;
      rq_count := rq_count + 1;
    endif;

    -- TAG READ
    -- Only valid ways are read, so a word never written stays undefined.
    clear_lookup(rd);
    if stage_read.valid then
      rd := stage_read;
      for w: Way do
        if vld[hash[rd.row]][w] then
          rd.snap[w] := tag[hash[rd.row]][w];
        endif;
      endfor;
    endif;
    stage_cmp := rd;
    clear_lookup(stage_read);

    -- LOOKUP SOURCE
    -- A continued job offers the lookups that were not applied again.
    if offer & !src_valid & offered < NLOOK & phase = BACKWARD & !stop then
      src_valid := true;
      if isundefined(look_row[offered]) then
        src_row := r;
      else
        src_row := look_row[offered];
      endif;
    endif;

    -- A lookup waits while its set is read, compared or waiting to act.
    if src_valid & !stop then
      set := hash[src_row];
      found := stage_cmp.valid & hash[stage_cmp.row] = set;
      for i: RqCount do
        if i < rq_count then
          if hash[rq[i].row] = set then
            found := true;
          endif;
        endif;
      endfor;
      if !found then
        stage_read.valid := true;
        stage_read.row := src_row;
        stage_read.look := offered;
        look_row[offered] := src_row;
        offered := offered + 1;
        src_valid := false;
        undefine src_row;
      endif;
    elsif stop then
      src_valid := false;
      undefine src_row;
    endif;

    if err = JOB_STOP & !stop & phase != DONE then
      stop := true;
      fails := fails + 1;
    endif;

    -- JOB ENDS
    -- A failed BACKWARD is continued from its first lookup not applied, and
    -- a failed UPDATE is run again.
    if phase = BACKWARD then
      if (stop | offered = NLOOK) & lookups_idle() & acc_idle() then
        check_account();
        if applied = NLOOK then
          start_update();
        else
          assert stop "job ended with lookups not applied";
          stop := false;
          offered := applied;
        endif;
      endif;
    elsif phase = FLUSH then
      if !stop & flush_next < NSLOT then
        n := flush_next;
        if !vld[set_of(n)][way_of(n)] then
          flush_next := flush_next + 1;
        elsif fifo_count < FIFO_DEPTH then
          push_readout(n, tag[set_of(n)][way_of(n)], true);
          flush_next := flush_next + 1;
        endif;
      elsif acc_idle() then
        check_account();
        if stop then
          start_update();
        else
          for s: SetId do
            for w: Way do
              assert !vld[s][w] "slot still valid after the flush";
            endfor;
          endfor;
          phase := DONE;
        endif;
      endif;
    endif;
  endrule;
endruleset;

-- PROPERTIES

invariant "no two accesses to one slot in the accumulator pipeline"
  !(acc_r.valid & acc_w.valid & acc_r.slot = acc_w.slot)
  & forall a: AddStage do
      !(acc_r.valid & acc_x[a].valid & acc_r.slot = acc_x[a].slot)
      & !(acc_x[a].valid & acc_w.valid & acc_x[a].slot = acc_w.slot)
      & forall b: AddStage do
          (a < b & acc_x[a].valid & acc_x[b].valid) -> acc_x[a].slot != acc_x[b].slot
        endforall
    endforall;

invariant "a row sits in one optimizer buffer at most"
  forall a: BufId do forall b: BufId do
    (a != b & buf[a].state != B_FREE & buf[b].state != B_FREE) -> buf[a].row != buf[b].row
  endforall endforall;

invariant "a row is valid in one way at most"
  forall s: SetId do forall a: Way do forall b: Way do
    (a != b & vld[s][a] & vld[s][b]) -> tag[s][a] != tag[s][b]
  endforall endforall endforall;

rule "next round"
  phase = DONE
==>
begin
  init();
endrule;

liveness "the update completes"
  phase = DONE;
