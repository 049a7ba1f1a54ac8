SISO lanes
==========

``lgz_siso`` holds the 16 radix-4 max-log-MAP lanes of the decoder, one
shared schedule unit and the tail vector unit. Every lane runs the same
schedule on its own sub-block, so the schedule counters exist once
(``lgz_siso_win``) and broadcast their controls to all lanes. The
arithmetic, the window rules and the output times are those of the
microarchitecture specification (sections Trellis, Branch metrics, State
metrics, LLR and extrinsic, Windows acquisition and borders, and Schedule).
This note describes how the lanes implement them.

Lane structure
--------------

Each lane (``lgz_siso_lane``) contains four recursion units and two
memories:

* the alpha unit, which runs forward over the previous lane's last Ab
  steps as the acquisition pairs arrive and then over the sub-block as
  pairs arrive, and writes alpha at every even node of the sub-block into
  the ring;
* the acquisition unit, which runs the beta recursion backward over the
  first ``ACQ_LEN`` steps of the next window, and for the last window over
  the first Ab steps of the next lane;
* the beta unit, which runs backward over a window from the acquisition
  result or the end vector;
* the LLR unit (``lgz_siso_llr``), which forms the two LLRs of a pair from
  alpha, beta and the branch metrics.

Each recursion unit is a radix-4 ACS (``lgz_siso_acs``) fed by its own
branch-metric stage (``lgz_siso_bmu``). The branch-metric stage registers
the 16 two-step branch sums and, for every state, the six differences that
the comparators need. The ACS therefore adds the four candidates and
compares them in parallel, and each comparator takes the sign of
(metric_i - metric_j + delta_ij) modulo 2048. A priority select picks the
largest candidate, the lowest index on a tie.

State metrics are kept modulo 2048 in 11 bits throughout, also in the LLR
unit. Every compare there involves candidates less than 1024 apart, so the
modulo compare is exact and the LLR is the 11-bit modulo difference of the
two maxima.

Ports
-----

The port list is the one given for ``lgz_siso`` in the microarchitecture
specification, section Decoder core internals. You must drive it as
follows.

==================  ==========================================================
signal              use
==================  ==========================================================
hi_start            high with ``in_valid`` low for exactly Ab/2 consecutive
                    cycles, the acquisition pairs, the last one just before
                    pair 0; then high with ``in_valid`` in the cycle of pair
                    0; always together with ``hi_code`` and ``hi_first`` of
                    the half-iteration
in_valid            high for exactly B/2 consecutive cycles from ``hi_start``
cfg_sub_len         B, even, held from the first ``hi_start`` of a job until
                    its last output
cfg_win             W, even and from 16 to 64, held like ``cfg_sub_len``
cfg_lanes_log2      2, 3 or 4, held like ``cfg_sub_len``
tail_llr            held from the first ``hi_start`` of a job until its last
                    output
out_valid           high for B/2 consecutive cycles per half-iteration, from
                    lane time W/2 + ``ACQ_LEN`` + ``SISO_OUT_DELAY``
==================  ==========================================================

Ab = min(2 floor(W/4), B) is formed from ``cfg_win`` and ``cfg_sub_len``.
The schedule unit registers Ab/2, the tap indices and the halves of B and W,
and forms the controls of pair 0 from these registers. ``hi_start`` and the
configuration ports therefore reach only the last multiplexer before a
register, and pair 0 uses the configuration of the cycle before it. This is
why you must hold the configuration from the first ``hi_start``.
The next ``hi_start`` may come at any time from B/2 + Ab/2 cycles after the
previous one. With overlap on it comes exactly B/2 + Ab/2 cycles later, and
with overlap off B/2 + L cycles later, so the acquisition pairs then arrive
while the previous half-iteration is still producing output. Lanes at or
above P take no part in the border exchange and drive zeros on their
outputs.

Pipeline
--------

Lane time 0 is the cycle of ``hi_start``, and pair m arrives at lane time m.
For pair (w, j) let T = (w+1) W/2 + ``ACQ_LEN`` + (len_w/2 - 1 - j), the
first beta cycle that the specification names.

