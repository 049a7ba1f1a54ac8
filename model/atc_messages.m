-- Translation cache message model

const
  PAGES: 2;
  ENTRIES: 2;
  SLOTS: 2;
  STREAMS: 2;
  RUNS: 1;
  CHANGES: 1;
  BURSTS: 2;
  INVS: 2;
  PR_ALLOC: 1;

  -- Design choices, each of which gives a counterexample when cleared
  VICTIM_NEEDS_IDLE: true;
  STALE_ON_OVERLAP: true;
  GIVE_BACK_ON_STOP: true;
  FORCED_OWN_SLOT: true;
  FORCED_STALES_OLDER: true;
  FORCED_ASKS_AGAIN: true;
  INSTALL_OVER_HIDES_OLD: true;
  INVAL_MATCHES_INVISIBLE: true;

type
  page_t: 0..PAGES-1;
  entry_t: 0..ENTRIES-1;
  slot_t: 0..SLOTS-1;
  stream_t: 0..STREAMS-1;
  burst_t: 0..BURSTS-1;
  inv_t: 0..INVS-1;
  count_t: 0..STREAMS*BURSTS;
  killer_t: 0..INVS;
  perm_t: enum { P_NONE, P_READ, P_WRITE };
  -- INVALID and FAILURE end the stream alike, so the model has one of them
  code_t: enum { PR_SUCCESS, PR_FAILURE };

  -- One copy of a translation. Field kill names the invalidation (seq + 1)
  -- that covers it, and dead is set once that invalidation has completed.
  trans_t: record
    page: page_t;
    perm: perm_t;
    kill: killer_t;
    dead: boolean;
  end;

  entry_rec: record
    valid: boolean;
    visible: boolean;
    matched: boolean;
    inuse: count_t;
    tr: trans_t;
  end;

  slot_state_t: enum { SLOT_FREE, SLOT_SENT, SLOT_PARKED };
  slot_rec: record
    state: slot_state_t;
    page: page_t;
    stale: boolean;
    forced: boolean;
    tr: trans_t;
  end;

  -- A burst is stopped while its stream waits for a page response. Field
  -- forced marks the first lookup after SUCCESS, and final a burst whose
  -- next fault ends the stream.
  burst_state_t: enum { B_IDLE, B_LOOKUP, B_WAIT, B_HOLD, B_OUT, B_STOP };
  burst_rec: record
    state: burst_state_t;
    page: page_t;
    forced: boolean;
    final: boolean;
    slot: slot_t;
    entry: entry_t;
    tr: trans_t;
  end;

  -- Field changed is set when the agent takes the faulting page's access
  -- away after its SUCCESS response.
  stream_state_t: enum { S_IDLE, S_RUN, S_STOP, S_PR };
  stream_rec: record
    state: stream_state_t;
    write: boolean;
    fault_at: burst_t;
    changed: boolean;
    burst: array [burst_t] of burst_rec;
  end;

  inv_rec: record
    all: boolean;
    page: page_t;
    seq: inv_t;
  end;

  inv_queue_t: record
    count: 0..INVS;
    item: array [inv_t] of inv_rec;
  end;

  cpl_msg: record
    valid: boolean;
    tr: trans_t;
  end;

  -- The agent holds a page request while it handles it. Phase PR_NEW may
  -- go through an invalidation (PR_INV) before the answer (PR_READY).
  pr_phase_t: enum { PR_NEW, PR_INV, PR_READY };
  pr_msg: record
    valid: boolean;
    page: page_t;
    write: boolean;
    phase: pr_phase_t;
    inv_seq: inv_t;
  end;

  prs_msg: record
    valid: boolean;
    code: code_t;
  end;

var
  perm: array [page_t] of perm_t;
  next_seq: inv_t;
  expect_seq: inv_t;
  issued: 0..INVS;
  pr_out: 0..STREAMS;
  cpl_chan: array [slot_t] of cpl_msg;
  pr_chan: array [stream_t] of pr_msg;
  prs_chan: array [stream_t] of prs_msg;
  inv_req_q: inv_queue_t;
  inv_cpl_q: inv_queue_t;
  entries: array [entry_t] of entry_rec;
  slots: array [slot_t] of slot_rec;
  streams: array [stream_t] of stream_rec;
  runs: array [stream_t] of 0..RUNS;
  changes: 0..CHANGES;
  inv_busy: boolean;
  inv_cur: inv_rec;

-- Helpers

