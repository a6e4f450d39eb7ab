-- SIZES
const
  NUM_TENANTS: 2;
  NUM_RANKS: 1;
  NUM_RANK_SLOTS: 1;
  NUM_MERGE_SLOTS: 2;
  GENERATIONS: 2;
  EPOCHS: 2;
  MAILBOX_DEPTH: 2;
  COUNTER_MOD: 3;
  MAX_ROWS: 1;
  REQUEST_DEPTH: 2;
  RESPONSE_DEPTH: 1;
  MERGE_QUOTA: 1;
  RANK_QUOTA: 1;

-- CONFIGURATION
  RANK_RESET: false;
  HOST_RESET: false;
  TEARDOWN: true;
  DETERMINISTIC: false;
  POISON: false;

type
  tenant_t: scalarset(NUM_TENANTS);
  rank_t: 0..NUM_RANKS-1;
  rslot_t: scalarset(NUM_RANK_SLOTS);
  mslot_t: scalarset(NUM_MERGE_SLOTS);
  gen_t: 0..GENERATIONS-1;
  epoch_t: 0..EPOCHS-1;
  counter_t: 0..COUNTER_MOD-1;
  index_t: 0..MAX_ROWS-1;
  rows_t: 0..MAX_ROWS;
  depth_t: 0..MAILBOX_DEPTH;
  request_count_t: 0..REQUEST_DEPTH;
  response_count_t: 0..RESPONSE_DEPTH;

  -- The live bit is a checker ghost. It is cleared in every copy of a tag
  -- when the bag that made the tag frees its merge slot.
  tag_t: record
    tenant: tenant_t;
    mslot: mslot_t;
    gen: gen_t;
    det: boolean;
    live: boolean;
  end;

  request_kind_t: enum { REQ_INSTR, REQ_ABORT_SLOT, REQ_ABORT_TENANT,
                         REQ_RESET_RANK, REQ_STATUS, REQ_CHUNK };

  request_t: record
    kind: request_kind_t;
    tag: tag_t;
    rslot: rslot_t;
    first: boolean;
    last: boolean;
    abort: boolean;
    has_row: boolean;
    index: index_t;
    epoch: epoch_t;
  end;

  status_t: record
    epoch: epoch_t;
    free: array[rslot_t] of boolean;
    complete: array[rslot_t] of boolean;
    ready: array[rslot_t] of rows_t;
    counter: array[tenant_t] of counter_t;
    empty: array[tenant_t] of boolean;
  end;

  response_kind_t: enum { RSP_STATUS, RSP_CHUNK };

  response_t: record
    kind: response_kind_t;
    status: status_t;
    valid: boolean;
    tag: tag_t;
    rslot: rslot_t;
    flagged: boolean;
    rows: rows_t;
    index: index_t;
  end;

  channel_t: record
    request: array[0..REQUEST_DEPTH-1] of request_t;
    requests: request_count_t;
    response: array[0..RESPONSE_DEPTH-1] of response_t;
    responses: response_count_t;
  end;

  -- RANK ENGINE
  rank_slot_t: record
    busy: boolean;
    tag: tag_t;
    last_seen: boolean;
    aborting: boolean;
    poisoned: boolean;
    queue: array[index_t] of index_t;
    queued: rows_t;
    ready: rows_t;
  end;

  mailbox_t: record
    entry: array[0..MAILBOX_DEPTH-1] of request_t;
    count: depth_t;
  end;

  rank_t_state: record
    epoch: epoch_t;
    slot: array[rslot_t] of rank_slot_t;
    mailbox: array[tenant_t] of mailbox_t;
    counter: array[tenant_t] of counter_t;
  end;

  -- HOST MERGE AND SPLITTER
  merge_state_t: enum { M_FREE, M_SPLIT, M_WAIT, M_ABORT };

  source_t: record
    touched: boolean;
    rslot: rslot_t;
    open: boolean;
    open_first: boolean;
    open_row: boolean;
    open_index: index_t;
    ended: boolean;
    timer: boolean;
    rows: rows_t;
    received: boolean;
    terms: rows_t;
    ack_needed: boolean;
  end;

  merge_slot_t: record
    state: merge_state_t;
    tenant: tenant_t;
    gen: gen_t;
    det: boolean;
    failing: boolean;
    rows: rows_t;
    trace: array[index_t] of rank_t;
    next_term: rows_t;
    source: array[rank_t] of source_t;
  end;

  -- HOST CHANNEL PORT
  host_slot_state_t: enum { H_FREE, H_OWNED, H_FENCED };

  host_slot_t: record
    state: host_slot_state_t;
    tenant: tenant_t;
    mslot: mslot_t;
    reading: boolean;
    complete: boolean;
    ready: rows_t;
    armed: boolean;
  end;

  link_t: enum { L_UP, L_DRAIN, L_RESET, L_WAIT };

  port_t: record
    link: link_t;
    epoch: epoch_t;
    polling: boolean;
    sent: array[tenant_t] of counter_t;
    returned: array[tenant_t] of counter_t;
    slot: array[rslot_t] of host_slot_t;
    teardown_sent: array[tenant_t] of boolean;
  end;

  teardown_t: enum { T_ACTIVE, T_ENDING, T_ABORTING, T_DRAINING };

