Timing
======

The block runs on one clock of 400 MHz (2,500 ps). Synthesis times it at
the ASAP7 slow corner (RVT cells, SS libraries) against the constraints in
``syn/lgz_fec.sdc``: 50 ps clock uncertainty, 500 ps input and output delay
on every data port, and no timed path from ``rst_n``. All figures below are
synthesis estimates of the layout, without place and route.

You measure a unit with ``make synth SYNTH_TOP=<unit>`` and the whole block
with ``make synth``. The log in the build folder gives the cell count, the
slack and the latest path. When one path misses the clock by far, synthesis
relaxes the whole clock and builds every other path to that relaxed aim, so
the whole-block figure names one path and hides the rest. Fix that path
first, then synthesize again.

Units
-----

====================================  =========  =========  ===========  ===============================================
make target                           cells      registers  worst slack  worst path
====================================  =========  =========  ===========  ===============================================
``make synth SYNTH_TOP=lgz_portal``   73,133     17,212     +15 ps       ``ptab_row`` to ``u_table.set_wqmask``
``make synth SYNTH_TOP=lgz_sfq``      65,978     14,887     +2 ps        ``w_bucket`` to ``bucket_head``
``make synth SYNTH_TOP=lgz_csr``      5,379      1,475      +76 ps       ``paddr`` to ``csr_rdata_s1``
``make synth SYNTH_TOP=lgz_job``                            +32 ps       ``u_dec_order.head`` to ``entry_vector``
``make synth SYNTH_TOP=lgz_dma``      165,858    35,015     +1 ps        ``u_atc.inv_first`` to ``u_atc.slot_stale``
``make synth SYNTH_TOP=lgz_rdm``                            +9 ps        in ``u_llr``
``make synth SYNTH_TOP=lgz_siso``     293,106    63,541     +4 ps        ``g_lane[2].u_lane.acq_use_store`` to ``g_lane[6].u_lane.acq_reg``
``make synth SYNTH_TOP=lgz_qpp``      359,878    110,236    +47 ps       ``rd_code`` to ``u_gen.delta_odd``
``make synth SYNTH_TOP=lgz_enc``      203,528    66,037     +6 ps        ``u_in.job_filler`` to ``u_in.word_crc_a``
``make synth SYNTH_TOP=lgz_enc_rm``   146,537    48,251     +100 ps      ``u_line.r1_low_odd`` to ``u_line.lin_bits``
====================================  =========  =========  ===========  ===============================================

Each row was measured after the last change of its unit. Where a cell or
register count is missing, only the slack and the path were recorded.
The latest path of ``lgz_qpp`` starts at its input ``rd_code``, which
steps the address generators. In the block that input comes from a
register of ``lgz_itc``. The ``lgz_enc_rm`` row was synthesized from a file
list of the rate matcher's own files.

Whole block
-----------

==============  =========  =========  ===========  ======================================================
make target     cells      registers  worst slack  worst path
==============  =========  =========  ===========  ======================================================
``make synth``  1,863,322  506,905    +29 ps       ``u_dec.u_siso.u_win.acq_first`` to
                                                   ``u_dec.u_siso.g_lane[4].u_lane.acq_reg``
==============  =========  =========  ===========  ======================================================

The block is synthesized with the encoder, its rate matcher's linear copy,
the QPP unit's read path change, the lane 0 start fix and acquisition at
lane borders. Before the linear copy and the QPP change the same target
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

The block has about 1.8 million cells after synthesis, far more than one
layout run can take, so every unit is laid out alone, and the five largest
units sub-unit by sub-unit (Unit results). Each run uses the same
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

The configuration goes beyond the flow's defaults in these settings:

* The flow's macro placer keeps a halo of 10 um (``MACRO_PLACE_HALO``) on
  the pin edge of each macro, and about 0.1 um on its other edges.
* After the macro placer, every macro is moved by less than one track
  pitch (``syn/pnr_macro_tracks.tcl``, run as ``POST_MACRO_PLACE_TCL``).
  Its pins then lie on the M4 tracks, and the nearest M5 track runs 12 nm
  outside the pin edge, so no M5 track crosses the pins. The script stops
  the run if a moved macro would overlap another or leave the core.
