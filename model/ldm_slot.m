-- Deduplicator and slot pipeline, one rule firing per clock cycle.

const
  FLAG_AT_COMPARE: true;  -- false: the write-instead-of-add flag is a per-slot flop read at issue

  NSET: 2;
  NWAY: 2;
  NSLOT: 4;               -- NSET * NWAY
  NROW: 3;
  NLOOK: 6;               -- three bags of two lookups
  NBUF: 2;                -- optimizer row buffers
  FIFO_DEPTH: 3;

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
  Mask: array [LookNum] of boolean;  -- contributions by lookup number

  Action: enum { HIT, ALLOC, EVICT };
  OpKind: enum { CONTRIB, READOUT };
  BufState: enum { B_FREE, B_WAIT, B_HOLD, B_READ, B_WRITE };
  Phase: enum { BACKWARD, FLUSH, DONE };

  -- Lookup pipeline: read the set, compare, write the update
  Lookup: record
    valid: boolean;
    row: Row;
    look: LookNum;
    snap: array [Way] of Row;    -- tags as read, at compare
    way: Way;                    -- at write
    action: Action;
    victim: Row;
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
    value: Mask;
  end;

var
  phase: Phase;
  hash: array [Row] of SetId;

  -- TAG STORE
  tag: array [SetId] of array [Way] of Row;   -- RAM, not reset
  vld: array [SetId] of array [Way] of boolean;
  ptr: array [SetId] of Way;
  first_flop: array [SlotNum] of boolean;

  -- LOOKUP SOURCE AND PIPELINE
  offered: LookCount;
  src_valid: boolean;
  src_row: Row;
  look_row: array [LookNum] of Row;           -- ghost
  stage_read: Lookup;
  stage_cmp: Lookup;
  stage_wr: Lookup;

  -- ACCUMULATOR
  fifo: array [FifoCount] of Op;              -- entry FIFO_DEPTH stays empty
  fifo_count: FifoCount;
  acc_r: Op;
  acc_x: Op;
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

function pipe_idle(): boolean;
begin
  return !stage_read.valid & !stage_cmp.valid & !stage_wr.valid
    & fifo_count = 0 & !acc_r.valid & !acc_x.valid & !acc_w.valid
    & forall b: BufId do buf[b].state = B_FREE endforall;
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

procedure init();
begin
  phase := BACKWARD;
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
  src_valid := false;
  undefine src_row;
  undefine look_row;
  clear_lookup(stage_read);
  clear_lookup(stage_cmp);
  clear_lookup(stage_wr);
  for i: FifoCount do
    clear_op(fifo[i]);
  endfor;
  fifo_count := 0;
  clear_op(acc_r);
  clear_op(acc_x);
  clear_op(acc_w);
  for b: BufId do
    clear_buffer(buf[b]);
  endfor;
  for r: Row do
    empty_mask(mem[r]);
  endfor;
  flush_next := 0;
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

