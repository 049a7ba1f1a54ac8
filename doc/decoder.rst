Decoder core
============

The decoder core (``lgz_dec``) takes a filled input buffer and a descriptor
from the job unit, runs the half-iterations on the 16 SISO lanes, checks
the CB and TB CRCs after every half-iteration and writes the decoded block
through its own DMA output stream. It holds four units side by side:
``lgz_itc`` sequences jobs and half-iterations and streams the output,
``lgz_qpp`` generates the interleaved addresses and owns every decoder RAM,
``lgz_siso`` holds the lanes, and ``lgz_crc`` gives the stop verdict. The
arithmetic, the schedule and the port lists are those of the Legazpi-FEC
microarchitecture specification.

Jobs pass through three stages. While job n decodes, job n+1 waits with
its start values and CRC tables ready, and the output of job n-1 is
streamed from the other output buffer. A job is loaded only when no other
job decodes and no decoded job waits for the streamer, so at most two output
buffers are ever in use.

Job start
---------

A job's QPP start values (section Address generation) and CRC tables (about B/2 + 31
cycles) are prepared as soon as the job unit lends its input buffer to the
rate dematcher. The core sees this announcement as a handshake of
``prep_valid`` and ``prep_ready``, with ``prep_buf`` and ``prep_desc``. The
preparation unit
(``lgz_dec_prep``) keeps the code fields (K, F, f1, f2 and cb_crc24b) of
each input buffer and runs both programs together, one buffer at a time,
into the table set of that buffer. ``lgz_qpp_init`` and ``lgz_crc`` each
hold two sets, one per input buffer, so the tables of the decoding job are
never touched, and at most one job per buffer is prepared but not yet
started.

A new announcement on a buffer replaces whatever that buffer held, so the
tables of a job that ends in the rate dematcher with a fault or a cancel
are simply overwritten by the next job on its buffer. A run that is still
going for the replaced job is abandoned, and both programs start again
(a start while busy restarts them). When ``dec_start`` arrives, the unit compares the job's code
fields with those kept for its buffer. If they differ, or nothing was
announced, it prepares the tables then, and the job waits for them. The
job is loaded only when the tables of its own buffer are complete, and
``job_load`` selects that set in both units.

The job gap is counted from the last extrinsic write of the previous job,
or from the cycle in which ``dec_start_valid`` rises when that is later,
to the first read of the job. The bound of the specification (24 cycles)
holds after a long job, after an idle period and after a short job, as long
as the rate dematcher takes longer than the preparation to fill the buffer.
A K=40 fill takes about 126 cycles (test rdm_k40 without backpressure).
Its preparation took about 55 before the start values got their Ab terms.
The figures below were measured by ``make test`` (test core_job_gap),
whose testbench lets every fill take at least 100 cycles, before the
acquisition at lane borders was specified.

=================================  =========  ===============================
case                               job gap    budget
=================================  =========  ===============================
K=40 after K=6144                  12 cycles  24
K=40 after an idle period          6 cycles   24
K=6144 after an idle period        6 cycles   24
run of K=40 jobs                   6 to 12    24
K=6144 after a run of K=40         6 cycles   24
=================================  =========  ===============================

Address generation
------------------

Every lane keeps its even-step and odd-step interleaved positions as a
bank (4 bits) and an offset (9 bits). One step adds delta to pi and 8 f2
mod K to delta. Each addition adds the offsets, subtracts B when the sum
reaches B, and adds the carry into the bank modulo P. Because P B = K, this
is addition modulo K without a divider.

A small sequential program (``lgz_qpp_init``) computes the start values
pi(iB), pi(iB+1) and the two deltas of every lane in the same mixed radix
while the job's input buffer fills (see Job start):

#. f1 and f2 are split into bank and offset by four compare-and-subtract
   steps.
#. f1 B, f2 B and f2 B^2 are formed by shift-and-add over the bits of B.
#. The lane loop walks pi(iB) by first differences (f1 B + f2 B^2 plus
   2 f2 B^2 per lane) and forms pi(iB+1) and both deltas from 2 f2 iB.