* The M6 power straps stop 2 um short of every macro. ``PRE_PDN_TCL``
  (``syn/pnr_strap_block.tcl``) blocks M6 over each macro while the power
  grid is built, and ``POST_PDN_TCL`` (``syn/pnr_strap_release.tcl``)
  removes the blockages, so signal wires still use M6 over the macros. The
  macros take their supply from the M5 straps, which still run over them.
* Hold is repaired with 20 ps in hand (``HOLD_SLACK_MARGIN``), because
  without it ``lgz_csr`` ended at -1 ps of hold slack at the fast corner
  after detailed routing.
* A second hold repair runs after the clock tree (``syn/pnr_hold.tcl``) and
  may add buffers up to 60% of the design's cells. The minimum port delays
  count from the ideal clock edge while the tree puts 150 to 200 ps of
  latency at the registers, and the 50 ps uncertainty holds for hold too,
  so nearly every input path and many short register paths need padding.
  The flow's own repair stops at 20% and left ``lgz_job`` at -169 ps.

``syn/pnr_report.py`` reads the flow's reports of each unit (the finish
metrics, the router's DRC report and the per-corner slack that
``syn/pnr_corners.tcl`` writes) and fails when one is missing or a line does
not parse. A unit passes when every net is routed, the router leaves no DRC
violation and no setup or hold slack is negative at either corner. You can
print the table for several units at once::

    python3 syn/pnr_report.py lgz_csr lgz_job

Cells count every instance but fill and tap cells, and the area is that of
the standard cells and macros.

While you change the configuration, ``PNR_TARGET`` stops the flow at an
earlier step, and the corners are then not timed::

    make pnr-synth pnr-layout PNR_UNIT=lgz_crc PNR_TARGET=route

The router's violations are then in
``build/pnr/lgz_crc/flow/reports/asap7/lgz_crc/base/5_route_drc.rpt``.

Unit results
~~~~~~~~~~~~

=====================================  =======  ======  ==========  =========  ===  ========  =======  ========  =======
make target                            cells    macros  area (um2)  open nets  DRC  WC setup  WC hold  BC setup  BC hold
=====================================  =======  ======  ==========  =========  ===  ========  =======  ========  =======
``make pnr PNR_UNIT=lgz_csr``          10,801   0       1,341       0          0    +298 ps   +88 ps   +1178 ps  +18 ps
``make pnr PNR_UNIT=lgz_job``          74,688   0       8,749       0          0    +717 ps   +92 ps   +1295 ps  +18 ps
``make pnr PNR_UNIT=lgz_portal``       141,145  0       18,015      0          0    +310 ps   +91 ps   +1075 ps  +19 ps
``make pnr PNR_UNIT=lgz_itc``          34,227   0       4,111       0          0    +900 ps   +91 ps   +1194 ps  +17 ps
``make pnr PNR_UNIT=lgz_crc``          33,603   8       6,372       0          0    +519 ps   +53 ps   +1283 ps  +18 ps
``make pnr PNR_UNIT=lgz_sfq``          123,120  38      41,065      0          0    +22 ps    +78 ps   +1071 ps  +9 ps
``make pnr PNR_UNIT=lgz_qpp_gen``      18,145   0       2,014       0          0    +719 ps   +97 ps   +1361 ps  +18 ps
``make pnr PNR_UNIT=lgz_qpp_init``     13,219   0       1,643       0          0    +1043 ps  +94 ps   +1316 ps  +19 ps
``make pnr PNR_UNIT=lgz_qpp_master``   7,948    0       877         0          0    +582 ps   +70 ps   +1290 ps  +20 ps
``make pnr PNR_UNIT=lgz_qpp_inbuf``    10,964   8       23,560      0          0    +1005 ps  +76 ps   +1277 ps  +19 ps
``make pnr PNR_UNIT=lgz_rdm_walk``     3,429    0       434         0          0    +381 ps   +68 ps   +1199 ps  +19 ps
``make pnr PNR_UNIT=lgz_rdm_llr``      30,812   0       3,511       0          0    +684 ps   +80 ps   +1130 ps  +19 ps
``make pnr PNR_UNIT=lgz_rdm_fold``     94,663   0       11,544      0          0    +801 ps   +93 ps   +1152 ps  +16 ps
``make pnr PNR_UNIT=lgz_rdm_hpack``    17,516   0       2,136       0          0    +1072 ps  +78 ps   +1504 ps  +19 ps
``make pnr PNR_UNIT=lgz_rdm_hunpack``  17,775   0       2,053       0          0    +1153 ps  +97 ps   +1412 ps  +20 ps
``make pnr PNR_UNIT=lgz_atc``          79,404   0       9,885       0          0    +284 ps   +92 ps   +996 ps   +17 ps
``make pnr PNR_UNIT=lgz_dma_rd``       43,199   16      9,380       0          0    +367 ps   +38 ps   +1140 ps  +14 ps
``make pnr PNR_UNIT=lgz_dma_wr``       31,313   9       6,112       0          0    +869 ps   +74 ps   +1242 ps  +19 ps
``make pnr PNR_UNIT=lgz_dma_walk``     4,508    0       527         0          0    +1060 ps  +55 ps   +1324 ps  +19 ps
``make pnr PNR_UNIT=lgz_enc_rsc``      6,029    0       790         0          0    +1078 ps  +94 ps   +1550 ps  +18 ps
``make pnr PNR_UNIT=lgz_siso_lane``    37,491   4       5,652       0          0    +265 ps   +29 ps   +1148 ps  +11 ps
=====================================  =======  ======  ==========  =========  ===  ========  =======  ========  =======

