Encoder
=======

The encoder (``lgz_enc``) turns the payload of an encode job into E
rate-matched bits. It reads the payload through its read stream (``erd_``),
builds the code block with filler and CRC, runs the two constituent
encoders eight trellis steps per cycle, selects the output bits in the rate
matcher and writes them through its write stream (``ewr_``). Three stages
hold different jobs at once, so a job's input and RSC pass overlap the
output of the job before it:

===========  ===================  ===========================================
stage        module               holds
===========  ===================  ===========================================
input        ``lgz_enc_in``       payload unpack, CRC attach, filler, one of
                                  two bank-store buffers
RSC pair     ``lgz_enc_rsc``      both constituent encoders and the tail,
                                  reading one full buffer
rate match   ``lgz_enc_rm``       two sub-block interleaver stores and the
                                  bit selection (section "Rate matcher")
output       ``lgz_enc``          packing of 64-bit words into beats, the
                                  write stream
===========  ===================  ===========================================

Job flow
--------

A job is taken on ``enc_start_*`` when the input stage is idle and one of
the two buffers is free. The encoder registers the start port in every
cycle, so that no add, decode or compare lies between the port and a
register, and starts the job from those registers in the cycle after the
take. It keeps the cancel port for a cycle as well, so that a cancel that
comes with the take reaches the new job. Its descriptor fields are then kept in a context indexed by the job
number, the job number joins an order queue, and the input stage sizes its
read stream. ``enc_start_ready`` is low in that cycle.

1. **Input.** The read stream is opened for ceil(L/8) bytes at in_addr,
   where L = K-F, or K-F-24 with crc_attach. The buffer is written as the
   beats arrive. The job passes on when the stream has ended with OK and
   the last word is written.
2. **RSC pair.** Full buffers are taken in order. The pair claims a rate
   matcher store (``rm_job_*``), sets up its address generators, sends the
   K/8 groups on ``cw_*`` and then the tail on ``cw_tail_*``, and frees the
   buffer.
3. **Output.** Jobs whose tail has been sent are taken in order. The write
   stream is opened for ceil(E/8) bytes at out_addr, the rate matcher's
   words are packed eight to a beat, and the job ends when the stream's
   done arrives, which is after every B response.

Every job is reported on ``enc_done_*`` once, in the order it was taken,
whichever stage it ended in. A job that ends early waits in its context
until every earlier job is reported.

Input stage
-----------

The input stage forms one 64-bit word of the code block per cycle. Word a
holds positions 64a to 64a+63, position p in bit p mod 64. It is cut from
the current and the previous 64-bit payload chunk by a shift of F, so the F
filler positions are 0, and positions from F+L on are cleared, which also
drops the unused bits of the last payload byte. A 512-bit beat gives eight
chunks.

Both CRC24A and CRC24B run over every word, 64 bits per cycle, with the
register cleared at the start of the job. Because the register starts at
0, the leading filler zeros leave it unchanged, so the CRC over positions
0 to K-25 equals the CRC over the payload alone. K is a multiple of 8, so
the word that holds position K-24 carries a whole number of payload
bytes. They are taken one byte per cycle, at most seven cycles. The parity
bits are then inserted at positions K-24 to K-1, first parity bit (the
coefficient of x^23) at K-24, and the last one or two words are written.
Without crc_attach every word goes straight to the store.

Each word is written to two stores. Both hold two buffers of 96 words,
buffer b at addresses 96b to 96b+95:

=================  =========  =================================================
store              size       layout
=================  =========  =================================================
natural            192 x 64   word a at address a
banks 0 to 7       192 x 8    bank j holds the positions p with p mod 8 = j,
                              position p in bit (p / 8) mod 8 of address
                              p / 64
=================  =========  =================================================

A K=6144 job takes 96 words, plus up to nine cycles for the parity.

RSC pair
--------

**Address generation.** Lane t (t = 0 to 7) supplies the interleaved
position pi(8g + t) in cycle g. With pi(x) = (f1 x + f2 x^2) mod K, every lane
follows the recursion

::

    pi(x + 8)    = (pi(x) + delta(x)) mod K
    delta(x + 8) = (delta(x) + 128 f2) mod K

