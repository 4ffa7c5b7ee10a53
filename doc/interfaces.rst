Blocks, parameters and ports
============================

Blocks
------

::

   per channel i                                              cg_en
   src dst count start abort                                    |
         |                         req / cancel / own       +---v-----------+
         v                        ------------------------> |   zdma_arb    |
   +-------------+  gnt / taken   <------------------------ | step enable   |
   | zdma_chan i |                                          | pending bits  |
   |  req_hs     |                                          | RR state      |
   |  chan_ctl   |                                          +---+-----------+
   |  ahb_master |                                              | state, winner, pointer, pending
   |  buf        |                                          +---v-----------+
   +------+------+                                          | zdma_hang_mon |--> hang, frozen_state
    done error status                                       +---------------+   <-- hang_clear
          | AHB-Lite master i
          v
   +--------------+
   | zdma_ahb_mux |--> m_haddr m_htrans m_hburst m_hsize m_hwrite m_hprot m_hwdata m_hmaster
   +--------------+<-- m_hrdata m_hready m_hresp

=============== ========== ===============================================================
unit            kind       role
=============== ========== ===============================================================
zdma_chan       core       one AHB-Lite DMA channel with pin control; usable alone as a
                           single-channel DMA behind one ``zdma_arb`` at NREQ 1
zdma_arb        core       clock-gated round-robin arbiter; usable alone with any
                           requesters that keep the handshake of :doc:`handshake`
zdma_hang_mon   core       hang detection and state freeze over generic vectors; usable
                           alone with any requester/arbiter pair
zdma_top        subsystem  NREQ channels, one arbiter, one master multiplexer, one monitor
zdma_req_hs     in chan    request handshake, the requester side of the pair
zdma_chan_ctl   in chan    validation, chunk planning, endings and status
zdma_ahb_master in chan    address and data phases of one burst, abort and ERROR handling
zdma_buf        in chan    burst buffer, BURST_MAX x HDATA_W, one write and one read port;
                           a RAM wrapper, flops inside
zdma_ahb_mux    in top     routes the owning channel onto the one master port
=============== ========== ===============================================================

Release 1 has no clock-domain crossing and so no synchronizer. The arbiter's gated registers are
written under a step enable, so an integrated clock gate can replace the enable later; in release 1
every register is clocked by ``clk``.

Parameters
----------

========= ======= =========== =====================================================
name      default range       meaning
========= ======= =========== =====================================================
NREQ      4       1 to 16     requesters (channels)
GATE_DIV  2       1 to 8      the arbiter steps once every GATE_DIV cycles while
                              ``cg_en`` is high, every cycle while it is low
HDATA_W   32      32, 64      bus width and word width; a word is WB = HDATA_W/8 bytes
BURST_MAX 16      1 to 16     longest burst in beats
HANG_CYC  64      1 to 65535  consecutive cycles of the hang condition before ``hang``
COUNT_W   16      1 to 16     width of the word count: up to 2^COUNT_W - 1 words
========= ======= =========== =====================================================

Addresses are 32 bits. Every core checks the ranges of its parameters at elaboration: an illegal
value stops elaboration with a message (a generate branch that instantiates a module that does not
exist, so Verilator, slang and Yosys all refuse it).

Shared definitions
------------------

``rtl/zdma_defs.vh`` holds the AHB-Lite encodings, the status codes and the widths the units agree
on. Each unit names its own FSM states with localparams; the encodings below are fixed because the
hang monitor's pins, the checkers and the reference models read them.

