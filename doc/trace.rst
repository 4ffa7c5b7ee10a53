Companion core: trigger-and-capture trace buffer (zdma_trace)
=============================================================

A post-silicon debug core for the hang this product is about: it records a probe vector (on a
chip, the handshake signals) around a trigger, so that the cycles before a hang can be read out
over the register bus. Storage is store-on-change: an entry holds a sample and the cycles since
the previous entry, so a long wait takes one entry.

The core is usable alone: file list ``rtl/zdma_trace.f``, tests in ``tb/trace/``, formal bench in
``formal/trace/``, flow settings in ``flow/zdma_trace/``. One clock ``clk``, synchronous
active-low reset ``rst_n``. Configuration and readout go through an APB4 slave, so the core sits
behind ``zdma_apb_bridge``, with the bridge's ``pclken`` on its own ``pclken``.

::

   probe (WIDTH) --+--> trigger logic: mask/match, edge mask, ext_trig, AND/OR --+
                   |                                                              v
                   +--> change detect --> entry = {sample, delta, mark} --> capture FSM
   ext_trig -----------------------------------------------------------> IDLE ARMED
                                                                         TRIGGERED DONE
                                              +-------------------+          |
                                              | zdma_trace_ram    | <--------+ write port
   APB4 slave (s_) <--> registers <---------- | DEPTH x ENTRY_W   |   read port (readout)
                                              +-------------------+

Parameters
----------

======= ======= ================= =====================================================
name    default range             meaning
======= ======= ================= =====================================================
WIDTH   32      1 to 32           probe bits
DEPTH   64      4 to 1024, 2^k    entries of the trace RAM
DELTA_W 16      4 to 16           bits of an entry's cycle count (saturating)
======= ======= ================= =====================================================

An entry is ENTRY_W = WIDTH + DELTA_W + 1 bits: the sample, ``delta`` (cycles since the previous
stored entry, saturating at 2^DELTA_W - 1) and ``mark`` (the trigger entry).

Ports
-----

=========== === ===== ===================================================================
port        dir width meaning
=========== === ===== ===================================================================
clk, rst_n  in  1
probe       in  WIDTH sampled every cycle
ext_trig    in  1     external trigger (for ``hang``)
s_psel      in  1     APB4 slave
s_penable   in  1
s_paddr     in  12    byte address within the core's 4 KB
s_pwrite    in  1
s_pwdata    in  32
s_pstrb     in  4     writes with a strobe other than 4'b1111 are answered with PSLVERR
s_pprot     in  3     not used
pclken      in  1     the APB slave steps only in cycles with ``pclken`` high: the APB
                      master's ``pclken``, tied high behind a master that steps every cycle
s_prdata    out 32
s_pready    out 1
s_pslverr   out 1
state       out 2     IDLE 0, ARMED 1, TRIGGERED 2, DONE 3 (also in STATUS)
=========== === ===== ===================================================================

Registers
---------

=========== ====== === =========================================================================
name        offset acc content
=========== ====== === =========================================================================
CTRL        0x000  RW  bit 0 ``arm`` (write 1: arm, in IDLE or DONE), bit 1 ``disarm`` (write 1:
                       to IDLE), reads 0; bits 4..6 ``en_match``, ``en_edge``, ``en_ext``; bit 8
                       ``combine_and`` (1: every enabled source at once; 0: any)
MASK        0x004  RW  bits compared by the match
MATCH       0x008  RW  the value to match
EDGE        0x00C  RW  bits whose change is a trigger
PRE         0x010  RW  entries kept before the trigger entry, 0 to DEPTH-2
POST        0x014  RW  entries kept after the trigger entry, 0 to DEPTH-1-PRE
STATUS      0x018  RO  bits 1..0 state; bit 4 overflow (a delta saturated); bits 31..16
                       entries kept
TRIG_POS    0x01C  RO  index of the trigger entry in the readout, and the trigger's cycle stamp
                       in bits 31..16 (cycles from arming, saturating)
WINDOW      0x020  RW  readout page: the window at 0x800 shows entries WINDOW * 256 + i (DEPTH
                       over 256); a value above (DEPTH-1)/256 is answered with PSLVERR
ENTRY_LO    0x800  RO  entry i at 0x800 + 8i: the sample
ENTRY_HI    0x804  RO  entry i at 0x804 + 8i: bits DELTA_W-1..0 ``delta``, bit 31 ``mark``
=========== ====== === =========================================================================

The readout window holds DEPTH entries in capture order, oldest first: index 0 is the oldest
entry kept. It reads through the RAM's read port with one wait state (PREADY low at the first
ACCESS edge). The whole window, 0x800 to 0xFFF, reads this way at every DEPTH. Writes to a
read-only register, an address outside the map, or a PRE/POST pair that does not fit are answered
with PSLVERR and change nothing. Configuration written while not IDLE or DONE is answered with
PSLVERR, except CTRL's ``disarm``.

Register details
----------------

- Reset: every register 0 (PRE, POST, the enables, WINDOW), the state IDLE. WINDOW is not
  configuration: it may be written in every state. Bits of MASK, MATCH
  and EDGE above WIDTH are ignored on write and read as 0. ``s_paddr[1:0]`` is ignored. Reads of
  an address outside the map return 0 with no PSLVERR; writes there are answered with PSLVERR.