with start values pi(t) = f1 t + f2 t^2 and delta(t) = 8 f1 + 64 f2 +
16 f2 t, all mod K. Each step is an add and a conditional subtract of K.
The start values take 17 cycles at the start of the job: seven modular
doublings give 2 f2, 8 f1, 16 f2, 64 f2 and 128 f2, and a sweep of eight
cycles produces pi(t) and delta(t) lane by lane from pi(t+1) = pi(t) +
f1 + f2 (2t + 1). No step multiplies or divides.

**Banks.** Every LTE K is a multiple of 8, so pi(8g + t) mod 8 equals pi(t)
mod 8 in every cycle of the job. For a valid QPP (f1 odd, f2 even) the map
from t to pi(t) mod 8 is a permutation, so the eight lanes read eight
distinct banks in every cycle with a routing fixed for the whole job. With
coefficients that break this, lanes share a bank, the parity-2 stream is
wrong and the job still ends normally.

**Pipeline.** A group is read, routed, encoded and sent in four cycles
after its addresses are issued: the natural word and the eight bank rows
are read, each lane picks its bit, and both encoders advance eight steps.
The eight steps are one combinational function of the 3-bit state and the
eight input bits (a lookahead over the linear recursion), so the state
register is the only loop. cw_d0 carries the natural bits, cw_d1 and cw_d2
the two parities.

**Tail.** After the last group, each encoder runs its three terminating
steps from its final state and ``cw_tail`` carries the twelve bits in the
order of the microarchitecture document's tail table, one cycle after the
last group.

A job holds the RSC pair for 17 set-up cycles, K/8 group cycles and about
six cycles of pipeline, claim and tail.

Output stage
------------

The output stage packs word n of a job into bits 64 (n mod 8) and up of
beat n/8. A beat is sent when its eighth word or the job's last word has
arrived, so the last beat is zero above the job's last word. A word that
completes a beat is taken only while the beat register is empty, so the
write stream's ready does not reach the rate matcher's ready. The write
stream is opened as soon as the job's tail has been sent, before its first
word is ready, and the job ends with the stream's done.

Faults, cancels and reports
---------------------------

A stream that ends with FAULT or BUS_ERROR ends its job. On the read
stream the input stage drops the partial buffer and frees it. On the write
stream the output stage goes on packing, because the stream accepts and
discards the remaining beats before it ends.

``enc_cancel`` with ``enc_cancel_job`` marks the named job as cancelled
while the encoder holds it. The job then stops where it is:

=====================  ======================================================
where                  action
=====================  ======================================================
input                  ``erd_cancel`` is raised until the stream ends, then
                       the buffer is dropped
full buffer            the buffer is freed when the RSC pair would take it
RSC pair               ``rm_load_drop`` once the store is claimed, and the
                       buffer is freed
waiting for output     ``rm_out_drop`` without opening the write stream
output                 ``ewr_cancel`` is raised until the stream ends, then
                       ``rm_out_drop`` if words are left
=====================  ======================================================

``rm_out_drop`` is raised only once the job's next word waits on
``om_valid``, so it always names a job that the rate matcher is
outputting, however long its load takes.

The report fields follow the job's first failure:

==============  ================  ============  ==============  ===========
status          stream            bytes         addr            cycles
==============  ================  ============  ==============  ===========
OK              0                 ceil(E/8)     0               see below
FAULT           1 input, 4        from the      from the        0
                output            stream        stream
BUS_ERROR       1 or 4            0             0               0
CANCELLED       0                 0             0               0
==============  ================  ============  ==============  ===========

A job for which the cancel arrives before its report is reported CANCELLED
unless it has already ended with FAULT or BUS_ERROR, even when its streams
had finished. The cycles of an OK report are the encoder cycle function
of the microarchitecture document (section "Encoder cost"). It is computed
from the descriptor in the two cycles after the job is taken and kept with
the job, because its adds and compares do not fit in the report's cycle.

``enc_start_ready`` is low during reset and in the first cycle after it.

Ports
-----

=====================  =====  ============  ==========================================
port                   dir    width         description
=====================  =====  ============  ==========================================
clk                    in     1
rst_n                  in     1             asynchronous, active low
enc_start_*            in                   job start, as in the microarchitecture
                                            document, "Job unit to encoder"
