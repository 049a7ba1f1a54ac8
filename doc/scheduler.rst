Scheduler
=========

The scheduler (``lgz_sfq``) holds every accepted descriptor until an engine
takes it. It keeps the jobs of each work queue in 64 buckets, chooses a
bucket by a salted hash of the PASID, and serves the buckets of a work queue
by deficit round robin, charging each job its cost in engine cycles. Work
queues bound to the same engine share it by weighted round robin. The portal
(``lgz_portal``) admits the descriptors and keeps the counts that bound the
store, so the scheduler never refuses an enqueue.

Storage
-------

==================  =========  ================================================
structure           size       content
==================  =========  ================================================
descriptor store    512 x 533  descriptor, PASID and privileged bit, single
                               port
slot side table     512 x 24   table row and cost of the queued job
next pointers       512 x 9    successor of a slot in its bucket or parked
                               list
flow records        2048 x 54  per (row, work queue): bucket, queued count,
                               held decode jobs, and the parked list (head,
                               tail, count, target bucket)
deficits            512 x 25   deficit carried by a bucket between its turns
heads and tails     512 x 9    registers, with a busy bit per bucket
free list           512 x 9    RAM ring behind a four-entry flop buffer
held counts         512 x 5    registers, decode jobs held by the flows of
                               each bucket
retirement queue    16 x 11    flop FIFO of freed decoder entries (work
                               queue, row)
==================  =========  ================================================

A slot that was never used since reset is handed out from a counter, so the
store needs no clearing sweep. Flow records and deficits have a valid bit
per entry, cleared by reset.

The number of buckets per work queue is the parameter ``BUCKET_NUM`` of
``lgz_sfq``. The block uses the default of 64, the only size that is
synthesized and laid out. Smaller sizes serve the unit tests and the formal
proof.

==============  =======  ==================================================
parameter       default  legal values
==============  =======  ==================================================
``BUCKET_NUM``  64       a power of two from 4 to 2^20
==============  =======  ==================================================

Every width of the buckets, the search and the flow record follows from
``BUCKET_NUM``, and any other value stops elaboration. The bucket sizes in
the table above are those of 64 buckets.

Enqueue and dispatch updates
----------------------------

Every change to the lists and the held counts goes through one two-stage
pipeline. In the first stage the flow record is read, the bucket hash and
the job cost are computed and the descriptor is written to its slot. In the
second stage the record is updated and the slot is linked. A record written in the cycle of
a read is forwarded. An enqueue is registered at the scheduler's port and
enters the pipeline in the cycle after the portal's decision, every cycle if
need be. The bucket hash is computed at the port, with the salt of that
cycle. The job cost is computed from the registered descriptor in the
first stage, with the engine of its work queue taken at the port. A
retirement from the job unit waits in the retirement queue and takes the
first cycle without an enqueue. A dispatch takes the first cycle with
neither, so a long burst of enqueues delays dispatch by at most the 512
cycles that fill the store and the 16 retirements queued meanwhile.

A job that leaves the store frees its slot and pulses ``deq_dec_valid`` or
``deq_enc_valid`` in the second stage of its update. The slot can be handed
out again in the next cycle.

Bucket hash and salt
--------------------

Each work queue q has a 16-bit salt. Its bucket for a PASID p is::

    m      = p ^ {salt[3:0], salt[15:0]}                  (20 bits)
    r      = m rotated left by salt[3:0] places            (20 bits)
    bucket = (r * 20'h9E377) mod 2^20, bits [19:14]

With another bucket count the bucket is the top log2(``BUCKET_NUM``) bits of
the product.

The rotation and the carries of the product make the set of colliding
PASID pairs depend on the salt. A plain XOR of PASID and salt would only
rename the buckets and keep every collision.

The salt is a Fibonacci LFSR with the polynomial x^16 + x^14 + x^13 + x^11 +
1 and a period of 65,535 steps::

    salt_next = {salt[14:0], salt[15] ^ salt[13] ^ salt[12] ^ salt[10]}

After reset the salt of work queue q is 16'hACE1 ^ q. It advances one step
after every ``SALT_PERIOD`` dispatches from the work queue. A period of 0
keeps the salt.

Order across salt rotations
---------------------------

A job of a flow goes to the newly hashed bucket only when that keeps the
flow's order. It is parked on the flow's own list when the flow still has
queued jobs in another bucket, or when its parked list is not empty. The
first parked job fixes the list's target bucket. When the flow's last job
in its old bucket is dispatched, the parked list is spliced onto the tail of
the target bucket in the same update, and the target becomes the flow's
bucket.

The rule compares buckets, not salt epochs, so it holds however many
rotations pass while a flow waits. A flow that pauses with jobs queued
across two or more rotations and then submits again is parked like any
other. Rotations therefore do not wait for parked flows, and a flow has at
most one parked list.

A flow without queued jobs whose new hash differs from its bucket moves to
the new bucket at the enqueue. The flow's held decode jobs (section Job
table share) go with it, at that move and at a splice, so they are always
counted in the bucket of the flow's record.

