Formal proofs and coverage
==========================

The formal proofs cover what simulation reaches least often: the order and
counts of the flop FIFO, the waiting bound of the round-robin arbiter, the
all-or-nothing commit of the portal, the eviction and invalidation rules of
the translation cache, the per-flow order of the scheduler over its first
dispatches and, at a reduced size, across a salt rotation, the per-flow
record order of the job table with one record per job, its start order over
two decoder pipelines, the wait of a last CB behind the earlier CBs of its
context and of a HARQ job behind the earlier jobs on its image, its page
waits and page request pools, the HARQ wait masks, the progress bound of the
DMA burst walker under an environment that may stall, the walker's wait for
a page request, and the tag and allocation rules of the page request unit.
Each proof reads the unchanged RTL into a harness in ``dv/formal`` that
drives every input freely, constrains the environment with a few stated
assumptions and checks immediate assertions. SymbiYosys runs the harnesses
with three engines: ``abc pdr`` for unbounded proofs, ``abc bmc3`` for the
bounded checks of the scheduler and the HARQ wait unit, and ``smtbmc`` for
k-induction, the other bounded checks and cover traces. ``smtbmc`` uses
Yices, except for the induction of the whole portal and the job table's
bounded check, cover and planted faults, which use Bitwuzla.

Running the proofs
------------------

You run every proof and every planted fault with ``make formal``. The target
prints one line per job as it finishes, then a count, and fails if any job
fails. ``FORMAL_JOBS`` sets how many jobs run at once (3 by default, or
``JOBS`` if that is fewer). Work folders go to ``build/formal``. A job counts
as passed only if the solver returns PASS. A counterexample, an undecided
induction (UNKNOWN), an error or a time-out is a failure. A job's time-out
is 40 minutes of wall time, and it ends the job's solvers with the job. ``make ci`` runs the
target.

Each harness also carries cover statements, which ``make formal`` runs as
their own jobs. They show that the assumptions leave the interesting cases
reachable, for example a full FIFO whose head is the tracked word.

Properties
----------

A harness that needs one row, entry or requester of many takes its index from
an input in the first cycle and holds it. The solver can choose any index, so
the property holds for all of them.

====================  =========================  =============================================
unit                  property                   statement
====================  =========================  =============================================
``lgz_fifo``          a_no_overflow              ``in_ready`` is low at ``count`` = DEPTH, and
                                                 ``count`` never exceeds DEPTH
``lgz_fifo``          a_no_underflow             ``out_valid`` is high exactly when ``count``
                                                 is not zero
``lgz_fifo``          a_count                    ``count`` equals accepted minus taken words
``lgz_fifo``          a_order                    a chosen accepted word reaches the head after
                                                 exactly the words ahead of it, unchanged
``lgz_rr_arb``        a_onehot                   at most one grant
``lgz_rr_arb``        a_subset                   no grant without its request
``lgz_rr_arb``        a_live                     some grant while any request is high
``lgz_rr_arb``        a_fair                     a request held high sees fewer than N taken
                                                 grants of others before its own is taken
``lgz_portal``        a_retry_keeps              a write that is not accepted changes no row
                                                 count, no slot count and no queue depth
``lgz_portal``        a_commit_all               an accepted write raises its row count, the
                                                 slot count and its queue depth by one each
``lgz_portal``        a_row_count                a row count equals accepts minus retirements
                                                 of that row, so it never underflows
``lgz_portal``        a_slot_count               the slot count equals accepts minus
                                                 dequeues and stays at or below 512
``lgz_portal``        a_wq_count                 each queue depth equals its accepts minus
                                                 its dequeues
``lgz_portal``        a_slot_sum                 the slot count equals the sum of the eight
                                                 queue depths
``lgz_portal``        a_accept_only              ``enq_valid`` and ``ev_accept`` agree
``lgz_portal_table``  a_row_count                as for the portal, with accept and
                                                 retirement driven freely
``lgz_portal_table``  a_busy_kept                a table write never changes the valid bit
                                                 or PASID of a row with jobs outstanding
``lgz_atc``           a_victim_idle              an install never replaces an entry that has
                                                 bursts in flight or is counted in stage 2
``lgz_atc``           a_inv_drained              no invalidation completion is raised while a
                                                 burst that hit an entry matched by that
                                                 invalidation has not retired, whether the
                                                 entry was visible or hidden by a newer
                                                 install
``lgz_atc``           a_one_visible              no other visible entry of the same PASID
                                                 and privilege overlaps a visible entry's
                                                 span
``lgz_atc``           a_force_no_use             a forced lookup is never counted as a hit
``lgz_atc``           a_inuse_count              an entry's in-use count equals its HIT
                                                 answers minus its retirements
``lgz_atc``           a_pending_step             while an invalidation is pending, its unit
                                                 waits for the drain or completes
``lgz_atc``           a_pending_held             while an invalidation is pending, an entry
                                                 with bursts in flight is valid, matched
                                                 and hidden
``lgz_atc``           a_cpl_state                ``inv_cpl_valid`` is high exactly in the
                                                 completion state
``lgz_atc``           a_cpl_drained              no entry is valid and matched in the
                                                 completion state
``lgz_atc``           a_matched_hidden           a matched entry is never visible
``lgz_atc``           a_free_unused              an invalid entry has no bursts in flight
``lgz_atc``           a_visible_valid            a visible entry is valid
``lgz_atc``           a_stage2_entry             stage 2 marks an entry exactly when the
                                                 lookup hit it
``lgz_dma_walk``      a_burst_bound              a busy walk spends fewer than five cycles
                                                 of its own after its start, its last
                                                 burst, or the last answer that made it
                                                 wait or ask again (WAIT, RETRY, FAULT,
                                                 a wake-up or a page response)
``lgz_dma_walk``      a_burst_size               no burst carries zero bytes
``lgz_dma_walk``      a_block_fill               every burst but the last ends at a 512-byte
                                                 boundary
``lgz_dma_walk``      a_last_rest                the last burst carries exactly the bytes
                                                 left
``lgz_dma_walk``      a_reserve_held             a lookup, a burst and a release come only
                                                 with the reservation held, and no second
                                                 reservation is taken
``lgz_dma_walk``      a_burst_hit                a burst follows a HIT answer and carries
                                                 that answer's page and entry
``lgz_dma_walk``      a_burst_held               a burst that is not taken stays offered,
                                                 unchanged
``lgz_dma_walk``      a_wait_no_count            while it waits for a page request or its
                                                 response, the walk holds no lookup, no
                                                 HIT and no burst
