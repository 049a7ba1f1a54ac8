Job unit and registers
======================

The job unit (``lgz_job``) takes each job that the scheduler dispatches to
the decoder or the encoder, validates its descriptor, keeps it in one of 16
table entries, runs it through a decoder pipeline (a rate dematcher and a
decoder core) or through the encoder, and writes its completion record
under the job's own PASID. With the build parameter ``DEC_NUM`` set to 2
(the default) the unit feeds two decoder pipelines. Records of one row and
work queue leave in dispatch order, and a long job of one flow does not
hold back the records of other flows. The unit also keeps the 16 running
transport-block CRCs, sends the interrupt messages, runs the abort and
drain commands and pushes record write failures into the error log.
The register file (``lgz_csr``) is the APB4 slave of the block. It holds
the work-queue configuration, the permission-table staging registers, the
statistics and the error log, and it starts the commands.

Pipeline ports
--------------

Every port that serves a decoder pipeline is ``DEC_NUM`` copies of the
signal of the microarchitecture document (section Unit interfaces), with
pipeline p in bits [p*w +: w]. The dispatch, encoder, record, command,
portal and event ports are single.

=====================  ========================================================
ports                  use in the job unit
=====================  ========================================================
``rdm_start_*``        one start presented at a time, on one pipeline; the
                       payload (job, buffer, descriptor, PASID, privilege) is
                       the same on every copy and only the valid bit names the
                       pipeline
``rdm_done_*``         a fill ended; the job index names the entry
``rdm_cancel*``        stop a job that this pipeline's rate dematcher holds
``dec_start_*``        each pipeline has its own start register
``dec_start_ctx``      24 bits, the running CRC for a last CB, else 0
``dec_buf_free*``      the core has read the buffer
``dec_done_*``         a decode ended; with an OK status ``dec_done_crc`` and
                       ``dec_done_shift`` (24 bits each) feed the context
``dec_cancel*``        stop a job that this pipeline's core holds
``stat_dec_start``     pulse in the cycle after each decode start handshake
``stat_dec_busy``      high from the cycle after a decode start to the cycle of
                       that job's ``dec_done``, while the core holds any job
``rdm_pr_wait``,       a stream of the pipeline waits for a page; the pipeline
``dec_pr_wait``        is assigned no job while either is high
``rdm_done_pr``,       the page request outcome of a FAULT, copied into the
``dec_done_pr``        record's pr field
=====================  ========================================================

The page request ports of the encoder and the configuration are single:

=====================  ========================================================
ports                  use in the job unit
=====================  ========================================================
``enc_pr_wait``        no encode job is started while it is high
``enc_done_pr``        the page request outcome of an encoder FAULT
``cfg_wq_pr_enable``   ``WQ_CFG.pr_enable`` of each work queue, read in the
                       cycle of the dispatch handshake for check 14 and for
                       the pools
``cfg_pr_pool_dec``,   the ``PR_POOL`` fields
``cfg_pr_pool_enc``
``dec_pr_full``,       high while the engine's pool count is at least its
``enc_pr_full``        pool register (to the scheduler)
=====================  ========================================================

Job flow
--------

A dispatched job passes through these steps.

1. **Validation.** The validator takes one descriptor at a time from
   either dispatch port and checks the fields in the order of the interface
   specification (section Validation). When both ports hold a job that may
   take an entry, the ports take turns. A job that fails goes straight to
   the table with status DESC_ERROR and the code of the first failing
   check.
2. **Table.** The 16 entries are shared by the two engines. A job takes
   the lowest free entry when it is dispatched and frees it when its record
   retires. The descriptor is kept in a small RAM until its engine starts,
   and the fields the record needs (PASID, privilege, row, work queue, tag,
   vector and record address) are kept in the entry. An age matrix
   (``lgz_job_order``) knows, for every entry, which live entries are older.
   Every start, cancel and record choice is the oldest entry of a one-hot
   mask, found in one AND-OR level per entry and registered before use.
