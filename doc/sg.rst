Companion core: scatter-gather descriptor fetcher (zdma_sg)
===========================================================

The channel copies one block per start. zdma_sg walks a linked list of descriptors in memory in
front of one ``zdma_chan``, so that software queues many copies at once: it fetches a descriptor,
starts the channel with it through the channel's own pins, waits for the channel's ending, writes
a status word back into the descriptor and follows the next pointer until a descriptor flagged
last. While the channel copies, the next descriptor is already being fetched (prefetch), so the
channel restarts one cycle after its ``done`` once that prefetch has ended.

The core is usable alone: file list ``rtl/zdma_sg.f``, shared definitions in
``rtl/zdma_sg_defs.vh``, tests in ``tb/sg/``, formal bench in ``formal/sg/``, flow settings in
``flow/zdma_sg/``. One clock ``clk``, synchronous active-low reset ``rst_n``, shared with its
channel. It does not change the first release's blocks: it reuses ``zdma_req_hs`` and
``zdma_ahb_master`` as they are.

::

     head_addr start abort             busy done error status irq completed desc_addr
         |       |     |                  ^    ^    ^     ^     ^     ^         ^
     +---v-------v-----v------------------|----|----|-----|-----|-----|---------|--+
     | zdma_sg     walk FSM: IDLE CHECK FETCH START COPY WAIT LAST STOP           |
     |             descriptor registers (active, prefetched), job queue (WB, FETCH)|
     |   zdma_req_hs (own requester)          zdma_ahb_master (own AHB-Lite master)|
     +----|----------------------|-------------------|---------------------|--------+
          | chan_* pins          | arb_req/cancel/   | m_* AHB-Lite        |
          v                      | own, gnt/taken    v                     |
     +-----------+               v                 to zdma_ahb_mux         |
     | zdma_chan |----> zdma_arb (one more requester) <---- the channel's requester
     +-----------+

In a system the fetcher is one more requester on ``zdma_arb`` and one more master input of
``zdma_ahb_mux``, beside its channel and any plain channels.

Parameters
----------

=========== ======= ======== ===============================================================
name        default range    meaning
=========== ======= ======== ===============================================================
HDATA_W     32      32, 64   AHB data width, the same as the channel's
COMPLETED_W 16      1 to 32  width of the completed-descriptor count
=========== ======= ======== ===============================================================

The channel behind it has COUNT_W 16, since the count field of a descriptor is 16 bits, and the
same HDATA_W. An illegal parameter instantiates a module that does not exist, as in the other
cores.

Ports
-----

=============== === =========== ==============================================================
port            dir width       meaning
=============== === =========== ==============================================================
clk, rst_n      in  1           clock, synchronous active-low reset (shared with the channel)
head_addr       in  32          address of the first descriptor, registered at an accepted start
start           in  1           start a walk (a one-cycle pulse)
abort           in  1           stop the walk and abort the channel
busy            out 1           a walk is running
done            out 1           the walk ended with status OK or ABORTED (level)
error           out 1           the walk ended with an error status (level)
status          out 4           code of the walk's ending, table below (level)
start_ignored   out 1           a start came while busy (level, cleared at the next accepted start)
irq             out 1           one-cycle pulse: a descriptor flagged IRQ was written back
completed       out COMPLETED_W descriptors written back in this walk, saturating
desc_addr       out 32          the current descriptor, or the failing one after an error
chan_src_addr   out 32          to the channel's ``src_addr``
chan_dst_addr   out 32          to the channel's ``dst_addr``
chan_word_count out 16          to the channel's ``word_count``
chan_start      out 1           to the channel's ``start``
chan_abort      out 1           to the channel's ``abort``
chan_busy       in  1           the channel's ``busy``
chan_done       in  1           the channel's ``done``
chan_error      in  1           the channel's ``error``
chan_status     in  3           the channel's ``status``
m_haddr ...     out             AHB-Lite master: ``m_haddr``, ``m_htrans``, ``m_hburst``,
                                ``m_hsize``, ``m_hwrite``, ``m_hprot``, ``m_hwdata``