var
  rank: array[rank_t] of rank_t_state;
  channel: array[rank_t] of channel_t;
  merge: array[mslot_t] of merge_slot_t;
  port: array[rank_t] of port_t;
  teardown: array[tenant_t] of teardown_t;
  next_epoch: epoch_t;

-- HELPERS
function counter_next(c: counter_t): counter_t;
begin
  return (c + 1) % COUNTER_MOD;
end;

function outstanding(r: rank_t; t: tenant_t): counter_t;
begin
  return (port[r].sent[t] + COUNTER_MOD - port[r].returned[t]) % COUNTER_MOD;
end;

function request_room(r: rank_t): boolean;
begin
  return channel[r].requests < REQUEST_DEPTH;
end;

procedure push_request(r: rank_t; req: request_t);
begin
  assert channel[r].requests < REQUEST_DEPTH "request channel overflow";
  channel[r].request[channel[r].requests] := req;
  channel[r].requests := channel[r].requests + 1;
end;

procedure pop_request(r: rank_t);
begin
  for i := 0 to REQUEST_DEPTH - 1 do
    if i < REQUEST_DEPTH - 1 then
      channel[r].request[i] := channel[r].request[i + 1];
    end;
  end;
  clear channel[r].request[REQUEST_DEPTH - 1];
  channel[r].requests := channel[r].requests - 1;
end;

procedure push_response(r: rank_t; rsp: response_t);
begin
  assert channel[r].responses < RESPONSE_DEPTH "response channel overflow";
  channel[r].response[channel[r].responses] := rsp;
  channel[r].responses := channel[r].responses + 1;
end;

procedure pop_response(r: rank_t);
begin
  for i := 0 to RESPONSE_DEPTH - 1 do
    if i < RESPONSE_DEPTH - 1 then
      channel[r].response[i] := channel[r].response[i + 1];
    end;
  end;
  clear channel[r].response[RESPONSE_DEPTH - 1];
  channel[r].responses := channel[r].responses - 1;
end;

procedure pop_mailbox(r: rank_t; t: tenant_t);
begin
  for i := 0 to MAILBOX_DEPTH - 1 do
    if i < MAILBOX_DEPTH - 1 then
      rank[r].mailbox[t].entry[i] := rank[r].mailbox[t].entry[i + 1];
    end;
  end;
  clear rank[r].mailbox[t].entry[MAILBOX_DEPTH - 1];
  rank[r].mailbox[t].count := rank[r].mailbox[t].count - 1;
end;

-- Discarded packets count as returned credits.
procedure discard_mailbox(r: rank_t; t: tenant_t);
begin
  while rank[r].mailbox[t].count > 0 do
    pop_mailbox(r, t);
    rank[r].counter[t] := counter_next(rank[r].counter[t]);
  end;
end;

-- Retire the ghost of every copy of a merge slot tag.
procedure kill_tag(var tag: tag_t; m: mslot_t);
begin
  if tag.live & tag.mslot = m then
    tag.live := false;
  end;
end;

procedure kill_bag(m: mslot_t);
begin
  for r: rank_t do
    for i := 0 to REQUEST_DEPTH - 1 do
      kill_tag(channel[r].request[i].tag, m);
    end;
    for i := 0 to RESPONSE_DEPTH - 1 do
      kill_tag(channel[r].response[i].tag, m);
    end;
    for s: rslot_t do
      kill_tag(rank[r].slot[s].tag, m);
    end;
    for t: tenant_t do
      for i := 0 to MAILBOX_DEPTH - 1 do
        kill_tag(rank[r].mailbox[t].entry[i].tag, m);
      end;
    end;
  end;
end;

