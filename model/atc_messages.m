-- Translation cache message model

const
  PAGES: 2;
  ENTRIES: 1;
  SLOTS: 2;
  THREADS: 2;
  INVS: 2;

  -- Design choices, each of which gives a counterexample when cleared
  VICTIM_NEEDS_IDLE: true;
  STALE_ON_OVERLAP: true;

type
  page_t: 0..PAGES-1;
  entry_t: 0..ENTRIES-1;
  slot_t: 0..SLOTS-1;
  thread_t: 0..THREADS-1;
  inv_t: 0..INVS-1;
  count_t: 0..THREADS;
  killer_t: 0..INVS;

  -- One copy of a translation. Field kill names the invalidation (seq + 1)
  -- that covers it, and dead is set once that invalidation has completed.
  trans_t: record
    page: page_t;
    ok: boolean;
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
    tr: trans_t;
  end;

  thread_state_t: enum { T_IDLE, T_LOOKUP, T_WAIT, T_HOLD, T_OUT };
  thread_rec: record
    state: thread_state_t;
    page: page_t;
    slot: slot_t;
    entry: entry_t;
    tr: trans_t;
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

  req_msg: record
    valid: boolean;
    page: page_t;
  end;

  cpl_msg: record
    valid: boolean;
    tr: trans_t;
  end;

var
  allowed: array [page_t] of boolean;
  next_seq: inv_t;
  expect_seq: inv_t;
  issued: 0..INVS;
  req_chan: array [slot_t] of req_msg;
  cpl_chan: array [slot_t] of cpl_msg;
  inv_req_q: inv_queue_t;
  inv_cpl_q: inv_queue_t;
  entries: array [entry_t] of entry_rec;
  slots: array [slot_t] of slot_rec;
  thread: array [thread_t] of thread_rec;
  inv_busy: boolean;
  inv_cur: inv_rec;

-- Helpers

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

procedure thread_idle(t: thread_t);
begin
  undefine thread[t];
  thread[t].state := T_IDLE;
end;

procedure slot_free(s: slot_t);
begin
  undefine slots[s];
  slots[s].state := SLOT_FREE;
end;

-- Free a slot and send its waiters back to look up, or fail them
procedure slot_resolve(s: slot_t; fault: boolean);
begin
  for t: thread_t do
    if thread[t].state = T_WAIT then
      if thread[t].slot = s then
        if fault then
          thread_idle(t);
        else
          thread[t].state := T_LOOKUP;
          undefine thread[t].slot;
        end;
      end;
    end;
  end;
  slot_free(s);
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
  e: entry_t;
begin
  e := find_victim();
  entries[e].valid := true;
  entries[e].visible := true;
  entries[e].matched := false;
  entries[e].inuse := 0;
  entries[e].tr := slots[s].tr;
  slot_resolve(s, false);
end;

function holders(e: entry_t): count_t;
var
  n: count_t;
begin
  n := 0;
  for t: thread_t do
    if (thread[t].state = T_HOLD | thread[t].state = T_OUT) & thread[t].entry = e then
      n := n + 1;
    end;
  end;
  return n;
end;

-- Threads

ruleset t: thread_t; p: page_t do
  rule "thread starts a chunk"
    thread[t].state = T_IDLE
  ==>
  begin
    thread[t].state := T_LOOKUP;
    thread[t].page := p;
  end;
end;

ruleset t: thread_t do
  rule "thread looks up"
    thread[t].state = T_LOOKUP
  ==>
  var
    done: boolean;
  begin
    done := false;

    for e: entry_t do
      if !done & entries[e].valid & entries[e].visible & entries[e].tr.page = thread[t].page then
        done := true;
        if entries[e].tr.ok then
          assert !entries[e].tr.dead "hit on a translation whose invalidation completed";
          assert entries[e].inuse < THREADS "in-use count overflow";
          entries[e].inuse := entries[e].inuse + 1;
          thread[t].state := T_HOLD;
          thread[t].entry := e;
          thread[t].tr := entries[e].tr;
        else
          thread_idle(t);
        end;
      end;
    end;

    for s: slot_t do
      if !done & slots[s].state != SLOT_FREE & !slots[s].stale & slots[s].page = thread[t].page then
        done := true;
        thread[t].state := T_WAIT;
        thread[t].slot := s;
      end;
    end;

    for s: slot_t do
      if !done & slots[s].state = SLOT_FREE then
        done := true;
        slots[s].state := SLOT_SENT;
        slots[s].page := thread[t].page;
        slots[s].stale := false;
        assert !req_chan[s].valid & !cpl_chan[s].valid "tag reused while busy";
        req_chan[s].valid := true;
        req_chan[s].page := thread[t].page;
        thread[t].state := T_WAIT;
        thread[t].slot := s;
      end;
    end;
  end;

  rule "thread issues its access"
    thread[t].state = T_HOLD
  ==>
  begin
    assert !thread[t].tr.dead "issue with a translation whose invalidation completed";
    thread[t].state := T_OUT;
  end;

  rule "thread drops a held chunk"
    thread[t].state = T_HOLD
  ==>
  begin
    assert entries[thread[t].entry].inuse > 0 "release of an unused entry";
    entries[thread[t].entry].inuse := entries[thread[t].entry].inuse - 1;
    thread_idle(t);
  end;

  rule "access retires"
    thread[t].state = T_OUT
  ==>
  begin
    assert entries[thread[t].entry].inuse > 0 "retire of an unused entry";
    entries[thread[t].entry].inuse := entries[thread[t].entry].inuse - 1;
    thread_idle(t);
  end;
