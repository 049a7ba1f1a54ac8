-- DMA issue pipeline and translation cache, cycle by cycle

const
  PAGES: 2;
  ENTRIES: 2;
  SLOTS: 1;
  CHUNKS: 2;

  -- Design choices, each of which gives a counterexample when cleared
  REQUALIFY: true;
  KILL_ON_INSTALL: true;
  VICTIM_SKIPS_HIT: true;
  VICTIM_NEEDS_IDLE: true;
  NO_INSTALL_IN_APPLY: true;
  WAKE_COVERS_L2: true;
  INSTALL_OVER_HIDES_OLD: true;
  INVAL_MATCHES_INVISIBLE: true;

type
  page_t: 0..PAGES-1;
  entry_t: 0..ENTRIES-1;
  slot_t: 0..SLOTS-1;
  chunk_t: 0..CHUNKS-1;
  count_t: 0..CHUNKS;
  slot_sel_t: 0..SLOTS;
  chunk_sel_t: 0..CHUNKS;
  inv_sel_t: 0..PAGES+1;

  -- Field kill is set when the invalidation in progress covers this copy,
  -- and dead when that invalidation has completed
  trans_t: record
    page: page_t;
    ok: boolean;
    kill: boolean;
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

  chunk_state_t: enum { C_IDLE, C_ASK, C_L1, C_L2, C_WAIT, C_HOLD, C_OUT, C_RETIRE };
  chunk_rec: record
    state: chunk_state_t;
    page: page_t;
    forced: boolean;
    slot: slot_t;
    entry: entry_t;
    tr: trans_t;
  end;

  inv_state_t: enum { INV_IDLE, INV_APPLY, INV_WAIT, INV_CPL };

  inv_rec: record
    all: boolean;
    page: page_t;
  end;

var
  allowed: array [page_t] of boolean;
  entries: array [entry_t] of entry_rec;
  slots: array [slot_t] of slot_rec;
  chunk: array [chunk_t] of chunk_rec;
  cpl_pending: array [slot_t] of boolean;
  cpl_tr: array [slot_t] of trans_t;

  -- Lookup stages
  l1_valid: boolean;
  l1_chunk: chunk_t;
  l2_valid: boolean;
  l2_chunk: chunk_t;
  l2_hit: boolean;
  l2_entry: entry_t;
  l2_killed: boolean;

  inv_state: inv_state_t;
  inv_fifo_valid: boolean;
  inv_fifo: inv_rec;
  inv_cur: inv_rec;
  inv_outstanding: boolean;

function inv_hits(inv: inv_rec; page: page_t): boolean;
begin
  return inv.all | inv.page = page;
end;

function victim_ok(e: entry_t): boolean;
begin
  if !entries[e].valid then
    return true;
  end;
  if VICTIM_SKIPS_HIT & l2_valid & l2_hit & l2_entry = e then
    return false;
  end;
  if VICTIM_NEEDS_IDLE then
    return entries[e].visible & entries[e].inuse = 0;
  end;
  return entries[e].visible | entries[e].inuse = 0;
end;

function victim_any(): boolean;
begin
  return exists e: entry_t do victim_ok(e) endexists;
end;

function victim_pick(): entry_t;
begin
  for e: entry_t do
    if victim_ok(e) then
      return e;
    end;
  end;
  return ENTRIES;
end;

function holders(e: entry_t): count_t;
var
  n: count_t;
begin
  n := 0;
  for c: chunk_t do
    if (chunk[c].state = C_HOLD | chunk[c].state = C_OUT | chunk[c].state = C_RETIRE)
       & chunk[c].entry = e then
      n := n + 1;
    end;
  end;
  return n;
end;

procedure chunk_idle(c: chunk_t);
begin
  undefine chunk[c];
  chunk[c].state := C_IDLE;
end;

procedure mark_kill(var tr: trans_t; inv: inv_rec);
begin
  if !tr.dead & inv_hits(inv, tr.page) then
    tr.kill := true;
  end;
end;

procedure mark_dead(var tr: trans_t);
begin
  if tr.kill then
    tr.kill := false;
    tr.dead := true;
  end;