enc_start_ready        out    1             the input stage and a buffer are free
enc_done_*             out                  one-cycle report, in start order
enc_cancel, _job       in     1, 4          level, stops the named job
erd_*                  both   payload       read stream
ewr_*                  bot h  output write  stream
=====================  =====  ============  ==========================================

The streams follow "DMA client streams". The read stream ignores
``rd_last``, because its length is known.

Verification
------------

Two testbenches in ``dv/tb/enc`` check the encoder against the reference
model. ``tb_enc_core`` drives the input stage and the RSC pair alone and
compares every ``cw_*`` group and the tail with the model's encoder, on a
code block whose CRC comes from the model's CRC function. ``tb_enc`` runs
whole jobs through ``lgz_enc``. It writes random payloads into the model's
memory, runs the model on the same descriptor, and serves both streams with
its own responders, which add 20 to 40 cycles of latency and random
backpressure (``+busy``), and inject FAULT and BUS_ERROR. Every output byte
and every report field is compared with the model or, for an injected
failure, with the responder's done. You run the tests with ``make test``.
They are listed in ``dv/tests/enc.tests``.

=================  ===========================================================
test               case
=================  ===========================================================
enc_core_k40       K=40 without CRC and with both CRCs, F up to 39
enc_core_k6144     K=6144 with F of 0, 17, 40 and 63 and each CRC mode
enc_core_crc       every CRC mode at ten sizes, so that the parity starts at
                   every multiple of 8 within a word
enc_core_random    40 jobs of random K, F and CRC mode
enc_core_busy      the same with 60 % backpressure
enc_k40            K=40 in each CRC mode, E below K, E beyond Ncb, E=1
enc_k6144          K=6144 with filler in each CRC mode, k0 at the end of the
                   buffer, E below K and E beyond Ncb, then K=40
enc_fault          random jobs, every third with FAULT or BUS_ERROR on the
                   read or the write stream
enc_cancel         cancels aimed at each stage, each held until its report
enc_random         40 random jobs, back to back
enc_reset          reset in mid-traffic, then six jobs, the first offered in
                   the first cycle after reset
enc_badqpp         f1 and f2 that are no QPP, between good jobs: each job
                   must end OK with the right report, and the good jobs'
                   output must be right
enc_throughput     20 jobs of K=6144, E=18444, Ncb=18528, random k0
enc_init_random    12 random jobs after a start from random register and
                   memory values
enc_init_fault     the fault test from random register and memory values
enc_cost           24 jobs, each run alone: small matrices with E beyond
                   N', among them K=40, F=39, Ncb=17, E=5,000 (N' = 1), an
                   E up to Ncb that would wrap, and long copies, then jobs
                   straight from the store and eight random jobs
=================  ===========================================================

The ``_busy`` variants repeat a test with backpressure on every handshake.
Job numbers are handed out in turn over all 16. The cost test measures
each job from the cycle that the RSC pair takes it to the cycle that its
last word leaves the rate matcher, and fails when the report is more than
64 cycles plus 1/32 of that time below it. The allowance covers the
set-up and latencies of both stages and the rounding of each stretch of a
walk from the store, which the cycle function leaves out for every job.
The cancel test fails unless cancels reached the input stage, a waiting
buffer, the RSC pair and the output stage.

Bound assertions (``dv/sva/lgz_enc_chk.sv``) check that the eight
interleaved positions of every cycle fall in distinct banks when f1 is odd
and f2 even, that each bank is read for the lane whose position it holds,
that every position stays below K, that groups arrive in order after the
claim and the tail after the last group, that stream commands and write
beats hold until taken, that a job is started only when free and reported
only while held, that neither internal queue overflows, that a report never reads a
cycles figure that is still being computed, and that no port is active
during reset.

Results
-------

The throughput is the mean time between reports from the 5th to the 20th
job of enc_throughput, with no backpressure and 20 to 40 cycles of stream
latency. The RSC pair limits it: 768 group cycles and about 21 cycles of
set-up and hand-over per job. The synthesis figures are estimates without
a layout, from ``make synth`` with ``SYNTH_TOP`` set to the module and
``SYNTH_LIST`` naming a list of its files.

