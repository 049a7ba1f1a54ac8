Rate dematcher
==============

The rate dematcher (``lgz_rdm``) turns the E input LLRs of a decode job into
the decoder's input buffer. It places every LLR on its circular-buffer
position, adds the repeats, combines each position with the stored HARQ
image and writes whole folded rows into the input buffer that the job unit
lends it. With harq_out set it writes the combined values back to the HARQ
image. It takes the next job as soon as the previous one has folded and
handed its last HARQ write beat to the DMA, so the next job's input is read
while the HARQ write responses of the previous job are still due. A build
with two decoder pipelines has one rate dematcher in each. The two exchange
the HARQ images that they are using, so that jobs sharing an image touch it
in dispatch order (see HARQ image slots).

Job sequence
------------

When you start a job on ``rdm_start_*``, the unit goes through four steps.

1. **Set-up.** The descriptor is latched and the code sizes are derived:
   R = (K+35)/32 by a shift, K_Pi = 32 R, ND = K_Pi - K - 4, P and B = K/P.
   The column and row of k0 are found by a five-step shift-and-subtract
   division by R (or 2R when k0 lies in the interlaced part). The input
   stream (``rin_``) is opened for E bytes at in_addr and, with harq_in,
   the HARQ read stream (``hrd_``) for the image, so that the image is
   already in the DMA's landing buffer when folding starts. The HARQ read
   waits while an earlier job still uses an overlapping image.
2. **Front end.** The circular buffer is walked from k0, one group of up to
   32 positions per cycle, and the input LLRs are written into the
   deinterleave buffer.
3. **Folding.** The deinterleave buffer is read in folded order, combined
   with the HARQ image and written to the input buffer. The HARQ write
   stream (``hwr_``) is opened when the input stream has ended with status
   OK. A job with harq_out alone waits here, before folding and before its
   HARQ write, while an earlier job still uses an overlapping image.
4. **Completion.** ``rdm_done_valid`` is pulsed when the last row and the
   tail values are written and every open stream has ended, which for
   ``hwr_`` means that every B response has arrived.

With harq_out, the job moves to the write tail after folding, once the HARQ
read has ended and the HARQ write FIFO is empty. Only the B responses of
its write stream are then due, ``rdm_start_ready`` rises, and the next job
starts its set-up and input stream. The tail reports the job when the
write stream ends. The next job's HARQ write opens only after that, because
a client has one stream open at a time, and its own done waits for the
tail, so jobs are reported in start order. Its HARQ read waits for the tail
only when the two images overlap under the same PASID.

HARQ image slots
----------------

A job with harq_in or harq_out holds one of the two slots ``hx_*`` from the
second cycle after its start handshake through the cycle in which the done of its
last HARQ stream arrives. That stream is the HARQ write with harq_out and the
HARQ read otherwise. A job that ends without opening that stream (a failure
or a cancel) frees its slot in the cycle in which ``rdm_done_valid`` is
high. The slot gives the job index, the PASID and the first and last byte
of the image (``harq_addr`` and ``harq_addr`` + 3K + 11). A job keeps its
slot until the slot is freed. The running job takes the slot that the write
tail does not hold, so both slots are valid only while one job waits in the
write tail. A job without either flag takes no slot.

The other pipeline's slots arrive on ``peer_*``. In a build with one
pipeline these inputs are tied to 0.

In the setup cycle after its start handshake, a job with harq_in or
harq_out records every valid slot, its own two and the peer's two, with the
job index that the slot holds, and takes its own slot. The image's last
byte is formed in that cycle from the job's registers, so that no add lies
between the start port and a register. In the next two cycles it compares its PASID and image with each
recorded slot. The 64-bit range compares are split into 32-bit halves with
a register stage between them, because the peer's slots cross the block. An
image that wraps past the top of the 64-bit address space has its last byte
below its first. It is compared as two ranges, from its first byte to the
top and from address 0 to its last byte. A recorded slot is released for
good when its PASID differs, its image does not overlap, it becomes invalid
or it holds another job. The job's HARQ read, or its folding and HARQ write
when it has harq_out alone, waits until every recorded slot is released.
Job indices of live jobs are unique and starts are taken in dispatch order,
so a recorded slot always belongs to an earlier job, and the wait cannot
form a cycle.

The wait adds the following latency, counted in cycles after the start
handshake (cycle 0) or after a release:

=============================================  ==========================
case                                           HARQ read offered
=============================================  ==========================
no valid slot at the start                     cycle 2 after the start
valid slots recorded, none matching            cycle 4 after the start
matching slots recorded                        the cycle after the last
                                               one is invalid or holds
                                               another job