end;

-- One clock cycle. The parameters are the environment's choices for the
-- cycle: a chunk that asks for a page (forced or not), a translation
-- completion, a new invalidation, an issue to the bus and a bus response.
-- Choices that would
-- repeat another instance are left out, and a forced lookup is made only
-- for page 0 while it has a visible entry, which is the case that matters
-- here and needs no second page.
ruleset ask: chunk_sel_t; ask_page: page_t; ask_forced: boolean; cpl: slot_sel_t;
        inv: inv_sel_t; grant: boolean; issue: chunk_sel_t; resp: chunk_sel_t do
  rule "cycle"
    (ask = CHUNKS -> (ask_page = 0 & !ask_forced))
    & (ask != CHUNKS -> (chunk[ask].state = C_IDLE
                         | (chunk[ask].state = C_ASK & ask_page = 0 & !ask_forced)))
    & (ask_forced -> ask_page = 0 & exists e: entry_t do
                       entries[e].valid & entries[e].visible & entries[e].tr.page = ask_page
                     endexists)
    & (cpl = SLOTS | cpl_pending[cpl])
    & (inv = PAGES + 1 | (!inv_fifo_valid & !inv_outstanding))
    & (inv >= PAGES -> !grant)
    & (issue = CHUNKS | chunk[issue].state = C_HOLD)
    & (resp = CHUNKS | chunk[resp].state = C_OUT)
  ==>
  var
    next_entries: array [entry_t] of entry_rec;
    next_slots: array [slot_t] of slot_rec;
    next_chunk: array [chunk_t] of chunk_rec;
    inc: array [entry_t] of count_t;
    dec: array [entry_t] of count_t;
    hit: boolean;
    hit_entry: entry_t;
    install_valid: boolean;
    install_slot: slot_t;
    install_entry: entry_t;
    next_l2_killed: boolean;
    forced: boolean;
    resend: array [slot_t] of boolean;
    done: boolean;
    new_inv: inv_rec;
  begin
    next_entries := entries;
    next_slots := slots;
    next_chunk := chunk;
    for e: entry_t do
      inc[e] := 0;
      dec[e] := 0;
    end;
    for s: slot_t do
      resend[s] := false;
    end;

    -- Apply last cycle's retire notices
    for c: chunk_t do
      if chunk[c].state = C_RETIRE then
        dec[chunk[c].entry] := dec[chunk[c].entry] + 1;
        undefine next_chunk[c];
        next_chunk[c].state := C_IDLE;
      end;
    end;

    -- Take a bus response and issue a burst
    if resp != CHUNKS then
      next_chunk[resp].state := C_RETIRE;
    end;
    if issue != CHUNKS then
      assert !chunk[issue].tr.dead "issue with a translation whose invalidation completed";
      next_chunk[issue].state := C_OUT;
    end;

    -- Check, count and answer in lookup stage 2
    if l2_valid then
      forced := chunk[l2_chunk].forced;
      hit := l2_hit & !l2_killed & !forced;
      if REQUALIFY then
        hit := hit & entries[l2_entry].visible;
      end;
      if hit then
        if entries[l2_entry].tr.ok then
          inc[l2_entry] := inc[l2_entry] + 1;
          next_chunk[l2_chunk].state := C_HOLD;
          next_chunk[l2_chunk].entry := l2_entry;
          next_chunk[l2_chunk].tr := entries[l2_entry].tr;
        else
          undefine next_chunk[l2_chunk];
          next_chunk[l2_chunk].state := C_IDLE;
        end;
      else
        done := false;
        for s: slot_t do
          if !done & !forced & slots[s].state != SLOT_FREE & !slots[s].stale
             & slots[s].page = chunk[l2_chunk].page then
            done := true;
            next_chunk[l2_chunk].state := C_WAIT;
            next_chunk[l2_chunk].slot := s;
          end;
        end;
        for s: slot_t do
          if !done & slots[s].state = SLOT_FREE & next_slots[s].state = SLOT_FREE then
            done := true;
            next_slots[s].state := SLOT_SENT;
            next_slots[s].page := chunk[l2_chunk].page;
            next_slots[s].stale := false;
            next_slots[s].forced := forced;
            next_chunk[l2_chunk].state := C_WAIT;
            next_chunk[l2_chunk].slot := s;
            next_chunk[l2_chunk].forced := false;
          end;
        end;
        -- Mark the older requests of the page, so that a forced request is
        -- never overtaken by an answer that predates it
        if done & forced then
          for s: slot_t do
            if slots[s].state != SLOT_FREE & next_slots[s].state != SLOT_FREE then
              if s != next_chunk[l2_chunk].slot & slots[s].page = chunk[l2_chunk].page then
                next_slots[s].stale := true;
              end;
            end;
          end;
        end;
        if !done then
          next_chunk[l2_chunk].state := C_ASK;
        end;
      end;
    end;

    -- Compare tags in lookup stage 1
    next_l2_killed := false;
    if l1_valid then
      hit := false;
      for e: entry_t do
        if !hit & entries[e].valid & entries[e].visible
           & entries[e].tr.page = chunk[l1_chunk].page then
          hit := true;
          hit_entry := e;
        end;
      end;
    end;

    -- Take a translation completion
    if cpl != SLOTS then
      assert slots[cpl].state = SLOT_SENT "completion for a slot that is not waiting";
      cpl_pending[cpl] := false;
      if slots[cpl].stale & slots[cpl].forced then
        -- Ask again for a stale forced request and keep its waiters
        next_slots[cpl].stale := false;
        resend[cpl] := true;
      elsif slots[cpl].stale | !cpl_tr[cpl].ok then
        for c: chunk_t do
          if chunk[c].state = C_WAIT & chunk[c].slot = cpl then
            if slots[cpl].stale then
              next_chunk[c].state := C_ASK;
              undefine next_chunk[c].slot;
            else
              undefine next_chunk[c];
              next_chunk[c].state := C_IDLE;
            end;
          end;
        end;
        undefine next_slots[cpl];
        next_slots[cpl].state := SLOT_FREE;
      else
        next_slots[cpl].state := SLOT_PARKED;
        next_slots[cpl].tr := cpl_tr[cpl];
      end;
      undefine cpl_tr[cpl];
    end;

    -- Install or drop one parked completion. The stale bit is read here, not
    -- when the completion arrives, because the invalidation may mark the slot
    -- in the same cycle as its completion.
    install_valid := false;
    for s: slot_t do
      if !install_valid & slots[s].state = SLOT_PARKED then
        install_valid := true;
        install_slot := s;
      end;
    end;
    if install_valid & slots[install_slot].stale & slots[install_slot].forced then
      next_slots[install_slot].state := SLOT_SENT;
      next_slots[install_slot].stale := false;
      undefine next_slots[install_slot].tr;
      resend[install_slot] := true;
    elsif install_valid & (slots[install_slot].stale | (victim_any() & !(NO_INSTALL_IN_APPLY & inv_state = INV_APPLY))) then
      if !slots[install_slot].stale then
        install_entry := victim_pick();
        if INSTALL_OVER_HIDES_OLD then
          for e: entry_t do
            if e != install_entry & entries[e].valid & entries[e].visible
               & entries[e].tr.page = slots[install_slot].page then
              next_entries[e].visible := false;
            end;
          end;
        end;
        next_entries[install_entry].valid := true;
        next_entries[install_entry].visible := true;
        next_entries[install_entry].matched := false;
        next_entries[install_entry].tr := slots[install_slot].tr;
        if KILL_ON_INSTALL & l1_valid & hit & hit_entry = install_entry then
          next_l2_killed := true;
        end;
      end;
      for c: chunk_t do
        if chunk[c].state = C_WAIT & chunk[c].slot = install_slot then
          next_chunk[c].state := C_ASK;
          undefine next_chunk[c].slot;
        end;
      end;
      undefine next_slots[install_slot];
      next_slots[install_slot].state := SLOT_FREE;
    end;

    -- A merge into a slot that is freed in the same cycle would miss its
    -- wake-up, so that lookup asks again instead.
    if WAKE_COVERS_L2 & l2_valid then
      if next_chunk[l2_chunk].state = C_WAIT then
        if next_slots[next_chunk[l2_chunk].slot].state = SLOT_FREE then
          next_chunk[l2_chunk].state := C_ASK;
          undefine next_chunk[l2_chunk].slot;
        end;
      end;
    end;

    -- Step the invalidation
    switch inv_state
    case INV_IDLE:
      if inv_fifo_valid then
        inv_cur := inv_fifo;
        inv_fifo_valid := false;
        undefine inv_fifo;
        inv_state := INV_APPLY;
      end;
    case INV_APPLY:
      for e: entry_t do
        if entries[e].valid & (entries[e].visible | INVAL_MATCHES_INVISIBLE)
           & inv_hits(inv_cur, entries[e].tr.page) then
          next_entries[e].visible := false;
          next_entries[e].matched := true;
        end;
      end;
      for s: slot_t do
        if slots[s].state != SLOT_FREE & next_slots[s].state != SLOT_FREE
           & inv_hits(inv_cur, slots[s].page) then
          next_slots[s].stale := true;
        end;
      end;
      inv_state := INV_WAIT;
    case INV_WAIT:
      if forall e: entry_t do !(entries[e].valid & entries[e].matched & entries[e].inuse > 0) endforall
         & forall s: slot_t do !(slots[s].state = SLOT_SENT & slots[s].stale) endforall then
        for e: entry_t do
          if entries[e].valid & entries[e].matched then
            undefine next_entries[e];
            next_entries[e].valid := false;
          end;
        end;
        inv_state := INV_CPL;
      end;
    case INV_CPL:
      -- Let the agent take the completion and kill the covered copies
      for e: entry_t do
        if next_entries[e].valid then
          mark_dead(next_entries[e].tr);
        end;
      end;
      for s: slot_t do
        if next_slots[s].state = SLOT_PARKED then
          mark_dead(next_slots[s].tr);
        end;
        if cpl_pending[s] then
          mark_dead(cpl_tr[s]);
        end;
      end;
      for c: chunk_t do
        if next_chunk[c].state = C_HOLD | next_chunk[c].state = C_OUT then
          mark_dead(next_chunk[c].tr);
        end;
      end;
      undefine inv_cur;
      inv_outstanding := false;
      inv_state := INV_IDLE;
    end;

    -- Free drained invisible entries that no invalidation waits for
    for e: entry_t do
      if entries[e].valid & !entries[e].visible & !entries[e].matched
         & entries[e].inuse = 0 & next_entries[e].valid & !next_entries[e].visible then
        undefine next_entries[e];
        next_entries[e].valid := false;
      end;
    end;

    -- Update the counts
    for e: entry_t do
      if entries[e].valid then
        assert entries[e].inuse + inc[e] >= dec[e] "in-use count underflow";
        assert entries[e].inuse + inc[e] - dec[e] <= CHUNKS "in-use count overflow";
        if next_entries[e].valid then
          next_entries[e].inuse := entries[e].inuse + inc[e] - dec[e];
        else
          assert entries[e].inuse + inc[e] - dec[e] = 0 "entry freed while in use";
        end;
      elsif next_entries[e].valid then
        assert inc[e] = 0 & dec[e] = 0 "count change on an empty entry";
        next_entries[e].inuse := 0;
      end;
    end;

    -- Let the agent take new requests
    for s: slot_t do
      if resend[s] | (next_slots[s].state = SLOT_SENT & slots[s].state = SLOT_FREE) then
        cpl_pending[s] := true;
        cpl_tr[s].page := next_slots[s].page;
        cpl_tr[s].ok := allowed[next_slots[s].page];
        cpl_tr[s].kill := false;
        cpl_tr[s].dead := false;
      end;
    end;

    -- Let the agent change a page and send an invalidation
    if inv != PAGES + 1 then
      new_inv.all := (inv = PAGES);
      new_inv.page := (inv = PAGES) ? 0 : inv;
      if inv != PAGES then
        allowed[inv] := grant;
      end;
      for e: entry_t do
        if next_entries[e].valid then
          mark_kill(next_entries[e].tr, new_inv);
        end;
      end;
      for s: slot_t do
        if next_slots[s].state = SLOT_PARKED then
          mark_kill(next_slots[s].tr, new_inv);
        end;
        if cpl_pending[s] then
          mark_kill(cpl_tr[s], new_inv);
        end;
      end;
      for c: chunk_t do
        if next_chunk[c].state = C_HOLD | next_chunk[c].state = C_OUT then
          mark_kill(next_chunk[c].tr, new_inv);
        end;
      end;
      inv_fifo := new_inv;
      inv_fifo_valid := true;
      inv_outstanding := true;
    end;

    -- Advance the lookup stages
    if l1_valid then
      l2_valid := true;
      l2_chunk := l1_chunk;
      l2_hit := hit;
      if hit then
        l2_entry := hit_entry;
      else
        undefine l2_entry;
      end;
      l2_killed := next_l2_killed;
      next_chunk[l1_chunk].state := C_L2;
    else
      l2_valid := false;
      undefine l2_chunk;
      undefine l2_hit;
      undefine l2_entry;
      undefine l2_killed;
    end;
    if ask != CHUNKS then
      l1_valid := true;
      l1_chunk := ask;
      if chunk[ask].state = C_IDLE then
        next_chunk[ask].page := ask_page;
        next_chunk[ask].forced := ask_forced;
      end;
      next_chunk[ask].state := C_L1;
    else
      l1_valid := false;
      undefine l1_chunk;
    end;

    entries := next_entries;
    slots := next_slots;
    chunk := next_chunk;
  end;