============================================  ==========  ============  =====
figure                                        target      measured      met
============================================  ==========  ============  =====
back-to-back K=6144 jobs, E=18444, steady     900         790 cycles    yes
state (``make test``, enc_throughput)         cycles
``lgz_enc`` with the rate matcher and the     slack >= 0  +34 ps        yes
cycle function, 16 job contexts, slow
corner, 400 MHz (152,951 cells, 68,460
registers)
``lgz_enc_rsc`` alone                         slack >= 0  +162 ps       yes
``lgz_enc_in`` alone                          slack >= 0  +13 ps        yes
============================================  ==========  ============  =====

The throughput was 788 cycles before the start port was registered, which
delays each job's read command by one cycle. The synthesis rows are from
before that change.

The input stage computes each word's share of both CRCs in the cycle
that the word is formed, and the CRC registers then add only their own
terms, because the 64-bit update built as one step missed the clock in a
whole-block synthesis. The worst path of ``lgz_enc`` runs from the input
stage's word count through the word's alignment into that CRC share
(``u_in.word_index`` to ``u_in.word_crc_a``), not through the cycle
function. Synthesis trades spare time for area, so these slacks are small
by design. Its own rough guess, without loads, is that a build for speed
would leave about 690 ps to spare. Before the cycle function and the 16
job contexts, the same synthesis reported +6 ps and 203,528 cells. The
``lgz_enc_in`` row is from before the CRC share was split out.

The reported cycles against the time of each job alone, from test
``enc_cost`` (``make test``):

==============================================  ========  ========  =======
job                                             measured  reported  before
==============================================  ========  ========  =======
K=40, F=39, Ncb=17, E=5,000, copy of one bit    2,556     2,598     85
K=40, F=0, Ncb=17, E=5,000, copy of 11 bits     285       2,598     85
K=40, F=30, Ncb=12, E=2,000                     554       1,094     38
K=1984, F=0, Ncb=6,048, E=131,071, copy         2,438     2,455     2,297
K=40, F=8, Ncb=132, E=132, walked from the      80        78        9
store before, now a copy
K=6144, E=18,444, Ncb=18,528                    1,101     1,058     1,058
K=6144, E=131,071, Ncb=18,528, k0=18,527        2,886     2,817     2,817
==============================================  ========  ========  =======

The "before" column is the release-1.0 figure ceil((K+4)/8) + ceil(E/64),
and the same test fails on that design. The bound n is loose when Ncb
ends inside the NULL positions at the top of the slots (11 non-NULL
positions give n = 1 in the second row), so such jobs are charged up to
about nine times their time.

Rate matcher
------------

The rate matcher (``lgz_enc_rm``) turns the three streams d0, d1 and d2 of
each code block into the job's E rate-matched bits. It holds two sub-block
interleaver stores, so that one job is loaded while the job before it is
output, and it outputs the jobs in the order in which they claimed a store.
Its ports and their handshakes are given in the microarchitecture document
("Encoder internals").

=====================  ======================================================
module                 contents
=====================  ======================================================
lgz_enc_rm             store states, loading, output job control
lgz_enc_rm_store       one store: three streams of 32 columns x 193 rows
lgz_enc_rm_walk        circular-buffer walker, one group per cycle
lgz_enc_rm_sel         column read, row alignment, NULL masks, interlacing
lgz_enc_rm_pack        NULL compaction, packing into words, output queue
lgz_enc_rm_line        linear copy of a small job's output and its reader
=====================  ======================================================

Stores
~~~~~~

Each store holds every stream as 32 columns of 193 flops, one bit per
matrix row. The columns are kept in read order: slot j holds matrix column
P(j) of Table 5.1.4-1 (the 5-bit reversal of j), so the systematic part of
the circular buffer is slot 0 from row 0 to R-1, then slot 1, and so on.
For d2, slot j holds matrix column P(j)+1, and slot 31 holds matrix column 0
one row up, because v2 reads that column from row 1 on. Its last row would
hold y_0, which is always a dummy (ND is 4 mod 8 for every LTE size), so it
is never written.