=============================================  ==========================

A peer slot that is seen invalid in cycle n therefore lets the read go in
cycle n+1. An own slot of the write tail becomes invalid in the cycle after
the write's done, so a retransmission on the same pipeline offers its read
two cycles after that done. The folding and HARQ write of a job with
harq_out alone follow the same release. A job that fails or is cancelled
while it waits drops its HARQ requests, which were never offered, and ends
without opening either HARQ stream.

Note that the slots carry no direction, so the rule also orders a later
job behind an earlier one when both only read the image, as the interface
specification's rule does (an earlier job without HARQ write has finished
when its HARQ read has ended). The interface specification asks a job with
harq_out alone to wait before its first HARQ write. The unit holds its
folding too, so that its HARQ write beats are never queued at the DMA ahead
of the wait.

Front end
---------

A group is a run of consecutive circular-buffer positions that stays inside
one column of the sub-block interleaver and below Ncb. In the systematic
part a column holds R positions. In the interlaced part it holds 2R, with
d1 and d2 alternating, so a group carries up to 16 rows of each parity
stream. Each slot of a group is marked NULL when it is a dummy or a filler
position of d0 or d1, or the last position of column 31 of d2, which wraps
to the dummy at y = 0. The non-NULL slots are numbered in order and take
the next input LLRs from a two-beat window of the input stream. The group
is cut short at the E-th LLR. A group without a non-NULL slot costs one
walker cycle and is not passed on.

Every input byte is clamped to [-127, 127] (-128 becomes -127).

Deinterleave buffer
-------------------

Each of the three streams has 33 banks of 193 entries of 8 bits. Stream
position y (dummies included) is at row y/32 and column y mod 32, in bank
y mod 33 at address y/32. The 32 rows of a column segment and any 32
consecutive positions therefore fall in distinct banks.

Every placement is a read-modify-write. The bank is read in one cycle, and
in the next cycle the sum is written back, saturated to [-127, 127]. The
buffer holds 0 wherever nothing has been placed in the job, so the first
visit of a position needs no special case. When the write of the previous
cycle went to the same bank and address, that value is forwarded instead
of the read data. This covers circles shorter than the pipeline, down to a
single non-NULL position below Ncb, without a stall.

Folding
-------

For each stream s and each w = 0, 1, ..., NW-1 with NW = ceil(B/32), the P
segments at positions jB + 32w (j = 0 to P-1, up to 32 positions each) are
read, one per cycle. Every read also writes 0 to the entries it reads, so
the buffer is empty again when the job has folded. Three corner-turn
buffers of 32 x 16 values turn the segments into rows of offset r, one
value per lane. Three are used because a segment takes five cycles from its
read to its buffer, and with two buffers every parity block would wait for
that time.

Each pair of offsets (2q, 2q+1) is then combined:

* The stored value is taken from the HARQ image (2P bytes, offsets 2q and
  2q+1 of lanes 0 to P-1) when harq_in is set, and is 0 otherwise.
* The combined value is the saturated sum of the stored and the placed
  value.
* Filler positions (jB + r < F) of d0 are set to +127 and those of d1 to 0.

Each pair is one write of ``inw_``: select 0 carries the systematic even
and odd rows together, selects 2 and 3 the parity rows. With harq_out set
the same 2P bytes go to the HARQ write stream.

The twelve tail values (positions K to K+3 of each stream) are read last,
combined with bytes 3K to 3K+11 of the image, written on ``tail_*`` and
appended to the HARQ write stream. Filler forcing does not apply to them.

Every HARQ chunk starts at a stream offset that is a multiple of its own
size (2P bytes for a pair, 8 and then 4 bytes for the tails), so no chunk
crosses a 64-byte beat.

Errors, cancel and the sweep
----------------------------

A stream that ends with a status other than OK, or ``rdm_cancel`` naming
the running job, ends the job. A HARQ read that fails while the input
stream is still open is held, and ends the job only when the input stream
has ended with OK, so the input's failure is reported when both fail, as
in the stream order of the interface specification. A cancel of the job in
the write tail raises ``hwr_cancel`` and reports that job as CANCELLED when
its write stream ends, without stopping the job behind it. The unit stops its front end and folding,
raises ``*_cancel`` on every stream still open, accepts and drops the read
beats still arriving, and waits until every open stream has sent its done.
It then pulses ``rdm_done_valid`` with the status, stream code, bytes and
address of the first failing stream. For a cancel the status is CANCELLED
and the stream code, bytes and address are 0. No later stream of the job
is opened after a failure.

