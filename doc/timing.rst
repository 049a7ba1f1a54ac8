Timing
======

The block runs on one clock of 400 MHz (2,500 ps). Synthesis times it at
the ASAP7 slow corner (RVT cells, SS libraries) against the constraints in
``syn/lgz_fec.sdc``: 50 ps clock uncertainty, and a maximum delay of 500 ps
and a minimum of 50 ps on every input and output port. Layout describes how
``rst_n`` is timed. All figures below are synthesis estimates of the
layout, without place and route. Unless a row says otherwise, they were
measured while ``rst_n`` was still untimed.

You measure a unit with ``make synth SYNTH_TOP=<unit>`` and the whole block
with ``make synth``. The log in the build folder gives the cell count, the
slack and the latest path. When one path misses the clock by far, synthesis
relaxes the whole clock and builds every other path to that relaxed aim, so
the whole-block figure names one path and hides the rest. Fix that path
first, then synthesize again.

Units
-----

====================================  =========  =========  ===========  ===================================================
make target                           cells      registers  worst slack  worst path
====================================  =========  =========  ===========  ===================================================
``make synth SYNTH_TOP=lgz_portal``   73,133     17,212     +15 ps       ``ptab_row`` to ``u_table.set_wqmask``
``make synth SYNTH_TOP=lgz_sfq``      84,762     17,655     +9 ps        ``fsm_bucket`` to ``drr_deficit``
``make synth SYNTH_TOP=lgz_csr``      5,379      1,475      +76 ps       ``paddr`` to ``csr_rdata_s1``
``make synth SYNTH_TOP=lgz_job``      44,019     13,301     +26 ps       ``u_start.rdm_desc`` to ``u_start.g_work.buf_work``
``make synth SYNTH_TOP=lgz_dma``      165,858    35,015     +1 ps        ``u_atc.inv_first`` to ``u_atc.slot_stale``
``make synth SYNTH_TOP=lgz_rdm``      629,244    182,749    +30 ps       ``u_llr.ptr`` to ``u_walk.s2_index``
``make synth SYNTH_TOP=lgz_siso``     293,106    63,541     +4 ps        ``g_lane[2].u_lane.acq_use_store`` to ``g_lane[6].u_lane.acq_reg``
``make synth SYNTH_TOP=lgz_qpp``      325,000    110,510    +24 ps       ``u_wr_master.middle_even_q`` to ``u_wr_master.sorted_even_q``
``make synth SYNTH_TOP=lgz_enc``      203,092    66,037     +0 ps        ``u_in.word_index`` to ``u_in.word_crc_a``
``make synth SYNTH_TOP=lgz_enc_rm``   146,665    48,251     +38 ps       ``u_sel.s1_row`` to ``u_sel.s2_ya``
====================================  =========  =========  ===========  ===================================================

Each row was measured after the last change of its unit, and before clock
gating, but for ``lgz_sfq`` and ``lgz_job``. These two were measured with
clock gating, which ``make synth`` now applies by default, ``lgz_sfq`` on
commit f37c620 and ``lgz_job`` on commit 429877e, in 78 s and 28 s with two
threads (``JOBS=2``). On commit f37c620 ``lgz_job`` gave 44,167 cells and
+11 ps on the same path.
The latest path of ``lgz_qpp`` runs through the second half of the write
master sort. Before the sort settings and read selects of the unit had a
reset, the same target gave +50 ps with 325,782 cells, and the synthesis
reported outputs that the netlist leaves unknown after reset. It no longer
reports them. A run that also reset the output buffer's selects, which the
RTL does not, gave +48 ps with 325,106 cells. ``lgz_enc`` meets with no
picosecond to spare because synthesis spends spare time on area, and the
same run estimates about 616 ps to spare in a build for speed. The
``lgz_enc_rm`` row was once +100 ps, synthesized from a file list of the
rate matcher's own files, and is now measured with the block's file list
like the others.

Whole block
-----------

==============  =========  =========  ===========  ======================================================
make target     cells      registers  worst slack  worst path
==============  =========  =========  ===========  ======================================================
``make synth``  1,410,442  505,816    +28 ps       ``u_dec.u_siso.u_win.beta_ctrl`` to
                                                   ``u_dec.u_siso.g_lane[0].u_lane.beta_reg``
==============  =========  =========  ===========  ======================================================