``lgz_dma_walk``      a_wait_flag                ``pr_wait`` is high during that wait
``lgz_dma_walk``      a_req_alloc                ``pr_req`` is raised only in the wait for
                                                 a page request slot
``lgz_dma_walk``      a_page_granted             the walk waits for a response only to a
                                                 granted request
``lgz_dma_walk``      a_no_block_wait            only a walk of a blocking stream waits
                                                 for a page
``lgz_dma_page``      a_grant_one                at most one grant in a cycle
``lgz_dma_page``      a_grant_asked              no grant without its stream's request
``lgz_dma_page``      a_grant_below              a grant comes only while fewer requests
                                                 than ``cfg_pr_alloc`` are granted and
                                                 unanswered
``lgz_dma_page``      a_tag_regrant              a tag is never granted again before its
                                                 response
``lgz_dma_page``      a_tag_once                 a tag is sent once per grant
``lgz_dma_page``      a_sent_granted             only granted tags are sent
``lgz_dma_page``      a_rsp_routed               a response reaches exactly the stream of
                                                 its tag when that tag was sent, and a
                                                 stray response reaches none
``lgz_dma_page``      a_port_held                a request that is not taken stays offered
                                                 with its tag
``lgz_dma_page``      a_port_tag                 every request carries the tag of one of
                                                 the six streams
``lgz_dma_page``      a_count                    the unit's request count equals grants
                                                 minus answers
``lgz_dma_page``      a_quiet_start              no request and no response ready in the
                                                 first cycle after reset
``lgz_dma_page``      a_outstanding              with a fixed ``cfg_pr_alloc``, no more
                                                 requests than it are sent and unanswered
                                                 (fixed task only)
``lgz_job``           a_record_per_job           the records of each flow never outnumber
                                                 its accepted jobs
``lgz_job``           a_record_order             the n-th record of each flow (row and work
                                                 queue, on either engine) is that of its
                                                 n-th accepted job
``lgz_job``           a_record_first             every record's data beat follows its own
                                                 command
``lgz_job``           a_record_fields            a chosen job's record command and record
                                                 carry its address and PASID
``lgz_job``           a_record_done              a chosen job is recorded only after every
                                                 engine that took it has ended it
``lgz_job``           a_retire_after_record      retirements never outnumber records
``lgz_job``           a_retire_order             the retirement after a chosen job's record
                                                 names that job's row
``lgz_job``           a_rdm_one_start            no two rate dematcher starts are taken in
                                                 one cycle
``lgz_job``           a_dec_fill_order           each core starts only jobs filled on its
                                                 own pipeline, in dispatch order
``lgz_job``           a_ctx_read_order           a last CB starts its decode only when no
                                                 earlier CB of its context is filling,
                                                 filled and waiting, or decoding
``lgz_job``           a_start_ctx_clear          a last CB that is not also a first CB
                                                 goes to a rate dematcher only when every
                                                 earlier CB of its context has ended
``lgz_job``           a_start_image_clear        a job with harq_in or harq_out goes to a
                                                 rate dematcher only when every earlier
                                                 job of its PASID whose image overlaps its
                                                 own has finished with the image
``lgz_job``           a_no_assign_in_page_wait   no job goes to a pipeline whose rate
                                                 dematcher or core reports a page wait
``lgz_job``           a_no_encode_in_page_wait   no encode job starts while the encoder
                                                 reports a page wait
``lgz_job``           a_pipe_choice              a fill goes to a pipeline whose work
                                                 ahead exceeds that of no other open
                                                 pipeline by more than 2 cycles, and that
                                                 of no other eligible pipeline by more
                                                 than 1,026 cycles. A pipeline is
                                                 eligible while it neither waits for a
                                                 page nor holds an unfinished
                                                 ``block_on_fault`` job, and open while it
                                                 is eligible, its rate dematcher is ready
                                                 and one of its input buffers is free
``lgz_job``           a_pipe_no_hold             a fill is issued in every cycle in which
                                                 a decode job could start and an open
                                                 pipeline has at most 1,022 cycles more
                                                 work ahead than the least eligible one,
                                                 unless a lighter eligible pipeline that
                                                 is not open has a fresh rate dematcher
``lgz_job``           a_pool_dec_bound,          an engine's count of entries of
                      a_pool_enc_bound           ``pr_enable`` work queues rises only
                                                 while it is below ``PR_POOL``, or after a
                                                 change of ``PR_POOL`` or ``pr_enable``
                                                 that the engine's next dispatch has not
                                                 yet followed
``lgz_job_wait``      a_join_mask                the HARQ mask of each joining entry names
                                                 exactly the other HARQ entries that are
                                                 live, of the same PASID, and whose image
                                                 meets its own on the address circle
``lgz_job_wait``      a_join_clear               ``harq_clear`` of that entry in the next
                                                 cycle is low exactly when the mask names a
                                                 live entry
``lgz_sfq``           a_flow_dec,                a chosen flow's jobs leave on either
                      a_flow_enc                 engine in arrival order, each once, and
                                                 only after they arrived
``lgz_sfq``           a_one_engine               a job of the flow never leaves on both
                                                 engines in one cycle
``lgz_sfq``           a_stored                   the jobs held, arrivals minus dispatches
                                                 at the ports, never exceed the slots
``lgz_sfq``           a_none_lost                with every bucket empty and no update under
                                                 way, the scheduler holds no job (rotation
                                                 proof only)
``lgz_sfq``           a_pick_dec,                no work queue is chosen for an engine
                      a_pick_enc                 while the other engine's output register
                                                 holds one of its jobs
``lgz_sfq``           a_hold_limit               a decode job is dispatched only for a flow
                                                 below its limit of held decode jobs
``lgz_sfq``           a_turn_open,               a decoder search takes no bucket at its
                      a_turn_found               limit, and a search that finds no bucket
                                                 returns to the choice of a work queue
``lgz_sfq``           a_ret_room                 the retirement queue never overflows
====================  =========================  =============================================

A cycle of the walker is its own unless it waits for an answer that its
environment has not given yet: a reservation, a lookup grant, the result of a
granted lookup, the wake-up of the slot of a WAIT answer, the burst
channel's ready, the grant of a page request, or its response. The bound
therefore holds however long the environment stalls. With every answer at
once, a walk offers its first burst in its fifth cycle.