After every job that ends this way, and after reset, the whole
deinterleave buffer is cleared by a sweep of 193 cycles, in which
``rdm_start_ready``, ``rin_rd_ready`` and ``hrd_rd_ready`` stay low. A start
that you raise in the first cycle after reset is therefore taken when the
sweep ends. ``init_done`` rises at the end of the first sweep after reset
and stays high.

Ports
-----

=====================  ======  ==========  ==========================================
port                   dir     width       description
=====================  ======  ==========  ==========================================
clk                    in      1
rst_n                  in      1           asynchronous, active low
rdm_start_*            in                  job start, as in the microarchitecture
                                           document, "Job unit to rate dematcher"
rdm_start_ready        out     1           high while idle, also while the
                                           previous job waits in the write tail
rdm_done_*             out                 end of the job, a one-cycle pulse
rdm_cancel, _job       in      1, 4        level, stops the named job
init_done              out     1           the sweep after reset has finished
inw_*, tail_*          out                 input-buffer writes, as in "Rate
                                           dematcher to input buffers"
hx_valid               out     2           slot valid, one bit per slot
hx_job                 out     2x4         job index of each slot
hx_pasid               out     2x20        PASID of each slot
hx_first               out     2x64        first byte of each slot's image
hx_last                out     2x64        last byte, ``harq_addr`` + 3K + 11
peer_*                 in                  the other pipeline's ``hx_*``
rin_*                  both                input LLR read stream
hrd_*                  both                HARQ image read stream
hwr_*                  both                HARQ image write stream
=====================  ======  ==========  ==========================================

The three streams follow "DMA client streams". The read streams ignore
``rd_last``, because their length is known.

Verification
------------

The unit testbench (``dv/tb/rdm``) writes random LLRs and a random HARQ
image into the reference model's memory, runs the model on the same
descriptor and serves the three streams with its own responders. These
add random backpressure and latency on every handshake (30 % by default,
set by ``+busy``). A test can also hold back the last HARQ read beat or the
HARQ read's done, or end a failed HARQ read in the cycle in which the input
stream ends. The HARQ write responder makes the written bytes visible
to the HARQ read responder only when it sends the stream's done, so a read
that overtook the write responses would combine with the old image. Every
input-buffer value, the twelve tails and, with
harq_out, every byte of the written image are compared with the model.

The testbench drives ``peer_*`` as the other pipeline. A test that expects
a wait lets the peer job rewrite the shared bytes of the image just before
it releases its slot, so a read that went early would miss the model. The
testbench also keeps its own list of the jobs that must hold a slot, from
the start handshakes and stream ends, and compares ``hx_*`` with it in every
cycle of every test.
You run the tests with ``make test``. They are listed in
``dv/tests/rdm.tests``.

===================  ==========================================================
test                 case
===================  ==========================================================
rdm_k40              K=40 with and without filler, RV0 and RV2
rdm_k6144            K=6144, F=32, E=18444, RV0
rdm_k1024_rv         K=1024 with filler, each of the four redundancy versions
rdm_lanes            K=104 (P=4) and K=528 (P=8), HARQ in and out
rdm_harq             HARQ in only, out only, and both at K=6144
rdm_short_e          E below K, so that systematic positions are punctured
rdm_short_circle     K=40 with Ncb=2 (one non-NULL position) and Ncb=40,
                     E=2000
rdm_ncb              Ncb below 3 K_Pi with repeats
rdm_rate_change      a rate-0.9 K=1024 job after a rate-1/3 K=6144 job
rdm_cancel           cancels in the front end and in folding, each followed by
                     a job whose unreceived positions must read 0
rdm_fault            input stream FAULT mid-way, then a short job
rdm_harq_fault       HARQ read FAULT and HARQ write FAULT mid-way, each followed
                     by a job
rdm_budget           K=6144, E=18444, RV0, HARQ in and out, no backpressure
rdm_harq_busy        as rdm_harq with 70 % backpressure
rdm_k40_busy         as rdm_k40 with 85 % backpressure
rdm_odd_start        k0 on a d2 entry of the interlaced part, Ncb odd
rdm_random           ten jobs with random K, F, E, k0, Ncb and HARQ flags
rdm_random_busy      as rdm_random with another seed and 60 % backpressure
rdm_reset            reset in the front end and in folding, each followed by
                     a start in the first cycle after reset
rdm_write_tail       a retransmission started while the first job's HARQ
                     write responses are held back for 400 cycles, then a
                     cancel of a job in the write tail with a job behind it
