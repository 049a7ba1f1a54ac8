Legazpi-FEC verification plan
=============================

The block is verified at the top level by a module-based SystemVerilog
testbench that drives every port of ``lgz_fec`` through bus-functional
models and compares every completion record, output buffer and HARQ image
with the C reference model. The testbench is written from the interface
specification and the top's port list, and it also watches the scheduler
to job unit interface of the microarchitecture specification (section
Unit interfaces) to learn the dispatch order. Units with testbenches of
their own are described in their design notes.

Testbench
---------

The testbench ``tb_lgz_fec`` (``dv/tb/top``) instantiates the block, the
models below, a handshake checker on each valid/ready pair that the block
drives, and a cycle watchdog that ends a hung test with ``$fatal`` and lists
the jobs still waiting for a record. The clock period is two time units, so
all figures are in cycles.

The block is built with the number of decoder pipelines that the define
``LGZ_DEC_NUM`` gives, 2 unless set. ``dv/tb/top/top.f`` builds the default,
on which every top-level test runs, and ``dv/tb/top/top_dec1.f`` builds
``DEC_NUM`` = 1 for the tests whose names end in ``_dec1``. A test reads the
build's pipeline count as ``DEC_NUM``.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - model
     - behaviour
   * - ``lgz_portal_bfm``
     - Issues 64-byte portal writes for software threads, one thread per
       (PASID, WQ). A thread has one write on the bus at a time. A retried
       deferrable write is sent again after a random delay of 1 to 60
       cycles, and a refused non-deferrable write is dropped. Random offset
       within the portal page and random B backpressure. Raw writes and reads
       for malformed cases. Every B response, raw writes included, is counted
       as accepted, refused, malformed or dropped by the portal rules of the
       interface specification, and a malformed write must get SLVERR with
       BUSER 0.
   * - ``lgz_mem_bfm``
     - AXI4 slave with physical memory in 64-byte lines. Random read and
       write latency, random AR, AW and W ready, R beats of different IDs
       interleaved and B responses out of order across IDs, SLVERR or DECERR
       on chosen physical pages. Checks alignment, size, INCR, 4 KB
       crossing, WLAST, and that every access uses a live translation.
       In its write-at-B mode (``+MEM_WRITE_AT_B``) written data reaches
       memory only with its B response, a read returns memory as it was at
       its AR, and a read that overlaps a write still waiting for its B
       response is an error. Writes to chosen physical ranges can get a B
       latency of their own, and the cycles of every read request and B
       response can be logged per 64-byte line.
   * - ``lgz_xlate_agent``
     - Answers translation requests from the per-PASID page tables (4 KB and
       2 MB pages) in random order after a random latency, with denials for
       denied or unmapped pages and noise in the ignored low bits of a 2 MB
       page number. Sends invalidations on request and checks their tags
       and order. A test can hold back the answers for chosen pages.
   * - ``lgz_apb_bfm``
     - APB4 reads and writes with a PSLVERR check. The access phase lasts
       until ``pready``, and an access still waiting after 16 cycles is
       flagged.
   * - ``lgz_irq_mon``
     - Collects interrupt messages with random ready and matches each, in
       order, against a record that asked for one and had its B response in
       an earlier cycle.

Each model drives its own signals from one process, and the tests reach
the ports only through its tasks and functions. The portal model presents
held accesses in the step in which reset rises, for the first-cycle checks,
and the testbench drives reset from one process through ``set_reset()``.
Verilator, which measures coverage, accepts no signal with drivers in several
processes.

Memory, page tables and the live-translation bookkeeping sit in
``lgz_bfm_pkg``, which the memory model and the translation agent share. A
translation is live from its completion until the completion of an
invalidation that matches it and was requested after it. An access is an
error when no live translation with the needed permission covers its
physical page at AR or AW. At each invalidation completion, an access that
is still outstanding and no longer covered by a live translation is an
error.

Scoreboard
----------

The scoreboard follows every descriptor from its portal write to its record.
For each job it maps fresh buffers for the input, the HARQ image, the
output (with a 64-byte guard band filled with 0xA5) and the record, in
pages of their own with an unmapped page after each buffer. The input and
HARQ bytes are written to host memory and to the model's memory alike.

A record lies inside one page, 32-byte aligned unless a test asks for any
byte offset, and is recognized by the B response of a write that covers
its last byte. A record that a test places across two pages is recognized
once writes covering its first and its last byte have both had their B
responses. The checks are:

* Each accepted write gets exactly one record. A second record, a record
  for a dropped or never accepted write, or a job without a record at the
  end is an error.
* Records of one (PASID, WQ) come in submission order. No order between
  flows is checked, because records of other PASIDs or work queues may
  overtake each other.
* The testbench notes each dispatch on the scheduler to job unit interface
  by the descriptor's tag. TB contexts and HARQ images shared by jobs
  follow dispatch order, which records of different flows no longer show,
  so a decode job runs in the model only once its record has landed and
  every decode job dispatched before it has run. An encode job shares no
  state and runs when its record lands. A record of a job that never
  passed the dispatch interface is an error, unless the job is ABORTED.
  The gate-level build has no such interface and runs every job when its
  record lands.
* All eight record words equal the model's. For a job with an injected bus
  error, the model runs the job up to that stream and ends it there with
  BUS_ERROR. An ABORTED record, allowed only where the test expects an
  abort, is compared with the model's run of an aborted job, which applies
  the job's TB context validation, settles its context without a fold and
  moves no data. The scoreboard watches ``CMD`` writes, and at an abort of a
  row whose PASID it configured, the model closes the PASID's TB contexts at
  that point of the dispatch order.
* For OK and DESC_ERROR records, the whole output buffer with its guard band
  and the whole HARQ image equal the model's memory. The HARQ image is
  checked with the last job that uses it. A DESC_ERROR job must not have
  read its input.
* Each job carries the status its test intends (OK unless the test says
  otherwise), and the model must agree. This keeps a test from passing on
  records that are all refused.
* A reset in a test abandons every job that has no record yet, with the
  portal model's queued and retried writes. The portal answers and the
  record B responses of the edge before reset are taken first, so a write
  accepted in that edge is abandoned too and no later record of its (PASID,
  WQ) waits for it. The testbench keeps each abandoned job's 32 record bytes
  as they were at the reset. A record of an abandoned job that gets its B
  response after the reset is an error, and so is any change of those bytes
  by the end of the test, with or without a B response.
* At the end, every WQ depth reads 0, and the statistics registers equal the
  scoreboard's counts (accepted, completed, refused, faulted, aborted,
  dropped and half-iterations). ``STAT_RETRIED`` must equal the number of
  well-formed writes answered with BUSER 0 and ``STAT_MALFORMED`` the number
  of malformed writes, both counted at the portal by the interface rules,
  so raw writes need no correction by hand.
* At the end, the sum of ``STAT_DEC_JOBS`` over the pipelines lies between
  the decode jobs that surely started (OK, or a fault or bus error on the
  output) and that count plus the jobs that may have started (ABORTED, or a
  fault or bus error on the HARQ write). The sum of ``STAT_DEC_BUSY`` lies
  between the engine cycles of the OK decode records and the cycles from
  each decode job's dispatch to its record's B response, both included.
  The interface specification does not say which of two free pipelines
  takes a job, so the scoreboard expects no count of one pipeline. Tests
  that place a job on a given pipeline check its statistics themselves.
* Every AR and AW to a job's pages carries the job's PASID and privileged
  bit, and so does every translation request for them.
* Ready and valid outputs are low in reset and in the two synchronizer
  cycles, and ``m_rready`` and ``m_bready`` are high outside reset.

Input LLRs come in four patterns: an all-zero codeword with noise (mean 8,
spread ±16) that decodes in a few half-iterations, the same with a lower
mean (6 to 9) for tests that need a chosen stopping point, strong values
(20 ± 8), and uniform random bytes including -128.

Running
-------

Each test is one line of ``dv/tests/top.tests``. The runner of ``make
test`` compiles ``dv/tb/top/top.f`` with assertions on and runs the top
module with the test's seed and plusargs. A test passes when the simulator
exits with 0 and prints ``TEST PASSED``. Every failed check of a bound
checker or a bus model also counts in the package ``lgz_check_pkg``, and
the final line of every testbench, top level and units, reads ``TEST
FAILED`` with that count when it is not 0, even if the testbench's own
counters are clean. In the coverage build a failed assertion stops the run
at once, so it ends without a final line and fails. ``+TEST=name`` selects the test,
``+MAX_CYCLES=n`` sets the watchdog (400,000 cycles unless given) and
``+JOBS=n`` sets the job count of the random and multi-PASID tests.
``+TRACE`` logs every handshake on the memory, translation, interrupt and
portal response ports, which is where a failing test is read first.
``+PIPE_TRACE`` prints one ``pipe_trace`` line for each decode job when its
output ends, with the cycles at which its fill started, its input and HARQ
read streams opened and delivered their first and last beats, its fold ran,
its HARQ write was handed to the write tail and answered, and its decode
was started, loaded into the core, drained and written out. The times of a
job are taken from the ports of its pipeline, so you can compare the stages
of two runs line by line. Without the plusarg nothing is printed.

Tests
-----

