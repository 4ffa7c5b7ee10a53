The channel and the master multiplexer
======================================

Pins and endings
----------------

A start is *accepted* in a cycle with ``start`` high and ``busy`` low. At an accepted start in
cycle t the channel registers ``src_addr``, ``dst_addr`` and ``word_count`` (the command) and
whether ``abort`` is high, clears ``done``, ``error``, ``status`` and ``start_ignored``, and enters
CHECK: ``busy`` is high from t+1. Every accepted start ends in exactly one ending: ``done`` or
``error`` rises with its status code, ``busy`` falls, and the three levels hold until the next
accepted start. A start while ``busy`` is high (CHECK included) is ignored: the running transfer
goes on and ``start_ignored`` rises from the next cycle. An abort while not busy is ignored.
``start`` is meant as a one-cycle pulse: held high, it is taken again as soon as ``busy`` is low
(and raises ``start_ignored`` while the transfer it started runs).

Validation runs in the CHECK cycle t+1, from the command registers, never from the pins: no path
from a data pin crosses more than the logic in front of its first register, so the 33-bit range
adders sit between registers. In this order, the first that applies is the ending, posted in t+2
with no request and no bus traffic:

===== ============================================================= ====== ================
order condition (WB = HDATA_W/8), on the registered command         ending status
===== ============================================================= ====== ================
1     source or destination not a multiple of WB                    error  MISALIGNED
2     count = 0                                                     done   ZERO
3     ``src + count*WB > 2^32`` or ``dst + count*WB > 2^32``        error  RANGE
4     ``abort`` high in the start cycle t or in the CHECK cycle t+1 done   ABORTED
===== ============================================================= ====== ================

Otherwise the channel leaves CHECK for its first read tenure in t+2: ``need`` is high in t+2 and
the requester is in REQ in t+3. A zero count thus raises ``done`` two cycles after the start, with
no bus traffic and no request: "at once" in the sense of the requirements, one register stage later
than an unregistered check would be.

::

  cycle        t        t+1      t+2      t+3
  start        1        .        .        .
  ctl_state    IDLE     CHECK    RD_REQ   RD_REQ     (valid command)
  busy         .        1        1        1
  need         .        .        1        1
  hs_state     IDLE     IDLE     IDLE     REQ
  ctl_state    IDLE     CHECK    IDLE     IDLE       (zero count)
  done         .        .        1        1

Copy and chunk plan
-------------------

The channel copies ``count`` words of HDATA_W bits from increasing source addresses to increasing
destination addresses, in chunks. With ``src`` and ``dst`` the next addresses and ``left`` the
words still to copy, each chunk has

   N = min(left, BURST_MAX, (1024 - src mod 1024) / WB, (1024 - dst mod 1024) / WB)

beats, so no burst crosses a 1 KB boundary. A chunk is a read burst of N beats from ``src`` into
the buffer (one tenure), then a write burst of N beats from the buffer to ``dst`` (a second
tenure); then ``src``, ``dst`` advance by N*WB and ``left`` by N. The requester asks again for each
tenure. After the last write tenure ends, ``done`` rises with status OK.

Overlapping ranges are copied forward, chunk by chunk: the result is exactly that of reading chunk k
and then writing it, for k = 0, 1, ... in order. It equals a memmove when ``dst <= src`` or when the
ranges are disjoint; with ``dst > src`` and overlapping ranges, source words already overwritten
are copied as overwritten.

Burst types:

=========== ==================
N           HBURST
=========== ==================
1           SINGLE
4           INCR4
8           INCR8
16          INCR16
other       INCR
=========== ==================

The AHB-Lite subset and the rules the master keeps
--------------------------------------------------

- One master on the shared port; HSIZE is the word (ZDMA_HSIZE_32 or ZDMA_HSIZE_64); HPROT is
  ZDMA_HPROT_DATA; no BUSY, no locked transfers.
- The first beat is NONSEQ, the others SEQ; the address increments by WB per beat.
- An address phase is held, address and control unchanged, while HREADY is low.
- HWDATA is driven in the data phase, from a register, and held through wait states.
- HTRANS is IDLE whenever no beat is to be issued, and in every cycle the channel does not own the
  bus (the mux drives IDLE then).
- Every AHB output comes from a register through the mux: no combinational path from a pin, from
  HREADY, HRESP or HRDATA to an output.

Tenure timing at a zero-wait slave. The grant arrives in cycle g; the requester owns the bus in
cycles g+1 to g+N+1:

=========== ===================================================================
cycle       bus
=========== ===================================================================
g           ``grant_take``: the master loads beat 0 (NONSEQ)
g+1+k       address phase of beat k (k = 0 .. N-1); data phase of beat k-1
g+N+1       data phase of beat N-1, HTRANS IDLE; ``burst_end``
g+N+2       the requester is IDLE; another channel may take a grant
=========== ===================================================================

A tenure is thus N+1 cycles at zero wait, and N+1+W with W wait states in it. A grant handed
back (abort after the sample, or an abort in the very cycle of ``grant_take``) is one OWN cycle
with no beat.

Around the tenures: a start accepted in cycle t raises ``busy`` in t+1 (CHECK) and ``need`` in
t+2, so the requester is in REQ in t+3. After ``burst_end`` in cycle e the requester is IDLE in e+1 and, if the
channel needs the bus again, in REQ in e+2. After the last tenure (``burst_end`` in e) the ending
is posted in e+1: ``busy`` falls and ``done`` rises with status OK.

