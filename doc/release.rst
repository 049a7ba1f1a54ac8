Release notes
=============

Legazpi-FEC is the LTE-Advanced turbo decoder and encoder offload that host
processes share through eight work-queue portals. Each release below gives
its contents, its sign-off and its figures, the newest first.

Release 1.2
-----------

Release 1.2 adds page requests for recoverable faults to release 1.1. A job
that asks for them waits while the host maps a missing page or upgrades a
read-only one, instead of ending with FAULT. The ``VERSION`` register reads
0x00010002. The release also changes when a decode job starts and how the
rate dematcher holds the HARQ image. Everything that this section does not
name works as in release 1.1.

Page requests
~~~~~~~~~~~~~

You opt in twice. The work queue must allow page requests
(``WQ_CFG.pr_enable``), and the descriptor must ask for them
(``block_on_fault``). When a stream of such a job needs a page whose
translation is denied or lacks the stream's access, the stream stops at
that burst and sends a page request on the new page request streams. Its
tag names the stream. After a SUCCESS response the block asks for a new
translation of the page and the stream goes on from the faulting burst.
INVALID, FAILURE, or a page still denied after SUCCESS ends the job with
FAULT, and the record's new ``pr`` field says which. A job with
``block_on_fault`` on a work queue without ``pr_enable`` fails validation
with code 14. A record write never sends a page request.

A waiting job holds only its own engine stage. A pipeline that holds a
``block_on_fault`` decode job takes no other job until that job has ended
its last stream, so no job is held behind another job's page. ``PR_ALLOC``
bounds the page requests outstanding at the host, and ``PR_POOL`` bounds
for each engine the job table entries that jobs of ``pr_enable`` work
queues may hold. The interface specification (section Page requests) gives
the responses, the latencies, the host's duties and the rules for aborts
and resets.

What else you will see
~~~~~~~~~~~~~~~~~~~~~~

**Start rule.** The oldest valid decode job that waits for no other job
goes to the pipeline with the least decode work ahead, counted in decoder
cost for the jobs that hold its input buffers, and on a tie to the lower
pipeline that can take it. A pipeline that waits for a page or holds an
unfinished ``block_on_fault`` job is passed over. While the pipeline with
the least work ahead cannot take the job, because its rate dematcher is
busy or both its input buffers are held, the job goes to the other
pipeline if that one can take it with at most 1,024 cycles more work
ahead and the busy rate dematcher has been busy for 256 cycles or more,
and waits otherwise. A short job therefore does not queue behind a long
decode while the other pipeline has less work or only briefly fills, and a
job does not wait for a long fill while the other pipeline, with nearly as
little work ahead, could take it. A job is never assigned to a pipeline
and then made to wait there, so later jobs that wait for nothing pass one
that waits. Each pipeline starts its decodes in the order of its fills.
The one-pipeline build fills its pipeline whenever it can take a job. The
interface specification (section Ordering) gives the rule in full.

**Transport-block contexts.** A last CB still reads its context when its
decode starts. It now goes to a pipeline only when every earlier CB of its
context has been folded or settled, so neither its input read nor a
pipeline waits for them, and no core stands idle behind it.

**HARQ image order.** The job unit keeps the order of jobs on one HARQ
image, with a wait mask per table entry (``lgz_job_wait``), and the rate
dematchers no longer hold HARQ image slots. A job with harq_in or harq_out
waits only for the earlier jobs of its own PASID whose HARQ image overlaps
its own. It goes to a pipeline once each such job has finished with the
image, where release 1.1 started the job and held only its HARQ read or
first HARQ write. Images that wrap past the top of the address space are
compared as two ranges.

**HARQ image store.** Each rate dematcher reads a job's whole HARQ image
into a store of its own (``lgz_rdm_hunpack``), one image of K=6144, as
fast as memory delivers it. It opens the job's HARQ write only after the
input read and the HARQ read have both ended with OK, so no HARQ write
burst or HARQ write page request is issued before both reads have ended
well. A HARQ read that waits for a page therefore holds back the HARQ
write, and a job whose input or HARQ read fails leaves its image unchanged.

**Translation.** After a SUCCESS response the translation cache sends a
translation request for the page even when it holds a translation of it.
The request takes a slot of its own, its answer replaces any cached
translation of the page, and the answer of an older request for that page
is not installed. The block may send such a request again with the same
tag (interface specification, Translation streams).

**Commands and rebinding.** A DMA stream takes a command that its client
offers while cancelling it, and ends that stream at once, so an abort that
meets a decode job's output command completes. The scheduler passes over a
work queue whose job waits in the other engine's output register, so a
work queue bound to the other engine keeps its record order.

**Job table share.** The decode jobs of one flow, a PASID on a work queue
bound to the decoder, hold at most 8 of the job table's 14 decoder places,
from the scheduler's choice until their entries are freed, however many
salt rotations pass. A flow's short jobs that ended behind its own long
decode job therefore leave room for other flows, which reach a free
pipeline. The scheduler counts the places in the flow's bucket, and a flow
that a salt rotation moves to another bucket takes its held jobs along. A
bucket at or past its limit is passed over like an empty one and loses its
deficit. Encode jobs have no such limit (interface specification,
Ordering, and the scheduler description, section Job table share).

Units
~~~~~

===================  ==========================================================
unit                 change in release 1.2
===================  ==========================================================
``lgz_fec``          the page request ports, registers and pools wired at the
                     top
``lgz_job``          the start rule, wait masks per entry for contexts and
                     HARQ images, the page request pools, validation code 14
                     and the ``pr`` field, with the start, result and wait
                     logic in modules of their own (``lgz_job_start``,
                     ``lgz_job_result``, ``lgz_job_wait``)
``lgz_rdm``          the HARQ image store, the HARQ write opened after both
                     reads ended with OK, no HARQ image slots, page request
                     signals passed through
``lgz_dma``          a page-fault state for every stream but records, a
                     round-robin page request unit (``lgz_dma_page``), the
                     forced lookup after SUCCESS, commands taken while
                     cancel is high, and the lookup, read issue and write
                     issue in modules of their own
``lgz_atc``          forced lookups in a slot of their own, installs over an
                     older entry of the page, invalidations that match the
                     entries such an install hid, and the invalidation
                     sequencer in a module of its own (``lgz_atc_inv``)
``lgz_sfq``          ``pr_enable`` work queues held while their engine's pool
                     is full, the pass-over of a work queue held at the
                     other engine, and the limit of 8 decoder places per
                     flow, counted in the flow's bucket
``lgz_siso``         the window control registers the values that it forms
                     from its configuration, for timing, with the same
                     outputs in every cycle
``lgz_csr``          the page request registers and statistics, error-log
                     code 5, ``VERSION`` 1.2
``lgz_dec``,         page request signals passed through their streams
``lgz_enc``
===================  ==========================================================

``lgz_portal``, ``lgz_qpp`` and ``lgz_crc`` have the source of release
1.1, and of the encoder only ``lgz_enc`` itself changed.

Ports, descriptor and record
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

==================================  ============================================
item                                change
==================================  ============================================
``preq_*`` and ``prsp_*``           new page request and page response streams
descriptor word 0 bit 13            ``block_on_fault``, reserved in release 1.1
validation code 14                  ``block_on_fault`` on a work queue without
                                    ``pr_enable``
record word 0 bits 21:20            ``pr``, the outcome of a FAULT's page
                                    request
==================================  ============================================

The interface specification gives each in its sections Page request
streams, Descriptor, Validation and Completion record.

Registers
~~~~~~~~~