m_hrdata,       in              AHB-Lite master inputs
m_hready,
m_hresp
arb_req,        out 1 each      the fetcher's own requester, as a channel's
arb_cancel,
arb_own
arb_gnt,        in  1 each      from the arbiter
arb_taken
hs_state        out 2           the requester's state (ZDMA_HS_*)
sg_state        out 3           the walk state (ZDMA_SG_S_*)
=============== === =========== ==============================================================

Every output is driven from a register, except ``arb_cancel`` and ``arb_req``, which are the
requester's, as in the channel. ``chan_src_addr``, ``chan_dst_addr`` and ``chan_word_count`` are
valid in the cycle ``chan_start`` is high, when the channel registers them; between starts they
show the prefetch as it arrives.

Descriptor
----------

A descriptor is 32 bytes, at an address that is a multiple of 32 (aligned to its size). Words are
little-endian 32-bit words at byte offsets:

====== ========= ======== =====================================================================
offset name      bits     meaning
====== ========= ======== =====================================================================
0x00   SRC       31:0     source address of the copy
0x04   DST       31:0     destination address of the copy
0x08   CTRL      15:0     COUNT: words of HDATA_W bits to copy (the channel's ``word_count``)
                 16       LAST: the walk ends after this descriptor; NEXT is not used
                 17       IRQ: pulse ``irq`` when this descriptor is written back
                 31:18    reserved: ignored, software writes 0
0x0C   NEXT      31:0     address of the next descriptor (multiple of 32)
0x10   STATUS    3:0      written by the fetcher: OK or ZERO, the channel's ending
                 31:4     written 0
0x14   reserved           written 0 by the write-back at HDATA_W 64, not touched at 32
0x18   reserved           not touched
0x1C   reserved           not touched
====== ========= ======== =====================================================================

Bus traffic of the fetcher, on its own master port (HSIZE the word, HPROT ZDMA_HPROT_DATA):

=========== ===================================== ==============================================
job         HDATA_W 32                            HDATA_W 64
=========== ===================================== ==============================================
fetch       read INCR4 at desc+0x00: SRC, DST,    read INCR, 2 beats at desc+0x00:
            CTRL, NEXT                            {DST, SRC}, {NEXT, CTRL}
write-back  write SINGLE at desc+0x10: STATUS     write SINGLE at desc+0x10: {0, STATUS}
=========== ===================================== ==============================================

One tenure per job: a fetch is one burst per descriptor. A descriptor whose fetch took an ERROR on
any beat is not used, whatever its other beats returned. Only a completed descriptor is written
back: STATUS holds OK (1) or ZERO (2). A failing descriptor is not written; its address and code
are on the pins.

Memory ownership. The fetcher reads each descriptor once, by its fetch, and never reads STATUS:
there is no ownership bit. F(k+1) runs at some time between s_k and s_(k+1), so software may change
a descriptor only before its predecessor is handed over; a running walk cannot be extended by
clearing LAST. NEXT = 0 is followed like any aligned pointer (there is no null terminator). A list
with no LAST descriptor (a ring) is walked until an abort, ``completed`` saturating. A copy that
writes the first 16 bytes of the next descriptor, or the STATUS word of the previous one, gives a
result that depends on bus timing; the copy of Dj is seen by the fetches of D(j+2) and later.

Status codes
------------

``status`` is 4 bits. Codes 0 to 6 are the channel's (``zdma_defs.vh``), zero-extended; 7 to 9 are
the fetcher's own (``zdma_sg_defs.vh``).

==== =============== ====== ==================================================================
code name            ending when
==== =============== ====== ==================================================================
0    NONE            \-     after reset, and while a walk runs
1    OK              done   the descriptor flagged LAST was written back
2    ZERO            \-     write-back code of a descriptor with COUNT 0 (never a walk ending)
3    ABORTED         done   ``abort`` came while busy, or in the cycle of the accepted start
4    MISALIGNED      error  the channel ended a descriptor with MISALIGNED
5    RANGE           error  the channel ended a descriptor with RANGE
6    BUS_ERROR       error  the channel ended a descriptor with BUS_ERROR (an ERROR in its copy)
7    FETCH_ERROR     error  a beat of a descriptor's fetch took ERROR
8    WB_ERROR        error  a write-back took ERROR
9    DESC_MISALIGNED error  a descriptor pointer (``head_addr`` or a NEXT) is not a multiple
                            of 32
==== =============== ====== ==================================================================

Walk
----

Descriptors D0 (at ``head_addr``), D1 (at D0.NEXT), ... Dn (the first flagged LAST). A *job* is one
tenure of the fetcher's own: F(k) fetches Dk, WB(k) writes Dk's STATUS. The walk hands Dk to the
channel in its *start cycle* s_k (``chan_start`` high), and the channel's ending of Dk comes in
cycle d_k (``chan_busy`` low again, ``chan_done`` or ``chan_error`` high with ``chan_status``).

At each start s_k the fetcher queues, in this order:

1. WB(k-1), if k >= 1: the previous descriptor's write-back;
2. F(k+1), if Dk is not LAST and Dk.NEXT is a multiple of 32: the prefetch.

Jobs run one at a time, in queue order, each as soon as the previous has ended. A job is *queued*
from the first cycle of the state that its transition enters: the jobs of s_k in the START cycle
s_k, F(0) in the first FETCH cycle, the final WB(k) in the first LAST cycle. The requester's
``need`` is high in every cycle in which a job is queued and not yet in its tenure, the requester
is IDLE, ``abort`` is low and the state is not STOP; so a job queued in cycle c is in REQ in c+1,
and the second job of s_k is in REQ two cycles after the first one's ``burst_end``. Both jobs of
s_k have ended before s_(k+1): the fetcher's bus side is idle at every start. So the bus sees, for
a chain of three::

  F(0)  start D0  F(1)  [D0 ends]  start D1  WB(0)  F(2)  [D1 ends]  start D2  WB(1)
  [D2 ends]  WB(2)  done

**Hand-off.** When the channel ends Dk with OK or ZERO and Dk is not LAST, the fetcher starts D(k+1)
in the cycle after both d_k and the end of F(k+1) (the cycle of its ``burst_end``, e_(k+1)):

   s_(k+1) = max(d_k, e_(k+1)) + 1

Restart latency R = s_(k+1) - d_k is **1 cycle** whenever the prefetch has ended by the channel's
``done`` (e_(k+1) <= d_k). The prefetch's two jobs need at most

   E = e_(k+1) - s_k <= 2 * L_RG + B_F + 6 + W

cycles, where L_RG is the arbiter's request-to-grant bound of the system (:doc:`latency`, with the
fetcher counted among the NREQ requesters and T the longest tenure of any of them:
T = max(BURST_MAX, B_F) + 1 + W), B_F the beats of a fetch (4 at HDATA_W 32, 2 at 64) and W the
wait states of both jobs together. So R = 1 whenever the copy of Dk lasts at least E cycles
(d_k - s_k >= E), and in every case

   R <= max(1, E - (d_k - s_k) + 1) <= 2 * L_RG + B_F + 5 + W