Dispatch order between PASIDs is free, so where a test needs a job of one
PASID to run after a job of another, it submits the second job only once
the first has started reading its input.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - test
     - what it checks
   * - ``smoke``, ``smoke_dec1``
     - One PASID and WQ configured through APB, one K=6144 rate-1/3 decode
       with a random stored HARQ image combined and written back, with an
       interrupt. The decoder statistics must show the job on pipeline 0.
   * - ``k40_k6144_filler``
     - K=40, 6144 and 1056 with F = 13, 45 and 27 back to back, hard and LLR
       output, on two WQs (DR-1).
   * - ``e_below_k``
     - E below K (K=40 E=30, K=1024 E=600, K=6144 E=4000), so systematic bits
       are punctured and unreceived positions are 0 in the HARQ image.
   * - ``e_beyond_ncb``
     - Repeats accumulated with saturation: E three times the buffer for
       K=40, K=512 with F=9, Ncb 900, k0 850 and random bytes, K=6144 with
       Ncb 12000 and E 30000.
   * - ``high_rate_after_low_rate``
     - K=6144 rate 1/3 of one PASID, then K=1024 E=1138 and K=6144 rv2 of
       another PASID back to back, with HARQ images checked (DR-6).
   * - ``same_job_predecessors``
     - The same K=40 job after a K=6144 and after a K=2048 job of other
       PASIDs, with overlap off and on; the two outputs and records must be
       equal (DR-2).
   * - ``multi_pasid``
     - Five PASIDs (two in one set) on four WQs with quota 3 and WQ limit
       6, so that writes are retried; random sizes, filler and output
       format, per-(PASID, WQ) order.
   * - ``multi_pasid_retry``
     - ``multi_pasid`` with 8 random jobs, after each PASID has posted four
       jobs back to back on one queue (three K=1024 and one K=40). The fourth
       write meets the quota of 3 and must be retried, and it must not be
       accepted before the first record of its PASID has landed.
   * - ``desc_errors``
     - Validation codes 2 to 13, two variants each where the field allows,
       including N' = 0 (K=40, Ncb=1, DR-7), each followed by a good job.
       The model is asked first that each descriptor fails with the intended
       code. Opcodes that do not belong to a decoder WQ are retried at the
       portal and, sent non-deferrable, dropped.
   * - ``fault``
     - A denied input page in the middle of a K=6144 job (field, bytes and
       fault address), a denied HARQ page on the write, SLVERR on the output
       and DECERR on the input, each followed by a good job of another PASID.
   * - ``invalidate``
     - Three rounds of an invalidation of a HARQ image while its first write
       burst waits 300 to 600 cycles for B, with three other PASIDs' jobs
       filling the translation cache (DR-8). A round counts only when a
       write to the image was still open one cycle after the block took the
       request, and at least one round must count.
   * - ``tb_context``
     - A 2-CB TB of one PASID on context 5, then a 3-CB TB of another PASID
       on the same context back to back (DR-4), then two single-CB TBs on
       context 6 back to back (R-5).
   * - ``harq_retx``
     - K=40 and K=6144, rv0 then rv2 on one HARQ buffer back to back; the
       second must combine with the first's written image (R-3).
   * - ``fault_then_short``
     - A K=6144 job denied on its last input page, then short jobs of
       another PASID whose unreceived positions must be 0 (R-4).
   * - ``error_next_job``, ``error_next_job_dec1``
     - A K=512 job with DECERR on its input, and a K=1056 job submitted as
       soon as the first record is checked, while the failed job's rate
       dematcher may still clear its buffer. The scoreboard takes the
       second job on either pipeline.
   * - ``pasid_row_rewrite``
     - PASID change and valid clear of a row with four jobs queued are
       refused, a quota change is not; after the jobs retire the change is
       taken and the old PASID is refused (R-1).
   * - ``reset_mid_traffic``, ``reset_mid_traffic_dec1``
     - Reset with jobs in flight, then a portal write, a portal read, an APB
       read and an invalidation presented from the cycle reset rises. The
       write must be retried, the read answered with SLVERR, the APB read
       answered after exactly one wait state and the invalidation completed.
       New jobs then run.
   * - ``random_1`` to ``random_3``
     - Random sizes, filler, Ncb, E, k0, W, H, overlap, output format, HARQ
       flags, stop rule and interrupts over four PASIDs and four WQs, with
       random memory and translation latency and backpressure, 2 MB pages,
       privileged and non-deferrable writes, records at any byte offset and
       invalidations of whole PASIDs.
   * - ``cycle_function``
     - The record's engine cycles for P = 4, 8 and 16 (K=40, 48, 6144), with
       overlap off and on, equal the microarchitecture's function
       H (B/2 + L) or H B/2 + L, computed in the testbench (DR-11).
   * - ``throughput``, ``throughput_dec1``
     - 20 back-to-back K=6144 rate-1/3 jobs for each decoder pipeline (40
       at ``DEC_NUM`` = 2) with HARQ in and out, 11 half-iterations, W=32,
       no early stop, overlap off, from the first accepted portal write to
       the last record's B response, printed in Mb/s at 400 MHz. Fails below
       900 Mb/s for each pipeline, 1,800 Mb/s at ``DEC_NUM`` = 2 (DR-9).
   * - ``throughput_overlap``
     - The same with overlap on, reported without a threshold.
   * - ``throughput_host_latency``, ``harq_retx_host_latency``
     - ``throughput`` and ``harq_retx`` with every memory read and write
       answered after 300 to 600 cycles. The first fails below 900 Mb/s
       for each pipeline.
   * - ``portal_apb_irq``
     - Portal reads (one and four beats) get SLVERR with zero data; five
       malformed writes get SLVERR and are logged with code 1 and reason 1;
       APB errors for an unmapped address, a read-only register and a
       partial strobe; interrupts of several PASIDs follow their records.
   * - ``crc_pass_interleaved``
     - K=1056 and K=6144 with stop rule CB, overlap off and on. Noisy inputs
       are drawn until the model stops in an interleaved half-iteration
       before the maximum, and the job's record must show that count.
   * - ``privileged``
     - A row that requires privilege refuses an unprivileged write and runs
       a privileged one; a privileged write on an ordinary row runs too. The
       accesses and translation requests carry the privileged bit, and the
       records sit at unaligned addresses.
   * - ``encode_basic``, ``encode_basic_dec1``
     - Sixteen encode jobs on two work queues bound to the encoder: K=40 and
       K=6144 with filler, no CRC, CRC24A and CRC24B attached (down to one
       payload bit), E below K, E beyond Ncb (E up to 131,071, and Ncb = 2
       with one usable position), random k0, valid QPP coefficients outside
       the size table, H and W values that a decode job would refuse, and an
       interrupt. Output bytes with their guard band and every record word
       equal the model's, and the record's bytes and cycles equal
       ceil(E/8) and the encoder cycle function of the microarchitecture
       specification (section Encoder cost).
   * - ``encode_desc_errors``
     - Encode descriptors failing codes 2 to 7, 10 (every decode-only bit and
       two reserved bits) and 13, each followed by a good encode job, with F +
       24 >= K under CRC attach as code 3 and bad H and W accepted. An encode
       job with TB bits opens and closes no TB context, which decode jobs on
       context 5 then show. A decode opcode on an encoder queue and an encode
       opcode on a decoder queue are dropped when not deferrable, and a
       decode job with crc_attach and F + 24 >= K runs normally.
   * - ``encode_mixed_1`` to ``encode_mixed_3``
     - Random encode and decode jobs of four PASIDs on two decoder and two
       encoder queues, with memory backpressure (ready 30% to 70%), random
       latency, privileged writes, 2 MB pages, interrupts and invalidations
       of whole PASIDs. Records of each (PASID, WQ) come in submission order.
   * - ``encode_loopback``
     - The output of an encode job (K=40, 6144, 1056 and 512, with and
       without filler, CRC attach, Ncb and k0) is turned into LLRs of ±100,
       negative for a 1, and decoded with the same K, F, E, k0, Ncb, f1 and
       f2. The hard bits must equal the payload, and a CRC24B attached by the
       encoder must pass.
   * - ``encode_fault``
     - Encode jobs with a denied input page (after 200 bytes and at the first
       byte), a denied output page after 1,000 bytes, DECERR on the input and
       SLVERR on the output, each followed by a good job of another PASID.
   * - ``encode_bad_qpp``
     - Encode jobs whose f1 and f2 are no permutation (f1 even, f2 odd, both
       0) end with an OK record equal to the model's, write nothing past
       ceil(E/8) bytes and leave the next job's output correct. Their own
       output is not compared, because the specification leaves it
       undefined.
   * - ``encode_abort``
     - Abort of a row while the second of eight K=6144 encode jobs reads its
       input, with slow memory; the two last jobs must end ABORTED, and a
       decode job of another PASID runs on. After release the row encodes
       again. Then the same with an abort of the encoder queue.
   * - ``encode_back_to_back``, ``encode_back_to_back_busy``
     - 48 encode jobs of K=40 to 6144 on one queue with E from 1 to 131,071
       and random k0, so that short jobs follow long ones in the encoder's
       stages, on an idle host and with memory backpressure.
   * - ``encode_reset``
     - Reset with eight random encode jobs and a decode job pending, then
       encode and decode jobs run after the block is configured again.
   * - ``encode_throughput``
     - 20 back-to-back K=6144 rate-1/3 encode jobs (E=18,444, Ncb=18,528) on
       an idle host. The steady-state figure is the time from the first to
       the last of the 20 record B responses divided by 19, and the test
       fails above 900 cycles per job. It also prints the time from the first
       accepted portal write to the last record's B response.
   * - ``abort_drain``
     - Abort of a row with six K=6144 jobs: the two last, still queued, must
       end ABORTED and the others OK or ABORTED; a second command while one
       is busy gets PSLVERR; the row refuses writes until release. Then a
       drain of a WQ with jobs queued, which complete normally while new
       writes to the WQ are refused. Then an abort of that WQ with six
       jobs, the two last of which must end ABORTED.
   * - ``record_fault``
     - A job whose record page is denied: no record, one error-log entry
       with code 3 and the job's PASID, the error interrupt with the vector
       of ``ERR_VECTOR`` and PASID 0, and a following job runs.
   * - ``apb_first_cycle``
     - APB writes whose setup phase falls in the cycle in which reset
       rises, or one to three cycles later. Each must complete with the
       ``pslverr`` of a write made after reset and take effect: a salt
       period, an error vector and a staging row read back, writes to
       ``ID``, to an unmapped address and with a strobe clear are refused
       and change nothing, a ``CMD`` of operation 0 reports done, and a work
       queue enabled by the first write runs a job while a queue left
       disabled drops one. A write whose setup phase comes after the
       synchronizer takes exactly one wait state.
   * - ``harq_write_at_b``
     - The memory model in its write-at-B mode, with B responses 400 to
       1,500 cycles after the data. For K=40, 1056 and 6144, rv 0, 2, 3 and
       1 are sent back to back on one HARQ image, then on two images of two
       PASIDs at once. Outputs and final images must equal the model's, no
       read may overlap a write that waits for B, and at least one HARQ read
       must come within 256 cycles of the B responses of its image (R-3).
   * - ``harq_retx_write_at_b``, ``random_write_at_b``
     - ``harq_retx`` and ``random`` with the memory model in its write-at-B
       mode, so that a HARQ read that overtakes a write, or a record that
       comes before its data, is seen.
   * - ``salt_rotation``
     - Salt period 1, 14 long jobs of one PASID holding the decoder, and
       four more PASIDs that each submit a short job in each of eight
       rounds, with a dispatch between rounds. The testbench reads
       ``WQ_DEPTH`` around each write to learn how many dispatches came
       before its enqueue, ranks the dispatches in dispatch order and computes
       each bucket from the scheduler's hash and salt. At least three
       enqueues must hash away from a job of their flow that is still
       queued, records keep per-flow order, and every enqueue must fall in
       the salt steps that ``salt_hash_steps`` confirms.
   * - ``salt_hash_order``
     - Nine PASIDs each queue one job on a work queue while the decoder is
       held by 18 long jobs spread over three other queues, 6 to each, so
       that no flow reaches its limit of 8 places and a job left queued
       shows the decoder full. This runs once after reset and once after nine
       salt steps (salt period 1). The dispatch order must be the increasing bucket order from bucket 1 with
       bucket 0 last and shared buckets in enqueue order, with each bucket
       computed from the scheduler's hash and salt. This checks the
       testbench's hash that ``salt_rotation`` relies on.
   * - ``retry_no_state``
     - Deferrable writes retried for reasons 2 to 7, 9 and 10 (unknown and
       disabled PASID, privilege, opcode on the row and on an encoder
       queue, WQ mask, disabled and full queue, quota, drain of a row and of
       a queue). Each gets OKAY with BUSER 0 and changes only
       ``STAT_RETRIED`` and, for reasons 2 to 5, the error log (code 1, its
       reason, WQ and PASID). Queue depth, the row's outstanding count and
       ``STAT_ACCEPTED`` stay as they were, no record appears, and every
       PASID then runs a job. For the full queue, long jobs of two work
       queues fill the decoder, and neither bucket may hold more than 8
       of them.
   * - ``retry_store_full``
     - 530 short jobs of one PASID on one queue fill the descriptor store
       faster than the decoder empties it. A write of another PASID to
       another queue is then retried for reason 8 with the same checks as
       in ``retry_no_state``. An abort of the first PASID's row ends the
       queued jobs, and the rest run after release.
   * - ``invalidate_held_write``
     - Three rounds of an invalidation of a K=6144 job's HARQ image,
       requested right after its first HARQ write burst, with the memory
       model in its write-at-B mode, B responses 500 to 900 cycles after the
       data and three other PASIDs' jobs filling the translation cache. The
       testbench notes the writes to the image that are open when the block
       takes the request. At least one round must have one, and the
       completion must come after each of their B responses.
   * - ``enc_dec_one_pasid``
     - 36 encode and decode jobs of one PASID in one random stream on two
       decoder and two encoder queues, with HARQ images carried along each
       decoder queue, memory backpressure and interrupts. Records of each
       queue come in submission order.
   * - ``enc_k40_k6144_filler``
     - Sixteen encode jobs on one queue of an idle host, alternating K=40
       and K=6144 with filler and every CRC attach mode, at rate 1/3, with
       E below K, with E beyond Ncb and with random E and k0.
   * - ``dec_bad_qpp``
     - Decode jobs whose f1 and f2 put two lanes in one bank (K=40, 1056,
       6144 with overlap, and 512), each with a good job of another PASID
       posted once the bad job reads its input. The record must equal the
       model's with the QPP conflict flag, leaving only the CRC flags free,
       the HARQ image must equal the model's, nothing may be written past
       the output, and the good job's LLR output and HARQ image must equal
       the model's. Some of the good job's input beats must arrive between
       the bad job's last input beat and its first output write, that is
       while it decodes. With two pipelines, a K=6144 job (W=64, 16
       half-iterations) of a third PASID first decodes on pipeline 0, which
       leaves pipeline 1 with less work ahead, so the bad and the good job
       must both
       fill on pipeline 1, and the test fails if they do not. Only the two
       bank checkers of the QPP unit pass conflicts, from the bad job's
       first input read to its first output write; every other assertion
       stays on.
   * - ``rdm_harq_read_fault``
     - K=6144 jobs with HARQ in and out whose HARQ read is denied on its
       first page while the input arrives, the same with an input page
       denied as well (the input must be reported), and a HARQ read denied
       on its last page, which it reaches only while folding. Each record
       must equal the model's, and good jobs of another PASID follow.
   * - ``reg_reset_values``, ``reg_reset_values_dec1``
     - Every register of the register map read after the power-up reset and
       after a reset with jobs queued, entries in the error log, a command
       done and every read-write register set, against the reference
       model's register map of the build (read-write registers and
       statistics 0, the decoder statistics of each pipeline that the build
       has, ``ID``, ``CAPS`` with the pipeline count in bits 11:8 and
       ``VERSION`` 0x00010001 constants, ``STATUS`` 1 after the sweep,
       ``CMD_STATUS``, ``WQ_DEPTH``, ``ERRLOG_COUNT``, ``ERRLOG_HEAD`` and ``ERRLOG_PASID``
       0, and ``CMD`` and ``ERRLOG_POP`` 0 when read). All 256 table rows must read 0
       through the staging registers. Writes to read-only registers get
       PSLVERR and change nothing, all-ones writes read back only the
       specified fields, the outstanding count and the refused flag cannot
       be written, every partial strobe is refused, address bits 1 and 0 are
       ignored, and unmapped addresses (some of them aliases of mapped
       registers in higher address bits, and the statistics of pipeline 1
       in a build with one) get PSLVERR and change nothing.
       Last, two logged portal writes of non-zero PASIDs are read and popped
       from the error log, after which ``ERRLOG_HEAD``, ``ERRLOG_PASID``,
       ``ERRLOG_POP`` and, after a release command, ``CMD`` must read 0.
   * - ``id_version_reset``
     - ``ID`` and ``VERSION`` read as the first APB accesses after a
       power-up reset, an idle reset and two resets with jobs in flight. The
       first read has its setup phase in the cycle in which reset rises and
       the second follows it, with ``VERSION`` first after two of the four
       resets. Both must read the specification's values (``VERSION``
       0x00010001, release 1.1) without PSLVERR, the first after at least one wait state and the
       second after exactly one. Writes to ``VERSION`` (all ones, zero, a
       partial strobe, address bits 1 and 0 set, and one in the first cycle
       after reset) get PSLVERR, and every register of the map reads the same
       before and after them. Jobs run after the last reset.
   * - ``record_page_cross``
     - Ten jobs of two PASIDs whose records start 1 to 31 bytes before the
       end of a 4 KB page, the two pages mapped to physical pages that are
       not adjacent, with OK and DESC_ERROR records, a privileged write and
       interrupts. Each record byte must be at its physical address in the
       right page, the 64 bytes before and after the record untouched, and
       the record equal to the model's.
   * - ``harq_read_after_b``
     - Three K=6144 transmissions (rv 0, 2, 3) on one HARQ image posted at
       once, then, once the third has started, two of a K=1056 image in the
       same flow and two K=40 jobs of another PASID, all with HARQ in and
       out. The memory model holds the B responses of every HARQ image page
       for 500 to 1,000 cycles and answers the rest at once, in its
       write-at-B mode. From the logged read and B cycles of each line, and
       the dispatch order, the first HARQ read of each
       job must come after the last B response of every earlier job's HARQ
       writes, and every line of an image must be read and written once per
       job. At least one retransmission must have started its input while
       its predecessor's writes to the same image still waited for B.
       Outputs and images equal the model's (R-3).
   * - ``abort_points``
     - A K=6144 job with 16 half-iterations is aborted at four points:
       when 60% of its input has been requested with its HARQ read open,
       in the middle of its decode (half of its engine cycles after its last
       HARQ write response, with HARQ out), at its first HARQ write burst (a work-queue abort) and at its first output
       burst with slow memory handshakes. Each must end ABORTED, within
       2,000 cycles of the command (1,200 in the decode), with no write to
       the buffers that follow the stopped step, the input, HARQ or output
       stream in flight cut short of its last line, no write past its output,
       nothing outstanding when the command is done and no request later,
       and no record issued while one of its data writes waits for B. A job
       of another PASID taken during each abort and a job of the aborted
       row after release equal the model's, among them a punctured job
       whose HARQ image shows any LLR left in the deinterleave buffer.
       Last, a K=1056 decode job and a K=1056 encode job are aborted by
       their rows, and a K=2048 job with HARQ out by its work queue, each
       after the last B response of its data writes while its record waits
       for a 600-cycle translation. Such a job is not
       stopped, so it must end with its own status, that of the model's
       normal run (OK), and exactly one record equal to the model's. Its
       record must not have landed before the command was taken.
   * - ``throughput_write_at_b``
     - ``throughput`` with the memory model in its write-at-B mode, so that
       the output and HARQ data reach memory only with their B responses.
       Fails below 900 Mb/s.
   * - ``fair_share``
     - Two PASIDs in different buckets of one work queue with a quantum of
       300 cycles: 12 jobs of one (K=40, W=16, H=6, cost 226) queued before
       18 of the other (H=2, cost 94), while the decoder is held by jobs of
       two other queues whose input translations are withheld, since one
       bucket holds at most 8 decoder entries. Costs come
       from the reference model's cost function, and the dispatch order from
       the scheduler to job unit interface. Up to the dispatch that empties a
       flow, the two flows' decoder cycles must stay less than the quantum
       plus the larger cost apart, which deficit round robin guarantees and
       first-come service breaks after three jobs. The work queue has
       ``pr_enable`` with the page request pool of 7, so neither bucket
       reaches its limit of 8 decoder entries, which would end its turn
       and take its deficit.
   * - ``wrr_share``
     - Three work queues of the decoder with weights 3, 1 and 0 (which acts
       as 1) queue 12, 5 and 5 jobs of two PASIDs each, costing 94, 226 and
       160 cycles, behind a decoder held by jobs of queues 0 and 1, because
       one flow holds at most 8 places, with salt period 1. The two PASIDs
       must fall in different buckets of each of the three queues, so that
       no bucket reaches its limit. The queue of every dispatch, in dispatch order,
       must follow the weighted round robin rules (each queue keeps its
       turn for its weight in dispatches while it has jobs, then the next
       non-empty queue in index order takes over), and while all three are
       backlogged each queue's count after n dispatches must stay within
       its weight of n times its weight over the sum of the weights.
   * - ``deficit_carry``
     - Two flows in different buckets of one work queue, queued behind a
       decoder held by jobs of two other queues. With a quantum of 300, 5 jobs of cost 160 and 9 of cost 94
       must leave in the order that the carried deficit gives (two of the
       dearer jobs in each later turn), and with a quantum of 100, 3 jobs of
       cost 226 must each wait three turns while 6 jobs of cost 94 leave one
       a turn. The whole order of each queue is predicted by the deficit
       round robin rules with costs from the reference model.
   * - ``multi_pasid_full``
     - Five PASIDs on four decoder queues, three of them with limits of 1,
       2 and 3 descriptors, and a quota of 1 to 3 per row. In each of three
       phases the decoder is held by jobs of two other queues, each with
       its first input translation held back, and 12 random writes, one in eight
       not deferrable, are posted. While the decoder is held no descriptor
       leaves the store, so the testbench decides every answer, retries
       included, from the portal rules (queue limit, then quota) and counts
       the queue depths and outstanding counts itself. Once every thread
       has had an answer, ``STAT_ACCEPTED``, every ``WQ_DEPTH`` and every
       row's outstanding count must equal those counts. The translation is
       then released and every accepted job must have one record equal to
       the model's. At least one write must be retried for a full queue and
       one for its quota.
   * - ``sb_late_record``
     - A self-test of the scoreboard. A reset abandons a K=6144 job in its
       decode, and the test then writes an OK record of that job into host
       memory and hands the scoreboard a B response for its line, as a block
       whose reset left the record write pending would. The scoreboard must
       fail on the B response and again on the changed record bytes at the
       end, each failure being counted as caught instead of failing the
       test, and a job after the reset must run normally. The check was
       shown to fail this way, with a synthetic record fed to the
       scoreboard, not with a fault planted in a copy of the RTL. On the
       two-pipeline block both planted failures were caught (the B
       response 11 cycles after the reset, and the changed record bytes).
   * - ``enc_cost_share``
     - Eight PASIDs in eight buckets of one encoder work queue with a
       quantum of 1,100 cycles. Two send 80 small-matrix copy jobs (K=40,
       E=5,000, Ncb=192, cost function 152 cycles), two send 130 with
       E=640 (83 cycles, 16 by the release 1.0 function) and four send 14
       K=6144 rate-1/3 jobs (1,058 cycles). The encoder time of a job is
       the time from the previous encode record's B response to its own.
       Over the records that land between the last PASID's first dispatch
       and the first PASID's last dispatch, each PASID's share of encoder
       time must lie within 25% of 1/8, and Jain's index of the eight
       shares must be at least 0.95.
   * - ``salt_hash_steps``
     - Salt period 7 and 48 rounds, so that round r enqueues at salt step r
       of work queue 0. Steps 0 to 47 cover every step that
       ``salt_rotation`` (46 dispatches on queue 0 in all) and
       ``salt_hash_order`` can reach. In each round the
       engine is held as in ``multi_pasid_full``, the decoder by two work
       queues because one bucket holds at most 8 of its entries, seven
       PASIDs queue one job each on queue 0, and their dispatch order must be the
       increasing bucket order after the bucket served last, with each
       bucket computed from the scheduler's hash and salt. Every eighth
       round runs on the decoder, the others on the encoder.