This row is the RTL of release 1.0 with clock gating (82,735 gates, area
343,035.5 um2). The same RTL but for the VERSION register, the scheduler's
size-derived search and the top-level wire names gave +8 ps with 1,409,763
cells, and without clock gating +6 ps with 1,834,646 cells (Clock gating).
Earlier runs without gating gave +11 ps (1,844,223 cells, the RAM
wrappers' zero read alone), +63 ps (1,835,699 cells, with a reset of the
QPP output buffer's selects as well, which the RTL no longer has) and
+20 ps (1,838,058 cells, all but the deinterleave buffer's change, latest
path in the encoder's CRC word share), and before that +1 ps with 1,809,315
cells.

The block is synthesized with the encoder, its rate matcher's linear copy,
the QPP unit's read path change and registered output buffer write port,
the scheduler's cost stage, the lane 0 start fix and acquisition at lane
borders. Before the last two changes the same target gave +29 ps with
1,863,322 cells. With them the count fell by 54,007 cells (the output
buffer alone by about 20,600) and the slack by 28 ps. The synthesis spends
spare time on area, so its slack moves by tens of picoseconds between
runs. Before the linear copy and the QPP change the same target
gave +45 ps with 1,847,606 cells, and with them +13 ps. After the lane 0
start fix one run missed by 77 ps on the encoder's CRC24A loop
(``u_enc.u_in.crc_a`` to itself), where the 64-bit update was built small
and slow. The input stage now computes each word's share of both CRCs one
stage ahead, which the CRC's linearity allows, so that the loop holds only
the 24 register bits, and the block meets the clock again. Before the encoder joined, the same target gave +39 ps with
1,573,244 cells; the table of the latest path of each kind below is from
that run.

The estimate report of the same synthesis, which ``make synth`` does not
print, gives the latest path of each kind. No path runs from an input port
straight to an output port.

==================  ===========================================================  ======
kind                latest path                                                  slack
==================  ===========================================================  ======
register to         ``u_dec.u_siso.u_win.beta_ctrl`` to                          +39 ps
register            ``u_dec.u_siso.g_lane[0].u_lane.beta_reg``
port to register    ``paddr`` to ``u_csr.csr_rdata_s1``                          +281 ps
register to port    ``u_job.u_rec.state`` to ``irq_pasid``                       +298 ps
==================  ===========================================================  ======

Before the changes below the block missed the clock by 2,001 ps, and the
synthesis named the scheduler's bucket search (``u_sfq.fsm_wq`` to
``u_sfq.fsm_bucket``). The estimate report showed four failing paths:

========================================================  ===========  ==============================================
path                                                      slack        cause
========================================================  ===========  ==============================================
``u_sfq.fsm_wq`` to ``u_sfq.fsm_bucket``, ``drr_bucket``  -2,001 ps    next-bucket search over 64 buckets in one cycle
``paddr`` to ``u_portal.u_table.row_pasid``               -1,938 ps    table write decoded and written in the APB
                                                                       access cycle
``u_dma.u_wqueue.read_ptr`` to ``m_wdata``                -470 ps      write data port driven through a multiplexer
``paddr`` to ``prdata``                                   -322 ps      APB read data combinational from the address
========================================================  ===========  ==============================================

The fixes took two rounds of whole-block synthesis, each measured with
``make synth``:

=====  ==============================================================  ===========
round  change                                                          worst slack
=====  ==============================================================  ===========
1      APB access registered, one wait state                           +58 ps
2      scheduler bucket search over two cycles, W channel registered   +39 ps
=====  ==============================================================  ===========

The APB path was the true miss. Once it met, the relaxed aim was lifted and
the scheduler's search met the clock as well, so round 1 already closed
timing. Round 2 still cuts the other three paths, which met only by a
small margin in the units alone, and leaves more room for the encoder and
for layout. The two whole-block figures differ by 19 ps, less than 1% of
the period, while the latest path stays in the SISO.

Two decoder pipelines
---------------------

``make synth`` builds the block as the RTL gives it by default, with two
decoder pipelines (``DEC_NUM`` = 2), and with clock gating.

==============  =======  =========  =========  ==========  ===========  ============================================================
make target     RTL      cells      registers  area (um2)  worst slack  worst path
==============  =======  =========  =========  ==========  ===========  ============================================================
``make synth``  c86c339  2,526,174  895,291    611,892.4   +37 ps       ``u_enc.u_in.word_index[1]`` to
                                                                        ``u_enc.u_in.word_crc_a[23]``
``make synth``  429877e  2,532,523  895,270    612,380.1   +78 ps       ``u_enc.u_in.word_index[2]`` to
                                                                        ``u_enc.u_in.word_crc_a[23]``
``make synth``  f37c620  2,526,350  895,269    611,859.1   +35 ps       ``u_sfq.u_deficit.g_macro.tile_rsel_q[1]`` to
                                                                        ``u_sfq.drr_deficit[7][24]``
``make synth``  dd5d301  2,521,413  894,580    611,019.9   +15 ps       ``g_pipe[0].u_dec.u_siso.u_win.alpha_load_acq`` to
                                                                        ``g_pipe[0].u_dec.u_siso.g_lane[12].u_lane.alpha_reg[43]``
``make synth``  1da2180  2,508,931  892,263    595,960.5   +27 ps       ``g_pipe[1].u_dec.u_siso.u_win.alpha_code`` to
                                                                        ``g_pipe[1].u_dec.u_siso.g_lane[9].u_lane.alpha_reg[43]``
``make synth``  0a86134  2,521,322  889,928    596,041.0   +6 ps        ``g_pipe[0].u_dec.u_siso.u_win.beta_ctrl`` to
                                                                        ``g_pipe[0].u_dec.u_siso.g_lane[5].u_lane.beta_reg``
==============  =======  =========  =========  ==========  ===========  ============================================================

The block meets the clock. The first row is the RTL of commit c86c339,
which holds a decode job for a lighter pipeline through the first 256
cycles of its rate dematcher's busy stretch, and after that only beyond
1,024 cycles of difference in work ahead. Its latest path is the encoder's
CRC word share, as in the second row. Its run used three threads
(``make synth JOBS=3``) on a machine loaded with simulations, and
synthesis gated 783,238 register bits with 148,157 clock gates, 1,146 bits
keep a multiplexer beside their gate. The RTL of commit 80d8e9c, with the
1,024-cycle margin alone, gave +12 ps and 2,526,915 cells, its latest path
in the SISO window control. It gives the same three warnings on
the macro branch of the RAM wrappers. The second row is the RTL of commit 429877e,
which sends a decode job on a tie of work ahead to the lower pipeline that
can take it. Its latest path is the encoder's CRC word share. Its run took
7.7 minutes with three threads (``make synth JOBS=3``) and peaked at
9.1 GB. Synthesis gated 783,099 register bits with 148,135 clock gates,
1,043 bits keep a multiplexer beside their gate, and 6,141 bits in sets
too small for a gate keep their multiplexers alone. It warns three times
that the macro branch of a RAM wrapper can read past its last tile row,
and gives no warning on the constraints.

The third row is the RTL of commit f37c620, which sends each decode job
to the pipeline with the least decode work ahead and counts a flow's held
decode jobs in its current bucket. Its latest path runs from the read
select register of the scheduler's deficit store to a deficit register,
where the older rows end in a SISO window control path. Its run took
6.7 minutes with three threads and peaked at 9.3 GB. Synthesis gated
783,231 register bits with 148,155 clock gates, 1,146 bits keep a
multiplexer beside their gate, and 6,009 bits keep their multiplexers
alone, with the same three warnings. The two commits differ only in the
job unit's start of a decode job, away from both latest paths. Synthesis
spends spare time on area, and why the latest path moved was not
examined.

The fourth row is the final RTL of release 1.2, with the job table
share of the scheduler and the registered window values of the SISO
window control. Its run took 8.1 minutes with three threads (``make synth
JOBS=3``) and peaked at 9.5 GB. Synthesis gated 782,549 register bits with
148,121 clock gates, and 1,146 bits keep a multiplexer beside their gate.
The first five rows are timed with the reset as Layout describes, so only
the path from ``rst_n`` into the synchronizer is untimed. The run of the
fifth row took
8.4 minutes with two threads (``make synth JOBS=2``) and peaked at 8.0 GB.
Synthesis gated 780,332 register bits with 147,575 clock gates, and 1,146
bits keep a multiplexer beside their gate, against 56 in the sixth row.
Why that count grew was not examined. The synthesis kept both registers of
the synchronizer single and gave no warning on the constraints. Its
netlist, timed as written with the same constraints, has no path from
``rst_n`` and has timed paths from the synchronizer's last stage to the
reset pins (recovery) and to synchronous uses of the reset, such as
``u_portal.u_aw.count``. Those slacks are not figures of the block,
because synthesis leaves the reset net unbuffered for layout (Paths
between units).

The sixth row was timed with ``rst_n`` untimed, on the release RTL with
the encoder's start port registered (Large units). Synthesis gated 778,651
register bits with 147,324 clock gates (Clock gating). The run took 16
minutes with three threads (``make synth JOBS=3``) and peaked at 9.5 GB,
on a machine shared with
simulations and coverage builds. An earlier start of it was ended by the
machine's out-of-memory killer after 3 minutes. The RTL of commit d155bf2,
the release RTL but for the encoder's cost registers and start port, gave
+10 ps with 2,493,912 cells, 889,675 registers and 594,242.4 um2 and the
same path (to lane 3) in 34 minutes. Why the count grew by 27,410 cells
with these encoder changes was not examined. The RTL of commit 30689a2,
before the change of the job unit's context checks and the rate dematcher's
setup cycle, gave +136 ps with 2,499,908 cells, 889,674 registers and
594,592.2 um2 and the same path, and the first run at two pipelines, on
commit 2fa502f, gave +38 ps with 2,516,487 cells. Synthesis trades spare
time for area, and why the estimate moved between these runs by more than
their RTL changes suggest was not examined. The one-pipeline build
(``DEC_NUM`` = 1) was not synthesized whole.

On commit 30689a2 a second run of the same synthesis from a script wrote a
byte-identical netlist, and its estimate report gives the latest path of
each kind. No
path runs from an input port straight to an output port.

==================  ===========================================================  ======
kind                latest path                                                  slack
==================  ===========================================================  ======
register to         ``g_pipe[0].u_dec.u_siso.u_win.beta_ctrl`` to                +136 ps
register            ``g_pipe[0].u_dec.u_siso.g_lane[0].u_lane.beta_reg``
port to register    ``paddr`` to ``u_csr.csr_rdata_s1``                          +522 ps
register to port    ``u_job.live`` to ``inv_req_ready``                          +309 ps
==================  ===========================================================  ======

Paths between units
~~~~~~~~~~~~~~~~~~~

``make synth-paths`` times the netlist of ``make synth`` as it stands and
gives the worst path from each unit to each other unit. The units are the
instances of the top level, with the rate dematcher and the decoder of each
pipeline counted apart, and without the reset synchronizer. The netlist is
flat, so a unit is the set of its registers and macros, found by the prefix
of their instance names, and each clock gate counts with the unit of the
registers that it clocks. Every one of the 147,326 gates clocks registers
of one unit alone. Synthesis may keep one register for two equal ones in
different units, so a path can start in a unit other than the one whose RTL
drives it (``u_sfq.arrival_valid`` stands for the register block's own copy
of the portal's accept event).

The run took 38 minutes 38 seconds at 2.8 GB (``make synth-paths JOBS=4``)
on the netlist of commit 30689a2. It was not repeated on the release RTL.
Two of its pairs changed since: the rate dematcher now forms the HARQ
image's last byte one cycle after its start (``u_job`` to
``g_pipe[p].u_rdm``), and the encoder registers its start port before any
use (``u_job`` to ``u_enc``). Of the 90 ordered pairs, 49 have no path
at all, and the 41 below have one.

===================  ===================  =========  ==============================================================
from                 to                   slack      worst path
===================  ===================  =========  ==============================================================
``u_portal``         ``u_sfq``            -31 ps     ``u_portal.p1_wq`` to ``u_sfq.arrival_bucket``
``u_portal``         ``u_csr``            +793 ps    ``u_portal.p1_set`` to ``u_csr.csr_retry_s1``
``u_sfq``            ``u_portal``         +318 ps    ``u_sfq.w_disp`` to ``u_portal.queued``
``u_sfq``            ``u_job``            -735 ps    ``u_sfq.dec_disp_valid`` to a clock gate of ``u_job``
``u_sfq``            ``u_csr``            -244 ps    ``u_sfq.arrival_valid`` to ``u_csr.stat``
``u_job``            ``u_portal``         +500 ps    ``u_job.target_index`` to ``u_portal.u_table.row_count``
``u_job``            ``u_sfq``            +1,590 ps  ``u_job.target_index`` to ``u_sfq.arrival_valid``
``u_job``            ``u_csr``            -367 ps    ``u_job.stat_dec_start`` to ``u_csr.stat_dec_jobs``
``u_job``            ``u_dma``            -306 ps    ``u_job.target_index`` to a clock gate of ``u_dma``
``u_job``            ``u_enc``            -541 ps    ``u_job.enc_start_desc`` to ``u_enc.cost_real``
``u_job``            ``g_pipe[0].u_rdm``  +30 ps     ``u_job.rdm_desc`` to ``g_pipe[0].u_rdm.job_harq_last``
``u_job``            ``g_pipe[0].u_dec``  +617 ps    ``u_job.entry_state`` to
                                                     ``g_pipe[0].u_dec.u_itc.u_stream.state``
``u_job``            ``g_pipe[1].u_rdm``  +30 ps     ``u_job.rdm_desc`` to ``g_pipe[1].u_rdm.slot_last``
``u_job``            ``g_pipe[1].u_dec``  +980 ps    ``u_job.target_index`` to ``g_pipe[1].u_dec.u_itc.rd_run``
``u_csr``            ``u_portal``         -6,906 ps  ``u_csr.stage_pasid`` to a clock gate of ``u_portal``
``u_csr``            ``u_sfq``            +388 ps    ``u_csr.wq_engine`` to ``u_sfq.wrr_credit``
``u_csr``            ``u_job``            +1,317 ps  ``u_csr.err_enable`` to ``u_job.enc_count``
``u_dma``            ``u_job``            +1,154 ps  ``u_dma.u_rec.u_walk.state`` to ``u_job.u_rec.state``
``u_dma``            ``u_enc``            +541 ps    ``u_dma.u_ewr.done_valid`` to ``u_enc.ctx_ended``
``u_dma``            ``g_pipe[0].u_rdm``  +301 ps    ``u_dma.g_pipe[0].u_hrd.active`` to
                                                     ``g_pipe[0].u_rdm.u_hunpack.u_fifo.write_ptr``
``u_dma``            ``g_pipe[0].u_dec``  +1,104 ps  ``u_dma.g_pipe[0].u_owr.u_walk.state`` to
                                                     ``g_pipe[0].u_dec.u_itc.u_stream.state``
``u_dma``            ``g_pipe[1].u_rdm``  +222 ps    ``u_dma.g_pipe[1].u_hrd.u_out.count`` to
                                                     ``g_pipe[1].u_rdm.u_hunpack.u_fifo.write_ptr``
``u_dma``            ``g_pipe[1].u_dec``  +1,469 ps  ``u_dma.g_pipe[1].u_owr.u_walk.state`` to
                                                     ``g_pipe[1].u_dec.u_itc.u_stream.state``
``u_enc``            ``u_job``            +631 ps    ``u_enc.enc_done_job`` to ``u_job.entry_bytes``
``u_enc``            ``u_dma``            -441 ps    ``u_enc.out_state`` to ``u_dma.u_ewr.u_buf.ram_count``
``g_pipe[0].u_rdm``  ``u_job``            +322 ps    ``g_pipe[0].u_rdm.state`` to ``u_job.u_desc_ram`` macro
``g_pipe[0].u_rdm``  ``u_csr``            +1,963 ps  ``g_pipe[0].u_rdm.init_done`` to ``u_csr.csr_rdata_s1``
``g_pipe[0].u_rdm``  ``u_dma``            -843 ps    ``g_pipe[0].u_rdm.state`` to a clock gate of ``u_dma``
``g_pipe[0].u_rdm``  ``g_pipe[0].u_dec``  +981 ps    ``g_pipe[0].u_rdm.u_fold.inw_valid`` to
                                                     ``g_pipe[0].u_dec.u_qpp.u_inbuf.g_buf[0].u_sys_even`` macro
``g_pipe[0].u_rdm``  ``g_pipe[1].u_rdm``  +772 ps    ``g_pipe[0].u_rdm.slot_first`` to
                                                     ``g_pipe[1].u_rdm.cmp_lead_hi_less``
``g_pipe[0].u_dec``  ``u_job``            +386 ps    ``g_pipe[0].u_dec.u_itc.pend_state`` to ``u_job.entry_state``
``g_pipe[0].u_dec``  ``u_dma``            -200 ps    ``g_pipe[0].u_dec.u_itc.dec_done_job`` to a clock gate of
                                                     ``u_dma``
``g_pipe[0].u_dec``  ``g_pipe[1].u_dec``  +1,026 ps  ``g_pipe[0].u_dec.u_itc.dec_done_job`` to
                                                     ``g_pipe[1].u_dec.u_itc.rd_run``
``g_pipe[1].u_rdm``  ``u_job``            +483 ps    ``g_pipe[1].u_rdm.state`` to ``u_job.u_desc_ram`` macro
``g_pipe[1].u_rdm``  ``u_csr``            +1,961 ps  ``g_pipe[1].u_rdm.init_done`` to ``u_csr.csr_rdata_s1``
``g_pipe[1].u_rdm``  ``u_dma``            -534 ps    ``g_pipe[1].u_rdm.state`` to
                                                     ``u_dma.g_pipe[1].u_hwr.u_buf.ram_count``
``g_pipe[1].u_rdm``  ``g_pipe[0].u_rdm``  +777 ps    ``g_pipe[1].u_rdm.slot_last`` to
                                                     ``g_pipe[0].u_rdm.cmp_trail_hi_less``
``g_pipe[1].u_rdm``  ``g_pipe[1].u_dec``  +1,283 ps  ``g_pipe[1].u_rdm.u_fold.inw_sel`` to
                                                     ``g_pipe[1].u_dec.u_qpp.u_inbuf.g_buf[1].u_par1`` macro
``g_pipe[1].u_dec``  ``u_job``            +455 ps    ``g_pipe[1].u_dec.u_itc.dec_done_valid`` to
                                                     ``u_job.entry_bytes``
``g_pipe[1].u_dec``  ``u_dma``            -303 ps    ``g_pipe[1].u_dec.u_itc.dec_done_valid`` to a clock gate of
                                                     ``u_dma``
``g_pipe[1].u_dec``  ``g_pipe[0].u_dec``  +676 ps    ``g_pipe[1].u_dec.u_itc.dec_done_valid`` to
                                                     ``g_pipe[0].u_dec.u_itc.u_stream.state``
===================  ===================  =========  ==============================================================

This timing takes the cells as synthesis wrote them, with ideal clocks and
wires by fan-out. Synthesis leaves the sizing of cells on late paths and the
buffers of wide nets to layout, and counts them only in its estimate, which
gives +136 ps for every path of the block. The same netlist timed as it
stands gives -388,943 ps as its worst slack. So a pair can miss the clock
here and meet it in the estimate, and the 12 negative pairs do. Each of
them was read in full, and its missing time lies in cells of small drive
strength.

==============================  =========  =====  ==========  ===================================================
pair                            slack      cells  widest net  what takes the time
==============================  =========  =====  ==========  ===================================================
``u_csr`` to ``u_portal``       -6,906 ps  9      259 pins    one inverter drives a PASID bit to the table write
                                                              of ``u_portal`` (10.6 ns slew)
``g_pipe[0].u_rdm`` to          -843 ps    9      390 pins    ``state`` of the rate dematcher through nets of
``u_dma``                                                     116, 390 and 76 pins into a clock gate enable
``u_sfq`` to ``u_job``          -735 ps    3      48 pins     decode dispatch handshake into clock gate enables
``u_job`` to ``u_enc``          -541 ps    29     19 pins     encoder cost from the descriptor, adders of small
                                                              cells
``g_pipe[1].u_rdm`` to          -534 ps    18     11 pins     a NOR2 of the smallest size drives 50 fF, then the
``u_dma``                                                     count of the HARQ write buffer
``u_enc`` to ``u_dma``          -441 ps    15     11 pins     the same in the encoder write buffer
``u_job`` to ``u_csr``          -367 ps    40     3 pins      ripple increment of a 32-bit decode job counter
``u_job`` to ``u_dma``          -306 ps    17     76 pins     ``target_index`` through a 76-pin net into a clock
                                                              gate enable
``g_pipe[1].u_dec`` to          -303 ps    10     76 pins     end of a decode through another 76-pin net into a
``u_dma``                                                     clock gate enable
``u_sfq`` to ``u_csr``          -244 ps    42     25 pins     ripple increment of the 32-bit accept counter
``g_pipe[0].u_dec`` to          -200 ps    13     76 pins     the same net and gate as ``g_pipe[1].u_dec``
``u_dma``
``u_portal`` to ``u_sfq``       -31 ps     29     41 pins     bucket hash with the salt of the work queue, 674 ps
                                                              in three cells of 24 to 41 pins
==============================  =========  =====  ==========  ===================================================

In seven of the twelve pairs a cell of the smallest size drives a net of 41
to 390 pins, and in six of these the stages on nets of 16 pins or more take
longer than the pair misses by. The other five pairs are chains of 15 to 42
cells of the smallest sizes, on nets of at most 25 pins: the encoder cost,
the two write buffer counts and the two 32-bit counters. Layout buffers the
wide nets and sizes the cells of late paths, and the estimate counts both.
No path between units misses the clock in the estimate, so no RTL was
changed for them. No layout of the whole block has timed these paths after
sizing and buffering.

Changes for timing
------------------

The register block registers every APB access in the first cycle of its
access phase and answers in the second, so ``pready``, ``prdata`` and
``pslverr`` come from registers. The read data is chosen from ``paddr`` in
the first cycle. Writes, table requests, commands and error log pops are
decoded from the registered address and take effect at the end of the
second cycle, so the table write in ``lgz_portal_table`` starts from
registers and no longer from ``paddr``. The table and its refusal rules are
unchanged.

The scheduler splits its search for the next non-empty bucket over two
states. ``S_SCAN`` registers the work queue's busy map, the busy buckets
above the current one and one summary bit per group of eight.
``S_TURN`` then finds the first busy group and the first busy bucket in it.
The deficit carried by the new bucket is read in a state of its own
(``S_DEFICIT``) from the registered bucket number, and the turn starts in
``S_LOAD``. A dispatch takes one cycle more when a bucket keeps its turn and
two more when a new turn starts. The order and the deficit accounting are
those of the scheduler document.

The memory master drives W from an output register with a skid register
behind it. The write buffers and the write queue see a ready that is the
skid register's empty flag, so ``m_wready`` no longer reaches the buffers,
and a burst moves one beat per cycle while ``m_wready`` is high.

The scheduler takes ``enq_*`` into an arrival register before its update
pipeline. The portal still raises ``enq_valid`` in the cycle of its
decision, and its counts of queued descriptors and used slots still change
in that cycle. The descriptor reaches the store one cycle later. The bucket
hash is computed at the port with the salt of that cycle, so a salt step in
between does not move the job. The job cost is computed from the arrival
register, because the cost logic takes most of a cycle and missed the clock
by 51 ps in a layout of ``lgz_sfq`` when it sat behind the port's 500 ps
input delay. A slot counted by the
portal is always free when the enqueue lands, because the portal counts it
first and a slot is freed only after its job left the store.

The register block takes the portal's events (``ev_accept``,
``ev_retry``, ``ev_malformed``, ``ev_drop``) and its log entries into
registers before the statistics counters and the error log. The job unit's
log entries take the same register stage, so a portal entry still goes
ahead of a job entry from the same cycle. Statistics and log entries
therefore appear one cycle after the event.