function grants(p: perm_t; write: boolean): boolean;
begin
  if write then
    return p = P_WRITE;
  end;
  return p != P_NONE;
end;

function inv_hits(inv: inv_rec; page: page_t): boolean;
begin
  return inv.all | inv.page = page;
end;

procedure mark_pending(var tr: trans_t; inv: inv_rec);
begin
  if tr.kill = 0 & !tr.dead & inv_hits(inv, tr.page) then
    tr.kill := inv.seq + 1;
  end;
end;

procedure mark_dead(var tr: trans_t; seq: inv_t);
begin
  if tr.kill = seq + 1 then
    tr.kill := 0;
    tr.dead := true;
  end;
end;

procedure queue_push(var q: inv_queue_t; inv: inv_rec);
begin
  assert q.count < INVS "invalidation queue overflow";
  q.item[q.count] := inv;
  q.count := q.count + 1;
end;

procedure queue_pop(var q: inv_queue_t);
begin
  for i: inv_t do
    if i < INVS - 1 then
      q.item[i] := q.item[i + 1];
    end;
  end;
  undefine q.item[INVS - 1];
  q.count := q.count - 1;
end;

function holds(s: stream_t; b: burst_t): boolean;
begin
  return streams[s].burst[b].state = B_HOLD | streams[s].burst[b].state = B_OUT;
end;

procedure burst_idle(s: stream_t; b: burst_t);
begin
  undefine streams[s].burst[b];
  streams[s].burst[b].state := B_IDLE;
end;

-- Park a burst until its stream resumes, keeping only its page
procedure burst_stop(s: stream_t; b: burst_t);
var
  page: page_t;
begin
  page := streams[s].burst[b].page;
  undefine streams[s].burst[b];
  streams[s].burst[b].state := B_STOP;
  streams[s].burst[b].page := page;
end;

-- Free the invisible entries whose count has drained. The RTL takes a cycle
-- for this, which only delays a victim.
procedure free_drained();
begin
  for e: entry_t do
    if entries[e].valid & !entries[e].visible & entries[e].inuse = 0 then
      undefine entries[e];
      entries[e].valid := false;
    end;
  end;
end;

-- Give back the in-use count of a burst that was looked up and not issued
procedure give_back(s: stream_t; b: burst_t);
var
  e: entry_t;
begin
  e := streams[s].burst[b].entry;
  assert entries[e].valid & entries[e].inuse > 0 "give-back of an unused entry";
  entries[e].inuse := entries[e].inuse - 1;
  free_drained();
end;

procedure stream_idle(s: stream_t);
begin
  undefine streams[s];
  streams[s].state := S_IDLE;
  for b: burst_t do
    burst_idle(s, b);
  end;
end;

-- End the stream at burst b: it and every later burst leave, and earlier
-- bursts still issue and retire
procedure stream_end_at(s: stream_t; b: burst_t);
begin
  for j: burst_t do
    if j >= b then
      if streams[s].burst[j].state = B_HOLD then
        give_back(s, j);
      end;
      burst_idle(s, j);
    end;
  end;
  streams[s].state := S_RUN;
  undefine streams[s].fault_at;
  streams[s].changed := false;
end;

-- A burst meets a fault. The first one stops the stream there and waits for
-- a page request, and one after SUCCESS ends the stream.
procedure burst_fault(s: stream_t; b: burst_t);
begin
  if streams[s].burst[b].final then
    assert streams[s].changed "FAULT after SUCCESS although the page kept its access";
    stream_end_at(s, b);
  else
    assert streams[s].state = S_RUN | (streams[s].state = S_STOP & b < streams[s].fault_at)
      "fault behind the faulting burst";
    streams[s].state := S_STOP;
    streams[s].fault_at := b;
    for j: burst_t do
      if j >= b then
        if streams[s].burst[j].state = B_HOLD then
          if GIVE_BACK_ON_STOP then
            give_back(s, j);
            burst_stop(s, j);
          end;
        elsif streams[s].burst[j].state != B_IDLE then
          burst_stop(s, j);
        end;
      end;
    end;
  end;
end;

procedure slot_free(s: slot_t);
begin
  undefine slots[s];
  slots[s].state := SLOT_FREE;
end;

-- The agent answers a translation request as it takes it. An answer made
-- later is never older, so this keeps every case of an old answer in flight.
procedure send_request(s: slot_t);
begin
  assert !cpl_chan[s].valid "tag reused while busy";
  cpl_chan[s].valid := true;
  cpl_chan[s].tr.page := slots[s].page;
  cpl_chan[s].tr.perm := perm[slots[s].page];
  cpl_chan[s].tr.kill := 0;
  cpl_chan[s].tr.dead := false;