For the throughput tests the memory answers in 20 to 40 cycles without
backpressure, which stands for an idle host, unless the test's line sets
other latencies. The other tests use the
models' random defaults.

Two decoder pipelines
~~~~~~~~~~~~~~~~~~~~~

The tests below need a build with two decoder pipelines and fail when
``CAPS`` gives another count. The record does not name the pipeline, so
they see the pipelines through ``STAT_DEC_JOBS(p)`` and ``STAT_DEC_BUSY(p)``
only, read before and after each step. Where a case needs a job on a given
pipeline, the test relies on the pipeline choice of the interface
specification (section Ordering): a job goes to the pipeline with the least
decode work ahead whenever that pipeline can take it, and of two that tie,
to the lower index that can take a fill, so a job sent to idle pipelines
goes to pipeline 0. The ``pipe_pick`` tests rely on the whole rule,
including the margin of work within which a job is not held for a busy
pipeline, and never on which of two idle pipelines takes a job.
Their latency bound of 1,000 cycles covers a K=40 job's 94 cycles of
decoder cost and the translations and memory round trips of its streams,
with the host latencies that they set (memory at most 20 cycles,
translation at most 30), and leaves the rest to the block's fixed
latencies. Inputs that must pass a
CRC are codewords of a random payload, encoded by the reference model's
encoder with the block's CRC24A or the CB's CRC24B in place. Each test
first checks its own CRC24A and CRC24B against the model's CRC attach. All
records, outputs and HARQ images are checked by the scoreboard as in every
other test.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - test
     - what it checks
   * - ``pipes_busy``
     - Four flows at once, twice: a 3-CB block with stop rule 2 on its last
       CB and a CB CRC stop in its middle CB, CB CRC stops with overlap and
       LLR output on zero and random HARQ images, noisy jobs without a stop
       rule (one with W=64 and 16 half-iterations), and K=40 next to
       K=6144. Both pipelines must start decodes, their sum must equal the
       jobs run, and their summed busy cycles must exceed the elapsed
       cycles, which only a run of both at once gives. Every last CB must
       report tb_crc_pass.
   * - ``short_past_long``
     - A K=6144 job with W=64, 16 half-iterations and no stop rule on
       pipeline 0, a K=40 job of its own flow in that pipeline's second
       input buffer, then 20 K=40 jobs of four other flows. All 20 records
       must land before the long job's record (DR-14). The decoder's share
       of the job table is 14 entries, so this needs each short job to
       retire on its own.
   * - ``tb_split``
     - A 2-CB block on context 7 whose first CB decodes for about 3,900
       cycles on pipeline 0 while the last CB (stop rule 2) fills pipeline
       1. Once the last CB has its input, the first CB's must still be the
       only decode started. While the last CB waits, a 3-CB block of the same PASID reopens context 7 with
       a K=40 first CB that ends before the waiting CB, and a block of
       another PASID runs on context 8. Every last CB must report
       tb_crc_pass.
   * - ``tb_abort_wait``
     - A 2-CB block whose first CB has E = 131,071, so that its front end
       keeps pipeline 0 busy while the last CB fills pipeline 1 and waits.
       A work-queue abort, then in a second phase a row abort, must report
       done, end both CBs ABORTED and let a job of another flow assigned
       behind the waiting CB run (DR-12). In a third phase the first CB
       faults on an input page instead, and in a fourth the last CB sits on
       another work queue, so that an abort of the first CB's queue stops
       the first CB alone. In both, the last CB must run to an OK record
       without tb_crc_pass, equal to the model's for a context that the
       first CB never folded. After each phase a new block on the same
       context must pass.
   * - ``harq_pair``
     - Retransmissions of one CB for K=40, 1056 and 6144: rv0 then rv2
       with HARQ in, rv0 then rv1 with HARQ out alone, rv0, rv2 and rv3
       chained, and the pairs of two PASIDs interleaved. The first
       transmission's input translation is held until the second reads its
       input, so the two meet on both pipelines (DR-13). Each case must
       start a decode on both pipelines.
   * - ``harq_pair_host_latency``, ``harq_pair_write_at_b``
     - ``harq_pair`` with every memory access answered after 300 to 600
       cycles, and with the memory model in its write-at-B mode with B
       responses 200 to 900 cycles after the data.
   * - ``pipes_reset``
     - A row abort while both pipelines hold K=6144 jobs of two PASIDs
       (at least one must end ABORTED, the other PASID's jobs run), then a
       reset while both hold jobs. A portal write and a read of ``CAPS``
       are presented in the cycle in which reset rises: the write must be
       retried and ``CAPS`` must give two pipelines. The pipeline
       statistics must read 0, and one job on each pipeline must run.
   * - ``table_full``
     - Eighteen long decodes, nine on each of two work queues, then ten
       encodes with E = 131,071. The test counts the jobs that have left
       their queues and have no record. Decode jobs alone must reach the
       decoder's share of 14 and stay within 15, one work queue's bucket
       must reach 8, and no bucket may pass 8. With both engines
       backlogged the count must reach 16 with at least two encodes and
       stay within 18, while an encode record lands. The count also takes in a descriptor that the scheduler holds
       at each dispatch port, which ``WQ_DEPTH`` no longer counts, so it is
       a bound and not the table's exact use.
   * - ``throughput_dual``
     - 40 back-to-back K=6144 rate-1/3 jobs with HARQ in and out, 11
       half-iterations, W=32, no early stop and overlap off, on an idle
       host, from the first accepted portal write to the 40th record's B
       response. Fails below 1,800 Mb/s.
   * - ``throughput_dual_overlap``, ``throughput_dual_host_latency``
     - The same with overlap on, and with every memory access answered
       after 300 to 600 cycles. Both report their figure without a
       threshold.
   * - ``throughput_field8``, ``throughput_field11``,
       ``throughput_field93``
     - ``throughput`` at ``DEC_NUM`` = 2 with the memory latencies of 300 to
       600 cycles fixed by each burst's address and direction
       (``+MEM_LATENCY_FIELD=N``), so that a change in the order of the
       requests draws no new latencies, and translations answered in 5
       cycles. Each fails below 1,686.7 Mb/s (``+RATE_FLOOR``). These three
       fields of 96 were the slowest for a choice that held a fill for the
       pipeline with the least work while the other one could take it.
   * - ``fair_dual``
     - Eight PASIDs in distinct buckets of one work queue (salt period 0,
       quantum 500) queue jobs of eight shapes behind a decoder held by
       jobs of two other queues, because one flow holds at most 8 places,
       and every job must still be queued at the release. Seven
       offer about 6,000 cycles of decoder time and one ten times that.
       Jobs are ranked by their first input read, which follows the rate
       dematchers' start order. Up to the last job of the first PASID to
       run out, the record cycles of each PASID, summed over both
       pipelines, must give Jain's index of at least 0.95. The rest of the
       heavy PASID's jobs is then aborted.
   * - ``pipe_pick_idle``
     - A K=6144 job (W=64, H=16, no stop rule) alone on the block, then,
       300 cycles into its decode, a K=40 job (H=2, W=16) of another flow.
       The short job must start on the other pipeline, and its record must
       land within 1,000 cycles of its portal write and before the long
       job's record.
   * - ``pipe_pick_stream``
     - The same long job, then 12 K=40 jobs of four other flows in six
       pairs 250 cycles apart, so that the second of a pair is dispatched
       while the first fills (at least one pair must show it). All 12 must
       start on the other pipeline and land before the long record, each
       within 1,000 cycles plus the cost of the short jobs still open when
       it was posted.
   * - ``pipe_pick_two_long``
     - Four long jobs (E = 8,000) of one flow and eight K=40 jobs of four
       others, posted back to back. The set must end within three quarters
       of the summed decoder cost, which one pipeline alone would need at
       least, and each pipeline must hold a job for at least one long
       decode.
   * - ``pipe_pick_page_wait``
     - A short job with block_on_fault, posted while a long job decodes,
       must go to the idle pipeline and wait there 10,000 cycles for its
       input page. A short job of a third flow must then start elsewhere
       and land before the page answer. Then a long job with
       block_on_fault decodes on one pipeline and a plain long job on the
       other, and a short job must start on the plain job's pipeline,
       although the other has less work ahead.
   * - ``pipe_pick_no_hold``
     - The long job of ``pipe_pick_idle``, then a K=40 job of a second
       flow with E = 12,000, which keeps the other pipeline's rate
       dematcher for several thousand cycles. When the long decode has
       about 800 cycles of cost left, a K=40 job of a third flow finds the
       filling pipeline with 94 cycles of work ahead and the long job's
       pipeline, which can take it at once, within 1,024 cycles of that.
       It must read its input within 400 cycles of its portal write, start
       its decode on the long job's pipeline and land before the second
       job, within 1,000 cycles plus the long job's cost left at its
       write. In a second phase the second job has E = 4,000 and the third
       is posted with about 2,500 cycles of long cost left, so it must wait
       for the filling pipeline and start there, and the long job's
       pipeline must start nothing more before the long record. The second
       job's output must come while the difference still exceeds 1,024
       cycles, or the test fails for a stimulus that missed its case.

``fair_dual`` queues 360 jobs of eight PASIDs (176 of the seven light
ones, 184 of the heavy one) behind 16 holding jobs, and about 45,600
cycles are simulated in all, which took about 70 seconds. The fairness
target of the requirements (4,000 jobs, salt rotation every 64 dispatches)
is measured in the scheduler testbench instead. At the top level those
jobs take at least 488,000 decoder cycles, about 244,000 simulated cycles
with both pipelines, or about six minutes at the rate of ``fair_dual``,
most of the ten minutes that ``make test`` aims at. With few jobs per
PASID, salt rotation can also leave two PASIDs in one bucket for a large
part of the run, and the index then shows that collision, which only
averages out over many rotations. ``fair_dual`` therefore uses distinct
buckets and no rotation, and checks that the scheduler's shares hold with
two pipelines drawing jobs.

The figures below were measured on commit 429877e on the two-pipeline top
by the runner of ``make test`` (``dv/scripts/run_tests.py --only`` with the
test's name), each at its registered seed.
Run by hand on the one-pipeline build (``dv/tb/top/top_dec1.f``), where a
long job must hold back the jobs behind it, ``short_past_long`` fails
because every short record lands after the long job's, and ``pipes_busy``
fails its checks of the second pipeline and of the summed busy cycles,
besides the ``CAPS`` check. ``pipe_pick_two_long`` fails there as well: its set
takes 20,584 cycles against the bound of 12,396 (commit 3e2133c).

.. list-table::
   :header-rows: 1
   :widths: 46 24 30

   * - figure
     - target or limit
     - measured
   * - throughput, overlap off (``throughput_dual``)
     - at least 1,800 Mb/s
     - 1,862.1 Mb/s (52,791 cycles)
   * - throughput, overlap on (``throughput_dual_overlap``)
     - reported
     - 2,083.2 Mb/s (47,189 cycles)
   * - throughput, host latency 300 to 600 cycles
       (``throughput_dual_host_latency``)
     - reported
     - 1,755.3 Mb/s (56,003 cycles)
   * - decodes per pipeline in the throughput tests
     - reported
     - 20 and 20
   * - Jain's index of decoder time (``fair_dual``)
     - at least 0.95
     - 0.9979
   * - short records before the long job's record (``short_past_long``)
     - 20 of 20
     - 20 of 20
   * - jobs out of their queues without a record (``table_full``)
     - decodes alone 14 to 15, both engines 16 to 18
     - 15 and 18
   * - short record beside a long decode (``pipe_pick_idle``, commit
       3e2133c, also seeds 24 to 26)
     - at most 1,000 cycles after its write
     - 384 cycles (377 to 396)
   * - stream of 12 short jobs beside a long decode
       (``pipe_pick_stream``, commit 3e2133c, also seeds 24 to 26)
     - each within 1,000 cycles plus the cost of the short jobs open
       before it, all before the long record
     - worst 964 cycles (942 to 991), least margin 412 cycles (385 to 453)
   * - four long and eight short jobs (``pipe_pick_two_long``, commit
       3e2133c, also seeds 24 to 26)
     - at most 12,396 cycles, three quarters of one pipeline's 16,528
     - 10,651 cycles (10,623 to 10,795)

Page requests
~~~~~~~~~~~~~

The translation agent keeps, per page, whether it is present and writable
and how a page request for it is answered (SUCCESS, INVALID or FAILURE,
after 50 to 5,000 cycles). For a write to a read-only page it invalidates
the page first and waits for the completion. It drops every outstanding
page request when reset asserts, and fails the test on a tag that names no
stream, a second outstanding request on a tag, more than ``PR_ALLOC``
outstanding, a wrong access or a page whose translation never lacked the
access. The reference model takes the same per-page answers, so records,
bytes and fault addresses stay exact. The scoreboard matches each page
request to its job and stream, compares each job's request count with the
model, fails any access at or past the faulting page while the stream
waits, and checks ``STAT_PR_SENT`` and ``STAT_PR_FAILED`` at the end.

=========================  ===================================================
test                       case
=========================  ===================================================
``pr_decode_absent``       input, HARQ read, HARQ write and output pages all
                           absent at first, with the fault-to-request and
                           SUCCESS-to-translation latencies (also ``_dec1``)
``pr_encode_absent``       an encode job likewise, with a read-only output
``pr_cow_harq``            copy-on-write of a HARQ page, the host
                           invalidating before it answers
``pr_older_answer``        an older read-only answer in flight or installed
                           when SUCCESS arrives
``pr_invalid_failure``     INVALID, FAILURE, code 3 and still denied after
                           SUCCESS on every stream (also ``_dec1``)
``pr_no_block``            a job without ``block_on_fault`` on an absent page
``pr_not_enabled``         ``block_on_fault`` without ``pr_enable`` (code 14)
``pr_alloc_one``           ``PR_ALLOC`` of 1 with several faulting streams
``pr_other_rate``          the other pipeline's rate while one waits 20,000
                           cycles on its output, then on a HARQ write, with a
                           later CB and a retransmission queued behind
``pr_pool_flow``           a ``pr_enable`` flow submitting short jobs behind
                           its waiting head while other queues run
``pr_pool_lower``          ``PR_POOL`` lowered while a descriptor waits at
                           the dispatch port
``pr_held_flow``           a job of another flow never held behind an output
                           page wait
``pr_tail_flow``           the same behind a HARQ write tail that faults
``pr_abort``               PASID and WQ aborts with a request outstanding and
                           with a stream waiting for allocation
``pr_invalidate``          an invalidation during the page request and during
                           the translation after SUCCESS
``pr_reset``               a reset with requests outstanding, an access in
                           the first cycle after it and a new fault on the
                           same streams (also ``_dec1``)
``pr_stray``               responses with no outstanding request
``pr_random_1``            random traffic with random absent and read-only
                           pages and answers (also ``pr_random_dec1``)
``pr_case_*``              one test for each top-level case of the
                           translation models (``dv/tests/cases``)
=========================  ===================================================

HARQ order
~~~~~~~~~~

In every top-level test a monitor ties each input read, HARQ read and HARQ
write burst to its job by AXI ID and physical page. It fails a HARQ write
request that is issued before the job's input and HARQ image have returned
every line with an OKAY response. When a job ends with a HARQ read fault,
the scoreboard requires no HARQ write page request, the model's count of
HARQ read requests and at most the model's count of input requests. The
memory model can hold or fail the next reads of a physical range, or fail
only the beats inside it. ``harq_largest``, ``harq_chain_mix`` and
``harq_held_image`` compare every line that an image touches with the
model, so that a write without its strobes shows in the bytes around the
image.

=========================  ===================================================
test                       case
=========================  ===================================================
``harq_write_after_read``  the last HARQ read burst of a K=1,024 job held
                           3,000 cycles while memory answers the rest at
                           once (also ``_dec1``)
``harq_read_error``        the same burst answered with SLVERR: no HARQ
                           write and the image unchanged (also ``_dec1``)
``harq_read_page_wait``    a HARQ read waiting 3,000 cycles for its second
                           page while its first page is read-only, answered
                           SUCCESS and then INVALID (also ``_dec1``)
``harq_image_wrap``        an image that wraps past address 0, and a later
                           job of the same PASID on its wrapped part whose
                           HARQ read must follow the earlier job's last HARQ
                           write response (also ``_dec1``)
``harq_largest``           K=6,144 with E = 131,071 and Ncb = 18,528, HARQ in
                           and out at redundancy version 0 and then 2, on a
                           fresh image and on an image of another PASID that
                           wraps past address 0, with the first read burst of
                           each image page held 5,000 cycles. Each job's
                           first HARQ write must follow its last read beat,
                           and both images must equal the model's
                           (also ``_dec1``)
``harq_chain_mix``         six K=2,048 jobs of one PASID on one image over two
                           work queues, with every combination of harq_in and
                           harq_out, then a K=1,024 image inside it and a K=40
                           image across its end. HARQ write responses come
                           200 to 900 cycles late, and a read that overlaps
                           an unanswered write fails. A K=1,056 job with
                           harq_in alone has its last image line held 3,000
                           cycles, and the next job on that image, which has
                           harq_out alone, must not read its input before
                           that line has returned. Records, LLR outputs and
                           the three images must equal the model's combining
                           in dispatch order (also ``_dec1``)
``harq_read_bus_error``    DECERR on the first beat of the image (K=1,024
                           after 1,500 cycles, K=6,144 at once) and SLVERR on
                           the last beat alone (K=2,048 at once, K=6,144
                           after 2,500 cycles). Each job must end with
                           BUS_ERROR on the HARQ read after exactly one error
                           beat, with no HARQ write and its image unchanged,
                           and a job that then combines with that image must
                           match the model. SLVERR on the last input beat,
                           and then on the first input beat 1,500 cycles
                           after DECERR on the first HARQ beat, must both be
                           reported on the input. With ``block_on_fault``,
                           DECERR on the first beat while the HARQ read
                           waits for its second page, answered SUCCESS 6,000
                           cycles after the request: the record must follow
                           the answer, with no translation request for the
                           page after it. Last, SLVERR on the last beat after
                           a SUCCESS answered 3,000 cycles late (also
                           ``_dec1``)
``harq_held_image``        a K=2,048 job whose HARQ write responses are held
                           3,000 cycles, and behind it on pipeline 0 a job
                           with a disjoint image: of another PASID on its own
                           image or at the same virtual address, or of the
                           same PASID with an image that starts at the next
                           byte. That job must read its input and image before
                           the job ahead has any HARQ write response, and must
                           not write its image before them. It must end well
                           and match the model when those responses are
                           SLVERR, when its image pages are moved and
                           invalidated while it waits, so that its write must
                           take the new translations, and when the job ahead
                           is aborted. An abort of its own row must end it
                           with ABORTED, no HARQ write and its image
                           unchanged, and later jobs must combine with both
                           images as the model does. The same hold is then met
                           by a reset, and again once the held job has issued
                           its first HARQ write burst with write data taken
                           slowly. No memory request may come in the 400
                           cycles after each reset, and jobs that combine with
                           the two images (one given new bytes, the other
                           taken as host memory holds it) must match the
                           model. At two pipelines a job whose input
                           translation waits keeps pipeline 1's rate dematcher
                           busy (also ``_dec1``)
=========================  ===================================================

Commands, rebinding and shared state
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These tests meet a command, a rebinding, a tag or a bus phase on state that
another job or access holds. The reference model refuses with code 1 a job
that the scoreboard saw the other engine dispatch, and the scoreboard finds
a job whose tag is not its own by its whole descriptor.

==========================  ==================================================
test                        case
==========================  ==================================================
``abort_output_command``    abort of a work queue at every second cycle from
                            200 to 470 cycles after two short decode jobs;
                            each point needs both records, ``CMD_STATUS``
                            done and a release that is taken, and the sweep
                            must meet an offered output command (also
                            ``_dec1``)
``rebind_to_encoder``       ``WQ_CFG`` engine change while the flow's first
                            job waits for a translation and a later one waits
                            at the dispatch port; records in write order
                            (also ``rebind_to_decoder`` and ``_dec1``)
``flow_table_share``        a long job's flow submits 20 short jobs, of
                            which exactly 8 jobs leave its queue, and
                            another flow's 4 short jobs, in another bucket,
                            must all have records before the long job's
                            flow's ninth job and, with two pipelines, before
                            the long job (also ``_dec1``)
``bucket_hold``             with the first job of each flow held at its
                            input translation, 12 jobs of one flow leave 4
                            queued and 6 jobs of another work queue all
                            leave, two PASIDs in one bucket leave 4 of 12
                            queued while a third bucket of the work queue
                            is served, 18 encode jobs of one flow take at
                            least 14 places, and a flow whose bucket changes
                            at a salt step after 8 dispatches gets none of
                            its next 8 jobs out, because its 8 held jobs
                            count in its new bucket, while 7 jobs of another
                            bucket of the work queue all leave (also
                            ``_dec1``)
``tag_repeat``              four jobs on three work queues and both engines
                            with tag 0 (also ``_dec1``)
``apb_read_wdata``          reads of ``ID`` and ``VERSION`` whose PWDATA
                            changes between the setup and access phases
==========================  ==================================================

Results
-------

The figures below come from the run of ``make test`` inside ``make ci`` in
a fresh clone of commit d155bf2 (4 tests at a time), in which 352 of the
353 registered tests passed and ``throughput_host_latency`` failed as a
known issue of the README. The README gives the other figures of the same
run.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - figure
     - target or limit
     - measured
   * - throughput, two pipelines, overlap off (``throughput_dual``)
     - at least 1,800 Mb/s
     - 1,862.3 Mb/s (52,787 cycles)
   * - throughput, two pipelines, overlap on (``throughput_dual_overlap``)
     - reported
     - 2,083.6 Mb/s (47,180 cycles)
   * - throughput, one pipeline, overlap off (``throughput_dec1``)
     - at least 900 Mb/s
     - 940.2 Mb/s (52,280 cycles)
   * - tests passing
     - all but the known issues
     - 352 of 353
   * - most reads and writes outstanding at the memory master
     - 64 and 32
     - 64 and 32

Every cover point of the table below was hit in the coverage run of the
same CI run.

Line and branch coverage
------------------------

``make coverage`` runs every registered testbench test (unit, bus-model,
memory-path, random-initial-state and top-level) but those listed under Runs
left out of coverage below, in a Verilator build with
line, branch and user coverage and assertions on, merges the passing runs and
checks each Verilog file of the shipped build (``rtl/lgz_fec.f``) against
90% of its lines and 90% of its branches. It runs in ``make ci`` beside the
other targets. The report ``build/coverage/report.txt``
gives one row per file, the cover points below with their counts, and every
missed line and branch.

The target fails on any of the following:

* a testbench that does not build, or a run that fails, crashes or passes
  its time-out (30 minutes of wall time);
* a function of the RTL or of a checker that reads module variables and is
  not listed in ``dv/coverage/impure.txt`` (see Build below);
* a file below 90% of its lines or branches;
* a cover point of the table below that no passing top-level run hit;
* a line of the coverage data or a cover line of a log that does not parse.

A test, file or cover point named in the README's known-issues list is
reported and does not fail. A test that fails in the coverage build alone is
listed in ``dv/coverage/known.txt`` instead, which only this target reads, so
``make test`` and ``make mutants`` still fail on it. A file that holds only instances and continuous
assignments has no line or branch that Verilator counts, and it passes once
a top-level run has passed, because that run elaborates every file of the
shipped build. The target ends with ``coverage: N passed, N failed``, where
the passed count is the number of passing runs and the failed count adds up
every failure above.

Build
~~~~~

The coverage build gives Verilator ``-fno-inline-funcs``. With tasks and
functions inlined, the top-level test dispatcher becomes one C++ coroutine
of about two million lines (a 131 MB source file), which the C++ compiler
could not build in the 23 GB of this machine. A trial that kept only the
tests' tasks out of line still took Verilator past 11 GB. With every task
and function out of line, the top-level model is 47 MB of C++ in 269 files,
and Verilator needs 0.4 GB and under a minute. Verilator 5.052 refuses ``no_inline`` for
single tasks in a control file, so the option applies to the RTL too.

Out of line, a function is not ordered by the module variables that it
reads. An ``always_comb`` is then not woken by a variable that only a called
function reads, and a clocked block can see a signal that only its task
reads with the value after the edge. Verilator flags each such function with
an IMPURE warning. The build keeps these warnings, and the runner fails a
testbench build on a flagged function in ``rtl/`` or ``dv/sva/`` that
``dv/coverage/impure.txt`` does not list with its reason. The listed RTL
functions read only their own locals, except ``out_bytes`` of ``lgz_qpp``,
which reads the input ``cfg_out_llr`` and is called only in a clocked
block. The function ``old_use`` of the DMA checker reads only variables
that the clocked block calling it writes. The functions of the job unit
checker read only their arguments, and the translation agent passes its
page request ports to its tasks as arguments. The warnings on the
testbenches and bus models are not checked, and not all of them were read.

The per-cycle code is compiled with ``-O1`` and the construction code with
``-O0`` (``--opt-fast`` and ``--opt-slow`` of ``dv/coverage/run_coverage.py``).
At ``-O0`` the top-level model builds faster but runs five to seven times
slower, which costs far more than it saves:

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - top-level testbench
     - all ``-O0``
     - all ``-O1``
     - chosen
   * - C++ compile, CPU time
     - 6.7 min
     - 10.3 min
     - 6.2 to 7.4 min
   * - ``smoke``, CPU time
     - 15.8 s
     - 3.4 s
     - 2.6 s
   * - ``throughput``, CPU time
     - 230 s
     - 34 s
     - 25 s

These were measured on a machine shared with other jobs (load average 10
to 50 on 8 cores), so wall times were up to three times the CPU times, and
CPU times vary by about a quarter between runs.

The script builds the top-level testbench first, with four compile jobs
(``--top-threads``), and the unit testbenches with two (``--threads``), but
no build gets more compile jobs than ``JOBS``. It starts each testbench's
runs as soon as that testbench is built, longest first by the times of the
previous run (``build/coverage/durations.txt``).
Without that file, as in a fresh clone, the runs start in the order of the
test lists.
Each testbench keeps only its binary after the build, to save disk.
Set ``COVERAGE_TESTS`` to a file of test names to run a subset. You can run
subsets into separate folders with ``--tests FILE --build FOLDER`` and merge
the folders with ``--report-only --add FOLDER``.

Exclusions
~~~~~~~~~~

An exclusion goes into ``dv/coverage/exclusions.txt`` as ``file | line range
| reason``, and only code that cannot run in the shipped build is excluded.
The list holds the constant functions of ``lgz_siso_acs``, ``lgz_siso_bmu``
and ``lgz_qpp.vh``, which only compute localparams and generate conditions,
the upper clamp of the tail systematic LLR in ``lgz_siso_tail``, which a
sign-extended 8-bit value cannot reach, and the zero that the flop builds of
the RAM wrappers return for a read past the last row. That read is asserted
never to happen (``lgz_ram_1r1w_chk``, ``lgz_ram_sp_chk``), and the zero only
gives the netlist a defined value for the equivalence proof.

Runs left out of coverage
~~~~~~~~~~~~~~~~~~~~~~~~~

A run may be left out of ``make coverage`` only when a coverage run of every
test (``make coverage-all``) shows that it hits no line, branch or cover
point that the kept runs miss. ``make coverage-all`` runs the left-out tests
too, and ``dv/coverage/coverage_gain.py`` then prints for each of them what
it adds beyond the kept runs, and fails if any adds something. With
``--propose SECONDS`` it suggests a new list, taking the longest runs
first, and with ``--write`` it writes that list to
``dv/coverage/left_out.txt`` (``test | reason``). Every test that is not in
that file runs in ``make coverage``, so a new test is measured until it is
listed. ``make coverage`` fails when the file names a test that is not
registered, or when the file and the table below do not name the same
tests.

The list was chosen from a coverage run of the 100 top-level tests of
``dv/tests/top.tests`` and ``dv/tests/init.tests`` on commit 95ce7e7 (the
coverage build is the same on later commits), made with
``run_coverage.py --tests`` and read when 37 runs had passed. From those
runs, ``coverage_gain.py --propose 100`` left out, longest first, each run of
100 s or more whose lines, branches and cover points all lie in the runs
still kept. Each run below was thus compared only with the kept top-level
runs, and every unit run and every top-level run not yet measured stays in
``make coverage``, so the kept set only grows. No left-out run adds a line,
branch or cover point, so the merged figures and the per-file verdicts of
``make coverage`` are those of all the runs. The seconds are those of that
run, on a machine loaded with other work. ``throughput_host_latency``, a
known issue, is not a candidate and keeps its treatment. A whole ``make
coverage-all`` was not run, so the unit runs were not examined.

.. list-table::
   :header-rows: 1
   :widths: 30 14 56

   * - test
     - coverage run
     - lines, branches and cover points its run hits, each also hit by a kept run
   * - ``enc_cost_share``
     - 673 s
     - 1848 lines, 1236 branches, 7 cover points
   * - ``throughput_dual_host_latency``
     - 247 s
     - 1926 lines, 1407 branches, 6 cover points
   * - ``throughput``
     - 235 s
     - 1922 lines, 1407 branches, 6 cover points
   * - ``throughput_write_at_b``
     - 230 s
     - 1922 lines, 1407 branches, 6 cover points
   * - ``throughput_overlap``
     - 220 s
     - 1923 lines, 1402 branches, 6 cover points
   * - ``throughput_dual_overlap``
     - 215 s
     - 1927 lines, 1402 branches, 6 cover points
   * - ``throughput_dual``
     - 208 s
     - 1926 lines, 1407 branches, 6 cover points
   * - ``harq_pair_host_latency``
     - 197 s
     - 1939 lines, 1450 branches, 10 cover points
   * - ``harq_pair_write_at_b``
     - 190 s
     - 1944 lines, 1452 branches, 10 cover points
   * - ``random_2``
     - 179 s
     - 1967 lines, 1485 branches, 21 cover points
   * - ``throughput_dec1``
     - 149 s
     - 1922 lines, 1405 branches, 6 cover points
   * - ``table_full``
     - 142 s
     - 2141 lines, 1585 branches, 11 cover points
   * - ``throughput_host_latency_dec1``
     - 140 s
     - 1922 lines, 1407 branches, 6 cover points
   * - ``tb_abort_queued``
     - 125 s
     - 1974 lines, 1471 branches, 12 cover points
   * - ``encode_throughput``
     - 120 s
     - 1813 lines, 1199 branches, 4 cover points

Measured coverage
~~~~~~~~~~~~~~~~~

One run of ``make coverage`` inside ``make ci`` (8 jobs, a fresh clone of
commit 64bc65a, whose RTL is that of commit 429877e) took 1,496 s from the
start of the run, beside the other targets. Its passing runs (15 long runs
that add no line, branch or cover point are left out by
``dv/coverage/left_out.txt``) cover 2,542 of 2,558 lines (99.4%) and 2,022
of 2,030 branches (99.6%) of the 74 RTL files, every file reaches 90% of
its lines and branches, and every cover point of the table below was hit.
The lowest files are ``lgz_rdm.v`` (91.4% of lines), ``lgz_dec_prep.v``
(92.3% of branches) and ``lgz_sfq_free.v`` (92.9% of branches). The
report lists every missed line and branch (``build/coverage/report.txt``).

An earlier run had found two causes of failure only in this build, both
fixed: two unit testbenches assigned one variable with blocking and
non-blocking assignments, which Verilator refuses, and the SISO's lane 0
ran its acquisition steps from its power-up alpha values, which the alpha
bound assertion caught with Verilator's random start state (the lane now
loads its known start vector at the first acquisition pair; the tests
``init_siso_lane_k40`` and ``init_siso_k6144`` of ``dv/tests/init.tests``
fail without that fix).

Cover points
------------

Each test prints the cover points it hit (``cover: name count``). The
testbench counts them itself, because covergroup results are not portable
across the simulators that run it. ``make coverage`` adds up these lines
over the passing top-level runs, lists every point of the table below with
its count, and fails when one of them is not hit or a cover line does not
parse.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - cover point
     - meant to be hit by
   * - ``lanes_4``, ``lanes_8``, ``lanes_16``
     - ``cycle_function``, ``random_*``
   * - ``output_hard``, ``output_llr``
     - ``k40_k6144_filler``
   * - ``filler_not_byte_aligned``
     - ``k40_k6144_filler``, ``e_beyond_ncb``
   * - ``e_below_k``
     - ``e_below_k``
   * - ``e_repeats``, ``ncb_limited``
     - ``e_beyond_ncb``
   * - ``harq_in``, ``harq_out``
     - ``smoke``, ``harq_retx``
   * - ``overlap_on``, ``overlap_off``
     - ``same_job_predecessors``, ``cycle_function``
   * - ``stop_1_early``, ``stop_2_early``
     - ``tb_context``, ``random_*``
   * - ``stop_1_interleaved_half``, ``crc_pass_interleaved_overlap``
     - ``crc_pass_interleaved``
   * - ``stop_fail``, ``tb_crc_pass``, ``tb_multi_cb``
     - ``tb_context``, ``random_*``
   * - ``desc_error_2`` to ``desc_error_13``
     - ``desc_errors``
   * - ``fault_stream_1``, ``fault_stream_2``, ``fault_stream_3``
     - ``fault``, ``fault_then_short``, ``rdm_harq_read_fault``
   * - ``bus_error_stream_1``, ``bus_error_stream_4``
     - ``fault``
   * - ``irq``
     - ``smoke``, ``portal_apb_irq``, ``multi_pasid``
   * - ``pages_2m``
     - ``random_*``
   * - ``privileged``, ``record_unaligned``
     - ``privileged``, ``random_*``
   * - ``portal_retry``, ``portal_drop``
     - ``multi_pasid``, ``desc_errors``, ``pasid_row_rewrite``
   * - ``reads_overlapped``
     - every test with more than one read outstanding
   * - ``translation_denied``
     - ``fault``
   * - ``invalidation``, ``invalidation_under_harq_write``
     - ``invalidate``, ``random_*``
   * - ``aborted``
     - ``abort_drain``
   * - ``enc_crc_none``, ``enc_crc24a``, ``enc_crc24b``, ``enc_k40``,
       ``enc_k6144``, ``enc_filler``, ``enc_e_below_k``, ``enc_e_repeats``,
       ``enc_ncb_limited``, ``enc_qpp_not_table``,
       ``enc_output_partial_byte``, ``enc_payload_partial_byte``
     - ``encode_basic``, ``encode_mixed_*``
   * - ``enc_desc_error_2`` to ``enc_desc_error_7``, ``enc_desc_error_10``,
       ``enc_desc_error_13``
     - ``encode_desc_errors``
   * - ``enc_fault_stream_1``, ``enc_fault_stream_4``,
       ``enc_bus_error_stream_1``, ``enc_bus_error_stream_4``
     - ``encode_fault``
   * - ``enc_aborted_after_start``
     - ``encode_abort``
   * - ``apb_write_after_reset_0`` to ``apb_write_after_reset_3``
     - ``apb_first_cycle``
   * - ``read_behind_b``
     - ``harq_write_at_b``
   * - ``salt_rotation_queued``
     - ``salt_rotation``
   * - ``salt_hash_order``
     - ``salt_hash_order``
   * - ``retry_reason_2`` to ``retry_reason_10``
     - ``retry_no_state``, ``retry_store_full``
   * - ``retry_queue_full_random``
     - ``multi_pasid_full``
   * - ``salt_hash_steps``
     - ``salt_hash_steps``
   * - ``qpp_conflict``
     - ``dec_bad_qpp``
   * - ``invalidation_waits_for_write``
     - ``invalidate_held_write``
   * - ``aborted_at_input``, ``aborted_at_decode``,
       ``aborted_at_harq_write``, ``aborted_at_output``,
       ``aborted_with_record_pending``
     - ``abort_points``
   * - ``wrr_weighted_turns``
     - ``wrr_share``
   * - ``deficit_carry_quantum_300``, ``deficit_carry_quantum_100``
     - ``deficit_carry``

Design review cases
-------------------

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - case
     - top-level test
   * - DR-1
     - ``k40_k6144_filler``, ``throughput``
   * - DR-2
     - ``same_job_predecessors``
   * - DR-3
     - none at the top level (rate dematcher unit tests)
   * - DR-4
     - ``tb_context``
   * - DR-5
     - none at the top level (decoder core tests and assertions)
   * - DR-6
     - ``high_rate_after_low_rate``
   * - DR-7
     - ``desc_errors`` (code 6)
   * - DR-8
     - ``invalidate`` and ``invalidate_held_write``, with the
       live-translation checks of the memory model
   * - DR-9
     - ``throughput``
   * - DR-10
     - none at the top level (SISO unit test and bound assertion)
   * - DR-11
     - ``cycle_function``
   * - R-1
     - ``pasid_row_rewrite``
   * - R-2
     - none at the top level (scheduler unit test)
   * - R-3
     - ``harq_retx``, ``harq_retx_host_latency``, ``harq_write_at_b``,
       ``harq_retx_write_at_b``, ``harq_read_after_b``, ``harq_largest``,
       ``harq_chain_mix``
   * - R-4
     - ``fault_then_short``
   * - R-5
     - ``tb_context``
   * - R-6
     - none at the top level (SISO and decoder core tests)
   * - R-7
     - ``same_job_predecessors``, with the model check and the accuracy
       study
   * - R-8
     - ``crc_pass_interleaved``
   * - R-9
     - ``cycle_function``

Random initial state
--------------------

The tests of ``dv/tests/init.tests`` start one unit, or the whole block
(``init_top_smoke``), from random register and memory values, seeded by the
test's seed, and then run a normal test through reset. They check that
every piece of control state is cleared by the reset and that nothing
depends on an initial value. A checker that samples before the first clock
edge has passed stays quiet for that edge, because with a random start the
asynchronous reset may only act at the first edge in simulation. Such
checkers take their enable from the shared module ``lgz_first_edge`` in
``dv/sva``.

Mutants
-------

``make mutants`` applies the 64 deliberate test bugs of
``dv/mutants/mutants.tsv`` to copies of the RTL, one at a time, and runs
each against its test. Sixteen of them (M37 to M52) were drawn for the
units that changed in release 1.1. Eleven (M53 to M63) were planted by
hand in the lines that the latest changes of release 1.2 mended, which are
the command cancel of the DMA streams, the HARQ write order and image store
of the rate dematcher, the scheduler's pass-over of a work queue held by
the other engine, the job unit's compare of wrapping HARQ images and the
scheduler's limit of decoder places per bucket. Three more (M64 to M66)
were planted by hand in the per-flow count of held decode jobs, and two
(M67, M68) in the job unit's choice of decoder pipeline by work ahead. Each
was killed by its test when run on its own. In the integration run of
commit 64bc65a, ``make mutants`` killed 55 of the 64 rows, six were proved
equivalent, two are waived and M50 survived without a proof.
``dv/mutants/README.rst`` describes the draw, the planted rows and the
rules, and the README's known-issues list names the rows that survive.

CI time
-------

``.ci/run`` runs ``make ci``, which must end within 120 minutes on a CI
machine with two cores. CI aims at half an hour, and the present goal is
75 minutes, with room for the tests of release 1.2. You measure it on
two cores of a larger machine in a fresh clone with::

   env JOBS=2 HOME=$(mktemp -d) taskset -c 0,1 bash .ci/run

Set ``JOBS`` as shown, because ``make`` takes its default from ``nproc``,
which ``taskset`` does not change.

Layout of the run
~~~~~~~~~~~~~~~~~

``dv/scripts/ci.sh`` starts ``make lint``, ``make elab``, ``make test``,
``make coverage``, ``make formal`` and ``make mutants`` at once and prints
each target's log when that target ends, with its time from the start of
the run. The four runners share ``JOBS`` slots, the files of
``build/ci/slots`` that ``CI_SLOTS`` names. Each simulation, coverage
build, proof, planted fault and mutant holds a slot while it runs, so no
more than ``JOBS`` of them run at once, and a core that one target leaves
idle goes to another. A runner waits in line for a slot, so the targets
take turns. Lint and elab read the design once each and take no slot. A
target started on its own, outside ``make ci``, is limited by its own job
count alone, as before.

A mutant's simulation ends at its first error (``MUTANT_SIM_ARGS`` in
``tools/tools.mk``), since one error already kills it. M41, whose FIFO
checkers report in every cycle, took 196 s before and 1 s in the run
below. The proofs of equivalent mutants run in the workers beside the
other rows instead of one after another at the end.