- CTRL: ``arm`` is taken in IDLE and DONE; a CTRL write without ``disarm`` in ARMED or TRIGGERED
  is answered with PSLVERR. A write with ``disarm`` is always taken (to IDLE, the enable bits
  left as they are while a capture runs); it acts after its ACCESS edge, whose capture step
  (entry, trigger, TRIG_POS) still happens; with ``arm`` and ``disarm`` together, ``disarm`` wins.
  A CTRL write taken in IDLE or DONE also writes the enable bits.
- Arming clears the entries kept, the pointers, the trigger index, the stamp, the delta and the
  overflow. Disarming keeps the entries, STATUS and TRIG_POS, which stops counting, so a capture
  that never triggered can still be read out. Entries at an index at or above the count read as
  0; readout works in every state.
- TRIG_POS's stamp counts cycles from the first armed cycle (0) to the trigger cycle, saturating
  at 0xFFFF; it equals the sum of the deltas up to the trigger entry. While ARMED it shows the
  running count and index 0.
- APB timing: the APB slave steps only at *APB edges*, cycles with ``pclken`` high, as the
  master does; between edges the master holds every APB signal, however many cycles it holds a
  phase, and the slave's registers hold too. So each transfer is taken once: register read data
  and the address and PRE/POST checks are decided at the SETUP edge (the SETUP cycle with
  ``pclken`` high), the busy check and the write's effect at the ACCESS edge in which
  ``s_pready`` is high. A readout read starts the RAM read at its SETUP edge; ``s_pready`` is a
  register, low through the first ACCESS phase of an ENTRY read up to and including its first
  ACCESS edge (one APB wait state), and high otherwise; PRDATA is stable through ACCESS. An
  ENTRY read returns the entry as it stood in its SETUP edge cycle, before a capture write in
  that cycle. ``s_pslverr`` is high only in ACCESS, and its value at the ACCESS edge is the
  transfer's answer. The capture steps in every ``clk`` cycle, whatever ``pclken`` does, and
  reset acts on every ``clk`` edge.
- The probe is used in the cycle it arrives, with no input register.

States
------

========== ==================================================== =====================
state      in each cycle                                        next
========== ==================================================== =====================
IDLE       nothing stored                                       ARMED on ``arm``
ARMED      store-on-change into a ring of PRE + 1 entries       TRIGGERED on trigger
                                                                IDLE on ``disarm``
TRIGGERED  the trigger sample is stored (marked), then          DONE when POST entries
           store-on-change                                      follow the trigger
                                                                IDLE on ``disarm``
DONE       nothing stored; readout                              ARMED on ``arm``
                                                                IDLE on ``disarm``
========== ==================================================== =====================

The trigger of a cycle: ``match = ((probe ^ MATCH) & MASK) == 0``, ``edge = ((probe ^ previous
probe) & EDGE) != 0``, ``ext = ext_trig``; with the enabled sources, ``trigger`` is their AND
(``combine_and``) or their OR; no enabled source never triggers. Only ARMED looks at it, and not
in the first armed cycle (there is no previous probe yet).

An entry is stored in a cycle of ARMED or TRIGGERED when the probe differs from the last stored
sample, in the first armed cycle, and in the trigger cycle (marked). The trigger entry is written
in the trigger cycle itself, while the state is still ARMED; the state is TRIGGERED from the next
cycle, and DONE from the cycle after the POST-th entry after the trigger (with POST 0, TRIGGERED
lasts one cycle and stores nothing). In ARMED the ring keeps min(count + 1, PRE + 1) entries, so
the trigger entry's index is min(count, PRE), the count taken before the write. The overflow is
set when a stored entry's true cycle count exceeded 2^DELTA_W - 1 (exactly the maximum does not
set it); it stays set through the capture and is cleared at arming. ``delta`` of an entry counts
the cycles from the previous stored entry (1 for changes in consecutive cycles; 0 for the first
entry); it saturates at 2^DELTA_W - 1 and sets STATUS's overflow. With PRE = p, at most p entries
before the trigger entry are kept (the oldest are overwritten in the ring), and exactly POST
entries after it, then DONE: no RAM write after DONE. A DEPTH-entry RAM holds them all.

Verification
------------

- Formal bench (``make formal-trace``), with ``pclken`` free and an APB master that steps only
  at APB edges: the APB register rules (PREADY and PSLVERR only in ACCESS, read data stable, one
  effect per transfer), the state machine, no RAM write after DONE, the trigger entry's index,
  the number of entries kept before (at most PRE) and after (exactly POST) the trigger; covers of
  every state and branch and of a trigger taken, a window filled, a readout, a transfer with
  phases held over several cycles.
- C++ tests (``tb/trace/``): an APB master driver that holds each phase for K cycles with
  ``pclken`` high once every K cycles (K = 1 and more), and a reference model of the capture
  written from this page; every trigger kind, windows at both ends of their range, a delta that
  saturates, reset in operation, random initial state.
- System test with the bridge: ``zdma_apb_bridge`` at its defaults with the core on its first
  APB slave and ``pclken`` high once every K cycles, K = 1, 2, 4 and 8 and at random:
  configuration, arming, a capture that triggers and finishes within the next transfer's held
  phases, refused writes and random register traffic, and the readout, every response and entry
  against the reference model.
- System test: a test wrapper in ``tb/trace/`` probes ``zdma_top``'s requester states, arbiter state,
  pending bits and step enable, with ``hang`` as the external trigger, runs the planted-bug hang (a
  deliberate test bug in a copy of ``zdma_req_hs``), reads the trace out and checks that it shows
  the abort in the enable-low cycle before the hang.