end;

startstate
begin
  for p: page_t do
    allowed[p] := true;
  end;
  for e: entry_t do
    undefine entries[e];
    entries[e].valid := false;
  end;
  for s: slot_t do
    undefine slots[s];
    slots[s].state := SLOT_FREE;
    cpl_pending[s] := false;
    undefine cpl_tr[s];
  end;
  for c: chunk_t do
    chunk_idle(c);
  end;
  l1_valid := false;
  undefine l1_chunk;
  l2_valid := false;
  undefine l2_chunk;
  undefine l2_hit;
  undefine l2_entry;
  undefine l2_killed;
  inv_state := INV_IDLE;
  inv_fifo_valid := false;
  undefine inv_fifo;
  undefine inv_cur;
  inv_outstanding := false;
end;

-- Properties

invariant "no chunk holds a translation whose invalidation completed"
  forall c: chunk_t do
    (chunk[c].state = C_HOLD | chunk[c].state = C_OUT) -> !chunk[c].tr.dead
  endforall;

invariant "no visible entry holds a dead translation"
  forall e: entry_t do
    (entries[e].valid & entries[e].visible) -> !entries[e].tr.dead
  endforall;

invariant "held translations match their entries"
  forall c: chunk_t do
    (chunk[c].state = C_HOLD | chunk[c].state = C_OUT | chunk[c].state = C_RETIRE)
      -> (entries[chunk[c].entry].valid & entries[chunk[c].entry].tr.page = chunk[c].tr.page
          & chunk[c].tr.page = chunk[c].page)
  endforall;

invariant "in-use count equals the holders"
  forall e: entry_t do
    entries[e].valid -> entries[e].inuse = holders(e)
  endforall;

invariant "one page never has two visible entries"
  forall e: entry_t do
    forall f: entry_t do
      (e != f & entries[e].valid & entries[e].visible & entries[f].valid & entries[f].visible)
        -> entries[e].tr.page != entries[f].tr.page
    endforall
  endforall;

invariant "waiters wait on a busy slot"
  forall c: chunk_t do
    chunk[c].state = C_WAIT -> slots[chunk[c].slot].state != SLOT_FREE
  endforall;

liveness "every chunk and invalidation can finish"
  !inv_outstanding & forall c: chunk_t do chunk[c].state = C_IDLE endforall;