function merge_tag(m: mslot_t): tag_t;
var tag: tag_t;
begin
  clear tag;
  tag.tenant := merge[m].tenant;
  tag.mslot := m;
  tag.gen := merge[m].gen;
  tag.det := merge[m].det;
  tag.live := true;
  return tag;
end;

function tenant_bags(t: tenant_t): 0..NUM_MERGE_SLOTS;
var n: 0..NUM_MERGE_SLOTS;
begin
  n := 0;
  for m: mslot_t do
    if merge[m].state != M_FREE & merge[m].tenant = t then
      n := n + 1;
    end;
  end;
  return n;
end;

function tenant_rank_slots(r: rank_t; t: tenant_t): 0..NUM_RANK_SLOTS;
var n: 0..NUM_RANK_SLOTS;
begin
  n := 0;
  for s: rslot_t do
    if port[r].slot[s].state != H_FREE & port[r].slot[s].tenant = t then
      n := n + 1;
    end;
  end;
  return n;
end;

function splitting(t: tenant_t): boolean;
begin
  for m: mslot_t do
    if merge[m].state = M_SPLIT & merge[m].tenant = t then
      return true;
    end;
  end;
  return false;
end;

-- Rank side: free a slot once nothing of its bag can still reach it.
procedure rank_try_free(r: rank_t; s: rslot_t);
begin
  if rank[r].slot[s].busy & rank[r].slot[s].aborting
     & rank[r].slot[s].last_seen & rank[r].slot[s].ready = rank[r].slot[s].queued then
    clear rank[r].slot[s];
  end;
end;

-- Merge side: free a slot and move its generation on.
procedure merge_free(m: mslot_t);
var gen: gen_t;
begin
  gen := (merge[m].gen + 1) % GENERATIONS;
  kill_bag(m);
  clear merge[m];
  merge[m].gen := gen;
end;

-- Abort request from any cause. A bag still being split is ended first.
procedure merge_abort(m: mslot_t);
begin
  if merge[m].state = M_SPLIT then
    merge[m].failing := true;
  elsif merge[m].state = M_WAIT then
    merge[m].state := M_ABORT;
    for r: rank_t do
      if merge[m].source[r].touched & !merge[m].source[r].received then
        merge[m].source[r].ack_needed := true;
      end;
    end;
  end;
end;

procedure merge_try_finish(m: mslot_t);
var done: boolean;
begin
  if merge[m].state = M_WAIT then
    done := true;
    for r: rank_t do
      if merge[m].source[r].touched & !merge[m].source[r].received then
        done := false;
      end;
    end;
    if done then
      merge_free(m);
    end;
  elsif merge[m].state = M_ABORT then
    done := true;
    for r: rank_t do
      if merge[m].source[r].ack_needed then
        done := false;
      end;
    end;
    if done then
      merge_free(m);
    end;
  end;
end;

-- Link start: abort every bag with state at the rank and fence its slots.
procedure link_start(r: rank_t);
var req: request_t;
begin
  port[r].link := L_RESET;
  for s: rslot_t do
    if port[r].slot[s].state != H_FREE then
      port[r].slot[s].state := H_FENCED;
      port[r].slot[s].reading := false;
    end;
  end;
  for m: mslot_t do
    if merge[m].state != M_FREE & merge[m].source[r].touched
       & !merge[m].source[r].received then
      merge[m].source[r].ended := true;
      merge[m].source[r].open := false;
      merge_abort(m);
      merge[m].source[r].received := true;
      merge[m].source[r].ack_needed := false;
      merge_try_finish(m);
    end;
  end;
end;

-- START STATE
startstate
begin
  clear rank;
  clear channel;
  clear merge;
  clear port;
  for t: tenant_t do
    teardown[t] := T_ACTIVE;
  end;
  next_epoch := 1;
  for r: rank_t do
    port[r].link := L_RESET;
  end;
end;

-- SPLITTER
ruleset t: tenant_t; m: mslot_t; d: boolean do
  rule "bag start"
    (DETERMINISTIC | !d) & merge[m].state = M_FREE & teardown[t] = T_ACTIVE & !splitting(t)
    & tenant_bags(t) < MERGE_QUOTA
  ==>
  var gen: gen_t;
  begin
    gen := merge[m].gen;
    clear merge[m];
    merge[m].state := M_SPLIT;
    merge[m].tenant := t;
    merge[m].gen := gen;
    merge[m].det := d;
  end;
end;