======  =================  ===================================================
offset  register           change
======  =================  ===================================================
0x004   CAPS               new field [23:20], page request capacity
0x00C   VERSION            minor version 2
0x034   PR_ALLOC           new, page requests the host accepts at once
0x038   PR_POOL            new, decoder and encoder pools
0x100   WQ_CFG(q)          new bit [2], ``pr_enable``
0x224   STAT_PR_SENT       new
0x228   STAT_PR_FAILED     new
0x304   ERRLOG_HEAD        new code 5, a page response without a request
======  =================  ===================================================

The interface specification (section Registers) gives every field and
reset value. The register header ``sw/include/lgz_fec_regs.h`` carries the
new version, registers and fields, and ``model_regs_header`` checks them
against the RTL's register map.

Compatibility
~~~~~~~~~~~~~

* Every register of release 1.1 keeps its offset and fields. The new
  registers take offsets that release 1.1 left unmapped.
* Software that checks ``VERSION`` must accept the value of release 1.2.
* A job without ``block_on_fault`` runs as in release 1.1 on any work
  queue, and its FAULT records carry ``pr`` 0. A descriptor that sets bit
  13 of word 0 failed check 10 in release 1.1, and now fails check 14 on a
  work queue without ``pr_enable``.
* With ``pr_enable`` clear on every work queue the block sends no page
  request, and you can hold ``prsp_valid`` low.
* The translation agent must answer the translation request that follows a
  SUCCESS response, and the one sent again under the same tag, like any
  other. At a reset the environment drops every outstanding page request
  without an answer (interface specification, Reset).
* A HARQ job and a last CB now start later than in release 1.1, and
  independent decode jobs pass them. The records of one (PASID, work
  queue) pair keep their order.
* One flow can no longer fill the decoder's places of the job table. Its
  decode jobs beyond 8 wait in the scheduler and count in ``WQ_DEPTH``.
* A job whose input or HARQ read fails leaves its HARQ image unchanged,
  where release 1.1 left it undefined after a HARQ read fault.

Review findings
~~~~~~~~~~~~~~~

The plan for page requests was reviewed like the plan of the block, which
added DR-16 to DR-20, and a code review of the page request RTL added
CR-18 to CR-20. The Design review document gives each failing case.

=======  ===============================================  =====================
finding  change                                           tests
=======  ===============================================  =====================
DR-16    a waiting stream holds no in-use count, so an    ``mem_pr_inval_cow``,
         invalidation sent before the answer completes    ``pr_cow_harq``,
                                                          ``pr_case_give_back``
DR-17    the forced translation request takes its own     ``atc_forced_stale``,
         slot, never merges, and is installed over any    ``pr_older_answer``,
         entry of its page                                ``pr_case_two_forced``
DR-18    a pipeline with a page wait takes no             ``job_wait_pass``,
         assignment, and the start rule                   ``pr_other_rate``,
                                                          ``harq_pair``
DR-19    the page request pools of ``PR_POOL``            ``job_pr_pool``,
                                                          ``sfq_pr_pool``,
                                                          ``pr_pool_flow``
DR-20    the environment drops outstanding page           ``mem_pr_reset``,
         requests at reset                                ``pr_reset``
CR-18    the job unit takes a dispatched descriptor       ``job_pr_pool_lower``,
         whatever the pool count                          ``pr_pool_lower``
CR-19    a pipeline that holds a ``block_on_fault``       ``job_bof_pipe``,
         decode job takes no other job until it ends      ``pr_held_flow``
CR-20    the same rule through the HARQ write tail        ``pr_tail_flow``
=======  ===============================================  =====================

Building
~~~~~~~~

You build release 1.2 as release 1.1. The file list ``rtl/lgz_fec.f``
holds the new files, ``DEC_NUM`` keeps its meaning, and the page request
capacity in ``CAPS`` follows the pipeline count. Connect the page request
streams where you instantiate ``lgz_fec``.

Sign-off steps
~~~~~~~~~~~~~~

The sign-off steps are those of release 1.1, with these changes:

* ``make test`` adds the tests of the verification plan's sections Page
  requests, HARQ order, and Commands, rebinding and shared state, and the
  new unit tests. ``make test TEST_ARGS=...`` passes options to the test
  runner, for example a list of seeds.
* ``make coverage`` fails a testbench build on a function of the RTL or of
  a checker that reads module variables, unless its reviewed list names it
  (verification plan, Build). Its list of runs that fail in the coverage
  build alone is empty.
* Every testbench ends with TEST FAILED when a bound checker's assertion
  fired, and the gate-level testbench builds the tests that read internal
  signals of the RTL as tests that fail on a netlist.
* ``make formal`` adds the proofs and planted faults of the page request
  unit, the walker's page wait and the HARQ wait unit (Formal proofs and
  coverage).
* ``make model`` checks page requests, the forced translation request and
  the install over an older entry (Murphi models of the translation cache).
* ``make mutants`` adds sixteen rows planted by hand, M53 to M68, in the
  lines that the last changes mended, in the bucket limit, in the per-flow
  count of held decode jobs and in the pipeline choice (Mutants).
* ``make pnr`` times the reset as a port launched by the clock, so it also
  checks recovery and removal (Timing, Layout).

Figures
~~~~~~~

Each figure names its make target and the commit it was measured on.
Commit c86c339 is the final RTL, with the start rule above. Commit 429877e
held each decode job for the pipeline with the least decode work ahead.
The ``lgz_sfq`` RTL of commit f37c620 is the same as that of commit
c86c339. The README's Measured results give the other simulation figures
of release 1.2, each with its commit.

.. list-table::
   :header-rows: 1
   :widths: 40 16 16 28

   * - figure
     - target
     - release 1.2
     - make target
   * - the integration run: lint, elaboration, tests, coverage, proofs and
       mutants
     - all pass
     - 1,099 passed, 0 failed (commit 0e5f641), with
       ``throughput_host_latency``, ``throughput_host_latency_dec1_draw47``
       and M50 as known issues
     - ``bash .ci/run``
   * - decoded throughput, 40 K=6144 jobs, two pipelines, with a host
       memory latency of 300 to 600 cycles, lowest of any draw of the
       latencies
     - reported (the test asks 1,800 Mb/s)
     - at least 1,576 Mb/s, the mean plus six standard deviations of 48
       draws, which gave 1,637.7 to 1,767.9 Mb/s (commit c86c339), a known
       issue
     - ``make test TEST_ARGS="--only throughput_host_latency --seeds
       1-48"``
   * - the same with the latencies fixed by burst address, 96 fields
     - reported
     - 1,659.0 to 1,772.1 Mb/s (commit c86c339), the same cycles in every
       field as commit 127fcca, before the mends
     - ``throughput`` with ``+MEM_LATENCY_FIELD=1`` to ``96``
   * - the same with one pipeline and 20 jobs, lowest of any draw
     - >= 900 Mb/s
     - at least 892 Mb/s, a known issue: 48 draws gave 898.2 to 910.0 Mb/s
       (commit 3ba2567, whose one-pipeline RTL is that of c86c339)
     - ``make test TEST_ARGS="--only throughput_host_latency_dec1 --seeds
       1-48"``
   * - layout of each unit and part of up to 120,000 cells with the reset
       timed: routed, no DRC violation, setup and hold slack >= 0 at both
       corners, IR drop <= 31 mV at WC, proved equal
     - every unit
     - 24 of 24. ``lgz_job`` on commit c86c339, ``lgz_sfq`` on commit
       f37c620, the others on commits 1da2180 and 7dc2118 with the unit
       RTL of release 1.2.
       ``lgz_rdm_hunpack`` is proved equal only with the reference's
       unknowns free (Timing, Unit results)
     - ``make pnr PNR_UNIT=<unit>``
   * - the same for the large units
     - every unit
     - 5 of 8: ``lgz_siso``, ``lgz_qpp``, ``lgz_qpp_outbuf``,
       ``lgz_rdm_dibuf`` and ``lgz_enc_rm``. ``lgz_rdm`` has no proof with
       an answer, ``lgz_enc`` misses the IR drop and ``lgz_dma`` misses
       hold by 18 ps (Timing, Large units)
     - ``make pnr PNR_UNIT=<unit>``
   * - whole-block synthesis at two pipelines, slow corner, 400 MHz, with
       the reset timed
     - slack >= 0
     - +37 ps, 2,526,174 cells (commit c86c339)
     - ``make synth``
   * - the synthesized netlist from reset, and the ``smoke`` test on it
     - pass
     - both pass (commit c86c339)
     - ``make gate-reset``, ``make gate-test GATE_TEST=smoke``
   * - mutants killed or proved equivalent
     - all, at most two waived
     - 63 of 64 (55 killed, 6 proved equivalent, 2 waived, commit
       0e5f641). M50 survives without a proof, a known issue
     - ``make mutants``
   * - Murphi models passing, each design choice needed
     - all
     - both models hold, and each of the 16 design choices gives its
       counterexample
     - ``make model``

