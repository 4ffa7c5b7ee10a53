Companion core: AHB-Lite timeout monitor (zdma_ahb_timeout)
============================================================

A slave that holds HREADYOUT low forever hangs the channel that owns the bus in OWN, and the hang
monitor cannot see it, since the arbiter is not idle. zdma_ahb_timeout sits between the bus and
one AHB-Lite slave. In normal operation it is transparent: address, control and write data pass to
the slave and the slave's response passes back, with no added cycle. A data phase whose
HREADYOUT stays low for TIMEOUT_CYC cycles is ended by the block itself with the two-cycle ERROR
response; then the slave is blocked until it completes the abandoned transfer, and a transfer
accepted after that goes to it.

The core is usable alone: file list ``rtl/zdma_ahb_timeout.f``, tests in ``tb/ahb_timeout/``,
formal bench in ``formal/ahb_timeout/``, flow settings in ``flow/zdma_ahb_timeout/``. One clock
``clk``, synchronous active-low reset ``rst_n``, as the first release.

::

            bus side (s_)                          slave side (m_)
   master ---------------> +------------------+ ---------------> AHB-Lite
   or bus   HSEL HADDR     | zdma_ahb_timeout |  HSEL HADDR       slave
            HTRANS ...     |  response FSM    |  HTRANS ... HREADY
          <--------------- |  wait counter    | <---------------
            HREADYOUT      |  debug capture   |  HREADYOUT HRESP HRDATA
            HRESP HRDATA   +------------------+
                                 | timeout_flag, timeout_count, blocked,
                                 | timeout_addr, timeout_write, timeout_master

Parameters
----------

=========== ======= ========== ===========================================================
name        default range      meaning
=========== ======= ========== ===========================================================
HDATA_W     32      32, 64     data width
TIMEOUT_CYC 256     2 to 65535 wait cycles of one data phase before the block answers ERROR
=========== ======= ========== ===========================================================

Ports
-----

============== === ======= ==============================================================
port           dir width   meaning
============== === ======= ==============================================================
clk, rst_n     in  1
s_hsel         in  1       the bus selects this slave
s_haddr        in  32
s_htrans       in  2
s_hwrite       in  1
s_hsize        in  3
s_hburst       in  3
s_hprot        in  4
s_hwdata       in  HDATA_W
s_hmaster      in  4       master index of the address phase (for the debug capture)
s_hready       in  1       HREADY of the bus (the block's own s_hreadyout when it is the
                           only slave)
s_hreadyout    out 1
s_hresp        out 1
s_hrdata       out HDATA_W
m_hsel         out 1       to the slave
m_haddr        out 32
m_htrans       out 2
m_hwrite       out 1
m_hsize        out 3
m_hburst       out 3
m_hprot        out 4
m_hwdata       out HDATA_W
m_hready       out 1       HREADY to the slave
m_hreadyout    in  1       from the slave
m_hresp        in  1
m_hrdata       in  HDATA_W
blocked        out 1       the block answers the bus itself: every state other than PASS
timeout_flag   out 1       sticky: a timeout happened since reset or the last clear
timeout_clear  in  1       clears ``timeout_flag`` (the count and capture stay)
timeout_count  out 8       timeouts since reset, saturating at 255
timeout_addr   out 32      HADDR of the transfer that timed out last
timeout_write  out 1       its HWRITE
timeout_master out 4       its HMASTER
============== === ======= ==============================================================

Behaviour
---------

A transfer is *accepted* in a cycle with ``s_hsel``, ``s_htrans`` NONSEQ or SEQ and ``s_hready``
high; its data phase runs from the next cycle until a cycle with the response's HREADYOUT high.
At every accepted transfer the block records HADDR, HWRITE and HMASTER (for the capture).