The job table harness runs the unit with two decoder pipelines and a table of
four entries (``DEC_NUM`` 2, ``ENTRY_NUM`` 4), so each engine holds at most
two jobs. It numbers the jobs of each flow in the low four bits of their tag,
names the flow (row bit 0 and work queue bit 0) in bits 4 and 5 and the
engine in bit 6, and numbers every job in bits 8 to 10. Both engines take
jobs of the same flows, as after a rebinding of a work queue. The unit never reads the tag (no check
covers it) and only copies it into the record, so the numbering restricts no
behaviour of the unit and names the job of every record. The harness finds a
chosen job on a start port by the same tag. It keeps, for every job number,
whether the job is filling, filled and waiting, or decoding, from the ports
and from its own copy of the abort target, and a filled job that an abort
hits counts as ended, as the interface specification says.

The bursts in flight of a cache entry are counted from the ports (a HIT answer
adds one, ``ret_rd_valid`` and ``ret_wr_valid`` each take one away), not from
the entry's own counter. The eight translation cache properties from
a_pending_step to a_stage2_entry are invariants that the induction needs, and
they are proved with the rest.

The same properties run in simulation as concurrent assertions of the bound
checkers where those exist: a_bound, a_full, a_empty, a_count and a_order of
the FIFO checkers, a_onehot, a_subset, a_live and a_fair of the arbiter
checkers, a_row_count, a_slot_count, a_wq_count and a_slot_sum of the portal
checkers, a_busy_kept of the permission table checker, and a_victim_idle,
a_no_underflow, a_inv_drained, a_port_drained, a_one_visible and
a_force_no_hit of the translation cache checkers. The simulation form of
a_one_visible compares each installed entry with every other entry in the
cycle after its install, which covers every visible entry because entries
become visible only there. The simulation forms follow every word, requester, row or entry
at once instead of a chosen one. a_port_drained counts the bursts of each
entry from the ports, as the proof does. Each of the five forms added last
(a_order, a_fair, a_slot_sum, a_busy_kept and a_port_drained) was seen to
fail in a unit test on a copy of the RTL carrying the planted fault of its
proof (``fifo_write_at_head`` in ``mem_align``, ``arb_keep_winner`` in
``mem_backpressure``, ``portal_queue_partial`` in ``portal_random``,
``table_rename_busy_row`` in ``portal_table`` and ``atc_complete_early`` in
``mem_inval_slow_write``).

The walker's properties run in simulation in ``lgz_dma_walk_chk`` (in
``dv/sva/lgz_dma_chk.sv``), which is bound to each of the seven walkers of the
memory path and counts the walker's own cycles from its ports as the harness
does. The job table's properties run in ``lgz_job_chk`` as a_record_order,
a_record_fields, a_record_first, a_record_done, a_ret_has_job, a_ret_order,
a_rdm_one_start, a_rdm_start_order, a_dec_fill_order, a_ctx_read_order,
a_rdm_pipe_choice and a_rdm_pipe_no_hold (a_pipe_choice and a_pipe_no_hold,
with the same count of work), which
follow every job by its table entry instead of a chosen one, and
a_ctx_event_order adds the order of the context events inside the unit. Both
checkers also check the assumptions of their proofs (a_result_granted and
a_wait_not_woken of the walker, a_rdm_done_order, a_dec_done_order,
a_enc_done_order and a_rec_done_after_data of the job unit), so every unit and
top-level test that binds them shows that the assumptions hold there. They held
in the 16 tests of the ``mem`` group and in the 35 tests of the ``job``
group. The top-level tests were run with the release 1.0 job checker, before
the job unit had two pipelines. a_burst_held and a_burst_bound were seen to
fail in simulation on copies of the RTL carrying the planted faults
``walk_drop_burst`` and ``walk_lose_install_wake`` (in ``mem_backpressure``).
a_record_order, a_dec_fill_order and a_record_done were seen to fail in
``job_order`` on copies carrying ``job_flow_ignored``, ``job_dec_any_pipe``
and ``job_record_not_ended``, a_ctx_read_order in ``job_ctx_pipes`` with
``job_ctx_no_wait``'s fault applied in the job unit instead (the last CB not
waiting for its context), a_ctx_event_order in ``job_ctx_pipes`` with context
events that do not wait for earlier ones, and a_rdm_start_order in
``job_assign`` with ``job_two_rdm_starts``. The forms of a_rdm_pipe_choice
and a_rdm_pipe_no_hold for the level of 1,024 cycles held in
``job_pipe_choice``, ``job_dec1_pipe_choice`` and ``job_pipe_clear`` and in
the top-level tests ``pipe_pick_idle``, ``pipe_pick_stream``,
``pipe_pick_two_long``, ``pipe_pick_page_wait``, ``pipe_pick_no_hold``,
``dec_bad_qpp`` and ``throughput_dual``. The other tests of the ``job``
group and the other top-level tests were not run with them.
a_rdm_pipe_no_hold was seen to fail in ``job_pipe_choice`` on a copy of the
RTL whose fill waits for the pipeline with the least work while that
pipeline is not open. The new form of a_rdm_pipe_choice was not seen to
fail in simulation then.

The form of a_rdm_pipe_no_hold with the fresh rate dematcher counts each
busy stretch in the checker itself, from ``rdm_start_ready``, and allows
the same 2 cycles of slack past 256 as the proof. It held with the present
RTL in ``job_pipe_choice``, ``job_dec1_pipe_choice`` and ``job_pipe_clear``
and in the top-level tests ``short_past_long``, ``pipe_pick_no_hold``,
``retry_no_state`` and ``random_mix_4``. The other tests were not run with
it. In ``job_pipe_choice`` it was seen to fail 116 times on a copy of the
RTL whose busy rate dematcher stays fresh, 116 times on a copy that holds
every fill for the lighter pipeline and 58 times on a copy whose pipeline 1
counts as too far at any excess, and a_rdm_pipe_choice failed once on a
copy whose pipeline 0 compares its work with its own.
a_rdm_one_start was not seen to fail in simulation.

The scheduler order properties have no concurrent form in the bound
checkers. The scheduler testbench checks the same order in simulation with
its scoreboard. a_none_lost has a concurrent form in the scheduler checker,
which was seen to fail in ``sfq_rotate`` on a copy of the RTL carrying the
planted fault ``sfq_drop_splice``. a_pick_dec and a_pick_enc have their
concurrent forms a_dec_after_enc and a_enc_after_dec in the scheduler
checker, and a_hold_limit and a_ret_room have ones of the same name, which
every scheduler test runs. a_turn_open and a_turn_found have no concurrent
form. The testbench's count of held decode jobs per flow checks their
outcome in simulation, and ``sfq_share_guard`` reaches a search that finds
no bucket. The ``sfq_enc_hold`` test checks that
the encoder has no limit.

Assumptions
-----------

Every harness starts in reset and may assert reset again at any cycle. The
other assumptions describe a well-behaved environment:

* The scheduler dequeues only from a non-empty work queue, and the decoder and
  encoder never dequeue from the same queue in one cycle.
* A retirement names a portal row that has an accepted job outstanding.
* In the permission table proof, an accept comes only with a lookup that hits
  an enabled row below its quota, as the portal's checks ensure.
* A translation completion names a request slot that has sent its request.
* A burst retires only from an entry that it hit, and fewer than 12 bursts of
  one entry are in flight.
* The burst walker starts only walks of at least one byte, as every client
  does. The translation cache answers each granted lookup once, one or more
  cycles after the grant (two at the top level), and never wakes a slot in the
  cycle in which it answers WAIT on that slot, because it answers RETRY when
  the slot is freed in that cycle. Reservations, lookup grants, the kind,
  page, entry and slot of each answer and its delay, wake-ups of any slot,
  the burst channel's ready and the stop input are free, and no delay is
  bounded. The page request unit grants only a page request that the walker
  raises and answers each grant once, one or more cycles later, with a free
  code. The grant, the answer's delay and the blocking bit of each walk are
  free.
* The page request harness runs the unit with one decoder pipeline, whose six
  streams each ask for a page of their own. ``cfg_pr_alloc`` stays between 1
  and 6, and may change in any cycle except in the fixed task, where it is
  constant after reset. The translation agent may answer any tag at any time,
  stray tags included, and takes requests whenever it likes.
* The job table's rate dematchers, cores and encoder end their started jobs
  in start order, as the microarchitecture specification requires of the
  rate dematcher and the encoder and the job checker checks for all five,
  and the memory path answers a record write only after its data beat. An
  engine may hold any number of jobs. Both dispatch ports, the abort, drain
  and release commands, engine readiness and results, buffer releases and
  the record and interrupt streams' readiness are free. Jobs come from rows
  0 and 1 and work queues 0 and 1, so that flows meet, and use transport-block
  contexts 0 and 1. The harness writes its own job numbers into the tags,
  which the unit never reads, and takes at most seven jobs after a reset, as
  many as its numbers can tell apart.
* The HARQ wait harness takes one image at a time and joins it at least
  three cycles later, with no other image taken in between, which
  ``lgz_job_wait_chk`` checks in simulation (a_range_one, a_join_settled).
  Depth 10 checks the join of a second job against the first at step 9.
  The bounded search with Yices or Bitwuzla had not finished step 9 after 15
  minutes, so the job uses abc bmc3.
* The scheduler sees a fixed configuration and a fixed PASID per row, except
  that any work queue may be bound to the other engine in any cycle, and the
  portal never enqueues into a full store. The job unit takes at most one
  job per cycle and retires the decode jobs it took in the order of its
  takes, whenever the environment chooses, giving back their work queue
  and row. At the proof's size a flow may hold one decode job, so the limit
  is reached within the depth, and the four flows hold at most four, which
  sets the retirement queue to four entries and the bucket counts to 3
  bits.
* The scheduler's rotation proof fixes the configuration (salt period 1, both
  work queues on the decoder, weight 1, quantum 4,000) and the rows' PASIDs
  (0x00011 and 0x00ABC), keeps both engines ready and asserts reset only at
  the start. It takes enqueues on work queue 0 only, in the first 16 cycles
  after reset, and while the scheduler holds at most two jobs, so that at
  most three are held at once.

Sizes and depths
----------------

=====================  ==========================  ===============================
job                    size                        result
=====================  ==========================  ===============================
``lgz_fifo``           DEPTH 2, 3 and 4, 4 bits    unbounded (pdr)
``lgz_fifo`` cover     the same                    cover, depth 12
``lgz_rr_arb``         N = 3, 4 and 8              unbounded (pdr)
``lgz_rr_arb`` cover   the same                    cover, depth 12
``lgz_portal``         full size                   k-induction, depth 2
``lgz_portal`` cover   the same                    cover, depth 8
``lgz_portal_table``   full size, 256 rows         k-induction, depth 3
``lgz_portal_table``   the same                    cover, depth 8
cover
``lgz_atc``            4 entries (2 groups of 2),  k-induction, depth 6
                       8 slots, 4-bit counts
``lgz_atc`` cover      the same                    cover, depth 24
``lgz_dma_walk``       full size                   unbounded (pdr)
``lgz_dma_walk``       the same                    cover, depth 24
cover
``lgz_dma_page``       one pipeline, 6 streams,    unbounded (pdr), free and
                       16 tags                     fixed ``cfg_pr_alloc``
``lgz_dma_page``       the same                    cover, depth 12
``lgz_job``            4 entries, 2 decoder        bounded, depth 23 (Bitwuzla),
                       pipelines and the encoder   start order, page waits and
                                                   pools
``lgz_job`` record     the same                    bounded, depth 23 (Bitwuzla),
                                                   record and retirement order
``lgz_job`` pipe       the same                    bounded, depth 23 (Bitwuzla),
                                                   a_pipe_choice and
                                                   a_pipe_no_hold
``lgz_job`` cover      the same                    cover, depth 23
``lgz_job_wait``       16 entries, 16 address      bounded, depth 10 (abc bmc3)
                       bits, wrapping at 2^16
``lgz_job_wait``       the same                    cover, depth 10
cover
``lgz_sfq``            2 work queues, 2 rows,      bounded, depth 19 (abc bmc3)
                       8 slots, 64 buckets, free
                       bucket, cost and turn end
``lgz_sfq`` cover      2 work queues, 2 rows,      cover, depth 34, reached at
                       8 slots, 64 buckets, one    step 32
                       scenario
``lgz_sfq`` rotation   2 work queues, 2 rows,      bounded, depth 34 (abc bmc3)
                       4 slots, 8 buckets, real
                       hash, cost and turn end
``lgz_sfq`` rotation   the same, one scenario      cover, depth 34, reached at
cover                                              step 32
=====================  ==========================  ===============================

The whole portal is proved at full size with its 256-row table. With Yices
the induction step returned no answer within 24 minutes (at depths 2 and 4),
so that job uses Bitwuzla, which proves it. The permission table also has a
proof of its own, which adds the busy-row rule.

The translation cache runs at a reduced size that its job file sets in its own
copy of the cache's include file. Its PASID, page and tag widths are the full
ones.

The scheduler runs at a reduced size that its job file sets in its own copies
of the block's and the scheduler's include files. The order proof keeps the
full 64 buckets per work queue, and the rotation tasks set 8 buckets through
the scheduler's ``BUCKET_NUM`` parameter, which gives two groups of four in
the bucket search, and 4 slots. Descriptors are cut to 128 bits,
which holds every field that the scheduler reads, and the job's number for
the proof sits in bits that it never reads. The job file maps the memories
to flops and replaces undefined values with free ones before the ``abc``
engines run, because they take no undefined value.

