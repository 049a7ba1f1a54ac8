Legazpi-FEC microarchitecture
=============================

This document gives the decoder's arithmetic and schedule exactly enough
that a transaction-level model reproduces every output bit, every
completion-record field and every iteration count. It also gives the cost
functions that the scheduler uses. What is visible at the ports and
registers is in the interface specification (``interface.rst``).

Constants
---------

=====================  =======  ==============================================
name                   value    meaning
=====================  =======  ==============================================
``ACQ_LEN`` (A)        8        acquisition length in trellis steps
``RD_LAT``             3        read issue to data at the SISO lane inputs
``SISO_OUT_DELAY``     6        first beta cycle of a pair to its SISO output
``WR_LAT``             3        SISO output to the extrinsic RAM write
``PIPE`` (p)           12       ``RD_LAT + SISO_OUT_DELAY + WR_LAT``
``INIT_PENALTY``       256      metric offset of the unknown states
``CRC_LAT`` (V)        8        last hard bit of a half-iteration to verdict
``JOB_GAP``            24       last write of job n to first read of job n+1
=====================  =======  ==============================================

Parallelism and folding
-----------------------

The code block of K bits is decoded by P lanes, where P is the largest of
16, 8 and 4 for which K/P is even (every LTE K is a multiple of 8, so P is
16 when K is a multiple of 32, 8 when K is an odd multiple of 16, and 4
otherwise). Each lane decodes a sub-block of B = K/P trellis steps. Lane i
owns natural positions iB to iB+B-1 in the natural half-iterations and
interleaved positions iB to iB+B-1 in the interleaved half-iterations.

Natural position n = jB + r is stored in column j (bank j) at offset r.
Offsets are split by parity: offset r lives in the even RAM at row r/2 when
r is even, and in the odd RAM at row (r-1)/2 when r is odd. The interleaver
is pi(x) = (f1 x + f2 x^2) mod K. For a valid QPP the P positions
pi(iB + r) of one step share one offset and fall in distinct banks, and
pi(x) has the parity of x, so one even row and one odd row serve all lanes
in every cycle.

The parity-2 stream is indexed by the interleaved time, so both parity
RAMs are read with the lane's own offset and need no permutation.

Every half-iteration also reads the last Ab steps of each sub-block a
second time, before its own first pair, for the alpha acquisition at the
lane borders (section Windows, acquisition and borders). These acquisition
reads address the rows of steps B-Ab to B-1 in the half-iteration's own
order, so they are collision free in both orders, like the pair reads of
the same steps. Their data go to the lane above: lane i receives the values
of step B-Ab+r of lane i-1, and lane 0 those of lane P-1.

* In a natural half-iteration, lane i takes column (i-1) mod P of the
  systematic, parity and extrinsic rows.
* In an interleaved half-iteration, the address generator of lane i starts
  at x = iB - Ab (mod K) instead of iB and runs on into the lane's own
  steps without a break, so the networks bring the systematic and
  extrinsic values of pi(iB - Ab + r) to lane i. The parity RAMs are read
  at the row of step B-Ab+r, and lane i takes column (i-1) mod P.

Trellis
-------

The constituent code has the register bits r0 (newest), r1 and r2, and the
state number S = 4 r0 + 2 r1 + r2. For input bit u, the feedback bit is
a = u xor r1 xor r2, the parity bit is p = a xor r0 xor r2 and the next
state is (a, r0, r1). In the tail, the input is u = r1 xor r2, so a = 0,
p = r0 xor r2 and every state reaches state 0 in three steps.

LLRs are log(P(0)/P(1)), so a positive LLR favours bit 0.

Branch metrics
--------------

Every channel LLR entering the block is clamped to [-127, 127], and
sat127 and sat255 below saturate symmetrically to those ranges. For step k
of a half-iteration, with systematic LLR Ls, a-priori value La and parity
LLR Lp::

    x_k = sat127(Ls_k + La_k)
    y_k = Lp_k
    gamma_k(u, p) = ((u ? 0 : x_k) + (p ? 0 : y_k)) >>> 1

``>>>`` is an arithmetic shift, so the halving rounds towards minus
infinity. One step's branch metrics therefore span at most 127.

State metrics
-------------

