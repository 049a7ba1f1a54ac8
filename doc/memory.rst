Memory path
===========

The memory path moves every host byte of the block. ``lgz_dma`` is the
module that the top level instantiates. It holds the client streams, the AXI4
memory master and the translation cache ``lgz_atc``, which sits inside it and
owns the four translation streams. The ports of ``lgz_dma`` are those of the
interface specification (memory master, translation streams) and of the
microarchitecture document (DMA client streams).

``lgz_dma`` has a parameter ``DEC_NUM``, the number of decoder pipelines (1 or
2, default 2), which the top level passes down. Each pipeline has four streams
of its own (rate dematcher input, HARQ read, HARQ write, decoder output), and
the encoder input, encoder output and completion records are shared, so the
engine serves 4 ``DEC_NUM`` + 3 streams, 11 with two pipelines. A pipeline's
stream ports are ``DEC_NUM`` copies of the signal, pipeline p in
bits [p*w +: w], and the generate block ``g_pipe[p]`` holds their four stream
modules.

=======================  ======================================================
module                   role
=======================  ======================================================
``lgz_dma``              the streams, the translation cache and the issue
                         modules, wired by client
``lgz_dma_lookup``       lookup arbitration and the registered lookup
``lgz_dma_read_issue``   AR arbitration, routing of R by ID, outstanding reads
``lgz_dma_write_issue``  AW arbitration, write data order, routing of B by ID,
                         outstanding writes
``lgz_dma_rd``           one read stream: landing buffer, burst tracking,
                         shifting memory beats into stream beats
``lgz_dma_wr``           one write stream: shifting stream beats into memory
                         beats with strobes, write buffer, burst tracking
``lgz_dma_walk``         cuts a stream into bursts and translates each one
``lgz_dma_buf``          RAM-backed FIFO with a two-entry output stage
``lgz_atc``              translation cache, request slots, invalidation
=======================  ======================================================

Streams and bursts
------------------

A client opens a stream with its PASID, privilege, virtual byte address and
length, and then moves packed 64-byte beats. ``lgz_dma`` cuts the stream into
bursts at every 512-byte boundary of the address, so a burst has at most 8
beats and never crosses a 4 KB page. Each burst is translated on its own and
carries ``{priv, PASID}`` on AxUSER. Addresses on the bus are 64-byte aligned,
and a write marks the stream's bytes with its strobes.

==========  ===================  ======  =========  ===========================
client      stream               ID      direction  buffer
==========  ===================  ======  =========  ===========================
rin         rate dematcher       0, 8    read       256-beat landing buffer
            input
hrd         HARQ read            1, 9    read       256-beat landing buffer
hwr         HARQ write           2, 10   write      32-beat write buffer
owr         decoder output       3, 11   write      32-beat write buffer
erd         encoder input        4       read       256-beat landing buffer
ewr         encoder output       5       write      32-beat write buffer
rec         completion records   6       write      32-beat write buffer
==========  ===================  ======  =========  ===========================

The first four clients exist once per pipeline, with the first ID for
pipeline 0 and the second for pipeline 1, and ID 7 is never used. Each client
has its own ID on the bus, so the data of a read stream returns in order.
Every client has its own buffer, so two pipelines hold five landing buffers
and six write buffers.

A read stream reserves landing space for a burst before it looks the burst up, and the burst's AR follows its translation, so ``m_rready`` and
``m_bready`` stay high outside reset. A write stream looks a burst up only when
all of the burst's beats are in its write buffer, and its AW follows the
translation. A translation that a burst holds therefore never waits on a
client, and a B response never depends on one. Translation still runs ahead of
the data: while one burst is translated, the client goes on filling the next
ones.

Each stream has one burst in translation at a time. The lookup port takes one
request per cycle and answers two cycles after the grant. The lookup, AR and AW
channels are each shared by round-robin arbitration (``lgz_rr_arb``) over all
streams of both pipelines, so a requesting stream waits for at most one burst
of every other stream, and one pipeline's traffic cannot lock out the other.
At most 64 reads and 32 writes are outstanding on the bus, shared by all
streams. A write counts from its AW to its B. W beats follow the order of the
AWs.

