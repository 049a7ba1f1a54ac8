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
with two decoder pipelines has one rate dematcher in each. The unit never
waits for another job: the job unit starts a job with harq_in or harq_out
only when every earlier job of its PASID on an overlapping image has
finished with the image, so the two rate dematchers need not see each
other.

Job sequence
------------

When you start a job on ``rdm_start_*``, the unit goes through four steps.

1. **Set-up.** The descriptor is latched and the code sizes are derived:
   R = (K+35)/32 by a shift, K_Pi = 32 R, ND = K_Pi - K - 4, P and B = K/P.
   The column and row of k0 are found by a five-step shift-and-subtract
   division by R (or 2R when k0 lies in the interlaced part). The input
   stream (``rin_``) is opened for E bytes at in_addr and, with harq_in,
   the HARQ read stream (``hrd_``) for the image. The unit takes the image
   into its HARQ image store as fast as the DMA delivers it. The store is a
   RAM of 289 beats, one image of K=6144, so the HARQ read never waits for
   folding.
2. **Front end.** The circular buffer is walked from k0, one group of up to
   32 positions per cycle, and the input LLRs are written into the
   deinterleave buffer.
3. **Folding.** The deinterleave buffer is read in folded order, combined
   with the HARQ image and written to the input buffer. The HARQ write
   stream (``hwr_``) is opened when the input stream and, with harq_in, the
   HARQ read stream have both ended with status OK, and its beats are
   offered only while it is open. Until then folding stops when the image
   writer's four-beat queue is full. In the budget case below the image has
   arrived before folding starts, so the write opens when the input ends.
4. **Completion.** ``rdm_done_valid`` is pulsed when the last row and the
   tail values are written and every open stream has ended, which for
   ``hwr_`` means that every B response has arrived.

With harq_out, the job moves to the write tail after folding, once the HARQ
read has ended and the HARQ write FIFO is empty. Only the B responses of
its write stream are then due, ``rdm_start_ready`` rises, and the next job
starts its set-up and input stream. The tail reports the job when the
write stream ends. The next job's HARQ write opens only after that, because
a client has one stream open at a time, and its own done waits for the
tail, so jobs are reported in start order. Its HARQ read does not wait for
the tail. A job on an image that the tail still writes is never started
behind it, because the job unit waits for the tail's done first.

Page requests
-------------

Every stream command carries the job's ``block_on_fault`` bit on
``cmd_block``. The unit passes the outcome of a page request through
unchanged: ``rdm_done_pr`` gives ``done_pr`` of the stream that
``rdm_done_stream`` names, and is 0 when the status is not FAULT. A HARQ
read failure that is held behind the input keeps its outcome with it, and
a failure in the write tail reports the HARQ write's outcome.
``rdm_pr_wait`` is the OR of the three streams' ``pr_wait``, the write
tail's stream included, so the job unit assigns no job to a pipeline whose
rate dematcher waits for a page. A waiting stream simply delivers no beats
or takes no beats, and the unit needs no state of its own for it.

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
is opened after a failure. A HARQ read that fails, or waits for a page,
therefore holds back the whole HARQ write with its page requests, and the
stored image is left as it was.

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
rdm_done_pr            out     2           with ``rdm_done_valid``, the page
                                           request outcome of the reported stream
rdm_pr_wait            out     1           OR of the streams' ``pr_wait``
rin_*                  both                input LLR read stream
hrd_*                  both                HARQ image read stream
hwr_*                  both                HARQ image write stream
=====================  ======  ==========  ==========================================

The three streams follow "DMA client streams" and "Page request signals
between units". The read streams ignore ``rd_last``, because their length
is known.

Verification
------------