Alpha and beta follow the max-log-MAP recursion over single steps::

    alpha_{k+1}(s') = max over (s, u) with next(s, u) = s' of alpha_k(s) + gamma_k(u, p(s, u))
    beta_k(s)       = max over u of gamma_k(u, p(s, u)) + beta_{k+1}(next(s, u))

The hardware performs two steps per cycle (radix-4) and keeps metrics
modulo 2048 in 11 bits. Max is associative, so the radix-4 result at every
even node equals two single steps. Every metric of one node lies within 381
of the best metric three steps later, and with the radix-4 candidates the
compared differences stay within 635, so the modulo compare is exact. An
assertion in the SISO checks that every compared difference is at most
635, the bound itself, and not only below the modulo range of 1024. The
saturated SISO tests reach 508.

Three kinds of initial metric vector are used:

* equal: every state 0;
* known: state 0 at 0 and every other state at ``-INIT_PENALTY``;
* stored: a vector saved earlier in the job (below).

LLR and extrinsic
-----------------

For step k, with Lh_k the max-log LLR over the halved branch metrics::

    Lh_k  = max over (s, u=0) [alpha_k(s) + gamma_k(0, p) + beta_{k+1}(next)]
          - max over (s, u=1) [alpha_k(s) + gamma_k(1, p) + beta_{k+1}(next)]
    e_k   = 2 Lh_k - x_k
    Le_k  = sat255((11 e_k) >>> 4)
    app_k = sat127(2 Lh_k)
    hard_k = 1 when Lh_k < 0, else 0

Le_k is the 9-bit extrinsic value (the scaling by 0.6875 is 11/16, done by
shift and add). app_k is the 8-bit a-posteriori output. The magnitude of
Lh_k stays below 1024.

Windows, acquisition and borders
--------------------------------

Each lane cuts its sub-block into windows of W steps, NW = ceil(B/W) of
them. Window w covers steps wW to e_w - 1 with e_w = min((w+1)W, B), and
has len_w = e_w - wW steps (even, because B and W are even). Nodes are
numbered 0 to B within the sub-block, step r going from node r to node
r+1.

Alpha runs forward over the whole sub-block from the start vector at node
0. For each window, beta runs backward from node e_w to node wW, starting
from:

* the end vector of the sub-block when w = NW-1;
* otherwise the window acquisition result at node (w+1)W. The window
  acquisition runs the beta recursion backward from node
  n_a = min((w+1)W + A, B) over the steps n_a - 1 down to (w+1)W.

The lane borders are crossed by acquisitions of Ab steps, with::

    Ab = min(2 floor(W/4), B)

Ab is 32 for W = 64, 16 for W = 32 and 8 for W = 16, and Ab/2 is the number
of acquisition reads. Lane i > 0 gets its start vector from an alpha
acquisition, which runs the alpha recursion forward over the last Ab steps
of lane i-1 (steps B-Ab to B-1) with the values of the acquisition reads.
Lane i < P-1 gets its end vector from a border acquisition, which runs the
beta recursion backward over the first Ab steps of lane i+1 (steps Ab-1
down to 0) with the values that lane i+1 reads in its own pairs 0 to Ab/2-1
of the same half-iteration. The two acquisitions start from metrics that
the neighbour stored in the previous half-iteration of the same code, so
the propagated metrics and the acquisition are combined.

Vectors of lane i in half-iteration h of code c (c = 1 for the natural, 2
for the interleaved half-iterations), where "first" means that h is the
first half-iteration of code c in the job:

===========================  ==============================================
vector                       value
===========================  ==============================================
start, lane 0                known
start, lane i > 0            alpha acquisition result at node B of lane
                             i-1; the acquisition starts from equal when
                             first, else from alpha at node B-Ab of lane
                             i-1 from half-iteration h-2
end, lane P-1                the tail vector of code c
end, lane i < P-1            border acquisition result at node 0 of lane
                             i+1; the acquisition starts from equal when
                             first, else from beta at node Ab of lane i+1
                             from half-iteration h-2
window acquisition start,    equal when first, else beta at node n_a of
n_a < B                      the same lane from half-iteration h-2
window acquisition start,    the tail vector in lane P-1; in the other
n_a = B                      lanes equal when first, else beta at node B of
                             the same lane from half-iteration h-2
===========================  ==============================================

The stored vectors are taken as follows:

* alpha at node B-Ab, from the alpha recursion (node 0 is the start
  vector when Ab = B);
* beta at node Ab and at node min(vW + A, B) for v = 1 to NW-1, from the
  main beta recursion. Beta at node B is the end vector that the last
  window started from.

The acquisition recursions store nothing. Half-iterations 0 and 1 are the
first of codes 1 and 2, so a job never sees a metric of an earlier job.

Note that a window acquisition that reaches node B does not start from the
end vector of the same half-iteration, because the border acquisition runs
later in the lane (it takes the slot of the last window's acquisition).
This happens only when the last window has A steps or fewer.

The tail vector of code c is beta at node K of a three-step trellis that
starts from the known vector at node K+3 and runs backward through the
tail steps t = 2, 1, 0, each with the single terminating branch of every
state and gamma from x = sat127(tail systematic LLR), y = tail parity LLR
and no a-priori value. The tail LLRs come from positions K to K+3 of the
three streams:

======  ========================  ========================
step t  code 1 (systematic, par)  code 2 (systematic, par)
======  ========================  ========================
0       d0[K], d1[K]              d0[K+2], d1[K+2]
1       d2[K], d0[K+1]            d2[K+2], d0[K+3]
2       d1[K+1], d2[K+1]          d1[K+3], d2[K+3]
======  ========================  ========================

Inputs of a half-iteration
--------------------------

In half-iteration h, lane i at step r (position k = iB + r of the code's
own time) uses:

=======  ===================================  ===============================
input    code 1 (h even)                      code 2 (h odd)
=======  ===================================  ===============================
Ls       d0 at natural position k             d0 at natural position pi(k)
Lp       d1 at position k                     d2 at position k
La       extrinsic of natural position k      extrinsic of natural position
                                              pi(k)
output   extrinsic, app and hard bit of       the same, of natural position
         natural position k                   pi(k)
=======  ===================================  ===============================

The acquisition read k of h gives lane i the inputs of lane (i-1) mod P
at steps B-Ab+2k and B-Ab+2k+1, formed by the same rules in the cycle of
that read. Half-iteration 0 uses La = 0 everywhere, also in its
acquisition reads, and reads no extrinsic RAM.

Extrinsic storage
-----------------

There are two extrinsic copies. Half-iteration h writes copy h mod 2 and
reads copy (h+1) mod 2. Every copy has a written flag per (parity, row),
cleared when the job starts; a read of a row whose flag is clear returns 0.
All P columns of a row are written in the same cycle. A read issued in
cycle t returns the last value written in a cycle before t, so a write in
the same cycle is not seen.

Schedule
--------

Times are cycles relative to the first read of half-iteration 0, which is
its first acquisition read. With L = W/2 + A + p::

    start(h)       = Ab/2 + h (B/2 + L)          overlap off
    start(h)       = Ab/2 + h (B/2 + Ab/2)       overlap on
    acq(h, k)      = start(h) - Ab/2 + k                  for k = 0 .. Ab/2-1
    read(h, m)     = start(h) + m                         for pair m = 0 .. B/2-1
    write(h, w, j) = start(h) + (w+1) W/2 + A + (len_w/2 - 1 - j) + p

Acquisition read k reads the same rows as pair (B-Ab)/2 + k, the steps
B-Ab+2k (even RAM) and B-Ab+2k+1 (odd RAM) of every lane, and delivers
them to the lane above. Pair m covers steps 2m and 2m+1 of every lane.
Pair (w, j) is pair m = wW/2 + j, so each window is written in reverse.
The acquisition reads write nothing. The last write of h is at
start(h) + B/2 - 1 + L.

With overlap off, pair 0 of h+1 is read in the cycle after the last write
of h, so the pair reads of h+1 see every value that h wrote. The Ab/2
acquisition reads of h+1 come earlier, in the last Ab/2 cycles of h, in
which h reads nothing (Ab/2 < L for every W). Note that they are the one
exception to the rule that with overlap off a half-iteration reads nothing
before the previous one has written its last extrinsic value. They read the
extrinsic copy that h is still writing, so a row that h writes in the same
cycle or later returns the value of h-2, or 0 when h < 2. For some of its
Ab steps, the alpha acquisition of h+1 can therefore see the a-priori value
of one iteration earlier, or 0. The pair reads and the border acquisition
are not affected.

The acquisition reads are placed there so that they cost cycles only in
half-iteration 0. Reading them after the last write of h would add Ab/2
cycles to every later half-iteration. In the throughput case that is 80
cycles per job, which by the estimate of section Cost functions would leave
about 908 Mb/s against the 900 Mb/s target. The decoder accuracy study runs
the model with the schedule given here and overlap off, and it meets the
0.3 dB limit in both checked cases (Decoder accuracy study, section
Results).

With overlap on, the acquisition reads of h+1 start in the cycle after the
last pair read of h. Reads of h+1 that come before the matching writes of
h return what the copy held before, by the rule of section Extrinsic
storage.

The core never stalls inside a job, so these times are exact.

Stopping and iteration count
----------------------------

After each half-iteration, the CRC unit checks the hard bits of all K
positions, with the F filler positions forced to 0. CRC24B passes when the
remainder of the K-bit sequence (position 0 first, as the highest power)
divided by g24B is zero. With stop rule CB, decoding stops after the first
half-iteration h whose check passes. Otherwise it runs the maximum number
of half-iterations H from the descriptor. The half-iterations done, Hd, is
h+1 or H. Stop rule TB works the same way with the TB check of the
interface specification. The record's stop_fail flag is set when a stop
rule was given and its check failed after the last half-iteration done.

The output is the app or hard values of the last half-iteration done. The
verdict comes ``CRC_LAT`` cycles after the half-iteration's last hard bit,
and the output RAM writes are delayed by the same amount, so the writes of
an overlapped half-iteration that started before a passing verdict never
reach the output.

The record's engine cycles are counted from time 0 to the last extrinsic
write of half-iteration Hd-1, both included: Ab/2 + Hd (B/2 + L) with
overlap off and Hd (B/2 + Ab/2) + L with overlap on.

Bank conflicts
--------------

For each interleaved pair m and parity, the conflict check compares the
banks floor(pi(iB + 2m + parity) / B) of the P lanes. When two lanes share
a bank in any pair, the record carries the QPP conflict flag. Output data,
CRC flags and the iteration count of such a job are undefined, but the job
ends at its normal time.

Cost functions
--------------

The decoder cycle function of a job with H maximum half-iterations is::

    cycles = Ab/2 + H (B/2 + L) + JOB_GAP      overlap off
    cycles = H (B/2 + Ab/2) + L + JOB_GAP      overlap on

``JOB_GAP`` is counted from the last extrinsic write of a job to the first
read (an acquisition read) of the next. The scheduler charges this cost,
computed at enqueue from the raw fields before any validation, to the
flow's deficit counter. For a descriptor that later fails validation, P is
16 when K is a multiple of 32, 8 when it is a multiple of 16 and 4
otherwise, and B, W/2 and Ab/2 = min(floor(W/4), floor(B/2)) are rounded
down.

In the throughput case (K = 6144, H = 11, W = 32, overlap off, so B = 384,
Ab = 16 and L = 36) a job costs 8 + 11 x (192 + 36) + 24 = 2,540 cycles,
8 more than without the border acquisition, because only the acquisition
reads of half-iteration 0 are not hidden. Over the 20 jobs of the
throughput test that adds 160 cycles. The test measured 52,355 cycles
before the change (``make test``, ``throughput``), so about 52,515 cycles
(936 Mb/s) are expected, against at most 54,613 for 900 Mb/s. With overlap
on a job costs 11 x (192 + 8) + 36 + 24 = 2,260 cycles, 88 more than
before.

Encoder cost
~~~~~~~~~~~~

The encoder cycle function charges the RSC pass, one cycle per 64-bit
output word and, for a matrix of fewer than 64 rows, the slower walk of
the rate matcher (section "Rate matcher" of the encoder document). It
takes the raw descriptor fields K, F, E and Ncb, all as unsigned integers,
and every division below is a shift or rounds as stated. The quantities
are:

=========  ===============================================================
symbol     value
=========  ===============================================================
R          floor(K/32) + 1, the matrix rows
ND         (28 - (K mod 32)) mod 32, the dummy count
K_Pi       32 R
T          ND + F, the NULL positions of the systematic part
U          T when Ncb <= K_Pi, else 2 T + ND
n          Ncb - U when Ncb > U, else 1
small      R < 64, which is K < 2016
copy       small and E > n
s          0 when n >= 64, 1 when 16 <= n <= 63, 2 when 8 <= n <= 15,
           3 when 4 <= n <= 7, 4 when n is 2 or 3, 5 when n = 1
=========  ===============================================================

For every LTE size R and ND are the usual matrix rows and dummy count.
For a valid descriptor U bounds the NULL positions below Ncb, so n is
never above N', the number of non-NULL positions below Ncb. The cycle function is then::

    cycles = ceil((K+4)/8) + ceil(E/64)                          not small
    cycles = ceil((K+4)/8) + ceil(E/64) + 64                     small, not copy
    cycles = ceil((K+4)/8) + ceil(E/64) * 2^s + floor(Ncb/64) + 64   copy

with ceil(x/8) = floor((x+7)/8) and ceil(x/64) = floor((x+63)/64). The
multiplication by 2^s is a left shift by s. The completion record of an
encode job that ends OK carries this cycles figure in full (it needs up
to 17 bits). The scheduler charges min(cycles + JOB_GAP, 65,535), because
its cost is 16 bits wide.

The terms follow the rate matcher's timing. A small matrix gives fewer
than 64 positions per group, and a walk straight from the store takes at
most ceil(E/64) + 55 groups, because it crosses at most three
stretches of at most 17 extra groups each and passes at most 210 NULL
positions. A copy job first walks one circle. By the stretch rule of the
encoder document, evaluated for every LTE size below 2,016 and every k0,
with Ncb = 3 K_Pi, K_Pi - 1 to K_Pi + 2 and 30 random values per size, a
circle takes at most floor(Ncb/64) + 52 groups. The copy
is then read at 64 bits per group when N' >= 64, at 2 N' bits per group
when N' <= 32 and at no fewer than 33 bits per group in between, so
ceil(E/64) * 2^s groups are enough, and s can only grow as n falls below
N'. The copy is used exactly when the cost says copy, including a job with
E up to Ncb whose walk from the store would wrap, because each pass of
such a walk costs up to three stretches of 17 groups. The fixed latencies
of both stages (set-up, pipeline and write stream) are not charged, for
any job.

==========================================  ======  ======  ============
job                                         n       s       cycles
==========================================  ======  ======  ============
K=6144, E=18,444, Ncb=18,528                                1,058
K=40, F=0, E=100, Ncb=192                   132     0       72
K=40, F=0, E=5,000, Ncb=17                  1       5       2,598
K=40, F=0, E=5,000, Ncb=192                 132     0       152
K=1984, F=0, E=131,071, Ncb=6,048           5,964   0       2,455
==========================================  ======  ======  ============

Unit interfaces
---------------

The units talk through the interfaces below. Widths come from
``rtl/include/lgz_params.vh``. A ``valid``/``ready`` pair transfers in a
cycle where both are high; a signal without ``ready`` is a one-cycle pulse.
The tables name the unit ports. In ``lgz_fec`` the wire between two units
is the driving unit's prefix followed by the port name (``portal_enq_valid``,
``job_ret_valid``), and a port that already begins with the driving unit's
prefix keeps its name (``rdm_done_valid``). Every wire of a DMA client
stream, in both directions, takes the client's prefix and the stream name
instead (``rdm_in_cmd_ready`` for the rate dematcher's input stream).

Decoder pipelines
~~~~~~~~~~~~~~~~~

``lgz_fec`` has a parameter ``DEC_NUM``, 1 or 2 (default 2), checked at
elaboration. Pipeline p is the generate block ``g_pipe[p]``, which holds one
``lgz_rdm`` and one ``lgz_dec``. Every port of ``lgz_job``, ``lgz_dma`` and
``lgz_csr`` that serves a pipeline is ``DEC_NUM`` copies of the signal that
the tables below give, with pipeline p in bits [p*w +: w], so a one-bit
signal becomes a ``DEC_NUM``-bit vector. Each of these units has its own
``DEC_NUM`` parameter. In ``lgz_fec`` the wires between a pipeline and the
shared units are vectors named as below, and the wires that stay inside a
pipeline (rate dematcher to input buffers) are declared in the generate
block. The job index is 4 bits (16 entries).

The job unit assigns the oldest valid decode job whose context and HARQ
waits are clear to one of the pipelines that report no page wait and hold
no unfinished ``block_on_fault`` job, by the rule of the interface
specification (section Ordering). It keeps one work counter per input
buffer, loaded with the decoder cost of section Cost functions and counted
down during the buffer's decode. It prefers the pipeline with the least
work ahead, takes the other one instead when only that one can start the
fill, its work ahead is within the specified margin and the lighter
pipeline's rate dematcher is past the start of its busy stretch, and otherwise
waits for a rate dematcher and a free input buffer (job unit description,
Assignment and fill). A later job can be assigned before an earlier one
that waits. It takes at most one rate dematcher start per cycle. Each
pipeline starts its decodes in the order of its fills. Cancels name the
job index, and each pipeline acts only on a job that it holds.

The job unit gives the register unit two signals per pipeline:
``stat_dec_start``, a pulse for each decode start taken, and
``stat_dec_busy``, high from a decode start to that job's ``dec_done``.

Portal to scheduler
~~~~~~~~~~~~~~~~~~~

The portal owns the accept decision, so it keeps its own counts of queued
descriptors per work queue and of used slots. It raises ``enq_valid`` in
the cycle of the decision and the scheduler must take the descriptor.

==================  =====  ==================================================
signal              width  meaning
==================  =====  ==================================================
enq_valid           1      accepted descriptor (portal to scheduler)
enq_wq              3
enq_handle          8      table row
enq_pasid           20
enq_priv            1
enq_desc            512
deq_dec_valid       1      a descriptor left the store (scheduler to portal)
deq_dec_wq          3
deq_enc_valid       1
deq_enc_wq          3
==================  =====  ==================================================

Scheduler to job unit
~~~~~~~~~~~~~~~~~~~~~

One port per engine, prefixed ``dec_disp_`` and ``enc_disp_``: ``valid``,
``ready``, ``desc`` (512), ``handle`` (8), ``pasid`` (20), ``priv`` (1),
``wq`` (3).

Job unit to scheduler
~~~~~~~~~~~~~~~~~~~~~

==================  =====  ==================================================
signal              width  meaning
==================  =====  ==================================================
hold_ret_valid      1      pulse: a decoder entry of the job table is freed
hold_ret_wq         3      work queue of the freed entry's job
hold_ret_handle     8      table row of that job
==================  =====  ==================================================

Job unit to portal and registers
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

==================  =====  ==================================================
signal              width  meaning
==================  =====  ==================================================
ret_valid           1      a record got its B response; decrement the count
ret_handle          8
blk_valid           1      level: the target is blocked while high
blk_is_wq           1
blk_index           8      row, or work queue in bits [2:0]
==================  =====  ==================================================

Registers to portal
~~~~~~~~~~~~~~~~~~~

The register unit drives the work-queue configuration to the portal and the
scheduler as flat buses (``cfg_wq_enable`` 8, ``cfg_wq_engine`` 8,
``cfg_wq_limit`` 8x10, ``cfg_wq_weight`` 8x8, ``cfg_wq_quantum`` 8x24,
``cfg_salt_period`` 16), queue q in bits [q*w +: w]. Table access is a
request with a reply in the next cycle:

==================  =====  ==================================================
signal              width  meaning
==================  =====  ==================================================
ptab_req            1      request (registers to portal)
ptab_write          1      1 write, 0 read
ptab_row            8
ptab_wvalid         1      valid bit of the row to write
ptab_wpasid         20
ptab_wenable        1
ptab_wpriv          1
ptab_wopc           8
ptab_wwqmask        8
ptab_wquota         10
ptab_ack            1      reply (portal to registers)
ptab_refused        1
ptab_rvalid         1      valid bit of the row read (the reply is
                           qualified by ptab_ack)
ptab_rpasid         20
ptab_renable        1
ptab_rpriv          1
ptab_ropc           8
ptab_rwqmask        8
ptab_rquota         10
ptab_rcount         10
wq_depth            8x10   queued descriptors per work queue (portal to
                           registers)
==================  =====  ==================================================

Events for statistics and the error log are pulses: from the portal
``ev_accept``, ``ev_retry``, ``ev_malformed``, ``ev_drop`` and a log push
(``plog_valid``, ``plog_code`` 8, ``plog_reason`` 4, ``plog_wq`` 3,
``plog_pasid`` 20); from the job unit ``ev_record`` with ``ev_status`` (8)
and ``ev_half_iters`` (5), and a log push (``jlog_*``, same fields). The
command interface from the register unit to the job unit is ``cmd_valid``
(one cycle), ``cmd_op`` (2), ``cmd_is_wq``, ``cmd_index`` (8). The job unit
answers with ``cmd_busy``, a level that is high while the command's target
is blocked and the job unit still holds a job of it, and ``cmd_done``, a
pulse in the first cycle, at least two cycles after ``cmd_valid``, in which
it holds no job of the target. The job unit cannot see queued jobs, so the
register unit decides ``CMD_STATUS.done``: for a row it reads the row's
outstanding count through the table port until it is 0, for a work queue it
waits for ``wq_depth`` of the queue to be 0, and in both cases
``cmd_busy`` must also have been low for four cycles in a row. A job that
has left the work-queue count reaches ``dec_disp_valid`` within three
cycles. The register unit also gives ``cfg_err_vector`` (11) and
``cfg_err_enable`` to the job unit.

DMA client streams
~~~~~~~~~~~~~~~~~~

Each client stream has its own port prefix, the same on the client and on
the DMA unit, and its own wire prefix in ``lgz_fec``:

=======================  =========  ===========  ============
stream                   direction  port prefix  wire prefix
=======================  =========  ===========  ============
rate dematcher input     read       ``rin_``     ``rdm_in_``
HARQ read                read       ``hrd_``     ``rdm_hrd_``
HARQ write               write      ``hwr_``     ``rdm_hwr_``
decoder output           write      ``owr_``     ``dec_owr_``
encoder input            read       ``erd_``     ``enc_erd_``
encoder output           write      ``ewr_``     ``enc_ewr_``
completion records       write      ``rec_``     ``job_rec_``
=======================  =========  ===========  ============

The first four are per pipeline, so the DMA unit has 4 ``DEC_NUM`` + 3
clients, 11 with two pipelines, served round robin. Each read stream has
its own AXI ID, and each write stream its own AW ID: 0 to 3 for pipeline
0's streams in the order of the table, 4 for the encoder input, 5 for the
encoder output, 6 for records and 8 to 11 for pipeline 1's streams.

==================  =====  ==================================================
signal              width  meaning
==================  =====  ==================================================
cmd_valid/ready     1      open a stream (client to DMA)
cmd_pasid           20
cmd_priv            1
cmd_addr            64     virtual byte address, any alignment
cmd_len             32     bytes, at least 1
rd_valid/ready      1      read data (DMA to client)
rd_data             512    stream bytes 64n to 64n+63 in beat n, byte 0 in
                           bits [7:0]; bytes past the end are 0
rd_last             1      last beat of the stream
wr_valid/ready      1      write data (client to DMA), packed the same way
wr_data             512
done_valid          1      the stream ended (DMA to client); for a write
                           stream, every B response has arrived
done_status         2      OK, FAULT, BUS_ERROR or CANCELLED
done_bytes          32     OK: the length; FAULT: bytes completed before
                           the faulting page; BUS_ERROR and CANCELLED: 0
done_addr           64     first stream address in the faulting page
cancel              1      level: stop issuing and end with CANCELLED
==================  =====  ==================================================

After a fault, a read stream delivers no more beats and ends; a write
stream accepts and discards the client's remaining beats, then ends. A
client has one stream open at a time.

A command is taken whether or not ``cancel`` is high, and a stream whose
command is taken while ``cancel`` is high ends with CANCELLED without a
burst. A client may therefore raise ``cancel`` as soon as it offers the
command, and it must keep ``cancel`` low while it offers the command of a
job that it does not cancel.

Page request signals between units
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every client stream except records gains three signals. The client takes
``cmd_block`` from the descriptor's ``block_on_fault`` bit, and passes
``done_pr`` to the job unit beside the stream's status. ``pr_wait`` is
high from the cycle after the stream meets a recoverable fault until it
issues the faulting burst again or ends, which covers the wait for
allocation, the outstanding request and the translation after SUCCESS.

==================  =====  ==================================================
signal              width  meaning
==================  =====  ==================================================
cmd_block           1      with ``cmd_valid``: faults of this stream are
                           recoverable (client to DMA)
pr_wait             1      level: the stream waits for a page (DMA to
                           client)
done_pr             2      with ``done_valid`` and FAULT: ``PR_OUT_*`` of
                           the fault (DMA to client), 0 otherwise
==================  =====  ==================================================

The clients report the outcome and their waits to the job unit. A pipeline
cannot take an assignment while ``rdm_pr_wait`` or ``dec_pr_wait`` of it is
high.

==================  ==========  =============================================
signal              width       meaning
==================  ==========  =============================================
rdm_done_pr         DEC_NUM x2  with ``rdm_done_valid``, ``done_pr`` of the
                                reported stream
rdm_pr_wait         DEC_NUM     OR of the three streams' ``pr_wait``
dec_done_pr         DEC_NUM x2  with ``dec_done_valid``, the output
                                stream's ``done_pr``
dec_pr_wait         DEC_NUM     the output stream's ``pr_wait``
enc_done_pr         2           with ``enc_done_valid``, ``done_pr`` of the
                                reported stream
enc_pr_wait         1           OR of the encoder streams' ``pr_wait``
==================  ==========  =============================================

The register unit drives the configuration, and the DMA unit reports its
events:

==================  =====  ==================================================
signal              width  meaning
==================  =====  ==================================================
cfg_wq_pr_enable    8      ``WQ_CFG.pr_enable`` of each work queue (to the
                           job unit and the scheduler)
cfg_pr_alloc        4      ``PR_ALLOC`` (to the DMA unit)
cfg_pr_pool_dec     4      ``PR_POOL`` decoder field (to the job unit)
cfg_pr_pool_enc     4      ``PR_POOL`` encoder field (to the job unit)
stat_pr_sent        1      pulse: a page request handshake (DMA to
                           registers)
stat_pr_failed      1      pulse: a response INVALID or FAILURE for an
                           outstanding request
prlog_valid         1      pulse: a response whose tag has no outstanding
                           request (DMA to registers, error-log code 5)
prlog_tag           4
==================  =====  ==================================================

The job unit counts, per engine, the live entries whose work queue had
``pr_enable`` at dispatch, and tells the scheduler when that count has
reached the engine's pool. The count includes an entry from the cycle after
its dispatch handshake. The scheduler keeps such an engine's ``pr_enable``
work queues out of its choice while the signal is high, while it holds a
``pr_enable`` descriptor of that engine that the job unit has not yet
taken, and in the cycle after the job unit takes one. In normal operation
the count therefore never passes the pool. The job unit takes every
descriptor at a dispatch port whatever the count, because the scheduler
cannot withdraw a descriptor that it has chosen, and a refused one would
hold the port for every work queue of the engine. A change of ``PR_POOL``
or of ``pr_enable`` reaches only the scheduler's next choice, so the count
can pass a lowered pool by one descriptor per engine.

==================  =====  ==================================================
signal              width  meaning
==================  =====  ==================================================
dec_pr_full         1      level: the decoder's pool is full (job unit to
                           scheduler)
enc_pr_full         1      the same for the encoder
==================  =====  ==================================================

Inside the DMA unit, the cache's lookup gains ``lk_force``. A forced lookup
never hits and never merges into an outstanding request: it takes a free
request slot of its own (result WAIT with that slot, or RETRY when no slot
is free), and marks every outstanding request of the same PASID whose 2 MB
region holds the page, so that its completion is not installed and its
waiters are woken to look up again. A forced request that is itself marked
so, by a later forced request or an invalidation, is sent again with the
same tag after its completion and keeps its waiters, because waiters woken
to look up again would hit the old entry and fail although the host has
fixed the page (a counterexample of the translation message model). Later lookups of the page merge into the forced slot. Its
completion is installed over a cached entry of the same page, which becomes
invisible and is freed when its in-use count drains. A stream has at most
one burst in translation, and a fault answer takes no count, so a stream
that stops at a faulting burst holds no count to give back and the cache
needs no port for it.

Job unit to rate dematcher
~~~~~~~~~~~~~~~~~~~~~~~~~~

==================  =====  ==================================================
signal              width  meaning
==================  =====  ==================================================
rdm_start_valid     1      start filling an input buffer (ready returned)
rdm_start_ready     1
rdm_start_job       4
rdm_start_buf       1      input buffer to fill
rdm_start_desc      512
rdm_start_pasid     20
rdm_start_priv      1
rdm_done_valid      1      the buffer is full and every HARQ write has its
                           B response, or the job ended early; jobs are
                           reported in the order they started
rdm_done_job        4
rdm_done_status     2      DMA status of the first failing stream
rdm_done_stream     8      STREAM_* code of that stream
rdm_done_bytes      32
rdm_done_addr       64
rdm_cancel          1      level, with ``rdm_cancel_job``: stop the job
rdm_cancel_job      4
==================  =====  ==================================================

The rate dematcher raises ``rdm_start_ready`` for the next job as soon as
the previous job has folded and handed every HARQ write beat to the DMA,
so at most two jobs are between start and done, the second one reading its
input while the first one waits for its HARQ write responses. A job's HARQ
read starts with its input stream, and its HARQ write only after both of
them have ended with OK. The job unit starts a job with
harq_in or harq_out only after every earlier job of its PASID on an
overlapping image has finished with it, so the rate dematcher never waits
for another job. A failure of the HARQ read is reported only when the input stream has ended
well, so an input failure is the one reported when both fail. A cancelled
job is reported with status CANCELLED, stream 0, bytes and address 0,
after every open stream of the job has ended. After any job that ends
before its folding completes, it clears the deinterleave buffer before the
next job.


Rate dematcher to input buffers
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

==================  =====  ==================================================
signal              width  meaning
==================  =====  ==================================================
inw_valid           1      write one whole row
inw_buf             1
inw_sel             2      0 systematic, 2 parity 1, 3 parity 2 (1 is
                           unused)
inw_row             8
inw_data            256    systematic: offset 2q of column j in
                           [8j +: 8] and offset 2q+1 in [128+8j +: 8], for
                           the even and odd RAMs in one cycle; parity:
                           offset 2q of column j in [16j +: 8] and offset
                           2q+1 in [16j+8 +: 8]
tail_valid          1
tail_buf            1
tail_data           96     stream s position K+t in bits [8(4s+t) +: 8]
==================  =====  ==================================================

Job unit to decoder core
~~~~~~~~~~~~~~~~~~~~~~~~

===================  =====  ==================================================
signal               width  meaning
===================  =====  ==================================================
dec_start_valid      1      decode a full input buffer (ready returned)
dec_start_ready      1
dec_start_job        4
dec_start_buf        1
dec_start_desc       512
dec_start_pasid      20
dec_start_priv       1
dec_buf_free         1      pulse with ``dec_buf_free_idx``: the core has read
dec_buf_free_idx     1      the buffer for the last time
dec_done_valid       1      output written with every B response
dec_done_job         4
dec_done_status      2      DMA status of the output stream, or CANCELLED
dec_done_flags       4      record flags [19:16]
dec_done_half_iters  5
dec_done_cycles      32
dec_done_bytes       32
dec_done_addr        64
dec_cancel           1      level, with ``dec_cancel_job``
dec_cancel_job       4
dec_start_ctx        24     running CRC of the context for a last CB
                            (tb, tb_last, not tb_first), else 0
dec_done_crc         24     CRC24A of the payload positions of the last
                            half-iteration done, without the context
dec_done_shift       24     x^len mod g24A, len the number of payload
                            positions; both valid with an OK done
prep_valid           1      ``job_rdm_start_valid``: the job unit lends an
prep_ready           1      input buffer to the rate dematcher
                            (``rdm_start_ready``), and the core prepares that
                            job's start values and CRC tables while the
                            buffer fills
prep_buf             1      ``job_rdm_start_buf``
prep_desc            512    ``job_rdm_start_desc``
===================  =====  ==================================================

Job unit to encoder
~~~~~~~~~~~~~~~~~~~

==================  =====  ==================================================
signal              width  meaning
==================  =====  ==================================================
enc_start_valid     1      encode a job (ready returned)
enc_start_ready     1
enc_start_job       4
enc_start_desc      512
enc_start_pasid     20
enc_start_priv      1
enc_done_valid      1      output written with every B response, or the
                           job ended early
enc_done_job        4
enc_done_status     2      DMA status of the first failing stream, or
                           CANCELLED
enc_done_stream     8      STREAM_* code of that stream (1 input, 4 output)
enc_done_cycles     32     the encoder cycle function (Encoder cost)
enc_done_bytes      32     OK: ceil(E/8); FAULT: bytes of the stream done
enc_done_addr       64     FAULT: first address in the denied page
enc_cancel          1      level, with ``enc_cancel_job``: stop the job
enc_cancel_job      4
==================  =====  ==================================================

The encoder takes jobs in dispatch order and reports each exactly once, in
the order it took them. Its stages (input, RSC pass, output) hold
different jobs at once, and ``enc_start_ready`` is high while the input
stage can take one. A cancelled job stops at its next DMA burst
boundary and is reported with status CANCELLED, stream 0, bytes and
address 0, after every open stream of the job has ended.

Encoder internals
~~~~~~~~~~~~~~~~~

``lgz_enc`` holds the job control and the two DMA streams. Its input stage
(``lgz_enc_in``) unpacks the payload, attaches the CRC and fills one of two
bank stores, and the RSC pair (``lgz_enc_rsc``) reads that store eight
positions per cycle in natural and QPP order. The rate matcher
(``lgz_enc_rm``) owns the two sub-block interleaver stores, the bit
selection and a linear copy, through which a job of fewer than 64 matrix
rows with E beyond Ncb is output at 64 bits per cycle. The RSC pair hands
each job to the rate matcher on the ports below. A job claims a store
with ``rm_job``, then its K/8 groups arrive in ascending order, one per
cycle at most, and the tail follows.

==================  =====  ==================================================
signal              width  meaning
==================  =====  ==================================================
rm_job_valid        1      the next job's parameters (ready returned while
rm_job_ready        1      a store is free)
rm_job_k            13
rm_job_f            6
rm_job_e            17
rm_job_k0           15
rm_job_ncb          15
cw_valid            1      one group of the claimed job, no backpressure
cw_index            10     group g, positions 8g to 8g+7
cw_d0               8      d0 at position 8g+t in bit t
cw_d1               8      d1 at position 8g+t in bit t
cw_d2               8      d2 at position 8g+t in bit t
cw_tail_valid       1      the tail, last transfer of the job
cw_tail             12     stream s at position K+t in bit 4s+t
rm_load_drop        1      pulse: abandon the job being loaded
om_valid            1      64 output bits (rate matcher to ``lgz_enc``)
om_ready            1
om_data             64     e_(64n+i) in bit i; bits past E are 0
om_last             1      the word that holds e_(E-1)
rm_out_drop         1      pulse: abandon the job being output
==================  =====  ==================================================