The rows of ``lgz_csr``, ``lgz_job``, ``lgz_portal`` and ``lgz_itc`` were
measured before the macro track and strap settings were added, and the
``lgz_job`` row before the macro halo was widened. These settings act on
macros only, and these units have none.

The five largest units are 170,000 to 735,000 cells after synthesis with
the macros (``lgz_qpp`` 437,245, ``lgz_rdm`` 735,229, ``lgz_dma`` 170,640,
``lgz_enc`` 221,615, ``lgz_siso`` 313,512), more than one run can take in
reasonable time here, so they are laid out sub-unit by sub-unit, and
``lgz_siso``, which is the window control and 16 identical lanes, by one
lane (``lgz_siso_lane``). Paths between sub-units are timed only in the
synthesis of the whole unit. The ``lgz_siso_lane`` row was measured after
the lane 0 start fix, the others of this group each after the last change
of its sub-unit.

Routed without DRC violations and with positive slack at both corners, but
not signed off:

* ``lgz_enc_in`` (86,918 cells, 2 macros, WC +148 ps and +94 ps, BC +1347
  ps and +18 ps): its equivalence proof ended without an answer twice
  (exit 2, no relation between the registers found in 1,800 s and, with
  the reset named, in 1,500 s). This layout is of the input stage before
  the CRC fold.
* ``lgz_enc_rm`` with the linear copy (289,589 cells, +842 ps WC setup):
  its proof was stopped at 1,380 s to end the session on time. The rate
  matcher before the linear copy (251,198 cells) was routed and proved
  equivalent.
* The whole ``lgz_siso`` reached global routing (+161 ps setup, +20 ps
  hold) and was stopped in detailed routing.

Not laid out: ``lgz_qpp_outbuf`` (387,517 cells) and ``lgz_rdm_dibuf``
(633,489 cells), which build their buffers from flops, the logic that the
top files of ``lgz_qpp``, ``lgz_rdm``, ``lgz_dma`` and ``lgz_enc`` hold
themselves, and the whole ``lgz_enc`` (stopped during placement).

Hold padding makes up much of each layout: 36,312 buffers (36% of the
cell area) in ``lgz_job`` and 55,915 (27%) in ``lgz_portal``, for the
reasons given above. In the units with macros it takes 10,303 buffers (22%
of the standard-cell area) in ``lgz_crc`` and 42,329 (24%) in ``lgz_sfq``.
The clock tree of a larger unit has more latency: the tree step reports
140 to 322 ps at the registers of ``lgz_crc`` and 406 to 516 ps at those
of ``lgz_sfq``.

RAM macros
~~~~~~~~~~

The platform's register-file (``fakeregfile_128x64``) and single-port RAM
(``fakeram7_256x256``) macros have every signal pin on one vertical edge,
on M4, one pin every 0.144 um (every third M4 track). Their M4 supply
straps begin 48 nm inside that edge, and M1 to M4 are blocked over the rest
of the macro. Two things made the router leave spacing faults and shorts
along these edges:

* Macros off the M5 track grid. Where an M5 track crossed the pins, the
  router put the M4 to M5 vias inside the pins, and the M4 metal that each
  such via adds for minimum area reached into the macro, up to its supply
  straps and its obstruction. In the earlier configuration 344 of the 346
  violations of ``lgz_crc`` lay along one macro whose pins an M5 track
  crossed 11 nm inside the edge, 275 of them on M4. The other macros had a
  track just outside the edge, and the router kept its vias there.
* M6 straps over the pin edges. Macros that the placer puts side by side at
  one height have their shared pins (the write data, for example) at the
  same heights, and the router joins them with straight M6 wires, because
  M6 is the only horizontal routing layer open over a macro. Where a pair
  of M6 straps ran over a pin edge, every pin below it had to jog on the
  single M5 track beside the edge.

The cause was found on ``lgz_crc`` with runs stopped after detailed
routing: the earlier configuration left 346 violations again, the move onto
the tracks alone left 3 (all at one M6 strap pair, after 13 rounds), and
both settings together left none.

Every layout of a unit with macros is listed below. The runs before the
fix kept no parasitics, because the extraction found shorts, so the table
gives the slack after global routing for every run. The sign-off slack of
the last two runs is in the unit results above. The third run of
``lgz_sfq`` took 19 minutes and the second run of ``lgz_crc`` 6 minutes,
each with synthesis and the equivalence proof, on 3 cores of a shared
machine.

=============================  =======  ======================  ========  =============  ==========================
make target                    attempt  configuration           DRC left  shorts found   slack after global routing
                                                                          by extraction  (setup, hold)
=============================  =======  ======================  ========  =============  ==========================
``make pnr PNR_UNIT=lgz_sfq``  1        halo 2 um               4,175     336            +138 ps, +20 ps
``make pnr PNR_UNIT=lgz_sfq``  2        halo 10 um              2,630     441            +6 ps, +20 ps
``make pnr PNR_UNIT=lgz_crc``  1        halo 10 um              346       78             +607 ps, +20 ps
``make pnr PNR_UNIT=lgz_crc``  2        halo 10 um, macros on   0         0              +560 ps, +20 ps
                                        tracks, no M6 straps
                                        over macros
``make pnr PNR_UNIT=lgz_sfq``  3        as ``lgz_crc`` 2        0         0              +110 ps, +20 ps
=============================  =======  ======================  ========  =============  ==========================

With that configuration the register files of ``lgz_dma_rd`` (16),
``lgz_dma_wr`` (9), ``lgz_siso_lane`` (4) and the RAMs of ``lgz_qpp_inbuf``
(8) route cleanly (unit results above). Three layouts still leave
violations, most of them on M4:

==================================  =======  ======  ========================  ========  =============  ==========================
make target                         attempt  macros  configuration             DRC left  shorts found   slack after global routing
                                                                                         by extraction  (setup, hold)
==================================  =======  ======  ========================  ========  =============  ==========================
``make pnr PNR_UNIT=lgz_qpp_ext``   1        24      as ``lgz_crc`` 2          164       39             not kept
``make pnr PNR_UNIT=lgz_qpp_ext``   2        24      ``CORE_UTILIZATION=25``   420       102            +955 ps, +20 ps
``make pnr PNR_UNIT=lgz_dma_buf``   1        8       as ``lgz_crc`` 2          104       29             +975 ps, +20 ps
``make pnr PNR_UNIT=lgz_dma_buf``   2        8       ``CORE_UTILIZATION=30``   98        25             +1071 ps, +20 ps
``make pnr PNR_UNIT=lgz_dma``       1        84      as ``lgz_crc`` 2          78        19             +183 ps, +20 ps
==================================  =======  ======  ========================  ========  =============  ==========================