Measured run
~~~~~~~~~~~~

One ``.ci/run`` of a fresh clone of commit 95ce7e7 ran on cores 0 and 1,
with the command above, while other work ran on the machine's other six
cores. That commit had two weaknesses that later commits remove. It ran the
simulator with ``--threads 1 --repeat``, which kept each test on
one core but made the top-level tests slower: the first 22 of them took
2,806 s against 2,340 s in the run of commit 0f49221 below, 20% more, so
``tools/tools.mk`` keeps the simulator's default threads again. Its slots
were taken by polling, so a runner that freed a slot took it again at
once, and the other runners waited: ``make test`` had ended 9 tests after 56
minutes, and the top-level coverage build had not started after 70.
The slots are now handed out in turn. ``make coverage`` ran every test,
because no run was yet listed as left out.

The run had not ended when this was written. The table gives each
target's state after 120 minutes, the length of CI's limit.

.. list-table::
   :header-rows: 1
   :widths: 30 20 50

   * - target
     - ended after
     - result
   * - ``make lint``
     - 254 s
     - 4 passed, 0 failed
   * - ``make elab``
     - 15 s
     - 1 passed, 0 failed
   * - ``make mutants``
     - 4,192 s
     - 47 passed, 0 failed, and M50 survived as a known issue. M28 waited
       about 55 minutes for a slot.
   * - ``make formal``
     - 5,684 s
     - 72 passed, 0 failed
   * - ``make test``
     - not ended
     - 337 passed, 0 failed and 1 known issue of 353 tests
   * - ``make coverage``
     - not ended
     - 18 builds and 272 of 347 runs passed, 0 failed, and
       ``throughput_host_latency`` failed as a known issue. The top-level
       build had just ended and its runs had started.