The rate matcher outputs its jobs in the order they claimed stores, and a
store is free again after the job's last word or a drop. The values of d0
and d1 at filler positions are don't-care, because the rate matcher skips
them as NULL.

Decoder core internals
~~~~~~~~~~~~~~~~~~~~~~

``lgz_siso`` holds the 16 lanes and their border exchange. Its data ports
carry all lanes flat, lane i in slice i. The Ab/2 acquisition reads of a
half-iteration arrive in the Ab/2 cycles just before the first pair, each
marked by ``hi_start`` with ``in_valid`` low, already rotated by
``lgz_qpp`` so that slice i holds the values of lane i-1. The first pair
arrives with ``hi_start`` and ``in_valid``, one pair per cycle, and the
output of pair (w, j) leaves ``SISO_OUT_DELAY`` cycles after
the first beta cycle of that pair, at lane time
(w+1) W/2 + A + (len_w/2 - 1 - j) + ``SISO_OUT_DELAY``. The lanes compute
Ab from ``cfg_win`` and ``cfg_sub_len``. Lane i copies the x and y values
of lane i+1's pairs 0 to Ab/2-1 for its border acquisition.

Lane 0 runs the alpha recursion over the acquisition reads like the other
lanes and discards the result, since its pair 0 starts from the known
vector. It loads the known vector at the first acquisition read as well.
Without that load, the first job after reset would run these steps from
the power-up contents of the alpha register, whose spread can exceed the
modulo compare range and fire the bound assertion, although no output
depends on them.

==================  =====  ==================================================
signal              width  meaning
==================  =====  ==================================================
hi_start            1      with ``in_valid``: first input pair of a
                           half-iteration; without: an acquisition pair
                           (lane i carries the values of lane i-1)
hi_code             1      0 natural, 1 interleaved, valid with
                           ``hi_start``
hi_first            1      first half-iteration of this code in the job,
                           valid like ``hi_code``
cfg_sub_len         9      B
cfg_win             7      W
cfg_lanes_log2      3      2, 3 or 4
tail_llr            96     the job's 12 tail values, as ``tail_data``
in_valid            1
in_sys_even/odd     16x8
in_apr_even/odd     16x9
in_par_even/odd     16x8
out_valid           1
out_ext_even/odd    16x9
out_app_even/odd    16x8
out_hard_even/odd   16
==================  =====  ==================================================