end;

-- Free a slot and send its waiters back to look up, or fail them
procedure slot_resolve(s: slot_t; fault: boolean);
begin
  for t: stream_t do
    for b: burst_t do
      if streams[t].burst[b].state = B_WAIT then
        if streams[t].burst[b].slot = s then
          if fault then
            burst_fault(t, b);
          else
            streams[t].burst[b].state := B_LOOKUP;
            undefine streams[t].burst[b].slot;
          end;
        end;
      end;
    end;
  end;
  slot_free(s);
end;

-- Drop a stale answer. A forced request asks again and keeps its waiters,
-- because they must not fall back on an entry older than their SUCCESS.
procedure slot_drop(s: slot_t);
begin
  if FORCED_ASKS_AGAIN & slots[s].forced then
    slots[s].state := SLOT_SENT;
    slots[s].stale := false;
    undefine slots[s].tr;
    send_request(s);
  else
    slot_resolve(s, false);
  end;
end;

function victim_ok(e: entry_t): boolean;
begin
  if !entries[e].valid then
    return true;
  end;
  if VICTIM_NEEDS_IDLE then
    return entries[e].visible & entries[e].inuse = 0;
  end;
  return entries[e].visible;
end;

function find_victim(): entry_t;
begin
  for e: entry_t do
    if !entries[e].valid then
      return e;
    end;
  end;
  for e: entry_t do
    if victim_ok(e) then
      return e;
    end;
  end;
  return ENTRIES;
end;

function victim_free(): boolean;
begin
  for e: entry_t do
    if victim_ok(e) then
      return true;
    end;
  end;
  return false;
end;

procedure install(s: slot_t);
var
  v: entry_t;
begin
  v := find_victim();
  if INSTALL_OVER_HIDES_OLD then
    for e: entry_t do
      if e != v & entries[e].valid & entries[e].visible & entries[e].tr.page = slots[s].page then
        entries[e].visible := false;
      end;
    end;
  end;
  entries[v].valid := true;
  entries[v].visible := true;
  entries[v].matched := false;
  entries[v].inuse := 0;
  entries[v].tr := slots[s].tr;
  free_drained();
  slot_resolve(s, false);
end;

function holders(e: entry_t): count_t;
var
  n: count_t;
begin
  n := 0;
  for s: stream_t do
    for b: burst_t do
      if holds(s, b) & streams[s].burst[b].entry = e then
        n := n + 1;
      end;
    end;
  end;
  return n;
end;

procedure mark_all_pending(inv: inv_rec);
begin
  for e: entry_t do
    if entries[e].valid then
      mark_pending(entries[e].tr, inv);
    end;
  end;
  for s: slot_t do
    if slots[s].state = SLOT_PARKED then
      mark_pending(slots[s].tr, inv);
    end;
    if cpl_chan[s].valid then
      mark_pending(cpl_chan[s].tr, inv);
    end;
  end;
  for t: stream_t do
    for b: burst_t do
      if holds(t, b) then
        mark_pending(streams[t].burst[b].tr, inv);
      end;
    end;
  end;
end;

procedure send_invalidation(all: boolean; page: page_t);
var
  inv: inv_rec;
begin
  inv.all := all;
  inv.page := page;
  inv.seq := next_seq;
  mark_all_pending(inv);
  queue_push(inv_req_q, inv);
  issued := issued + 1;
  next_seq := (next_seq + 1) % INVS;
end;

-- Streams

-- Stream 0 looks up its second burst ahead of the first, and stream 1
-- has one burst at a time. Each stream runs RUNS times, and both write,
-- because a read needs only part of a write's access.
ruleset s: stream_t; p0: page_t; p1: page_t do
  rule "stream starts"
    streams[s].state = S_IDLE & runs[s] < RUNS & (s = 0 | p1 = 0)
  ==>
  begin
    runs[s] := runs[s] + 1;
    streams[s].state := S_RUN;
    streams[s].write := true;
    streams[s].changed := false;
    for b: burst_t do
      if b = 0 | s = 0 then
        streams[s].burst[b].state := B_LOOKUP;
        streams[s].burst[b].page := (b = 0) ? p0 : p1;
        streams[s].burst[b].forced := false;
        streams[s].burst[b].final := false;
      end;
    end;
  end;