The arbiters pick their winner's fields with one-hot AND-OR selects, and the
write order queue keeps the granted port one-hot, so the wider arbitration of
two pipelines adds no decoder to the AR, AW and W paths. No registered stage is
needed for the 11-way lookup arbiter. A synthesis of ``lgz_dma`` alone at
``DEC_NUM`` = 2 (``make synth SYNTH_TOP=lgz_dma`` with ``SYNTH_LIST`` naming the
file lists of ``rtl/common``, ``rtl/atc`` and ``rtl/dma``) placed its latest path inside a read stream's length sums, not in the
arbitration.

Every output of the memory master, apart from the constant size and burst
fields, comes from a register. The W channel has an output register with a
skid register behind it, so the write buffers see a ready that comes from a
register and not from ``m_wready``. A beat leaves one cycle after its buffer
offers it, and a burst still moves one beat per cycle while ``m_wready``
stays high.

Stream ends
-----------

A stream ends with a one-cycle ``done_valid``. A read stream ends after its
last beat has been taken, a write stream after its last B response.

============  ==============================  ===============  ================
status        cause                           done_bytes       done_addr
============  ==============================  ===============  ================
OK            every byte moved                the length       0
FAULT         a translation denied, or        first stream     first stream
              without the needed permission   address in the   address in the
                                              denied 4 KB      denied 4 KB page
                                              page, minus the
                                              start
BUS_ERROR     SLVERR or DECERR on R or B      0                0
CANCELLED     ``cancel`` was raised           0                0
============  ==============================  ===============  ================

After a fault or a bus error the stream issues no new burst and waits for the
bursts already issued. A read stream delivers the beats already in its output
stage, drops the rest of the landing data and never raises ``rd_last``. A write
stream writes the bursts that were translated before the fault, accepts and
drops the client's remaining beats, and ends when it has all of them. A cancel
stops the stream at the next burst boundary. A cancelled read stream drops its
undelivered beats at once, a cancelled write stream drops its untranslated
buffered beats and accepts beats while ``cancel`` is high. Both end after their
issued bursts retire. When a fault is found on a burst inside a page whose
earlier bursts were already written (the page was invalidated and then denied
in between), those earlier bursts are not counted in ``done_bytes``.

Page-fault state of a stream
----------------------------

Every stream except the record stream can wait for a page instead of ending
with FAULT. The stream's burst walker holds this page-fault state, and the
page request unit ``lgz_dma_page`` sends the requests and routes the
responses. The tag of a stream's page request is its AXI ID (0 to 5 and 8 to
11, as in the client table above), so each tag belongs to exactly one stream
and a stream has at most one page request outstanding.

A client asks for page requests with ``cmd_block`` beside its command. Only
such a stream's faults are recoverable: a denied completion for the page of
its burst, or a lookup that hits an entry without the stream's access. A
completion that is granted without the access is installed, and the lookup
that follows hits the entry and shows the fault. A stream without
``cmd_block`` ends with FAULT as before.

=======  ==================================================================
state    what the walker does
=======  ==================================================================
ALLOC    waits for a page request slot, holding the burst's reservation
PAGE     its request is granted, and it waits for the response
ASK      after SUCCESS, asks again with a forced lookup
=======  ==================================================================

The walker stops at the faulting burst. Bursts that it issued before complete
as usual, and a read stream keeps delivering their data. Each stream has one
burst in translation at a time, and the next burst is looked up only after the
previous one is issued, so no other burst of the stream holds a translation.
A FAULT answer takes no in-use count, and neither does a denied completion, so
a waiting stream holds no count, and an invalidation that the host sends
before its answer completes once the issued bursts retire. The cache
therefore needs no port that gives counts back.

``lgz_dma_page`` keeps the number of page requests that are granted and not
yet answered. A waiting stream is granted, round robin among the waiting
streams, while that number is below ``cfg_pr_alloc`` and the request output
register is free. The number counts a request from its grant, before its
handshake, so the requests outstanding at the port never exceed
``PR_ALLOC``. When you lower ``PR_ALLOC`` below the number, no request is
granted until enough responses have arrived. ``preq_*`` comes from registers.

