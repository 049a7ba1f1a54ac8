Legazpi-FEC interface specification
===================================

Legazpi-FEC decodes and encodes LTE-Advanced turbo code blocks for many
host processes at once. You submit a job by writing a 64-byte descriptor to
one of eight work-queue portals. The block checks the write against the
submitting PASID's entry in its permission table, queues the job fairly
among the PASIDs of that work queue, reads the job's input LLRs through its
own translation cache, decodes, writes the output and a 32-byte completion
record into the submitter's address space, and can send an interrupt
message. This document gives everything that is visible at the block's
ports and registers. The decoder's arithmetic and schedule are in the
microarchitecture document.

Ports
-----

The block runs on one clock. Every port is synchronous to ``clk``.

Clock and reset
~~~~~~~~~~~~~~~

=========  ===  =====  =====================================================
port       dir  width  description
=========  ===  =====  =====================================================
clk        in   1      400 MHz clock
rst_n      in   1      asynchronous active-low reset, deasserted through a
                       two-stage synchronizer inside the block
=========  ===  =====  =====================================================

Portal slave (AXI4, prefix ``s_``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

=============  ===  =====  ================================================
port           dir  width  description
=============  ===  =====  ================================================
s_awvalid      in   1
s_awready      out  1
s_awid         in   8
s_awaddr       in   16
s_awlen        in   8      must be 0
s_awsize       in   3      must be 6 (64 bytes)
s_awburst      in   2      ignored
s_awuser       in   22     [19:0] PASID, [20] privileged, [21] deferrable
s_wvalid       in   1
s_wready       out  1
s_wdata        in   512
s_wstrb        in   64     must be all ones
s_wlast        in   1
s_bvalid       out  1
s_bready       in   1
s_bid          out  8
s_bresp        out  2      OKAY, or SLVERR for a malformed write
s_buser        out  1      1 accepted, 0 retry
s_arvalid      in   1
s_arready      out  1
s_arid         in   8
s_araddr       in   16
s_arlen        in   8
s_arsize       in   3
s_arburst      in   2
s_rvalid       out  1
s_rready       in   1
s_rid          out  8
s_rdata        out  512    zero
s_rresp        out  2      always SLVERR
s_rlast        out  1
=============  ===  =====  ================================================

Memory master (AXI4, prefix ``m_``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

=============  ===  =====  ================================================
port           dir  width  description
=============  ===  =====  ================================================
m_awvalid      out  1
m_awready      in   1
m_awid         out  4
m_awaddr       out  64     physical address
m_awlen        out  8      at most 63, bursts never cross 4 KB
m_awsize       out  3      always 6
m_awburst      out  2      always INCR
m_awuser       out  21     [19:0] PASID, [20] privileged
m_wvalid       out  1
m_wready       in   1
m_wdata        out  512
m_wstrb        out  64
m_wlast        out  1
m_bvalid       in   1
m_bready       out  1
m_bid          in   4
m_bresp        in   2
m_arvalid      out  1
m_arready      in   1
m_arid         out  4
m_araddr       out  64
m_arlen        out  8
m_arsize       out  3      always 6
m_arburst      out  2      always INCR
m_aruser       out  21     [19:0] PASID, [20] privileged
m_rvalid       in   1
m_rready       out  1
m_rid          in   4
m_rdata        in   512
m_rresp        in   2
m_rlast        in   1
=============  ===  =====  ================================================

Addresses on the memory master are aligned to 64 bytes. The block asserts
the strobes of the bytes it writes and ignores the read bytes it does not
need. Read data of one ID returns in order, and IDs may interleave. B
responses may return in any order across IDs. The block keeps ``m_rready``
and ``m_bready`` high outside reset, because it reserves buffer space before
it issues a request.

Translation streams
~~~~~~~~~~~~~~~~~~~

All four streams use valid/ready handshakes.

=================  ===  =====  ===============================================
port               dir  width  description
=================  ===  =====  ===============================================
xreq_valid         out  1      translation request
xreq_ready         in   1
xreq_tag           out  3      request slot, echoed by the completion
xreq_pasid         out  20
xreq_priv          out  1
xreq_vpn           out  52     virtual 4 KB page number
xcpl_valid         in   1      translation completion
xcpl_ready         out  1
xcpl_tag           in   3
xcpl_ok            in   1      0: denied
xcpl_ppn           in   52     physical 4 KB page number of the page base
xcpl_size2m        in   1      1: a 2 MB page (ppn[8:0] and vpn[8:0] are
                               ignored)
xcpl_read          in   1      read permission
xcpl_write         in   1      write permission
inv_req_valid      in   1      invalidation request
inv_req_ready      out  1
inv_req_tag        in   8
inv_req_pasid      in   20
inv_req_all        in   1      1: every page of the PASID
inv_req_vpn_first  in   52     first page of the range, inclusive
inv_req_vpn_last   in   52     last page of the range, inclusive
inv_cpl_valid      out  1      invalidation completion
inv_cpl_ready      in   1
inv_cpl_tag        out  8
=================  ===  =====  ===============================================

At most eight translation requests are outstanding, one per tag. A
completion may come in any order. After a SUCCESS page response the block
sends a translation request for the page even when it holds a translation
for it. When an invalidation or a later such request overlaps that request,
the block may send another translation request with the same tag for the
same page after the first one's completion, and you answer it like any
other. A denied completion, or one without the
permission that the access needs, ends the job with FAULT, unless the job
asks for a page request (section Page requests).

Page request streams
~~~~~~~~~~~~~~~~~~~~

Both streams use valid/ready handshakes and belong to the translation
interface.

=================  ===  =====  ===============================================
port               dir  width  description
=================  ===  =====  ===============================================
preq_valid         out  1      page request
preq_ready         in   1
preq_tag           out  4      the stream that faulted, echoed by the
                               response
preq_pasid         out  20
preq_priv          out  1
preq_vpn           out  52     virtual 4 KB page number
preq_write         out  1      1: write access, 0: read access
prsp_valid         in   1      page response
prsp_ready         out  1
prsp_tag           in   4
prsp_code          in   2      0 SUCCESS, 1 INVALID, 2 FAILURE (3 is taken
                               as FAILURE)
=================  ===  =====  ===============================================

The tag of a page request is the number of the DMA stream that faulted
(section Page requests), so at most one request per tag is outstanding,
and a request never waits for a tag that another stream holds.

Interrupt messages
~~~~~~~~~~~~~~~~~~

============  ===  =====  ===================================================
port          dir  width  description
============  ===  =====  ===================================================
irq_valid     out  1
irq_ready     in   1
irq_vector    out  11
irq_pasid     out  20     the job's PASID, or 0 for the error interrupt
============  ===  =====  ===================================================

Configuration (APB4)
~~~~~~~~~~~~~~~~~~~~

============  ===  =====  ===================================================
port          dir  width  description
============  ===  =====  ===================================================
psel          in   1
penable       in   1
pwrite        in   1
paddr         in   12     byte address, bits [1:0] ignored
pwdata        in   32
pstrb         in   4      a write with any strobe clear is refused
pprot         in   3      ignored
pready        out  1      low in the first cycle of the access phase, high
                          in the second
prdata        out  32
pslverr       out  1
============  ===  =====  ===================================================

Outside reset, a read and a write each take exactly one wait state. The
block registers the access in the first cycle of the access phase and
answers with ``pready``, ``prdata`` and ``pslverr`` in the second. A read
returns the register as it was in the first cycle of the access phase, and
a write takes effect at the end of the cycle in which ``pready`` is high.

Reset
-----

The block has one clock domain and one reset. While ``rst_n`` is low, and
for the two cycles of the synchronizer after it rises, every ready and
valid output is low. A reset clears the permission table, the queues, the
job table, the translation cache, the statistics and the error log, and
abandons every outstanding AXI, translation, page request and interrupt
transfer. The environment must reset its side of those ports too. In
particular it drops, without an answer, every page request that is
outstanding when ``rst_n`` falls, as a PCIe function reset does, so every
tag is free after the reset and a response to a request from before the
reset never reaches the block. From the first cycle
after the synchronizer, the portal answers writes (with retry until the
table has an entry) and the APB port answers accesses. An APB access whose
setup or access phase falls in those cycles waits with ``pready`` low and
then completes normally, with the data and ``pslverr`` of an access made
after reset. Decoding begins
after an internal sweep that clears the deinterleave buffer (about 200
cycles), which delays only the first job. ``STATUS.initialized`` is set when
the sweep ends and stays set until the next reset. You can program the
registers and submit jobs before that.

The payload outputs of a channel, apart from those that the port tables
give as constants, are defined only while the channel's valid is high. They
may be unknown from reset until the first transfer on the channel (for
example ``s_bid``, ``s_bresp``, ``s_buser``, the ``xreq_`` fields,
``irq_vector`` and ``irq_pasid``).

Portal
------

The eight portals are the 4 KB pages at ``s_awaddr`` 0x0000 to 0x7FFF; work
queue q is the page q (``s_awaddr[14:12]``). Any 64-byte aligned offset
within the page is accepted. A write is malformed when ``s_awlen`` is not 0,
``s_awsize`` is not 6, ``s_awaddr[5:0]`` is not 0, ``s_awaddr[15]`` is 1, or
any ``s_wstrb`` bit is 0. A malformed write gets BRESP SLVERR with BUSER 0,
changes no state, is counted and is logged with reason 1.

A well-formed write gets BRESP OKAY. It is accepted (BUSER 1) when all of
the following hold, and otherwise retried (BUSER 0). The checks are listed
in their order, each with its reason code; the first failing one names the
reason in the error log:

1. A valid, enabled table entry holds the PASID (reason 2).
2. The entry does not require privilege, or the write is privileged
   (reason 3).
3. The entry allows the descriptor's opcode, and the opcode belongs to the
   engine that the work queue is bound to (reason 4).
4. The entry's WQ mask has bit q (reason 5).
5. Work queue q is enabled (reason 6).
6. Work queue q holds fewer descriptors than its limit (reason 7).
7. The descriptor store has a free slot (reason 8).
8. The entry's outstanding count is below its quota (reason 9).
9. No abort or drain is pending for the entry or for work queue q
   (reason 10).

An accepted write stores the descriptor, takes a slot and increments the
entry's outstanding count in one step. A retried write changes nothing but
the statistics and the error log. A deferrable write that is malformed or
fails reasons 2 to 5 logs one entry with code 1 (retry). A write with the
deferrable bit clear that is not accepted is dropped, because the host
cannot resubmit it, and logs one entry with code 2 (drop) whatever its
reason. A dropped write also counts in ``STAT_DROPPED``, besides
``STAT_MALFORMED`` or ``STAT_RETRIED``. The block can take one
write per cycle. B responses come in the order of the writes.

A retried write can be overtaken by a later write of the same submitter
that is accepted. To keep its jobs in order, a submitter waits for the B
response of each write before it sends the next one to the same work queue,
and sends a retried write again before any later one. A malformed write is
refused again if it is sent unchanged.

An accepted job stays outstanding, and counts against its entry's quota,
until the B response of its completion record. The count is decremented
three cycles after the cycle of that B response, so a write whose address
and last data beat are in by the cycle after it still sees the old count.
When an accept and a retirement of the same entry fall in one cycle, both
take effect, and the quota check uses the count before both.

Permission table
~~~~~~~~~~~~~~~~

The table has 256 rows in 64 sets of 4 ways. The row index is set x 4 + way.
A PASID may only live in the set::

    set(pasid) = pasid[5:0] ^ pasid[11:6] ^ pasid[17:12] ^ {4'b0, pasid[19:18]}

Software chooses the way. The block knows a queued job by its row; each job
also keeps its own PASID and privilege from the portal write, and every
memory access, record and interrupt of the job uses those.

You write a row through the staging registers (``PTAB_*``). A row write
that changes the PASID or the valid bit of a row whose outstanding count is
not zero is refused, and so is a valid row in the wrong set or a valid
PASID that is already valid in another way of its set. A refused write
changes nothing and sets ``PTAB_CMD.refused``. The enable bit, privilege
bit, opcode mask, WQ mask and quota can be changed at any time, and apply
to the next portal write. A table write and a portal write in one cycle:
the portal decision uses the row as it was before the write.

Descriptor
----------

A descriptor is 64 bytes, read as sixteen little-endian 32-bit words.
Every bit of words 0 to 7 that the table below does not name is reserved,
word 7 whole, and must be 0 (check 10 of the validation). Words 8 to 15
hold four 64-bit virtual addresses, each with its low half in the even
word. A buffer or record may start at any byte address and may cross
pages. The job column says which kind of job reads the field.

=====  =====  ==============  ======  ============================================
word   bits   field           job     meaning
=====  =====  ==============  ======  ============================================
0      7:0    opcode          both    0x01 decode, 0x02 encode
0      8      overlap         decode  overlapped half-iterations
0      9      out_llr         decode  output 8-bit LLRs instead of hard bits
0      10     harq_in         decode  combine with the stored HARQ image
0      11     harq_out        decode  write the combined HARQ image back
0      12     irq             both    send an interrupt message after the record
0      13     block_on_fault  both    on a missing page or a missing permission,
                                      send a page request and wait for the page
                                      instead of ending with FAULT (section Page
                                      requests)
0      17:16  stop            decode  0 none, 1 CB CRC24B, 2 TB CRC24A on the
                                      last CB
0      18     tb_first        decode  first CB of a transport block
0      19     tb_last         decode  last CB of a transport block
0      20     cb_crc24b       both    the CB carries a CRC24B (with crc_attach,
                                      the encoder attaches CRC24B, not CRC24A)
0      21     crc_attach      encode  attach a CRC, ignored by a decode job
0      22     tb              decode  the CB belongs to a transport block on
                                      tb_ctx
0      27:24  tb_ctx          decode  TB CRC context, 0 to 15
1      12:0   K               both    code block size
1      21:16  F               both    filler bits
1      28:24  half_iters      decode  maximum half-iterations H
2      12:0   f1              both    QPP coefficient
2      28:16  f2              both    QPP coefficient
3      16:0   E               both    rate-matched length
3      30:24  W               decode  window length in steps
4      14:0   k0              both    circular-buffer start position
4      30:16  Ncb             both    circular-buffer size
5      10:0   vector          both    interrupt vector
6      31:0   tag             both    returned in the record
8-9           in_addr         both    virtual address of the E input LLRs, or of
                                      the encoder's payload
10-11         harq_addr       decode  virtual address of the HARQ image, read
                                      only with harq_in and written only with
                                      harq_out
12-13         out_addr        both    virtual address of the output
14-15         rec_addr        both    virtual address of the completion record
=====  =====  ==============  ======  ============================================

Validation
~~~~~~~~~~

Every dispatched job is validated before it runs. A job that fails gets a
record with status DESC_ERROR and the code of the first failing check in
this order, and moves no data:

======  =================  ==================================================
code    field              fails when
======  =================  ==================================================
1       opcode             not 0x01 or 0x02, or not the opcode of the
                           engine that dispatched the job (the portal
                           already retries such writes, so this guards
                           a work queue bound to the other engine while
                           it still holds descriptors)
2       K                  not one of the 188 LTE sizes
3       F                  F > 63 or F >= K, or for an encode job with
                           crc_attach, F + 24 >= K
4       E                  E = 0 (E <= 2^17-1 by width)
5       Ncb                Ncb = 0 or Ncb > 3 K_Pi, K_Pi = 32 ceil((K+4)/32)
6       Ncb (empty)        every circular-buffer position below Ncb is NULL
7       k0                 k0 >= Ncb
8       half_iters         decode job: H < 2 or H > 16
9       W                  decode job: W odd, W < 16 or W > 64
10      reserved           a reserved bit is set, or a decode-only bit
                           of an encode job
11      stop               stop = 3, or stop = 2 on a CB that lacks tb or
                           tb_last
12      tb_ctx             TB context rules (below)
13      f1, f2             f1 >= K or f2 >= K
14      block_on_fault     block_on_fault is set and ``WQ_CFG.pr_enable`` of
                           the job's work queue is 0 in the cycle the job
                           is dispatched
======  =================  ==================================================

The QPP property of f1 and f2 is not checked. With coefficients that map
two lanes to one bank, the record carries the QPP conflict flag, the output
is undefined and the block goes on with the next job.

Rate dematching
---------------

The input is E signed 8-bit LLRs at ``in_addr``, each first clamped to
[-127, 127]. They are placed on the circular buffer of TS 36.212 section
5.1.4.1: three streams d0, d1, d2 of D = K+4 positions, R = ceil(D/32) rows
of the sub-block interleaver, ND = 32R - D dummy positions, the column
permutation of Table 5.1.4-1, and w_k = v0_k for k < K_Pi, w_{K_Pi+2k} =
v1_k, w_{K_Pi+2k+1} = v2_k. Positions d < F of d0 and d1 are filler and
NULL, like the dummies. Input LLR j goes to the j-th non-NULL position of
the sequence w_{(k0 + i) mod Ncb}, i = 0, 1, 2, .... Where a position
receives more than one LLR, the values are summed in input order with
saturation to [-127, 127] after each addition.

The combined value of each stream position is sat127(H + A), where A is
the saturated sum above (0 for a position that received nothing) and H is
the stored HARQ value when harq_in is set, else 0. After combining, filler
positions of d0 are set to +127 and those of d1 to 0.

The HARQ image at ``harq_addr`` is 3K + 12 bytes. With P lanes and
B = K/P (see the microarchitecture document), byte s K + r P + j holds
stream s at position jB + r, for s = 0 to 2, r = 0 to B-1 and j = 0 to
P-1. Byte 3K + 4s + t holds stream s at tail position K + t. With harq_out
set, the block writes the combined values (after the filler values are set)
back to the same image. You allocate and zero the image before a first
transmission, or leave harq_in clear.

Transport-block CRC contexts
----------------------------

Sixteen contexts check the CRC24A of a transport block that spans several
code blocks. Each holds a running CRC, an open flag and the PASID that
opened it. A CB with tb clear uses no context, and its tb_first and
tb_last must be 0 (else code 12). For a CB with tb set, validation updates
the open flag and the owner in dispatch order:

* A CB with tb_first needs a closed context. It opens the context for its
  PASID, unless it also has tb_last, which leaves the context closed.
* A CB without tb_first needs a context that is open and owned by its
  PASID. A CB with tb_last closes the context.
* Any other case fails with code 12, and a CB that fails any check leaves
  the context as it was. An abort of a PASID row closes the contexts that
  its PASID owns, and none of them opens again for a CB that the abort
  ends.

Each CB with tb set that passes validation has events on its context, and
the block handles the events of one context strictly in dispatch order,
each one waiting until the events of every earlier CB of that context have
been handled:

* A CB that ends its decode (status OK, whatever its flags) folds in the
  CRC24A of its payload positions F to K-1 (F to K-25 when cb_crc24b is
  set): the context becomes ctx x^len + crc mod g24A, where len is the
  number of those positions, and ctx is taken as 0 for a first CB.
* A CB that ends any other way (FAULT or BUS_ERROR on any stream, or
  ABORTED) is settled without a fold, and leaves the running CRC as it was.
* A last CB (tb_last set, tb_first clear) reads the running CRC when its
  decode starts. The job starts (its input is read) only after every
  earlier CB of its context has been folded or settled, and later jobs
  that do not depend on it start before it (section Page requests, What
  waits with a job).

The TB check of a last CB passes when the value it read, times x^len, plus
its own payload CRC of the half-iteration, is zero. A CB with both tb_first
and tb_last is checked from a context of 0, for stop rule 2 and
tb_crc_pass. With stop rule 2,
decoding stops after the first half-iteration whose TB check passes. The
record's tb_crc_pass flag reports the check after the last half-iteration
done for every OK last CB, whatever the stop rule. A first CB of the next
TB on the same context folds only after the previous TB's last CB has
ended, so it never changes the value that the last CB reads. An abort of
the PASID row or the work queue of a waiting last CB, or a cancel of it,
ends it with ABORTED. A CB that fails validation has no event.

A CB that an abort ends before an engine starts it, in the job table or
before its dispatch, still takes its turn in dispatch order: it opens or
closes its context by the rules above and is settled without a fold, so the
CBs that follow it find the context open or closed as if it had run. The
exception is a CB that an abort of its PASID row ends, which opens and
closes no context. A drain ends no CB, so every CB of a drained target
folds or settles by its own status.

Output
------

The output at ``out_addr`` holds the K-F payload positions F to K-1 of the
last half-iteration done. With out_llr clear, it holds ceil((K-F)/8)
bytes, and payload bit j (position F+j) is bit j mod 8 of byte j/8, 1 for
a negative a-posteriori LLR. Unused bits of the last byte are 0. With
out_llr set, it holds K-F signed bytes, the 8-bit a-posteriori LLRs.

Encoder jobs
------------

An encode job (opcode 0x02) turns a payload into E rate-matched bits. The
encoder builds the code block c_0 to c_(K-1) of TS 36.212 section 5.1.2:

* c_k = 0 for the F filler positions k < F.
* c_(F+j) is payload bit j. The payload is L = K-F bits, or L = K-F-24
  with crc_attach, read from ``in_addr`` as ceil(L/8) bytes, bit j at bit
  j mod 8 of byte j/8. Bits of the last byte past L are ignored.
* With crc_attach, c_(K-24) to c_(K-1) are the 24 parity bits of TS 36.212
  section 5.1.1 over the payload bits, first parity bit at c_(K-24). The
  polynomial is CRC24B when cb_crc24b is set and CRC24A otherwise.

The block is encoded as in TS 36.212 section 5.1.3.2 with the descriptor's
f1 and f2 as the QPP coefficients: d0 is the systematic stream, d1 the
parity of the first constituent encoder and d2 that of the second, each of
K+4 bits with the trellis termination of section 5.1.3.2.2 at positions K
to K+3. Positions k < F of d0 and d1 are NULL, as in rate dematching.

Rate matching uses the same circular buffer as rate dematching (section
Rate dematching): sub-block interleaving of d0, d1 and d2, bit collection
into w, and the output bits e_j = w_((k0 + i) mod Ncb) for i = 0, 1, 2, ...,
skipping NULL positions, until E bits have been taken. E may be smaller
than K, or larger than the number of non-NULL positions below Ncb, in
which case bits repeat. The block writes ceil(E/8) bytes at ``out_addr``,
bit e_j at bit j mod 8 of byte j/8. Unused bits of the last byte are 0.

An encode job uses opcode, irq, cb_crc24b, crc_attach, K, F, f1, f2, E,
k0, Ncb, vector, tag, in_addr, out_addr and rec_addr. H and W are not
read. The decode-only bits (overlap, out_llr, harq_in, harq_out, stop,
tb_first, tb_last, tb and tb_ctx) must be 0 and fail check 10 otherwise,
so an encode job never touches a TB context. A decode job ignores
crc_attach. The encoder's streams run in the order input, output. Back to
back, K=6,144 rate 1/3 encode jobs (E = 18,444) take at most 900 cycles
each. As for decode jobs, the QPP property of f1 and f2 is not checked.
With coefficients that are not a permutation, the output is undefined, the
record is an OK record without a flag, and the block goes on with the next
job.

Completion record
-----------------

The record is 32 bytes, eight little-endian words, written to
``rec_addr`` under the job's PASID after every data write of the job has its
B response. Exactly one record is written for every accepted descriptor.
The done bit is 1 in every record, so you can clear word 0 before you
submit the job and poll it. A record that lies within one 64-byte line, as
every 32-byte aligned record does, is written by a single one-beat burst.

====  =======  ============  ================================================
word  bits     field         meaning
====  =======  ============  ================================================
0     7:0      status        0 OK, 1 DESC_ERROR, 2 FAULT, 3 BUS_ERROR,
                             4 ABORTED
0     15:8     field         DESC_ERROR: failing check code; FAULT and
                             BUS_ERROR: stream (1 input, 2 HARQ read,
                             3 HARQ write, 4 output)
0     16       cb_crc_pass   CRC24B check of the last half-iteration passed
0     17       tb_crc_pass   the TB CRC24A passed on this last CB
0     18       stop_fail     a stop rule was set and its CRC never passed
0     19       qpp_conflict  two lanes met in one bank
0     21:20    pr            FAULT: the page request of the fault, 0 none
                             sent, 1 answered INVALID, 2 answered FAILURE,
                             3 answered SUCCESS and the page was still
                             denied
0     28:24    half_iters    half-iterations done
0     31       done          always 1
1     31:0     bytes         OK: output bytes written; FAULT: bytes of the
                             faulting stream done before the fault
2-3            fault_addr    FAULT: first address of the stream in the
                             denied 4 KB page
4     31:0     cycles        engine cycles of the microarchitecture document
5     31:0     tag           the descriptor's tag
6     19:0     pasid         the job's PASID
6     26:24    wq            the job's work queue
7              reserved      0
====  =======  ============  ================================================

A record carries tag, pasid, wq and done for every status. An OK record
also carries flags, half_iters, bytes and cycles. A DESC_ERROR record
carries field. A FAULT record carries field, pr, bytes and fault_addr, and a
BUS_ERROR record field. Every other field is 0. An OK encode record
carries bytes = ceil(E/8), cycles = the encoder cycle function of the
microarchitecture specification (section Encoder cost) and flags and
half_iters of 0. This cycles figure is the encoder's cost estimate, not a
measured time. A FAULT or BUS_ERROR on one
stream ends the job, and no later stream of the job starts. A decode job
reads its input and its HARQ image together, then writes the HARQ image and
then the output. When both reads fail, the record reports the input stream,
and a HARQ read can have been issued for a job whose input faults. No HARQ
write burst or HARQ write page request is issued before both reads have
ended well, that is, before every beat of both has returned with an OKAY
response. A HARQ read that waits for a page therefore holds back the HARQ
write, and a job whose input or HARQ read fails leaves its HARQ image
unchanged. When the HARQ write faults, the HARQ image is undefined. When a
record's own write faults or gets an error response, the block logs it and
sends the error interrupt.

The records of one (PASID, WQ) pair follow the order of its accepted
portal writes, also when the work queue is bound to the other engine while
it still holds jobs. The order between different pairs is free (section
Ordering).

When irq is set, the interrupt message (vector, job PASID) follows the
record's B response, whatever the record's status.

Memory and translation
----------------------

Every host access is translated through the block's cache of 64
translations, tagged by PASID and virtual page. The cache sends a request
for a missing page and goes on serving hits to other pages. An
invalidation request makes the matching translations unusable at once. A
2 MB translation matches when any of its 4 KB pages lies in the range. The
invalidation's completion is sent only when no access that used a matching translation is
still outstanding on the memory master (the last R beat or the B response
has been received), including an access that used a translation that a
newer translation of the same page has replaced, and no translation request that the invalidation
overlapped is still outstanding. After an invalidation completion, no
access uses a translation that it matched. Invalidations complete in the
order of their requests.

The translation agent answers every request with the physical page and
the permissions of the requested page for the request's PASID and
privilege, or denies it. The translation agent must keep taking translation
requests while an invalidation is outstanding. The block has no time-out,
so a request that is never answered holds its job, and the records of the
later jobs of that engine wait behind it. The streams need these permissions:

=====================  ==========
stream                 permission
=====================  ==========
input (in_addr)        read
HARQ read              read
HARQ write             write
output (out_addr)      write
record (rec_addr)      write
=====================  ==========

Before the host unmaps or reuses a page that a job may still use, it sends
an invalidation of the page and waits for its completion.

A job with harq_in or harq_out touches its HARQ image (the 3K + 12 bytes
from ``harq_addr``, which wrap past the top of the address space to address
0 and are then compared as two ranges) only after every earlier job of the same PASID whose
image overlaps its own has finished with the image: the earlier job's HARQ
writes have their B responses, its HARQ read has ended when it has no
HARQ write, or it has ended without touching the image. The job does not
start until then, and later jobs that do not depend on it start before
it. A retransmission therefore always combines with the image that its
predecessor wrote, and jobs that share an image see it as if they had run
one after the other in dispatch order, whichever decoder pipeline runs
each of them. Jobs of other PASIDs, jobs with disjoint images and jobs
with neither flag never wait for each other, but a job's HARQ write still
waits for the HARQ write responses of the previous job on its pipeline.

Page requests
-------------

A job can wait for a page instead of failing on it. You opt in twice: the
work queue must allow page requests (``WQ_CFG.pr_enable``), and the
descriptor must ask for them (``block_on_fault``, word 0 bit 13, for both
kinds of job). A job with ``block_on_fault`` on a work queue without
``pr_enable`` fails validation with code 14. A job without
``block_on_fault`` behaves exactly as in release 1.1, on any work queue.

Every host access of a job runs on one DMA stream. The streams that can
send a page request, and their tags, are:

======  ===========================  =========================================
tag     stream                       access
======  ===========================  =========================================
0       pipeline 0 input             read
1       pipeline 0 HARQ read         read
2       pipeline 0 HARQ write        write
3       pipeline 0 output            write
4       encoder input                read
5       encoder output               write
8       pipeline 1 input             read
9       pipeline 1 HARQ read         read
10      pipeline 1 HARQ write        write
11      pipeline 1 output            write
======  ===========================  =========================================

Tags 8 to 11 exist only with two decoder pipelines. Records never send a
page request: a record whose page is missing or read-only is a record fault
as in release 1.1.

Fault and request
~~~~~~~~~~~~~~~~~

A fault is recoverable when the stream belongs to a job with
``block_on_fault`` and the translation of the page that one of its bursts
needs is denied, or lacks the access of the stream (a write to a read-only
page is the usual copy-on-write case), whether the translation comes from a
completion or from an entry in the cache. The stream then stops at that
burst. Bursts that it issued before complete as usual, and it issues
nothing at or after the faulting burst while it waits. It gives up at once
every translation that it looked up for bursts it has not issued, so a
waiting stream holds no translation and an invalidation that the host sends
before its answer can complete.

The stream then waits until fewer than ``PR_ALLOC`` page requests are
outstanding and sends one page request with its tag, the job's PASID and
privilege, the virtual page of the faulting burst and the stream's access.
Streams that wait for allocation are served round robin. A request is
outstanding from its handshake until the handshake of its response. When
two streams fault on one page, each sends its own request.

Response
~~~~~~~~

========  =====================================================================
code      outcome
========  =====================================================================
SUCCESS   The stream sends a new translation request for the page, even if
          the cache holds a translation of it, and goes on from the faulting
          burst. If the new translation still lacks the access, the job ends
          with FAULT and pr 3. There is never a second page request for the
          same fault.
INVALID   The job ends with FAULT and pr 1.
FAILURE   The job ends with FAULT and pr 2. Code 3 is taken as FAILURE.
========  =====================================================================

A FAULT record after a page request carries the stream, the bytes that the
stream completed before the faulting burst and the first address of the
stream in the faulting page, as any FAULT record does, and pr. A FAULT of a
job without ``block_on_fault`` has pr 0. ``STAT_PR_SENT`` counts requests and
``STAT_PR_FAILED`` responses INVALID and FAILURE.

The translation request after SUCCESS is sent even while an older
translation request of the same PASID and page is outstanding, and the
older request's answer is not installed, because it may predate the host's
change: the accesses that waited for it ask again. Its completion replaces
any cached translation of the page. Later accesses to the page wait for it.

Latency
~~~~~~~

========================================  ====================================
interval                                  at most
========================================  ====================================
denied completion, or lookup answer that  16 cycles, when fewer than
shows a missing access, to                ``PR_ALLOC`` requests are
``preq_valid``                            outstanding
SUCCESS response to the translation       16 cycles, when a translation
request that follows it                   request slot is free
========================================  ====================================

While one pipeline's job waits 20,000 cycles for a page, the other
pipeline decodes back-to-back K=6,144 jobs of other PASIDs on other work
queues at 90% or more of its rate without the wait.

What the host must do
~~~~~~~~~~~~~~~~~~~~~

The host must answer every page request with exactly one response with the
request's tag, at least one cycle after the request's handshake. It may invalidate pages, including the requested one, and
wait for the invalidation completion before it answers, as an operating
system does for a copy-on-write fault. It must answer SUCCESS only after the
page is present with the access, and must then answer the translation
request that follows like any other. A response with a tag that has no
outstanding request changes nothing and is logged with error-log code 5.
The block has no time-out, so a page request that is never answered holds
its job. A reset abandons outstanding page requests (section Reset).

What waits with a job
~~~~~~~~~~~~~~~~~~~~~

A job that waits for a page holds its engine stage, and only what is
behind it in that stage waits with it:

* A decode job that waits holds its pipeline's rate dematcher (input and
  HARQ streams) or its core (output stream). A pipeline that holds a
  decode job with ``block_on_fault`` takes no other job until that job has
  ended its last stream, and a pipeline with a stream in a page wait takes
  none either. So no job is assigned behind another job's page wait, and
  decode jobs that do not depend on the waiting job run on the other
  pipeline, unless every pipeline holds a waiting ``block_on_fault`` decode
  job (always, with one pipeline). Other decode jobs then wait until one of
  them ends, for as long as the host takes to answer. A pipeline that runs
  ``block_on_fault`` jobs therefore overlaps no fill with a decode, which
  lowers its rate for those jobs only.
* The encoder is one engine for every encoder work queue, so an encode job
  that waits for a page holds the encoding of every PASID until it
  resumes or ends.
* A decode job starts only when it cannot be made to wait for another job:
  a last CB of a transport block only when every earlier CB of its context
  has been folded or settled, and a job with harq_in or harq_out only when
  every earlier job of its PASID whose HARQ image overlaps its own has
  finished with the image (section Memory and translation). The oldest
  decode job that can start goes first, so later jobs that depend on
  nothing pass one that waits.
* In normal operation at most ``PR_POOL`` job table entries of each engine
  belong to jobs of ``pr_enable`` work queues. While an engine's pool is
  full, the scheduler chooses no job of that engine's ``pr_enable`` work
  queues, and the other work queues go on. A flow whose first job waits for
  a page, with later jobs that ended and cannot retire before it, therefore
  never fills the job table for other work queues.
* A write that lowers ``PR_POOL``, or that sets ``pr_enable`` in
  ``WQ_CFG``, takes effect at the scheduler's next choice for each engine.
  The job that the scheduler had already chosen for an engine is still
  dispatched, and counts in the pool if its work queue has ``pr_enable``
  when it is dispatched. The engine's count can therefore stand above the
  new value by the entries already held plus at most one. It then only
  falls as those entries retire, and no further job of the engine's
  ``pr_enable`` work queues is dispatched until it is below the new value.
  Jobs of the other work queues are dispatched throughout.

Abort and reset
~~~~~~~~~~~~~~~

An abort or drain that targets a job applies as to any job. A stream that
waits for allocation has sent nothing and ends at once, and its job ends
with ABORTED. A stream whose page request is outstanding keeps its tag
until the response arrives, discards the response whatever its code,
sends no translation request for it and then ends, so the job's ABORTED
record, and the done of an abort that targets it, wait for the host's
answer. A bus error of a burst that the stream issued before its fault ends
a waiting stream in the same way, with BUS_ERROR.

Ordering
--------

Completion records of one PASID on one work queue are written in
submission order. Jobs of different work queues, or different PASIDs, may
complete in any order, and a long job of one PASID does not hold back the
records of other PASIDs or work queues. Interrupt messages follow their
records' B responses in the same order. The block holds up to 16 jobs
between dispatch and record, and the record does not say which pipeline
ran a job.

A build with two decoder pipelines (``CAPS``) runs two decode jobs at once.
The work ahead of a pipeline is the decoder cost of the microarchitecture
(section Cost functions) of the jobs that hold the pipeline's input
buffers, where a job's remaining cost falls by one in each cycle of its
decode. A pipeline that waits for a page, or that holds a
``block_on_fault`` job that may still fault, takes no job and is left out
of the comparison. A pipeline can take a job when its rate dematcher is
ready and one of its input buffers is free. Each decode job goes to the
pipeline with the least work ahead once that pipeline can take it, and of
two pipelines with equal work ahead, to the first that can take it, the
lower index when both can at once. While the pipeline with the least work
ahead cannot take the job, the job goes to the other pipeline if that one
can take it, its work ahead is at most 1,024 cycles more, and the rate
dematcher of the pipeline with less work is not in the first 256 cycles of
a busy stretch (a busy stretch is a run of cycles in which the rate
dematcher cannot take a start). Otherwise the job waits, and it goes to the
first pipeline that meets one of these rules. The choice compares the work ahead as it stood a cycle earlier, so
each comparison can be off by up to 2 cycles of work, and in the cycle
after a job's cost is first counted on one pipeline, a job for the other
pipeline can wait that one cycle. A decode job that
arrives while one pipeline is idle therefore starts on that pipeline at
once, a short job is not started behind a long decode while the other
pipeline has less work ahead and can take it or only briefly fills, and a
job waits for a busy pipeline beyond the first 256 cycles of its rate
dematcher's busy stretch only while every pipeline that can take it has
more than 1,024 cycles more work ahead than the busy one.

The decode jobs of one flow, a PASID on a work queue bound to the decoder,
hold at most 8 of the 16 places at once. A job counts from the scheduler's
choice until its entry is freed after the record and its interrupt
message, if any. A flow whose long decode job runs can therefore keep at
most 7 of its later decode jobs waiting behind it, however many salt
rotations pass, and the other 6 of the decoder's 14 places stay open to
other flows. The scheduler counts the places in the flow's bucket
(scheduler description, section Job table share), so PASIDs whose hash
falls in one bucket share its 8 places. When a salt rotation moves a flow
to another bucket, the flow's dispatched jobs move with it and are counted
in the new bucket until they retire, which can take that bucket past 8. A
bucket at or past its limit is passed over like an empty one, and the work
queue serves its other buckets. A dispatch that the scheduler has already
chosen when a move closes its bucket still leaves, which can take the
bucket past 8 too, though no flow past its own 8. ``WQ_DEPTH`` keeps counting the jobs that
wait in the scheduler. Encode jobs have no such limit, because the encoder
runs its jobs in order and no ended encode job waits for an older one. The
limit and the page request pool (``PR_POOL``) both apply to a decoder
``pr_enable`` work queue. The limit is the same in the one-pipeline build.

Within a work queue the scheduler serves its buckets by deficit round robin
in increasing bucket order. After a reset the round of every work queue
stands at bucket 0 as if that bucket's turn had just ended. Jobs that wait
in several buckets before the first dispatch therefore leave in increasing
bucket order from bucket 1, and a job in bucket 0 leaves last, provided the
quantum covers each job's cost.

Where two requests meet on one resource, the outcome is:

======================================  =====================================
requests                                outcome
======================================  =====================================
portal accept and record retirement     both apply; the quota check sees the
on one table row in one cycle           count before both
table write and portal lookup of one    the lookup sees the row before the
row in one cycle                        write
invalidation and an outstanding miss    the completion is not installed and
on an overlapping page                  the waiting accesses ask again
invalidation and an access in flight    the invalidation completes after the
that used the page                      access retires
abort and dispatch of the target's job  the job retires as ABORTED without
in one cycle                            engine time
two streams fault on one page           each sends its own page request
page request outstanding and an         the invalidation completes without
invalidation of its page                waiting for the response
translation request after SUCCESS and   the older answer is not installed
an older request for the same page      and its accesses ask again
translation after SUCCESS and a cached  the new translation replaces the
translation of the same page            cached one, which drains
page response and an abort of its job   the abort ends the job after the
                                        response, which is discarded
a flow's move at a salt rotation into   the chosen dispatch leaves, which can
a bucket and a decoder dispatch         take the bucket past 8 places, never
already chosen from that bucket         a flow past its own 8
``WQ_CFG`` engine change and a job of   the job already chosen goes to the
the work queue already chosen for the   old engine, and the work queue's
old engine                              next job goes to the new engine
                                        only after the block has taken it,
                                        so the records keep their order
two streams fault on one page and both  each stream resumes with a
get SUCCESS                             translation answered after its own
                                        response
a newer translation of a page,          an invalidation of the page
installed while an access that used     completes after that access
the older one is outstanding            retires
======================================  =====================================

Abort and drain
---------------

You start a command by writing ``CMD``. Abort by PASID row or work queue
refuses new portal writes for the target (reason 10), completes its
queued jobs with ABORTED records through the normal dispatch path, stops
its jobs in flight at the next half-iteration or DMA burst boundary with
ABORTED records, and reports done when the target has no outstanding job.
A job whose last data write got its B response at least four cycles (three
for an encode job) before the cycle in which the ``CMD`` write has
``pready`` high is not stopped and retires with its own status. A job
dispatched while an abort of its target is in force ends ABORTED, whatever
its descriptor.
Drain refuses new writes for the target and reports done when its
outstanding count reaches zero. The target stays blocked until the next
command. A ``CMD`` write with operation 0 runs as a command that does
nothing, and an earlier block stays. One command runs at a time; a write of
``CMD`` while one is busy is refused with PSLVERR.

Registers
---------

Registers are 32 bits. Unused bits read 0. A read or write of an unmapped
address, or a write to a read-only register, gets PSLVERR.

======  ================  ====  ==============================================
offset  name              type  fields
======  ================  ====  ==============================================
0x000   ID                RO    0x4C475A01
0x004   CAPS              RO    [3:0] work queues (8), [11:8] decoder
                                pipelines (1 or 2), [16] encoder present,
                                [23:20] page request capacity (4 per
                                pipeline plus 2: 10 or 6)
0x008   STATUS            RO    [0] initialized, [1] command busy
0x00C   VERSION           RO    [31:16] major (1), [15:0] minor (2)
0x010   CMD               WO    [1:0] 1 abort, 2 drain, 3 release (unblock);
                                [2] target
                                0 row, 1 WQ; [15:8] row or WQ
0x014   CMD_STATUS        RO    [0] busy, [1] done
0x018   SALT_PERIOD       RW    [15:0] dispatches per salt rotation, 0 never
0x01C   ERR_VECTOR        RW    [10:0] error interrupt vector, [31] enable
0x020   PTAB_ROW          RW    [7:0] row
0x024   PTAB_PASID        RW    [19:0] PASID, [31] valid
0x028   PTAB_CTRL         RW    [0] enable, [1] privilege required,
                                [15:8] opcode mask (bit n allows opcode n),
                                [23:16] WQ mask
0x02C   PTAB_QUOTA        RW    [9:0] quota; [25:16] outstanding count (RO)
0x030   PTAB_CMD          RW    write 1: write the row from the staging
                                registers; write 2: read it into them;
                                [8] refused (RO, last write)
0x034   PR_ALLOC          RW    [3:0] page requests the host accepts at
                                once, 1 to the capacity in ``CAPS``, reset 1
0x038   PR_POOL           RW    [3:0] decoder pool, [11:8] encoder pool:
                                job table entries that jobs of
                                ``pr_enable`` work queues may hold, 1 to 14
                                each, reset 7 each
0x100   WQ_CFG(q)         RW    at 0x100 + 16q: [0] enable (new writes are
                                retried while clear; queued jobs still run),
                                [1] engine (0 decoder, 1 encoder),
                                [2] pr_enable (jobs may ask for page
                                requests), [15:8] WRR weight
0x104   WQ_LIMIT(q)       RW    [9:0] descriptor limit, 0 means 512
0x108   WQ_QUANTUM(q)     RW    [23:0] DRR quantum in engine cycles
0x10C   WQ_DEPTH(q)       RO    [9:0] queued descriptors, not counting one
                                held at the dispatch port
0x200   STAT_ACCEPTED     RW    accepted portal writes
0x204   STAT_RETRIED      RW    retried well-formed writes
0x208   STAT_MALFORMED    RW    malformed writes
0x20C   STAT_DROPPED      RW    dropped non-deferrable writes
0x210   STAT_COMPLETED    RW    records written
0x214   STAT_DESC_ERROR   RW    DESC_ERROR records
0x218   STAT_FAULT        RW    FAULT and BUS_ERROR records
0x21C   STAT_ABORTED      RW    ABORTED records
0x220   STAT_HALF_ITERS   RW    half-iterations done
0x224   STAT_PR_SENT      RW    page requests sent
0x228   STAT_PR_FAILED    RW    responses INVALID or FAILURE to outstanding
                                page requests, those of cancelled streams
                                included (a stray response is not counted)
0x240   STAT_DEC_JOBS(p)  RW    at 0x240 + 8p: decode starts taken by the
                                core of pipeline p (a core can take the
                                next start while it still ends a job)
0x244   STAT_DEC_BUSY(p)  RW    at 0x244 + 8p: cycles in which pipeline p's
                                core holds a job, from its decode start to
                                the end of its output
0x300   ERRLOG_COUNT      RO    [4:0] entries (up to 16), [31] overflow
0x304   ERRLOG_HEAD       RO    [7:0] code, [11:8] reason, [14:12] WQ
0x308   ERRLOG_PASID      RO    [19:0] PASID of the head entry
0x30C   ERRLOG_POP        WO    any write removes the head entry
======  ================  ====  ==============================================

Every RW register resets to 0, except ``PR_ALLOC`` (1) and ``PR_POOL``
(0x00000707), and ID, CAPS and VERSION are constants. ID reads 0x4C475A01
and VERSION reads 0x00010002 (release 1.2) from the first access after reset
on. A write of ``PR_ALLOC`` with a value of 0 or above the capacity, or of
``PR_POOL`` with either field 0 or above 14, gets PSLVERR and changes
nothing. Bits of ``PR_ALLOC`` and ``PR_POOL`` that the table does not name
are ignored by a write. The statistics of a decoder pipeline that the
build does not have (p = 1 when ``CAPS`` gives one pipeline) are unmapped. A read of a
write-only register (``CMD``, ``ERRLOG_POP``) returns 0, and so do
``ERRLOG_HEAD`` and ``ERRLOG_PASID`` while the error log is empty. Statistics
wrap at 2^32 and are cleared by a write of any value; an event in the cycle
of that write counts from the new value. Entries of one cycle are logged in the order portal, job unit, page response. ``ERRLOG_COUNT.overflow`` is set
when an entry is lost to a full log and cleared when a pop empties the log.
A ``PTAB_CMD`` write completes before the table has answered it, and its
outcome (``PTAB_CMD.refused``, or the staging registers after a row read)
is seen by every later access. When a
record write fails, the job's own interrupt is still sent, followed by the
error interrupt. Error log
codes are 1 portal retry, 2 portal drop, 3 record fault and 4 record bus
error, and 5 a page response whose tag has no outstanding page request.
The reason is the portal reason code (1 malformed, 2 to 10 for the checks of
the portal section), 0 for codes 3 and 4, and the response's tag for code
5, whose WQ and PASID are 0.

Errors
------

===========================================  ================================
case                                         outcome
===========================================  ================================
malformed portal write                       SLVERR, retry, logged, counted
PASID, privilege, opcode or WQ mask check    retry, logged, counted
WQ disabled or full, no slot, quota,         retry, counted
abort or drain pending
non-deferrable write not accepted            dropped, logged
descriptor fails validation                  DESC_ERROR record, no data
translation denied or without permission     FAULT record, address and bytes
the same, job with block_on_fault            page request, the job waits; FAULT
                                             record with pr when it is not
                                             answered SUCCESS or the page is
                                             still denied
page response with no outstanding request    no change, logged (code 5)
SLVERR or DECERR on a data access            BUS_ERROR record
two lanes in one bank                        normal record, conflict flag
CRC still failing at the maximum count       normal record, stop_fail flag
abort                                        ABORTED record
record write faults or errs                  logged, error interrupt
===========================================  ================================

Bringing up the block
---------------------

This section walks through the steps from reset to the first records of a
decode job and an encode job. The example gives PASID 0x00123 one decoder
work queue (0) and one encoder work queue (1).

After ``rst_n`` rises, read ``ID`` and ``VERSION`` to identify the block,
and ``CAPS`` to see whether the encoder is present. Every read-write
register except ``PR_ALLOC`` and ``PR_POOL`` is 0 after reset, so every work queue is disabled and the
permission table is empty. Program the table row, the work queues, the
salt period and the error interrupt, then read ``STATUS`` until bit 0
(initialized) is 1::

    read   0x000  ID             0x4C475A01
    read   0x00C  VERSION        0x00010002
    write  0x020  PTAB_ROW       0x0000009C   row 156: set 39, way 0
    write  0x024  PTAB_PASID     0x80000123   valid, PASID 0x00123
    write  0x028  PTAB_CTRL      0x00030601   enable, opcodes 1 and 2,
                                              work queues 0 and 1
    write  0x02C  PTAB_QUOTA     0x00000040   64 jobs outstanding
    write  0x030  PTAB_CMD       0x00000001   write the row
    read   0x030  PTAB_CMD       bit 8 (refused) must be 0
    write  0x100  WQ_CFG(0)      0x00000101   enable, decoder, weight 1
    write  0x108  WQ_QUANTUM(0)  0x00000F68   3,944 cycles
    write  0x110  WQ_CFG(1)      0x00000103   enable, encoder, weight 1
    write  0x118  WQ_QUANTUM(1)  0x00000B19   2,841 cycles
    write  0x018  SALT_PERIOD    0x00000040   a new salt every 64 dispatches
    write  0x01C  ERR_VECTOR     0x80000010   error interrupt on vector 0x010
    read   0x008  STATUS         until bit 0 is 1

The row is the PASID's set times four plus a way of your choice, and the
set of 0x00123 is 0x23 ^ 0x04 = 39. Bit n of the opcode mask allows opcode
n, so a row that may submit both kinds of job has the mask 0x06. A quota of
0 refuses every write (reason 9). ``WQ_LIMIT`` is left at 0, which allows
the whole descriptor store. ``WQ_QUANTUM`` should be at least the largest
cost of a job that the queue will see (scheduler description, section
Dispatch). The values above are the largest decode cost (K = 6,144, H = 16,
W = 64) and the largest encode cost (K = 6,144, E = 131,071). A quantum of
0 acts as 1, which is correct but makes each job wait for many turns of its
bucket. ``SALT_PERIOD`` 0 keeps the salt of every queue.

Before a job, allocate its buffers in the submitter's address space and
make sure that the translation agent can map them. A decode job needs E input
bytes, ceil((K-F)/8) output bytes (K-F with out_llr) and, with harq_in or
harq_out, a HARQ image of 3K + 12 bytes. The image is zeroed before a first
transmission, or the first transmission leaves harq_in clear and sets
harq_out, which writes the whole image. Every retransmission of the code
block then sets harq_in and harq_out on the same image, with the same K.
Submit it from the same PASID on the work queue of its predecessor, or
after the predecessor's record, so that it is dispatched after it.
An encode job needs ceil(L/8) input bytes, L = K-F, or K-F-24 with
crc_attach, and ceil(E/8) output bytes. Each job also needs 32 bytes for
its record, best 32-byte aligned, with word 0 cleared.

The example descriptors below are a K = 6,144 code block at rate 1/3,
redundancy version 0, with the full circular buffer. The decode job stops
early on its CB CRC24B, writes its HARQ image without reading one, and
asks for an interrupt. The encode job attaches a CRC24B to a payload of
6,120 bits.

====  ==========  ==========  ===============================================
word  decode      encode      fields
====  ==========  ==========  ===============================================
0     0x00111801  0x00301002  decode: opcode 1, harq_out, irq, stop 1,
                              cb_crc24b. encode: opcode 2, irq, cb_crc24b,
                              crc_attach
1     0x10001800  0x00001800  K = 6,144, F = 0, and H = 16 for the decode job
2     0x01E00107  0x01E00107  f1 = 263, f2 = 480
3     0x2000480C  0x0000480C  E = 18,444, and W = 32 for the decode job
4     0x48600182  0x48600182  k0 = 386, Ncb = 18,528
5     0x00000021  0x00000022  interrupt vector
6     any         any         tag
7     0           0           reserved
8-15  addresses   addresses   in_addr, harq_addr, out_addr, rec_addr
                              (the encode job does not read harq_addr)
====  ==========  ==========  ===============================================

Submit each descriptor with one 64-byte write to its work queue's portal
page: ``s_awaddr`` 0x0000 for work queue 0 and 0x1000 for work queue 1,
``s_awlen`` 0, ``s_awsize`` 6, every ``s_wstrb`` bit set, and ``s_awuser``
0x200123 (PASID 0x00123, not privileged, deferrable). A B response with
``s_buser`` 1 means that the job is accepted and will get exactly one
record. ``s_buser`` 0 with OKAY means retry, and SLVERR means that the
write is malformed. A retry for reasons 2 to 6 depends on the configuration
and on the write itself, and persists until one of them changes. Reasons 2
to 5 are also logged. Reasons 7 to 9 clear as jobs complete, and reason 10
when the next command (a release, for example) is written.

While the job runs, the block requests a translation, with the job's
PASID and privilege, for each page that it touches and does not hold in its
cache. Answer each request with the
page's physical page number and its read and write permissions (section
Memory and translation). A denied page ends the job with a FAULT record.

The record lands at ``rec_addr`` after the job's last data write has its B
response, and the interrupt message (vector 0x021 or 0x022, PASID 0x00123)
follows the record's B response. Read word 0 first. Bit 31 (done) is 1
when the record has landed, and bits 7:0 give the status. For an OK decode
record, word 1 is 768 (the output bytes), bits 28:24 of word 0 give the
half-iterations done and bit 16 whether the CRC24B passed. For an OK encode
record, word 1 is 2,306 and word 4 is 1,058. Words 5 and 6 return the tag,
the PASID and the work queue for every status, so a record can be matched to
its job. The job stops counting against the row's quota three cycles after
the record's B response.