3. **Assignment and fill.** The oldest valid decode job that waits for a fill
   and whose wait masks are clear (section Wait masks) is assigned to a
   pipeline by the rule of the interface specification (section Ordering).
   Each input buffer has a work counter. It is loaded with the job's decoder
   cost (microarchitecture specification, section Cost functions) once the
   fill's descriptor has been read, falls by one in each cycle from the core's
   decode start of that buffer, and is cleared when the buffer is freed. A
   pipeline's work ahead is the sum of its two counters. A pipeline is
   eligible when it reports no page wait on ``rdm_pr_wait`` or ``dec_pr_wait``
   and holds no unfinished ``block_on_fault`` job, and open when it is also
   ready at its rate dematcher and has a free input buffer in its core. The
   eligible pipeline with the least work ahead is preferred, and on a tie both
   are. A counter per rate dematcher counts the cycles of its busy stretch
   (``rdm_start_ready`` low) up to 256, and the dematcher is fresh while it is
   busy and its counter is below 256. An eligible pipeline is near when its
   work ahead is at most ``PIPE_LEVEL`` (1,024) cycles above that of the other
   eligible pipeline and the other pipeline's rate dematcher is not fresh, so
   a preferred pipeline is always near. The fill is issued to the lowest open
   preferred pipeline, and when no preferred pipeline is open, to the lowest
   open near one. Otherwise the job waits for the preferred pipeline. The near
   pipeline is taken because the work counts no fill time, and a job held for
   a long fill would leave the other pipeline idle under long host latencies.
   A fresh dematcher still holds the job, because a short fill (about 170
   cycles for K=40) ends before the other pipeline's decode would, and the
   job would otherwise start behind that decode. The wait always ends, because
   the jobs in the preferred pipeline's buffers wait for no later job and free
   their buffers once decoded, and a pipeline that begins a page wait leaves
   the choice. Later jobs that wait for nothing still pass a job that waits
   for another job. The compares of the sums and of the margin
   (``second_less``, ``work_tie``, ``first_far`` and ``second_far``) are
   registered from the counters with the cycle's buffer frees applied, so a
   freed buffer's pipeline can take a fill in the cycle it opens. In the
   cycle after a counter load the compares are stale, and no fill is issued
   while the loaded pipeline is open. A stale compare understates only the
   loaded pipeline's work, so a fill that it allows to the other pipeline is
   also allowed by the fresh one, and a fill that it holds waits one cycle. A countdown step seen a cycle late is
   harmless. Only one start is presented at a time, so at most one start
   handshake happens per cycle. Each start lends one of the pipeline's two
   input buffers, which stays busy until the core pulses ``dec_buf_free`` for
   it, or until the job ends without reaching the core. The one-pipeline build
   has no counters, and its pipeline is preferred and near whenever it is
   eligible.
4. **Core.** Each pipeline starts its decodes in the order of its fills:
   its oldest filled job is presented on its ``dec_start_*``, and a younger
   one never passes it. Because fills no longer follow dispatch order, each
   entry records at its assignment the job that holds the pipeline's other
   buffer while that job's fill or decode start is pending, and it is not
   presented to the core before that job. An assigned job never waits for
   another job, so a core never stands idle behind a job of its pipeline
   that waits for a context.
5. **Encoder.** Valid encode jobs are started on ``enc_start_*`` in
   dispatch order, as soon as the encoder is ready and ``enc_pr_wait`` is
   low. The encoder holds several jobs in its stages and reports each one on
   ``enc_done_*`` in the order it took them.
6. **Record.** An entry whose job has ended can retire once every older
   entry of its flow has retired and its context events are done. The
   record writer takes the oldest such entry and writes its 32-byte record
   on the ``rec_`` stream, in bytes 0 to 31 of one beat. The stream's done
   pulse is followed in the next cycle by ``ret_valid`` with the job's row
   and by ``ev_record``. The job's interrupt message follows when the
   descriptor asks for one, then the error interrupt when the record write
   failed and ``ERR_VECTOR.enable`` is set.

The descriptor RAM has one read port. When several starts are due in one
cycle, the rate dematcher start goes first, then the cores by pipeline
index, then the encoder. A start is presented three cycles after its job
became the oldest candidate (pick, descriptor read, load), and the next
start of the same kind can be picked in the cycle after the handshake.

Each engine is sure of two entries (``JOB_RESERVE``). While the other
engine holds fewer than two, a dispatch is taken only if the entries left
free afterwards make up the difference, so either engine can hold at most
14. Without this rule a backlog of decode jobs waiting for the cores could
hold every entry while an encode job waits at the dispatch port, and the
encoder would stand idle behind an unrelated engine.

The job unit takes every dispatched job while its engine has room, so it
bounds no flow itself. A flow's share of the decoder entries is bounded by
the scheduler, which dispatches at most 8 decode jobs of one flow until
their entries are freed (scheduler description, section Job table share).
The unit gives the entry's work queue and row back on ``hold_ret_*`` in the
cycle in which it frees a decoder entry. An encoder entry gives nothing
back. The entry is freed after the record's last step, so a flow's count
covers the interrupt messages as well.