A response is taken in the cycle it arrives (``prsp_ready`` is high outside
reset). It goes to the stream whose request with that tag has had its
handshake. Its code decides the end:

=========  ================================================================
code       what the stream does
=========  ================================================================
SUCCESS    looks the burst up again with ``lk_force``, so the page is
           translated anew by a request slot of its own, then issues the
           burst once the translation hits
INVALID    ends with FAULT and ``done_pr`` 1
FAILURE    ends with FAULT and ``done_pr`` 2 (code 3 too)
=========  ================================================================

A forced lookup that finds no free slot asks again, still forced. When the
translation after SUCCESS is denied or still lacks the access, the stream ends
with FAULT and ``done_pr`` 3, without a second request. ``done_bytes`` and
``done_addr`` are those of the faulting burst, as for any FAULT.

A cancel, or a bus error of an earlier burst, ends a stream that waits for
allocation at once, with CANCELLED or BUS_ERROR. A stream whose request is
granted keeps its tag until the response, discards it and then ends with the
same status. A fault that arrives while the stream is stopping ends the stream
at once with that status.

``pr_wait`` is high while the walker is in ALLOC or PAGE, and after SUCCESS
until the faulting burst is issued or the stream ends.

A response whose tag has no request past its handshake changes no state, and
``prlog_valid`` pulses with its tag. ``stat_pr_sent`` pulses for each request
handshake and ``stat_pr_failed`` for each response INVALID or FAILURE to an
outstanding request. The three pulses come from registers, one cycle after
their handshake. During reset ``preq_valid`` and ``prsp_ready`` are low, and
the unit forgets every outstanding request.

The time from the answer that shows a fault to ``preq_valid`` is two cycles
when allocation allows and no other stream waits, and one more cycle for
every other waiting stream ahead in the round robin, so at most 11 cycles
with two pipelines and ``preq_ready`` high. A completion that is granted
without the access shows the fault only at the lookup after its install, so
from that completion the time also includes the install and one lookup.
After SUCCESS, the forced lookup waits for at most one lookup of every other
stream (10 cycles), and the request slot raises ``xreq_valid`` four cycles
after the grant, so the translation request follows the response within 15
cycles when a slot is free. ``mem_pr_success`` measured at most 14 cycles
from a completion to its page request, with ten streams faulting at once,
and ``mem_pr_budget`` at most 2 and 6 cycles with every stream busy.

Translation cache
-----------------

The cache has 64 entries tagged by PASID, privilege and virtual page, for
4 KB and 2 MB pages, each with its read and write permission and an in-use
count. A lookup takes two cycles: stage 1 compares the tags, stage 2 checks the
hit again and answers.

=========  ==============================================================
answer     meaning
=========  ==============================================================
HIT        the physical page, and the entry's in-use count goes up by one
FAULT      the entry lacks the permission that the burst needs
WAIT       a miss, and the burst waits on one of the 8 request slots (one
           already outstanding for the same page, or a new one)
RETRY      no slot is free or the stage-2 check failed, and the burst asks
           again
=========  ==============================================================

The count goes down when the burst retires: at its last R beat or at its B
response. A slot sends ``xreq_*`` with the slot number as its tag. A denied
completion frees the slot and fails every burst that waits on it with FAULT.
A granted completion is parked in its slot until it is installed, and every
burst that waits on the slot then asks again, so hits to other pages go on
while a miss is outstanding.

An install takes a free entry if there is one, and otherwise a visible entry
whose in-use count is zero. The victim is chosen round-robin in groups of eight
entries from the previous cycle's candidates, and checked again against the
current cycle when it is used. While no such entry exists, completions stay
parked and their bursts wait (DR-8).

Invalidation
------------

Invalidation requests wait in a two-entry queue and run one at a time in three
steps:

1. Apply (one cycle): every visible entry of the PASID whose page overlaps the
   range becomes invisible and is marked. Every outstanding slot of the PASID
   whose 2 MB region overlaps the range is marked stale, because its
   completion may return a 2 MB page. No install happens in this cycle.