ruleset m: mslot_t; r: rank_t; s: rslot_t do
  rule "index to new rank"
    merge[m].state = M_SPLIT & !merge[m].failing & merge[m].rows < MAX_ROWS
    & !merge[m].source[r].touched & port[r].link = L_UP
    & port[r].slot[s].state = H_FREE
    & tenant_rank_slots(r, merge[m].tenant) < RANK_QUOTA
    & outstanding(r, merge[m].tenant) + 2 <= MAILBOX_DEPTH
  ==>
  begin
    port[r].slot[s].state := H_OWNED;
    port[r].slot[s].tenant := merge[m].tenant;
    port[r].slot[s].mslot := m;
    merge[m].source[r].touched := true;
    merge[m].source[r].rslot := s;
    merge[m].source[r].open := true;
    merge[m].source[r].open_first := true;
    merge[m].source[r].open_row := true;
    merge[m].source[r].open_index := merge[m].rows;
    merge[m].source[r].rows := 1;
    port[r].sent[merge[m].tenant] := counter_next(port[r].sent[merge[m].tenant]);
    merge[m].trace[merge[m].rows] := r;
    merge[m].rows := merge[m].rows + 1;
  end;
end;

ruleset m: mslot_t; r: rank_t do
  rule "index to touched rank"
    merge[m].state = M_SPLIT & !merge[m].failing & merge[m].rows < MAX_ROWS
    & merge[m].source[r].touched & !merge[m].source[r].open
    & !merge[m].source[r].ended & port[r].link = L_UP
    & outstanding(r, merge[m].tenant) + 2 <= MAILBOX_DEPTH
  ==>
  begin
    merge[m].source[r].open := true;
    merge[m].source[r].open_first := false;
    merge[m].source[r].open_row := true;
    merge[m].source[r].open_index := merge[m].rows;
    merge[m].source[r].rows := merge[m].source[r].rows + 1;
    port[r].sent[merge[m].tenant] := counter_next(port[r].sent[merge[m].tenant]);
    merge[m].trace[merge[m].rows] := r;
    merge[m].rows := merge[m].rows + 1;
  end;

  -- A full packet or a close marker on a tenant switch sends it short.
  rule "close packet"
    merge[m].state = M_SPLIT & merge[m].source[r].open & request_room(r)
  ==>
  var req: request_t;
  begin
    clear req;
    req.kind := REQ_INSTR;
    req.tag := merge_tag(m);
    req.rslot := merge[m].source[r].rslot;
    req.first := merge[m].source[r].open_first;
    req.has_row := merge[m].source[r].open_row;
    req.index := merge[m].source[r].open_index;
    push_request(r, req);
    merge[m].source[r].open := false;
  end;

  -- Bag end closes the open packet with the last flag, or sends an end-only
  -- packet on the credit held back for it.
  rule "bag end marker"
    merge[m].state = M_SPLIT & merge[m].source[r].touched
    & !merge[m].source[r].ended & request_room(r)
    & (merge[m].source[r].open | outstanding(r, merge[m].tenant) < MAILBOX_DEPTH)
  ==>
  var req: request_t;
  begin
    clear req;
    req.kind := REQ_INSTR;
    req.tag := merge_tag(m);
    req.rslot := merge[m].source[r].rslot;
    req.last := true;
    req.abort := merge[m].failing;
    if merge[m].source[r].open then
      req.first := merge[m].source[r].open_first;
      req.has_row := merge[m].source[r].open_row;
      req.index := merge[m].source[r].open_index;
    else
      port[r].sent[merge[m].tenant] := counter_next(port[r].sent[merge[m].tenant]);
    end;
    push_request(r, req);
    merge[m].source[r].open := false;
    merge[m].source[r].ended := true;
    merge[m].source[r].timer := true;
  end;
end;

ruleset m: mslot_t do
  -- A bag aborted before its first index has no source to end, so it ends
  -- at once. Teardown can abort a bag in that state.
  rule "bag end"
    merge[m].state = M_SPLIT & (merge[m].rows > 0 | merge[m].failing)
    & forall r: rank_t do !merge[m].source[r].touched | merge[m].source[r].ended end
  ==>
  var failing: boolean;
  begin
    failing := merge[m].failing;
    merge[m].state := M_WAIT;
    if failing then
      merge_abort(m);
    end;
    merge_try_finish(m);
  end;

  rule "splitter abort"
    merge[m].state = M_SPLIT & !merge[m].failing & merge[m].rows > 0
  ==>
  begin
    merge[m].failing := true;
  end;