The portal's table reads the four ways of a set in the cycle the write
issues and keeps them for the decision in the next cycle. A table write in
the issue cycle to one of those rows is taken from the write data, so the
decision sees the same rows as before. The outstanding-job count is still
read in the decision cycle.

Layout
------

The block has about 1.4 million cells after synthesis, far more than one
layout run can take, so every unit is laid out alone, and the five largest
units also sub-unit by sub-unit (Unit results). Each run uses the same
configuration (``syn/config.mk``) and the same constraints
(``syn/lgz_fec.sdc``), and the make variable ``PNR_UNIT`` chooses the unit
or sub-unit::

    make pnr PNR_UNIT=lgz_csr

The target synthesizes the unit with the RAM macros in place
(``LGZ_MACROS``), runs the stock OpenROAD-flow-scripts flow for ASAP7 from
that netlist to the finished layout, prints the results below and proves the
routed netlist equal to the RTL. The runs lie in ``build/pnr/<unit>``. The
flow times the slow (``WC``) and fast (``BC``) corners, with the RAM
macros' libraries added to both.

The constraints time ``rst_n`` as the output of the block's reset
synchronizer, launched by ``clk``, with a maximum input delay of 500 ps and
a minimum of 50 ps (``syn/lgz_fec.sdc`` gives the reasons). In a unit, the
recovery and removal checks of every register with an asynchronous reset
are therefore timed at both corners, and so are the synchronous uses of the
reset, such as ``s_awready`` and the FIFO write enables of ``lgz_portal``.
In the whole block (``make synth``) ``rst_n`` reaches only the
synchronizer, whose first stages take it asynchronously, so that path alone
is untimed, and the release from the synchronizer's last stage is timed
like any register path. Synthesis reads the same file and times recovery
as well. ``syn/pnr_corners.tcl`` writes the worst recovery and removal
slack of each corner with the number of reset pins, and the worst recovery
path at WC and removal path at BC, to ``7_corners.log``.

The configuration goes beyond the flow's defaults in these settings:

* The flow's macro placer keeps a halo of 10 um (``MACRO_PLACE_HALO``) on
  the pin edge of each macro, and about 0.1 um on its other edges.
* After the macro placer, every macro is moved by less than one track
  pitch (``syn/pnr_macro_tracks.tcl``, run as ``POST_MACRO_PLACE_TCL``).
  Its pins then lie on the M4 tracks, and the nearest M5 track runs 12 nm
  outside the pin edge, so no M5 track crosses the pins. The script stops
  the run if a moved macro would overlap another or leave the core.
* The M6 power straps stop short of the pin edge of every macro.
  ``PRE_PDN_TCL`` (``syn/pnr_strap_block.tcl``) blocks M6 over a band along
  each pin edge while the power grid is built, from 2 um outside the edge
  (the row halo) to 2 um inside it, and ``POST_PDN_TCL``
  (``syn/pnr_strap_release.tcl``) removes the blockages, so signal wires
  still use M6 there. Over the rest of the macro the M6 straps run on.
* The power grid (``syn/pnr_pdn.tcl``, ``PDN_TCL``) is the platform's grid
  with a ring on M5 and M6 around the core, and every strap runs on to the
  ring. The ring lies outside the core, so the die keeps 3 um around it
  (``CORE_MARGIN``) instead of the flow's 1 um. Power grid, below,
  describes the grid and its IR drop.
* Before global routing, ``syn/pnr_pin_edge.tcl`` (``PRE_GLOBAL_ROUTE_TCL``)
  blocks M5 over a strip along the pin edge of every macro (RAM macros
  below). The strip covers the gap between the pin edge and the macro's M4
  obstruction, ends 24 nm short of the edge, so the M5 track just outside
  the edge stays free, and keeps clear of the M5 supply straps. The script
  stops the run if a macro has signal pins on more than one edge.
* Hold is repaired with 20 ps in hand (``HOLD_SLACK_MARGIN``), because
  without it ``lgz_csr`` ended at -1 ps of hold slack at the fast corner
  after detailed routing. ``lgz_sfq`` is repaired with 40 ps, because
  detailed routing took more than 20 ps of hold slack at the write data of
  its descriptor store macros. The whole ``lgz_qpp`` is repaired with
  100 ps (commit d6a26e0), because after global routing the wire estimate
  to a write data pin of its extrinsic store was 73 ps slower than the
  routed wire, and a repair with 40 ps left -11 ps there (Large units).
* ``lgz_dma`` is laid out at a utilization of 30% (``CORE_UTILIZATION``),
  because at 40% its hold buffers filled most of the rows between its 134
  macros, and detailed routing could not finish (Large units).
* A second hold repair runs after the clock tree (``syn/pnr_hold.tcl``),
  twice, each time with a limit of one new buffer per cell. The minimum
  port delays count from the ideal clock edge while the tree puts 150 to
  750 ps of latency at the registers, and the 50 ps uncertainty holds for
  hold too, so nearly every input path and many short register paths need
  padding. The flow's own repair stops at 20% and left ``lgz_job`` at
  -169 ps. With clock gating the enable multiplexers no longer count among
  the cells, and the former limit of 60% stopped ``lgz_qpp_gen`` at -9 ps
  of hold slack, with 6,197 buffers for 6,580 cells.
* Synthesis gates the clock of every register that loads under an enable
  (Clock gating, below), so the configuration frees the library's clock
  gates (``DONT_USE_CELLS`` keeps the platform's other barred cells) but
  for their DC kind. In the first gated ``lgz_qpp_outbuf`` layout the
  repair sized 1,024 gates up to that kind, and the router closed a ring of
  M1 around the clock pin of each, which counts as a fault among fixed
  shapes.

``syn/pnr_report.py`` reads the flow's reports of each unit (the finish
metrics, the router's DRC report and metrics, the final report's log and
the per-corner slack that ``syn/pnr_corners.tcl`` writes) and fails when
one is missing or a line does not parse. A unit passes when every net is
routed, the router leaves no violation and no fault among fixed shapes
(which it counts apart from its violations), both supply nets are
connected, the worst static IR drop at WC is at most 31 mV, no setup or
hold slack is negative at either corner, and the proof ends in equivalence.
A unit that has asynchronous reset pins also fails when no recovery or
removal path is found.
A second table gives the faults among fixed shapes, the grid checks and the
worst static IR drop of each supply net at WC, which the script reads from
the IR sections of the final report's log. A unit with a section missing or
unreadable fails as well. You can print the tables for several units at
once::

    python3 syn/pnr_report.py lgz_csr lgz_job

Cells count every instance but fill and tap cells, and the area is that of
the standard cells and macros, without the die's margin.

While you change the configuration, ``PNR_TARGET`` stops the flow at an
earlier step, and the corners are then not timed::

    make pnr-synth pnr-layout PNR_UNIT=lgz_crc PNR_TARGET=route

The router's violations are then in
``build/pnr/lgz_crc/flow/reports/asap7/lgz_crc/base/5_route_drc.rpt``.

Unit results
~~~~~~~~~~~~

Each row of the two tables below is one ``make pnr`` run to the end, proof
included. The RTL column gives the commit of the RTL that the row was
measured on. The rows with a slack in the recovery and removal columns were
laid out with the reset timed (Layout), on commit 1da2180 or, for the
units laid out last, on commit 7dc2118. ``lgz_job`` and ``lgz_sfq`` were laid
out again on commit f37c620, which sends each decode job to the pipeline
with the least decode work ahead and counts a flow's held decode jobs in
its current bucket, and ``lgz_job`` once more on commit c86c339, which
holds a decode job for a lighter pipeline that cannot take it through the
first 256 cycles of its rate dematcher's busy stretch, and after that only
while the other pipeline has more than 1,024 cycles more work ahead.
Between
commits 1da2180 and 7dc2118 the RTL of the units of commit 1da2180 did not
change but for new constants in the rate dematcher's include file, and
``lgz_rdm_walk``, ``lgz_rdm_llr`` and ``lgz_rdm_hpack`` synthesize to
identical netlists from both. These two
columns give the worst recovery and removal slack over both corners, which
the setup and hold columns already include. ``lgz_siso_lane`` has no reset.
The second table gives the faults among fixed shapes, the supply
connections and the worst static IR drop at WC.

=====================================  =======  =======  ======  ==========  =========  ===  ========  =======  ========  =======  ========  ========
make target                            RTL      cells    macros  area (um2)  open nets  DRC  WC setup  WC hold  BC setup  BC hold  recovery  removal
=====================================  =======  =======  ======  ==========  =========  ===  ========  =======  ========  =======  ========  ========
``make pnr PNR_UNIT=lgz_csr``          1da2180  9,983    0       1,373       0          0    +514 ps   +82 ps   +1258 ps  +17 ps   +1662 ps  +41 ps
``make pnr PNR_UNIT=lgz_job``          c86c339  84,232   8       13,605      0          0    +249 ps   +23 ps   +970 ps   +12 ps   +1195 ps  +84 ps
``make pnr PNR_UNIT=lgz_portal``       1da2180  80,931   0       13,507      0          0    +360 ps   +81 ps   +957 ps   +19 ps   +692 ps   +76 ps
``make pnr PNR_UNIT=lgz_itc``          7dc2118  28,118   0       3,787       0          0    +1038 ps  +83 ps   +1341 ps  +16 ps   +1217 ps  +50 ps
``make pnr PNR_UNIT=lgz_crc``          1da2180  20,770   8       5,193       0          0    +677 ps   +35 ps   +1368 ps  +18 ps   +1001 ps  +65 ps
``make pnr PNR_UNIT=lgz_sfq``          f37c620  126,017  38      43,098      0          0    +74 ps    +82 ps   +1095 ps  +27 ps   +656 ps   +176 ps
``make pnr PNR_UNIT=lgz_qpp_gen``      1da2180  16,454   0       2,012       0          0    +1064 ps  +40 ps   +1527 ps  +16 ps   +1821 ps  +43 ps
``make pnr PNR_UNIT=lgz_qpp_init``     1da2180  7,503    0       1,136       0          0    +1121 ps  +89 ps   +1322 ps  +16 ps   +1752 ps  +53 ps
``make pnr PNR_UNIT=lgz_qpp_master``   1da2180  7,853    0       930         0          0    +586 ps   +76 ps   +1293 ps  +20 ps   +1606 ps  +38 ps
``make pnr PNR_UNIT=lgz_qpp_inbuf``    1da2180  8,394    8       23,375      0          0    +1092 ps  +139 ps  +1283 ps  +39 ps   +1656 ps  +96 ps
``make pnr PNR_UNIT=lgz_qpp_ext``      1da2180  13,228   24      8,267       0          0    +883 ps   +101 ps  +1458 ps  +18 ps   +1332 ps  +112 ps
``make pnr PNR_UNIT=lgz_rdm_walk``     1da2180  3,141    0       417         0          0    +552 ps   +53 ps   +1298 ps  +18 ps   +1767 ps  +44 ps
``make pnr PNR_UNIT=lgz_rdm_llr``      1da2180  29,613   0       3,503       0          0    +656 ps   +79 ps   +1159 ps  +20 ps   +1781 ps  +53 ps
``make pnr PNR_UNIT=lgz_rdm_fold``     7dc2118  43,518   0       7,452       0          0    +277 ps   +94 ps   +875 ps   +19 ps   +1501 ps  +61 ps
``make pnr PNR_UNIT=lgz_rdm_hpack``    1da2180  11,375   0       1,700       0          0    +1275 ps  +72 ps   +1619 ps  +18 ps   +1633 ps  +43 ps
``make pnr PNR_UNIT=lgz_rdm_hunpack``  7dc2118  15,473   24      8,879       0          0    +930 ps   +36 ps   +1207 ps  +26 ps   +1063 ps  +58 ps
``make pnr PNR_UNIT=lgz_atc``          1da2180  59,739   0       8,568       0          0    +295 ps   +89 ps   +962 ps   +19 ps   +1356 ps  +57 ps
``make pnr PNR_UNIT=lgz_dma_rd``       7dc2118  29,732   16      8,325       0          0    +466 ps   +26 ps   +1277 ps  +15 ps   +1177 ps  +82 ps
``make pnr PNR_UNIT=lgz_dma_wr``       7dc2118  24,843   9       5,569       0          0    +877 ps   +22 ps   +1206 ps  +18 ps   +1273 ps  +63 ps
``make pnr PNR_UNIT=lgz_dma_walk``     1da2180  4,591    0       525         0          0    +1082 ps  +62 ps   +1273 ps  +20 ps   +1834 ps  +31 ps
``make pnr PNR_UNIT=lgz_dma_buf``      1da2180  9,393    8       3,345       0          0    +1234 ps  +32 ps   +1600 ps  +21 ps   +1338 ps  +57 ps
``make pnr PNR_UNIT=lgz_enc_rsc``      1da2180  5,455    0       732         0          0    +1143 ps  +56 ps   +1634 ps  +18 ps   +1676 ps  +32 ps
``make pnr PNR_UNIT=lgz_siso_lane``    1da2180  28,584   4       4,865       0          0    +173 ps   +30 ps   +1108 ps  +15 ps   no reset  no reset
``make pnr PNR_UNIT=lgz_enc_in``       1da2180  42,399   2       8,098       0          0    +346 ps   +81 ps   +1377 ps  +13 ps   +1146 ps  +72 ps
=====================================  =======  =======  ======  ==========  =========  ===  ========  =======  ========  =======  ========  ========