================== ======= =======================================================
macro              value   meaning
================== ======= =======================================================
ZDMA_HTRANS_IDLE   2'b00   no transfer
ZDMA_HTRANS_NONSEQ 2'b10   first beat of a burst
ZDMA_HTRANS_SEQ    2'b11   later beats
ZDMA_HBURST_SINGLE 3'b000  one beat
ZDMA_HBURST_INCR   3'b001  undefined-length incrementing
ZDMA_HBURST_INCR4  3'b011  4 beats
ZDMA_HBURST_INCR8  3'b101  8 beats
ZDMA_HBURST_INCR16 3'b111  16 beats
ZDMA_HSIZE_32      3'b010  word of 32 bits
ZDMA_HSIZE_64      3'b011  word of 64 bits
ZDMA_HPROT_DATA    4'b0011 data access, privileged, not bufferable, not cacheable
ZDMA_HRESP_OKAY    1'b0    the response is OKAY
ZDMA_HRESP_ERROR   1'b1    the response is ERROR
ZDMA_ADDR_W        32      address width
ZDMA_IDX_W         4       width of a requester index (winner, pointer, m_hmaster)
ZDMA_HS_STATE_W    2       requester state width
ZDMA_CTL_STATE_W   3       channel control state width
ZDMA_MST_STATE_W   3       AHB master state width
ZDMA_ARB_STATE_W   2       arbiter state width
ZDMA_PHASE_W       3       width of the arbiter's divider phase (GATE_DIV up to 8)
ZDMA_STATUS_W      3       status code width
ZDMA_KB_BYTES      1024    the boundary no burst crosses
================== ======= =======================================================

Status codes (``status``; levels that hold until the next accepted start):

=================== ===== ====== ==================================================
macro               value ending meaning
=================== ===== ====== ==================================================
ZDMA_ST_NONE        3'd0  none   after reset, and while a transfer runs
ZDMA_ST_OK          3'd1  done   every word copied
ZDMA_ST_ZERO        3'd2  done   zero count, no bus traffic
ZDMA_ST_ABORTED     3'd3  done   stopped by ``abort``
ZDMA_ST_MISALIGNED  3'd4  error  source or destination not a multiple of WB
ZDMA_ST_RANGE       3'd5  error  source or destination range passes 2^32
ZDMA_ST_BUS_ERROR   3'd6  error  HRESP ERROR on a beat
=================== ===== ====== ==================================================

Fixed state encodings (for the frozen pins and the models; also as ZDMA_HS_* and ZDMA_ARB_* in the header):