Earlier runs on two cores, with the targets one after another: release 1.0
took 31 minutes. Commit 0f49221 took 2,871 s in ``make test`` and 2,547 s
in ``make coverage``, and ``make formal`` took 1,080 s alone (commit
30689a2), which with the mutants gave an estimate of about 112 minutes.

Where the time goes
~~~~~~~~~~~~~~~~~~~

The run cannot end before the work of its slots, divided by the two cores,
is done. Summed over the items, from the runs above and
``dv/formal/times.txt``, that work is:

.. list-table::
   :header-rows: 1
   :widths: 50 25 25

   * - work
     - seconds of one core
     - source
   * - ``make test``, 353 tests
     - about 5,700
     - 5,741 s summed over the 338 tests of commit 0f49221
   * - ``make coverage``, 18 builds
     - 2,428
     - CPU time of the builds in the run above, 678 s of them for the
       top-level build
   * - ``make coverage``, 347 runs
     - about 2,200
     - commit 0f49221, 2,172 s summed
   * - ``make formal``, 26 proofs and 46 planted faults
     - 2,158
     - ``dv/formal/times.txt``
   * - ``make mutants``, 48 rows and 6 proofs
     - about 1,340
     - 334 s of rows and 1,006 s of proofs in the run above

That is about 13,800 s, or 115 minutes on two cores, before lint and elab.
Laying the targets side by side takes away only the idle cores at the end
of each target. To end under 75 minutes, the run must lose about 4,800 s
of this work, and to keep room for the tests of release 1.2, which may add
about 20 top-level tests, under 55 minutes about 7,200 s.