================= ==========================================================================
state             behaviour
================= ==========================================================================
PASS              m_* = s_* and s_hreadyout, s_hresp, s_hrdata = the slave's; ``m_hready`` =
                  ``s_hready``. In each data-phase cycle with ``m_hreadyout`` low the wait
                  counter counts; when it has counted TIMEOUT_CYC such cycles, the next cycle
                  is TO_ERR1.
TO_ERR1           ``s_hreadyout`` 0, ``s_hresp`` ERROR: first cycle of the block's own ERROR.
TO_ERR2           ``s_hreadyout`` 1, ``s_hresp`` ERROR: second cycle. Capture, count and flag
                  are updated.
BLOCKED           IDLE and BUSY cycles, and cycles that do not select the block, get OKAY with
                  zero wait.
BLK_ERR1/2        ``s_hreadyout`` 0 then 1, ``s_hresp`` ERROR: the block's answer to a transfer
                  it refused.
================= ==========================================================================

The slave is *pending* through the data phase of an address phase it accepted (``m_hsel``,
``m_htrans`` NONSEQ or SEQ, ``m_hready``): from the next cycle up to and including the cycle with
``m_hready`` high that ends it. TO_ERR2, BLOCKED and BLK_ERR2 are the cycles in which the bus can
hand the block a transfer (its own HREADYOUT is high); from each of them the next state is:

============================================== ===========================================
in TO_ERR2, BLOCKED or BLK_ERR2                next state
============================================== ===========================================
transfer accepted, slave not pending           PASS: the transfer is forwarded to the slave
transfer accepted, slave pending               BLK_ERR1: answered with ERROR, not forwarded
no transfer, slave pending after this cycle    BLOCKED
no transfer, slave not pending after it        PASS
============================================== ===========================================

"Slave not pending" is the slave's state in the cycle itself: a transfer accepted in the very
cycle in which the slave completes the abandoned data phase is still refused, and one accepted in
any later cycle reaches the slave. So a master that keeps its next transfer on the bus through the
ERROR response, or retries at once with IDLE then NONSEQ, reaches a recovered slave with no added
cycle. The block enters BLOCKED only while the slave stays pending, so the slave is pending in
every BLOCKED cycle and a transfer accepted there is refused; transfers are forwarded from TO_ERR2
and BLK_ERR2. When the count completes in the slave's own first ERROR cycle (straight to TO_ERR2,
below), the slave completes in TO_ERR2, so a transfer accepted there is refused. A master that
retries without a limit against a slave that never completes is refused for as long as it does.

The slave is *open* to the bus in PASS, and in TO_ERR2, BLOCKED and BLK_ERR2 while it is not
pending: then ``m_hsel``, ``m_htrans`` and ``m_hready`` are the bus's (``s_hsel``, ``s_htrans``,
``s_hready``). In every other cycle the slave sees ``m_hsel`` 0, ``m_htrans`` IDLE, and
``m_hready`` = its own ``m_hreadyout``, so the abandoned data phase goes on at the slave until
the slave raises HREADYOUT; that response is dropped. ``m_haddr``, ``m_hwrite``, ``m_hsize``,
``m_hburst`` and ``m_hprot`` follow the bus in every state. Outside PASS the bus sees the block's
own response and ``s_hrdata`` is 0, and ``m_hwdata`` holds the write data of the abandoned
transfer, so an abandoned write lands with its own data. A forwarded transfer's data phase runs
in PASS, with the slave's response, as any other. ``blocked`` is a register, high in every state
other than PASS.

The wait counter counts in PASS while the slave is pending and ``m_hreadyout`` is low, and
restarts at 0 with each data phase. A data phase thus lasts at most TIMEOUT_CYC + 2 cycles. If
the cycle that completes the count is the first cycle of the slave's own ERROR response (passed
through in PASS), the block goes straight to TO_ERR2, so the bus sees one two-cycle ERROR and the
data phase lasts TIMEOUT_CYC + 1 cycles.