since the channel's shortest ending is two cycles after its start (a zero count). Derivation:
WB(k-1) is queued at s_k, its requester is in REQ in s_k + 1, granted at most L_RG later, and its
tenure is 2 + W1 cycles (one beat and its data phase); F(k+1) is in REQ two cycles after that
``burst_end``, granted at most L_RG later, and its tenure is B_F + 1 + W2 cycles. With no WB(k-1)
(k = 0) the bound is smaller by 4 + W1 + L_RG. The hand-off formula is exact; the bound on R is an
upper bound, not claimed tight. ``make test`` checks s_(k+1) = max(d_k, e_(k+1)) + 1 at every
hand-off and R against the bound, and directed tests with a long copy show R = 1 (tests
``sg_restart_*``, ``sg_sys_*``).

With the channel on the same arbiter, e_(k+1) = d_k cannot happen (the channel's last tenure ends
the cycle before its ``done``, and the prefetch's tenure cannot overlap it), but e_(k+1) > d_k
does. To meet the formula when the prefetch ends after the channel (e_(k+1) >= d_k), the last beat
of F(k+1), which ``zdma_ahb_master`` presents on its buffer write port in its ``burst_end`` cycle,
goes straight into the registers that drive the channel pins. The master is reused with
BURST_MAX = B_F: its buffer write port fills the descriptor registers by beat index, and its buffer
read data is a register holding the STATUS word.

A diagram of a hand-off with the prefetch done (zero-wait slave, D_k a long copy)::

  cycle         d-1     d       d+1     d+2     d+3
  chan_busy     1       .       .       1       1
  chan_done     .       1       1       .       .
  sg_state      COPY    COPY    START   COPY    COPY
  chan_start    .       .       1       .       .
  desc_addr     A_k     A_k     A_k+1   A_k+1   A_k+1
  arb_req       .       .       .       1       .          (WB(k) in REQ in s+1)

Walk state machine
------------------

``sg_state`` (``zdma_sg_defs.vh``):

===== ===== =========================================================================
code  state meaning
===== ===== =========================================================================
0     IDLE  no walk (``busy`` low)
1     CHECK the cycle after an accepted start: ``head_addr`` and abort checked
2     FETCH F(0) in progress
3     START ``chan_start`` high: Dk handed to the channel
4     COPY  the channel copies Dk; the jobs of s_k run
5     WAIT  Dk ended with OK or ZERO; waiting for the jobs of s_k before the next step
6     LAST  the final write-back WB(k) in progress, the walk ends after it
7     STOP  abort or WB_ERROR: the channel is aborted, the fetcher's tenure cut; waiting
            for both to be idle
===== ===== =========================================================================

Terms used in the table, for a cycle c:

- *a job ends OKAY / with ERROR*: the job's ``burst_end`` is in c with the master's ``bus_error``
  low / high (``bus_error`` is read only in the ``burst_end`` cycle).
- *jobs ended*: no job is queued and the requester is IDLE, or the last queued job ends in c
  (OKAY or ERROR).
- *a next usable*: Dk is not LAST, Dk.NEXT is a multiple of 32 and F(k+1) ended OKAY, in c or
  before.
- *channel ended*: ``chan_busy`` is low in COPY (the channel posts its ending with ``busy`` low);
  its code is ``chan_status``. A code other than OK, ZERO, MISALIGNED, RANGE or BUS_ERROR (the
  channel gives none without ``chan_abort``) is taken as BUS_ERROR.

Transitions, first match wins in each state:

===== ==================================================== ======= ===========================
state condition                                            next    action
===== ==================================================== ======= ===========================
IDLE  ``start``                                            CHECK   accepted start: register
                                                                   ``head_addr`` and ``abort``
IDLE  otherwise                                            IDLE
CHECK ``head_addr`` not a multiple of 32                   IDLE    error DESC_MISALIGNED
CHECK abort now or in the start cycle                      IDLE    done ABORTED
CHECK otherwise                                            FETCH   queue F(0)
FETCH ``abort``                                            STOP    code ABORTED
FETCH F(0) ends with ERROR                                 IDLE    error FETCH_ERROR
FETCH F(0) ends OKAY                                       START   hand D0 over
FETCH otherwise                                            FETCH
START ``abort``                                            STOP    code ABORTED
START otherwise                                            COPY
COPY  ``abort``                                            STOP    code ABORTED
COPY  a write-back ends with ERROR                         STOP    code WB_ERROR
COPY  channel ended with an error code, jobs ended         IDLE    error, the channel's code
COPY  channel ended with an error code                     WAIT    hold the channel's code
COPY  channel ended OK or ZERO, jobs ended, a next usable  START   hand D(k+1) over
COPY  channel ended OK or ZERO, jobs ended                 LAST    queue WB(k)
COPY  channel ended OK or ZERO                             WAIT
COPY  otherwise                                            COPY
WAIT  ``abort``                                            STOP    code ABORTED
WAIT  a write-back ends with ERROR                         STOP    code WB_ERROR
WAIT  jobs ended, a channel error code held                IDLE    error, the held code
WAIT  jobs ended, a next usable                            START   hand D(k+1) over
WAIT  jobs ended                                           LAST    queue WB(k)
WAIT  otherwise                                            WAIT
LAST  ``abort``                                            STOP    code ABORTED
LAST  WB(k) ends with ERROR                                IDLE    error WB_ERROR
LAST  WB(k) ends OKAY                                      IDLE    the ending held for Dk
LAST  otherwise                                            LAST
STOP  ``chan_busy`` low and the requester IDLE             IDLE    the stop's code
STOP  otherwise                                            STOP
===== ==================================================== ======= ===========================

"The ending held for Dk" in LAST is done OK if Dk is LAST, error DESC_MISALIGNED if Dk.NEXT is
misaligned, error FETCH_ERROR if F(k+1) took ERROR. A transition to START is a hand-off: it
queues the jobs of the start, and a transition to STOP drops every job queued and not yet in its
tenure. An ending is posted in the cycle after its transition: ``busy`` falls, ``done`` or
``error`` rises with ``status`` (and ``desc_addr`` shows the failing descriptor); the levels hold
until the next accepted start. At an accepted start in cycle t, ``done``, ``error``,
``start_ignored`` and ``completed`` are cleared and ``status`` is NONE from t+1.

``desc_addr`` is ``head_addr`` from the CHECK cycle, Dk's address from s_k, and at an ending:

============================================ ==================================================
ending                                       ``desc_addr``
============================================ ==================================================
done OK, ABORTED                             the last descriptor handed over (``head_addr`` if
                                             none)
MISALIGNED, RANGE, BUS_ERROR (channel)       Dk, the descriptor the channel rejected or failed
FETCH_ERROR                                  the descriptor whose fetch failed (``head_addr`` or
                                             Dk.NEXT)
DESC_MISALIGNED                              the misaligned pointer itself
WB_ERROR                                     the descriptor whose write-back failed
============================================ ==================================================

``completed`` is cleared at an accepted start and counts write-backs whose beat's data phase ended
with OKAY, one cycle after that data phase (the write-back's ``burst_end`` with the master in its
last data phase and ``bus_error`` low), saturating at its all-ones value; ``irq`` pulses in the
same cycle if that descriptor has IRQ set. A write-back whose address phase is on the bus when an
abort comes completes its beat, as AHB-Lite requires, and counts; one still in REQ or WAIT is
cancelled or handed back with no beat and counts nothing. So ``completed`` always equals the number
of STATUS words written in this walk.

Errors and abort
----------------

- **Channel rejections and copy errors** (MISALIGNED, RANGE, BUS_ERROR, as the channel's error
  table): Dk is not written back; the jobs already queued (WB(k-1), and F(k+1), whose result is
  dropped) finish, then the walk ends with the channel's code. A zero count is a completed
  descriptor (write-back ZERO) and the walk goes on; it still needs word-aligned SRC and DST, since
  the channel checks alignment first, and its range is not checked.
- **Fetch ERROR** of D0: the walk ends with FETCH_ERROR. Of D(k+1) during the copy of Dk: Dk
  finishes and is written back, then the walk ends with FETCH_ERROR at D(k+1)'s address.
- **Misaligned pointer**: ``head_addr`` ends the walk in CHECK, with no bus traffic; a misaligned
  Dk.NEXT is not fetched: Dk finishes and is written back, then DESC_MISALIGNED.
- **Write-back ERROR**: the walk stops at once with WB_ERROR: if WB(k-1) fails while the
  channel copies Dk, the channel is aborted and the queued prefetch F(k+1) dropped.
- **Abort**, in the cycle of an accepted start or in any cycle with ``busy`` high, stops the walk
  with ABORTED, except that a misaligned ``head_addr`` ends the walk in CHECK with DESC_MISALIGNED
  (the check comes first, as in the channel), and that a walk already in STOP keeps the code of its
  first stop. The abort wins over an ERROR or a channel ending in the same cycle: the ending is
  ABORTED. After it, every descriptor before ``desc_addr`` was copied in full, but the write-back of
  the one just before may have been dropped with the queue, so ``completed`` counts STATUS words
  written, not copies done; ``desc_addr``'s own copy may be cut. ``chan_abort`` is a register,
  high in every STOP cycle and low in every other: a channel still busy in the first STOP cycle
  ends with ABORTED (or BUS_ERROR, if a beat on the bus takes ERROR); a channel that ended in the
  abort cycle keeps its own ending. In every case the descriptor in the channel is not written
  back. The fetcher's requester takes ``abort`` (the pin while busy, and every STOP cycle) as the
  channel's does: a request is cancelled, a grant after the sample is handed back, a burst is cut
  after the beat on the bus. No job is queued and no descriptor handed over after the abort. The
  walk ends with done ABORTED the cycle after the first STOP cycle with ``chan_busy`` low and the
  requester IDLE.
- **Abort-to-idle of the walk**: ``busy`` falls at most L_AI + 2 cycles after the abort, where L_AI
  is the abort-to-idle bound of :doc:`latency` for the system (NREQ requesters including the
  fetcher, T as above): the channel sees ``chan_abort`` one cycle late and the ending is posted one
  cycle after both are idle; the fetcher's own requester, which takes the pin at once, is idle
  within L_AI.
- **Start while busy** is ignored and raises ``start_ignored`` from the next cycle.
- **Interrupts**: ``irq`` pulses only for write-backs of descriptors flagged IRQ, never at an
  ending. The end of a walk, failed, aborted or done, is the ``done`` and ``error`` levels, which
  hold until the next accepted start: an integrator wires them to the interrupt controller as level
  interrupts beside ``irq``.
- **Abort while not busy**, other than in the cycle of an accepted start, is ignored.
- **Reset in operation**: IDLE with HTRANS IDLE from the next cycle; every flag, count and code
  cleared. The channel shares the reset.

Error table, times in cycles at a zero-wait slave:

========================== ==================================== =============================
case                       bus traffic                          ending
========================== ==================================== =============================
head misaligned            none                                 error DESC_MISALIGNED, start+2
abort at start or in CHECK none                                 done ABORTED, start+2
F(0) ERROR                 F(0) up to its two-cycle ERROR       error FETCH_ERROR, the cycle
                                                                after F(0)'s ``burst_end``
channel rejects Dk         WB(k-1), F(k+1) finish               error, channel code, the cycle
                                                                after max(d_k, the last job's
                                                                ``burst_end``)
F(k+1) ERROR, NEXT         WB(k)                                error, the cycle after WB(k)'s
misaligned                                                      ``burst_end``
last descriptor done       WB(k), in REQ two cycles after       done OK, the cycle after WB(k)'s
                           max(d_k, the last job's end)         ``burst_end``
WB ERROR                   tenure in progress cut; channel      error WB_ERROR, when both are
                           aborted                              idle, + 1
abort                      tenure in progress cut; channel      done ABORTED, when both are
                           aborted                              idle, + 1; at most L_AI + 2
========================== ==================================== =============================

Properties the bench proves
---------------------------

The bound checker ``sva/zdma_sg_chk.sv`` states the walk's invariants: the transition table, one
ending per accepted start, ``chan_start`` only with the channel idle and one channel ending per
start (every started descriptor ends exactly once), the jobs in queue order and never two at once,
bus idle at every start, no job and no hand-off after a stop, the STATUS word and ``completed``
rules, the AHB-Lite master rules of :doc:`channel` on the fetcher's port, and, on ``formal/sg/``
with ``zdma_chan`` and ``zdma_arb`` at NREQ 2, that no requester is ever stuck. Its covers reach
every state and every row of the transition table, and the activity: a descriptor fetched, a
hand-off with R = 1, a chain of three done OK, an abort taken in each busy state, each error
ending, ``irq``, ``completed`` saturating. What ran is in :doc:`results_formal_sg`.