rdm_write_tail_busy  as rdm_write_tail with 60 % backpressure
rdm_harq_held        a HARQ read FAULT at its first beat while the input still
                     arrives, ending before and in the cycle of the input's OK
                     end, then with an input FAULT after it and with a cancel
                     before the input ends; the report must name the HARQ
                     read, the input and CANCELLED, no HARQ write may open,
                     and a good job follows each
rdm_harq_held_busy   as rdm_harq_held with 60 % backpressure
rdm_write_early      a HARQ write FAULT (K=1024 after 10 beats, K=40 at the
                     first) while the HARQ read's done is held back, so the
                     job fails before the write tail and the open HARQ read
                     must be cancelled; a good job follows each
rdm_tail_wait        the last HARQ read beat held back 150 cycles, which
                     holds the tails alone at K=1024 and K=6144 and the last
                     four tail bytes at K=40, checked against the model
rdm_peer_wait        a peer slot of the same PASID that overlaps the image
                     (partly, by its first or its last byte alone, from a
                     lower 4 GB page, or with either image wrapping past the
                     top of the address space) or that moves on to another
                     job; the read must come in the cycle after the release
rdm_peer_wait_busy   as rdm_peer_wait with 60 % backpressure
rdm_peer_free        a peer slot of another PASID, images that end just
                     before or start just after, an image 4 GB higher, a
                     wrapping image that ends below the job's and a slot
                     that appears after the setup cycle; the read must
                     come in cycle 4 (cycle 2 for the late slot) after the
                     start
rdm_fold_wait        harq_out alone beside an overlapping peer slot (no row
                     and no HARQ write before the release) and beside one
                     of another PASID (folding before the release)
rdm_own_wait         a job behind the own write tail on the same image, with
                     another PASID, and on the next image
rdm_own_wait_busy    as rdm_own_wait with 60 % backpressure
rdm_wait_cancel      a cancel while the HARQ read waits and while a
                     harq_out-only job waits to fold; no HARQ stream and no
                     row may follow
rdm_slots            every combination of HARQ flags, two slots through the
                     write tail and a failed HARQ read, against the slot list
rdm_slots_busy       as rdm_slots with 60 % backpressure
rdm_share            20 random jobs on two images of two PASIDs, some of them
                     behind a write tail held up to 300 cycles, while the
                     peer holds random slots on the same images and every
                     fifth job meets a matching peer slot; at least four
                     jobs must wait
rdm_share_busy       as rdm_share with 60 % backpressure
rdm_harq_chk         the HARQ image order checker on its own, with four cases
                     it must flag and six it must pass
===================  ==========================================================

Bound assertions (``dv/sva/lgz_rdm_chk.sv``) check that stream commands
and HARQ write beats hold until taken, that the HARQ write stream opens only
after the input stream ended, that a HARQ read opens only when no earlier
job's HARQ write stream of the same PASID on an overlapping image is open,
that a starting job with a HARQ flag holds a slot in the next cycle with its
own fields, that a slot is stable while valid, belongs to a job between
start and done and never shares its job with the other slot, that the write
tail holds a slot, that no HARQ stream or folding begins while a slot
recorded by the checker's own compare is held, that the unit waits exactly
as long as such a slot is held, that jobs are reported in start order with
at most two between start and done, that a job in the write tail has its
write stream open, that the input buffer and tails are written
only to the buffer of the running job and only between its start and its
done, that every placed LLR and every folded position hits a bank of its
own, and that no front-end write falls into the sweep or the folding.

The HARQ image order checker (``dv/sva/lgz_harq_chk.sv``) is bound to
``lgz_fec`` and watches the HARQ streams of every pipeline. It numbers the
start handshakes of the rate dematchers, gives each HARQ command the number
of its unit's most recent start, and fails when a HARQ read opens while an
overlapping HARQ write of the same PASID with a lower number has not
ended.

Results
-------

The figures below were measured by ``make test`` (test rdm_budget), from
the start handshake to ``rdm_done_valid``. The testbench's HARQ write
responder adds up to 20 cycles before its done.

===========================================  ==========  ============  =======
figure                                       target      measured      met
===========================================  ==========  ============  =======
K=6144, E=18444, RV0, HARQ in and out        1,300       1,281 cycles  yes
front end of that job                                    653 cycles
folding, tails and stream ends of that job               628 cycles
===========================================  ==========  ============  =======

The image's last byte was first formed in the start cycle, from K in
``rdm_start_desc`` through 3K + 11 and the 64-bit add to the slot's
register. The layout of the unit missed the WC setup by 76 ps on that path
(``make pnr PNR_UNIT=lgz_rdm``), where the hold repair had padded the start
port with 28 buffers, so the add and the slot moved to the setup cycle,
which costs a job beside valid slots one cycle before its HARQ read.