=====================================================  ======================
step                                                   lane time
=====================================================  ======================
acquisition pair k (k = 0 .. Ab/2-1) arrives           k - Ab/2
alpha ACS of acquisition pair k, from the alpha        k - Ab/2 + 2
border of lane i-1 (or equal) at k = 0
x = sat127(Ls + La) and y registered                   m + 1
x and y of lane i+1's pair m < Ab/2 into the capture   m + 1
store
alpha branch metrics and differences registered        m + 2
alpha ACS of pair m, ring write of alpha at node 2m    m + 2
(lane 0 starts pair 0 from the known vector)
acquisition for window w, pair (w+1) W/2 + 3 - c       (w+1) W/2 + 5 + c
border acquisition, captured pair Ab/2 - 1 - c, from   NW W/2 + 9 - Ab/2 + c
the beta border of lane i+1 (or equal) at c = 0
ring read of pair (w, j)                               T - 1
beta branch metrics registered                         T
beta ACS of pair (w, j)                                T + 1
LLR stages (odd node, path sums, maxima, Lh, outputs)  T + 1 to T + 5
output of pair (w, j)                                  T + 6
=====================================================  ======================

The beta ACS runs one cycle after T because the acquisition cannot start
before its last input pair has passed two register stages. The LLR unit has
five stages instead of six, so the output still leaves at T +
``SISO_OUT_DELAY``. The acquisition reads its branch values from a six-deep
delay line behind the input register instead of from the ring, because the
newest pair it needs arrived only two cycles earlier.

A window's beta always starts in the cycle after the previous window's beta
ends. Across half-iterations with overlap, Ab/2 idle cycles lie between
them. One beta unit and one acquisition unit serve every half-iteration in
flight. The border acquisition takes the slot that a window acquisition
for the last window would take, and ends in the same cycle (lane time
NW W/2 + 8), so the last window's beta is not delayed. It starts after
the acquisition of window NW-2 has ended because Ab <= W. Because
Ab <= W/2, its first ACS comes at least nine cycles after the capture of
the pair it uses, which leaves room for the capture store read and the
branch-metric register.

Storage
-------

=========================  ===========================  ======================
store                      size per lane                contents
=========================  ===========================  ======================
ring                       128 x 120 bits               alpha at node 2m and
                                                        x, y of both steps
acquisition store          64 x 88 bits                 beta at node
                                                        min(vW + A, B) per
                                                        code
alpha border               2 x 88 bits                  alpha at node B - Ab
                                                        per code
beta border                4 x 88 bits                  beta at node Ab per
                                                        code and iteration
                                                        parity
capture store              32 x 32 bits                 x and y of lane
                                                        i+1's last 32
                                                        captured pairs
end vectors                2 x 88 bits                  acquisition and beta
                                                        end vector, selected
                                                        a cycle ahead
=========================  ===========================  ======================

Acquisition pairs are not written into the ring. A pair stays in the ring
from its alpha cycle to its ring read, at most
W + ``ACQ_LEN`` - 4 cycles (68 for W = 64). The write address advances once
per input pair and wraps at 128, so no pair is overwritten while it is
still needed, also when the next half-iteration writes behind it with
overlap on. The acquisition store keeps the vector of window v of code c
at address 32 c + v.

The beta border needs two entries per code. Lane i reads lane i+1's beta at
node Ab from half-iteration h-2 when its border acquisition starts, and
with two or more windows lane i+1 has already written the value of h by
then. The half-iteration's iteration parity selects the entry, so h writes
one entry and reads the other. The alpha border and the acquisition store
are read before the same half-iteration writes them, so one entry per code
is enough. The vector stores are read as equal vectors while ``hi_first``
is set, and nothing of an earlier job reaches a later one.

