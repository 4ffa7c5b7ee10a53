Companion core: AHB-Lite to APB4 bridge (zdma_apb_bridge)
=========================================================

The register bus of the rack's I/O modules. zdma_apb_bridge is an AHB-Lite slave (``s_``) that
turns each transfer into one APB4 transfer on its master side (``m_``), to one of NAPB APB slaves
chosen by an address map. The APB side can run on a divided clock: it steps only in cycles with
``pclken`` high.

The core is usable alone: file list ``rtl/zdma_apb_bridge.f``, tests in ``tb/apb_bridge/``,
formal bench in ``formal/apb_bridge/``, flow settings in ``flow/zdma_apb_bridge/``. One clock
``clk``, synchronous active-low reset ``rst_n``, as the first release. Data is 32 bits.

::

   AHB-Lite          +----------------------+          APB4
   ----------------> | zdma_apb_bridge      | -------> PSELx (NAPB), PENABLE, PADDR, PWRITE,
   HSEL HADDR ...    |  address decode      |          PWDATA, PSTRB, PPROT
   <---------------- |  transfer register   | <------- PRDATA, PREADY, PSLVERR (per slave)
   HREADYOUT HRESP   |  APB FSM (pclken)    |
   HRDATA            +----------------------+ <------- pclken

Parameters
----------

========= ===================== ======= ====================================================
name      default               range   meaning
========= ===================== ======= ====================================================
NAPB      4                     1 to 16 APB slaves
APB_BASE  slave i at            any     NAPB x 32 bits, slave i at ``[32i +: 32]``: the
          0x4000_0000 + i*4 KB          first byte address of its region
APB_SIZE  4 KB each             >= 4    NAPB x 32 bits: the size of each region in bytes
========= ===================== ======= ====================================================

Slave i's region is ``APB_BASE[i] <= HADDR < APB_BASE[i] + APB_SIZE[i]`` (computed without
overflow). Where regions overlap, the lowest index wins. An address in no region is *unmapped*.

Ports
-----

=========== === ======== ==================================================================
port        dir width    meaning
=========== === ======== ==================================================================
clk, rst_n  in  1
s_hsel      in  1
s_haddr     in  32
s_htrans    in  2
s_hwrite    in  1
s_hsize     in  3        byte, halfword or word
s_hburst    in  3        not used: a burst is taken beat by beat
s_hprot     in  4
s_hwdata    in  32
s_hready    in  1        HREADY of the bus
s_hreadyout out 1
s_hresp     out 1
s_hrdata    out 32
m_psel      out NAPB     one-hot or zero
m_penable   out 1
m_paddr     out 32       HADDR of the transfer
m_pwrite    out 1
m_pwdata    out 32
m_pstrb     out 4        byte strobes of a write; 0 on a read
m_pprot     out 3        from HPROT, see below
m_prdata    in  NAPB*32  slave i at ``[32i +: 32]``
m_pready    in  NAPB
m_pslverr   in  NAPB
pclken      in  1        the APB side steps in cycles with ``pclken`` high
=========== === ======== ==================================================================

Every ``m_`` output is a register. The AHB response (``s_hreadyout``, ``s_hresp``,
``s_hrdata``) is decoded from the bridge's state and the selected slave's PREADY, PSLVERR and
PRDATA, so a transfer completes in the cycle its APB access completes.

Decode, strobes and protection
------------------------------

A transfer is *accepted* in a cycle with ``s_hsel``, ``s_htrans`` NONSEQ or SEQ and ``s_hready``
high. It is answered with the two-cycle ERROR (HREADYOUT low then high, HRESP ERROR) and makes no
APB access when, in this order, its address is unmapped, or it is misaligned for its size
(halfword at an odd address, word at an address not a multiple of 4), or HSIZE is larger than a
word. Otherwise it becomes exactly one APB transfer to the slave of its region.

======== ============================== ====================
HSIZE    PSTRB of a write               aligned when
======== ============================== ====================
byte     ``4'b0001 << HADDR[1:0]``      always
halfword ``4'b0011 << HADDR[1:0]``      ``HADDR[0] == 0``
word     ``4'b1111``                    ``HADDR[1:0] == 0``
======== ============================== ====================

PSTRB is 0 on reads. A write's PWDATA is HWDATA as it stands on the bus (the byte lanes of
AHB-Lite are those of APB4). PPROT: ``PPROT[0]`` privileged = ``HPROT[1]``, ``PPROT[1]`` = 0
(secure: AHB-Lite carries no security attribute), ``PPROT[2]`` instruction = ``!HPROT[0]``.

APB side
--------

The APB registers (``m_psel``, ``m_penable``, ``m_paddr``, ``m_pwrite``, ``m_pwdata``,
``m_pstrb``, ``m_pprot``) change only at the end of a cycle with ``pclken`` high (an *APB edge*),
so every APB signal holds between enabled cycles; PREADY, PSLVERR and PRDATA are sampled only in
such cycles.