2. Wait: a marked entry is freed once its count is zero. The step ends when no
   marked entry is left and no stale slot is still outstanding at the agent.
3. Complete: ``inv_cpl_valid`` is raised with the request's tag.

A stale completion is never installed, and its bursts ask again, so they
translate the page anew. The stale bit is read when the slot is installed,
not when its completion arrives.

An invalidation matches every valid entry of its range, visible or not,
because an entry also becomes invisible when a newer translation of its page
is installed over it, and a burst may still count on it.

Page requests
-------------

A stream of a ``block_on_fault`` job that meets a fault stops at the faulting
burst and sends a page request from ``lgz_dma``. The cache takes part in two
ways: a forced lookup, which ``lk_force`` marks beside ``lk_valid``, and the
install over an existing entry.

A stream sends a forced lookup for its faulting burst when it resumes after
SUCCESS, and only for that burst. The forced lookup never counts a hit and
never merges into an outstanding slot. In stage 2 it takes a free slot, or
answers RETRY when none is free, and the stream then asks again with a
forced lookup. When it takes a slot it marks every other outstanding slot of
the PASID whose 2 MB region holds the page stale, in the same way as an
invalidation, because their answers may predate the host's change. Later
lookups of the page merge into the forced slot as into any other. After the
WAIT answer the stream's lookups of the burst are ordinary ones.

A forced slot that is marked stale, by an invalidation or by a later forced
lookup of the page, is not freed. When its stale completion arrives, or when
it is parked and would be dropped, the slot sends its translation request
again with the same tag and its stale bit clear, and its bursts keep
waiting. A resumed burst therefore only ever sees an answer that was given
after its page response. An invalidation does not wait for the request that
is sent again.

Every install hides each other visible entry of the same PASID and privilege
whose span overlaps the new entry's span, and the victim is never hidden. A
hidden entry is freed once its count drains, like an invalidated entry, so
one page never has two visible entries. A lookup in stage 1 that matched a
hidden entry is not counted in stage 2, by the same check again that covers
an invalidation.

A stopped stream must hold no count, so that an invalidation that the host
sends before its answer can complete (DR-16). The DMA unit meets this
without a port of its own: a stream has at most one burst in translation,
it looks a burst up only after the previous one is issued, and a FAULT
answer takes no count.

Rules found by the models
-------------------------

The Murphi models (``model/README.rst``) found each rule below necessary: with
any one of them removed, they give a counterexample. Each counterexample has a
directed test that reaches its race.

==================================================  ==========================
rule                                                test
==================================================  ==========================
Stage 2 counts a hit only if the entry is still     mem_cx_requalify
visible. Otherwise a hit that passed stage 1 in an
invalidation's apply cycle is counted after the
invalidation has read the counts.
No install in the apply cycle.                      mem_cx_requalify
An install cancels a stage-1 hit on the entry it    mem_cx_kill
replaces.
The victim is never the entry that stage 2 counts   mem_cx_kill
in the same cycle.
Victims are visible entries with a zero count       mem_inval_slow_write
(DR-8).
A slot that an invalidation overlapped is never     mem_cx_stale,
installed, and its stale bit is read at install.    mem_cx_requalify
A lookup that would merge into a slot freed in the  mem_cx_merge
same cycle asks again, because that slot's wake-up
has already gone out.
A stopped stream holds no count of a burst that     PR-1
was looked up and not issued (DR-16).
A forced lookup takes a slot of its own and never    PR-2
merges into an earlier request (DR-17).
A forced lookup marks the earlier requests of its    PR-3
page stale (DR-17).
A stale forced request is sent again and keeps its   PR-4, atc_forced_stale
waiters.
An install hides the other visible entries of its    PR-5, atc_install_over
page.
An invalidation matches invisible entries that are   PR-6, atc_inval_hidden
still counted.
==================================================  ==========================

The cases named PR-n are described in ``dv/tests/cases/murphi_cases.rst``
for the top-level tests. The ``atc_`` tests are those of the cache's unit
testbench.

