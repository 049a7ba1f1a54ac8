Encoder
=======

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

While ``om_ready`` stays high, the last word of a job enters the queue at
most G + 15 cycles after the job's output starts. G adds up, over each
stretch of the walk inside one part of the buffer (from k0 or from a wrap
or K_Pi crossing, to the next crossing or the last bit taken), n/W rounded
up, where n is the number of positions (pairs in the interlaced part) and W
is 64 (32 pairs). Where R is smaller than W, a group can end at the end of
its second slot, and the stretch takes at most n/W rounded down plus 17
groups. R is at least 64 from K=2,016 on.

Large matrices keep the full rate through wraps: K=6144 with E=131,071
(about seven circles) takes 2,074 cycles for its 2,048 words. Small
matrices cost far more than E/64 cycles: K=40 with F=0, Ncb=192 and
E=131,071 takes 31,755 cycles, and a job whose only non-NULL position
below Ncb is one bit makes one bit per group. These figures come from the
job lines that test ``enc_rm_wraps_bound`` prints.

==============================================  =========  =============
figure                                          target     measured
==============================================  =========  =============
K=6144, E=18,444, Ncb=18,528: first to last     < 400      290 cycles
word, 289 words
first word after the tail                                  19 cycles
back-to-back K=6144 jobs with a group every      <= 900     772 cycles
cycle, last word to last word (loading is the
limit: 768 groups)
synthesis alone at the slow corner, 400 MHz     >= 0       +125 ps
(estimate, no layout)
cells (registers)                                          127,322
                                                           (41,665)
area                                                       19,760 um2
==============================================  =========  =============

The cycle figures come from ``make test`` (test ``enc_rm_budget``), and the
synthesis figures from ``make synth SYNTH_TOP=lgz_enc_rm`` with
``SYNTH_LIST`` naming a list of the five rate matcher files. The stores are
37,056 of the registers.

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
                    loaded, then a clean job
enc_rm_reset        reset in mid-output and in mid-load, then a claim in the
                    first cycle after reset
enc_rm_budget       six back-to-back K=6144 rate-1/3 jobs against the
                    figures above
enc_rm_init_random  random jobs from random register values
==================  ==========================================================

The testbench also runs on the synthesized netlist with the PDK's cell
models when ``LGZ_NETLIST`` is defined, which leaves out the checkers and
the run-time bound. The netlist of the synthesis above passed the k40,
random, drops, reset and budget cases this way, with the same figures.
This run is not part of ``make test``.

The bound checker (``dv/sva/lgz_enc_rm_chk.sv``) checks that output words
and job claims hold until taken, that groups come only for a claimed store
and never in the tail's cycle, that rows are written only into the loading
store and never into the store being output, that groups are read only
from the store being output, that a word leaves within 4,096 cycles while a
job is being output and the queue is empty, that ``om_last`` marks word
ceil(E/64) of its job, that the queue never overflows, and that the
compaction packs every kept bit from bit 0.