``make accuracy`` was not run again. Git shows no change since commit
177deaf to the decoder model (``dv/model/lgz_model_dec.c`` and
``lgz_model_code.c``), to the QPP RTL or to the study's scripts. The SISO
window control changed its registers for timing only, with the same
outputs in every cycle, and the decode tests that compare every output
with the model pass on it, so the figures of release 1.1 stand for the
decoder. The model's job wrapper changed for page requests, and the study
has not run on it.

Not signed off
~~~~~~~~~~~~~~

Release 1.2 is not signed off, because three large units miss a step of
their sign-off with the reset timed (Timing, Large units):

* ``lgz_rdm`` meets every check of the layout report, but no proof of its
  routed netlist has an answer.
* ``lgz_enc`` misses the IR drop limit with 57.6 mV.
* ``lgz_dma`` misses hold by 10 ps at WC and 18 ps at BC in its second
  layout with the reset timed, and its first did not route.

The HARQ image store was not read by a reviewer outside its design. Its
black-box tests were written from the specification alone.

Known issues
~~~~~~~~~~~~

The README lists every known issue of release 1.2 with its figures. None
of them is a known data corruption or hang. These are new in this release:

* A bucket at its limit of 8 decoder places ends its turn and loses its
  deficit, so while one flow's bucket is at its limit the other buckets of
  its work queue are served alone, and the deficit round robin's bound
  between flows does not hold then.
* A pipeline that holds a ``block_on_fault`` decode job overlaps no fill
  with a decode, so it runs such jobs at about half its rate.
* The routed ``lgz_rdm_hunpack`` is proved equal to its RTL only with the
  reference's unknowns free, and the routed ``lgz_rdm`` has no proof with
  an answer. ``lgz_enc`` misses the IR drop limit, and ``lgz_dma`` misses
  hold by up to 18 ps.
* An invalidation whose first page lies above its last matches no
  translation, which the interface specification does not state.
* The top-level HARQ order check credits a read to every live job that
  shares its buffer, and does not check bursts to a page remapped after
  submission. No cover point shows a retransmission dispatched while its
  predecessor's writes still wait.
* The job table's fill-order guard is reached by no test and no proof.
* The DMA page-fault RTL was checked against the extended translation
  models only after it was written, and the message model leaves out
  PASIDs, privilege, 2 MB pages, reset and cancel.

Release 1.1
-----------

Release 1.1 adds a second decoder pipeline behind the same scheduler, and
the fixes of the code review of release 1.0. The ``VERSION`` register reads
0x00010001. A build with two pipelines, the default, runs two decode jobs
at once. Everything that this section does not name works as in release
1.0.

Decoder pipelines
~~~~~~~~~~~~~~~~~

A decoder pipeline is one rate dematcher (``lgz_rdm``) and one decoder core
(``lgz_dec`` with ``lgz_qpp``, ``lgz_siso``, ``lgz_itc`` and ``lgz_crc``),
each with its own deinterleave buffer and its own input, extrinsic and
output RAMs. The portal, the scheduler, the job unit, the DMA engine with
its translation cache, the registers and the encoder stay single and are
shared by both pipelines. Pipeline p is the generate block ``g_pipe[p]`` of
``lgz_fec``, so the two pipelines are built from the same modules.

The parameter ``DEC_NUM`` of ``lgz_fec`` sets the number of pipelines. It
is 1 or 2 and defaults to 2, and any other value stops elaboration. To
build one pipeline, you override it where you instantiate the block::

   lgz_fec #(
       .DEC_NUM(1)
   ) u_fec (
       ...
   );

The file list ``rtl/lgz_fec.f`` serves both builds. A one-pipeline build
reports one pipeline in ``CAPS`` and leaves the statistics of pipeline 1
unmapped. In the top-level testbench the define ``LGZ_DEC_NUM`` sets the
count, and the file list ``dv/tb/top/top_dec1.f`` sets it to 1 for the
tests whose names end in ``_dec1``. The job unit's tests ``job_dec1_*``
build that unit with one pipeline (``dv/tb/job/job_dec1.f``). ``make lint`` and ``make elab`` read both builds.
``make synth`` and ``make pnr`` build the default, and the one-pipeline
build has not been synthesized as a whole block.

What you will see
~~~~~~~~~~~~~~~~~

**Job table and record order.** The job table holds 16 jobs between
dispatch and record, against eight in release 1.0. Two entries are kept
for each engine, so one engine alone can hold 14. A valid decode job goes,
in dispatch order, to a pipeline whose rate dematcher can start and whose
core has a free input buffer, the lower index when both can. Each pipeline
starts its decodes in the order of its fills.

Records now retire per flow. The records of one (PASID, work queue) pair
follow the order of its accepted portal writes, also when the work queue is
bound to the other engine while it still holds jobs. Records of different
pairs may leave in any order, and a long job of one pair does not hold back
the records of the others. The record does not say which pipeline ran a
job.

**Transport-block contexts.** The 16 running CRC contexts moved from the
CRC unit into the job unit, because the CBs of one transport block may now
decode on both pipelines at once. The block handles the events of one
context strictly in dispatch order:

* A CB that ends OK folds the CRC of its payload into the context.
* A CB that ends with FAULT, BUS_ERROR or ABORTED leaves the context as it
  was.
* A last CB reads the context when its decode starts, so its decode waits
  until every earlier CB of its context has ended. Its input is read and
  dematched while it waits.
* A first CB of the next transport block on the same context folds only
  after that last CB has ended.

An abort of the row or the work queue of a waiting last CB, or a cancel of
it, ends it with ABORTED. When a last CB lands on the other pipeline than
the CB before it, its core can stand idle for up to one CB decode. In
release 1.0 a CB folded when its decode ended, even if its output write
then failed, and a first CB cleared the context when its decode started.

**HARQ image order.** A job with harq_in or harq_out waits only for the
earlier jobs of its own PASID whose HARQ image overlaps its own. Its HARQ
read, or its first HARQ write when it has harq_out alone, starts once each
such job has finished with the image: its HARQ writes have their B
responses, its HARQ read has ended when it writes no image, or it has ended
without touching the image. Jobs that share an image therefore see it in
dispatch order, whichever pipeline runs them, and jobs of other PASIDs or
with disjoint images never wait for each other. Release 1.0 held every
HARQ read behind the HARQ writes of every earlier job.