end;

ruleset s: stream_t; b: burst_t do
  rule "burst looks up"
    streams[s].burst[b].state = B_LOOKUP
    & (streams[s].state = S_RUN | (streams[s].state = S_STOP & b < streams[s].fault_at))
    & (b = 0 | streams[s].burst[0].state != B_LOOKUP)
  ==>
  var
    done: boolean;
    page: page_t;
    write: boolean;
    own: slot_t;
    allocated: boolean;
    forced: boolean;
  begin
    done := false;
    allocated := false;
    page := streams[s].burst[b].page;
    write := streams[s].write;
    forced := streams[s].burst[b].forced;

    -- Take a hit, unless the lookup is forced
    if !forced then
      for e: entry_t do
        if !done & entries[e].valid & entries[e].visible & entries[e].tr.page = page then
          done := true;
          if grants(entries[e].tr.perm, write) then
            assert !entries[e].tr.dead "hit on a translation whose invalidation completed";
            entries[e].inuse := entries[e].inuse + 1;
            streams[s].burst[b].state := B_HOLD;
            streams[s].burst[b].entry := e;
            streams[s].burst[b].tr := entries[e].tr;
            if streams[s].burst[b].final then
              streams[s].burst[b].final := false;
              streams[s].changed := false;
            end;
          else
            burst_fault(s, b);
          end;
        end;
      end;
    end;

    -- Merge into an outstanding request for the page
    if !(forced & FORCED_OWN_SLOT) then
      for t: slot_t do
        if !done & slots[t].state != SLOT_FREE & !slots[t].stale & slots[t].page = page then
          done := true;
          streams[s].burst[b].state := B_WAIT;
          streams[s].burst[b].slot := t;
          streams[s].burst[b].forced := false;
        end;
      end;
    end;

    -- Take a free slot. A forced request marks the older ones for the page.
    for t: slot_t do
      if !done & slots[t].state = SLOT_FREE then
        done := true;
        allocated := true;
        own := t;
        slots[t].state := SLOT_SENT;
        slots[t].page := page;
        slots[t].stale := false;
        slots[t].forced := forced;
        send_request(t);
        streams[s].burst[b].state := B_WAIT;
        streams[s].burst[b].slot := t;
      end;
    end;
    if allocated & forced then
      if FORCED_STALES_OLDER then
        for t: slot_t do
          if t != own & slots[t].state != SLOT_FREE then
            if slots[t].page = page then
              if slots[t].state = SLOT_SENT then
                slots[t].stale := true;
              else
                slot_drop(t);
              end;
            end;
          end;
        end;
      end;
      streams[s].burst[b].forced := false;
    end;
  end;

  rule "burst issues"
    streams[s].burst[b].state = B_HOLD
    & forall j: burst_t do
        j < b -> (streams[s].burst[j].state = B_OUT | streams[s].burst[j].state = B_IDLE)
      endforall
  ==>
  begin
    assert !streams[s].burst[b].tr.dead "issue with a translation whose invalidation completed";
    streams[s].burst[b].state := B_OUT;
  end;

  rule "burst retires"
    streams[s].burst[b].state = B_OUT
  ==>
  var
    e: entry_t;
  begin
    e := streams[s].burst[b].entry;
    assert entries[e].valid & entries[e].inuse > 0 "retire of an unused entry";
    entries[e].inuse := entries[e].inuse - 1;
    free_drained();
    burst_idle(s, b);
  end;
end;

ruleset s: stream_t do
  rule "stream ends"
    streams[s].state = S_RUN
    & forall b: burst_t do streams[s].burst[b].state = B_IDLE endforall
  ==>
  begin
    stream_idle(s);
  end;

  rule "stream sends its page request"
    streams[s].state = S_STOP & pr_out < PR_ALLOC
    & forall j: burst_t do
        j < streams[s].fault_at ->
          (streams[s].burst[j].state = B_HOLD | streams[s].burst[j].state = B_OUT
           | streams[s].burst[j].state = B_IDLE)
      endforall
  ==>
  begin
    assert !pr_chan[s].valid & !prs_chan[s].valid "page request tag reused before its response";
    pr_chan[s].valid := true;
    pr_chan[s].page := streams[s].burst[streams[s].fault_at].page;
    pr_chan[s].write := streams[s].write;
    pr_chan[s].phase := PR_NEW;
    pr_out := pr_out + 1;
    streams[s].state := S_PR;
  end;

  rule "stream takes its page response"
    prs_chan[s].valid
  ==>
  var
    code: code_t;
    at: burst_t;
  begin
    assert streams[s].state = S_PR "page response without a request";
    code := prs_chan[s].code;
    undefine prs_chan[s];
    prs_chan[s].valid := false;
    pr_out := pr_out - 1;
    at := streams[s].fault_at;

    if code = PR_SUCCESS then
      for j: burst_t do
        if streams[s].burst[j].state = B_STOP then
          streams[s].burst[j].state := B_LOOKUP;
          streams[s].burst[j].forced := (j = at);
          streams[s].burst[j].final := (j = at);
        end;
      end;
      streams[s].state := S_RUN;
      undefine streams[s].fault_at;
    else
      stream_end_at(s, at);
    end;
  end;