The check of code 6 walks the permuted columns of the sub-block
interleaver, one per cycle, until it finds a non-NULL position. For every
K above 92 the first column has one, so the walk takes one cycle and the
validator takes a new job every six cycles, or every five when one of the
first four checks fails. For smaller K the walk can take up to 32 cycles.
The walk counts the dummy and filler rows at the top of each permuted
column, which are at most three because at most 94 positions of d0 are
dummies or filler. K is checked by range and by the step of its range. No
table and no divide is used.

Check 14 fails a job whose ``block_on_fault`` bit is set while
``cfg_wq_pr_enable`` of its work queue was low in the cycle of its dispatch
handshake. It is the last check, so a job that fails an earlier check keeps
that check's code, and like every failing CB it leaves its context as it
was. The pools read the same value, so a job counts in its engine's pool
exactly when it was allowed to ask for page requests.

An encode job skips checks 8 and 9, fails check 3 also when crc_attach is
set and F + 24 >= K, and fails check 10 also when any decode-only bit of
word 0 is set, so an encode job never touches a transport-block context.
A job whose opcode is not the opcode of the port it came
from fails check 1. The scheduler can only do that when a work queue is
bound to the other engine while it still holds descriptors.

The record fields come from the validator (DESC_ERROR), from
``rdm_done_*`` (FAULT or BUS_ERROR on the input or HARQ streams), from
``dec_done_*`` (OK, or FAULT or BUS_ERROR on the output stream) or from
``enc_done_*`` (OK with bytes and cycles, or FAULT or BUS_ERROR with the
stream code that the encoder gives). Fields that do not apply to the status
are 0. An OK encode record has flags and half_iters of 0. A FAULT record
carries in pr the ``rdm_done_pr``, ``dec_done_pr`` or ``enc_done_pr`` that
came with the reported stream's status, and every other record has pr 0,
including an ABORTED job whose engine reported a FAULT after the abort.

Retirement per flow
-------------------

A flow is a table row and work queue. When a job is validated, its entry
records the set of live entries of its flow, all of them older. A bit of
that set clears when its entry retires, and an ended job may retire once its
set is empty. Records of one flow therefore leave in dispatch order, and
records of different flows in any order. A K=40 decode takes about 90
cycles, so while one pipeline runs a job of several thousand cycles the
other can end and retire dozens of short jobs of other flows, far more than
the table holds.

The engine is not part of the flow. A work queue serves one engine, but when
software rebinds it while one of its jobs still runs, the jobs of that row
and work queue on the other engine wait for it, so their records keep
submission order. A job only ever waits for older jobs, which end on their
own engines, so the waits cannot form a circle, and the reserve rule still
gives each engine its entries.

Transport-block contexts
------------------------

The validator keeps the open flag, the owner PASID and the owner row of the
16 contexts. It applies the rules of the interface specification (section
Transport-block CRC contexts) when a job passes every check, in dispatch
order, so a second code block validated while the first one still decodes
sees the context that the first one opened. An abort of a row closes every
context that a job of that row opened.

A CB that an abort of its work queue ends in the validator (it is
dispatched while the abort is in force, or the abort comes during its
checks) still takes every check. If it passes, it opens or closes its
context as a validated CB does, and it ends ABORTED. It does not join its
context, so the running CRC stays as it was and the CBs that follow it find
the context open or closed as they would had it run. A CB that fails a
check ends ABORTED and leaves the context as it was. The validator keeps
the kind of the abort that hit the job for the rest of its checks. A CB
that a row abort hits in the validator opens and closes nothing, because
that abort closes the contexts of its row. This includes a CB whose last
check cycle is the command cycle of the abort, since the close in that
cycle cannot see a context that the CB opens.

The running CRCs are kept in ``lgz_job_ctx``. Every CB with tb set that
passes validation joins its context: its entry records the set of live
entries of the same context whose event is still pending, and keeps its
own event pending. The events of a context are handled one at a time in
that order:

========================  ====================================================
CB ends with              event
========================  ====================================================
OK ``dec_done``           fold: ctx = ctx x^len + crc mod g24A, with
                          ``dec_done_shift`` as x^len and ``dec_done_crc``
                          as crc; ctx is taken as 0 for a first CB
FAULT, BUS_ERROR,         settle: the running CRC is left as it was
ABORTED
DESC_ERROR                no event
========================  ====================================================

A job whose event must still wait keeps its CRC and shift in its entry. An
event is handled in two cycles: the lowest entry that has ended and whose
set is empty picks its operands, and in the next cycle the carry-less 24 x 24 product is
reduced with constant masks and written back, and the entry's bit clears
in every other set. The job can retire only after its event.