The order proof frees three signals inside the scheduler with cut points: the
bucket that the hash gives an arriving job, the job's cost and the test that
ends a bucket's turn for lack of deficit. Each takes any value in every cycle,
so the proof covers every bucket that any salt can give, whether or not a
rotation came between two jobs of a flow, and every cost and turn length. The
real hash, cost and deficit give a subset of these behaviours, so the order
holds for them too. A job can then be parked from its flow's second enqueue
on, which with the real hash happens only after the first rotation, at the
first dispatch. With the cut points, and with the model simplified at word
level before it is split into bits, the job reaches depth 19 in 92 to 116
seconds, where the job without cut points took about eight minutes to depth
16.

The scheduler's cover ``c_parked_dispatch`` shows a job of the watched flow
that was parked after a salt rotation leaving the scheduler. The harness
counts a job as parked after a rotation when the work queue's salt had left
its reset value by the time the job was parked. The cover's job drives one
scenario (``SFQ_COVER`` in the harness): salt period 1, both work queues on
the decoder, PASID 0x00011 in row 0, which moves from bucket 1 to bucket 38 of
work queue 0 at the first rotation, and three jobs of that row's flow in
cycles 1, 2 and 15. The first dispatch rotates the salt in cycle 14, the third
job is parked behind the second in cycle 18, the second leaves in cycle 21 and
splices the parked list, and the parked job reaches the decoder's output in
cycle 32. The cover starts from zeroed memories and checks only steps 31 to
34, which a cover may do because it only has to find one trace.

The rotation proof checks the same properties and a_none_lost at 8 buckets and
4 slots with the real hash, cost and deficit test, in a narrower environment
(see Assumptions), to depth 34. Its cover runs the scenario above within that
environment, where PASID 0x00011 moves from bucket 0 to bucket 4 at the first
rotation, checks steps 29 to 34 and reaches the parked job's dispatch at step
32, so the proof's depth includes it. Run by the script of ``make formal``
with the scheduler's jobs only, the proof took 3.7 minutes in one run and 5.2
in another (2.0 and 2.1 minutes of processor time) while the machine ran three
to four times as many jobs as it has cores, and its cover 5 to 8 seconds.
Without the limit of three jobs held, the same proof reached depth 31 in six
minutes, and with the free environment of the order proof it reached depth 20
in two minutes and gave no answer for the next frame in four more.

The job table proof, its cover and its planted faults use ``smtbmc`` with
Bitwuzla, after the job file maps the memories to flops. With the memories
left to the solver's arrays, Yices needed over a minute for the ninth step,
and writing one cover trace took several minutes. The cover and fault jobs
write only the witness file, because a waveform of this model took minutes
to write. Both engines can dispatch from the first cycle after reset, and
the validator takes a job every five or six cycles, so a job reaches its
rate dematcher start at about step 10 and the second decode job at about
step 16. The kept cover ``c_flow_passes`` reaches, at step 16, the record of
a job while an older job still waits for its record, which with per-flow
order is a job of another flow. The kept cover ``c_ctx_other_pipe`` reaches,
at step 22, the decode start of a last CB on pipeline 1 after the first CB
of its context was filled and decoded on pipeline 0, so depth 23 holds the
shortest case of the context wait across the pipelines. The cover job leaves
the assertions out.

For a_pipe_choice the harness keeps its own work count per input buffer.
It loads the count at the rate dematcher's start handshake with the decoder
cost that it computes from the descriptor by the cycle function of the
microarchitecture specification (section Cost functions), lowers it by one
in each cycle after the core's decode start of that buffer, and clears it
when the unit frees the buffer. The unit compares the pipelines' sums a
cycle ahead, so both properties allow the two countdown steps of that cycle.
a_pipe_choice lets the chosen pipeline hold up to 2 cycles more work than
an open pipeline and up to 1,026 more than an eligible one, and
a_pipe_no_hold asks for a fill only while an open pipeline is within 1,022
cycles of the least eligible work ahead. The harness takes the open
pipelines from ``rdm_start_ready`` and the unit's buffer flags
(``buf_busy``), and whether a fill could issue from the unit's ``rdm_go``,
``rdm_loading`` and ``work_stale`` with no start presented. Within
depth 23 no count reaches zero. The kept cover ``c_pipe_lighter`` reaches,
at step 15, a fill of pipeline 1 while pipeline 0 holds work and neither
waits for a page nor holds a ``block_on_fault`` job.

A rate dematcher is fresh while it is busy (``rdm_start_ready`` low) and
has been busy for fewer than 256 cycles of its present stretch. For
a_pipe_no_hold the harness counts each stretch itself from
``rdm_start_ready``, from 0 and up to 258, and treats the dematcher as fresh
while its count is below 258, so the check allows 2 cycles of slack past
the 256 of the unit. A fill is due only if every lighter eligible pipeline
that is not open has a dematcher that is not fresh, where lighter means
that the open pipeline's work ahead plus the 2 cycles of slack exceeds its
own. Note that within depth 23 no count reaches 256, so in the proof every
busy rate dematcher is fresh. A fill can then go to the heavier pipeline
only while the lighter one has both input buffers held and its rate
dematcher ready, which takes three earlier fills. A cover of that fill,
and one of any fill to the pipeline with more work ahead, were not reached
within depth 23, and a cover job of depth 32 with only these two covers,
run by hand, reached neither. Why was not established. With four entries
each engine holds at most two jobs, which may keep three held buffers out
of reach at any depth. The proof therefore never reaches the cases in
which the pipeline level or the age of a busy stretch lets a fill go to
the heavier pipeline, and those covers are not kept. The planted faults
that break the level (a fill held for the lighter pipeline as before the
level, a level compare of pipeline 0 with its own work, a compare of
pipeline 1 without the level) are therefore not in the proof's list. Each
fails ``job_pipe_choice`` in simulation, through a_rdm_pipe_no_hold and
a_rdm_pipe_choice (Simulation forms above). The proof keeps
a_pipe_choice and a_pipe_no_hold for the cases that it reaches, and
``job_lowest_open`` is still caught.

The release 1.0 proof ran the full eight-entry table with one pipeline to
depth 21. With two pipelines and the context order, a full 16-entry table
does not reach that depth in minutes, so the proof runs four entries, where
the reserve rule still leaves each engine two.