end;

-- Translation agent

-- A change that the agent makes on its own removes access or moves the page,
-- and invalidates that page only. It makes CHANGES of them.
ruleset p: page_t; level: perm_t do
  rule "agent changes a page and invalidates"
    issued < INVS & level != P_WRITE & changes < CHANGES
  ==>
  begin
    changes := changes + 1;
    perm[p] := level;
    for t: stream_t do
      if streams[t].state = S_PR then
        if streams[t].burst[streams[t].fault_at].page = p & !grants(level, streams[t].write) then
          streams[t].changed := true;
        end;
      elsif streams[t].state != S_IDLE then
        for b: burst_t do
          if streams[t].burst[b].state = B_LOOKUP | streams[t].burst[b].state = B_WAIT then
            if streams[t].burst[b].final & streams[t].burst[b].page = p
               & !grants(level, streams[t].write) then
              streams[t].changed := true;
            end;
          end;
        end;
      end;
    end;
    send_invalidation(false, p);
  end;
end;

ruleset t: stream_t; all: boolean do
  rule "agent invalidates before it answers a page request"
    pr_chan[t].valid & pr_chan[t].phase = PR_NEW & issued < INVS
  ==>
  begin
    pr_chan[t].phase := PR_INV;
    pr_chan[t].inv_seq := next_seq;
    send_invalidation(all, pr_chan[t].page);
  end;
end;

ruleset t: stream_t; code: code_t do
  rule "agent answers a page request"
    pr_chan[t].valid & pr_chan[t].phase != PR_INV
  ==>
  var
    p: page_t;
  begin
    assert !prs_chan[t].valid "second response for one page request";
    p := pr_chan[t].page;
    if code = PR_SUCCESS then
      if pr_chan[t].write then
        perm[p] := P_WRITE;
      elsif perm[p] = P_NONE then
        perm[p] := P_READ;
      end;
      streams[t].changed := false;
    end;
    undefine pr_chan[t];
    pr_chan[t].valid := false;
    prs_chan[t].valid := true;
    prs_chan[t].code := code;
  end;
end;

rule "agent takes an invalidation completion"
  inv_cpl_q.count > 0
==>
var
  seq: inv_t;
begin
  seq := inv_cpl_q.item[0].seq;
  assert issued > 0 "unexpected invalidation completion";
  assert seq = expect_seq "invalidation completions out of order";
  queue_pop(inv_cpl_q);

  for e: entry_t do
    if entries[e].valid then
      mark_dead(entries[e].tr, seq);
    end;
  end;
  for s: slot_t do
    if slots[s].state = SLOT_PARKED then
      mark_dead(slots[s].tr, seq);
    end;
    if cpl_chan[s].valid then
      mark_dead(cpl_chan[s].tr, seq);
    end;
  end;
  for t: stream_t do
    for b: burst_t do
      if holds(t, b) then
        mark_dead(streams[t].burst[b].tr, seq);
      end;
    end;
    if pr_chan[t].valid & pr_chan[t].phase = PR_INV then
      if pr_chan[t].inv_seq = seq then
        pr_chan[t].phase := PR_READY;
        undefine pr_chan[t].inv_seq;
      end;
    end;
  end;

  issued := issued - 1;
  expect_seq := (expect_seq + 1) % INVS;
end;

-- Cache