end;

-- MERGE GRANTS AND TIMEOUT
ruleset m: mslot_t; r: rank_t do
  rule "timeout"
    merge[m].state = M_WAIT & merge[m].source[r].timer
    & !merge[m].source[r].received
  ==>
  begin
    merge_abort(m);
  end;

  rule "grant partial"
    merge[m].state = M_WAIT & !merge[m].det & merge[m].source[r].touched
    & !merge[m].source[r].received & port[r].link = L_UP
    & port[r].slot[merge[m].source[r].rslot].state = H_OWNED
    & port[r].slot[merge[m].source[r].rslot].complete
    & !port[r].slot[merge[m].source[r].rslot].reading & request_room(r)
  ==>
  var req: request_t;
  begin
    clear req;
    req.kind := REQ_CHUNK;
    req.rslot := merge[m].source[r].rslot;
    push_request(r, req);
    port[r].slot[req.rslot].reading := true;
    port[r].slot[req.rslot].complete := false;
  end;

  rule "grant term"
    merge[m].state != M_FREE & merge[m].state != M_ABORT & merge[m].det
    & merge[m].next_term < merge[m].rows & merge[m].trace[merge[m].next_term] = r
    & port[r].link = L_UP
    & port[r].slot[merge[m].source[r].rslot].state = H_OWNED
    & port[r].slot[merge[m].source[r].rslot].ready > 0
    & !port[r].slot[merge[m].source[r].rslot].reading & request_room(r)
  ==>
  var req: request_t;
  begin
    clear req;
    req.kind := REQ_CHUNK;
    req.rslot := merge[m].source[r].rslot;
    push_request(r, req);
    port[r].slot[req.rslot].reading := true;
    port[r].slot[req.rslot].ready := port[r].slot[req.rslot].ready - 1;
  end;
end;

-- CHANNEL PORT
ruleset r: rank_t do
  rule "poll status"
    !port[r].polling & request_room(r) & (port[r].link = L_UP | port[r].link = L_WAIT)
  ==>
  var req: request_t;
  begin
    clear req;
    req.kind := REQ_STATUS;
    push_request(r, req);
    port[r].polling := true;
    for s: rslot_t do
      if port[r].slot[s].state = H_FENCED then
        port[r].slot[s].armed := true;
      end;
    end;
  end;

  -- After a host reset no read is issued until every earlier read has
  -- returned, because a status taken before the reset can show the epoch
  -- about to be assigned again.
  rule "port drained"
    port[r].link = L_DRAIN & channel[r].responses = 0
    & forall i: 0..REQUEST_DEPTH-1 do
        i >= channel[r].requests
        | channel[r].request[i].kind != REQ_STATUS & channel[r].request[i].kind != REQ_CHUNK
      end
  ==>
  begin
    port[r].link := L_RESET;
  end;

  rule "send reset rank"
    port[r].link = L_RESET & request_room(r)
  ==>
  var req: request_t;
  begin
    clear req;
    req.kind := REQ_RESET_RANK;
    req.epoch := next_epoch;
    port[r].epoch := next_epoch;
    next_epoch := next_epoch % (EPOCHS - 1) + 1;
    push_request(r, req);
    port[r].link := L_WAIT;
  end;
end;

-- Abort at one port: send abort slot, fence the rank slot, acknowledge.
ruleset m: mslot_t; r: rank_t do
  rule "port abort slot"
    merge[m].state = M_ABORT & merge[m].source[r].ack_needed
    & port[r].link = L_UP & request_room(r)
    & teardown[merge[m].tenant] = T_ACTIVE
  ==>
  var req: request_t;
  begin
    clear req;
    req.kind := REQ_ABORT_SLOT;
    req.rslot := merge[m].source[r].rslot;
    push_request(r, req);
    port[r].slot[req.rslot].state := H_FENCED;
    port[r].slot[req.rslot].reading := false;
    merge[m].source[r].ack_needed := false;
    merge_try_finish(m);
  end;
end;

-- TENANT TEARDOWN
ruleset t: tenant_t do
  rule "teardown request"
    TEARDOWN & teardown[t] = T_ACTIVE
  ==>
  begin
    teardown[t] := T_ENDING;
    for m: mslot_t do
      if merge[m].state != M_FREE & merge[m].tenant = t then
        merge_abort(m);
      end;
    end;
  end;

  rule "teardown bags ended"
    teardown[t] = T_ENDING & !splitting(t)
  ==>
  begin
    teardown[t] := T_ABORTING;
    for r: rank_t do
      port[r].teardown_sent[t] := false;
    end;
  end;

  rule "teardown done"
    teardown[t] = T_DRAINING
    & forall r: rank_t do
        port[r].link = L_UP & tenant_rank_slots(r, t) = 0 & outstanding(r, t) = 0
      end
  ==>
  begin
    teardown[t] := T_ACTIVE;
  end;