Dispatch
--------

A dispatch takes seven cycles when the current bucket keeps its turn and
nine when a new turn starts. A bucket whose deficit does not cover its head
job adds a pass, and a dispatch waits for a cycle without an enqueue. The
scheduler keeps one descriptor ready in each engine's output register
(``dec_disp_*``, ``enc_disp_*``), which holds it until the engine takes it.

1. An engine is chosen among those with an empty output register and a
   non-empty work queue bound to them, alternating when both qualify. For
   the decoder a work queue counts only if one of its buckets with jobs is
   below its limit of job table places (section Job table share). A work
   queue whose job waits in the other engine's output register is passed
   over until that engine takes the job, so a work queue bound to the
   other engine keeps the order of its jobs.
2. The engine's current work queue keeps its turn for ``WQ_CFG.weight``
   dispatches while it has jobs, then the next non-empty work queue of the
   engine takes over. A weight of 0 acts as 1.
3. In the work queue, the current bucket is served while its turn lasts.
   A new turn goes to the next non-empty bucket in index order and adds
   ``WQ_QUANTUM`` to the deficit that bucket carried. The head job is
   dispatched when its cost is at most the deficit, and the cost is
   subtracted. Otherwise the deficit is saved and the turn ends. A bucket
   that empties loses its deficit.
   After reset the round stands at bucket 0 as if its turn had just ended,
   so the first turn goes to the first non-empty bucket above 0, and bucket
   0 comes last in that round.

The search for the next non-empty bucket takes two cycles. The first
registers the work queue's 64 busy bits, the busy bits above the current
bucket, and one summary bit for each group of eight buckets (below 16
buckets, for each half of the buckets). For a decoder dispatch the busy
bits leave out the buckets at or past their limit. The second
picks the first busy group and then the first busy bucket in it, from the
buckets above the current one if there are any, else from the lowest. A
bucket empties only when a job leaves, after the search, but a flow that
moves at an enqueue can take a bucket to its limit in any cycle. The
registered bits can therefore miss a bucket that an enqueue has just
filled or a retirement has just opened, and can hold one that a move has
just closed. When they hold no bucket at all, although the work queue was
chosen with one open, the pass ends without a turn and a work queue is
chosen again. A bucket that closes after the search still serves the job
at its head, whose flow held fewer than 8 decode jobs at the search. Only
the flow's own dispatch raises that count, and one dispatch is under way
at a time, so the flow's limit holds.

The cost is the decoder or encoder cycle function of the Legazpi-FEC
microarchitecture (section Cost functions), chosen by the work queue's
engine at the time of the enqueue. The encoder cost is saturated at
65,535, the largest 16-bit value. For a turn to serve at least one job,
set the quantum to at least the largest cost that the queue sees (3,944
cycles for K = 6,144 with 16 half-iterations and W = 64). An encode job costs
at most 2,841 cycles (K = 6,144, E = 131,071) when the bound n of that
section is 64 or more, but a small matrix with a short circular buffer can
cost up to the saturated 65,535.
A smaller quantum is correct but takes several visits per job. A quantum
of 0 acts as 1.

Rebinding a work queue
----------------------