ruleset s: slot_t do
  rule "cache takes a translation completion"
    cpl_chan[s].valid
  ==>
  begin
    assert slots[s].state = SLOT_SENT "completion for a slot that is not waiting";
    slots[s].tr := cpl_chan[s].tr;
    undefine cpl_chan[s];
    cpl_chan[s].valid := false;

    if slots[s].stale then
      slot_drop(s);
    elsif slots[s].tr.perm = P_NONE then
      slot_resolve(s, true);
    elsif victim_free() then
      install(s);
    else
      slots[s].state := SLOT_PARKED;
    end;
  end;

  rule "cache installs a parked completion"
    slots[s].state = SLOT_PARKED & victim_free()
  ==>
  begin
    install(s);
  end;
end;

rule "cache starts an invalidation"
  !inv_busy & inv_req_q.count > 0
==>
begin
  inv_cur := inv_req_q.item[0];
  queue_pop(inv_req_q);
  inv_busy := true;

  for e: entry_t do
    if entries[e].valid & (entries[e].visible | INVAL_MATCHES_INVISIBLE)
       & inv_hits(inv_cur, entries[e].tr.page) then
      entries[e].visible := false;
      entries[e].matched := true;
    end;
  end;
  free_drained();

  -- Drop a parked completion here instead of marking it stale, because it
  -- has already left the agent
  for s: slot_t do
    if slots[s].state = SLOT_SENT & inv_hits(inv_cur, slots[s].page) then
      slots[s].stale := STALE_ON_OVERLAP;
    elsif slots[s].state = SLOT_PARKED & inv_hits(inv_cur, slots[s].page) then
      slot_drop(s);
    end;
  end;
end;

rule "cache completes the invalidation"
  inv_busy
  & forall e: entry_t do !(entries[e].valid & entries[e].matched) endforall
  & forall s: slot_t do !(slots[s].state = SLOT_SENT & slots[s].stale) endforall
==>
begin
  queue_push(inv_cpl_q, inv_cur);
  undefine inv_cur;
  inv_busy := false;
end;

procedure reset_all();
begin
  -- Page 0 starts read-only and page 1 absent
  perm[0] := P_READ;
  perm[1] := P_NONE;
  next_seq := 0;
  expect_seq := 0;
  issued := 0;
  pr_out := 0;
  changes := 0;
  for s: slot_t do
    undefine cpl_chan[s];
    cpl_chan[s].valid := false;
    slot_free(s);
  end;
  for t: stream_t do
    runs[t] := 0;
    undefine pr_chan[t];
    pr_chan[t].valid := false;
    undefine prs_chan[t];
    prs_chan[t].valid := false;
    stream_idle(t);
  end;
  undefine inv_req_q;
  inv_req_q.count := 0;
  undefine inv_cpl_q;
  inv_cpl_q.count := 0;
  for e: entry_t do
    undefine entries[e];
    entries[e].valid := false;
  end;
  inv_busy := false;
  undefine inv_cur;
end;

startstate
begin
  reset_all();
end;

-- Start over once every run has ended, so that the end is not a deadlock
rule "everything starts over"
  issued = 0 & pr_out = 0
  & forall s: stream_t do runs[s] = RUNS & streams[s].state = S_IDLE endforall
==>
begin
  reset_all();
end;

-- Properties

invariant "no access holds a translation whose invalidation completed"
  forall s: stream_t do
    forall b: burst_t do
      holds(s, b) -> !streams[s].burst[b].tr.dead
    endforall
  endforall;

invariant "no visible entry holds a dead translation"
  forall e: entry_t do
    (entries[e].valid & entries[e].visible) -> !entries[e].tr.dead
  endforall;

invariant "in-use count equals the holders"
  forall e: entry_t do
    entries[e].valid -> entries[e].inuse = holders(e)
  endforall;

invariant "holders point at valid entries"
  forall s: stream_t do
    forall b: burst_t do
      holds(s, b) -> entries[streams[s].burst[b].entry].valid
    endforall
  endforall;

invariant "waiters wait on a busy slot"
  forall s: stream_t do
    forall b: burst_t do
      streams[s].burst[b].state = B_WAIT -> slots[streams[s].burst[b].slot].state != SLOT_FREE
    endforall
  endforall;

invariant "one page never has two visible entries"
  forall e: entry_t do
    forall f: entry_t do
      (e != f & entries[e].valid & entries[e].visible & entries[f].valid & entries[f].visible)
        -> entries[e].tr.page != entries[f].tr.page
    endforall
  endforall;

invariant "page requests outstanding stay within the allocation"
  pr_out <= PR_ALLOC;

liveness "every stream, page request and invalidation can finish"
  issued = 0
  & forall s: stream_t do streams[s].state = S_IDLE & !prs_chan[s].valid endforall;