Each store keeps registered one-hot copies of the walker's columns, which
are all zero in the store that is not being read, so the two stores' reads
are ORed and no wide column decode follows a register.

The stores are flops and not RAM macros because the codeword arrives one
matrix row at a time while the output reads down the columns. The RAM
wrappers write whole words and read one word per cycle, so a RAM store
would need a corner-turn buffer as large as the flops it replaces.

A store is free, loading, loaded or being output. A claim on ``rm_job`` is
taken only while the next store in turn is free, so one job loads at a
time. The store becomes loaded two cycles after the tail, and it is free
again when its last word is taken on ``om_*`` or its job is dropped.

Loading
~~~~~~~

Every LTE size is a multiple of 8, so ND is 4, 12, 20 or 28 and group g
(positions 8g to 8g+7) fills columns 4 to 11, 12 to 19, 20 to 27, or 28 to
31 and 0 to 3 of the next row. A 32-bit row buffer per stream collects the
row. The group that reaches column 31 completes the row, and the row is
written into all 32 slots of the three streams in the next cycle, with its
row enables decoded in the store a cycle ahead. The tail fills columns 28
to 31 of row R-1 and completes the last row. Dummy and filler positions
keep whatever the row buffer held, because they are never read as data.

Output
~~~~~~

An output job starts with a five-step shift-and-subtract division of k0
(or (k0 - K_Pi)/2 in the interlaced part) by R, which gives the first slot
and row. The walker then issues one group per cycle. A group is a run of up
to 64 circular-buffer positions (32 pairs of v1 and v2 in the interlaced
part) that reads the rest of one slot (segment A) and the top of the next
slot (segment B), and stops at K_Pi and at Ncb. The group that reaches Ncb
is followed by a group from position 0.

======  ====================================================================
stage   work
======  ====================================================================
walk    group size, slot, row and NULL counts
1       segment A (a whole column) and B (its first 64 rows) of the store
        being output, segment masks
2       segment A shifted to its first row
3       segment B placed after A, v1 and v2 interlaced, position mask
4       count of NULL positions below each position
5, 6    compaction: every kept bit moves down by its count, one power of
        two per step (1, 2, 4, then 8, 16, 32)
7       append to the partial word, push full words into the 16-word queue
======  ====================================================================

A position is NULL when it is a dummy or a filler position of d0 or d1.
These are the rows below ceil((ND + F - P(j))/32) at the top of slot j,
which is at most three rows. In d2 the dummy is row 0 of each slot j < 31
with P(j) + 1 < ND, and the last row of slot 31. An odd k0 in the
interlaced part masks the v1 bit of the first pair, and an Ncb that ends on
a v1 bit masks the v2 bit of the last pair.

The walker issues a group only while the queue count plus the groups in
flight is at most 14. Every group makes at most one word, and the last
word can need one more, so the queue never overflows. The word that holds
e_(E-1) is ANDed with a mask of the ((E-1) mod 64) + 1 valid bits and
carries ``om_last``. The walker and the pipeline are then cleared, and the
next loaded job starts its output after that last word is taken.

Linear copy
~~~~~~~~~~~

A group reads at most two slots, so a matrix of fewer than 64 rows gives
fewer than 64 positions per group, and only four for K=40. A job with R
below 64 and E above n is therefore output in two steps, where n is the
cost function's lower bound on N' (microarchitecture document, section
"Encoder cost"). This takes every job whose walk from the store could
wrap, since n is never above N', and every E beyond Ncb. The claim
computes the choice from K, F, E and Ncb and keeps it with the store. First the
walker makes one circle from k0, with the stretch that returns to the
region of k0 cut at k0 (after the v1 bit of the pair where k0 is odd in the
interlaced part). The packer writes the N' kept bits, e_0 to e_(N'-1), as
64-bit words into the linear copy (``lgz_enc_rm_line``) instead of the
queue, the partial last word included. The output repeats the non-NULL
positions below Ncb, so e_i is bit i mod N' of the copy, and the copy is
then read from bit 0 with wraparound at N', one group per cycle:

======  ====================================================================
stage   work
======  ====================================================================
issue   group size from the room to the end of the copy, read of the word
        that holds the position and of the word after it