The models also bound the DMA unit. A burst that holds a count and cannot
issue because an earlier burst of its stream still waits for its
translation keeps an entry from being a victim. The number of such bursts
over all streams must stay below the 64 entries, or every entry can be held
while the earlier bursts wait for a victim. The DMA unit has none, because
it looks bursts up in order, one at a time per stream.

Decisions
---------

These points are not fixed by the specification and were decided here:

* ``lgz_atc`` sits inside ``lgz_dma``.
* Bursts are at most 8 beats (512 bytes), which keeps the landing buffers at
  256 beats per read client while 64 reads can still be outstanding.
* Privilege is part of an entry's tag. An invalidation matches both privilege
  levels of its PASID.
* A hit on an entry without the needed permission ends a stream without
  ``cmd_block`` with FAULT, and the page is not requested again. A stream
  with ``cmd_block`` sends a page request instead.
* BUS_ERROR and CANCELLED report 0 bytes and address 0.
* Invalidation completions follow request order because requests run one at a
  time.
* A stale forced request is sent again rather than waking its bursts, which
  the message model showed necessary when two streams fault on one page.
* An install hides the older entries of its page at the install and not at
  the forced lookup, so other streams keep hitting the old entry until the
  new answer is in.

Verification
------------

The testbench in ``dv/tb/mem`` builds ``lgz_dma`` with ``DEC_NUM`` = 2 and
drives all eleven clients against the memory
model and translation agent of ``dv/bfm``, with the checkers
``dv/sva/lgz_atc_chk.sv`` and ``dv/sva/lgz_dma_chk.sv`` bound in. The latter
checks the ID and user bits of every burst against the stream it was granted
to, the routing of R and B by ID and the outstanding limits. It binds
``lgz_dma_rd_chk`` and ``lgz_dma_wr_chk`` to every stream, which check its
handshakes, one open stream at a time, its beat count and its end, and
``lgz_dma_walk_chk`` to each burst walker, which checks the
walker's progress bound, reservations, translations and held bursts, and the
translation cache's answers to it. Read data is compared byte by byte with
the memory image. After a write, every byte of the
stream is compared with what the client sent, and in the alignment, 2 MB,
cancel and random tests the 64 bytes on either side are compared with what was
there before. The tests are listed in ``dv/tests/mem.tests`` and
run with ``make test``.

The testbench's page request agent takes every request, checks that its tag
belongs to a stream and is not outstanding, that its access matches the
stream and that no more than ``PR_ALLOC`` are outstanding, and answers as
each test plans the page: with a response code, with or without making the
page present, and optionally after invalidating a range and waiting for the
completion. A reset drops every request without an answer. At the end of
each test the statistics pulses and the stray-response log are compared
with the agent's counts. ``lgz_dma_chk`` checks the page requests at the
ports and the routing of each response, and ``lgz_dma_walk_chk`` checks
that a waiting walker holds no translation or lookup, issues nothing and
resumes at the burst that faulted.

=====================  =========================================================
test                   case
=====================  =========================================================
mem_align              lengths 1 to 9,000 at 7 offsets, within a beat, across
                       beats and across 4 KB
mem_page2m             2 MB pages and their borders
mem_long               64 KB streams on all eleven clients at once
mem_outstanding        64 reads and 32 writes outstanding are reached
mem_fault              denial in mid-stream, on the first page, and a write to
                       a read-only page, with address and bytes checked
mem_pressure           280 pages over 64 entries
mem_inval_slow_write   an invalidation of a page that a write still uses, after
                       100 replacements, completes only after the write's B
mem_inval_random       60 random invalidations during traffic
mem_cx_stale           completions that an invalidation made stale
mem_cx_requalify       hits and installs that meet an invalidation's apply cycle
mem_cx_merge           merges into slots that are freed in the same cycle
mem_cx_kill            hits on entries that are replaced in the same cycle, and
                       replacements in the cycle of a counted hit
mem_backpressure       random streams with backpressure on every channel
mem_reset              reset in mid-traffic, then streams opened in the first
                       cycle after it