In one ``make formal`` run with three jobs at a time, while the machine ran
about twice as many processes as it has cores, the whole target took 447
seconds and its jobs 1,260 seconds together. The walker's unbounded proof took
113 seconds, the release 1.0 job table's proof 229 seconds, its cover 45
seconds and the eleven planted faults of the two units 49 seconds together.
The walker's earlier proof, with the environment that answered at once, took
36 seconds when run by hand. Run alone by the script of ``make formal``, two
jobs at a time while the machine ran about half again as many processes as
it has cores, the two-pipeline job table's proof took 377 and 470 seconds to
depth 23 in two runs, its cover 27 and 57 seconds, and its seven planted
faults 9 to 55 seconds each.

``dv/formal`` holds 33 proof jobs and 76 planted faults. The runs below
covered 29 proof jobs and 68 planted faults. They came before the HARQ wait
unit's proof and cover and before the faults ``atc_force_hits``,
``atc_install_beside``, ``atc_inval_skips_hidden``, ``job_pool_late`` and
``job_wait_linear``, and it ran a fault ``job_pool_ignored`` that
``job_pool_late`` has replaced. Run on their own afterwards, one job at a
time by the script of ``make formal`` while the machine ran several times as
many processes as it has cores, those five faults were each caught in 3 to
12 s, the HARQ wait unit's bounded check passed at depth 10 in 185 s and its
cover in 2 s. ``dv/formal/times.txt`` has no times for them. In the one
``make formal`` run with three jobs at a time, while the machine ran eight
to ten times as many processes as it has cores, 80 of the 83 jobs of that
time passed and three reached the 20-minute limit of a job: the job table's
bounded check, the scheduler's rotation proof and the portal's induction.
None of them had an answer against it. Each job got about an eighth of a
core then, and the rotation proof's solver had used 2.5 minutes of processor
time after 18 minutes, close to its whole time in earlier runs. Run again
one at a time with a limit of 90 minutes under the same load, the rotation
proof passed in 1,733 s, the portal's induction in 226 s and the job table's
bounded check in 1,083 s. The page request unit's proofs took 71 s (free
``cfg_pr_alloc``) and 132 s (fixed), its cover 11 s, and the walker's proof
511 s. The fourteen planted faults added for the page request unit and the
walker's page wait were run on their own, and each was caught in 5 to 12 s.
``dv/formal/times.txt`` holds the times of that run, of the three runs
again and of those fourteen faults.

With the pipeline choice by work ahead in place, ``run_formal.py --only
lgz_job`` ran the jobs of the job table and the HARQ wait unit again, three
at a time. The job table's bounded check passed at depth 23 in 736 s and
its cover in 48 s, the HARQ wait unit's bounded check in 136 s and its
cover in 2 s, and each of the 14 planted faults of the two units was caught
in 3 to 51 s, ``job_lowest_open`` in 23 s. ``dv/formal/times.txt`` was not
rewritten from this run.

With the level of 1,024 cycles in place, ``run_formal.py --only lgz_job``
ran the jobs of the job table and the HARQ wait unit again, three at a
time. The job table's cover passed in 67 s, the HARQ wait unit's bounded
check in 271 s and its cover in 4 s, and each of the 17 planted faults of
the two units was caught in 3 to 56 s. The four faults of the pipeline
choice were caught in 26 to 35 s. The job table's bounded check reached
the 40-minute limit of a job in that run, on step 22, the last of depth
23, at a load average of 20 to 37. Run again alone on the present RTL
(``run_formal.py --only lgz_job_bmc --no-faults --timeout 3600``), at a
similar load, it passed at depth 23 in about 47 minutes.
``dv/formal/times.txt`` was not rewritten from these runs.

With the rule of the fresh rate dematcher, the job table's bounded check
runs as three jobs of depth 23 on disjoint sets of its assertions, which
the job file picks by deleting the other assertions after ``prep``.
``lgz_job_bmc`` keeps the start order, page wait and pool properties,
``lgz_job_bmc_record`` the record and retirement order, and
``lgz_job_bmc_pipe`` a_pipe_choice and a_pipe_no_hold, so together they
check every property of the single job to the same depth. Run by
``run_formal.py --only lgz_job_bmc --no-faults``, two at a time, at a load
average of about 18, they passed in 218 s, 626 s and 102 s. A split in two
with the pipeline choice alone passed in 87 s and 1,235 s, so the record
order is the costly part. ``dv/formal/times.txt`` holds the three times of
the split in three, entered by hand. ``run_formal.py --only lgz_job``, two
at a time at a load average of about 20, then took 19 minutes. The three
bounded checks passed in 243 s, 661 s and 105 s, the HARQ wait unit's
bounded check in 274 s and its cover in 4 s. The job table's cover failed
on the two covers of a fill to the heavier pipeline, and 14 of the 17
planted faults of the two units were caught, each in 4 to 71 s. The two
covers and the three faults that break the level were then taken out of
the proof's lists (section Harness above), and ``job_lowest_open`` stays.

Planted faults
--------------

Every property that can fail was shown to fail. The faults are deliberate
test bugs and never enter the RTL. ``make formal`` applies each
fault of ``dv/formal/faults.txt`` to a copy of the RTL file in
``build/formal/faults``, keeps only the named assertion and runs a bounded
check, which must return a counterexample for that assertion. The bounded
checks of the fault runs go to depth 10 for the FIFO, 16 for the arbiter, 6 for
the portal, 8 for the permission table, 20 for the translation cache, where
an eviction needs five installs, 16 for the burst walker, the job table
and the scheduler, 12 for the page request unit and 10 for the HARQ wait
unit. The job table's faults ``job_flow_ignored``, ``job_two_rdm_starts``,
``job_dec_any_pipe``, ``job_ctx_no_wait``, ``job_harq_no_wait``,
``job_last_cb_no_wait`` and ``job_lowest_open`` run to depth 23 (task ``faults_deep``), because a
second decode job reaches its rate dematcher start at about step 16 and a
last CB its decode start at about step 21. The scheduler's fault ``sfq_never_park`` runs on the model
with the free bucket, cost and turn end, to depth 18, because with the real
hash a job is parked only after the first rotation, too late for the fault
to show within 16 cycles. The faults ``sfq_drop_splice`` and ``sfq_move_held_left`` run on the
rotation proof's model to depth 26, which holds the second job's dispatch,
where the splice is due, or where the moved flow's job leaves. The scheduler's fault runs write no trace,
because replaying the counterexample to a waveform took longer than finding
it. Each keeps only the named assertion, so a counterexample without a trace
still counts as caught by that assertion.