A last CB (tb and tb_last set, tb_first clear) reads the running CRC at its
decode start, into ``dec_start_ctx``. It is assigned to a pipeline only
when its set is empty, so every earlier CB of its context has been folded
or settled, and it waits in the table until then, without a buffer. A first
CB of the next transport block joins with the last CB in its set, so it
cannot fold before the last CB has ended, and the value the last CB reads
never changes under it. The wait cannot deadlock, because a job waits only
for earlier jobs and an assigned job waits for none.

Any abort whose target holds a waiting last CB ends it at once with
ABORTED, like every job that waits for an engine. An earlier CB that is aborted or faults is settled, so a last CB
that is not itself a target goes on to decode. This is the case of a work
queue abort of the first CB while the last CB, on another work queue,
waits on the other pipeline.

Wait masks
----------

No decode job is assigned to a pipeline and then made to wait there for
another job. Each entry keeps two masks of the earlier entries that it waits
for, both complete in the cycle the job leaves the checks, and the job is
startable while both are clear:

* The context mask is the set of ``lgz_job_ctx`` above. Only a last CB
  waits for it.
* The HARQ mask holds, for a job with harq_in or harq_out, the earlier
  decode entries of the same PASID with harq_in or harq_out whose image
  (``harq_addr`` to ``harq_addr`` + 3K + 11) overlaps its own and that are
  still waiting for a fill or filling. A bit clears when its entry leaves
  those states, at its ``rdm_done`` (every HARQ write has its B response,
  or the job ended early) or when an abort ends it before its fill. An entry
  that leaves them never returns to them, and a freed entry leaves every
  mask.

``lgz_job_wait`` keeps the images and the HARQ masks. It takes the image
of each dispatched job, adds 3K + 11 in the next cycle and compares the
image with every entry's image in the cycle after, one comparator pair per
entry. An image whose last byte passes the top of the address space wraps
to address 0 and is compared as two ranges. The compares need three cycles
from the dispatch, and the checks take at least four, so the compares are
settled when the job joins. Each wait bit of a mask is ANDed with the current state
of its entry, so a mask clears in the cycle its last predecessor finishes.

The parameter ``IMAGE_W`` sets how many address bits the images keep, all
64 in every build. The formal harness of the job table keeps its HARQ
addresses below 256 and sets it to 16, so that the proof does not carry
64-bit compares. The proof of ``lgz_job_wait`` alone also sets it to 16, and
its images wrap at 2^16 as the build's wrap at 2^64.

The pick of the oldest startable job is one AND-OR level per entry over
the age matrix, with the two mask-clear bits in its mask, and it is
registered before use like every other pick.

A start that is already presented stays presented. A pipeline whose
``rdm_pr_wait`` or ``dec_pr_wait`` rises in the two cycles between the
assignment and the presentation therefore still gets the job, and it waits
there with the page. The same holds for an encode job and ``enc_pr_wait``.

A pipeline that holds a decode job with ``block_on_fault`` is assigned no
other job from that job's fill start until its ``dec_done``, or until the
job ends earlier with a failed or cancelled fill, an abort or a cancelled
decode. Such a job can still meet a page fault after its pipeline is ready
again, on its output write or on the tail of its HARQ write, and a job
filled behind it would then wait for another job's page and hold the
retirements of its own flow. The ``block_on_fault`` job itself may go to a
pipeline that holds other jobs. Each entry keeps a bit from its fill start
until its input buffer is released, and each pipeline registers the OR of
its entries' next bits, so the pipeline is closed from the cycle after the
fill start. Only pipelines that run ``block_on_fault`` jobs lose the overlap
of one job's fill with another's decode.

Page request pools
------------------

Each engine counts its entries whose work queue had ``pr_enable`` in the
cycle of the dispatch handshake, from the next cycle until the entry frees.
``dec_pr_full`` and ``enc_pr_full`` are high while the count is at least
the engine's ``PR_POOL`` field. The scheduler keeps the engine's
``pr_enable`` work queues out of its choice while the signal is high, so
in normal operation the count never passes the pool.

The job unit takes every descriptor at a dispatch port whatever the count,
because the scheduler cannot withdraw a descriptor that it has chosen. If
the unit refused it, the port would stay held for every work queue of the
engine until the entries of the page request work queues retired, which can
take a whole page wait. A lowered ``PR_POOL`` or a newly set ``pr_enable``
therefore takes effect at the scheduler's next choice. The descriptor that
the scheduler had already chosen for each engine, at the port or on its way
there, is still taken, and it counts in the pool if its work queue has
``pr_enable`` in the cycle of the handshake. The count can then stand above
the new pool by the entries already held plus at most one per engine. From
then on it only falls until it is below the pool.

The count rises only in one of two cases:

* it is below the pool in the cycle of the handshake;
* the pool, or the ``pr_enable`` bit of the descriptor's work queue,
  changed after the previous handshake of that port. The scheduler chooses
  for a port only while the port is empty, so only such a descriptor can
  have been chosen under the old setting.

Commands
--------

``CMD`` starts one command at a time. The register file sends it to the job
unit on ``cmd_valid``, and the job unit acknowledges it with a
``cmd_done`` pulse once it no longer holds a job of the target.

=========  ===================================================================
command    effect
=========  ===================================================================
abort      The target is blocked (``blk_valid``). Queued jobs of the target
           that are dispatched later get ABORTED records without engine
           time. Jobs waiting for an engine are retired as ABORTED at once.
           Jobs on a rate dematcher, in a core or in the encoder are
           stopped with ``rdm_cancel``, ``dec_cancel`` or ``enc_cancel``
           and get ABORTED records. Jobs whose data is already complete
           keep their own record.
drain      The target is blocked. Its jobs run normally.
release    The block is removed.
=========  ===================================================================

A row target matches jobs by table row, and a work-queue target by work
queue, on both pipelines. The target stays blocked until the next command.

Each cancel port names one job at a time. It names every stopped job of its
engine at least once, oldest first, and then stays on the oldest one, so an
engine with several jobs in its stages sees each cancel without waiting for
the older jobs to end. The cancels of a pipeline name only the jobs that
this pipeline holds.

``CMD_STATUS.done`` follows the rule of the microarchitecture document
(section Job unit to portal and registers). For a row target the register
file reads the row's outstanding count through the table request port
every 16 cycles, and only in cycles in which the APB does not use the port.
A release is done when the job unit has acknowledged it.

Registers
---------

The register map, the reset values and the access rules are given in the
interface specification (section Registers). The register file captures
an access in the first cycle of its access phase and answers it with
``pready`` in the second, one wait state for every read and write. Writes,
table requests and commands take effect at the end of that second cycle. A
refused write changes nothing, and reads of the write-only registers
return 0.

A write of 1 or 2 to ``PTAB_CMD`` sends a table request from the captured
access, and the reply updates ``PTAB_CMD.refused`` (write) or the staging
registers (read) before the next access can read them. Other values do
nothing.

The half-iteration counter adds the record's half_iters for every record.

When the portal and the job unit push into the error log in the same
cycle, the portal's entry goes first. A pop in the same cycle as a push
frees its slot for that push.

Records and interrupts
----------------------

Exactly one record is written for every dispatched job, and only one
record write is open at a time. A record whose own write ends with FAULT
or BUS_ERROR still retires its job and is counted in ``STAT_COMPLETED``. Its
error log entry carries code 3 or 4, reason 0, and the job's work queue and
PASID.

Verification
------------

The testbench in ``dv/tb/job`` runs both units together with stand-ins of
its own for the scheduler's two ports, one rate dematcher and one core per
pipeline, the encoder, the record stream, the interrupt port and the
portal's table port. Its parameter ``DEC_NUM`` is 2, and
``dv/tb/job/job_dec1.f`` builds it with one pipeline. The stand-ins take
programmed statuses, delays, CRCs and shifts per job, and each pipeline's
stand-ins can be held not ready, which steers jobs to a chosen pipeline.
The encoder stand-in holds up to three jobs and reports them in the order
it took them. Records of decode descriptors that fail validation are
compared word for word with the reference model, which also keeps the
transport-block contexts' open flags and owners. For an encode descriptor
the testbench also builds the code from the model's checks shared by both
opcodes (2 to 7 and 13) and the encode rules of the interface
specification, and requires the model's own encode validation to agree.
Records of valid jobs are compared with the values the stand-ins returned.

The scoreboard checks that each record is that of an outstanding job and
that no older job of the same row and work queue, on either engine, is still
outstanding. It also checks, from the specification and not from the
unit:

* every rate dematcher start is one per cycle, and at its start the job
  waits for no earlier job by the rules of the interface specification
  (every earlier CB of its context ended, for a last CB, and every earlier
  job of its PASID on an overlapping image finished with the image, for a
  HARQ job);
* a start passes an earlier job that waits for a fill only while that job
  waits for another one, or within six cycles of the end of its last wait,
  counted from the first cycle the later start is presented; for a context
  wait the end is the cycle in which the unit handles the event;
* the pool signals equal a reference count of the live jobs of
  ``pr_enable`` work queues per engine, kept from the dispatch handshakes,
  the retirements and the interrupt handshakes, compared with
  ``PR_POOL`` every cycle;