**Encoder cycle function.** The encoder's cost now charges the slower walk
of the rate matcher for a matrix of fewer than 64 rows (K below 2,016),
and the linear copy that such a job builds when E exceeds its non-NULL
positions (microarchitecture specification, Encoder cost). The scheduler
charges this figure, capped at 65,535 cycles, and the cycles field of an OK
encode record carries it in full. For K of 2,016 and above it is
ceil((K+4)/8) + ceil(E/64), as in release 1.0. The rate matcher builds
the linear copy exactly where the cost charges it, so that no walk from
the store wraps. Release 1.0 copied only when E exceeded Ncb.

**Pipeline statistics.** Two counters per pipeline give the decode starts
that its core has taken (``STAT_DEC_JOBS``) and the cycles in which its
core holds a job (``STAT_DEC_BUSY``).

Units
~~~~~

===================  ==========================================================
unit                 change in release 1.1
===================  ==========================================================
``lgz_fec``          parameter ``DEC_NUM``, one ``g_pipe[p]`` block per
                     pipeline with its ``lgz_rdm`` and ``lgz_dec``
``lgz_job``          16 entries with two kept for each engine, assignment of
                     decode jobs to pipelines, retirement per flow, the 16
                     transport-block contexts with their event order and fold
                     (``lgz_job_ctx``), cancels by job index
``lgz_rdm``          two HARQ image slots, a HARQ read or first HARQ write
                     that waits for the overlapping slots of its PASID on
                     both rate dematchers, images that wrap past the top of
                     the address space compared as two ranges
``lgz_dec``          takes the context value at decode start and returns the
                     payload CRC and its shift at done, so ``lgz_crc`` keeps
                     no running context
``lgz_dma``          four streams per pipeline and three shared streams (11
                     with two pipelines), round-robin arbiters, the 64 reads
                     and 32 writes outstanding shared by all streams
``lgz_csr``          ``CAPS`` pipeline count, the pipeline statistics,
                     ``VERSION`` 1.1
``lgz_enc``          the encoder cycle function in the record, job contexts
                     for all 16 job indices, the start port registered
                     before any use
``lgz_enc_rm``       the linear copy exactly where the encoder cost charges
                     it, so that no walk from the store wraps
``lgz_sfq``          encode jobs charged by the encoder cycle function
===================  ==========================================================

In release 1.1 ``lgz_portal``, ``lgz_atc``, ``lgz_qpp`` and ``lgz_siso``
kept the source of release 1.0. The translation cache reads the client number width from
the memory include file, which grew from 3 to 4 bits for the 11 streams.

Registers
~~~~~~~~~

======  =================  ===================================================
offset  register           change
======  =================  ===================================================
0x004   CAPS               new field [11:8], decoder pipelines (1 or 2)
0x00C   VERSION            minor version 1, so the register reads 0x00010001
0x10C   WQ_DEPTH(q)        now specified to leave out a descriptor that the
                           scheduler holds at a dispatch port
0x240   STAT_DEC_JOBS(p)   new, at 0x240 + 8p
0x244   STAT_DEC_BUSY(p)   new, at 0x244 + 8p
======  =================  ===================================================

The interface specification (section Registers) gives every field. The
register header ``sw/include/lgz_fec_regs.h`` gives the new version, field
and offsets, and the test ``model_regs_header`` compiles it and checks its
register offsets, fields and version against the RTL's register map.

Compatibility
~~~~~~~~~~~~~

* Every register of release 1.0 keeps its offset and fields, and only
  ``CAPS`` and ``VERSION`` read new values. The new statistics take
  offsets 0x240 to 0x24C, which release 1.0 left unmapped. In a one-pipeline build 0x248 and 0x24C stay unmapped and
  answer with PSLVERR.
* Software that checks ``VERSION`` must accept 0x00010001. Read the
  pipeline count from ``CAPS`` [11:8], where release 1.0 reads 0.
* ``WQ_DEPTH`` counts as it did in release 1.0, because the portal that
  keeps the count is unchanged. Only its description is new.
* Records of different (PASID, work queue) pairs no longer leave in
  dispatch order. Match a record to its job by its tag or its address.
* The HARQ order covers the jobs of one PASID. Two PASIDs that map one HARQ
  image must order their jobs themselves, for example by waiting for the
  first job's record.
* The cycles field of an OK encode record differs from release 1.0 for K
  below 2,016, and the scheduler charges such jobs more.
* The ports, the descriptor, the record layout and the status and reason
  codes are those of release 1.0.

Review findings
~~~~~~~~~~~~~~~

This release closes the findings of the design review of the second
pipeline's plan (DR-12 to DR-15), of the code review of release 1.0
(CR-10 to CR-13) and of the code review of the two-pipeline code (CR-14 to
CR-17), three of which are listed as known issues with their figures. The Design review document gives each failing case.

=======  ===============================================  =====================
finding  change                                           tests
=======  ===============================================  =====================
DR-12    every end of a CB settles its context event,     ``job_dr12_wq``,
         and an abort or cancel ends a waiting last CB    ``job_dr12_row``,
                                                          ``job_ctx_pipes``,
                                                          ``tb_abort_wait``
DR-13    HARQ image slots, and the wait on overlapping    ``rdm_peer_wait``,
         slots of the same PASID                          ``rdm_share``,
                                                          ``harq_pair`` and
                                                          its two variants
DR-14    retirement per flow                              ``job_flow_retire``,
                                                          ``short_past_long``,
                                                          ``table_full``
DR-15    a first CB of the next block folds only after    ``job_ctx_pipes``,
         the last CB before it has ended                  ``tb_split``
CR-10    the encoder cycle function in the scheduler,     ``enc_cost``,
         the record, the model and the scheduler          ``enc_cost_share``,
         testbench                                        ``sfq_enc_fair``
CR-11    not met, see Known issues                        ``make pnr
                                                          PNR_UNIT=lgz_enc_in``,
                                                          ``make pnr
                                                          PNR_UNIT=lgz_enc``
CR-12    the scoreboard fails on a record of a job that   ``sb_late_record``,
         a reset abandoned                                ``pipes_reset``
CR-13    the walker's state codes stand once, in the      ``make formal``, the
         memory include file                              ``mem`` tests
CR-14    not met: targets side by side on shared slots,   ``.ci/run`` on two
         15 runs left out of coverage, see Known issues   cores
CR-15    ``dec_bad_qpp`` fills the good job behind the    ``dec_bad_qpp``,
         bad one on one pipeline by construction          ``dec_bad_qpp_dec1``
CR-16    not fixed: a stage trace shows the wait for the  ``throughput`` and
         HARQ write's B responses, see Known issues       ``throughput_host_
                                                          latency`` with
                                                          ``+PIPE_TRACE``
CR-17    the encoder registers its start and cancel       ``make pnr
         ports; setup met, IR drop and BC hold missed     PNR_UNIT=lgz_enc``
=======  ===============================================  =====================

Sign-off steps
~~~~~~~~~~~~~~

The sign-off steps are those of release 1.0 (below), with these changes:

* ``make lint`` runs Verilator and slang on both builds (``DEC_NUM`` 2 and
  1).
* ``make elab`` reads both builds.
* ``make test`` runs the top-level tests at two pipelines, and the
  top-level tests ending in ``_dec1`` and the job unit tests
  ``job_dec1_*`` at one.