The program takes about 4 + 2 x 9 + 2 x 9 + 4 + 2P cycles (76 for P = 16)
and writes the set of the job's input buffer. An interleaved half-iteration
begins with the acquisition reads of the previous lane's last Ab steps, so
lane i's generator must stand at x0 = iB - Ab (mod K) when they begin. The
generators therefore load the values of lane i-1 (lane 0 those of lane
P-1), which stand at (i-1)B, and then step (B-Ab)/2 pairs without reading,
once after the job's load and again after the last pair of every
interleaved half-iteration. The natural half-iteration in between leaves
more than enough cycles for these steps. The sequencer marks an acquisition
read by ``rd_first_pair`` with ``rd_valid`` low, and the QPP unit takes the
count (B-Ab)/2 from the row of the job's first acquisition read, because
it does not receive W. The generators step without a break from the
acquisition reads into the lane's own pairs. Natural half-iterations do not
use the generators.

Networks
--------

A Batcher odd-even merge sort of 16 inputs (63 comparators in 10 layers)
sorts the lanes' bank indices. Its swap bits drive slave networks of the
same shape. The forward direction carries lane data to its bank, and the
inverse direction (the layers in reverse order) carries bank data to its
lane. An idle lane (i >= P) is loaded with its own index as its bank and
does not step, so its key never meets an active lane's and comes straight
from the generator's register.

There are four master sorts, one per side and parity. Each is split into
two register stages of five layers, because a 16-input sort of 4-bit keys
does not fit one 2.5 ns cycle. The read masters sort the generator outputs
one cycle before the RAM read, so their settings are ready when the read
data leaves the RAMs. The read side also stores each pair read's bank
indices and rows in a 128-entry replay RAM addressed by a running count of
pair reads. Acquisition reads are not stored and do not advance the count.
The write side reads the entry of the pair it writes, in reversed window
order, and sorts it again in its own two masters. The first two layers of
each write master run on the replay RAM's read data, ahead of the replay
register, and the first register stage holds only the next three, because
five layers after that register do not fit the cycle. A natural
half-iteration needs no sort. Each master takes the natural order in place
of its first stage's result, which is what the sort gives for keys that are
already in order, so the late order flag does not pass through the sort.
The read and the write of one pair are at most W/2 + W/2 - 1 + A + p = 83
cycles apart (W = 64), so an entry is never overwritten before it is
replayed.

A duplicate index after any sort sets the job's QPP conflict flag. Nothing
waits on it, so a job with bad f1 and f2 ends at its normal time.

RAM map
-------