=====================================  ==================  =========  ==============  =========  ==============
make target                            fixed-shape faults  VDD grid   VDD worst drop  VSS grid   VSS worst drop
=====================================  ==================  =========  ==============  =========  ==============
``make pnr PNR_UNIT=lgz_csr``          0                   connected  0.6 mV          connected  0.6 mV
``make pnr PNR_UNIT=lgz_job``          0                   connected  3.3 mV          connected  3.4 mV
``make pnr PNR_UNIT=lgz_portal``       0                   connected  1.6 mV          connected  1.6 mV
``make pnr PNR_UNIT=lgz_itc``          0                   connected  0.8 mV          connected  0.8 mV
``make pnr PNR_UNIT=lgz_crc``          0                   connected  3.2 mV          connected  3.1 mV
``make pnr PNR_UNIT=lgz_sfq``          0                   connected  3.3 mV          connected  5.2 mV
``make pnr PNR_UNIT=lgz_qpp_gen``      0                   connected  1.0 mV          connected  1.1 mV
``make pnr PNR_UNIT=lgz_qpp_init``     0                   connected  0.6 mV          connected  0.7 mV
``make pnr PNR_UNIT=lgz_qpp_master``   0                   connected  0.8 mV          connected  0.9 mV
``make pnr PNR_UNIT=lgz_qpp_inbuf``    0                   connected  0.7 mV          connected  0.7 mV
``make pnr PNR_UNIT=lgz_qpp_ext``      0                   connected  3.4 mV          connected  3.4 mV
``make pnr PNR_UNIT=lgz_rdm_walk``     0                   connected  0.5 mV          connected  0.5 mV
``make pnr PNR_UNIT=lgz_rdm_llr``      0                   connected  0.7 mV          connected  0.8 mV
``make pnr PNR_UNIT=lgz_rdm_fold``     0                   connected  0.9 mV          connected  0.8 mV
``make pnr PNR_UNIT=lgz_rdm_hpack``    0                   connected  0.7 mV          connected  0.7 mV
``make pnr PNR_UNIT=lgz_rdm_hunpack``  0                   connected  3.2 mV          connected  3.3 mV
``make pnr PNR_UNIT=lgz_atc``          0                   connected  1.3 mV          connected  1.3 mV
``make pnr PNR_UNIT=lgz_dma_rd``       0                   connected  3.2 mV          connected  3.3 mV
``make pnr PNR_UNIT=lgz_dma_wr``       0                   connected  3.1 mV          connected  3.1 mV
``make pnr PNR_UNIT=lgz_dma_walk``     0                   connected  1.1 mV          connected  1.0 mV
``make pnr PNR_UNIT=lgz_dma_buf``      0                   connected  3.1 mV          connected  3.2 mV
``make pnr PNR_UNIT=lgz_enc_rsc``      0                   connected  0.8 mV          connected  0.9 mV
``make pnr PNR_UNIT=lgz_siso_lane``    0                   connected  3.1 mV          connected  3.1 mV
``make pnr PNR_UNIT=lgz_enc_in``       0                   connected  29.4 mV         connected  29.7 mV
=====================================  ==================  =========  ==============  =========  ==============

Every row timed with the reset passes at the first attempt, but for the
proof of ``lgz_rdm_hunpack`` on commit 7dc2118. Its HARQ image store of 289
words of 512 bits now lies in 24 register-file macros, and its proof ended
without an answer (exit 2). ``make pnr-equiv PNR_UNIT=lgz_rdm_hunpack
EQUIV_GOLDEN_X=dont_care`` then proved the same routed netlist equivalent
in 10 s. The macro branch of the RAM wrapper
(``rtl/common/lgz_ram_1r1w.v``) reads its three tile rows with a two-bit
select, so a select of 3 gives an unknown that synthesis warns of, where
the flop branch reads zero (Equivalence). ``lgz_enc_in`` now also meets the
IR drop limit (Power grid).