end;

ruleset t: tenant_t; r: rank_t do
  rule "port abort tenant"
    teardown[t] = T_ABORTING & !port[r].teardown_sent[t] & request_room(r)
    & port[r].link = L_UP
  ==>
  var req: request_t;
  begin
    clear req;
    req.kind := REQ_ABORT_TENANT;
    req.tag.tenant := t;
    push_request(r, req);
    port[r].teardown_sent[t] := true;
    for s: rslot_t do
      if port[r].slot[s].state = H_OWNED & port[r].slot[s].tenant = t then
        port[r].slot[s].state := H_FENCED;
        port[r].slot[s].reading := false;
      end;
    end;
    for m: mslot_t do
      if merge[m].state = M_ABORT & merge[m].tenant = t then
        merge[m].source[r].ack_needed := false;
        merge_try_finish(m);
      end;
    end;
    if forall q: rank_t do port[q].teardown_sent[t] end then
      teardown[t] := T_DRAINING;
    end;
  end;
end;

-- A link start during teardown covers the abort tenant at that rank.
ruleset t: tenant_t; r: rank_t do
  rule "teardown link start"
    teardown[t] = T_ABORTING & !port[r].teardown_sent[t] & port[r].link != L_UP
  ==>
  begin
    port[r].teardown_sent[t] := true;
    if forall q: rank_t do port[q].teardown_sent[t] end then
      teardown[t] := T_DRAINING;
    end;
  end;
end;

-- HOST RECEIVES
ruleset r: rank_t do
  rule "receive status"
    channel[r].responses > 0 & channel[r].response[0].kind = RSP_STATUS
  ==>
  var st: status_t;
      clean: boolean;
  begin
    st := channel[r].response[0].status;
    pop_response(r);
    port[r].polling := false;

    if port[r].link = L_WAIT then
      clean := st.epoch = port[r].epoch;
      for s: rslot_t do
        clean := clean & st.free[s];
      end;
      for t: tenant_t do
        clean := clean & st.empty[t];
      end;
      if clean then
        port[r].link := L_UP;
        for t: tenant_t do
          port[r].sent[t] := st.counter[t];
          port[r].returned[t] := st.counter[t];
        end;
        for s: rslot_t do
          clear port[r].slot[s];
        end;
      end;
    elsif port[r].link = L_UP then
      if st.epoch != port[r].epoch then
        link_start(r);
      else
        for t: tenant_t do
          port[r].returned[t] := st.counter[t];
          assert outstanding(r, t) <= MAILBOX_DEPTH "credit counter out of range";
        end;
        for s: rslot_t do
          -- Only a status read issued after the fence can release it.
          if port[r].slot[s].state = H_FENCED & port[r].slot[s].armed & st.free[s] then
            clear port[r].slot[s];
          elsif port[r].slot[s].state = H_OWNED & !port[r].slot[s].reading then
            port[r].slot[s].complete := st.complete[s];
            port[r].slot[s].ready := st.ready[s];
          end;
        end;
      end;
    end;
  end;

  rule "receive chunk"
    channel[r].responses > 0 & channel[r].response[0].kind = RSP_CHUNK
  ==>
  var rsp: response_t;
      s: rslot_t;
      m: mslot_t;
      ok: boolean;
  begin
    rsp := channel[r].response[0];
    pop_response(r);
    s := rsp.rslot;

    if port[r].link = L_UP & port[r].slot[s].state = H_OWNED & port[r].slot[s].reading then
      port[r].slot[s].reading := false;
      m := port[r].slot[s].mslot;
      ok := rsp.valid & merge[m].state != M_FREE & rsp.tag.tenant = merge[m].tenant
            & rsp.tag.gen = merge[m].gen & rsp.tag.mslot = m
            & merge[m].source[r].touched & merge[m].source[r].rslot = s
            & !merge[m].source[r].received & merge[m].state != M_ABORT;
      if ok then
        assert rsp.tag.live "stale chunk accepted by the merge";
        if rsp.flagged then
          merge[m].source[r].received := true;
          clear port[r].slot[s];
          merge_abort(m);
          merge_try_finish(m);
        elsif merge[m].det then
          assert rsp.index = merge[m].next_term "term out of index order";
          merge[m].next_term := merge[m].next_term + 1;
          merge[m].source[r].terms := merge[m].source[r].terms + 1;
          if merge[m].source[r].ended & merge[m].source[r].terms = merge[m].source[r].rows then
            merge[m].source[r].received := true;
            clear port[r].slot[s];
          end;
          merge_try_finish(m);
        else
          assert rsp.rows = merge[m].source[r].rows "partial lost or duplicated a row";
          merge[m].source[r].received := true;
          clear port[r].slot[s];
          merge_try_finish(m);
        end;
      end;
    end;
  end;