end;

-- Translation agent

ruleset s: slot_t do
  rule "agent answers a request"
    req_chan[s].valid
  ==>
  begin
    cpl_chan[s].valid := true;
    cpl_chan[s].tr.page := req_chan[s].page;
    cpl_chan[s].tr.ok := allowed[req_chan[s].page];
    cpl_chan[s].tr.kill := 0;
    cpl_chan[s].tr.dead := false;
    undefine req_chan[s];
    req_chan[s].valid := false;
  end;
end;

ruleset p: page_t; all: boolean; grant: boolean do
  rule "agent changes a page and invalidates"
    issued < INVS
  ==>
  var
    inv: inv_rec;
  begin
    inv.all := all;
    inv.page := p;
    inv.seq := next_seq;
    allowed[p] := grant;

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
    for t: thread_t do
      if thread[t].state = T_HOLD | thread[t].state = T_OUT then
        mark_pending(thread[t].tr, inv);
      end;
    end;

    queue_push(inv_req_q, inv);
    issued := issued + 1;
    next_seq := (next_seq + 1) % INVS;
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
  for t: thread_t do
    if thread[t].state = T_HOLD | thread[t].state = T_OUT then
      mark_dead(thread[t].tr, seq);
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
      slot_resolve(s, false);
    elsif !slots[s].tr.ok then
      slot_resolve(s, true);
    elsif victim_free() & !inv_busy then
      install(s);
    else
      slots[s].state := SLOT_PARKED;
    end;
  end;

  rule "cache installs a parked completion"
    slots[s].state = SLOT_PARKED & victim_free() & !inv_busy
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
    if entries[e].valid & entries[e].visible & inv_hits(inv_cur, entries[e].tr.page) then
      entries[e].visible := false;
      entries[e].matched := true;
    end;
  end;

  -- Drop a parked completion here instead of marking it stale, because it
  -- has already left the agent. Its waiters look up again.
  for s: slot_t do
    if slots[s].state = SLOT_SENT & inv_hits(inv_cur, slots[s].page) then
      slots[s].stale := STALE_ON_OVERLAP;
    elsif slots[s].state = SLOT_PARKED & inv_hits(inv_cur, slots[s].page) then
      slot_resolve(s, false);
    end;
  end;
end;

rule "cache frees a drained invisible entry"
  exists e: entry_t do
    entries[e].valid & !entries[e].visible & !entries[e].matched & entries[e].inuse = 0
  endexists
==>
begin
  for e: entry_t do
    if entries[e].valid & !entries[e].visible & !entries[e].matched & entries[e].inuse = 0 then
      undefine entries[e];
      entries[e].valid := false;
    end;
  end;
end;

rule "cache completes the invalidation"
  inv_busy
  & forall e: entry_t do !(entries[e].valid & entries[e].matched & entries[e].inuse > 0) endforall
  & forall s: slot_t do !(slots[s].state = SLOT_SENT & slots[s].stale) endforall
==>
begin
  for e: entry_t do
    if entries[e].valid & entries[e].matched then
      undefine entries[e];
      entries[e].valid := false;
    end;
  end;
  queue_push(inv_cpl_q, inv_cur);
  undefine inv_cur;
  inv_busy := false;
end;

startstate
begin
  for p: page_t do
    allowed[p] := true;
  end;
  next_seq := 0;
  expect_seq := 0;
  issued := 0;
  for s: slot_t do
    undefine req_chan[s];
    req_chan[s].valid := false;
    undefine cpl_chan[s];
    cpl_chan[s].valid := false;
    slot_free(s);
  end;
  undefine inv_req_q;
  inv_req_q.count := 0;
  undefine inv_cpl_q;
  inv_cpl_q.count := 0;
  for e: entry_t do
    undefine entries[e];
    entries[e].valid := false;
  end;
  for t: thread_t do
    thread_idle(t);
  end;
  inv_busy := false;
  undefine inv_cur;
end;

-- Properties

invariant "no access holds a translation whose invalidation completed"
  forall t: thread_t do
    (thread[t].state = T_HOLD | thread[t].state = T_OUT) -> !thread[t].tr.dead
  endforall;

invariant "no visible entry holds a dead translation"
  forall e: entry_t do
    (entries[e].valid & entries[e].visible) -> !entries[e].tr.dead
  endforall;

invariant "in-use count equals the holders"
  forall e: entry_t do
    entries[e].valid ->
      entries[e].inuse = holders(e)
  endforall;

invariant "holders point at valid entries"
  forall t: thread_t do
    (thread[t].state = T_HOLD | thread[t].state = T_OUT) -> entries[thread[t].entry].valid
  endforall;

invariant "waiters wait on a busy slot"
  forall t: thread_t do
    thread[t].state = T_WAIT -> slots[thread[t].slot].state != SLOT_FREE
  endforall;

liveness "every chunk and invalidation can finish"
  issued = 0 & forall t: thread_t do thread[t].state = T_IDLE endforall;
