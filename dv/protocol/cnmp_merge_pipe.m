-- SIZES
const
  NUM_TENANTS: 2;
  NUM_SLOTS: 1;
  NUM_SOURCES: 2;
  NUM_CHUNKS: 2;
  GENERATIONS: 4;

type
  tenant_t: scalarset(NUM_TENANTS);
  slot_t: scalarset(NUM_SLOTS);
  source_t: 0..NUM_SOURCES-1;
  chunk_t: 0..NUM_CHUNKS-1;
  count_t: 0..NUM_CHUNKS;
  gen_t: 0..GENERATIONS-1;
  adds_t: 0..2;

  slot_state_t: record
    valid: boolean;
    aborting: boolean;
    tenant: tenant_t;
    gen: gen_t;
    det: boolean;
    expected: array[source_t] of boolean;
    received: array[source_t] of count_t;
  end;

  -- A data word records how often each source was added and whether the
  -- deterministic chain stayed in index order.
  cell_t: record
    adds: array[source_t] of adds_t;
    in_order: boolean;
  end;

  op_kind_t: enum { OP_NONE, OP_CHUNK, OP_ABORT, OP_FREE, OP_ALLOC };

  op_t: record
    kind: op_kind_t;
    slot: slot_t;
    tenant: tenant_t;
    gen: gen_t;
    det: boolean;
    source: source_t;
    chunk: chunk_t;
    expected: array[source_t] of boolean;
    reference: boolean;
  end;

  stage_t: record
    op: op_t;
    state: slot_state_t;
    cell: cell_t;
    accepted: boolean;
    complete: boolean;
  end;

  -- Chunks still to come for the bag that holds a slot.
  bag_t: record
    live: boolean;
    tenant: tenant_t;
    gen: gen_t;
    det: boolean;
    expected: array[source_t] of boolean;
    sent: array[source_t] of count_t;
    abort_sent: boolean;
  end;

var
  slot_ram: array[slot_t] of slot_state_t;
  data_ram: array[slot_t] of array[chunk_t] of cell_t;
  reference: array[slot_t] of slot_state_t;
  stage2: stage_t;
  stage3: stage_t;
  bag: array[slot_t] of bag_t;
  free_list: array[slot_t] of boolean;
  abort_done: array[slot_t] of boolean;

-- TAG CHECK
function chunk_matches(st: slot_state_t; op: op_t): boolean;
begin
  if !(st.valid & !st.aborting & st.tenant = op.tenant & st.gen = op.gen
       & st.expected[op.source] & st.received[op.source] = op.chunk) then
    return false;
  end;

  -- Deterministic terms are taken one at a time in index order.
  if st.det then
    for s: source_t do
      if s < op.source & st.expected[s] & st.received[s] != NUM_CHUNKS then
        return false;
      end;
    end;
  end;
  return true;
end;

function abort_matches(st: slot_state_t; op: op_t): boolean;
begin
  return st.valid & !st.aborting & st.tenant = op.tenant & st.gen = op.gen;
end;

function bag_done(st: slot_state_t): boolean;
begin
  for s: source_t do
    if st.expected[s] & st.received[s] != NUM_CHUNKS then
      return false;
    end;
  end;
  return true;
end;

procedure release(var st: slot_state_t);
var gen: gen_t;
begin
  gen := (st.gen + 1) % GENERATIONS;
  clear st;
  st.gen := gen;
end;

function writes_state(stage: stage_t; slot: slot_t): boolean;
begin
  return stage.op.kind != OP_NONE & stage.op.slot = slot;
end;

function writes_cell(stage: stage_t; slot: slot_t; chunk: chunk_t): boolean;
begin
  return stage.op.kind = OP_CHUNK & stage.accepted
         & stage.op.slot = slot & stage.op.chunk = chunk;
end;