1       the two words shifted to the position and cut at the end of the
        copy, the head placed above them
2       append to the partial word, as stage 7 above
======  ====================================================================

The copy holds 96 words in two RAMs of 48 words, even words in one and odd
words in the other, so any two consecutive words are read in one cycle. N'
is at most 3K + 12, which is 6,036 bits for K=2,008, the largest size with
fewer than 64 rows. The first word of the copy is also kept in a register
(the head). A group that reaches the end of the copy takes its remaining
bits from the head, so it still carries 64 bits and the next group starts
inside the copy. A copy of fewer than 64 bits (an Ncb just above the NULL
prefix) gives the rest of the copy and the whole head in one group, which
then carries fewer than 64 bits. The reader issues its groups under the
same queue limit as the walker.

Jobs with E up to n, and every job with 64 rows or more, are output
straight from the store, so a walk of a small matrix never passes k0
again. A job that uses the copy holds its store until its
last word, like any other, so drops work the same way.

Drops
~~~~~

``rm_load_drop`` frees the store being loaded and cancels its row writes in
flight. ``rm_out_drop`` frees the store at the head of the output order if
it is loaded or being output, clears the walker and the pipeline, and
empties the output queue, so no word of the dropped job appears after the
pulse. A drop pulse with no such job is ignored. Drops keep the output
order, because the load pointer advances only when a load completes and the
output pointer only when an output ends or is dropped.

Timing
~~~~~~

While ``om_ready`` stays high, the last word of a job output straight from
the store enters the queue at most G + 15 cycles after the job's output
starts. G adds up, over each stretch of the walk inside one part of the
buffer (from k0 or from a wrap or K_Pi crossing, to the next crossing or
the last bit taken), n/W rounded up, where n is the number of positions
(pairs in the interlaced part) and W is 64 (32 pairs). Where R is smaller
than W, a group can end at the end of its second slot, and the stretch
takes at most n/W rounded down plus 17 groups.

A job output through the linear copy has its last word in the queue at
most C + S + 23 cycles after its output starts. C is G for one circle from
k0, with the stretches also cut at k0, and S is E/64 rounded up, or E/N'
rounded up for a copy of fewer than 64 bits. C does not depend on E, so
after this start-up the copy gives one word per cycle across every wrap.
Evaluated by the rule above for every LTE size below 2,016 and every k0
with Ncb = 3 K_Pi, C is at most 128 (K=1,984, k0=1), so the last word
comes within ceil(E/64) + 151 cycles. Jobs with R of 64 or more keep the
full rate through wraps straight from the store. A job with R below 64 and
E just above Ncb spends most of its time on the copy and can take longer
than a walk from the store would, within the bound.

The first four rows count from the start of the job's output to the cycle
after its last word enters the queue, as the test's job lines print them,
and their target is the bound above plus that cycle.

==============================================  =========  =============
figure                                          target     measured
==============================================  =========  =============
K=40, F=0, k0=0, Ncb=192, E=131,071 (2,048      <= 2,109   2,099 cycles
words), through the copy
K=1008, F=0, k0=0, Ncb=3,072, E=131,071,        <= 2,137   2,115 cycles
through the copy
K=2008, F=40, k0=4,031, Ncb=6,048,              <= 2,184   2,163 cycles
E=131,071, through the copy
K=6144, F=0, k0=0, Ncb=18,528, E=131,071,       <= 2,077   2,075 cycles
from the store
K=6144, E=18,444, Ncb=18,528: first to last     < 400      290 cycles
word, 289 words
first word after the tail, K=6144                          19 cycles
back-to-back K=6144 jobs with a group every      <= 900     772 cycles
cycle, last word to last word (loading is the
limit: 768 groups)
synthesis alone at the slow corner, 400 MHz     >= 0       +100 ps
(estimate, no layout)
cells (registers)                                          146,537
                                                           (48,251)
area                                                       22,808 um2
==============================================  =========  =============