* a job of a ``pr_enable`` work queue is taken with its engine's reference
  count at or above the pool only if the scheduler model chose it no later
  than the cycle in which the pool or the work queue's ``pr_enable`` last
  changed;
* each pipeline's decode starts follow its fills, skipping only jobs whose
  fill failed or that an abort ended;
* a last CB's ``dec_start_ctx`` equals a reference fold, in dispatch order,
  of the earlier CBs of its context (fold on an OK end not hit by an abort,
  settle otherwise, ctx taken as 0 for a first CB, multiplication done bit
  by bit modulo 0x864CFB), and every earlier CB of the context has ended
  when it starts (a CB hit by an abort ends at once unless an engine holds
  it or a start port offers it, else with its cancel); any other decode
  start carries 0;
* ``stat_dec_start`` pulses once per decode start handshake and
  ``stat_dec_busy`` is high for as many cycles as the stand-in core holds a
  job.

=====================  ========================================================
test                   content
=====================  ========================================================
job_regs               reset value and access type of every register (``CAPS``
                       with the pipeline count and page request capacity of
                       the build), every value of ``PR_ALLOC`` and
                       ``PR_POOL`` with the page request configuration
                       outputs,
                       PSLVERR cases,
                       partial strobes, configuration outputs, table row
                       write, refusal and read, a command with operation 0,
                       the statistics of a pipeline the build lacks unmapped
job_stats              counters against random portal events and mixed
                       records, the decode starts and busy cycles of each
                       pipeline against the handshakes, then clearing
job_validate           every check code with several variants, 300 small
                       circular buffers for code 6, 400 random field mutations
job_kscan              every K from 0 to 6,300 in steps of 4, and 6,143,
                       6,145 and 8,191
job_order              300 jobs with random delays, backpressure, stream
                       faults and interrupts
job_ctx                the context rules in a directed sequence, back-to-back
                       single-CB blocks on one context, code blocks outside a
                       block, a row abort that closes contexts, 250 random
                       jobs
job_abort_row,         abort with jobs queued, waiting and on the engines;
job_abort_wq           refused submissions, done only when nothing is
                       outstanding, release, then normal jobs; a second abort
                       while every input buffer waits for a stalled core,
                       after which both buffers of pipeline 0 must be used
                       again
job_drain_row,         the same with drain, no job aborted
job_drain_wq
job_recfault           record write faults and bus errors, error interrupt off
                       and on, error log contents
job_errlog             two pushes into an empty log, overflow with two pushes
                       at the last slot, pop order, pop and push at the full
                       mark
job_reset              reset in a rate dematcher, in a core and during a
                       record write, outputs low in reset, a read of ``ID``
                       or ``VERSION`` in the first cycle after it
job_enc_validate       every check code on encode jobs, each decode-only
                       field alone, the crc_attach room at K=40, opcodes on
                       the other engine's port, 200 small circular buffers,
                       500 random mutations on both ports
job_enc_mixed          400 decode and encode jobs with random delays,
                       backpressure, stream faults, interrupts and record
                       errors; records must pass older jobs of the other
                       engine
job_enc_share          each engine stalled with a backlog of 20 jobs while
                       the other finishes its jobs, the stalled one holding
                       14 entries, with work queues 0 to 3 on the decoder and
                       4 to 7 on the encoder; both engines backlogged
job_enc_abort_row,     abort with several target jobs on the encoder, then
job_enc_abort_wq       normal jobs
job_enc_drain_wq       the same with drain
job_enc_reset          reset with jobs on the encoder, during a record write
                       and while a start waits
job_flow_retire        a job of 8,000 decode cycles on the last pipeline; 48
                       short jobs of other flows on pipeline 0 must all get
                       their records while it decodes, and three later jobs
                       of its own flow must not
job_ctx_pipes          a first CB decoding for 600 cycles on pipeline 0 while
                       the last CB of its block waits on the other pipeline,
                       and the next block's first CB decodes on pipeline 0
                       before that last CB ends; then 40 blocks of 1 to 5
                       CBs on three contexts with random delays, readiness
                       and faults
job_dr12_wq            a first CB filling for 3,000 cycles on pipeline 0 and
                       its last CB waiting in the table: an abort of their
                       work queue ends both with ABORTED; then the same with
                       the last CB on another work queue, which must decode;
                       each followed by a new block on the context
job_dr12_row           the same abort by row
job_ctx_abort          eight rounds of blocks of 1 to 4 CBs on three contexts,
                       each followed by an abort of a work queue, with checks
                       and dispatch quiet when it starts (a row abort would
                       close contexts, which the model does not follow)