=========================  ========================  ==================================
fault                      caught by                 change
=========================  ========================  ==================================
fifo_write_when_full       a_no_overflow             ``in_ready`` tied high
fifo_read_when_empty       a_no_underflow            ``out_valid`` tied high
fifo_count_on_both         a_count                   count drops on push with pop
fifo_write_at_head         a_order                   write at the read pointer
arb_every_masked           a_onehot                  masked grant not reduced to one
arb_unrequested            a_subset                  unmasked grant without ``req``
arb_no_wrap                a_live                    no grant once the mask is empty
arb_keep_winner            a_fair                    mask keeps the last winner
portal_queue_on_retry      a_retry_keeps             queue depth counts retried writes
portal_partial_commit      a_commit_all              privileged accepts skip the slot
                                                     count
portal_queue_partial       a_slot_sum                privileged accepts skip the queue
                                                     depth
portal_slot_enc_deq        a_slot_count              encoder dequeue frees no slot
portal_wq_enc_deq          a_wq_count                encoder dequeue hits the decoder's
                                                     queue
portal_accept_event        a_accept_only             ``ev_accept`` on well-formed writes
portal_retire_with_accept  a_row_count               retirement wins over an accept in
                                                     the same cycle
table_retire_with_accept   a_row_count               the same fault on the table alone
table_rename_busy_row      a_busy_kept               busy rows may be renamed
atc_evict_in_use           a_victim_idle             victims ignore the in-use count
atc_complete_early         a_inv_drained             completion ignores matched entries
atc_drop_write_retire      a_inuse_count             write retirements not counted
atc_apply_stays_visible    a_matched_hidden          apply leaves entries visible
atc_no_completion          a_cpl_state               completion never raised
atc_free_in_use            a_free_unused             matched entries freed while used
atc_stage2_unmarked        a_stage2_entry            stage 2 marks no entry
atc_install_invalid        a_visible_valid           install leaves the entry invalid
atc_apply_to_idle          a_pending_step            apply returns to idle
atc_apply_unmarked         a_pending_held            apply marks no entry
atc_complete_matched       a_cpl_drained             completion ignores matched entries
atc_install_beside         a_one_visible             an install leaves the older entry
                                                     of its page visible
atc_inval_skips_hidden     a_inv_drained             the invalidation matches visible
                                                     entries only
atc_force_hits             a_force_no_use            a forced lookup takes a hit
walk_stuck_calc            a_burst_bound             the walker stays in its sizing state
walk_empty_burst           a_burst_size              the walk starts with nothing left
walk_short_burst           a_block_fill              a burst stops one byte short of its
                                                     block
walk_early_last            a_last_rest               every burst is marked last
walk_result_early          a_burst_hit               the walker leaves its lookup wait
                                                     without the answer
walk_skip_reserve          a_reserve_held            the walker asks for a lookup without
                                                     a reservation
walk_drop_burst            a_burst_held              the walker drops a burst that the
                                                     channel did not take
walk_lose_install_wake     a_burst_bound             the walker ignores the wake-up that
                                                     follows an install
walk_ask_in_page_wait      a_wait_no_count           the walker asks for a lookup while
                                                     it waits for a page
walk_page_unflagged        a_wait_flag               ``pr_wait`` low while the walker
                                                     waits for a response
walk_request_in_page       a_req_alloc               ``pr_req`` stays high while the
                                                     walker waits for the response
walk_page_ungranted        a_page_granted            the walker waits for a response
                                                     without a grant
walk_recover_unblocked     a_no_block_wait           a stream that does not block waits
                                                     for a page
job_retire_tail            a_retire_order            the record names the next entry's
                                                     row
job_record_tail            a_record_fields           the record goes to the next entry's
                                                     address
job_record_not_ended       a_record_done             any live entry of an empty flow
                                                     set may retire
job_flow_ignored           a_record_order            no entry waits for older entries
                                                     of its flow
job_two_rdm_starts         a_rdm_one_start           a second start is presented on
                                                     another pipeline while one waits
job_dec_any_pipe           a_dec_fill_order          a core takes a filled job of any
                                                     pipeline
job_ctx_no_wait            a_ctx_read_order          every entry counts as having no
                                                     earlier context event
job_harq_no_wait           a_start_image_clear       the HARQ wait unit reports every
                                                     entry's image clear
job_last_cb_no_wait        a_start_ctx_clear         a last CB is startable without
                                                     its context clear
job_assign_in_page_wait    a_no_assign_in_page_wait  a rate dematcher's page wait does
                                                     not hold back an assignment
job_lowest_open            a_pipe_choice             the lowest open pipeline takes the
                                                     fill, whatever its work ahead
job_encode_in_page_wait    a_no_encode_in_page_wait  the encoder's page wait does not
                                                     hold back an encode start
job_pool_late              a_pool_dec_bound          the decoder's pool counts as full
                                                     only above ``PR_POOL``
job_wait_linear            a_join_mask               images that wrap past the top of
                                                     the address space are compared as
                                                     one range
sfq_store_flipped          a_flow_dec                the store writes the descriptor
                                                     inverted
sfq_never_park             a_flow_dec                a job is never parked behind its
                                                     flow's old bucket
sfq_drop_splice            a_none_lost               the parked list is never spliced
sfq_rebind_overtake        a_pick_enc                the encoder may take a work queue
                                                     whose job waits in the decoder's
                                                     output register
sfq_hold_unbounded         a_turn_open               a bucket at its limit stays in
                                                     the decoder's busy map
sfq_move_held_left         a_hold_limit              a flow that moves at an enqueue
                                                     leaves its held jobs counted in
                                                     its old bucket
page_two_grants            a_grant_one               the arbiter grants every masked
                                                     request
page_grant_unasked         a_grant_asked             streams that do not ask are
                                                     eligible
page_regrant_tag           a_tag_regrant             a granted tag may be granted again
page_past_alloc            a_grant_below             one grant more than
                                                     ``cfg_pr_alloc``
page_send_twice            a_tag_once                the request stays offered after
                                                     its handshake
page_tag_of_request        a_sent_granted            the request carries the next tag
page_stray_routed          a_rsp_routed              a response to an unsent tag is
                                                     routed
page_load_over_held        a_port_held               a grant replaces a request not
                                                     taken
page_tag_inverted          a_port_tag                the request carries the inverted
                                                     tag
page_count_no_answer       a_count                   answers do not lower the count
page_ready_in_reset        a_quiet_start             ``prsp_ready`` is high in reset
page_fixed_past_alloc      a_outstanding             one request more than
                                                     ``cfg_pr_alloc`` (fixed task)
=========================  ========================  ==================================