The first four rows come from test ``enc_rm_small_rate``, the next three
from ``enc_rm_budget``, and the synthesis figures from ``make synth
SYNTH_TOP=lgz_enc_rm SYNTH_LIST="rtl/common/files.f
rtl/enc/lgz_enc_rm_store.v rtl/enc/lgz_enc_rm_walk.v
rtl/enc/lgz_enc_rm_sel.v rtl/enc/lgz_enc_rm_pack.v
rtl/enc/lgz_enc_rm_line.v rtl/enc/lgz_enc_rm.v"``. Before the linear copy
the same target gave 127,322 cells (41,665 registers) and +125 ps, and
K=40 with E=131,071 took 31,755 cycles. The stores are 37,056 of the
registers and the copy 6,144. The latest path now runs through the copy
reader's shift, from ``u_line.r1_low_odd`` to ``u_line.lin_bits``.

Verification
~~~~~~~~~~~~

The unit testbench (``dv/tb/enc_rm``) loads random codewords, with random
gaps between groups (``+gap``), and takes the output with random
backpressure (``+busy``). The expected words come from the reference
model's circular-buffer map (``lgz_cb_build`` through DPI-C): the
testbench walks the map from k0, skips NULL entries, wraps at Ncb and packs
E bits. Every word and its ``om_last`` are compared. Runs without
backpressure also check each job's run time against the bound above. The
tests are listed in ``dv/tests/enc_rm.tests`` and run by ``make test``.
Some cases run twice, with and without backpressure (the ``_busy`` and
``_bound`` runs).

==================  ==========================================================
test                case
==================  ==========================================================
enc_rm_k40          K=40 with random F, E, k0 and Ncb (half of them 3 K_Pi)
enc_rm_k6144        K=6144 at rate 1/3 with F=0 and F=63, k0 in the
                    interlaced part, Ncb below K_Pi with E beyond it
enc_rm_filler       random K with F from 60 to 63
enc_rm_short_e      E below K, E=1, 64 and 65
enc_rm_wraps        E up to 131,071, far beyond Ncb
enc_rm_ncb_prefix   Ncb just above the NULL prefix, one to three non-NULL
                    positions below it
enc_rm_kscan        every LTE size once
enc_rm_random       random K, F, E, k0 and Ncb
enc_rm_drops        load drops in mid-job and instead of the tail, output
                    drops after a word and at any time once a job is
                    loaded, then a clean job; then the same output drops
                    on small matrices with E beyond Ncb, which fails
                    unless drops met a copy being built and one being read
enc_rm_reset        reset in mid-output and in mid-load, then a claim in the
                    first cycle after reset; then a reset while a copy is
                    read, which must be reached, and a claim in the first
                    cycle after it
enc_rm_budget       six back-to-back K=6144 rate-1/3 jobs against the
                    figures above
enc_rm_small_rate   K=40, 520, 1008, 1056, 1984 and 2008 with E up to
                    131,071 far beyond Ncb, copies shorter than a word, E
                    just above Ncb, and K=2016 and 6144 from the store;
                    then copies with E up to Ncb and above n (K=40 with
                    Ncb=17 and Ncb=12, K=1008 with E=1,495 and Ncb=1,500)
                    and E equal to n from the store; fails unless groups
                    took part of the head and the whole of a short copy
enc_rm_init_random  random jobs from random register values
==================  ==========================================================

The testbench also runs on the synthesized netlist with the PDK's cell
models when ``LGZ_NETLIST`` is defined, which leaves out the checkers and
the run-time bound. The netlist of the synthesis above passed the k40,
small_rate, random, drops, reset and budget cases this way, with the same
figures for the jobs whose parameters are fixed. This run is not part of
``make test``.

The bound checker (``dv/sva/lgz_enc_rm_chk.sv``) checks that output words
and job claims hold until taken, that groups come only for a claimed store
and never in the tail's cycle, that rows are written only into the loading
store and never into the store being output, that groups are read only
from the store being output, that a word leaves within 4,096 cycles while a
job is being output and the queue is empty, that ``om_last`` marks word
ceil(E/64) of its job, that the queue never overflows, and that the
compaction packs every kept bit from bit 0. For the linear copy it checks
that the words written fit the copy and are never written while it is
read, that a copy holds between one bit and 96 words, that every read
starts inside the copy, and that every group carries 1 to 64 bits.