Two other means were measured and gave little. A prebuilt shared library of
the C model, loaded with ``-sv_lib``, did not let the simulator keep the
top-level design in its cache (the cache folder stayed empty), and that
design compiles and reaches time 0 in about 3 s, so a cache could save
about 2 minutes of the run at most. The top-level test
``harq_pair_write_at_b`` took 110 to 120 s of CPU time with the default
threads, with ``--threads 1`` and with ``--threads 1 --repeat``, on a loaded
machine.

Leaving runs out of ``make coverage`` (see Runs left out of coverage) is
the largest saving left in the scripts. The 15 runs listed there took
3,269 s of the 5,310 s of the 37 top-level coverage runs read, on a loaded
machine. They were listed after the run above and are not in its figures.
A testbench whose every run is left out is no longer built. Even if half
of the coverage runs and builds were left out, the work would be about
11,500 s, or 96 minutes on two cores, because ``make test`` alone is about
48 minutes of work and ``make formal`` 18. The 75-minute goal needs less
simulation work per top-level test or fewer such tests, shorter proofs, or
a second machine.

Not yet covered
---------------

The following are not checked at the top level:

* Fairness over the requirements' case (eight PASIDs, 4,000 jobs, salt
  rotation), which the scheduler testbench measures with one decoder
  stand-in (``sfq_fair``) and with two whose decoder time is summed
  (``sfq_fair_two``). ``fair_share`` checks two flows of one work queue
  without salt rotation.