The utilization of the second runs was given in the environment, because
``syn/config.mk`` sets it with ``?=``. The second ``lgz_qpp_ext`` run
replaced the first one's reports, so only the first one's counts were kept.
The violations of the first ``lgz_dma_buf`` run lie along the pin edges of
two of its five flipped macros, where the flow puts one tie cell per write
mask pin (64 per macro, the RAM wrapper ties the mask high) just outside
the edge. Sharing one tie cell per macro was not tried. In the whole
``lgz_dma`` the clock tree puts 550 to 600 ps of latency at the registers,
and the hold repair after it padded long register paths (-566 ps setup
after the clock tree, from ``u_atc.victim_pick`` to ``u_ewr.uncommitted``
with 13 hold buffers), which the repair during global routing brought back
to +183 ps. That run took 57 minutes.

The block as a whole is not signed off, because of the layouts above
that leave violations and the parts not laid out.

Equivalence
~~~~~~~~~~~

``make pnr``                              ends with a proof that the routed netlist of the unit
(``6_final.v``) equals its RTL, with the RAM macros compared at their pins.
The proof takes the inner stages that the unit's synthesis kept as hints and
lists ``clk`` as the only clock. Only a proof that ends in equivalence
passes.

========================================  ======================================
make target                               result
========================================  ======================================
``make pnr PNR_UNIT=lgz_csr``             equivalent
``make pnr PNR_UNIT=lgz_job``             equivalent
``make pnr PNR_UNIT=lgz_portal``          equivalent
``make pnr PNR_UNIT=lgz_itc``             equivalent
``make pnr PNR_UNIT=lgz_crc``             equivalent
``make pnr PNR_UNIT=lgz_sfq``             equivalent
``make pnr PNR_UNIT=lgz_qpp_gen``         equivalent
``make pnr PNR_UNIT=lgz_qpp_init``        equivalent
``make pnr PNR_UNIT=lgz_qpp_master``      equivalent
``make pnr PNR_UNIT=lgz_qpp_inbuf``       equivalent
``make pnr PNR_UNIT=lgz_rdm_walk``        equivalent
``make pnr PNR_UNIT=lgz_rdm_llr``         equivalent
``make pnr PNR_UNIT=lgz_rdm_fold``        equivalent
``make pnr PNR_UNIT=lgz_rdm_hpack``       equivalent
``make pnr PNR_UNIT=lgz_rdm_hunpack``     equivalent
``make pnr PNR_UNIT=lgz_atc``             equivalent
``make pnr PNR_UNIT=lgz_dma_rd``          equivalent
``make pnr PNR_UNIT=lgz_dma_wr``          equivalent
``make pnr PNR_UNIT=lgz_dma_walk``        equivalent
``make pnr PNR_UNIT=lgz_enc_rsc``         equivalent
``make pnr PNR_UNIT=lgz_siso_lane``       equivalent
``make pnr PNR_UNIT=lgz_enc_in``          no answer (exit 2), twice
``make pnr PNR_UNIT=lgz_enc_rm``          stopped at 1,380 s (linear copy)
``make pnr-equiv PNR_UNIT=lgz_qpp_ext``   equivalent (layout not clean)
``make pnr-equiv PNR_UNIT=lgz_dma_buf``   equivalent (layout not clean)
``make pnr-equiv PNR_UNIT=lgz_dma``       equivalent (layout not clean)
========================================  ======================================

Gate-level simulation
~~~~~~~~~~~~~~~~~~~~~

The whole-block netlist of ``make synth`` (1,863,322 cells, 506,905
registers, +29 ps estimated at the slow corner, with every RTL change of
the whole-block row above) runs in
the simulator with the platform's cell models, without timing, and with the
RAM macro models in ``dv/gate``. The macro models read on a read strobe,
hold their read data otherwise and return the old word on a same-address
write, as the flop build of the RAM wrappers does.

=====================================  ========================================  ======
make target                            check                                     result
=====================================  ========================================  ======
``make gate-reset``                    every valid, ready, ``pready`` and        pass
                                       ``pslverr`` output of ``lgz_fec`` is 0
                                       or 1 sixteen cycles after reset is
                                       released, with all registers started
                                       at X
``make gate-test GATE_TEST=smoke``     the top-level ``smoke`` test: one         pass
                                       K=6144 rate-1/3 decode with HARQ in
                                       and out, checked against the reference
                                       model
=====================================  ========================================  ======

A copy of the reset check with ``rst_n`` held high from the start was run
once to show that the check can fail: 12 of the 17 outputs stayed at X. No other top-level test
has been run on the netlist, and no routed netlist has been simulated.