job_ctx_queued         a first CB, a last CB and a first CB with a bad QPP
                       held in the queue while a work-queue abort starts,
                       then a first CB and a last CB held while a row abort
                       starts; each aborted CB must end ABORTED, and the
                       records of the CBs that follow it must show its
                       context opened or closed by the rule above (work
                       queue) or left as the row abort leaves it (row); then
                       32 work-queue aborts started from 12 cycles before
                       to 19 cycles after a held first CB is let go, some
                       of them during its checks, each followed by a last
                       CB that must validate; then the same sweep with row
                       aborts of the first CB's row, one of them in its last
                       check cycle, each followed by a single CB of another
                       PASID on the context that must validate
job_rebind             a decode job of 3,000 cycles on row 1, work queue 3,
                       then an encode job and a decode descriptor through the
                       encoder port on the same row and work queue: their
                       records follow the long job's, while encode jobs of
                       other flows pass it
job_full_table         both engines stalled with 24 jobs offered: the table
                       holds 16, each engine at least two, and a decode job
                       waits at its port
job_assign             cores stalled, jobs of one cost: pipeline 0 when both
                       are idle or hold equal work, pipeline 1 when it holds
                       less, no start while every buffer is full; then 200
                       jobs with random readiness
job_pipe_choice        decoder costs from the cycle function: a short job
                       beside a long decode goes to the idle pipeline at
                       once; while the lighter pipeline's rate dematcher
                       is busy, a job waits for it, and goes to the other
                       open pipeline once that dematcher has been busy for
                       256 cycles if its work ahead is at most 1,024 cycles
                       more (no fill in the first 240 busy cycles, the fill
                       by 316, both ways, and at 1,024), never at 1,025; a
                       dematcher that is ready again within 256 busy cycles
                       takes the job itself, both ways; of two open
                       pipelines the lighter takes it; ties go to
                       pipeline 0, or to pipeline 1 while rate dematcher
                       0 is busy; a pipeline with a page
                       wait or a ``block_on_fault`` job is passed over; an
                       early-stopped job's buffer free drops its rest of
                       work; a running decode counts down, checked 250
                       cycles either side of the crossing; with one
                       pipeline every job fills pipeline 0
job_pr_validate        check 14 on both ports with and without ``pr_enable``,
                       behind earlier failing checks, a refused first CB that
                       leaves its context closed, and the pr field of FAULT
                       records from every stream with each outcome
job_wait_pass          a last CB and a HARQ retransmission behind a fill of
                       1,500 cycles: six later jobs that depend on nothing
                       (another PASID on the same image, a disjoint image of
                       the same PASID, plain jobs) fill, decode and get their
                       records on the other pipeline first; then 200 random
                       CBs and HARQ jobs of two PASIDs on four images
job_pr_wait            no assignment to a pipeline whose rate dematcher or
                       core waits for a page, and no encode start while the
                       encoder waits, then 150 mixed jobs under random page
                       waits
job_pr_pool            stalled engines with pools of 3 and 2: the pools fill,
                       other work queues still dispatch; pools lowered below
                       the counts with the engines running, then raised
job_pr_pool_lower      stalled engines: the decoder pool lowered from 3 to 1
                       while a page request job waits at the port, then
                       ``pr_enable`` set for a work queue whose job waits at
                       the port with the pool full. Each held job is taken
                       within 100 cycles, later jobs of other work queues
                       dispatch, later page request jobs wait until the count
                       is below the pool
job_dec1_*             order, ctx, abort_row, enc_mixed, reset, ctx_pipes,
                       dr12_wq, full_table, regs, stats, ctx_abort,
                       ctx_queued, wait_pass, pr_wait, pr_pool,
                       pr_pool_lower and pipe_choice with one pipeline
=====================  ========================================================

Each of the eight tests added for two pipelines was run on a copy of the
RTL with the feature it covers taken out, and failed: job_flow_retire with
every older entry in the flow set, job_ctx_pipes and job_dr12_wq with the
last CB not waiting for its context, job_ctx_pipes with events not waiting
for earlier ones, job_dr12_wq, job_dr12_row and job_ctx_abort with aborted
CBs never settled, job_dr12_wq with a waiting last CB ended only by a row
abort, job_assign with every job sent to pipeline 0, job_full_table with an
8-entry table, and job_rebind with the engine in the flow key.
job_ctx_queued and job_dec1_ctx_queued failed on a copy whose validator
applies no context rule to a CB that an abort ends there. job_ctx_queued also failed on a copy whose validator opens contexts
for a CB that a row abort hit, with a_ctx_row_abort_opens_none among its
errors, and both failed on a copy that counts a row abort only from the
cycle after its command.