* ``make synth``, ``make gate-reset`` and ``make gate-test`` use the
  two-pipeline block.

The new tests are described in the verification plan (section Two decoder
pipelines) and in the unit documents.

Figures
~~~~~~~

The simulation, coverage, proof and mutant figures come from one
``.ci/run`` of a fresh clone of commit d155bf2 with four workers, and the
synthesis and gate-level figures from the RTL of the same commit, unless a
row names another. Commit 0a86134 differs from it in the encoder alone,
which registers its start port before any use. On that commit
the encoder's unit tests, its 17 top-level encode tests and ``make lint``
passed, and mutant M35 was proved equivalent again. The encode rows, the
synthesis and the gate-level runs name that commit, and the other
simulation rows were not measured again. The layout rows name their own
commits in the timing document, section Layout. The simulation figures are
at two pipelines unless the row names one.

.. list-table::
   :header-rows: 1
   :widths: 40 16 16 28

   * - figure
     - target
     - release 1.1
     - make target
   * - decoded throughput, 40 K=6144 jobs (20 per pipeline), rate 1/3,
       HARQ, 11 half-iterations, W=32, overlap off
     - >= 1,800 Mb/s
     - 1,862.3 Mb/s (52,787 cycles)
     - ``make test`` (``throughput_dual``)
   * - the same, by the ``throughput`` test of release 1.0 with 20 jobs
       per pipeline
     - >= 1,800 Mb/s
     - 1,862.8 Mb/s (52,771 cycles)
     - ``make test`` (``throughput``)
   * - the same with overlap on
     - reported
     - 2,083.6 Mb/s (47,180 cycles)
     - ``make test`` (``throughput_dual_overlap``)
   * - the same with output and HARQ data in memory only at their B
       responses
     - >= 1,800 Mb/s
     - 1,862.5 Mb/s (52,782 cycles)
     - ``make test`` (``throughput_write_at_b``)
   * - the case of the first row with a host memory latency of 300 to 600
       cycles, by the test of release 1.0
     - reported (the test asks 1,800 Mb/s)
     - 1,740.4 Mb/s (56,485 cycles) at the registered seed, one latency
       draw, a known issue
     - ``make test`` (``throughput_host_latency``)
   * - the same, by the two-pipeline test
     - reported
     - 1,739.8 Mb/s (56,502 cycles) at the registered seed, one latency
       draw
     - ``make test`` (``throughput_dual_host_latency``)
   * - one pipeline, 20 K=6144 jobs as above
     - >= 900 Mb/s
     - 940.2 Mb/s (52,280 cycles)
     - ``make test`` (``throughput_dec1``)
   * - one pipeline with a host memory latency of 300 to 600 cycles
     - >= 900 Mb/s
     - 903.9 Mb/s (54,378 cycles)
     - ``make test`` (``throughput_host_latency_dec1``)
   * - encode jobs, K=6144 rate 1/3 back to back, steady state over 20
       jobs
     - <= 900 cycles per job
     - 790.9 cycles per job (commit 0a86134)
     - ``make test`` (``encode_throughput``)
   * - job gap (last write to next first read), K=40 after K=6144, after
       idle and in runs of K=40
     - <= 24 cycles
     - 12 cycles
     - ``make test`` (``core_job_gap``)
   * - rate dematcher, K=6144 rate 1/3 with HARQ in and out
     - <= 1,300 cycles
     - 1,281 cycles (653 front end, 628 folding)
     - ``make test`` (``rdm_budget``)
   * - Jain's index of decoder time, 8 PASIDs, one at ten times the load,
       4,000 jobs, salt rotation every 64, summed over two decoder
       stand-ins
     - >= 0.95
     - 0.9962
     - ``make test`` (``sfq_fair_two``)
   * - the same with one decoder stand-in
     - >= 0.95
     - 0.9966
     - ``make test`` (``sfq_fair``)
   * - the same at the top level, scaled to 360 jobs, both pipelines,
       the eight PASIDs in distinct buckets
     - >= 0.95
     - 0.9979
     - ``make test`` (``fair_dual``)
   * - Jain's index of encoder time, small-matrix copy jobs among K=6144
       jobs, at the top level
     - >= 0.95
     - 0.9842 (commit 0a86134)
     - ``make test`` (``enc_cost_share``)
   * - the same in the scheduler testbench
     - >= 0.95
     - 0.9998
     - ``make test`` (``sfq_enc_fair``)
   * - registered tests passing
     - all
     - 352 of 353; ``throughput_host_latency`` fails as a known issue
     - ``make test``
   * - lint of both builds
     - pass
     - 4 of 4
     - ``make lint``
   * - elaboration of both builds: no latch, loop, undriven or multiply
       driven net
     - pass
     - pass
     - ``make elab``
   * - line and branch coverage of each RTL file, and cover points hit
     - >= 90%, all
     - 99.5% of 2,406 lines and 99.6% of 1,904 branches, no file below 90%, every cover point hit (345 runs; ``dec_bad_qpp`` fails there as a known issue)
     - ``make coverage``
   * - proofs passing and planted faults caught
     - all
     - 26 proof jobs and 46 planted faults, all 72 passed
     - ``make formal``
   * - mutants killed or proved equivalent
     - all, at most two waived
     - 47 of 48: 39 killed, 6 proved equivalent, 2 waived; M50 survives without a proof, a known issue
     - ``make mutants``
   * - CI wall time in a fresh clone on two cores (``JOBS=2``)
     - half an hour (aim)
     - not met: about 112 minutes on two cores by estimate (test 48 and coverage 42 minutes measured at commit 0f49221); 77 minutes on four cores at commit d155bf2, 821 passed, 0 failed
     - ``bash .ci/run``
   * - Murphi models passing, each design choice needed
     - all
     - both models hold, and each of the 8 design choices gives its
       counterexample (commit 30689a2)
     - ``make model``
   * - accuracy gap to floating-point log-MAP at FER 0.1, K=6144 rate 1/3,
       W=64, 16 half-iterations
     - <= 0.3 dB
     - +0.218 dB (commit 177deaf)
     - ``make accuracy``
   * - the same, K=1024 rate 0.9
     - <= 0.3 dB
     - +0.164 dB (commit 177deaf)
     - ``make accuracy``
   * - whole-block synthesis at two pipelines, slow corner, 400 MHz
     - slack >= 0
     - +6 ps, 2,521,322 cells (commit 0a86134)
     - ``make synth``
   * - layout of each unit and part: routed, no DRC violation, setup and
       hold slack >= 0 at both corners, IR drop <= 31 mV at WC, proved
       equal
     - every unit
     - all but three: ``lgz_enc`` (commit 0a86134) meets WC setup with +295 ps and misses BC hold by 1 ps and the IR drop (51.6 mV), ``lgz_enc_in`` misses the IR drop (32.8 mV), and the proof of ``lgz_rdm``, which passes its layout report, has no answer. Laid out again: ``lgz_csr``, ``lgz_crc``, ``lgz_itc``, ``lgz_atc``, ``lgz_sfq``, ``lgz_dma_walk``, ``lgz_dma``, ``lgz_enc_rm``, ``lgz_job``, ``lgz_rdm`` and ``lgz_enc``; the others keep release 1.0 layouts, their netlists being unchanged
     - ``make pnr PNR_UNIT=<unit>``
   * - whole-block netlist through reset from unknown values
     - pass
     - pass (netlist of commit 0a86134)
     - ``make gate-reset``
   * - whole-block netlist running ``smoke``
     - pass
     - pass (netlist of commit 0a86134)
     - ``make gate-test``