-- SEQUENTIAL REFERENCE
procedure reference_apply(op: op_t);
begin
  switch op.kind
  case OP_CHUNK:
    if op.reference then
      reference[op.slot].received[op.source] := reference[op.slot].received[op.source] + 1;
      if bag_done(reference[op.slot]) then
        release(reference[op.slot]);
      end;
    end;
  case OP_ABORT:
    if abort_matches(reference[op.slot], op) then
      reference[op.slot].aborting := true;
    end;
  case OP_FREE:
    release(reference[op.slot]);
  case OP_ALLOC:
    reference[op.slot].valid := true;
    reference[op.slot].tenant := op.tenant;
    reference[op.slot].det := op.det;
    reference[op.slot].expected := op.expected;
    for s: source_t do
      reference[op.slot].received[s] := 0;
    end;
  else
  end;
end;

-- STAGE 2 COMPUTE
procedure compute(var stage: stage_t);
var first: boolean;
    src: source_t;
begin
  stage.accepted := false;
  stage.complete := false;
  src := stage.op.source;

  switch stage.op.kind
  case OP_CHUNK:
    stage.accepted := chunk_matches(stage.state, stage.op);
    assert stage.accepted = stage.op.reference "chunk verdict differs from the reference";
    if stage.accepted then
      first := true;
      for s: source_t do
        if stage.state.received[s] > stage.op.chunk then
          first := false;
        end;
      end;
      if first then
        clear stage.cell;
        stage.cell.in_order := true;
      end;
      if stage.state.det then
        for s: source_t do
          if s < src & stage.state.expected[s] & stage.cell.adds[s] = 0
             | s > src & stage.cell.adds[s] != 0 then
            stage.cell.in_order := false;
          end;
        end;
      end;
      if stage.cell.adds[src] < 2 then
        stage.cell.adds[src] := stage.cell.adds[src] + 1;
      end;
      stage.state.received[src] := stage.state.received[src] + 1;
      if bag_done(stage.state) then
        stage.complete := true;
        release(stage.state);
      end;
    end;

  case OP_ABORT:
    stage.accepted := abort_matches(stage.state, stage.op);
    if stage.accepted then
      stage.state.aborting := true;
    end;

  case OP_FREE:
    release(stage.state);

  case OP_ALLOC:
    stage.state.valid := true;
    stage.state.tenant := stage.op.tenant;
    stage.state.det := stage.op.det;
    stage.state.expected := stage.op.expected;
    for s: source_t do
      stage.state.received[s] := 0;
    end;
  else
  end;
end;

-- A freed slot's words are set to a value that fails the read-out check,
-- so a missing first write is caught without keeping old sums apart.
procedure poison(m: slot_t);
begin
  for c: chunk_t do
    for s: source_t do
      data_ram[m][c].adds[s] := 2;
    end;
    data_ram[m][c].in_order := false;
  end;
end;

-- STAGE 3 WRITE
procedure write_back(stage: stage_t);
var m: slot_t;
begin
  if stage.op.kind = OP_NONE then
    return;
  end;
  m := stage.op.slot;
  slot_ram[m] := stage.state;
  if writes_cell(stage, m, stage.op.chunk) then
    data_ram[m][stage.op.chunk] := stage.cell;
  end;

  -- The finished vector is read out here, so every word must hold each
  -- expected partial exactly once.
  if stage.complete then
    for c: chunk_t do
      for s: source_t do
        assert data_ram[m][c].adds[s] = (bag[m].expected[s] ? 1 : 0)
          "finished vector lost or repeated a partial";
      end;
      assert data_ram[m][c].in_order "deterministic terms added out of index order";
    end;
    poison(m);
    clear bag[m];
    free_list[m] := true;
  end;
  if stage.op.kind = OP_FREE then
    poison(m);
  end;
  if stage.op.kind = OP_ABORT & stage.accepted then
    abort_done[m] := true;
  end;
end;

-- ONE CYCLE
procedure cycle(op: op_t);
var next2: stage_t;
    next3: stage_t;
begin
  -- S3 to S2 bypass, then the add
  next3 := stage2;
  if writes_state(stage3, next3.op.slot) then
    next3.state := stage3.state;
  end;
  if writes_cell(stage3, next3.op.slot, next3.op.chunk) then
    next3.cell := stage3.cell;
  end;
  compute(next3);

  -- S1 read, with the S3 write of the same cycle bypassed
  clear next2;
  next2.op := op;
  if op.kind != OP_NONE then
    next2.state := slot_ram[op.slot];
    next2.cell := data_ram[op.slot][op.chunk];
    if writes_state(stage3, op.slot) then
      next2.state := stage3.state;
    end;
    if writes_cell(stage3, op.slot, op.chunk) then
      next2.cell := stage3.cell;
    end;
    reference_apply(op);
  end;

  write_back(stage3);
  stage3 := next3;
  stage2 := next2;