An abort cuts an INCR4, INCR8 or INCR16 burst short with IDLE, as an ERROR does. Slaves on this
port must tolerate early burst termination, as they must in any multi-master AHB system.

Error table
-----------

Times are cycles after the event, zero-wait slave; for the validation endings the event is the
accepted start.

===================================== ==================================================== =========================== ==========
case                                  bus traffic                                          request                     ending
===================================== ==================================================== =========================== ==========
zero count                            none                                                 none                        done ZERO, +2
misaligned source or destination      none                                                 none                        error MISALIGNED, +2
range passes 2^32                     none                                                 none                        error RANGE, +2
start while busy                      the running transfer goes on                         unchanged                   ``start_ignored`` +1
HRESP ERROR on a beat                 the two-cycle response completes; the next address   dropped: bus released       error BUS_ERROR, the cycle
                                      phase is cancelled to IDLE in its second cycle                                   after the second cycle
abort in the start cycle              none                                                 none                        done ABORTED, +2
abort in CHECK, or requester IDLE,    none further                                         cancelled, pending cleared  done ABORTED, +1
REQ, or WAIT before the sample
abort after the sample, before grant  the grant is taken and handed back with no beat      released                    done ABORTED, 2 cycles
                                                                                                                       after the grant
abort mid-burst                       the address phase on the bus completes with its      released                    done ABORTED, the cycle
                                      data phase (AHB-Lite forbids withdrawing it), then                               after the last data phase
                                      IDLE
reset in operation                    IDLE from the next cycle                             all cleared                 idle, status NONE
===================================== ==================================================== =========================== ==========

Details that decide the endings:

- The channel keeps ``need`` low in any cycle in which ``abort`` is high, so an abort while the
  requester is IDLE, between two tenures, makes no request.
- An abort is remembered until the ending; once remembered, no new tenure is requested.
- The status is BUS_ERROR if any beat of the transfer took an ERROR response; otherwise ABORTED if
  an abort came in any cycle with ``busy`` high, even on the last beat; otherwise OK.
- An aborted read tenure writes nothing of its chunk. An aborted write tenure leaves written the
  beats whose data phases completed. An ERROR on a write beat leaves that word to the slave.
- An ERROR for one cycle only, with HREADY high, breaks AHB-Lite; the channel still takes it as a
  bus error, and a beat whose address was accepted in that cycle completes.
- HRESP ERROR, first cycle (HREADY low): the master still presents the next address phase if there
  is one. Second cycle (HREADY high): it drives IDLE, ends the tenure (``burst_end``) and posts the
  error in the next cycle.

ERROR on the first beat of a read (N = 4, grant in cycle g)::

  cycle     g+1     g+2     g+3     g+4     g+5
  HTRANS    NONSEQ  SEQ     IDLE    IDLE    IDLE
  HADDR     A       A+4     -       -       -
  HREADY    1       0       1       1       1
  HRESP     OKAY    ERROR   ERROR   OKAY    OKAY
  own       1       1       1       .       .
  burst_end .       .       1       .       .
  error     .       .       .       1       1

Here the slave answers beat 0's data phase with ERROR in cycles g+2 and g+3. Beat 1's address
phase is presented in g+2 and withdrawn to IDLE in g+3, the second cycle of the response.

An abort on the last beat of INCR16 (write tenure, grant in cycle g)::

  cycle     g+15    g+16    g+17    g+18
  HTRANS    SEQ     SEQ     IDLE    IDLE
  beat      14      15      -       -
  abort     .       1       .       .
  HWDATA    d13     d14     d15     -
  burst_end .       .       1       .
  done      .       .       .       1     (status ABORTED)

The address phase of beat 15 is on the bus when the abort comes, so beat 15 completes.

Internal interfaces of zdma_chan
--------------------------------

zdma_chan_ctl drives zdma_req_hs (``need``, ``abort``) and zdma_ahb_master (a burst command:
direction, start address, beat count N, HBURST; the master reports ``burst_end`` and whether a beat
took ERROR). zdma_ahb_master writes read data into zdma_buf and reads write data from it.

zdma_buf is the RAM wrapper: parameters DEPTH (= BURST_MAX) and WIDTH (= HDATA_W); a write port
(``wr_en``, ``wr_addr``, ``wr_data``) and a read port (``rd_en``, ``rd_addr``, ``rd_data``) with a
registered read of one cycle latency whose data holds while ``rd_en`` is low, as a synchronous SRAM
does. In release 1 flops sit behind it.

Master multiplexer (zdma_ahb_mux)
---------------------------------

Parameters NREQ, HDATA_W. Inputs: ``own`` (NREQ) and each channel's master outputs, flattened, on
``s_haddr``, ``s_htrans``, ``s_hburst``, ``s_hsize``, ``s_hwrite``, ``s_hwdata``. The output is the
OR over i of ``own[i] ? channel i : 0``: with at most one owner this routes the owner, and with
none it drives zeros, that is HTRANS IDLE. ``m_hprot`` is the constant ZDMA_HPROT_DATA.
``m_hmaster`` is the owner's index, 0 when nobody owns. HRDATA, HREADY and HRESP go to every
channel; only the owner uses them. Since a tenure ends only after its last data phase, the
address-phase owner and the data-phase owner are the same channel.