The four walker faults from ``walk_result_early`` on need the freed
environment. Applied to the earlier
harness, which answered the walker at once, none of them was found: ``abc
pdr`` proved the earlier walker harness on each faulty walker. These runs
were made by hand and are not kept.

With the rule of the fresh rate dematcher, ``job_lowest_open`` is still
caught, in 31 s. Three faults that break the level (a fill held for the
lighter pipeline whatever the other's work, pipeline 0 compared with its
own work, pipeline 1 too far at any excess) each passed its bounded check
to depth 23 (in 82, 89 and 93 s), because each only changes a fill past a
lighter pipeline that is not open, and within depth 23 such a pipeline
always has a fresh rate dematcher (see Sizes and depths). They are not in
the list. ``job_pipe_choice`` fails on each of them in simulation.

``page_two_grants`` changes the round-robin arbiter inside the page request
unit, because the unit passes on the arbiter's grant unchanged.
``page_fixed_past_alloc`` makes the change of ``page_past_alloc`` and runs on
the fixed task (``faults_fixed``), where a_outstanding is checked.

What is left out
----------------

* The FIFO is proved at 4-bit width. Its data path is the same at every width.
* The portal's decision checks (permission, opcode, limits, blocking) are not
  compared with an independent model. The proofs only show that whatever the
  decision is, the counts follow it.
* The translation cache proof does not check translated addresses, the order
  of invalidation completions or the stale-slot rules. The match of an entry
  against an invalidation is computed in the harness from the entry's stored
  tag and the invalidation's range.
* The burst walker's progress bound counts only its own cycles, so it
  bounds the walker's delay after each answer and not the waits for
  translations, reservations or a busy bus, which the proof leaves unbounded.
  The rest of the DMA engine has no proof, apart from the page request unit.
* The page request proof runs one pipeline's six streams. It checks tags,
  grants, counts and the routing of responses, but not that a request
  carries the PASID, page and direction of the stream that was granted. The
  walker proof leaves the page request unit's answer free, so it does not
  show that a page response ever comes.
* The job table proof is bounded at 23 cycles and runs four entries. It
  shows that no record is duplicated, early or out of its flow's order, and
  that starts keep their order, within that depth, but not that every
  accepted job is recorded in the end. Within 23 cycles a last CB waits for
  at most one earlier CB of its context. The folds themselves (their order
  and the value a last CB reads) are not in the proof: the unit's context
  event order is checked by a_ctx_event_order in simulation, and the value
  against the testbench's reference fold. A full table of 16 entries is
  checked in simulation only (``job_full_table``).
* The scheduler proof runs at 2 work queues, 2 rows, 8 slots and 64 buckets
  per work queue, and its descriptors vary only in the tag, the half-iteration
  count and the overlap bit. It is bounded at 19 cycles, within which only the
  block's first dispatch leaves. A cover run on the model with the free values
  (not kept) found the first dispatch at the output in cycle 13 at the
  earliest and the second in cycle 21. The proof therefore shows that the
  first job to leave is the oldest of its flow, however the flow's jobs were
  hashed and parked, but not the order of later dispatches. A parked job
  leaves only with its flow's second dispatch. With the real hash the cover
  ``c_parked_dispatch`` reaches such a dispatch in cycle 32.
* The rotation proof reaches a parked job's dispatch after a rotation, but
  only at 8 buckets and 4 slots and in a narrow environment. It leaves out
  the search over eight groups of eight buckets and the bucket spread of 64
  buckets, the free list's RAM ring beyond a few slots, other PASIDs and salt
  periods, the encoder's port, the weighted round robin between work queues,
  engine backpressure, a reset after the start, enqueues after cycle 16 and
  more than three jobs held. With costs of at most 644 cycles against a
  quantum of 4,000, no turn ends for lack of deficit there. Within its 34
  cycles a flow sees one rotation, one parked list of up to two jobs and one
  splice. Longer histories, such as several rotations while a flow waits,
  are checked in simulation only (``sfq_rotate``, ``sfq_rotate_seed2`` and the
  ``sfq_b16_*`` and ``sfq_b8_*`` tests).
* a_none_lost finds a lost job only once the scheduler has emptied its
  buckets within the proof's depth. A job lost while others still wait
  shows only through the order assertions, when a later job of its flow
  leaves first. The order proof at 64 buckets does not check a_none_lost,
  because with it that proof took about twice as long per frame.
* Every deeper run of the scheduler stalled at frame 19 of ``abc bmc3``, the
  twentieth cycle counting the first reset cycle as frame 0. With the free
  bucket, cost and turn end, ``abc bmc3`` gave no answer for that frame in 4
  minutes, nor in 7 minutes with a variant harness that marks two chosen jobs
  of the flow instead of numbering every job (not kept), nor in 7 minutes with
  ``dc2`` simplification before ``bmc3``, nor in 12 minutes with CaDiCaL as
  the solver of ``bmc3``, nor in 9 minutes with the two-job variant taking
  enqueues only on the watched work queue. At that frame ``a_one_engine`` and
  ``a_stored`` were proved at once, and ``a_flow_dec`` and ``a_flow_enc`` each
  gave no answer in two minutes. ``smtbmc`` with Yices gave no answer for the
  cover ``c_parked_dispatch`` at that step in 5 minutes. An unbounded
  ``abc pdr`` run of the two-job variant proved ``a_one_engine`` in 4 minutes
  but none of the order assertions in 16. These times were taken while the
  machine ran three to five times as many jobs as it has cores. Before the cut
  points, ``abc bmc3`` at the full size reached frame 18 after ten minutes and
  gave no answer for frame 19 in fifteen more, and one at 2 slots reached
  frame 16 in one minute and gave no answer for frame 17 in twelve. The steps
  from the thirteenth on stayed as slow with 4 slots and 12-bit costs, with
  the PASIDs taken from four constants, with a fixed configuration and one
  work queue, and with zeroed memories, and ``smtbmc`` with Yices and
  ``btor btormc`` were slower per step. Unbounded ``abc pdr`` runs gave no
  answer in 25 minutes at 4 buckets, before the two-cycle search, and in 10
  minutes at 4 slots with a fixed configuration, and one with a single flow
  and zeroed memories proved ``a_one_engine`` but none of the order assertions
  in 14 minutes. An unbounded proof would need invariants of the lists,
  written as assertions and proved with the rest: every queued slot on exactly
  one bucket or parked list, every list ending at its tail, and every flow
  record's counts matching its lists. None of them is written.
* The decoder has no proofs.

Coverage
--------

Line and branch coverage and the test plan's cover points are measured by
``make coverage``, which the test plan describes (``doc/verification.rst``,
Line and branch coverage).