* The order between the flows of a work queue while its salt rotates and
  other queues compete. ``wrr_share`` runs that case, but checks only the
  queues' share and the per-flow order.
* The rate dematcher's cycle budget, which is not visible at the ports.
* The accuracy study against a floating-point decoder.

These weaknesses of the top-level tests are known:

* The dispatch order comes from the scheduler to job unit interface inside
  the block, so a scheduler that dispatches in a wrong order is caught only
  by the tests that predict the order (``fair_share``, ``wrr_share``,
  ``deficit_carry``, ``salt_hash_order``, ``salt_hash_steps``), not by the
  model comparison.
* When a reset abandons a decode job, the decode jobs dispatched after it
  that already have records are still checked, without the abandoned job's
  effect on a shared HARQ image or TB context. ``harq_held_image``
  uses two HARQ images again after a reset, but only once the model has
  taken their bytes from host memory, and no test shares a TB context
  across a reset.
* The model takes a job aborted by a command to have passed validation, so
  its TB context is opened or closed. The specification does not say
  whether a queued job that a command ends at dispatch is validated, and no
  test aborts a CB of a TB that another job then continues.
* ``STAT_DEC_BUSY`` is checked only between bounds, and per pipeline only
  when the jobs never overlapped, because the record does not say which
  pipeline ran a job.