In ``lgz_portal`` the synchronous uses of the reset now meet WC setup with
+432 ps at ``s_awready`` (``rst_n`` and the AW FIFO's ready) and +532 ps at
the write pointer of the W FIFO, whose write enable holds ``rst_n``.

``lgz_job`` grew the most since release 1.0. It tracks 16 jobs, holds
the transport-block contexts and the page request pools, and has 84,232
cells against 47,525 in release 1.0. Its descriptor RAM of 16 entries of
512 bits is larger than 4,096 bits, so the RAM wrapper builds it from
eight register-file macros. Its run on commit d334ecf, with ``rst_n``
untimed, gave 69,352 cells, +451 ps of WC setup and +13 ps of WC hold,
and its run on commit 9607ab4, before the choice of pipeline by decode work
ahead, gave 79,739 cells, +414 ps of WC setup and +7 ps of fast-corner
hold. On commit f37c620, with that choice, it gave 83,586 cells, +260 ps
and +14 ps, on commit 429877e 84,482 cells, +297 ps and +12 ps, and on
commit 80d8e9c, with the 1,024-cycle margin alone, 83,055 cells, +254 ps
and +15 ps. On commit c86c339 its latest WC setup path runs from the input
``rdm_done_job[1]`` through a buffer free to the margin compare
``u_start.g_work.second_far`` (+249 ps), and its earliest fast-corner hold
path from ``u_check.words[13]`` to ``u_check.bad_pr`` (+12 ps).

The runs with the reset timed went two at a time, each on two cores
(``NUM_CORES=2``), on a machine that ran simulations beside them. The runs
of ``lgz_job`` and ``lgz_sfq`` on commit f37c620 ran side by side, on two
and three cores (``NUM_CORES=3`` for ``lgz_sfq``), at a load average of
about 55 to 89. The run of ``lgz_job`` on commit c86c339, in the table,
used two cores beside simulations, at a load average of about 17, and
took 14.5 minutes, where the run of commit 429877e took 5.9 minutes
beside a whole-block synthesis. The whole run includes synthesis, flow, report and proof,
and the largest process is the peak resident size of any one process of
the run.

=====================================  =========  ===============
make target                            whole run  largest process
=====================================  =========  ===============
``make pnr PNR_UNIT=lgz_csr``          1.1 min    0.41 GB
``make pnr PNR_UNIT=lgz_portal``       11.4 min   3.16 GB
``make pnr PNR_UNIT=lgz_crc``          2.0 min    0.57 GB
``make pnr PNR_UNIT=lgz_atc``          5.8 min    1.28 GB
``make pnr PNR_UNIT=lgz_dma_walk``     1.1 min    0.38 GB
``make pnr PNR_UNIT=lgz_qpp_gen``      1.3 min    0.42 GB
``make pnr PNR_UNIT=lgz_qpp_init``     1.4 min    0.40 GB
``make pnr PNR_UNIT=lgz_qpp_master``   1.1 min    0.40 GB
``make pnr PNR_UNIT=lgz_qpp_inbuf``    1.3 min    0.66 GB
``make pnr PNR_UNIT=lgz_qpp_ext``      1.7 min    0.54 GB
``make pnr PNR_UNIT=lgz_rdm_walk``     1.0 min    0.38 GB
``make pnr PNR_UNIT=lgz_rdm_llr``      5.1 min    0.84 GB
``make pnr PNR_UNIT=lgz_rdm_hpack``    2.5 min    0.42 GB
``make pnr PNR_UNIT=lgz_rdm_hunpack``  5.0 min    0.81 GB
``make pnr PNR_UNIT=lgz_dma_buf``      1.6 min    0.41 GB
``make pnr PNR_UNIT=lgz_enc_rsc``      1.8 min    0.39 GB
``make pnr PNR_UNIT=lgz_siso_lane``    4.2 min    0.90 GB
``make pnr PNR_UNIT=lgz_enc_in``       4.0 min    1.43 GB
``make pnr PNR_UNIT=lgz_job``          14.5 min   1.33 GB
``make pnr PNR_UNIT=lgz_dma_rd``       3.1 min    0.75 GB
``make pnr PNR_UNIT=lgz_dma_wr``       3.0 min    0.58 GB
``make pnr PNR_UNIT=lgz_sfq``          17.4 min   3.79 GB
``make pnr PNR_UNIT=lgz_itc``          3.4 min    0.81 GB
``make pnr PNR_UNIT=lgz_rdm_fold``     7.1 min    1.18 GB
=====================================  =========  ===============

``lgz_sfq`` is repaired with a hold margin of 40 ps: with the 20 ps of the
other units its fast-corner hold once ended at -1 ps, from the arrival
register (``arrival_desc``) to the write data of a descriptor store macro,
whose library asks for 50 ps of hold, because detailed routing took 21 ps
of the margin. Its layout on commit f37c620, with the reset timed and the
count of held decode jobs per flow, has 126,017 cells, +74 ps of WC setup
and +27 ps of fast-corner hold. The layout of commit 9607ab4 gave 120,486
cells, +85 ps and +30 ps, and that of commit 30689a2 with ``rst_n``
untimed 98,579 cells, +148 ps and +13 ps. Why the count grew by 21,907
cells from commit 30689a2 to commit 9607ab4 was not examined. The latest
WC setup path of commit f37c620 runs from the input ``enq_wq[2]`` through
the bucket hash to ``arrival_bucket[5]``, and carries 19 hold buffers of
675 ps in all. The earliest fast-corner hold path still runs from
``arrival_desc`` to the write data of a descriptor store macro. A run
before the scheduler's cost stage change missed WC setup by 51 ps, from
the input ``enq_desc`` through the job cost logic to ``arrival_cost``,
which is why the cost is now computed from the arrival register (Changes
for timing).

Large units
~~~~~~~~~~~

``lgz_siso`` is the window control and 16 identical lanes, so its lane is
also laid out alone (above). The whole units, the two flop buffers and the
whole ``lgz_rdm`` are each laid out in one run, so paths between parts are
timed after routing in these rows.

The first two tables give the layouts of the final RTL, with ``rst_n``
timed as Layout describes. Each row ran the steps of ``make pnr`` in turn
(``make pnr-synth pnr-layout``, ``syn/pnr_report.py`` and ``make
pnr-equiv``), so that a proof could also run where the report failed. The
RTL column gives the commit that each row was measured on. The RTL of each
unit on that commit is that of the final code, but for the first
``lgz_siso`` row. The recovery and removal
columns give the worst slack over both corners.

====================================  =======  =======  ======  ==========  =========  ===  ========  =======  ========  =======  ========  =======
make target                           RTL      cells    macros  area (um2)  open nets  DRC  WC setup  WC hold  BC setup  BC hold  recovery  removal
====================================  =======  =======  ======  ==========  =========  ===  ========  =======  ========  =======  ========  =======
``make pnr PNR_UNIT=lgz_qpp_outbuf``  5610d22  208,392  0       43,724      0          0    +832 ps   +77 ps   +1400 ps  +16 ps   +1544 ps  +148 ps
``make pnr PNR_UNIT=lgz_rdm_dibuf``   5f725b6  433,560  0       82,250      0          0    +407 ps   +77 ps   +1252 ps  +15 ps   +486 ps   +207 ps
``make pnr PNR_UNIT=lgz_dma``         2663555  478,437  134     95,231      0          0    +130 ps   -10 ps   +1048 ps  -18 ps   +852 ps   +129 ps
``make pnr PNR_UNIT=lgz_siso``        5610d22  359,037  64      68,832      0          0    -14 ps    +16 ps   +808 ps   +6 ps    +718 ps   +176 ps
``make pnr PNR_UNIT=lgz_siso``        fcada46  339,801  64      67,220      0          0    +245 ps   +48 ps   +911 ps   +15 ps   +495 ps   +161 ps
``make pnr PNR_UNIT=lgz_enc_rm``      5610d22  117,253  0       22,973      0          0    +88 ps    +80 ps   +1109 ps  +14 ps   +1218 ps  +75 ps
``make pnr PNR_UNIT=lgz_enc``         5610d22  218,422  2       38,456      0          0    +308 ps   +75 ps   +1252 ps  +12 ps   +499 ps   +163 ps
``make pnr PNR_UNIT=lgz_qpp``         5610d22  347,739  35      89,343      0          0    +289 ps   +46 ps   +997 ps   -11 ps   +797 ps   +176 ps
``make pnr PNR_UNIT=lgz_qpp``         d6a26e0  371,901  35      91,854      0          0    +237 ps   +110 ps  +989 ps   +48 ps   +739 ps   +230 ps
``make pnr PNR_UNIT=lgz_rdm``         5610d22  543,209  24      105,582     0          0    +73 ps    +39 ps   +852 ps   +5 ps    +483 ps   +140 ps
====================================  =======  =======  ======  ==========  =========  ===  ========  =======  ========  =======  ========  =======

====================================  =======  ==================  ==============  ==============  ==================
make target                           RTL      fixed-shape faults  VDD worst drop  VSS worst drop  proof
====================================  =======  ==================  ==============  ==============  ==================
``make pnr PNR_UNIT=lgz_qpp_outbuf``  5610d22  0                   0.8 mV          0.9 mV          equivalent
``make pnr PNR_UNIT=lgz_rdm_dibuf``   5f725b6  0                   0.9 mV          1.0 mV          equivalent
``make pnr PNR_UNIT=lgz_dma``         2663555  0                   4.0 mV          3.4 mV          equivalent
``make pnr PNR_UNIT=lgz_siso``        5610d22  0                   13.8 mV         12.4 mV         no answer (exit 2)
``make pnr PNR_UNIT=lgz_siso``        fcada46  0                   3.9 mV          3.6 mV          equivalent
``make pnr PNR_UNIT=lgz_enc_rm``      5610d22  0                   0.9 mV          0.8 mV          equivalent
``make pnr PNR_UNIT=lgz_enc``         5610d22  0                   57.6 mV         51.5 mV         equivalent
``make pnr PNR_UNIT=lgz_qpp``         5610d22  0                   3.2 mV          3.3 mV          equivalent
``make pnr PNR_UNIT=lgz_qpp``         d6a26e0  0                   3.3 mV          3.3 mV          equivalent
``make pnr PNR_UNIT=lgz_rdm``         5610d22  0                   3.2 mV          3.4 mV          no answer (exit 2)
====================================  =======  ==================  ==============  ==============  ==================

Every row routes without a violation or a fault among fixed shapes, and
both supply nets are connected in each. ``lgz_qpp_outbuf``, ``lgz_enc_rm``,
the second ``lgz_siso`` layout and the second ``lgz_qpp`` layout meet every
check and were proved equivalent.

The first ``lgz_siso`` layout, on the window control before commit fcada46,
missed WC setup by 14 ps from the input ``cfg_win[2]`` to
``u_win.border_arm_event[1]``, and by 8 ps from ``hi_start`` to
``u_win.arrival_remain[1]``. Each path carried 47 or more hold buffers
(1,341 ps and 1,676 ps), which pad the 50 ps minimum input delay for the
acquisition store's address pins and for the first pair's load. The window
control now registers what it forms from ``cfg_win`` and ``cfg_sub_len``,
and ``hi_start`` only selects between the first pair's values and those of
the ``arrival_*`` registers. The layout of commit fcada46 meets both
corners, and its latest WC setup path runs from the input ``cfg_sub_len[7]``
to the new register ``u_win.border_index_q[4]`` (+245 ps). Its routed
netlist was proved equivalent under the default job in 5.6 minutes at
10.1 GB. Both proofs of the first layout ended without an answer when their
1,800 s budget ran out, the default job after 30.1 minutes at 6.5 GB and the
job with ``EQUIV_GOLDEN_X=dont_care`` after 29.1 minutes at 13.4 GB.

The first ``lgz_qpp`` layout missed fast-corner hold by 11 ps at a write
data pin of the extrinsic store's register files, from
``bank_ext_even_q[143]`` through one inverter. Timed after global routing,
the same path had +67 ps, because the estimate gave the inverter's wire 121
ps of delay where the routed wire has 48 ps. So the repair after global
routing, which aims for 40 ps in hand, left it alone. The second layout
(commit d6a26e0) repairs the whole ``lgz_qpp`` with a hold margin of 100 ps
and changes nothing else. It meets every check of the report with +48 ps of
fast-corner hold, at the same kind of pin, and has 24,162 cells more. The
routed netlists of both layouts were proved equivalent, in 2.9 and 3.0
minutes at 8.5 GB.

``lgz_rdm`` meets every check of the report. Its 24 macros are the
register files of the HARQ image store in ``u_hunpack``. Its latest WC setup
path runs from the input ``rin_done_valid`` to ``fail_addr[32]`` through 51
hold buffers (+73 ps), and its fast-corner hold slack is +5 ps, from
``u_dibuf.seg_data[19]`` to ``u_fold.ct_data1[371]``. Its proof under the
default job ended without an answer when its 1,800 s budget ran out, after
30.1 minutes at up to 14.9 GB, and the machine's out-of-memory killer had
ended one step of its search. Synthesis warns that the macro branch of the
RAM wrapper reads past its last tile row in the HARQ image store, the
unknown that also kept the proof of ``lgz_rdm_hunpack`` from an answer (Unit
results). A proof with ``EQUIV_GOLDEN_X=dont_care`` was stopped without an
answer about 100 s into its search, when it reached 13.2 GB, so that the
machine kept memory for its other work. The layout was run once more on
the same RTL (commit 5ccc97b, ``make pnr-synth pnr-layout
PNR_UNIT=lgz_rdm NUM_CORES=3``), with the same cells and slacks, and its
default proof again ran out of its 1,800 s budget without an answer, at up
to 14.1 GB, after the out-of-memory killer had ended its largest step while
the integration run shared the machine. 183,554 compare points were left
undecided, among them the HARQ read command address ``hrd_cmd_addr``.

The fourth layout of the whole ``lgz_enc`` meets both corners with the
reset timed, and misses the IR drop limit alone, with 57.6 mV on VDD and
51.5 mV on VSS. Its latest WC setup path runs inside the input stage, from
``u_in.word_index[1]`` to ``u_in.word_crc_a[17]`` (+308 ps), and the read
address path that missed fast-corner hold by 1 ps before now meets. Power
grid, below, gives the cause of the drop. ``make pnr-equiv PNR_UNIT=lgz_enc``
proved its routed netlist equivalent after the failed report. No further
layout of the whole encoder was run.

``lgz_rdm_dibuf`` was laid out alone with the reset timed on commit
5f725b6, whose RTL of the buffer is that of release 1.0. It meets every
check of the report, and its routed netlist was proved equivalent under the
default job in 4.0 minutes at 9.3 GB. Its synthesis and flow took 61
minutes on two cores (``NUM_CORES=2``) beside an integration run, at up to
5.9 GB. A first start was stopped in the clock tree step to free memory for
the other layouts.

``lgz_dma`` was laid out twice with the reset timed. The first layout, on
commit 5610d22 at the usual utilization of 40%, stopped in detailed routing
with 1,743 violations and unrouted nets left, so its report and proof did
not run. After global routing the flow estimated -43.5 ps of WC setup and
+12.0 ps of hold. Its hold repairs had added 56,788 buffers after the clock
tree and 24,912 after global routing, so that the unit had 532,754
instances with its 134 macros, against 440,335 cells in the layout of
commit 30689a2 with ``rst_n`` untimed. The standard cells then filled
59,103 um2 of the 80,363 um2 of rows between the macros, and global routing
left 1,537 edges of its grid over capacity. Why that run needed so many
hold buffers was not examined. The machine's out-of-memory killer ended
that run twice, in global routing and in detailed routing, and each time it
was resumed from its last finished step (``make pnr-layout PNR_UNIT=lgz_dma
PNR_RESUME=1``).

The second layout (commit 2663555) lays out ``lgz_dma`` at a utilization of
30%, with a core of 230,380 um2 against 172,800 um2, and changes nothing
else. It routes without a violation and meets setup at both corners, and
its routed netlist was proved equivalent. It misses hold by 10 ps at WC and
by 18 ps at BC. The earliest BC hold path runs from the input
``m_rdata[470]`` through 14 hold buffers and an inverter that drives four
register files, to the write data pin ``wdata_in[22]`` of one of them in
``g_pipe[0].u_rin.u_land``. The routed wire from that inverter to the pin
has 109 ps of delay, and after global routing the flow estimated +18 ps of
hold. This is the same kind of miss as in the first ``lgz_qpp`` layout, and
its fix is the same layout setting, a larger hold margin for ``lgz_dma``. A
third layout was not run, so the second is the best of the unit with the
reset timed.

The tables below give the earlier layouts of these units, all with
``rst_n`` untimed. ``lgz_rdm``, ``lgz_enc_rm``, ``lgz_enc`` and ``lgz_dma``
were laid out again on the RTL of release 1.1, and commit e561eb4 adds only
the layout setting of ``lgz_enc`` (Power grid, below) to commit 30689a2.
``lgz_rdm`` was laid out once more on commit dfb02de, after the change of
its setup cycle below. ``lgz_enc`` was laid out once more on commit
6bfdc20, after the change of its cost registers below, and again on commit
0a86134, after its start port was registered. Each ran on three cores of a
machine that ran other work beside them, and their times are in Clock
gating, below. The other rows are those of release 1.0.

====================================  =======  =======  ======  ==========  =========  ===  ========  =======  ========  =======
make target                           RTL      cells    macros  area (um2)  open nets  DRC  WC setup  WC hold  BC setup  BC hold
====================================  =======  =======  ======  ==========  =========  ===  ========  =======  ========  =======
``make pnr PNR_UNIT=lgz_qpp_outbuf``  1.0      208,935  0       44,147      0          0    +795 ps   +64 ps   +1400 ps  +15 ps
``make pnr PNR_UNIT=lgz_rdm_dibuf``   1.0      433,540  0       81,787      0          0    +242 ps   +80 ps   +1198 ps  +13 ps
``make pnr PNR_UNIT=lgz_dma``         30689a2  440,335  134     91,917      0          0    +34 ps    +1 ps    +873 ps   +6 ps
``make pnr PNR_UNIT=lgz_siso``        1.0      351,627  64      68,125      0          0    +72 ps    +26 ps   +876 ps   +11 ps
``make pnr PNR_UNIT=lgz_enc_in``      1.0      39,096   2       7,581       0          0    +87 ps    +90 ps   +1312 ps  +21 ps
``make pnr PNR_UNIT=lgz_enc_rm``      30689a2  117,282  0       23,010      0          0    +247 ps   +78 ps   +1171 ps  +13 ps
``make pnr PNR_UNIT=lgz_enc``         e561eb4  213,840  2       38,144      0          0    -14 ps    +59 ps   +1077 ps  +8 ps
``make pnr PNR_UNIT=lgz_enc``         6bfdc20  211,139  2       38,133      0          0    -60 ps    +36 ps   +1085 ps  +6 ps
``make pnr PNR_UNIT=lgz_enc``         0a86134  212,724  2       37,969      0          0    +295 ps   +55 ps   +1253 ps  -1 ps
``make pnr PNR_UNIT=lgz_qpp``         1.0      346,856  35      89,424      0          0    +192 ps   +47 ps   +1012 ps  +9 ps
``make pnr PNR_UNIT=lgz_rdm``         30689a2  545,821  0       98,960      0          0    -76 ps    +64 ps   +1008 ps  +4 ps
``make pnr PNR_UNIT=lgz_rdm``         dfb02de  546,513  0       98,943      0          0    +284 ps   +63 ps   +948 ps   +7 ps
====================================  =======  =======  ======  ==========  =========  ===  ========  =======  ========  =======

====================================  ==================  =========  ==============  =========  ==============
make target                           fixed-shape faults  VDD grid   VDD worst drop  VSS grid   VSS worst drop
====================================  ==================  =========  ==============  =========  ==============
``make pnr PNR_UNIT=lgz_qpp_outbuf``  0                   connected  0.9 mV          connected  1.3 mV
``make pnr PNR_UNIT=lgz_rdm_dibuf``   0                   connected  1.1 mV          connected  1.1 mV
``make pnr PNR_UNIT=lgz_dma``         0                   connected  3.3 mV          connected  7.2 mV
``make pnr PNR_UNIT=lgz_siso``        0                   connected  7.5 mV          connected  8.1 mV
``make pnr PNR_UNIT=lgz_enc_in``      0                   connected  110.0 mV        connected  113.0 mV
``make pnr PNR_UNIT=lgz_enc_rm``      0                   connected  0.8 mV          connected  0.9 mV
``make pnr PNR_UNIT=lgz_enc``         0                   connected  33.3 mV         connected  32.3 mV
``make pnr PNR_UNIT=lgz_enc``         0                   connected  27.2 mV         connected  27.6 mV
``make pnr PNR_UNIT=lgz_enc``         0                   connected  51.6 mV         connected  53.3 mV
``make pnr PNR_UNIT=lgz_qpp``         0                   connected  3.2 mV          connected  3.3 mV
``make pnr PNR_UNIT=lgz_rdm``         0                   connected  1.3 mV          connected  1.1 mV
``make pnr PNR_UNIT=lgz_rdm``         0                   connected  1.2 mV          connected  1.2 mV
====================================  ==================  =========  ==============  =========  ==============

Every row routes without a violation or a fault among fixed shapes and has
both supply nets connected. The rows of release 1.0 meet both corners, and
every routed netlist of them was proved equivalent to its RTL, but
``lgz_enc_in`` misses the IR drop limit (Power grid, below). The release 1.0
``lgz_qpp`` was repaired with a hold margin of 40 ps, because an earlier
run with 20 ps missed fast-corner hold by 5 ps.

Of the rows of release 1.1, ``lgz_enc_rm`` and ``lgz_dma`` passed every
check, and each ``make pnr`` run ended with its proof (``lgz_dma`` with
``make pnr-equiv`` after the run). The first runs of ``lgz_rdm`` and
``lgz_enc`` missed WC setup, on the two paths below, and ``lgz_enc`` also
missed the IR drop limit with 33.3 mV (Power grid). ``make pnr`` stops at
the failed report, and the routed ``lgz_enc`` was then proved equivalent
with ``make pnr-equiv``. The routed ``lgz_rdm`` of that run was not proved,
because its proof needs up to 12 GB and the shared machine did not have that
much free.

Both first misses lie on a path from an input port through logic of the
start cycle to a register, where the hold repair has padded the port:

=============================  ======================  ======  =======  ===========  ===========
make target                    path                    slack   hold     hold buffer  rest of the
                                                               buffers  delay        path
=============================  ======================  ======  =======  ===========  ===========
``make pnr PNR_UNIT=lgz_rdm``  ``rdm_start_desc[32]``  -76 ps  28       762 ps       1,745 ps
                               to
                               ``job_harq_last[63]``
``make pnr PNR_UNIT=lgz_enc``  ``enc_start_desc[40]``  -14 ps  32       1,175 ps     1,265 ps
                               to ``cost_real[14]``
``make pnr PNR_UNIT=lgz_enc``  ``enc_start_desc[52]``  -60 ps  47       about        about
(commit 6bfdc20)               to ``in_len[9]``                         1,600 ps     900 ps
=============================  ======================  ======  =======  ===========  ===========

The rest of the path is its delay after the 500 ps input delay and without
the hold buffers, and it includes the wires.

In ``lgz_rdm`` the path formed the last byte address of the HARQ image, the
descriptor's HARQ address plus the image length, in the cycle that the job
starts, and carried it through a 64-bit add. In ``lgz_enc`` it was the
encoder's cost function (``lgz_enc_cost_real``), which counts the rows and
null positions of the job from the descriptor's K, F and Ncb fields in one
cycle. The minimum input delay of 50 ps counts from the ideal clock edge,
while the clock reaches these registers about 480 ps later, so the repair
pads such ports by 500 ps or more, and the padding adds to the setup path.
A layout setting cannot shorten a path whose padding the minimum delay
demands, so both were changed in the RTL. The rate dematcher now forms the
last byte in its setup cycle from its own registers (rate dematcher design
notes, HARQ image slots), and the encoder registers the cost inputs before
the cost function. The layout of ``lgz_enc`` on that RTL no longer has the
cost path, but misses by 60 ps on the next port path, from the
descriptor's K and F to the input stream length ``in_len``, with 47 hold
buffers. Its core is spread to a quarter of the usual density for the IR
drop (Power grid), and there the clock reaches the registers about 510 ps
after the edge, so the padding grows with it. The same unit at the usual
density met setup by 162 ps in release 1.0 and missed the IR drop limit.

The encoder now registers its start port in every cycle, with no enable,
and starts a job from those registers one cycle after the take (encoder
design notes, Job flow). It keeps the cancel port for a cycle as well, for
a cancel that comes with the take. No length, decode or compare lies behind
the start port, and the cost function and the input length are formed from
registers. Its synthesis for layout gives 138,704 cells, 68,713 of them
registers, and an estimate of +129 ps. The layout of ``lgz_enc`` on that
RTL (commit 0a86134) meets WC setup with +295 ps, and its five latest paths
end at the input stage's CRC word share (``u_in.word_crc_a``), none at a
port. It misses two other checks. Fast-corner hold is -1 ps on a path of
two cells from ``u_rsc.nat_raddr[4]`` to the read address of a register
file of the input stage's natural store, whose library asks 50 ps of hold,
after repairs that aim for 20 ps in hand. The IR drop is 51.6 mV on VDD and
53.3 mV on VSS (Power grid). The clock tree step's hold repair added 29,156
buffers. The run took 2.6 minutes of synthesis and 29 minutes of flow, at
3.9 GB in detailed routing, at a load average of 50 to 76 on the 8 cores.
Every other check of the report passes. ``make pnr`` stops at the failed
report, and ``make pnr-equiv PNR_UNIT=lgz_enc`` then proved the routed
netlist equivalent to the RTL in 6.5 minutes at 6.7 GB, with the reference.
An earlier start of the same proof was ended by the machine's out-of-memory
killer after 270 s of search, without an answer. The layout with the reset
timed, above, was the fourth and last of the whole encoder.

The layout of ``lgz_rdm`` on the changed RTL (commit dfb02de, the release
RTL of the unit) meets WC setup with +284 ps and every other check of the
report, in 1 hour 37 minutes of synthesis and flow at 6.5 GB on a shared
machine. Its equivalence proof (``make pnr-equiv PNR_UNIT=lgz_rdm``) was
still running, at 700 s of its 1,800 s budget, when that run was stopped.
The outputs of that layout are not at hand, so the proof needs a new one.
``make pnr PNR_UNIT=lgz_rdm`` was started again on commit e99c365, whose
rate dematcher RTL is that of commit dfb02de (git shows no change to
``rtl/rdm`` since). Its synthesis gave 418,258 cells, 183,205 of them
registers, and an estimate of +4 ps, and the machine's out-of-memory killer
ended its global placement after 25 minutes at 3.7 GB, while other work
held most of the 24 GB. The layout was resumed from its last finished
step (``make pnr-layout PNR_UNIT=lgz_rdm PNR_RESUME=1``), finished its
placement and was stopped in the clock tree step to free the machine, so
the proof was not run. The layout of ``lgz_rdm`` with the reset timed is in
the first table of this section.

Slack under 20 ps is thin for a sign-off, because detailed routing and
extraction move it by that much. In the first table of this section,
fast-corner hold slack is under 20 ps in ``lgz_rdm`` (+5 ps), ``lgz_enc``
(+12 ps), ``lgz_enc_rm`` (+14 ps), the second ``lgz_siso`` row (+15 ps) and
``lgz_qpp_outbuf`` (+16 ps). The first ``lgz_qpp`` row misses by 11 ps, and
the ``lgz_dma`` row by 10 ps at WC and 18 ps at BC.
No setup slack that is met is under 20 ps. The minimum port delays count
from the ideal clock edge while the clock tree puts 140 to 750 ps of latency
at the registers, so every input port of a large unit needs many hold
buffers against its 50 ps minimum delay, and detailed routing takes a few
picoseconds of the 20 ps margin that the repair leaves.

The output buffer of ``lgz_qpp`` registers its write port, and its banks
have a write address of their own (the one-read one-write wrapper, still
flops below 4,096 bits). In its first layout the write rows shared an
address multiplexer with the read rows, which made every one of the
98,304 bank flops' enables reachable from the input ports, and the hold
repair could not pad them all (-408 ps left at the clock tree, 94,671
endpoints). The whole ``lgz_qpp`` had the same fault before the change.

Before clock gating, each bit of a flop-built RAM fed itself back through
its enable multiplexer, a loop faster than the 50 ps uncertainty and the
20 ps margin, so the hold repair buffered it: about 203,000 of the 615,256
cells of ``lgz_qpp_outbuf`` came from the two hold repairs after the clock
tree, and the whole ``lgz_rdm`` (735,229 cells after synthesis) ran out of
memory in global placement. Clock gating, below, compares the two.

Power grid
~~~~~~~~~~

The grid is the platform's M1, M2, M5 and M6 grid (``syn/pnr_pdn.tcl``).
M1 and M2 rails run along the rows, and VDD and VSS straps run in pairs
every 5.4 um, 0.12 um wide on M5 and 0.288 um wide on M6, with vias wherever
they cross. Every strap runs on to a ring on M5 and M6 outside the core. A
RAM macro brings its supply out on M4 straps across its whole width, VDD
and VSS in turn every 0.384 um. Every M5 strap that crosses the macro is
joined to them, and every M6 strap that crosses it is joined to those M5
straps, so that a macro meets the grid at the same 5.4 um mesh as the
standard cells.

The M6 straps stop 2 um outside the pin edge of each macro and begin again
2 um inside it (``syn/pnr_strap_block.tcl``), because M6 straps over a pin
edge made the router leave shorts along it (RAM macros, below). Where two
macros turn their pin edges away from each other, the M6 straps over the
pair are cut off from the rest of M6, and the M5 straps, which run on over
the core above and below and to the ring, carry their supply.

The macros draw most of a unit's power. The final report of ``make pnr
PNR_UNIT=lgz_qpp_ext`` gives 56 mW at WC, and a power report of the same
layout gives 2.3 mW to each of its 24 register files, the clock pin's
energy at 400 MHz and the leakage of the library. So the drop that matters
runs from the M6 straps to the macros' M4 straps. Before, the M6 straps
stopped short of the whole macro, so a macro's M4 straps met only the one
or two M5 straps over it, fed from their ends beyond the macro, and over a
column of macros only from the column's ends. The drop at the macros'
terminals was then 48 to 601 mV, and 260 mV in ``lgz_crc`` (``make pnr
PNR_UNIT=lgz_crc`` with the former grid), where it is now 3.1 mV.

The whole ``lgz_qpp`` gave 796 mV with the former grid, more than the
supply, because the analysis takes each cell and macro as a fixed current
and solves the grid as a linear network, so nothing holds a node at 0 V.
Its placer stacked five register files of ``u_ext`` into a column
169 um tall at the left edge of the core, up to its top edge. Their
18 mA came through the two VDD and two VSS M5 straps that cross the
column, 0.12 um wide and joined to M6 only above and below it, and the
middle macro's terminal (``u_ext.g_copy[1].u_even.g_macro.g_row[0].g_col[0]``)
came out at -0.17 V. VSS gave 792 mV the same way, and every shape of both
nets was connected. The routed layout of ``make pnr PNR_UNIT=lgz_qpp`` in
the table below, analysed again outside the flow with the former grid built
in place of its own, gives 796 mV and 792 mV again, and 3.2 mV and 3.3 mV
with its own grid.

``syn/pnr_report.py`` fails a unit whose worst static IR drop at WC, on
either supply net, exceeds 31 mV, 5% of the 630 mV supply. The drop of
every layout is in the supply tables of Unit results and Large units,
below. It is 0.5 to 13.8 mV in every unit but ``lgz_enc_in`` and the whole
``lgz_enc``, which carries it.

In ``lgz_enc_in`` the worst pins are not at the macros but in the standard
cells of the input stage's CRC word share, a cluster of some 200 XOR and
XNOR cells around (70 um, 24 um), whose current reaches the M5 straps
through the M1 and M2 rails alone. Two more grids were tried on that unit,
each by one ``make pnr`` run outside the configuration: M7 straps 0.288 um
wide every 10.8 um, joined to M6, gave 98 mV, and M5 straps every 2.16 um,
the platform's own pitch, gave 41.5 mV. Neither was taken, because each
changes the grid of every unit, and neither meets 31 mV.

The power analysis gives these XOR cells most of the unit's power. A
report of instance power at WC on the layout of attempt 1, below, gives
440 XOR and XNOR cells 0.05 to 0.13 mW each, 35 of the unit's 51 mW. The
drop at such a pin grows with the current that one rail segment between two
M5 straps carries, so it falls as the cells of the cluster are spread over
more rows and segments. The placer spreads them no thinner than the
utilization of the core, so ``syn/config.mk`` lowers the utilization and
the placement density of ``lgz_enc_in`` alone, and no other unit's layout
changes. Cell padding was not tried, because it widens every cell alike
and leaves the XOR cells' share of a rail segment as it was at a given
utilization.

Each row below is one ``make pnr PNR_UNIT=lgz_enc_in`` run on the encoder
RTL of release 1.0. The first is the release 1.0 layout of Large units.
The other two were proved with ``make pnr-equiv PNR_UNIT=lgz_enc_in`` after
the run, because ``make pnr`` stops at the failed report. The addon is
``PLACE_DENSITY_LB_ADDON``, the density is the placer's target and the core
area is that of the floorplan.

===========  ======  =====  ============  ======  ==========  ========  ========  ========  =======  ========  =======  ==========
settings     util.   addon  density       cells   core area   VDD drop  VSS drop  WC setup  WC hold  BC setup  BC hold  worst pins
                                                  (um2)                                                                 (um)
===========  ======  =====  ============  ======  ==========  ========  ========  ========  =======  ========  =======  ==========
release 1.0  40%     0.20   not recorded  39,096  not         110.0 mV  113.0 mV  +87 ps    +90 ps   +1312 ps  +21 ps   (70, 24)
                                                  recorded
attempt 1    20%     0      0.21          40,570  31,314      48.3 mV   50.1 mV   +140 ps   +84 ps   +1342 ps  +14 ps   (43, 142)
attempt 2    10%     0      0.11          44,559  62,605      32.8 mV   36.0 mV   +142 ps   +60 ps   +1294 ps  +9 ps    (232, 13)
===========  ======  =====  ============  ======  ==========  ========  ========  ========  =======  ========  =======  ==========

Both attempts route without a violation or a fault among fixed shapes, have
both supply nets connected, meet both corners and were proved equivalent,
and both miss the limit. The drop falls more slowly than the density, by
a third from attempt 1 to attempt 2. In attempt 2 the hot XOR cells form
two clusters at the core's lower right corner: 244 cells (22 mW) that feed
the word share (``word_crc_a``), and 212 cells (17 mW) that feed the
CRC24A register itself (``crc_a``), where the worst pins now lie.

The configuration keeps the setting of attempt 2 for ``lgz_enc_in``,
because it gives the lowest drop, at four times the core area of
release 1.0 and with +9 ps of fast-corner hold. The layout of commit
1da2180 with this setting and the reset timed (Unit results) gives 29.4 mV
on VDD and 29.7 mV on VSS, within the limit, with 42,399 cells and +13 ps
of fast-corner hold. Why the drop fell from the 32.8 mV of attempt 2 was
not examined. The whole encoder's drop with this setting ranged from
27.2 mV to 57.6 mV with nearly the same cells (below), so a margin of
1.3 mV is thin. The whole ``lgz_enc``,
which carries the input stage, takes the same setting. Its layout in
Large units, with a core of 308,308 um2 and a placement density of 0.12,
brings its drop from the 119.0 mV and 112.0 mV of release 1.0 down to
33.3 mV on VDD and 32.3 mV on VSS, which still miss the limit. The average
drop of that layout is 0.03 mV. A second VDD analysis of the finished
layout, outside the flow, gave the same 33.3 mV and put the worst pins at
(276 um, 508 um), in a patch of about 21 um by 29 um where 214 cells see
more than 20 mV of drop. 164 of them are XOR and XNOR cells, and 15 are
bits of the word share register ``u_in.word_crc_a``, so the cause is the
same CRC word share as in ``lgz_enc_in``. The second layout of the whole
encoder, with the same setting on the release RTL (commit 6bfdc20, whose
change touches only the cost registers), gave 27.2 mV on VDD and 27.6 mV
on VSS, within the limit. That layout misses WC setup instead (Large
units). The third, on commit 0a86134 with the start port registered, gave
51.6 mV on VDD and 53.3 mV on VSS. A VDD analysis of that finished layout,
outside the flow, gave the same 51.6 mV and put the worst pins at about
(49 um, 293 um), on XOR and XNOR cells whose outputs reach the CRC24A word
share register (``u_in.word_crc_a``), so the cause is again that word
share. The fourth, on commit 5610d22 with the reset timed (Large units),
gave 57.6 mV on VDD and 51.5 mV on VSS. The pin voltages of both nets at
WC, written from the finished layout outside the flow, give the same
figures and put every pin above 20 mV in a patch of about 56 um by 25 um
around (508 um, 234 um). It holds 282 logic cells, 240 of them XOR and
XNOR cells, and 15 bits of ``u_in.word_crc_a``, so the cause is once more
the word share. The drop of this setting thus ranges from 27.2 mV to
57.6 mV with the placement of nearly the same cells, and the one layout
within the limit was the exception. No other setting was tried on the
whole encoder. A change that would lower the drop builds the word share
differently, for example over two stages, or changes the grid or the
density of the unit, and each needs the encoder's tests and a new layout.
The misses are listed in the README's known issues.

A run of the whole ``lgz_qpp`` with this grid but before clock gating
(894,581 cells) missed WC setup by 68 ps, on a path from the input
``cfg_sub_len[0]`` through 57 hold buffers to ``u_gen.pi_even[72]``, where
the run with the former grid had ended at +204 ps. The gated layout of the
table meets WC setup with +192 ps.

Clock gating
~~~~~~~~~~~~

Synthesis gates the clock of every register that loads under an enable.
Each such register gets an integrated clock gate of the library
(``ICGx1_ASAP7_75t_R``) in place of its enable multiplexer, and the layout
may size the gate up. Every word of a flop-built RAM has a write enable of
its own, so it gets a gate of its own, or several if the word is wide. A
gated flop no longer feeds itself back through a multiplexer, so the hold
repair has no such loop to pad. The RTL does not change, so every test,
coverage run, proof and mutant runs on the same source as before, and the
gates appear only in the netlists. ``make synth`` and ``make pnr`` gate by
default (``tools/README.rst`` names the settings).

Synthesis is told that ``rst_n`` is the reset. Without that, an enable
that starts at a register cleared by an untimed reset keeps its multiplexer
or gets no gate. In the first gated runs, while ``rst_n`` was untimed, all
98,304 bank flops of ``lgz_qpp_outbuf`` kept their multiplexers beside
their gates, and the 152,856 bank flops of ``lgz_rdm_dibuf`` got no gate.

The synthesis figures before and after gating are below. The rows without
gating were measured with the recipe before the change, which
``SYNTH_GATING=`` still gives. The whole-block run without gating gave
the cells and slack of the Whole block row above again.

==========================================  ======  =========  =========  ==========  ===========  =======  ==========
make target                                 gating  cells      registers  area (um2)  worst slack  gates    bits gated
==========================================  ======  =========  =========  ==========  ===========  =======  ==========
``make synth SYNTH_TOP=lgz_qpp_outbuf``     off     274,436    99,091     44,422.5    +64 ps
``make synth SYNTH_TOP=lgz_qpp_outbuf``     on      185,331    99,091     38,911.6    +140 ps      14,666   98,816
``make synth SYNTH_TOP=lgz_rdm_dibuf``      off     542,320    159,846    77,839.8    +76 ps
``make synth SYNTH_TOP=lgz_rdm_dibuf``      on      382,677    159,846    72,162.9    +0 ps        38,501   154,263
``make synth``                              off     1,834,646  505,629    364,433.4   +6 ps
``make synth``                              on      1,409,763  505,816    343,001.9   +8 ps        82,735   447,665
``make synth``, two pipelines               on      2,521,322  889,928    596,041.0   +6 ps        147,324  778,651
==========================================  ======  =========  =========  ==========  ===========  =======  ==========

In the gated block of release 1.0, 28 bits keep a multiplexer beside their
gate, and 4,851 bits in sets too small for a gate keep their multiplexers
alone. Its latest path runs from ``u_dma.u_atc.inv_last`` to
``u_dma.u_atc.slot_stale``. The last row is the two-pipeline block of
commit 0a86134 (Two decoder pipelines), in which 56 bits keep a
multiplexer beside their gate and 5,985 bits keep their multiplexers
alone. Its ungated build was not synthesized. The latest path of the gated
``lgz_rdm_dibuf`` runs from the input ``fold_mode`` to a bank's read
register, as it did without gating. Why its slack fell from +76 ps to 0 ps
was not examined. Synthesis spends spare time on area, so the slack alone
does not show a slower path.

The layouts below compare the hold buffers that the two hold repairs after
the clock tree add (the flow's own repair and ``syn/pnr_hold.tcl``). They
are counted from the clock tree step's log (``4_1_cts.log``), where each
repair prints the number of hold buffers it inserted. In ``lgz_qpp_outbuf``
and the ungated ``lgz_rdm_dibuf`` the sum was checked against the number of
instances named ``hold`` in the design after that step. The share is of the
cells of the finished layout, and of the cells after the clock tree for
the ungated ``lgz_rdm_dibuf``, whose run was stopped there. The repair
after global routing adds more (4,751 buffers in the gated
``lgz_qpp_outbuf``, 8,532 in ``lgz_rdm_dibuf`` and 5,276 in ``lgz_rdm``),
which the figures leave out.

======================================  ======  =========  =======  =====  ==========  ========  =======  ========  =======  ==========
make target                             gating  cells      hold     share  area (um2)  WC setup  WC hold  BC setup  BC hold  proof
                                                           buffers
======================================  ======  =========  =======  =====  ==========  ========  =======  ========  =======  ==========
``make pnr PNR_UNIT=lgz_qpp_outbuf``    off     615,256    about    33%    75,815      +782 ps   +94 ps   +1408 ps  +16 ps   equivalent
                                                           203,000
``make pnr PNR_UNIT=lgz_qpp_outbuf``    on      208,935    9,285    4.4%   44,147      +795 ps   +64 ps   +1400 ps  +15 ps   equivalent
``make pnr PNR_UNIT=lgz_rdm_dibuf``     off     1,073,162  373,104  34.8%  110,533                                           not run
                                        (CTS)
``make pnr PNR_UNIT=lgz_rdm_dibuf``     on      433,540    12,830   3.0%   81,787      +242 ps   +80 ps   +1198 ps  +13 ps   equivalent
``make pnr PNR_UNIT=lgz_rdm``           on      538,761    44,440   8.2%   98,250      +174 ps   +63 ps   +962 ps   +7 ps    equivalent
======================================  ======  =========  =======  =====  ==========  ========  =======  ========  =======  ==========

The first row is the ``lgz_qpp_outbuf`` row of Large units. The ungated
``lgz_rdm_dibuf`` ran from a copy of the tree before gating, as ``make
pnr-synth pnr-layout PNR_UNIT=lgz_rdm_dibuf PNR_TARGET=cts``, so it stopped
after the clock tree, and its cells and area (from the flow's metrics of
that step) are those after the clock tree. The whole ``lgz_rdm_dibuf``
layout before gating had 1,088,863 cells. Every gated run routes without a
violation or a fault among fixed shapes, has both supply nets connected
and meets both corners, and each ``make pnr`` ended with its proof under
the default job. In each, the second hold repair found nothing left to
repair.

The whole ``lgz_rdm`` is laid out in one run, so the logic of its top file
and the paths between its parts are timed after routing. In release 1.0 its
synthesis for layout gave 413,451 cells (with 41,743 gates for 176,582
bits), against the 735,229 cells of the run that ran out of memory, and its
fast-corner hold ended at +7 ps, below the 20 ps that the repair aims for.
On the RTL of release 1.1 the synthesis for layout gives 416,417 cells, and
the layout of Large units ends at +4 ps.

The times of the large layouts are below. The largest process is the
largest resident size of any one step.

====================================  =======  =========  =======  =======  ===============
make target                           RTL      synthesis  flow     proof    largest process
====================================  =======  =========  =======  =======  ===============
``make pnr PNR_UNIT=lgz_qpp_outbuf``  1.0      33 s       20 min   225 s    3.9 GB
``make pnr PNR_UNIT=lgz_rdm_dibuf``   1.0      3.5 min    27 min   190 s    9.0 GB
``make pnr PNR_UNIT=lgz_rdm``         1.0      6 min      43 min   343 s    12.0 GB
``make pnr PNR_UNIT=lgz_rdm``         30689a2  4.9 min    81 min   not run  6.2 GB
``make pnr PNR_UNIT=lgz_enc_rm``      30689a2  64 s       11 min   185 s    4.5 GB
``make pnr PNR_UNIT=lgz_enc``         e561eb4  94 s       24 min   413 s    6.2 GB
``make pnr PNR_UNIT=lgz_enc``         0a86134  2.6 min    29 min   383 s    6.7 GB
``make pnr PNR_UNIT=lgz_qpp_outbuf``  5610d22  32 s       9.0 min  130 s    3.9 GB
``make pnr PNR_UNIT=lgz_dma``         5610d22  40 s       55 min   not run  7.0 GB
``make pnr PNR_UNIT=lgz_dma``         2663555  42 s       24 min   177 s    5.8 GB
``make pnr PNR_UNIT=lgz_siso``        5610d22  1.5 min    32 min   1,806 s  13.4 GB
``make pnr PNR_UNIT=lgz_siso``        fcada46  10.5 min   12 min   336 s    10.1 GB
``make pnr PNR_UNIT=lgz_enc_rm``      5610d22  37 s       6.3 min  84 s     4.6 GB
``make pnr PNR_UNIT=lgz_enc``         5610d22  43 s       8.2 min  134 s    6.8 GB
``make pnr PNR_UNIT=lgz_qpp``         5610d22  1.6 min    35 min   174 s    8.5 GB
``make pnr PNR_UNIT=lgz_qpp``         d6a26e0  1.1 min    18 min   180 s    8.5 GB
``make pnr PNR_UNIT=lgz_rdm``         5610d22  8.4 min    34 min   1,806 s  14.9 GB
``make pnr PNR_UNIT=lgz_rdm_dibuf``   5f725b6  in flow    61 min   239 s    9.3 GB
====================================  =======  =========  =======  =======  ===============

The three runs of release 1.0 used 3, 3 and 4 cores on a machine shared
with other jobs, so the times are long against those of the other large
units. The flow itself peaked at 3.8, 5.8 and 6.2 GB, so the largest
process of the last two was the proof. The ungated ``lgz_rdm_dibuf`` took
31 minutes of flow to the clock tree at up to 6.3 GB.

The runs of release 1.1 used 3 cores each, at a load average of 22 to 43
on the 8 cores of the machine, so their times are longer still and vary
with the other work. The clock tree step alone took 40 minutes of the
``lgz_rdm`` flow. The flow peaked at 6.2 GB (``lgz_rdm``), 2.1 GB
(``lgz_enc_rm``) and 3.7 GB (``lgz_enc``), each in detailed routing, and
the proofs at 4.5 GB and 6.2 GB. The proof of ``lgz_enc`` ran as ``make
pnr-equiv`` after the failed report, and that of ``lgz_rdm`` was not run
(Large units). For these runs the proof column gives the proof alone,
without the reference, which took under 5 s. The last row ran at a load
average of 50 to 76, its flow peaked at 3.9 GB in detailed routing, and its
proof ran as ``make pnr-equiv`` after the failed report.

The runs with the reset timed used 3 cores each, at a load average of 4 to
70, on a machine shared with simulations, a whole-block synthesis and a
continuous integration run. For them the proof column includes the
reference. The largest process of ``lgz_siso`` on commit 5610d22 was its
proof with ``EQUIV_GOLDEN_X=dont_care``, that of ``lgz_enc_rm``,
``lgz_enc``, the two ``lgz_qpp`` layouts and ``lgz_rdm`` the proof, and
that of the others detailed routing.
The first flow of ``lgz_dma`` stopped in detailed routing (Large units). Its
time is the sum of its steps, without the two tries that the machine's
out-of-memory killer ended.

The first gated layout of ``lgz_qpp_outbuf`` missed sign-off with 1,024
faults among fixed shapes. The repair had sized most gates up, some to the
DC kind (``ICGx2p67DC_ASAP7_75t_R`` and larger), and the router closed a
ring of M1 on the clock pin of 1,024 of them. No other fault was left, and
that run gave 210,489 cells, WC +741 ps and +80 ps, BC +1377 ps and
+17 ps, and 10,446 hold buffers from the repairs after the clock tree.
The DC kind is now barred, in the layout configuration and in the unit
synthesis, and the second run is the row above.

The proofs of gated netlists let a clock gate of the library stand for the
enable of the flops behind it, as the synthesis hints ask, and the pass
line says so. The routed netlist of the first ``lgz_qpp_outbuf`` run was
proved equivalent under the same job (``make pnr-equiv``, 379 s with the
reference). A copy of the routed ``lgz_qpp_outbuf`` netlist with the enable
of one gate moved to another gate's enable (a deliberate test fault) was
found not equivalent in 553 s, and so was a synthesized ``lgz_rdm_hpack``
netlist with the same kind of fault.

The gate-level runs (Gate-level simulation) simulate the gated whole-block
netlist and pass.

RAM macros
~~~~~~~~~~

The platform's register-file (``fakeregfile_128x64``) and single-port RAM
(``fakeram7_256x256``) macros have every signal pin on one vertical edge,
on M4, one pin every 0.144 um (every third M4 track). The register file's
M4 supply straps begin 48 nm inside that edge, level with some of the
pins, and its M4 obstruction begins 0.1 um inside. Three things made the
router leave spacing faults and shorts along these edges:

* Macros off the M5 track grid. Where an M5 track crossed the pins, the
  router put the M4 to M5 vias inside the pins, and the M4 metal that each
  such via adds for minimum area reached into the macro, up to its supply
  straps and its obstruction. In an earlier configuration 344 of the 346
  violations of ``lgz_crc`` lay along one macro whose pins an M5 track
  crossed 11 nm inside the edge.
* M6 straps over the pin edges. Macros that the placer puts side by side at
  one height have their shared pins at the same heights, and the router
  joins them with straight M6 wires, because M6 is the only horizontal
  routing layer open over a macro. Where a pair of M6 straps ran over a
  pin edge, every pin below it had to jog on the single M5 track beside the
  edge.
* The M5 track 36 nm inside the edge. With the macros on the tracks, most
  vias sit on the M5 track 12 nm outside the edge, but where that track was
  taken by a neighbouring pin's wire, the router dropped vias from the
  track inside the edge, and their M4 metal touched the macro's supply
  strap. All 104 violations of the first ``lgz_dma_buf`` run came from 29
  such vias on two of its eight register files. The tie cells of the
  write masks (64 per register file, 2 um outside the edge) were ruled
  out: no violating net was a tie net.

The track move and the M6 strap blockage cleared the first two
(``lgz_crc``: 346 violations, then 3, then none), the M5 strip of
``syn/pnr_pin_edge.tcl`` the third (``lgz_dma_buf``: 104, then none). With
the strip, the third ``lgz_qpp_ext`` run routed without a violation but
stopped at the final report's power grid check: its macro placer had
stacked the 24 register files into three columns across the whole core,
and with the M6 straps stopping short of the macros the supply fell into
six parts. The ring of ``syn/pnr_pdn.tcl`` joins them. The router also
counts, apart from its violations, shorts between an M5 supply strap and
the strip, which is no metal; the strip now keeps the spacing of the wider
shape from every strap, and a check of the finished layouts found none.

Every layout of a unit with macros that left violations is listed below,
with the slack after global routing.

==================================  =======  ======  ===============================  ========  =============  ==========================
make target                         attempt  macros  configuration                    DRC left  shorts found   slack after global routing
                                                                                                by extraction  (setup, hold)
==================================  =======  ======  ===============================  ========  =============  ==========================
``make pnr PNR_UNIT=lgz_sfq``       1        38      halo 2 um                        4,175     336            +138 ps, +20 ps
``make pnr PNR_UNIT=lgz_sfq``       2        38      halo 10 um                       2,630     441            +6 ps, +20 ps
``make pnr PNR_UNIT=lgz_crc``       1        8       halo 10 um                       346       78             +607 ps, +20 ps
``make pnr PNR_UNIT=lgz_qpp_ext``   1        24      macros on tracks, no M6 straps   164       39             not kept
``make pnr PNR_UNIT=lgz_qpp_ext``   2        24      the same, ``CORE_UTILIZATION``   420       102            +955 ps, +20 ps
                                                     25
``make pnr PNR_UNIT=lgz_dma_buf``   1        8       macros on tracks, no M6 straps   104       29             +975 ps, +20 ps
``make pnr PNR_UNIT=lgz_dma_buf``   2        8       the same, ``CORE_UTILIZATION``   98        25             +1071 ps, +20 ps
                                                     30
``make pnr PNR_UNIT=lgz_dma``       1        84      macros on tracks, no M6 straps   78        19             +183 ps, +20 ps
``make pnr PNR_UNIT=lgz_qpp_ext``   3        24      with the M5 strip, no ring       0         0              +1054 ps, +20 ps
                                                                                                               (power grid cut)
==================================  =======  ======  ===============================  ========  =============  ==========================

``lgz_qpp_ext`` and ``lgz_dma_buf`` are signed off in the unit results
above by later runs with the configuration as it stands. The third run of
``lgz_dma_buf`` and the second of ``lgz_dma``, both with the strip, were
the first of their units without a violation.

Equivalence
~~~~~~~~~~~

``make pnr`` ends with a proof that the routed netlist of the unit
(``6_final.v``) equals its RTL, with the RAM macros compared at their pins.
The proof takes the inner stages that the unit's synthesis kept as hints,
lists ``clk`` as the only clock, and leaves the registers without reset free
at power-up. With clock gating the job also takes each library clock gate as
the enable of the registers behind it (``clock_gates: as_enables``), because
the RTL has enables where the netlist has gates. The proof says nothing of
the timing of a gate's enable, which the setup and hold checks of the
layout's two corners cover. Only a proof that ends in equivalence passes,
and every row of the two tables above passed it with this job. The proof of
``lgz_rdm_hunpack`` on commit 7dc2118 passed only with
``EQUIV_GOLDEN_X=dont_care`` (Unit results).

An unknown value in the RTL that the inputs can reach keeps the proof from
an answer, because the proof asks the netlist to agree with every value of
it. Such unknowns came from reads past the end of a flop-built RAM whose
depth is not a power of two (the 192 words of the encoder's input banks and
of the QPP output banks, the 48 of the rate matcher's line banks, the 193
of the deinterleave buffer's banks), and from the deinterleave buffer's
segment read of a cell past its last bank. The RAM wrappers and the buffer
now read zero there, and the proofs of these units end in equivalence.
Before that, each ended without an answer (exit 2) after 1,800 s or more,
and ``EQUIV_GOLDEN_X=dont_care``, which lets the unknown stand for any
value, was used to compare them::

    make pnr-equiv PNR_UNIT=lgz_enc_in EQUIV_GOLDEN_X=dont_care

The proofs below ran before clock gating.

=============================================  =====================================  =========
make target                                    result                                 wall time
=============================================  =====================================  =========
``make pnr PNR_UNIT=lgz_enc_in``               equivalent                             41 s
``make pnr PNR_UNIT=lgz_enc_rm``               equivalent                             328 s
``make pnr PNR_UNIT=lgz_enc``                  equivalent                             145 s
``make pnr-equiv PNR_UNIT=lgz_qpp_outbuf``     equivalent                             329 s
``make pnr PNR_UNIT=lgz_rdm_dibuf``            equivalent                             228 s
``make pnr PNR_UNIT=lgz_qpp``                   equivalent                             124 s
an earlier ``lgz_qpp``, ``make pnr``           no answer (exit 2)                     1,800 s
the same, ``EQUIV_GOLDEN_X=dont_care``         equivalent                             160 s
=============================================  =====================================  =========

The proof of ``lgz_qpp_outbuf`` inside its ``make pnr`` run was stopped
when the machine ran short of memory, and ``make pnr-equiv`` then proved the
same routed netlist. Copies of the routed ``lgz_enc_in`` and ``lgz_enc_rm``
netlists with one XOR cell changed to XNOR (deliberate test faults) were
found not equivalent in 329 s and 448 s. The zero read gives such a read a
defined value, but the proofs do not show that the design never makes one,
which the RAM wrappers' bound checkers assert in simulation only. The
open-tool stand-in that the tool notes describe (sequential equivalence on
AIG files) was tried on ``lgz_enc_in`` in an earlier round and gave no
answer in 2,400 s, so no result rests on it.

The block as a whole is laid out unit by unit, with the rate dematcher,
the QPP unit, ``lgz_dma``, ``lgz_siso`` and the encoder also whole (Large
units). With the reset timed, ``lgz_qpp_outbuf``, ``lgz_rdm_dibuf``,
``lgz_enc_rm``, the second ``lgz_siso`` layout and the second ``lgz_qpp``
layout meet every check and were proved equivalent. The routed ``lgz_enc`` and the second
``lgz_dma`` layout were proved equivalent but miss the IR drop limit and
hold. The proofs of the whole ``lgz_rdm`` and of the first ``lgz_siso``
layout ended without an answer.

Gate-level simulation
~~~~~~~~~~~~~~~~~~~~~

The whole-block netlist of ``make synth`` with two decoder pipelines
(commit c86c339: 2,526,174 cells, 895,291 registers and 148,157 clock
gates, +37 ps estimated at the slow corner) runs in the simulator with the
platform's cell models, without timing, and with the RAM macro models in
``dv/gate``. The clock gate's model is a latch that is open while the clock
is low and an AND gate, so an unknown enable gives an unknown clock to the
flops behind it. The macro models read on a read strobe, hold their read
data otherwise and return the old word on a same-address write, as the flop
build of the RAM wrappers does. The netlist of the final RTL holds 22
instances of ``fakeram7_256x256`` and 420 of ``fakeregfile_128x64``, the
two macros that these models cover. The gate testbenches build the
top-level testbench of the RTL, with the page request ports of release 1.2,
against the netlist.

=====================================  ========================================  ==========
make target                            check                                     result
=====================================  ========================================  ==========
``make gate-reset``                    with all registers started at X, every    pass
                                       ready and valid output of ``lgz_fec`` is
                                       0 in the last cycle of reset and in the
                                       two synchronizer cycles. Sixteen cycles
                                       after reset is released, every ready and
                                       valid output and ``pslverr`` is 0 or 1,
                                       ``m_rready`` and ``m_bready`` are 1, and
                                       ``s_rdata``, ``s_rresp``, ``m_awsize``,
                                       ``m_awburst``, ``m_arsize`` and
                                       ``m_arburst`` have the values of the
                                       interface specification
``make gate-test GATE_TEST=smoke``     the top-level ``smoke`` test: one         pass
                                       K=6144 rate-1/3 decode with HARQ in
                                       and out, checked against the reference
                                       model
=====================================  ========================================  ==========

Both passed on the netlist of commit c86c339 (``make synth``, the first
row of Two decoder pipelines), the reset check with all 28 of its checks
passed, on a machine shared with simulations. Both passed on the netlists
of commits 80d8e9c, 429877e and f37c620 as well, that of 429877e in 12 s at 4.3 GB and
1 minute 33 seconds at 5.7 GB. In each run
the simulator warns that seven checker binds find no target, because the
checkers bind to modules of the RTL that a flat netlist no longer has.
Both also passed on
the netlist of the final RTL of release 1.2 (``make synth`` of commit
dd5d301), the reset check in 14 s at 4.5 GB and the ``smoke`` test in
1 minute 29 seconds at 5.8 GB.
The gate-level testbench builds every top-level test, and three page
request tests that read internal signals of the RTL (``pr_held_flow``,
``pr_tail_flow``, ``pr_pool_lower``) are built for a netlist as tests
that fail at once. Both also passed on the netlist of commit 0a86134, the release RTL with the
encoder's start port registered, the reset check in 57 s at 4.5 GB and the
``smoke`` test in 4 minutes 2 seconds at 6.1 GB, on a machine shared with
simulations and coverage builds. All 26 checks of the reset run passed. On
the netlist of commit d155bf2 both passed as well, the ``smoke`` test in 9
minutes 24 seconds at 5.8 GB, and on the netlist of commit 30689a2 the
reset check in 63 s at 4.0 GB and the ``smoke`` test with the testbench of
commit a743a73 in 2 minutes 32 seconds at 5.7 GB.

Before commit a743a73 the ``smoke`` test failed in its decoder statistics
check, not in the netlist (7 minutes 15 seconds at 5.8 GB). The job ended
OK, and its record, output and HARQ image matched the reference model. The
netlist's statistics registers gave one decode and 2,079 busy cycles on
pipeline 0, and none on pipeline 1, as the RTL does for one job on an idle
block. The testbench expected none at all, because it counted decode jobs
and their held cycles from the dispatches that it sees between the
scheduler and the job unit, and a flat netlist has no such wires. It now
counts a decode job by its opcode and from its acceptance when it cannot
see the dispatches, and leaves out the per-pipeline check there. The
release 1.0 netlist passed both runs, before the testbench checked the
statistics.

The reset check also lists the payload outputs that are still unknown,
without failing on them. In this netlist they are ``s_bid``, ``s_bresp``,
``s_buser``, ``xreq_pasid``, ``xreq_priv``, ``xreq_vpn``, ``irq_vector``
and ``irq_pasid``, the same as in release 1.0. Their registers and FIFO
entries load only with a transfer, and the interface specification gives
them no value before the first one.

A copy of the reset check with ``rst_n`` held high from the start was run
once, on a release 1.0 netlist, to show that the check can fail: 15 of its
26 checks failed, with the ready and valid outputs unknown in the reset and
synchronizer cycles and 12 of them still unknown after. It was not run
again on the two-pipeline netlist. No other top-level test has been run on
the netlist, and no routed netlist has been simulated.