ruleset offer: boolean; r: Row; answer0: boolean; answer1: boolean do
  rule "cycle"
    phase != DONE
  ==>
  var
    answer: array [BufId] of boolean;
    issue: Op;
    can_issue: boolean;
    free_buf: 0..NBUF;
    found: boolean;
    wr_ops: 0..2;
    lk_go: boolean;
    cmp: Lookup;
    rd: Lookup;
    hit: boolean;
    set: SetId;
    contrib: Op;
    readout: Op;
    n: SlotNum;
  begin
    answer[0] := answer0;
    answer[1] := answer1;

    -- OPTIMIZER BUFFERS
    for b: BufId do
      switch buf[b].state
        case B_READ:
          if answer[b] then
            merge(buf[b].value, mem[buf[b].row]);
            buf[b].state := B_WRITE;
          endif;
        case B_WRITE:
          if answer[b] then
            mem[buf[b].row] := buf[b].value;
            if buf[b].flush then
              vld[set_of(buf[b].slot)][way_of(buf[b].slot)] := false;
            endif;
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
    if fifo_count > 0 then
      issue := fifo[0];
      can_issue := !(acc_r.valid & acc_r.slot = issue.slot)
        & !(acc_x.valid & acc_x.slot = issue.slot);
      if can_issue & issue.kind = READOUT then
        free_buf := NBUF;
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

    acc_w := acc_x;
    acc_x := acc_r;
    if can_issue then
      pop();
      if issue.kind = READOUT then
        issue.buf := free_buf;
        buf[free_buf].state := B_WAIT;
        buf[free_buf].row := issue.row;
        buf[free_buf].slot := issue.slot;
        buf[free_buf].flush := issue.flush;
      elsif !FLAG_AT_COMPARE then
        issue.first := first_flop[issue.slot];
        first_flop[issue.slot] := false;
      endif;
      acc_r := issue;
    else
      clear_op(acc_r);
    endif;

    -- LOOKUP PIPELINE
    if offer & !src_valid & offered < NLOOK & phase = BACKWARD then
      src_valid := true;
      src_row := r;
    endif;

    wr_ops := 0;
    if stage_wr.valid then
      if stage_wr.action = EVICT then
        wr_ops := 2;
      else
        wr_ops := 1;
      endif;
    endif;
    lk_go := fifo_count + wr_ops <= FIFO_DEPTH;

    if lk_go then
      -- Compare with the flops as they stand before this cycle's write.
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
          endif;
        endif;
      endif;

      -- Tag RAM read of the set; a word never written reads as undefined.
      clear_lookup(rd);
      if stage_read.valid then
        rd := stage_read;
        for w: Way do
          if vld[hash[rd.row]][w] then
            rd.snap[w] := tag[hash[rd.row]][w];
          endif;
        endfor;
      endif;

      -- Update lands two cycles after the read
      if stage_wr.valid then
        set := hash[stage_wr.row];
        n := slot_of(set, stage_wr.way);
        if stage_wr.action = EVICT then
          clear_op(readout);
          readout.valid := true;
          readout.kind := READOUT;
          readout.slot := n;
          readout.row := stage_wr.victim;
          readout.flush := false;
          push(readout);
          ptr[set] := (ptr[set] + 1) % NWAY;
        endif;
        tag[set][stage_wr.way] := stage_wr.row;
        vld[set][stage_wr.way] := true;
        if stage_wr.action != HIT then
          first_flop[n] := true;
        endif;
        clear_op(contrib);
        contrib.valid := true;
        contrib.kind := CONTRIB;
        contrib.slot := n;
        contrib.row := stage_wr.row;
        contrib.look := stage_wr.look;
        if FLAG_AT_COMPARE then
          contrib.first := stage_wr.action != HIT;
        endif;
        push(contrib);
      endif;

      stage_wr := cmp;
      stage_cmp := rd;
      clear_lookup(stage_read);

      -- A lookup stalls while the same set is read, compared or written.
      if src_valid then
        set := hash[src_row];
        if !(rd.valid & hash[rd.row] = set) & !(cmp.valid & hash[cmp.row] = set) then
          stage_read.valid := true;
          stage_read.row := src_row;
          stage_read.look := offered;
          look_row[offered] := src_row;
          offered := offered + 1;
          src_valid := false;
          undefine src_row;
        endif;
      endif;
    endif;

    -- UPDATE FLUSH IN ASCENDING SLOT ORDER
    if phase = BACKWARD & offered = NLOOK & !src_valid & pipe_idle() then
      phase := FLUSH;
    elsif phase = FLUSH then
      if flush_next < NSLOT then
        n := flush_next;
        if !vld[set_of(n)][way_of(n)] then
          flush_next := flush_next + 1;
        elsif fifo_count < FIFO_DEPTH then
          clear_op(readout);
          readout.valid := true;
          readout.kind := READOUT;
          readout.slot := n;
          readout.row := tag[set_of(n)][way_of(n)];
          readout.flush := true;
          push(readout);
          flush_next := flush_next + 1;
        endif;
      elsif pipe_idle() then
        for s: SetId do
          for w: Way do
            assert !vld[s][w] "slot still valid after the flush";
          endfor;
        endfor;
        for q: Row do
          for k: LookNum do
            assert mem[q][k] = (look_row[k] = q) "contribution missing from its row or in another row";
          endfor;
        endfor;
        phase := DONE;
      endif;
    endif;
  endrule;
endruleset;

-- PROPERTIES

invariant "no two accesses to one slot in the accumulator pipeline"
  !(acc_r.valid & acc_x.valid & acc_r.slot = acc_x.slot)
  & !(acc_r.valid & acc_w.valid & acc_r.slot = acc_w.slot)
  & !(acc_x.valid & acc_w.valid & acc_x.slot = acc_w.slot);

invariant "a row sits in one optimizer buffer at most"
  forall a: BufId do forall b: BufId do
    (a != b & buf[a].state != B_FREE & buf[b].state != B_FREE) -> buf[a].row != buf[b].row
  endforall endforall;

invariant "a row is valid in one way at most"
  forall s: SetId do
    (vld[s][0] & vld[s][1]) -> tag[s][0] != tag[s][1]
  endforall;

rule "next round"
  phase = DONE
==>
begin
  init();
endrule;

liveness "the update completes"
  phase = DONE;