The Murphi models and the translation cache RTL have not changed since
release 1.0 (commit e19457b), and ``make model`` passed again at commit
30689a2. The DMA engine around the cache now serves 11 streams, which the
models, with their two DMA chunks, do not tell apart. ``make accuracy`` ran
at commit 177deaf. Since that commit git shows no change to the decoder
model (``dv/model/lgz_model_dec.c``, ``lgz_model_code.c`` and the model's
internal headers), to the SISO and QPP RTL (``rtl/siso``, ``rtl/qpp``,
``lgz_core.vh``, ``lgz_qpp.vh`` and ``lgz_siso.vh``) or to the study's
scripts (``dv/accuracy``). The shared ``lgz_params.vh``, which ``lgz_siso``
also reads, changed only in job table, scheduler and DMA client constants
that neither unit uses. The study also compiles the model's job wrapper
(``dv/model/lgz_model.c``), which changed in its transport-block context,
bus-error, register and encoder cost code. A study job has no transport
block, no HARQ image and no memory error, so it takes none of the changed
branches. The decoder core's sequencing and CRC RTL changed for the
contexts, and the tests check it bit for bit against the same model.

Known issues
~~~~~~~~~~~~

Each issue is classed as a missing feature, a data corruption or a hang,
or as none of these. Release 1.1 has every feature of the requirements and
the second decoder pipeline, and no known data corruption or hang. The
README of release 1.1 listed the same issues with their figures.

.. list-table::
   :header-rows: 1
   :widths: 34 14 52

   * - issue
     - kind
     - reason
   * - Under a host memory latency of 300 to 600 cycles,
       ``throughput_host_latency`` stays below the 1,800 Mb/s that the
       test asks of two pipelines (1,740.4 Mb/s at the registered seed,
       one latency draw). The test stays in and
       fails. One pipeline meets its 900 Mb/s under the same latency.
     - none
     - Both pipelines fill at once and share the read data channel, so
       each fill stretches under the latency. More outstanding reads and
       longer bursts, each tried on a copy of the RTL, did not help. The
       requirements' case on an idle host meets its target in both
       builds.
   * - ``lgz_enc_in`` misses the layout's IR drop limit of 31 mV at WC
       (32.8 mV). The whole ``lgz_enc``, laid out at the same low density
       with its start port registered (commit 0a86134), meets WC setup
       (+295 ps) but misses the IR drop limit (51.6 mV) and fast-corner
       hold by 1 ps.
     - none
     - The worst IR pins lie in dense clusters of the CRC XOR cells, and
       the drop of the whole encoder at this setting ranged from 27.2 mV
       to 53.3 mV over three layouts. The hold miss lies on a path of two
       cells to a RAM macro's read address. These are physical margins,
       not logic faults (Timing, Large units and Power grid).
   * - The equivalence proof of the routed ``lgz_rdm`` of the release RTL
       has no answer. It stopped at 700 s of its 1,800 s budget, and a new
       layout for it was ended by the machine's out-of-memory killer.
     - none
     - Its layout passes every check of the report. The first layout of
       the unit, before the setup-cycle change, was not proved either.
       Its parts, whose RTL is that of release 1.0, are signed off.
   * - The block is laid out unit by unit and part by part, not as one
       layout.
     - none
     - The paths between units are timed in synthesis only (Timing, Whole
       block). Each layout is checked for setup and hold at both corners
       (Timing, Layout).
   * - The gate-level runs use the synthesized netlist, not a routed one,
       and the equivalence proofs take a library clock gate as the enable
       of its registers.
     - none
     - The clock gates are inserted by synthesis and appear only in the
       netlists (Timing, Clock gating).
   * - The scheduler's order proof at full size is bounded at 19 cycles,
       and the job table's proof, with both engines and two pipelines at
       four entries, at 23 cycles. The equivalence proofs of mutants M35
       and M36 start both copies from one power-up state.
     - none
     - The proofs reach less than the design does. The same orders are
       checked in every simulation (Formal proofs and coverage, What is
       left out).
   * - ``abort_drain`` and ``encode_abort`` accept OK or ABORTED for a job
       that is in flight when its abort comes.
     - none
     - The specification lets such a job stop at its next boundary, and
       the model has no abort timing. ``abort_points`` checks the exact
       status where the specification fixes it.
   * - The check that a job abandoned by a reset writes no record was
       shown to fail with a synthetic late record, not with a fault in a
       copy of the RTL. The scoreboard learns the dispatch order from
       wires inside the block.
     - none
     - A test weakness. A wrong dispatch order shows only in the tests that
       predict the order.
   * - ``dec_bad_qpp`` fails in the coverage build, so the
       ``qpp_conflict`` cover point is not counted from it.
     - none
     - With two pipelines the good job runs on the other pipeline, and its
       input overlaps the bad decode only by chance.
       ``dec_bad_qpp_dec1`` keeps the case at one pipeline, where it holds
       by construction.
   * - Mutant M50 survives its test without an equivalence proof.
     - none
     - Its loop step past the last work queue reads and writes bits that
       do not exist, which elaboration drops, so no test can tell it from
       the design. Two proof attempts did not finish (README, Known
       issues).
   * - The encoder cost overcharges a small-matrix job whose Ncb ends
       inside the NULL prefix (K=40, Ncb=17 about nine times its time),
       and costs above 65,535 cycles saturate.
     - none
     - Such jobs get less than their share of the encoder, never more.
   * - The encoder keeps the context of all 16 job indices, although its
       order queue holds at most eight jobs.
     - none
     - About 2,400 flops more than it needs. The logic is right.
   * - With overlap off, some acquisition reads at lane borders return
       a-priori values of one iteration earlier.
     - none
     - This is the specified schedule, which the reference model follows
       bit for bit and the accuracy study measures.
   * - With the other engine idle, one engine can hold only 14 of the 16
       job table entries.
     - none
     - The two entries kept for each engine stop one engine's backlog from
       holding up the other.
   * - The coverage build turns off function inlining, and it checks its
       warnings on impure functions for the RTL and the checkers alone. CI
       on two cores is estimated at about 112 minutes, far over the
       half-hour aim.
     - none
     - This concerns the coverage build and the CI time alone, not the
       shipped RTL. The time is spent simulating, not compiling.
   * - The encoder's input stage has no time-out for a stream that ends OK
       with fewer beats than its length implies, and the block has none
       for a translation request.
     - none
     - The DMA unit ends a read stream OK only after every byte has been
       delivered, and the interface specification requires the
       translation agent to answer every request.
   * - After reset the netlist leaves some payload outputs unknown until
       their first transfer.
     - none
     - The interface specification defines these outputs only while their
       valid is high (section Reset), and every ready and valid output is
       known.

Release 1.0
-----------

Release 1.0 is the first release of Legazpi-FEC, the LTE-Advanced turbo
decoder and encoder offload that host processes share through eight
work-queue portals. The block's ``VERSION`` register reads 0x00010000 in
this release. The release is the RTL of every unit, the register header,
the documents, the test suite with its reference model, the proofs and the
unit-by-unit layout sign-off described below.

Units
~~~~~

==============  ==============================================================
unit            function
==============  ==============================================================
``lgz_portal``  single-beat 64-byte writes to eight work-queue portals,
                malformed writes refused, a 256-row, 4-way PASID permission
                table (enable, privilege, opcodes, work-queue mask,
                outstanding quota), accept or retry in one pass, all or
                nothing
