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
the two buffers is free. Its descriptor fields are kept in a context
indexed by the job number, and the job number joins an order queue.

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
had finished. The cycles of an OK report are ceil((K+4)/8) + ceil(E/64).

``enc_start_ready`` is low during reset and in the first cycle after it.

Ports
-----

=====================  ===  =====  ==========================================
port                   dir  width  description
=====================  ===  =====  ==========================================
clk                    in   1
rst_n                  in   1      asynchronous, active low
enc_start_*            in          job start, as in the microarchitecture
                                   document, "Job unit to encoder"
enc_start_ready        out  1      the input stage and a buffer are free
enc_done_*             out         one-cycle report, in start order
enc_cancel, _job       in   1, 3   level, stops the named job
erd_*                  both        payload read stream
ewr_*                  both        output write stream
=====================  ===  =====  ==========================================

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
=================  ===========================================================

The ``_busy`` variants repeat a test with backpressure on every handshake.
The cancel test fails unless cancels reached the input stage, a waiting
buffer, the RSC pair and the output stage.

Bound assertions (``dv/sva/lgz_enc_chk.sv``) check that the eight
interleaved positions of every cycle fall in distinct banks when f1 is odd
and f2 even, that each bank is read for the lane whose position it holds,
that every position stays below K, that groups arrive in order after the
claim and the tail after the last group, that stream commands and write
beats hold until taken, that a job is started only when free and reported
only while held, that neither internal queue overflows, and that no port
is active during reset.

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
back-to-back K=6144 jobs, E=18444, steady     900         789 cycles    yes
state (``make test``, enc_throughput)         cycles
``lgz_enc`` with the rate matcher, slow       slack >= 0  +10 ps        yes
corner, 400 MHz (213,775 cells)
``lgz_enc_rsc`` alone                         slack >= 0  +162 ps       yes
``lgz_enc_in`` alone                          slack >= 0  +13 ps        yes
============================================  ==========  ============  =====

The worst path of ``lgz_enc`` lies in the rate matcher, from its walker's
column register to its selector. The worst path of ``lgz_enc_in`` runs from
the word register through the 64-bit CRC24A update into the CRC register.