With ``pclken`` high once every K cycles, an APB slave clocked by ``clk`` sees each phase held
for K cycles. It must step only at APB edges, taking ``pclken`` as the enable of its APB
registers (as ``zdma_trace``'s ``pclken`` input does): it then takes each transfer once, decides
PREADY, PSLVERR and PRDATA for the edge at which the bridge samples them, and acts on a write
once. A slave that decodes SETUP and ACCESS in every ``clk`` cycle is correct only with
``pclken`` tied high.

====== ============================================== ========
state  at an APB edge                                 next
====== ============================================== ========
IDLE   a transfer is ready                            SETUP
SETUP  always                                         ACCESS
ACCESS PREADY low                                     ACCESS
ACCESS PREADY high, a next transfer is ready          SETUP
ACCESS PREADY high, none ready                        IDLE
====== ============================================== ========

A read is ready from its address phase: at an APB edge in the address phase cycle itself, SETUP
loads straight from the bus. A write is ready once its write data has been registered, which is
in its first data-phase cycle (HWDATA arrives then). The AHB data phase completes in the APB edge
in which ACCESS samples PREADY high: HREADYOUT is high in that cycle with OKAY and PRDATA, or, with
PSLVERR, that cycle is the first ERROR cycle and the next the second.

Details
-------

- HTRANS IDLE or BUSY is not a transfer: OKAY with no wait. Only one AHB transfer is outstanding:
  the next is accepted no earlier than the cycle the last one completes. ``s_hready`` is trusted
  to equal ``s_hreadyout`` during the bridge's own data phase, as an AHB-Lite interconnect
  guarantees.
- The decode looks at HADDR only; bases and sizes are not checked for alignment (a region whose
  base or size is not a multiple of 4 lets a word reach past its end), and a region that runs
  past 2^32 ends there.
- After a transfer PSEL and PENABLE fall; PADDR, PWRITE, PSTRB and PPROT keep their last values,
  so the bus does not toggle while idle. PWDATA is loaded from HWDATA only when a write's
  SETUP is loaded (HWDATA is held by the master through the data phase). A read that follows a
  read to the same slave keeps its PSEL high, as in the waveform below.
- ``s_hrdata`` is the PRDATA of the slave whose PSEL is high, 0 when none is; it means something
  only in the cycle a read completes with OKAY.
- Reset is synchronous on any ``clk`` edge, whatever ``pclken`` does: the AHB side goes to
  H_IDLE (HREADYOUT high, OKAY), the APB side to IDLE and every APB output to 0, so a reset between APB edges drops PSEL at once (the APB slaves share
  the reset). The registers that hold a transfer waiting for an APB edge are loaded at every
  accepted transfer and read only while it waits, so they have no reset.
- State encodings (RTL, for checkers and debug): AHB side H_APB 0, H_IDLE 1, H_ERR1 2, H_ERR2 3
  (bit 0 the bridge's own HREADYOUT, bit 1 its own HRESP); APB side IDLE 0, SETUP 1, ACCESS 2
  (bit 1 is PENABLE); the unused APB code goes to IDLE at the next APB edge.

Cycles
------

K is the spacing of APB edges (``pclken`` high once every K cycles; K = 1 with ``pclken`` tied
high); zero-wait APB slave; a transfer accepted in cycle a. With e0 the first APB edge at or after
a, and e1 the first at or after a+1:

================ ============================ ==================== ===========================
transfer         AHB data phase, cycles       K = 1                back to back, per transfer
================ ============================ ==================== ===========================
read             e0 - a + 2K                  2 (1 wait state)     2K
write            e1 - a + 2K                  3 (2 wait states)    3K
unmapped or      2 (ERROR)                    2                    2 + the next transfer's
misaligned                                                         own cycles
================ ============================ ==================== ===========================

Each APB wait state (PREADY low in an ACCESS edge) adds K; PSLVERR adds one cycle (the second
ERROR cycle). Whether a write answered with PSLVERR changed the slave's register is the slave's
affair, as in APB4; the bridge reports the error and goes on. Back to back, there is no idle APB cycle between two reads: the next SETUP follows
the ACCESS that completes the previous read. Between two writes there is one idle APB cycle (K
clocks), the cycle in which the next write's data arrives: APB4 needs PWDATA valid in SETUP, and
PWDATA is a register.

Read, K = 1, zero-wait slave, two reads back to back (accepted in a and a+2)::

  cycle       a       a+1     a+2     a+3     a+4
  s_htrans    NONSEQ  IDLE    NONSEQ  IDLE    IDLE
  s_hreadyout 1       0       1       0       1
  m_psel      .       1       1       1       1
  m_penable   .       .       1       .       1
  m_paddr     -       A       A       B       B

Verification
------------

- Formal bench (``make formal-apb-bridge``): APB rules (SETUP then ACCESS; PSEL, PADDR, PWRITE,
  PWDATA, PSTRB and PPROT stable through ACCESS; at most one PSEL; PENABLE only in ACCESS; signals
  stable between APB edges), legal AHB-Lite responses, exactly one APB access per mapped, aligned
  AHB transfer and none for an unmapped or misaligned one; covers of every state and of each
  response kind.
- C++ tests (``tb/apb_bridge/``): an AHB-Lite master driver, APB slave models with random PREADY
  waits and PSLVERR on chosen addresses, and a reference model of the register contents written
  from this page; every HSIZE, every region, unmapped and misaligned addresses, ``pclken`` at 1,
  2 and 4, reset in operation, random initial state. The cycle counts above are measured.