A job takes the engine that its work queue is bound to when the scheduler
chooses it, and the job unit enters jobs in its table in the order in which
it takes them from the two output registers. After ``WQ_CFG.engine`` of a
work queue changes, the job that the old engine's output register holds is
still taken by the old engine. The work queue is not chosen for the new
engine until the job unit has taken that job, so the new engine's jobs of
the work queue enter the table after it, and the records of each flow keep
their order. The job in the old register fails check 1 when its opcode
does not match the old engine, and so does every queued job of the work
queue that is dispatched to an engine of the other kind.

The scheduler chooses one job at a time, and a choice starts only when the
previous job has reached its output register, so no job of the work queue
is between the store and an output register when the next choice is made.

Job table share
---------------

The decode jobs of each flow may hold at most 8 places of the job table
(``BUCKET_HOLD_MAX``), counted from the cycle in which the scheduler
dispatches them to the decoder until the job unit frees their entries. The
jobs counted are those in the decoder output register, in validation and
in the job table. Each flow record keeps the flow's held decode jobs, and
each bucket counts the held jobs of the flows whose record is in it. The
counts change in the second stage of the update pipeline:

==========================  ==============================================
update                      held counts
==========================  ==============================================
decoder dispatch            the flow and its bucket gain one
move at an enqueue          the old bucket loses the flow's held jobs, the
                            new bucket gains them
splice at a dispatch        the target bucket takes the flow's held jobs
                            from the old bucket, and for a decoder
                            dispatch the new job as well
retirement                  the flow and the bucket of its record lose one
==========================  ==============================================

For a decoder dispatch a bucket at or past 8 is left out of the busy map,
so its work queue serves its other buckets, and a work queue whose buckets
with jobs are all at their limit is skipped by the weighted round robin
like an empty one. A bucket that reaches its limit during its turn ends
the turn and loses its deficit, like a bucket that empties, so its deficit
cannot grow by a quantum on every turn that the limit cuts short. PASIDs
whose flows are in one bucket share its 8 places. A flow that moves into a
bucket whose flows hold jobs can take it past 8, and the bucket stays
closed until the sum falls below 8. A bucket counts at most the 15 decode
jobs that the output register and the job unit's 14 decoder entries can
hold, so its count is 5 bits wide.

The limit exists because the job unit retires a flow's jobs in order. A
long decode job and the short jobs of its flow that ended behind it would
otherwise hold every decoder entry, and jobs of other flows would wait for
the long job although a pipeline is free. The job unit takes every
dispatched job, so the bound acts in the scheduler's choice, as the page
request pools do.

The limit of 8 leaves 6 of the decoder's 14 entries to other flows. A
single flow still keeps both decoder pipelines busy, because it needs at
most a job filling, a job decoding and a job writing its output on each
pipeline, one job in validation and one in the output register. The limit
is the same in the one-pipeline build.

Encode jobs have no limit. The encoder runs its jobs in order, so no ended
encode job waits for an older one that still runs. Encoder dispatches are
not counted, and a work queue bound to the encoder sees every busy bucket.
A work queue that is bound to the encoder while its decode jobs are still
counted passes its queued jobs to the encoder at once, and the counts fall
as the decode jobs retire.

When the job unit frees a decoder entry it gives back the entry's work
queue and row (``hold_ret_*``). The scheduler registers the return, puts
it in the retirement queue and lowers the counts when the return passes
the update pipeline. Without an enqueue in the way, the lowered counts are
seen in the fourth cycle after the job unit frees the entry. A dispatch enters the pipeline only with the queue
empty, and between dispatches no job joins the count, so the queue holds
at most the 15 jobs counted at the last dispatch and never overflows. The
counts are registers, so the busy map, the limit and the open map of a
work queue are read in one cycle without a search.

Page request pools
------------------

A job of a work queue with ``WQ_CFG.pr_enable`` may wait for a page, and
its flow's later jobs cannot retire before it. The job unit therefore
counts, for each engine, its live jobs that came from ``pr_enable`` work
queues, and raises ``dec_pr_full`` or ``enc_pr_full`` while that count has
reached the engine's field of ``PR_POOL``. The scheduler treats the
engine's ``pr_enable`` work queues as not ready while any of the following
holds:

* the engine's full signal is high,
* the engine's output register holds a descriptor of a ``pr_enable`` work
  queue, which the job unit's count does not yet include,
* the job unit took such a descriptor in the cycle before.

