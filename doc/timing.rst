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

Results
-------

===================================  =========  =========  ===========  ===============================================
make target                          cells      registers  worst slack  worst path
===================================  =========  =========  ===========  ===============================================
``make synth SYNTH_TOP=lgz_portal``  73,133     17,212     +15 ps       ``ptab_row`` to ``u_table.set_wqmask``
``make synth SYNTH_TOP=lgz_sfq``     67,682     14,751     +9 ps        ``u_flow`` read select to ``snoop_slot``
``make synth SYNTH_TOP=lgz_csr``     5,221      1,403      +3 ps        ``paddr`` to ``prdata``
``make synth SYNTH_TOP=lgz_job``     26,756     9,172      +54 ps       ``head`` to ``u_rec.record``
``make synth SYNTH_TOP=lgz_dma``     162,629    33,859     +7 ps        ``u_atc.inv_last`` to ``u_atc.slot_stale``
``make synth SYNTH_TOP=lgz_rdm``     623,288    182,645    +52 ps       ``u_dibuf.p1_rot`` to ``u_dibuf.p2_addr``
``make synth SYNTH_TOP=lgz_siso``    252,476    47,953     +1 ps        ``u_win.alpha_load`` to ``u_lane.alpha_reg``
``make synth SYNTH_TOP=lgz_dec``     667,642    165,376    +131 ps      ``u_siso.u_win.acq_mode`` to ``u_lane.acq_reg``
``make synth``                       1,570,475  414,213    -2,001 ps    ``u_sfq.fsm_wq`` to ``u_sfq.fsm_bucket``
===================================  =========  =========  ===========  ===============================================

The whole block misses the clock although each unit in the table meets it
alone. In the block the wire estimate grows with the area, and under the
relaxed aim the long paths are left unrepaired, so the same logic comes out
much slower. The estimate report of the same synthesis, which ``make
synth`` does not print, gives the latest path of each kind (register to
register, port to register, register to port, port to port).

========================================================  ===========  ==============================================
path                                                      slack        cause
========================================================  ===========  ==============================================
``u_sfq.fsm_wq`` to ``u_sfq.fsm_bucket``, ``drr_bucket``  -2,001 ps    next-bucket search over 64 buckets in one cycle
``paddr`` to ``u_portal.u_table.row_pasid``               -1,938 ps    table write decoded and written in the APB
                                                                       access cycle
``u_dma.u_wqueue.read_ptr`` to ``m_wdata``                -470 ps      write data port driven through a multiplexer
``paddr`` to ``prdata``                                   -322 ps      APB read data combinational from the address
========================================================  ===========  ==============================================

Changes for timing
------------------

Two crossings between units and one lookup were cut with registers. None
of them changes a port of ``lgz_portal``, ``lgz_sfq`` or ``lgz_csr``.

The scheduler takes ``enq_*`` into an arrival register before its update
pipeline. The portal still raises ``enq_valid`` in the cycle of its
decision, and its counts of queued descriptors and used slots still change
in that cycle. The descriptor reaches the store one cycle later. The bucket
hash and the job cost are computed at the port with the salt of that cycle,
so a salt step in between does not move the job. A slot counted by the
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
