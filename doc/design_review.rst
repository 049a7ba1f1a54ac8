Design review
=============

The plan was reviewed before design work by reviewers who had no part in
it and worked from the requirements and the plan alone. Each finding below
is a case that failed on the plan, with its severity, the fix that the
architecture now carries, and the test or run that covers it. A second
reading of the plan added R-1 to R-5. The change to acquisition at lane
borders was reviewed the same way, by a reviewer who had no part in it and
worked from the requirements and the documents, and added R-6 to R-9. A
code review of the RTL and testbench before release 1.0 added CR-1 to CR-9.
The second decoder pipeline was reviewed like the plan, by a reviewer who
worked from the requirements and the plan alone, and added DR-12 to DR-15.
A code review of release 1.0 added CR-10 to CR-13, and a code review of
the two-pipeline code added CR-14 to CR-17. The plan for page requests was
reviewed like the plan, by a reviewer who worked from the requirements and
the plan alone, and added DR-16 to DR-20. A code review of the page request
RTL added CR-18 to CR-20.
The tests named here are registered in
``dv/tests`` and run by ``make test``. ``make model``, ``make synth`` and
``make accuracy`` run outside CI.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - DR-1
     - Output written as 16 per-lane runs from rows that hold one offset of
       every lane costs 3,072 cycles per K=6144 job (800 Mb/s), and with
       hard bits a byte shared by two lanes (K=40, B=10) is written twice,
       the second write wiping the first.
     - high
     - Output RAM in 16 narrow banks per parity, offset m of sub-block j in
       bank (j+m) mod 16; the streamer reads 32 positions of one sub-block
       per cycle and merges partial bytes itself.
     - ``k40_k6144_filler``, ``core_k40_hard``, ``core_k40_llr_overlap``, ``throughput``
   * - DR-2
     - A K=40 job with overlap after a K=6144 job of another PASID reads the
       earlier job's extrinsic values and metrics in half-iterations 0 and 1.
     - high
     - Half-iteration 0 uses a-priori 0; per-row written flags per copy,
       cleared at job start; border and acquisition stores unused in the
       first half-iteration of each code.
     - ``siso_predecessors_plain``, ``siso_predecessors_overlap``, ``core_predecessors``, ``same_job_predecessors``
   * - DR-3
     - Deinterleave banks shared by the three streams collide in every parity
       cycle, at column ends and for R < 32, which makes the rate dematcher
       as slow as a decode.
     - high
     - 33 banks per stream at (column - row) mod 33; groups never cross a
       column end; folding through a corner-turn buffer.
     - ``rdm_k40``, ``rdm_k1024_rv``, ``rdm_k6144``, ``rdm_budget``
   * - DR-4
     - A TB context opened at decode end makes the next CB, validated while
       the first still decodes, fail with DESC_ERROR.
     - high
     - Contexts opened, checked and closed at validation in dispatch order.
     - ``tb_context``, ``job_ctx``, ``core_tb_three_cbs``
   * - DR-5
     - One master network cannot serve reads and writes, which differ in
       latency, order, code and parity.
     - high
     - Four master sorts; write indices replayed from a per-window LIFO.
     - ``core_crc_stop_interleaved_overlap``, ``core_qpp_addresses``, the distinct-bank assertions of the QPP checker
   * - DR-6
     - A per-row valid map leaves a K=6144 job's LLRs in partly written
       columns, which a following rate-0.9 job decodes and writes to its
       HARQ image.
     - high
     - Folding reads each entry once and writes 0 back; a clearing sweep.
     - ``rdm_rate_change``, ``high_rate_after_low_rate``
   * - DR-7
     - Ncb with only NULL positions below it hangs the front end for every
       PASID; short circles re-read positions still in the pipeline.
     - high
     - The validator counts N' and rejects 0; groups stop at the wrap;
       forwarding or a stall for short circles.
     - ``desc_errors``, ``rdm_short_circle``
   * - DR-8
     - A replaced entry lets an invalidation complete while a HARQ write
       that used the old page is still outstanding.
     - high
     - Victims only among visible entries with in-use 0; invisible entries
       stay reserved; AW only when the W data is buffered.
     - ``make model``, ``mem_inval_slow_write``, ``mem_pressure``, ``invalidate``
   * - DR-9
     - The plan's latency figures miss 900 Mb/s over 20 jobs end to end.
     - high
     - L = W/2 + A + p with A + p <= 20, job gap <= 24.
     - ``throughput``
   * - DR-10
     - With 8-bit channel and 9-bit a-priori values, 11-bit modulo metrics
       mis-select, and add-then-compare misses the clock.
     - high
     - L_sys + L_a saturated to 8 bits and the branch metric halved, which
       bounds compared differences to 635; compares on precomputed branch
       differences.
     - ``siso_k1056_w32_saturated``, ``siso_k6144_w22_saturated``, the bound assertion of the SISO checker, ``make synth SYNTH_TOP=lgz_siso``
   * - DR-11
     - 4,000 top-level jobs are far beyond the CI budget.
     - medium
     - Fairness measured in the scheduler testbench with a decoder stand-in
       busy for the per-job cycle function; top-level tests check that
       function.
     - ``sfq_fair``, ``cycle_function``
   * - R-1
     - Rewriting a table row's PASID while its jobs are queued sends their
       DMA and records to another process and corrupts the row's count.
     - high
     - Each job keeps its own PASID; a change of PASID or valid bit of a row
       with a non-zero count is refused.
     - ``portal_table``, ``pasid_row_rewrite``
   * - R-2
     - A one-bit salt epoch aliases after two rotations with a paused flow,
       so a new job overtakes about 70 older ones of its PASID.
     - high
     - A new job is parked whenever its flow has queued jobs in another
       bucket or a non-empty parked list.
     - ``sfq_rotate``, ``sfq_rotate_seed2``
   * - R-3
     - A retransmission's HARQ read can overtake the previous job's HARQ
       write, which AXI does not order.
     - high
     - A job's HARQ read waits for the B responses of the previous job's
       HARQ writes. The next job's input read may start before them.
     - ``harq_retx``, ``harq_retx_host_latency``, ``rdm_write_tail``,
       ``harq_largest``, ``harq_chain_mix``
   * - R-4
     - LLRs of a job that faults before folding remain in the deinterleave
       buffer and enter the next job of another PASID.
     - high
     - The clearing sweep runs after every job that ends before folding
       completes.
     - ``rdm_fault``, ``fault_then_short``
   * - R-5
     - Two single-CB transport blocks on one context back to back fail or
       pass depending on timing.
     - medium
     - Open flag and owner updated in dispatch order at validation; the
       running CRC cleared when a first CB's decode starts.
     - ``job_ctx``, ``core_tb_single_cb``, ``tb_context``
   * - R-6
     - K=40, W=64 with overlap: a border capture store chosen by the parity
       of the half-iteration is overwritten by half-iteration h+2 before
       the border acquisition of h reads it, so h's end vector comes from
       later data.
     - high
     - The capture store is a ring of 32 pair slots written at a running
       count; at most 31 pairs are captured between a capture and its use
       for every K and W.
     - ``siso_k64_w64_overlap``, ``siso_k264_w64_overlap_capture``,
       ``core_k40_w64_overlap_long``
   * - R-7
     - K=40, W=16 with overlap off: the acquisition reads of h+1 fall in the
       last cycles of h and return some a-priori values of one iteration
       earlier, against the rule that overlap off reads only after the
       last write.
     - medium
     - Kept and stated as the one exception to that rule, because the
       reads then cost cycles only in half-iteration 0; the accuracy study
       runs the same schedule.
     - ``model_decoder_check``, ``same_job_predecessors``, ``make accuracy``
   * - R-8
     - K=40, W=64 with overlap on: reads of h+1 return values of h-6, not
       of h-2 as the schedule's explanation said.
     - low
     - The explanation was removed and only the rule that a read returns
       the last value written before it stands.
     - ``core_k40_w64_overlap_long``, ``crc_pass_interleaved``
   * - R-9
     - K=40, W=16: the sequencing text started the next half-iteration one
       cycle early, so pair 0 would be read in the last write cycle of h.
     - low
     - The text now gives L - Ab/2 + 1 and L + 1 cycles, as the schedule's
       formulas do.
     - ``core_k40_hard``, ``cycle_function``
   * - CR-1
     - The scheduler's bucket search fixed its group field at three bits, so
       at any bucket count but 64 the group and member fields had the wrong
       widths and the search picked wrong buckets (seen in a proof at 16
       buckets).
     - medium
     - Every width of the search follows from ``BUCKET_NUM``, and an
       illegal count stops elaboration. The order proof also runs at 8
       buckets, across a salt rotation and the parked job's dispatch.
     - ``sfq_b16_basic`` to ``sfq_b16_sweep``, ``sfq_b8_basic``,
       ``sfq_b8_rotate``, ``sfq_b8_round_start``, ``make formal``
       (``lgz_sfq_rotation``, ``lgz_sfq_rotation_cover``)
   * - CR-2
     - The job table's proof tied off the encoder's dispatch port, so
       per-engine order and one record per job were proved with one engine
       only.
     - medium
     - The encoder's dispatch, start and done ports are free in the proof,
       with both engines' records in dispatch order.
     - ``make formal`` (``lgz_job_bmc``, ``lgz_job_cover`` and the planted
       fault ``job_enc_record_dec_head``)
   * - CR-3
     - The DMA burst walker's proof let the cache answer at once, so a
       walker that lost a burst after a stall could pass.
     - medium
     - The environment may stall each answer for any time, and the progress
       bound counts the walker's own cycles.
     - ``make formal`` (``lgz_dma_walk_prove`` and the planted faults
       ``walk_drop_burst`` and ``walk_lose_install_wake``)
   * - CR-4
     - ``abort_points`` accepted OK or ABORTED for a job caught between its
       last data write response and its record, where the specification
       gives the job's own status.
     - medium
     - The test expects exactly the job's own status, from the model.
     - ``abort_points``
   * - CR-5
     - 149 of the 241 wires of ``lgz_fec`` did not carry the prefix of the
       unit that drives them.
     - low
     - Each inter-unit wire is named after its driving unit, and each DMA
       client stream after its client and stream.
     - ``make lint``, ``make elab``, every top-level test
   * - CR-6
     - The same first-edge skip stood in four bound checkers.
     - low
     - One shared module, ``lgz_first_edge``.
     - the ``siso``, ``enc`` and ``rdm`` unit tests
   * - CR-7
     - CI had been timed on 8 cores only, and the formal and coverage
       runners started more jobs than ``JOBS`` allowed.
     - low
     - The runners keep to ``JOBS``, and CI is timed on two cores
       (verification plan, CI time).
     - ``bash .ci/run`` with ``JOBS=2`` on two cores
   * - CR-8
     - The SISO bound assertion compared every difference with the modulo
       range of 1,024, not with the bound of 635 that the branch-metric
       saturation gives, so a metric growth up to 1,023 would pass.
     - low
     - The assertion checks the bound of 635. The saturated tests reach 508.
     - ``siso_k1056_w32_saturated``, ``siso_k6144_w22_saturated``
   * - CR-9
     - Sixteen rows of the mutant table named line numbers that edits had
       moved, and where the old text stood on several lines the runner
       could mutate another line than the drawn one.
     - low
     - Every row's line number follows its line through the edits since
       the draw, and M08, whose line is gone, left the table.
     - ``make mutants``
   * - DR-12
     - A PASID sends CB0 (tb_first, E = 60,000) and CB1 (tb_last, stop rule
       2) on one work queue, and CB1 lands on the other pipeline, where it
       waits for CB0's fold. A work-queue abort stops CB0 with ABORTED, so
       it never folds, and CB1 waits forever. Retirement stops and the
       abort never reports done. An earlier CB that ends in a fault does
       the same.
     - high
     - The job unit handles each context's events in dispatch order, and
       every end settles its CB: an OK end folds, any other end settles
       without a fold. An abort or cancel that targets a waiting last CB
       ends it with ABORTED.
     - ``job_dr12_wq``, ``job_dr12_row``, ``job_ctx_pipes``,
       ``tb_abort_wait``
   * - DR-13
     - J1 (first transmission, HARQ out to image H) starts on pipeline 0
       and J2 (retransmission, HARQ in and out on H) on pipeline 1 one
       cycle later. J2 reads H while J1 still writes it, combines with
       zeros, and the two write-backs race.
     - high
     - Each job table entry keeps a HARQ wait mask (``lgz_job_wait``) of
       the earlier jobs of its PASID whose image overlaps its own and that
       have not finished with it. A job with harq_in or harq_out is started
       on neither pipeline until its mask is clear.
     - ``job_wait_pass``, ``job_dec1_wait_pass``, ``harq_pair``,
       ``harq_pair_host_latency``, ``harq_pair_write_at_b``,
       ``harq_chain_mix``, ``make
       formal`` (``a_start_image_clear`` and the planted fault
       ``job_harq_no_wait``)
   * - DR-14
     - With retirement in dispatch order over both engines and 16 entries,
       a long job on one pipeline (W=64 and 16 half-iterations, 3,928
       cycles) holds every record while the other pipeline ends about 40
       K=40 jobs of other flows, so the table fills and the second pipeline
       stands idle.
     - high
     - Retirement per flow: each entry keeps the set of older live entries
       of its own row and work queue, and the record writer takes the
       oldest entry whose set is empty.
     - ``job_flow_retire``, ``short_past_long``, ``table_full``
   * - DR-15
     - A first CB of the next TB on the same context could fold before the
       previous TB's last CB, which waits on the other pipeline, has read
       the context.
     - high
     - Covered by the per-context event order of DR-12: the first CB folds
       only after the last CB has ended.
     - ``job_ctx_pipes``, ``tb_split``
   * - CR-10
     - An encode job of fewer than 64 matrix rows with E beyond Ncb builds a
       linear copy before it streams, which neither the scheduler's cost
       nor the record's cycles charged (K=40, Ncb=17, E=5,000 took 2,524
       cycles and was charged 123), so its PASID got more than its share of
       the encoder.
     - medium
     - The encoder cost charges the small-matrix walk and the copy
       (microarchitecture specification, Encoder cost), in the scheduler,
       the record, the reference model and the scheduler testbench's
       stand-in.
     - ``enc_cost``, ``enc_cost_share``, ``sfq_enc_fair``
   * - CR-11
     - The encoder's input stage and the whole encoder missed the layout's
       IR drop limit (110 mV and 119 mV against 31 mV) at a dense cluster
       of XOR cells.
     - medium
     - Not met. Two layouts of the input stage at lower utilization and
       placement density brought the drop to 48.3 mV and then 32.8 mV
       (VDD) and 36.0 mV (VSS), and the second setting is kept for that
       unit alone. The whole encoder was not laid out again (layout notes,
       Power grid). The miss is a known issue.
     - ``make pnr PNR_UNIT=lgz_enc_in``
   * - CR-12
     - The scoreboard ignored a record of a job abandoned by a reset, so a
       record written after the reset for such a job went unseen.
     - medium
     - The scoreboard fails on any record of an abandoned job written after
       the reset, at its B response and if the record's bytes change by
       the end of the test. A synthetic late record shows that the check
       fails.
     - ``sb_late_record``, ``reset_mid_traffic``, ``pipes_reset``,
       ``encode_reset``
   * - CR-13
     - The DMA walker's checker and its proof retyped the walker's state
       codes.
     - low
     - The codes stand once, in the memory include file.
     - ``make formal`` (``lgz_dma_walk_prove``), the ``mem`` unit tests
   * - CR-14
     - ``.ci/run`` was estimated at about 112 minutes on two cores
       (``make test`` 48, ``make coverage`` 42), against CI's limit of 120,
       so a submission from a two-core machine might not land.
     - high
     - Not met. The runners now start every target at once on shared job
       slots, a mutant's run ends at its first error, and ``make coverage``
       leaves out 15 long top-level runs that add no line, branch or cover
       point (verification plan, Runs left out of coverage). One two-core
       run of the earlier form of these changes had not ended after 120
       minutes while other work loaded the machine's other cores. The work
       adds up to about 13,800 core-seconds, about 115 minutes on two
       cores, so the limit needs fewer or shorter simulations, not script
       changes. Listed as a known issue.
     - ``env JOBS=2 taskset -c 0,1 bash .ci/run`` (verification plan, CI
       time)
   * - CR-15
     - At two pipelines the good job of ``dec_bad_qpp`` went to the idle
       pipeline, so its input overlapped the bad decode only by chance (9
       of 289 beats in the simulator, none in the coverage build, where
       the test failed and ``qpp_conflict`` went uncounted).
     - low
     - A K=6144 job (W=64, 16 half-iterations) and a K=40 job first take
       both input buffers of pipeline 0, so the bad and the good job fill
       one after the other on pipeline 1. The test fails when they fill on
       different pipelines or no good beat arrives during the bad decode.
     - ``dec_bad_qpp`` (simulator and coverage build, ``qpp_conflict``
       hit), ``dec_bad_qpp_dec1``
   * - CR-16
     - With a host latency of 300 to 600 cycles, 40 K=6144 HARQ jobs at two
       pipelines take 56,485 cycles (1,740.4 Mb/s) against 52,771 with an
       idle host. The stage trace shows that each decode waits for its own
       HARQ write's B responses (535 and 564 cycles after the fold on the
       two pipelines, 44 and 42 with an idle host), so the cores wait 498
       and 1,088 cycles over 19 jobs and the first decodes start 1,543 and
       1,722 cycles late. The read channel is not the cause.
     - medium
     - Not fixed, and listed as a known issue with the trace. A fix in the
       job unit would start the decode at the end of the fold, keep the
       HARQ write's status, and hold the output and record until its B
       responses. A copy of the RTL with the timing of that fix alone
       reached 1,792.9 Mb/s, still short because of the first fill and the
       last B responses.
     - ``throughput_host_latency`` and ``throughput`` with ``+PIPE_TRACE``
   * - CR-17
     - At the density that meets the IR drop limit, the whole encoder missed
       WC setup by 60 ps on the path from ``enc_start_desc`` to the input
       length, because hold repair pads the input ports of the spread core.
     - medium
     - The encoder registers its start and cancel ports before any use.
       The next layout met WC setup with +295 ps but missed the IR drop
       limit with 51.6 mV and BC hold by 1 ps inside the unit, so the
       whole encoder is still not signed off, and the miss is a known
       issue.
     - ``make pnr PNR_UNIT=lgz_enc``
   * - DR-16
     - A ``block_on_fault`` HARQ write meets a read-only page and sends a
       page request while later bursts of its stream hold in-use counts.
       The host invalidates the page before it answers, the invalidation
       waits for the counts, the counts for the bursts and the bursts for
       the answer, and every later invalidation stops too.
     - high
     - A waiting stream holds no count: a stream has at most one burst in
       translation, and a fault answer takes no count, so it stops with
       none and looks its burst up again on resume. The message model
       checks the general case with give-back.
     - ``make model``, ``mem_pr_inval_cow``, ``pr_cow_harq``,
       ``pr_case_give_back``
   * - DR-17
     - A read-only answer to an older translation request for a page is in
       flight when SUCCESS arrives. The forced translation request merges
       into it, gets read-only, and the job ends with FAULT although the
       host fixed the page; unmerged, the older answer could land after the
       new one and leave two entries.
     - high
     - The forced request takes its own slot, never merges, marks older
       requests of the page so their answers are not installed, and is
       installed over any entry of the page. The message model found that
       a forced request marked by a later one must be sent again with its
       waiters kept.
     - ``make model``, ``atc_forced_stale``, ``atc_install_over``,
       ``mem_pr_older_answer``, ``pr_older_answer``,
       ``pr_case_two_forced``, ``pr_case_forced_slot``
   * - DR-18
     - A job waiting for an output page keeps its pipeline preferred by the
       assigner, so other tenants' jobs fill there and wait; a last CB or a
       HARQ retransmission queued behind a waiting job stops its pipeline
       for every tenant.
     - high
     - A pipeline with a page wait takes no assignment. A decode job starts
       only when its per-entry context and HARQ wait masks are clear, and
       the oldest startable job goes first, so independent jobs pass.
     - ``job_wait_pass``, ``job_pr_wait``, ``pr_other_rate``,
       ``harq_pair``, ``tb_abort_wait``
   * - DR-19
     - A ``pr_enable`` flow whose head waits for a page keeps submitting
       short jobs that end and cannot retire behind it, until they fill
       the decoder's share of the job table and dispatch stops for every
       tenant.
     - high
     - At most ``PR_POOL`` entries of each engine belong to ``pr_enable``
       work queues, and the scheduler keeps such work queues out of its
       choice while the pool is full.
     - ``job_pr_pool``, ``sfq_pr_pool``, ``sfq_pr_pool_lag``,
       ``pr_pool_flow``
   * - DR-20
     - A page request is outstanding when the block is reset; the host
       answers it after the reset and a new fault on the same stream
       reuses the tag and takes the old answer.
     - high
     - The environment drops every page request outstanding when the
       block's reset asserts (interface specification, Reset), and the
       testbench's agent does so.
     - ``mem_pr_reset``, ``pr_reset``, ``pr_reset_dec1``
   * - CR-18
     - Software lowers ``PR_POOL`` while a ``pr_enable`` descriptor waits
       at the decoder dispatch port and the pool is then full. The job
       unit refused the descriptor, the scheduler cannot take it back, and
       the dispatch port was held for every work queue for the whole page
       latency.
     - medium
     - The job unit takes a descriptor at the dispatch port whatever the
       pool count. After a lowered pool, or a work queue newly given
       ``pr_enable``, the count can stand above the pool by the entries
       already held and one descriptor per engine chosen before the change,
       and then only falls.
     - ``job_pr_pool_lower``, ``job_dec1_pr_pool_lower``, ``pr_pool_lower``
   * - CR-19
     - A job of another flow is assigned to a pipeline just before that
       pipeline's ``block_on_fault`` job meets a fault on its output
       write. It waits there for the page, holds its own flow's
       retirement, and its flow's ended jobs fill the decoder's share of
       the job table, so every tenant stops.
     - high
     - A pipeline that holds a ``block_on_fault`` decode job takes no other
       job until that job has ended its last stream, so no job is held
       behind another job's page wait. Such a pipeline overlaps no fill
       with a decode for those jobs.
     - ``job_bof_pipe``, ``job_dec1_bof_pipe``, ``pr_held_flow``
   * - CR-20
     - The same as CR-19 through the tail of a HARQ write that faults after
       the rate dematcher has handed its last beat on and taken the next
       job.
     - high
     - The rule of CR-19: the HARQ write tail keeps its job unfinished, so
       the pipeline takes no other job until it ends.
     - ``pr_tail_flow``, ``job_bof_pipe``