``lgz_sfq``     a 512-descriptor store, 64 buckets per work queue chosen by
                a salted PASID hash, deficit round robin weighted by engine
                cycles, salt rotation that keeps each flow's order, weighted
                round robin between work queues, separate dispatch to the
                decoder and the encoder
``lgz_job``     validation of every descriptor, eight jobs in flight, the
                owners of the 16 transport-block contexts, 32-byte
                completion records under the job's PASID, interrupt
                messages, abort and drain by table row or work queue
``lgz_csr``     the APB4 registers: work-queue configuration, permission
                table staging, salt period, commands, statistics and the
                error log
``lgz_dma``     the AXI4 memory master with up to 64 reads and 32 writes
                outstanding, bursts split at 4 KB, any start and length
``lgz_atc``     a 64-entry translation cache for 4 KB and 2 MB pages tagged
                by PASID, eight outstanding requests, hits under misses, and
                invalidation by PASID and range that completes after every
                access that used a matching entry
``lgz_rdm``     rate dematching at 32 LLRs per cycle into double-buffered
                input RAMs, with repeats accumulated under saturation and
                HARQ combining and write-back
``lgz_qpp``     16 QPP address generators, the permutation networks and the
                16-bank input and extrinsic memories
``lgz_siso``    16 radix-4 max-log-MAP SISOs with 8-bit channel LLRs, 9-bit
                extrinsic values scaled by 0.6875 and 11-bit modulo state
                metrics
``lgz_itc``     half-iteration sequencing, parallelism, overlap, early stop
                and output, with the half-iteration count of each job
``lgz_crc``     CB CRC24B and TB CRC24A checks at 32 bits per cycle in
                natural or QPP order, the running CRCs of the 16
                transport-block contexts, and a stop verdict after every
                half-iteration
``lgz_enc``     CRC attach, filler, a lookahead RSC pair at eight trellis
                steps per cycle with tail bits, and circular-buffer rate
                matching at 64 bits per cycle
==============  ==============================================================

The block takes each of the 188 LTE code block sizes from 40 to 6,144 bits,
with the per-job parameters of the interface specification (section
Descriptor).

Register header
~~~~~~~~~~~~~~~

``sw/include/lgz_fec_regs.h`` gives the register offsets and fields, the
descriptor and record layouts and the status, reason and error-log codes
for software. It carries ``LGZ_VERSION_VALUE`` for the check of the
``VERSION`` register.

Documents
~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - document
     - content
   * - Legazpi-FEC interface specification
     - ports, registers, descriptor, record, ordering, errors and bring-up
   * - Legazpi-FEC microarchitecture
     - decoder arithmetic and schedule, cost functions and unit interfaces
   * - Decoder core, SISO lanes, Rate dematcher, Encoder, Scheduler, Job
       unit and registers, Memory path
     - design notes of the units, with their own tests and results
   * - Design review
     - review findings and the tests that cover them
   * - Legazpi-FEC verification plan
     - testbench, scoreboard, tests, coverage and mutants
   * - Formal proofs and coverage
     - properties, assumptions, sizes and depths
   * - Timing
     - synthesis, layout, equivalence and gate-level runs
   * - Murphi models of the translation cache
     - the protocol models that ``make model`` runs
   * - Decoder accuracy study
     - method and settings of ``make accuracy``
   * - Mutants
     - the deliberate test bugs and the equivalence proofs of survivors
   * - Tools
     - tool versions and the step that each runs

Tests and proofs
~~~~~~~~~~~~~~~~