The last case covers a full signal that the job unit forms from a register
a cycle after its count, so the count never passes the pool. On the
decoder the pool and the bucket limit both apply. A bucket of a decoder
``pr_enable`` work queue is served only while the decoder's pool is open
and the bucket is below its limit. Other work queues of the engine are
chosen as before. A work queue that is not ready
is skipped by the weighted round robin like an empty one, and its buckets
keep their deficits and their place in the round. The ``pr_enable`` bit is
read in the cycle of the choice, so a change of ``WQ_CFG`` applies to the
next dispatch.

Admission timing
----------------

A portal write is decided two cycles after both its address and its last
data beat are in, while fewer than three B responses, counting the one in
decision, wait for ``s_bready``. With three waiting, the write waits until
the host takes one. One write can be decided per cycle. The rules of the
Legazpi-FEC interface specification (section Ordering) for requests in one
cycle refer to this decision cycle. A retirement (``ret_valid``) or a table
request (``ptab_req``) in the decision cycle meets the write's decision. A table write changes the
row at the end of its request cycle and is answered in the next one.

Verification
------------

The scheduler's testbench checks every dispatch against the flow's
submission order and the descriptor's contents, every cost and bucket
against its own implementation of the formulas above, and every salt step.
It also fails a cycle in which both output registers hold jobs of one work
queue.
Because the cost is taken from the raw fields, a quarter of the jobs in the
``basic``, ``engines`` and ``reset`` tests carry a K, window or
half-iteration count that validation would refuse.
The testbench takes the bucket count as its parameter ``BUCKET_NUM`` and
passes it to the scheduler. Its hash and round-start models follow the
count, so the ``sfq_b16_*`` and ``sfq_b8_*`` tests (file lists
``sfq_b16.f`` and ``sfq_b8.f``) run the checks at 16 and 8 buckets.
The portal's testbench predicts each response, enqueue and log entry from
its own model of the checks. Bound assertions check slot ownership, flow
order, the portal's counts and the handshakes. All results below come from
``make test``, and the figure of ``sfq_fair`` from commit 429877e.

========================  ===============================================
test                      result
========================  ===============================================
``sfq_fair``              Jain's index of decoder time 0.9936 over 4,000
                          jobs of 8 PASIDs on one work queue, one PASID
                          submitting ten times as often, salt period 64,
                          K drawn from the LTE sizes, 11 half-iterations
                          (target 0.95)
``sfq_drr``               decoder time of 4 backlogged flows with 2 to 16
                          half-iterations within 5 % of their mean over
                          300 dispatches
``sfq_wrr``               100 and 300 dispatches from two work queues
                          with weights 1 and 3
``sfq_rebind``            work queue 0 rebound to each engine in turn
                          while the engine it leaves holds its oldest
                          job for 300 cycles: the new engine takes none
                          of its jobs until that job leaves, and all 14
                          jobs leave in flow order
``sfq_rotate``            3,000 jobs with salt period 2, of which 2,566
                          hashed away from their flow's queued jobs and
                          2,026 after two or more rotations, all in flow
                          order
``sfq_round_start``       four jobs in buckets 0, 8, 38 and 57 queued
                          right after reset leave in the order 8, 38, 57,
                          0, as the testbench's model of the round start
                          predicts
``sfq_b16_rotate``        3,000 jobs at 16 buckets with salt period 2,
                          of which 2,439 hashed away from their flow's
                          queued jobs, all in flow order
``sfq_b8_round_start``    four jobs in buckets 0, 1, 4 and 7 of 8 leave
                          in the order 1, 4, 7, 0, as the model predicts
``sfq_pr_pool``           with pools of 3 and 2 that never drain, exactly
                          3 decoder and 2 encoder jobs leave the
                          ``pr_enable`` work queues while every job of the
                          five other work queues leaves, then all jobs
                          leave in flow order once the pools drain, and
                          1,500 more with pools of 1
``sfq_pr_pool_lag``       as ``sfq_pr_pool`` with the full signals a cycle
                          late
``sfq_rebind_table``      a work queue rebound from the decoder to the
                          encoder and back while one of its jobs waits in
                          the old engine's output register, jobs queued
                          and submitted after the rebinding, then 2,000
                          jobs with 63 random rebindings of four work
                          queues, every flow taken in submission order