============ ==========================================================================
unit         encoding
============ ==========================================================================
zdma_req_hs  IDLE 0, REQ 1, WAIT 2, OWN 3 (the documents' R_IDLE, R_REQ, R_WAIT, R_ACT)
zdma_arb     IDLE 0, SAMPLE 1, GRANT 2 (the documents' A_IDLE, A_SAMPLE, A_GRANT)
chan_ctl     IDLE 0, RD_REQ 1 (read tenure asked for), RD_BURST 2 (read tenure owns the
             bus), WR_REQ 3 and WR_BURST 4 (the same for the write tenure), CHECK 5
ahb_master   IDLE 0, ADDR 1 (an address phase on the bus), LAST 2 (only the last data
             phase left), ERR 3 (second cycle of an ERROR response), HANDBACK 4 (a
             grant handed back with no beat)
============ ==========================================================================

Ports of zdma_top
-----------------

Per-channel pins are flattened: channel i uses bits ``[i*W +: W]`` of a vector of NREQ*W bits.

================ === ============= ===========================================================
port             dir width         meaning
================ === ============= ===========================================================
clk              in  1             clock, 50 MHz
rst_n            in  1             synchronous reset, active low
cg_en            in  1             clock gating of the arbiter on: step once every GATE_DIV cycles
src_addr         in  NREQ*32       byte address of the first source word, registered at start
dst_addr         in  NREQ*32       byte address of the first destination word, registered at start
word_count       in  NREQ*COUNT_W  words to copy, registered at start
start            in  NREQ          start a transfer; accepted when the channel is not busy
abort            in  NREQ          stop the transfer (a one-cycle pulse is enough)
done             out NREQ          level: the last transfer ended well, or was aborted
error            out NREQ          level: the last transfer ended in an error
status           out NREQ*3        level: status code of the last ending, ZDMA_ST_NONE while busy
busy             out NREQ          a transfer runs
start_ignored    out NREQ          level: a start came while busy; cleared at the next accepted start
m_haddr          out 32            AHB-Lite master port, from a register through the mux
m_htrans         out 2
m_hburst         out 3
m_hsize          out 3
m_hwrite         out 1
m_hprot          out 4             always ZDMA_HPROT_DATA
m_hwdata         out HDATA_W
m_hmaster        out 4             index of the owning channel; 0 when nobody owns
m_hrdata         in  HDATA_W
m_hready         in  1
m_hresp          in  1
hang             out 1             the hang condition held for HANG_CYC cycles
hang_clear       in  1             release the frozen pins and re-arm
frozen_state     out 9*NREQ+14     live state before a hang, held after it; map in :doc:`hang_monitor`
================ === ============= ===========================================================

Ports of zdma_chan
------------------

Parameters HDATA_W, BURST_MAX, COUNT_W. The control pins are those of zdma_top for one channel
(``src_addr`` 32, ``dst_addr`` 32, ``word_count`` COUNT_W, ``start``, ``abort``, ``done``,
``error``, ``status`` 3, ``busy``, ``start_ignored``) and the AHB-Lite master pins ``m_*`` of the
table above without ``m_hmaster``. Towards the arbiter and the monitor:

=========== === ===== ==================================================================
port        dir width meaning
=========== === ===== ==================================================================
arb_req     out 1     request pulse: the requester is in REQ
arb_cancel  out 1     cancel: ``abort`` seen by the requester while ``arb_taken`` is low
arb_own     out 1     the requester is in OWN: this channel owns the bus
arb_gnt     in  1     grant pulse for this channel
arb_taken   in  1     the arbiter has sampled this channel's request
hs_state    out 2     requester state
ctl_state   out 3     channel control state
mst_state   out 3     AHB master state
=========== === ===== ==================================================================

Ports of zdma_arb
-----------------

Parameters NREQ, GATE_DIV.

=========== === ===== ==================================================================
port        dir width meaning
=========== === ===== ==================================================================
clk, rst_n  in  1
cg_en       in  1     gating on
req         in  NREQ  request pulses
cancel      in  NREQ  cancels
own         in  NREQ  owners (registered requester state)
gnt         out NREQ  grant pulses, one-hot or zero
taken       out NREQ  request sampled and no longer cancellable
step_en     out 1     the step enable of this cycle
phase       out 3     divider phase, 0 to GATE_DIV-1 (always 0 at GATE_DIV 1); ``step_en`` is
                      ``phase == 0``
arb_state   out 2     IDLE, SAMPLE, GRANT
winner      out 4     latched winner
pointer     out 4     round-robin pointer
pending     out NREQ  pending bits
=========== === ===== ==================================================================

``gnt`` and ``taken`` are functions of the arbiter's registers and of ``own`` only: no combinational
path runs from ``req``, ``cancel`` or ``cg_en`` to them.

Ports of zdma_req_hs
--------------------

=========== === ===== ==================================================================
port        dir width meaning
=========== === ===== ==================================================================
clk, rst_n  in  1
need        in  1     the channel needs the bus for one burst
abort       in  1     the channel's abort (the pin while busy, or an abort the channel
                      remembers)
burst_end   in  1     the owner's burst ends in this cycle
gnt         in  1     grant pulse
taken       in  1     sampled by the arbiter
req         out 1     state is REQ
cancel      out 1     ``abort && !taken``
own         out 1     state is OWN
grant_take  out 1     state is WAIT and ``gnt``: the requester enters OWN next cycle
hs_state    out 2     state
=========== === ===== ==================================================================

Ports of zdma_hang_mon
----------------------

Parameters NREQ (1 to 16), STATE_W (width of the frozen vector, 1 to 256), HANG_CYC.

============ === ======= ================================================================
port         dir width   meaning
============ === ======= ================================================================
clk, rst_n   in  1
waiting      in  NREQ    requester i is in WAIT
arb_idle     in  1       the arbiter is IDLE
pending      in  NREQ    pending bits
state_in     in  STATE_W every state and pending bit to freeze
hang_clear   in  1       release and re-arm
hang         out 1
frozen_state out STATE_W
============ === ======= ================================================================