mem_cancel             cancel of a read and a write with transfers outstanding
mem_cancel_command     a command offered with ``cancel`` already high on each
                       client, alone and all at once, taken within 16 cycles
                       and ended CANCELLED without a lookup, then a plain
                       stream
mem_cancel_pulse       as mem_cancel_command on each client alone, with
                       ``cancel`` lowered in the cycle after the handshake
mem_bus_error          SLVERR on a read and DECERR on a write
mem_client_ids         one stream on each client alone, whose bursts all carry
                       the client's ID and user bits
mem_pipes_interleave   random streams on the eight pipeline clients at once,
                       with backpressure, data checked per stream and the two
                       pipelines' bursts interleaved on the bus
mem_pipes_fair         equal loads on both pipelines with the outstanding
                       limits reached: when one pipeline ends, the other has
                       moved at least 85% of its beats
mem_pr_success         an absent page in mid-stream and on the first page of
                       all ten streams at once, and copy-on-write upgrades of
                       every write stream after an invalidation, each ending
                       OK with one page request, and a record fault without
                       one
mem_pr_fail            INVALID, FAILURE, code 3, SUCCESS that leaves the page
                       denied or read-only, and streams without
                       ``cmd_block``, with status, ``done_pr``, bytes and
                       address checked
mem_pr_alloc           ``PR_ALLOC`` 1 with ten faulting streams, and 4 lowered
                       to 1 with four requests outstanding
mem_pr_cancel          cancel while waiting for allocation (no request, end
                       at once) and while the request is outstanding (end
                       after the response, no translation request)
mem_pr_stray           responses with no request, beside an outstanding
                       request, logged with their tags
mem_pr_inval_cow       copy-on-write of HARQ writes whose host invalidates a
                       range and a whole PASID before it answers, while the
                       stream's earlier writes are outstanding
mem_pr_older_answer    an older read-only answer for the page held in flight
                       until after SUCCESS
mem_pr_reset           a reset with ten page requests outstanding, then the
                       same faults again
mem_pr_budget          the fault and resume budgets with every stream busy
=====================  =========================================================

Each ``mem_cx_`` test checks that its race was reached at least once, by
counting the event inside the cache.

The cache also has a testbench of its own in ``dv/tb/atc``, which drives
``lgz_atc`` alone with a translation agent whose answers each test plans, and
binds ``dv/sva/lgz_atc_chk.sv``. Its tests are listed in
``dv/tests/atc.tests``. Expected pages come from the test's own agent.

=====================  =========================================================
test                   case
=====================  =========================================================
atc_install_over       a forced lookup of a cached read-only page answers WAIT
                       on a slot of its own, the old entry answers HIT (and
                       FAULT for a write) until the forced answer is installed,
                       and every lookup after the install gets the new page,
                       while a burst still counts on the old entry
atc_inval_hidden       an invalidation of a page whose old entry a forced
                       install hid while a burst counts on it completes only
                       after that burst retires, once with the install before
                       the invalidation and once with the invalidation right
                       behind the completion
atc_forced_stale       a second forced lookup of a page marks the first forced
                       request stale, whose answer is then asked again under
                       the same tag without waking its waiters, and both
                       answers are installed in the order they arrive; an
                       older plain request marked by a forced lookup is not
                       installed and its waiters ask again
=====================  =========================================================

Known limits
------------

The translation agent computes a completion when it sends it. A stale
completion therefore carries the current translation, and a cache that
installed it would still move correct data. Only the checker's assertion that
no stale slot is installed, and the count in ``mem_cx_stale``, show that the
rule holds.

No test reaches the case where every entry is in use and a completion has to
wait for a victim. Each stream's outstanding bursts are contiguous, so with at
most 96 bursts outstanding and one lookup held per stream, at most about 26
entries can be in use at once. The wait is kept because the models show that
the replacement rule depends on it at smaller sizes.

The lookup channel is never the bottleneck in the tests, so ``mem_pipes_fair``
shows the round robin of the AR and AW arbiters only. The lookup arbiter's
waiting bound is checked by the assertion bound to every ``lgz_rr_arb``.