end;

-- RANK ENGINE
ruleset r: rank_t do
  rule "rank packet arrives"
    channel[r].requests > 0
    & (channel[r].request[0].kind != REQ_STATUS & channel[r].request[0].kind != REQ_CHUNK
       | channel[r].responses < RESPONSE_DEPTH)
  ==>
  var req: request_t;
      rsp: response_t;
      t: tenant_t;
      s: rslot_t;
  begin
    req := channel[r].request[0];
    pop_request(r);
    t := req.tag.tenant;
    s := req.rslot;
    clear rsp;

    switch req.kind
    case REQ_INSTR:
      if rank[r].epoch != 0 then
        assert rank[r].mailbox[t].count < MAILBOX_DEPTH "instruction without credit";
        rank[r].mailbox[t].entry[rank[r].mailbox[t].count] := req;
        rank[r].mailbox[t].count := rank[r].mailbox[t].count + 1;

        -- The slot is taken when its first instruction is written, so that an
        -- abort slot can tell a bag still queued from a slot already freed.
        if req.first then
          assert !rank[r].slot[s].busy "first instruction for a busy rank slot";
          rank[r].slot[s].busy := true;
          rank[r].slot[s].tag := req.tag;
        else
          assert rank[r].slot[s].busy "instruction for a free rank slot";
          assert rank[r].slot[s].tag = req.tag "instruction for a rank slot held by another bag";
        end;
      end;

    case REQ_ABORT_SLOT:
      if rank[r].epoch != 0 & rank[r].slot[s].busy then
        rank[r].slot[s].aborting := true;
        rank_try_free(r, s);
      end;

    case REQ_ABORT_TENANT:
      if rank[r].epoch != 0 then
        discard_mailbox(r, t);
        for q: rslot_t do
          if rank[r].slot[q].busy & rank[r].slot[q].tag.tenant = t then
            rank[r].slot[q].aborting := true;
            rank[r].slot[q].last_seen := true;
            rank_try_free(r, q);
          end;
        end;
      end;

    case REQ_RESET_RANK:
      for q: rslot_t do
        clear rank[r].slot[q];
      end;
      for u: tenant_t do
        discard_mailbox(r, u);
      end;
      rank[r].epoch := req.epoch;

    case REQ_STATUS:
      rsp.kind := RSP_STATUS;
      rsp.status.epoch := rank[r].epoch;
      for q: rslot_t do
        rsp.status.free[q] := !rank[r].slot[q].busy;
        rsp.status.complete[q] := rank[r].slot[q].busy & !rank[r].slot[q].aborting
          & !rank[r].slot[q].tag.det & rank[r].slot[q].last_seen
          & rank[r].slot[q].ready = rank[r].slot[q].queued;
        if rank[r].slot[q].busy & !rank[r].slot[q].aborting & rank[r].slot[q].tag.det then
          rsp.status.ready[q] := rank[r].slot[q].ready;
        end;
      end;
      for u: tenant_t do
        rsp.status.counter[u] := rank[r].counter[u];
        rsp.status.empty[u] := rank[r].mailbox[u].count = 0;
      end;
      push_response(r, rsp);

    case REQ_CHUNK:
      rsp.kind := RSP_CHUNK;
      rsp.rslot := s;
      if rank[r].epoch != 0 & rank[r].slot[s].busy & !rank[r].slot[s].aborting then
        rsp.tag := rank[r].slot[s].tag;
        rsp.flagged := rank[r].slot[s].poisoned;
        if rank[r].slot[s].tag.det then
          if rank[r].slot[s].ready > 0 then
            rsp.valid := true;
            rsp.index := rank[r].slot[s].queue[0];
            for i: index_t do
              if i < MAX_ROWS - 1 then
                rank[r].slot[s].queue[i] := rank[r].slot[s].queue[i + 1];
              end;
            end;
            rank[r].slot[s].queue[MAX_ROWS - 1] := 0;
            rank[r].slot[s].queued := rank[r].slot[s].queued - 1;
            rank[r].slot[s].ready := rank[r].slot[s].ready - 1;
            if rank[r].slot[s].last_seen & rank[r].slot[s].queued = 0 then
              clear rank[r].slot[s];
            end;
          end;
        elsif rank[r].slot[s].last_seen & rank[r].slot[s].ready = rank[r].slot[s].queued then
          rsp.valid := true;
          rsp.rows := rank[r].slot[s].ready;
          clear rank[r].slot[s];
        end;
      end;
      if !rsp.valid then
        clear rsp;
        rsp.kind := RSP_CHUNK;
        rsp.rslot := s;
      end;
      push_response(r, rsp);
    end;
  end;