``sfq_flow_hold``         flow A holds a long decode job for 5,000 cycles
                          with 20 short jobs behind it, and holds exactly
                          8 decoder entries. Flow B's 4 jobs on another
                          work queue and flow C's 4 jobs in another bucket
                          of A's work queue, submitted at cycle 337, are
                          taken and retire by cycle 540, while A's long
                          job ends at cycle 5,017
``sfq_enc_hold``          an encoder flow with a job held for 3,000 cycles
                          fills all 14 encoder entries. A decoder flow at
                          its limit of 8 has its other 5 jobs taken by the
                          encoder at once when its work queue is bound to
                          the encoder. The encoder's work queue, bound to
                          the decoder, then reaches the full limit of 8
``sfq_enc_saturate``      encode jobs of K=40 with Ncb=20 and E up to
                          131,071: the cost of the longest is charged
                          65,535, the others their cycle function
``sfq_limit_deficit``     with a quantum of ten job costs, flow A's first
                          turn ends at its limit after 8 jobs, and its
                          next turn after its long job has retired
                          serves 10 jobs, so the limit took A's deficit
``sfq_share_move``        flow A, holding 8 decode jobs behind its long
                          job, submits 13 more after 8 salt steps, which
                          hash to another bucket, and still holds exactly
                          8. Flow B's 4 jobs on another work queue,
                          submitted 300 cycles later, retire by cycle
                          718, long before A's long job ends
``sfq_share_splice``      flow A's parked list is spliced while A holds 4
                          decode jobs, and A then holds exactly 8. Flow
                          B's 4 jobs retire by cycle 473
``sfq_share_over``        flow C holds 3 decode jobs for 1,500 cycles and
                          flow A 8 for 3,000, in two buckets. After a salt
                          step both submit one job, which takes A into
                          C's bucket. C's held jobs retire by cycle 1,520,
                          A's first at 3,040, and the two new jobs are
                          taken at 3,054 and 3,062
``sfq_share_burst``       flow C's 5 decode jobs retire during 300
                          enqueues back to back (5 returns queued at
                          most). Flow A, holding 8, moves in the burst.
                          Afterwards C has 6 jobs taken, all the free
                          decoder entries, and A none
``sfq_share_guard``       16 rounds in which flow A, holding 8, moves into
                          flow C's bucket 0 to 7 cycles after C's job
                          arrives: 2 searches found no open bucket and
                          ended without a turn, 14 jobs left a bucket
                          that had closed after its search, and all 160
                          jobs left in flow order with no flow above 8
``portal_back_to_back``   64 writes answered in 64 consecutive cycles
========================  ===============================================

The job unit stand-in of the ``sfq_pr_pool`` tests keeps the pools from
the dispatch handshakes, retires each job after 1 to 300 cycles, and fails
the test when a dispatch brings a pool above its size. A second stand-in,
used by every test, holds each taken job until it ends, retires the jobs
of each flow in order and gives back the work queue and row of the decode
jobs. It takes a decode job only while it holds fewer than 14, and it
fails a test when a flow holds more than 8 decode jobs. The testbench also
fails a decode job that leaves from a bucket other than its PASID's hash
while its flow has not moved. In the ``sfq_rebind_table``, ``sfq_flow_hold`` and
``sfq_enc_hold`` tests it takes jobs only while the engine holds fewer than
its entries. Each engine has 3 entries in the first test. The decoder has
14 in the other two, and the encoder 2 in ``sfq_flow_hold`` and 14 in
``sfq_enc_hold``. Bound assertions check that no work queue is chosen
for an engine while the other engine's output register holds one of its
jobs, that no flow at its limit dispatches a decode job, that every job
leaves from its flow's bucket, that no return reaches a flow that holds no
job, that the bucket counts sum to the held decode jobs and that sum stays
within 15, and that the retirement queue never overflows. A bound assertion
checks that no ``pr_enable`` work queue is chosen while its engine's full
signal is high or its output register holds a ``pr_enable`` descriptor.

The decoder stand-in of the fairness test is busy for exactly the decoder
cycle function of each job. Each PASID may have 48 jobs queued, as a
per-row quota would allow, and the test counts decoder time from reset.