All RAMs are built from the ``lgz_ram_sp`` and ``lgz_ram_1r1w`` wrappers.
A wrapper is built from flops in simulation, and in synthesis when it holds
at most 4,096 bits (otherwise from register-file or RAM macros). A flop
build whose depth is not a power of two reads zero past its last row. The
design never makes such a read (the wrappers' bound checkers assert it), but
the zero keeps the RTL free of unknowns, so that a netlist can be proved
equal to it.

=================  =====  ==========  ======  =========================================
RAM                count  rows x bit  type    contents
=================  =====  ==========  ======  =========================================
systematic even    2      192 x 128   1-port  input buffer, column j offset 2q at row q
systematic odd     2      192 x 128   1-port  offset 2q+1
parity 1, 2        2 x 2  192 x 256   1-port  offsets 2q and 2q+1 of every column
extrinsic          2 x 2  192 x 144   1R1W    copies A and B, even and odd
output             64     192 x 8     1-port  2 buffers x 2 parities x 16 banks
replay             1      128 x 144   1R1W    read-side bank indices and rows
CRC offset terms   4      192 x 48    1R1W    2 sets x 2 parities, both generators
=================  =====  ==========  ======  =========================================

Natural position jB + r is held in column j of the even RAM (r even) or
the odd RAM (r odd) at row r/2. The extrinsic copies use the same layout,
so an interleaved half-iteration reads and writes them through the
networks at the interleaved row. Each extrinsic copy has a written flag per
parity and row. The flags are cleared when a job is loaded, and a read of
a row whose flag is clear returns 0. Half-iteration 0 does not read the
extrinsic RAMs.

In the output buffers, row q of sub-block j is stored in bank (j + q) mod
16 at row q, separately for even and odd offsets. A decoder step therefore
writes 16 distinct banks, and the streamer can read rows q0 to q0+15 of
one sub-block (32 offsets) in one cycle. A bank holds the 8-bit
a-posteriori value for LLR output, or the hard bit in bit 0 for hard
output.

The rate dematcher writes the input buffer that is not being decoded.
With ``inw_sel`` 0 it writes both systematic RAMs of a row in one cycle.

Sequencing
----------

Time 0 is the first read of half-iteration 0, two cycles after the job is
loaded. ``lgz_itc`` issues the reads and the write tokens at exactly the
cycles of the schedule in the microarchitecture specification (section
Schedule) and never stalls inside a job.

=====================  ====================================================
event                  cycle
=====================  ====================================================
read token             read - 1 (generator step, first sort stage)
acquisition read k     start(h) - Ab/2 + k
read of pair m         start(h) + m
lane input             read + ``RD_LAT``
write token            write - 6 (replay read, replay register, two sort
                       stages, capture, network)
extrinsic write        start(h) + (w+1) W/2 + A + (len_w/2 - 1 - j) + p
CRC verdict            last extrinsic write of h + ``CRC_LAT``
output buffer gate     extrinsic write + ``CRC_LAT``
output buffer write    gate + 1 (write port register)
=====================  ====================================================

A half-iteration starts with its first acquisition read. With overlap off,
the next half-iteration starts L - Ab/2 + 1 cycles after the last pair
read, and its pair 0 is read L + 1 cycles after it, in the cycle after the
last extrinsic write. With overlap on, it starts in the cycle after the
last pair read. The first pair read token of each half-iteration is delayed
by W/2 + 14 cycles in a shift register to start its write tokens, because
with overlap and a small B several half-iterations are in flight at once.

A half-iteration starts only when fewer than H have started, no stop
verdict has passed and no cancel is pending. A half-iteration that has
started always runs to its end, because the lanes cannot be stopped. Once
the final verdict is known, the output writes of the half-iterations after
the last one done are blocked. The last output write of the last
half-iteration done falls in the cycle of its own verdict and is kept,
because the output holds all of its values. The output buffers register
their write port, so that write reaches the banks one cycle later, at least
two cycles before the streamer's first read of that buffer. The job ends when every started
half-iteration has written its last extrinsic value and received its
verdict. The input buffer is then released with ``dec_buf_free``. A
half-iteration start that has passed its kick tap no longer holds the
drain, and the job load clears the tap line, so a short job does not wait
for the whole 64-stage line to empty.

The record's engine cycles are counted from time 0 to the last extrinsic
write of the last half-iteration done.

CRC and stop
------------

``lgz_crc`` takes the hard bits of each write cycle after the write
network, in bank order, with the even and odd offsets of the cycle. For a
parity with offset r, it XORs the lane constants x^((P-1-j)B) mod g of the
banks whose bit is 1 and whose position jB + r is not filler, multiplies
the sum by the offset term x^(B-1-r+24) mod g, and adds the products of
both parities into the remainder. The hard bits of the first write cycle of
a half-iteration start a new remainder, so each verdict covers exactly the
K positions of one half-iteration. The CB check passes when the CRC24B
remainder is 0.

The same pipeline runs a CRC24A over the payload positions F to K-1 (F to
K-25 when the CB carries a CRC24B). Its lane masks also drop the positions
past the payload, and its offset terms leave out the x^24 factor when the
payload ends 24 positions before K. The TB check adds the job's start
context multiplied by x^len mod g24A, where len is the payload length, and
passes when the sum is 0. That product is formed in the cycle after the
job's load, long before its first hard bits arrive.

The offset terms of both generators are filled two offsets per cycle, for
r = B-1 down to 0, by repeated multiplication by x, together with x^B. The
lane constants then take one multiplication by x^B per lane, walking all
16 lanes so that idle lanes get zero constants, and x^len takes 13
square-and-multiply steps. Preparation takes about B/2 + 31 cycles (223
for K=6144) and fills the table set of the job's input buffer, which the
decoding job does not use.
Each multiplication modulo g forms the carry-less product and reduces it
with constant masks, which keeps every bit a balanced XOR tree.

=================  ==========================================================
stop rule          the job ends after
=================  ==========================================================
0, none            H half-iterations
1, CB              the first half-iteration whose CRC24B check passes, or H
2, TB              the first half-iteration whose TB check passes, or H
=================  ==========================================================

The record's cb_crc_pass flag reports the CRC24B check of the last
half-iteration done. tb_crc_pass reports the TB check of the last
half-iteration done for a CB with tb and tb_last. stop_fail is set when a
stop rule was given and its own check did not pass.

Transport-block contexts
------------------------

The sixteen running contexts of the TB CRC are kept in the job unit,
because the CBs of one TB can decode on different pipelines. The core holds
no context. It takes the one value that a job's TB check needs with the
job's start, and returns with the job's done the two values that the job
unit folds into the context.

==================  =====  ====================================================
signal              width  use in the core
==================  =====  ====================================================
dec_start_ctx       24     start context of the TB check, taken with
                           ``dec_start`` for a last CB (tb and tb_last set,
                           tb_first clear). For any other CB the core uses 0
                           and ignores the port.
dec_done_crc        24     CRC24A, from a zero start, of the payload positions
                           of the last half-iteration done, without the start
                           context
dec_done_shift      24     x^len mod g24A, len the number of payload positions
==================  =====  ====================================================

Both returned values are valid with every done of status OK, and you
must not use them with any other status. When you fold a CB in as
ctx x^len + crc mod g24A (ctx taken as 0 for a first CB), the context
after the CBs of a TB equals the CRC24A of their payloads one after the
other, and the TB check of the last CB is the same sum with that context,
which passes when it is 0.

The core keeps x^len from the preparation of the job's CRC tables
(``length_shift``) and the CRC24A of the final verdict, and carries both with
the job's other record fields until its output has been written. A payload
without positions (cb_crc24b set and K - 24 <= F) returns a CRC of 0 and a
shift of 1. Under a QPP conflict the hard bits are undefined, and so is
``dec_done_crc``, although ``dec_done_shift`` is still exact.

Output streamer
---------------

The streamer opens one ``owr_`` stream of ceil((K-F)/8) bytes for hard
output or K-F bytes for LLR output. It then reads one chunk of up to 32
offsets of one sub-block per cycle, rotates the banks back into offset
order, drops the filler positions below F and appends the remaining values
to a 768-bit accumulator. Bits and bytes are appended at any bit position,
so values of neighbouring sub-blocks share a byte where B or F is not a
multiple of 8. Every full 512-bit beat goes to a 4-entry FIFO, and a read
is only issued while the FIFO has room for every chunk in flight. The last
partial beat is padded with zeros.

When the stream ends early (a fault or ``owr_cancel``), the remaining beats
are discarded and the DMA status is reported in ``dec_done_status``.

Cancel
------

``dec_cancel`` for the decoding job stops it at the next half-iteration
boundary. The job drains as after a stop, skips the output stream and ends
with status CANCELLED. A cancel of a job that waits for the streamer also
skips the stream. A cancel of the streaming job drives ``owr_cancel``.

Verification
------------

The core testbench runs ``lgz_dec`` against the reference model and checks
every extrinsic write, the output bytes, the half-iterations done, the
flags and the engine cycles. It checks the payload CRC and the shift of
every OK job against its own bit-serial CRC24A over the model's hard bits
and its own powers of x. The testbench keeps the TB contexts as the job
unit does, gives each last CB its context and puts an unrelated value on
``dec_start_ctx`` for every other CB. It also folds the core's own returns
and compares the result with the context that it gives the last CB of the
TB. A second testbench checks the generators for
all 188 block sizes and the networks on random permutations. The bound
checkers assert distinct banks for every read and write cycle, one access
per RAM port, unbroken read and write streams, lane outputs in step with
the write tokens, and the verdict latency. On the job interface they
assert that a done names a job index that the core holds, that no held
index is started again, and that the payload CRC and the shift are known
and the shift is nonzero with every OK done. For the job start they assert
that a loaded job's tables are complete and were made from its own code
fields, that no buffer held by a started job is announced again, and that
a CRC table fill never writes the set that the decoding job reads.

The random start-state tests (``dv/tests/init.tests``) give every register
and RAM word of the named module, and of the modules below it, a random
value at time zero. ``init_dec_k40`` starts the whole core that way,
``init_siso_k6144`` the SISO and ``init_siso_lane_k40`` the lanes alone.
Each must match the model exactly and fire no assertion, including the
metric bound assertions in the first half-iteration after reset.

=================================  ==================================================
test                               case
=================================  ==================================================
core_k40_hard                      K=40 (P=4, B=10), F=5, hard output
core_k40_llr_overlap               K=40, F=13, LLR output, overlap
core_k48_p8                        K=48 (P=8), W=20
core_k528_w32_overlap              K=528 (P=8, B=66), partial last window, overlap
core_k1056_w64                     K=1056, F=21, W=64 over B=66
core_k6144_hard                    K=6144, F=11, W=32
core_k6144_llr_w16_overlap         K=6144, F=60, W=16, overlap
core_k40_w64_overlap_long          K=40, W=64, overlap, 16 half-iterations in flight
core_k6144_w64_overlap             K=6144, F=40, W=64, overlap
core_crc_stop_natural              CB stop in a natural half-iteration
core_crc_stop_interleaved          CB stop in an interleaved half-iteration
core_crc_stop_interleaved_overlap  the same with overlap
core_crc_never_passes              stop rule without a CRC, stop_fail set
core_predecessors                  one K=40 overlapped job after two predecessors
core_bad_qpp                       f1 = 18, conflict flag, then a good job
core_back_to_back                  four K=6144 jobs, 11 half-iterations, W=32
core_mixed_sizes                   six jobs of mixed K, W, overlap and output
core_cancel                        cancel in mid-decode, then a good job
core_cancel_stream                 cancel while the output streams, then a good job
core_stream_fault                  output stream fault, then a good job
core_reset_mid_job                 reset in mid-decode, a job in the first cycle after
core_tb_single_cb                  stop rule TB on a CB that is a whole TB
core_tb_three_cbs                  three CBs of one TB, the last with stop rule TB
core_tb_context_value              a last CB whose TB check passes only with its
                                   own context: the right one stops early, a
                                   context one bit off and the same CB as a whole
                                   TB (with the right value on the port) never pass
core_crc_shift_sizes               payload CRC and shift for K=40 without and
                                   with cb_crc24b, K=1056 with cb_crc24b,
                                   K=6144 with F=63 and with cb_crc24b, and
                                   K=40 with no payload position
core_job_gap                       job gaps after a long job, after idle periods
                                   and in a run of K=40 jobs
core_prep_discard                  announced jobs that never start (the job gap of
                                   the next job on that buffer is checked), a start
                                   whose fields differ from its announcement, and
                                   both buffers announced together and prepared
                                   before either job starts
core_unannounced                   core_mixed_sizes without announcements, so
                                   every job is prepared at its start
core_qpp_addresses                 generators and networks alone, with both
                                   start-value sets
=================================  ==================================================

The test core_back_to_back, run by ``make test``, measured 2,519 cycles
from one K=6144 job's first read to the next and a job gap of 12 cycles
before the acquisition at lane borders was specified, when the cost
function gave 2,532. The cost function now gives 2,540.