Tests that need a job on a given pipeline steer it there with a page wait
on the other pipeline, which takes that pipeline out of the choice.
job_pipe_choice failed with 12 errors on the RTL that gave each job to the
lowest open pipeline, and job_dec1_pipe_choice passed on it. It failed with
6 errors and 104 checker failures on the RTL that held every job for the
pipeline with the least work (commit be92aac), in its segments of a busy
lighter pipeline within 1,024 cycles, and with 7 errors, all in the
segments of the busy stretch's age, on the RTL with the 1,024-cycle margin
alone (commit 1fbf2cb).

job_wait_pass passed on a copy of the RTL without the fill-order mask of
the core starts. The mask matters only when two fills of one pipeline end in
consecutive cycles while its start port is busy, and the stand-in rate
dematcher holds one job at a time, so no test reaches that case, and the
proof of the job table does not reach it within its depth either.

The testbench in ``dv/tb/job_wait`` (tests ``job_wait`` and
``job_wait_seed2``) runs ``lgz_job_wait`` alone at full width. It takes
directed images that wrap past address 0 and 3,000 random jobs with first
bytes near the top of the address space, near 0, near earlier images or
anywhere, and compares each joined mask and ``harq_clear`` with a
reference that takes images as arcs of the 64-bit address circle. The
formal job ``lgz_job_wait`` checks the same at 16 address bits.

Bound assertions (``dv/sva/lgz_job_chk.sv`` and ``dv/sva/lgz_csr_chk.sv``)
check the following:

* Every start, record, interrupt and dispatch transfer holds until taken,
  ``dec_start_ctx`` included, and only one dispatch is taken per cycle.
* Each record is that of an open job with no older open job of its row and
  work queue (a_record_order), ``ret_valid`` follows it, and there is one
  record per job.
* Each record follows its own command, which carries the job's record
  address and PASID, and no record is written while an engine still holds
  its job. The checker follows each job by its table entry and takes the
  recorded entry from the record writer, because tags need not be unique.
  The record must carry the tag and PASID of that entry's job
  (a_record_fields).
* At most one rate dematcher start is taken per cycle (a_rdm_one_start),
  and each assignment picks the oldest job that could start in the cycle
  before (a_rdm_start_order).
* No assigned decode job waits for another job: a last CB is filled only
  with its context mask clear (a_rdm_start_ctx_clear), and a HARQ job only
  when no earlier live job of its PASID on an overlapping image, found from
  the checker's own copy of the descriptors with images taken as arcs of
  the 64-bit address circle, is still waiting for a fill or filling
  (a_rdm_start_image_free).
* The wait masks name only older entries that are still live
  (a_harq_mask_older_live, a_ctx_mask_older_live), and a job joins at
  least three cycles after its image was taken, with no other image taken
  in between (a_join_settled, a_range_one).
* No job is assigned to a pipeline that waits for a page, and no encode job
  is started while the encoder waits for one.
* Each engine's count of ``pr_enable`` entries rises only from below its
  pool, or by a descriptor taken after the pool or its work queue's
  ``pr_enable`` changed since the port's previous handshake
  (a_pool_dec_bound, a_pool_enc_bound), and the full signals follow that
  count.
* Each core starts the oldest job filled on its pipeline that has not
  ended (a_dec_fill_order), and a last CB only when it is the oldest
  pending event of its context (a_ctx_read_order). The context events of
  the unit are handled in the order in which CBs joined their context
  (a_ctx_event_order).
* A context opens only as a job leaves the validator (a_ctx_open_at_end),
  and never for a job that a row abort hit there
  (a_ctx_row_abort_opens_none).
* The engines end their jobs in start order, and the record stream answers a
  record only after its data beat. The formal proof of the job table assumes
  both.
* The formal proof of the job table also assumes the scheduler's pool rule:
  a descriptor of a ``pr_enable`` work queue is presented only while the
  engine's pool is not full, or after the pool or that work queue's
  ``pr_enable`` changed since the port's previous handshake, or while it is
  the same descriptor held from the cycle before. Its pool bounds then check
  the unit's count and full signals against that rule.
* No more than 16 jobs are outstanding, and no engine holds more than 14.
* A dispatch takes a free entry, the engine counts match the entries in
  use, and the age matrix allocates and retires only matching entries.
* No pipeline or encoder takes a job twice, or ends or cancels a job it
  does not hold.
* ``stat_dec_start`` follows each decode handshake, and ``stat_dec_busy``
  is high while the core holds a job.
* The block target changes only by command.
* The APB protocol holds, and the error log's count matches its pushes and pops.
  Address and direction are stable from the setup phase to the access
  phase for every transfer (a_access_stable), data and strobes only for a
  write (a_write_stable).