end;

-- Decoder pops the head packet of the tenant picked by the scheduler.
ruleset r: rank_t; t: tenant_t do
  rule "rank decode"
    rank[r].epoch != 0 & rank[r].mailbox[t].count > 0
  ==>
  var req: request_t;
      s: rslot_t;
  begin
    req := rank[r].mailbox[t].entry[0];
    pop_mailbox(r, t);
    rank[r].counter[t] := counter_next(rank[r].counter[t]);
    s := req.rslot;

    assert rank[r].slot[s].busy & rank[r].slot[s].tag = req.tag
      "decoded instruction does not belong to its rank slot";

    if rank[r].slot[s].aborting then
      if req.last then
        rank[r].slot[s].last_seen := true;
      end;
      rank_try_free(r, s);
    else
      if req.has_row then
        rank[r].slot[s].queue[rank[r].slot[s].queued] := req.index;
        rank[r].slot[s].queued := rank[r].slot[s].queued + 1;
      end;
      if req.last then
        rank[r].slot[s].last_seen := true;
        if req.tag.det & rank[r].slot[s].queued = 0 then
          clear rank[r].slot[s];
        end;
      end;
    end;
  end;
end;

-- Rows are reduced, or become terms, in allocation order.
ruleset r: rank_t; s: rslot_t; p: boolean do
  rule "rank reduce row"
    (POISON | !p) & rank[r].slot[s].busy & rank[r].slot[s].ready < rank[r].slot[s].queued
  ==>
  begin
    rank[r].slot[s].ready := rank[r].slot[s].ready + 1;
    if p then
      rank[r].slot[s].poisoned := true;
    end;
    rank_try_free(r, s);
  end;
end;

-- FAULTS
ruleset r: rank_t do
  rule "rank reset"
    RANK_RESET
  ==>
  begin
    clear rank[r];
  end;
end;

rule "host reset"
  HOST_RESET
==>
begin
  for m: mslot_t do
    kill_bag(m);
  end;
  clear merge;
  clear port;
  for t: tenant_t do
    teardown[t] := T_ACTIVE;
  end;
  next_epoch := 1;
  for r: rank_t do
    port[r].link := L_DRAIN;
  end;
end;

-- PROPERTIES
invariant "merge slot tenant within quota"
  forall t: tenant_t do tenant_bags(t) <= MERGE_QUOTA end;

invariant "rank slot serves one bag"
  forall r: rank_t do forall s: rslot_t do
  forall m1: mslot_t do forall m2: mslot_t do
    m1 = m2
    | !(merge[m1].state != M_FREE & merge[m1].source[r].touched
        & !merge[m1].source[r].received & merge[m1].source[r].rslot = s
        & merge[m2].state != M_FREE & merge[m2].source[r].touched
        & !merge[m2].source[r].received & merge[m2].source[r].rslot = s
        & (merge[m1].state != M_ABORT | merge[m2].state != M_ABORT))
  end end end end;

invariant "owned rank slot points at its bag"
  forall r: rank_t do forall s: rslot_t do
    port[r].slot[s].state != H_OWNED
    | (merge[port[r].slot[s].mslot].state != M_FREE
       & merge[port[r].slot[s].mslot].source[r].touched
       & merge[port[r].slot[s].mslot].source[r].rslot = s)
  end end;

liveness "every bag ends and every link and teardown finishes"
  (forall m: mslot_t do merge[m].state = M_FREE end)
  & (forall r: rank_t do port[r].link = L_UP end)
  & (forall t: tenant_t do teardown[t] = T_ACTIVE end);