The unit testbench (``dv/tb/rdm``) writes random LLRs and a random HARQ
image into the reference model's memory, runs the model on the same
descriptor and serves the three streams with its own responders. These
add random backpressure and latency on every handshake (30 % by default,
set by ``+busy``). A test can also hold back the last HARQ read beat (with
the HARQ read's ``pr_wait`` high if it asks) or the HARQ read's done, or end
a failed HARQ read in the cycle in which the input stream ends. In every
test the testbench fails a HARQ write command or beat that is offered
before the input and, with harq_in, the HARQ read of the job have ended
with OK. The HARQ write responder makes the written bytes visible
to the HARQ read responder only when it sends the stream's done, so a read
that overtook the write responses would combine with the old image. Every
input-buffer value, the twelve tails and, with
harq_out, every byte of the written image are compared with the model.

The testbench acts as the job unit. It starts a job on an image that an
earlier job of the PASID still uses only after that job's done. It checks
the ``cmd_block`` bit of every stream command against the job's
descriptor, and in the ``rdm_pr`` tests it toggles the three ``pr_wait``
inputs at random and compares ``rdm_pr_wait`` with their OR in every cycle.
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
rdm_write_tail       a job on another image of the PASID started while the
                     first job's HARQ write responses are held back for 400
                     cycles, then a cancel of a job in the write tail with a
                     job behind it
rdm_write_tail_busy  as rdm_write_tail with 60 % backpressure
rdm_harq_held        a HARQ read FAULT at its first beat while the input still
                     arrives, ending before and in the cycle of the input's OK
                     end, then with an input FAULT after it and with a cancel
                     before the input ends; the report must name the HARQ
                     read, the input and CANCELLED, no HARQ write may open,
                     and a good job follows each
rdm_harq_held_busy   as rdm_harq_held with 60 % backpressure
rdm_write_early      the HARQ read's done held back, with a HARQ write FAULT
                     (K=1024 after 10 beats, K=40 at the first); the write
                     must be offered only after that done, and its FAULT
                     reported; a good job follows each
rdm_tail_wait        the last HARQ read beat held back 150 cycles, which
                     holds the tails alone at K=1024 and K=6144 and the last
                     four tail bytes at K=40, checked against the model
rdm_no_wait          a job behind the write tail on the next image of the
                     PASID, on the same address under another PASID, with
                     harq_in and with harq_out alone; the HARQ read must be
                     offered in the cycle after the setup and folding must
                     begin before the tail ends
rdm_no_wait_busy     as rdm_no_wait with 60 % backpressure
rdm_pr               jobs with and without block_on_fault, then a FAULT of
                     the input, of the HARQ read, of a HARQ read held behind
                     the input, of the HARQ write before and in the write
                     tail, each with another page request outcome, and a
                     FAULT without a page request; the done must carry the
                     stream's outcome, while the stream waits toggle at
                     random
rdm_pr_busy          as rdm_pr with 60 % backpressure
rdm_share            20 random jobs on two images of two PASIDs, some of them
                     behind a write tail held up to 300 cycles, each started
                     only after the earlier jobs on its image are done; at
                     least four jobs must be held
rdm_share_busy       as rdm_share with 60 % backpressure
rdm_harq_order       the last HARQ read beat held back 3,000 cycles at
                     K=1024, again with the HARQ read's ``pr_wait`` high
                     (block_on_fault) and at K=6144, and 600 cycles before
                     it faults at K=1024; the HARQ write must be offered
                     only after the read ended with OK, and never after the
                     fault; a good job follows the fault
rdm_harq_order_busy  as rdm_harq_order with 60 % backpressure
rdm_harq_chk         the HARQ image order checker on its own, with nine
                     cases it must flag and seven it must pass
===================  ==========================================================

Bound assertions (``dv/sva/lgz_rdm_chk.sv``) check that stream commands
and HARQ write beats hold until taken, that no HARQ write command or beat
is offered before the input and, with harq_in, the HARQ read of the job
have ended with OK, that a HARQ read opens only when no earlier
job's HARQ write stream of the same PASID on an overlapping image is open
(a rule of the job unit that the testbench keeps), that every stream
command carries the job's ``block_on_fault`` bit, that ``rdm_pr_wait`` is
the OR of the stream waits, that a page request outcome comes only with a
FAULT, that jobs are reported in start order with
at most two between start and done, that a job in the write tail has its
write stream open, that the input buffer and tails are written
only to the buffer of the running job and only between its start and its
done, that every placed LLR and every folded position hits a bank of its
own, and that no front-end write falls into the sweep or the folding.

The HARQ image order checker (``dv/sva/lgz_harq_chk.sv``) is bound to
``lgz_fec`` and watches the HARQ streams of every pipeline. It numbers the
start handshakes of the rate dematchers and keeps, for each job, its PASID,
its image and whether its HARQ read and HARQ write are still pending. A
write is pending from the start of a job with harq_out until the done of
its HARQ write stream, and a read from the start of a job with harq_in
until the done of its HARQ read stream, both ending at the job's done if
the stream never opened. The checker fails when a HARQ read or write of a
job opens while an earlier job of the same PASID with an overlapping image
has its write pending, when a HARQ write opens while such a job has its
read pending, or when a job's HARQ write opens before its own HARQ read
has ended with OK. An image that wraps past the top of the 64-bit address space
is compared as two ranges.

Results
-------

The figures below were measured by ``make test`` (test rdm_budget) on
commit 429877e, from the start handshake to ``rdm_done_valid``. The
testbench's HARQ write responder adds up to 20 cycles before its done.

===========================================  ==========  ============  =======
figure                                       target      measured      met
===========================================  ==========  ============  =======
K=6144, E=18444, RV0, HARQ in and out        1,300       1,281 cycles  yes
front end of that job                                    653 cycles
folding, tails and stream ends of that job               628 cycles
===========================================  ==========  ============  =======