end;

-- START STATE
startstate
begin
  clear slot_ram;
  clear data_ram;
  clear reference;
  clear stage2;
  clear stage3;
  clear bag;
  clear abort_done;
  for m: slot_t do
    free_list[m] := true;
  end;
end;

-- ARRIVALS
rule "bubble"
  stage2.op.kind != OP_NONE | stage3.op.kind != OP_NONE
==>
var op: op_t;
begin
  clear op;
  cycle(op);
end;

ruleset m: slot_t; s: source_t do
  rule "chunk"
    bag[m].live & bag[m].expected[s] & bag[m].sent[s] < NUM_CHUNKS
    & (!bag[m].det
       | forall q: source_t do q >= s | !bag[m].expected[q] | bag[m].sent[q] = NUM_CHUNKS end)
  ==>
  var op: op_t;
  begin
    clear op;
    op.kind := OP_CHUNK;
    op.slot := m;
    op.tenant := bag[m].tenant;
    op.gen := bag[m].gen;
    op.source := s;
    op.chunk := bag[m].sent[s];
    op.reference := chunk_matches(reference[m], op);
    bag[m].sent[s] := bag[m].sent[s] + 1;
    cycle(op);
  end;
end;

-- A flagged chunk or a timeout asks for an abort, tagged like a chunk.
ruleset m: slot_t do
  rule "abort"
    bag[m].live & !bag[m].abort_sent
  ==>
  var op: op_t;
  begin
    clear op;
    op.kind := OP_ABORT;
    op.slot := m;
    op.tenant := bag[m].tenant;
    op.gen := bag[m].gen;
    bag[m].abort_sent := true;
    cycle(op);
  end;

  -- Every port has fenced and acknowledged. Chunks of the bag already
  -- forwarded are ahead of the free, and none can follow it.
  rule "free"
    abort_done[m]
  ==>
  var op: op_t;
  begin
    clear op;
    op.kind := OP_FREE;
    op.slot := m;
    abort_done[m] := false;
    clear bag[m];
    free_list[m] := true;
    cycle(op);
  end;
end;

ruleset m: slot_t; t: tenant_t; d: boolean; e0: boolean; e1: boolean do
  rule "allocate"
    free_list[m] & (e0 | e1)
  ==>
  var op: op_t;
  begin
    clear op;
    op.kind := OP_ALLOC;
    op.slot := m;
    op.tenant := t;
    op.det := d;
    op.expected[0] := e0;
    op.expected[1] := e1;
    free_list[m] := false;
    bag[m].live := true;
    bag[m].tenant := t;
    bag[m].gen := reference[m].gen;
    bag[m].det := d;
    bag[m].expected := op.expected;
    cycle(op);
  end;
end;

-- PROPERTIES
invariant "pipeline state matches the reference when idle"
  stage2.op.kind != OP_NONE | stage3.op.kind != OP_NONE
  | forall m: slot_t do
      slot_ram[m].valid = reference[m].valid & slot_ram[m].gen = reference[m].gen
      & (!reference[m].valid
         | slot_ram[m].aborting = reference[m].aborting
           & slot_ram[m].tenant = reference[m].tenant
           & slot_ram[m].det = reference[m].det
           & slot_ram[m].expected = reference[m].expected
           & slot_ram[m].received = reference[m].received)
    end;

invariant "a bag that sent every chunk and was not aborted completes"
  stage2.op.kind != OP_NONE | stage3.op.kind != OP_NONE
  | forall m: slot_t do
      !bag[m].live | bag[m].abort_sent
      | exists s: source_t do bag[m].expected[s] & bag[m].sent[s] != NUM_CHUNKS end
    end;

liveness "every slot returns to the free list"
  forall m: slot_t do free_list[m] end;