The border acquisition of h must use the x and y values that lane i+1
reads in its own pairs of h. With overlap, later half-iterations capture
their pairs before it has run (for K=40 and W=64, h+2 captures at lane
times 21 to 25 and the border acquisition of h runs at 36 to 40), so
entries per half-iteration parity are not enough. The capture store is
therefore a ring of 32 pair slots. Its write address is a running count
that advances once per captured pair and wraps at 32, and the schedule
unit keeps the count at which h began to capture next to the other
controls of h. The border acquisition of h reads captured pair m at that
count plus m, modulo 32. For every LTE K and every even W from 16 to 64,
at most 31 pairs are captured after a pair and up to the ACS that uses
it (K=264, W=64, overlap on), so no slot is overwritten while it is
still needed. Gaps between half-iterations only lower this count.

The tail vectors of both codes are computed from ``tail_llr`` two cycles
after it changes and are shared by whichever lane is last.

Timing
------

The synthesis figures below are for the whole of ``lgz_siso`` with the RAM
wrappers mapped to macros and clock gating, at the slow corner (RVT, SS)
with a 2,500 ps clock and the block's port delays. Synthesis gives up spare
time for area, so the slack is small by construction. Its own estimate for a
build for speed is about 880 ps to spare. The figures were measured with
``make synth SYNTH_TOP=lgz_siso``. The layouts of the unit are listed in the
Timing document, section Layout.

==========================  =================================================
figure                      value
==========================  =================================================
cells                       262,371 (area 57,032 um2)
registers                   62,806
worst setup slack           +8 ps, by the synthesis estimate of the layout
worst path                  ``u_win.beta_ctrl`` to the beta metrics of lane 7
==========================  =================================================

Verification
------------

The unit testbench (``dv/tb/siso``) feeds every lane its inputs from the
reference model, computes the interleaved positions itself and checks the
extrinsic, a-posteriori and hard outputs of every lane at the exact output
cycle. Its tests are listed in ``dv/tests/siso.tests`` and cover the
following cases.

=============================  ==============================================
case                           tests
=============================  ==============================================
P = 4 and a partial window     ``siso_k40_w16``, ``siso_k40_w64_overlap``
P = 8                          ``siso_k48_w20_overlap``
windows of 16, 32 and 64       ``siso_k1056_*``, ``siso_k6144_*``
other windows (20, 22, 50)     ``siso_k512_w20``,
                               ``siso_k6144_w22_saturated``,
                               ``siso_k1024_w50_overlap``
every even window, 16 to 64    ``siso_sweep_*``
last window of exactly A       ``siso_k1024_w28_last_acq``,
                               ``siso_k1056_w58_overlap_last_acq``
LLRs of +-127                  ``*_saturated``,
                               ``siso_k6144_w64_overlap_strong``
16 half-iterations             ``siso_k1056_w32_overlap_long``
two different predecessors     ``siso_predecessors_overlap``,
                               ``siso_predecessors_plain``
gaps between half-iterations   ``siso_k1056_w16_jitter``
reset in mid-traffic           ``siso_reset_mid_job``
W changed between jobs         ``siso_window_change``
=============================  ==============================================

A multi-job test configures each job two cycles after the previous job's
last output and starts it ``JOB_GAP`` cycles later, without a reset. A
sweep test runs one job for every even W from 16 to 64 in this way, so it
also checks that no job depends on the one before.

The bound checker (``dv/sva/lgz_siso_chk.sv``) asserts that every compared
difference of the alpha, acquisition and beta units of an active lane is
below 1024, that ``in_valid`` is high exactly in the B/2 cycles from
``hi_start``, and that ``out_valid`` follows ``in_valid`` by W/2 +
``ACQ_LEN`` + ``SISO_OUT_DELAY`` cycles, with the W in force when the pair
arrived. This gives one output per input pair in every half-iteration.
It also asserts that ``cfg_win`` and ``cfg_sub_len`` stay unchanged from
the cycle after a ``hi_start`` until the last output that is due.
The checker computes the compared difference from the 11-bit modulo metric
difference, so it cannot see a metric spread that has already wrapped past
1024.