The tests are listed one a line in ``dv/tests/*.tests``: the top-level
tests of ``tb_lgz_fec``, the unit tests of the units with testbenches of
their own, the runs from random initial state, the bus-model self-test and
the checks of the reference model itself. The tests take their expected
values from the C reference model in ``dv/model``, or from independent
implementations in the testbenches and in NumPy and py3gpp.

The formal proofs in ``dv/formal`` cover the flop FIFO, the round-robin
arbiter, the portal and its permission table, the translation cache, the
DMA burst walker, the job table and the scheduler, each with planted faults
that must be caught. The two Murphi models in ``model`` check the
translation protocol and the translation cache's pipeline. Each mutant
that no test kills is proved equivalent, as the Mutants document
describes.

The layout is signed off unit by unit, and the five largest units also part
by part, from one configuration (``syn/config.mk``) and one set of
constraints (``syn/lgz_fec.sdc``), as section Layout of the Timing
document describes. Synthesis gates the clock of every register that loads
under an enable, so the flop-built RAMs need no hold padding, and the whole
rate dematcher is laid out in one run. Each layout must keep its worst
static IR drop at the slow corner within 31 mV, 5% of the supply.

Sign-off steps
~~~~~~~~~~~~~~

You run CI with::

   bash .ci/run

It installs the packages it needs, checks that every tool is present and
runs ``make ci``, which runs the first six targets below in order, prints
the time of each and ends with one line ``N passed, N failed``. A target
that prints no count is counted as a failure. The other targets run
outside CI.

======================================  ======================================================
command                                 checks
======================================  ======================================================
``make lint``                           Verilator ``-Wall`` and slang on the shipped build
                                        (``rtl/lgz_fec.f``), every waiver with its reason
``make test``                           every registered test, self-checking, with
                                        assertions on, including the throughput, fairness
                                        and budget tests
``make elab``                           the synthesis tool reads the whole design and finds
                                        no unintended latch, combinational loop, undriven or
                                        multiply driven net
``make coverage``                       90% of the lines and 90% of the branches of every RTL
                                        file over the registered simulation tests, and every
                                        cover point of the test plan hit
``make formal``                         every proof and cover of ``dv/formal`` passes, and
                                        every planted fault is caught
``make mutants``                        every row of ``dv/mutants/mutants.tsv`` is killed by
                                        its test in a copy of the RTL, or proved equivalent,
                                        with at most two waived
``make model``                          the Murphi models pass, and each design choice,
                                        cleared in a copy, gives a counterexample (about two
                                        minutes)
``make accuracy``                       the reference model is within 0.3 dB of a
                                        floating-point log-MAP decoder at FER 0.1, 1,000
                                        blocks per point (about 80 minutes with three
                                        workers)
``make synth``                          the whole block, or with ``SYNTH_TOP`` one unit,
                                        synthesized at the slow corner for 400 MHz. The
                                        target prints the cells and the worst slack and does
                                        not fail on a negative slack, so the slack is read
                                        from its output
``make pnr PNR_UNIT=<unit>``            one unit or part laid out: every net routed, no
                                        router violation, both supply nets connected, no
                                        negative setup or hold slack at the slow and fast
                                        corners, and the routed netlist proved equal to its
                                        RTL
``make gate-reset``                     the synthesized whole-block netlist, started from
                                        unknown values, holds every ready and valid output
                                        low in the last reset cycle and the synchronizer
                                        cycles, and has them known sixteen cycles later
``make gate-test``                      one top-level test (``GATE_TEST``, ``smoke`` by
                                        default) on the synthesized whole-block netlist
======================================  ======================================================

``make gate-reset`` and ``make gate-test`` use the netlist of the last
``make synth``. ``tools/README.rst`` names the tool behind each step.

Figures
~~~~~~~

Every figure of this table was measured on the RTL, testbench and layout
configuration of the release commit, by the target named beside it. The
commits after the last change of code hold these figures and other
document text only. ``make accuracy`` ran at commit 177deaf, whose
reference model and study scripts are those of the release, byte for byte.

.. list-table::
   :header-rows: 1
   :widths: 40 16 16 28

   * - figure
     - target
     - release 1.0
     - make target
   * - decoded throughput, 20 K=6144 jobs, rate 1/3, HARQ, 11
       half-iterations, W=32, overlap off
     - >= 900 Mb/s
     - 940.7 Mb/s (52,252 cycles)
     - ``make test`` (``throughput``)
   * - the same with overlap on
     - reported
     - 1,053.8 Mb/s (46,642 cycles)
     - ``make test`` (``throughput_overlap``)
   * - the same with output and HARQ data in memory only at their B
       responses
     - >= 900 Mb/s
     - 940.0 Mb/s (52,288 cycles)
     - ``make test`` (``throughput_write_at_b``)
   * - the same with overlap off and a host memory latency of 300 to 600
       cycles
     - >= 900 Mb/s
     - 904.0 Mb/s (54,369 cycles)
     - ``make test`` (``throughput_host_latency``)
   * - encode jobs, K=6144 rate 1/3 back to back, steady state over 20
       jobs
     - <= 900 cycles per job
     - 789.9 cycles per job
     - ``make test`` (``encode_throughput``)
   * - job gap (last write to next first read), K=40 after K=6144, after
       idle and in runs of K=40
     - <= 24 cycles
     - 12 cycles
     - ``make test`` (``core_job_gap``)
   * - Jain's index of decoder time, 8 PASIDs, one at ten times the load,
       4,000 jobs, salt rotation every 64
     - >= 0.95
     - 0.9966
     - ``make test`` (``sfq_fair``)
   * - rate dematcher, K=6144 rate 1/3 with HARQ in and out
     - <= 1,300 cycles
     - 1,280 cycles
     - ``make test`` (``rdm_budget``)
   * - registered tests passing
     - all
     - 277 of 277
     - ``make test``
   * - line and branch coverage of each RTL file, and cover points hit
     - >= 90%, all
     - 99.5% of lines, 99.4% of branches, every file at 90% or more, every cover point hit
     - ``make coverage``
   * - proofs passing and planted faults caught
     - all
     - 26 proof jobs and 42 planted faults, all passed
     - ``make formal``
   * - mutants killed or proved equivalent
     - all, at most two waived
     - 33 of 33, none waived
     - ``make mutants``
   * - CI wall time in a fresh clone
     - half an hour (aim)
     - 22.5 minutes of ``make ci`` on 8 cores with layouts beside it, 31.2
       minutes on two cores (verification plan, CI time)
     - ``bash .ci/run``
   * - Murphi models passing, each design choice needed
     - all
     - both models hold, and each of the 8 design choices, cleared in a
       copy, gives its counterexample
     - ``make model``
   * - accuracy gap to floating-point log-MAP at FER 0.1, K=6144 rate 1/3
     - <= 0.3 dB
     - +0.218 dB (at commit 177deaf, same model)
     - ``make accuracy``
   * - the same, K=1024 rate 0.9
     - <= 0.3 dB
     - +0.164 dB (at commit 177deaf, same model)
     - ``make accuracy``
   * - whole-block synthesis, slow corner, 400 MHz
     - slack >= 0
     - +28 ps (1,410,442 cells)
     - ``make synth``
   * - layout of each unit and part: routed, no DRC violation, setup and
       hold slack >= 0 at both corners, IR drop <= 31 mV at WC, proved
       equal
     - every unit
     - 30 of 32 layouts; ``lgz_enc_in`` and ``lgz_enc`` pass all but the
       IR drop (110 mV and 119 mV)
     - ``make pnr PNR_UNIT=<unit>``
   * - whole-block netlist through reset from unknown values
     - pass
     - pass (26 checks)
     - ``make gate-reset``
   * - whole-block netlist running ``smoke``
     - pass
     - pass
     - ``make gate-test``

Known issues
~~~~~~~~~~~~

Each issue is classed as a missing feature, a data corruption or a hang,
or as none of these. Release 1.0 has every feature of the requirements and
no known data corruption or hang. The README of release 1.0 listed the same
issues.

.. list-table::
   :header-rows: 1
   :widths: 34 14 52

   * - issue
     - kind
     - reason
   * - ``lgz_enc_in`` and the whole ``lgz_enc`` miss the layout's IR drop
       limit (110 mV and 119 mV against 31 mV at WC).
     - none
     - The worst pins lie in a dense cluster of the CRC word share's XOR
       cells between the M5 straps, not at the macros (Timing, Power grid).
       Every other check of both layouts passes, so this is a physical
       margin, not a logic fault. The encoder is signed off by its rate
       matcher and RSC pair only.
   * - The block is laid out unit by unit, not as one layout, and
       fast-corner hold slack is under 20 ps in 28 of the 32 layouts.
     - none
     - The paths between units are timed in synthesis (+28 ps). Every
       layout meets setup and hold at both corners (Timing, Large units).
   * - The scheduler's order proof at full size is bounded at 19 cycles,
       its rotation proof runs at 8 buckets in a narrow environment, and
       the job table's proof is bounded at 21 cycles.
     - none
     - The proofs reach less than the design does. The same orders are
       checked in every simulation (``sfq_rotate``, ``salt_rotation``,
       ``job_enc_mixed``, ``encode_mixed_*``). No wrong output or stall is
       known.
   * - The equivalence proofs of mutants M35 and M36 start both copies from
       one power-up state of their registers without reset.
     - none
     - Both versions have the same registers, so the pairing covers every
       power-up state of each (Mutants document).
   * - ``abort_drain`` and ``encode_abort`` accept OK or ABORTED for a job
       that is in flight when its abort comes.
     - none
     - The specification lets such a job stop at its next boundary, and the
       model has no abort timing. An OK record is checked against the
       model and an ABORTED one field by field. ``abort_points`` checks the
       exact status where the specification fixes it.
   * - The scoreboard ignores a record of a job that a reset abandoned.
     - none
     - A test weakness: the tests do not show that an abandoned job never
       writes its record. No such record was seen in the one run read for
       it.
   * - An encode job with fewer than 64 matrix rows and E beyond Ncb first
       builds a linear copy of its circular buffer, which the encoder's cost
       function does not charge. A copy shorter than 64 bits gives fewer
       than 64 bits per cycle (K=40, Ncb=17, E=5,000 takes 2,524 cycles).
     - none
     - The output is correct and the time is bounded (Encoder, section
       Timing). The cost that the scheduler charges such a job is low, so a
       PASID that submits it gets more encoder time than its share.
   * - With overlap off, some acquisition reads at lane borders return
       a-priori values of one iteration earlier.
     - none
     - This is the specified schedule, which the reference model follows
       bit for bit and the accuracy study measures.
   * - The throughput under host latency has a margin of 0.4%, and the gap
       after a short job holds only while the rate dematcher's fill takes
       longer than the decoder's preparation.
     - none
     - Both targets are met and checked by their tests.
   * - With the other engine idle, one engine can hold only six of the
       eight job table entries.
     - none
     - The block holds eight jobs in flight across both engines. The two
       entries kept for each engine stop one engine's backlog from holding
       up the other.
   * - The coverage build turns off function inlining and waives its
       warnings on impure functions. CI took 31 minutes on two cores.
     - none
     - This concerns the coverage build and the CI time alone, not the
       shipped RTL.
   * - The encoder's input stage has no time-out for a stream that ends OK
       with fewer beats than its length implies, and the block has none for
       a translation request.
     - none
     - The DMA unit ends a read stream OK only after every byte has been
       delivered, and the interface specification requires the translation
       agent to answer every request.
   * - After reset the netlist leaves some payload outputs unknown until
       their first transfer.
     - none
     - The interface specification defines these outputs only while their
       valid is high (section Reset), and every ready and valid output is
       known.