Timeout of a read at TIMEOUT_CYC 3 (accepted in cycle a)::

  cycle        a      a+1    a+2    a+3    a+4    a+5    a+6  ...  r      r+1
  s_htrans     NONSEQ IDLE   IDLE   IDLE   IDLE   IDLE   IDLE      IDLE   NONSEQ
  m_hreadyout  1      0      0      0      0      0      0         1      1
  state        PASS   PASS   PASS   PASS   TO_E1  TO_E2  BLK       BLK    PASS
  s_hreadyout  1      0      0      0      0      1      1         1      (slave)
  s_hresp      OKAY   OKAY   OKAY   OKAY   ERROR  ERROR  OKAY      OKAY   (slave)
  blocked      .      .      .      .      1      1      1         1      .

The slave completes the abandoned read in cycle r (its response is dropped) and the transfer of
cycle r+1 is forwarded.

Timeout of a write at TIMEOUT_CYC 2, with a master that keeps its next transfer T1 on the bus
through the ERROR response (T0 accepted in cycle a); the slave completes the abandoned write in
a+3, so T1, accepted in a+4, is forwarded::

  cycle        a      a+1    a+2    a+3    a+4    a+5
  s_htrans     NONSEQ NONSEQ NONSEQ NONSEQ NONSEQ NONSEQ
  transfer     T0     T1     T1     T1     T1     T2
  m_htrans     NONSEQ NONSEQ NONSEQ IDLE   NONSEQ NONSEQ
  m_hready     1      0      0      1      1      1
  m_hreadyout  1      0      0      1      1      1
  pending      .      1      1      1      .      1
  state        PASS   PASS   PASS   TO_E1  TO_E2  PASS
  s_hreadyout  1      0      0      0      1      1
  s_hresp      OKAY   OKAY   OKAY   ERROR  ERROR  OKAY

Status pins
-----------

All are registers reset to 0, updated at the end of the TO_ERR2 cycle (visible from the next).
``timeout_flag`` is set then and cleared by ``timeout_clear`` when no timeout is being set in the
same cycle (a new timeout wins). ``timeout_count`` adds one, up to 255. ``timeout_addr``,
``timeout_write`` and ``timeout_master`` take the values recorded at the timed-out transfer's
address phase.

State encoding (RTL, for checkers and debug): PASS 0, TO_ERR1 1, BLOCKED 2, TO_ERR2 3, BLK_ERR1
5, BLK_ERR2 7; bit 1 is the block's own HREADYOUT and bit 0 its own HRESP outside PASS.

Timing
------

The pass-through is combinational (``s_*`` to ``m_*`` and back) through one 2:1 selection
driven by registers (the state and the slave's pending bit), so the block adds no cycle. At
50 MHz with 6 ns of port delay on each side this leaves 8 ns for the feed-through; every other
output is a register.

Verification
------------

- Formal bench (``make formal-ahb-timeout``): the bus side always sees a legal AHB-Lite response
  (ERROR is two cycles, HREADYOUT low then high; OKAY with HREADYOUT high ends a data phase);
  no data phase lasts more than TIMEOUT_CYC + 2 cycles; in PASS the outputs equal the slave's;
  no address phase reaches the slave while it is pending; a transfer accepted while the slave is
  not pending reaches it, and one accepted while it is pending is answered with ERROR; after
  recovery the block is in PASS; covers of every state and of a timeout, a recovery, a transfer
  forwarded in each of TO_ERR2 and BLK_ERR2, and a normal transfer. The only assumptions: reset in
  step 0 and the bus master's AHB-Lite rules (address held in wait states).
- C++ tests (``tb/ahb_timeout/``): a slave model that hangs on chosen addresses for chosen
  durations, random waits below and above the limit, masters that keep their next transfer
  through an ERROR or retry at once with IDLE then NONSEQ, reset in operation, random initial
  state, against a reference model of the block written from this page.
- System test: the block between ``zdma_top`` and the AHB slave model in a test wrapper in
  ``tb/``: a channel that meets a hung slave ends with BUS_ERROR instead of hanging, and the other
  channels finish their copies.