* ``enc_cost_share`` takes the interval between encode records as a job's
  encoder time, which holds only while the encoder is never idle, and its
  25% bound is the testbench's own.

* ``dec_bad_qpp`` takes the bad job's decode to lie between its last input
  beat and its first output write, because no port shows it. The bank
  checkers stay relaxed until that write, so they do not check the first
  cycles of the good job's decode if it starts earlier.
* ``fair_share`` checks a bound, not the exact dispatch order, and only
  deficit round robin inside one work queue (``wrr_share`` checks weighted
  round robin between work queues).
* ``wrr_share`` checks weighted round robin only between queues whose
  jobs all wait before the first dispatch, and only on the decoder. Its
  prediction takes the first turn to go to the queue after the one served
  last, which the scheduler specification implies but does not state for
  the queues of a held engine.
* ``deficit_carry`` checks two flows of one work queue without salt
  rotation, and a scheduler that drops the carried deficit fails its second
  case only through the cycle watchdog, because the dearer flow never runs.
* ``multi_pasid_full`` predicts each portal answer only while the engine is
  held, so a full-queue check never meets a dispatch of the same queue.
  Between the phases the block decides alone, and only the final counts,
  the records and the per-(PASID, WQ) order are checked.
* ``salt_rotation`` infers dispatches from ``WQ_DEPTH`` reads. The hash and
  salt that it uses are confirmed at steps 0 to 47 of work queue 0 by
  ``salt_hash_steps``, but only through queues that are empty between
  rounds, so no job is parked there. That test leaves out flows that hash
  to the bucket served last, because the specification does not say
  whether a bucket that empties and fills again keeps its turn.
* ``invalidate`` and ``invalidate_held_write`` need a write that is still
  open when the block takes the invalidation request, so a block that
  holds ``inv_req_ready`` low until its writes drain would fail them.
* ``abort_points`` times its decode abort from the last HARQ write response
  of the job, after which the microarchitecture specification starts the
  decode, plus half of the job's engine cycles by the cost function. The
  start delay is not visible at the ports, and the test checks only that no
  output was written by then, so the abort may still fall a few hundred
  cycles off the middle. Its limits on the record's delay (2,000 and 1,200
  cycles) are the testbench's own, since the specification gives no figure.
* ``abort_points`` checks that a stopped stream ends short of its last
  line, not how many bursts it still issues after the command, and it does
  not check the HARQ image of an aborted job, which the specification
  leaves open.
* ``harq_held_image`` takes the abort rule (a job is stopped at the
  next DMA burst boundary) to mean that a job that has issued no HARQ write
  burst issues none after the abort, and so requires its image unchanged.
  It sets no bound on the delay of the ABORTED record, which waits for the
  held HARQ write responses of the job ahead on the pipeline, because the
  specification gives no figure.
* The reference model has no abort timing, so ``abort_points`` takes the
  status of a job caught between its last data write response and its
  record from the model's normal run of the job. The test only reports
  whether the record write had already been issued when the abort came,
  and counts the cover point ``aborted_with_record_pending`` when it had
  not.
