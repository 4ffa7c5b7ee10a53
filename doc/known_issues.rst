Known issues
============

One line and a reason each: failing tests, missed targets, features not yet built, weaknesses.
None is a missing feature, a data corruption or a hang of the first release.

First release
-------------

- An abort ends a fixed-length burst (INCR4/8/16) early with IDLE; a slave that cannot tolerate
  early burst termination is not supported.
- Verilator renames the port ``abort`` (a C library name) to ``__SYM__abort`` in its C++ model;
  the C++ harnesses use the renamed member, and the lint waiver for SYMRSVDWORD says why.
- ``m_hwdata`` carries the burst buffer's read register, which is not reset (a RAM output): it is
  unknown in a four-state simulation until the buffer is first written. It is data only; no
  control output depends on it (``make gls`` checks every control output known after reset).
- The request-to-grant assertion (A7) on the arbiter bench is undecided at NREQ 16 with
  BURST_MAX 16: abc pdr ran out of its 900 s at GATE_DIV 2 (L_RG 303) with and without the pair
  checker's lemmas, and at GATE_DIV 1 and 8 (L_RG 287 and 399) with them (``make
  formal-arb-extra``, which fails while they stay so). The exhaustive search of the reference
  model covers NREQ 1 to 5 only; at NREQ 16 the bound is checked in simulation (the unit tests
  reach it exactly) and proven at the corners listed in the arbiter's formal results.
- k-induction does not decide A7 at the defaults (Yices, depth 30); abc pdr proves it.
- The latency bounds at the top for NREQ 4 and 16, and the channel checkers at NREQ 16, are left
  out of the subsystem bench (they did not converge); they are proven on the arbiter and channel
  benches and at the top at NREQ 1 and 2, and checked in every top-level simulation.
- That a transfer with no abort eventually ends is not claimed formally: AHB-Lite lets a slave
  hold HREADY low for ever, and the owning channel then waits, as AHB-Lite requires; at most one
  ending per start is proven. The companion core ``zdma_ahb_timeout`` ends such a data phase with
  ERROR, and its system test shows the channel ending with BUS_ERROR.
- One branch of the AHB master (``if (resp_error)`` with HREADY high in the address state) is
  reached only by a slave that breaks the two-cycle ERROR response; it is counted as missed by
  ``make coverage`` (99.2% of branches), not excluded.
- The routed netlist is not simulated; ``make gls`` simulates the synthesized netlist of
  ``zdma_top`` at its defaults only, and Verilator there uses a replacement for the PDK's
  rising-edge flop table, which it evaluates wrongly (the reason is in ``tb/gls/rules.mk``).
- ``sva/zdma_pair_chk.sv`` fails slang's ``-Weverything`` when read with ``ZDMA_CHK_NO_LATENCY``
  (unused ``LAT_RG_U`` and ``lat_now``); ``make lint`` reads it without that macro, the way the
  tests do, and passes.
- ``make lint``'s format check (``verible-verilog-format --verify``) passes a file that Verible
  cannot parse, and covers ``rtl/``, ``sva/`` and ``tb/*.v`` only, not the test wrappers in
  ``tb/*/``. A syntax error in ``rtl/`` or ``sva/`` fails the Verilator and slang runs of lint
  instead; the test wrappers are parsed only by the test builds.
- The channel checker (``sva/zdma_chan_chk.sv``) assumes the two-cycle ERROR response: with a
  slave that answers ERROR for one cycle only, which breaks AHB-Lite, ``a_err_second_idle`` and
  ``a_err_ending`` fire (found by a probe bench of the scatter-gather fetcher). The channel's own
  rule for that case (:doc:`channel`, error table) is not checked by any bench.

Companion cores
---------------

- ``zdma_ahb_timeout``: a slave that holds HREADYOUT low with no data phase in progress is not
  timed out (the counter runs only in a data phase); TIMEOUT_CYC 65535 is linted but not in the
  formal bench.
- ``zdma_ahb_timeout``: a transfer accepted in the cycle in which the slave completes the
  abandoned data phase is refused with ERROR, as its page allows; this includes every transfer
  accepted in TO_ERR2 after a count completed in the slave's own first ERROR cycle. A master that
  keeps or retries its transfer loses that one attempt; one that retries without a limit against
  a slave that never completes is refused for as long as it retries.
- ``zdma_ahb_timeout``: the unused state codes 4 and 6 are unreachable from reset; in code 6 the
  state bits read as the block's own OKAY with zero wait, so a transfer accepted there (after an
  upset, say) would get OKAY without reaching the slave before the block goes to BLOCKED.
- ``zdma_ahb_timeout``: the system test's channels cancel their next transfer to IDLE after an
  ERROR, so forwarding from TO_ERR2 and BLK_ERR2 is tested in the unit tests and the formal bench,
  not in the system test.
- ``zdma_trace``: its ``pclken`` must be the same signal as its APB master's (behind
  ``zdma_apb_bridge``, the bridge's); with another, the slave takes a transfer zero or several
  times, and nothing in the core can see it.
- ``zdma_apb_bridge``: NAPB 16 is covered by the C++ tests only, not by the formal bench; the
  return of the unused APB state code to IDLE is unreachable from reset and so uncovered.
- ``zdma_cg_ctl``: ``gclk``, like ``clk``, has no port delay in the constraints (a clock timed as
  data against itself fails hold by construction); the sky130 clock-gate cell itself is not in
  the formal bench or the C++ tests, which use the wrapper's simulation model.
- ``zdma_cg_ctl``: ``rst_n`` reaches the clock gate's enable, so the controller relies on the
  reset being synchronous, both edges launched by a register on ``clk``, as its port table says
  (found by a probe). A reset that asserts asynchronously, as the output of an
  asynchronous-assert reset synchronizer does, or a timing exception on ``rst_n``, could land in
  the gate cell's setup and hold window and cut a ``gclk`` pulse short; no simulation or proof
  here models that window (the multiclock proofs let ``rst_n`` move at any step and show no
  glitch in the behavioural latch only).
- ``zdma_sg``: the restart-latency bound R and the prefetch bound E are checked in simulation
  only (``make test``); the formal bench proves the exact hand-off rule and the walk's
  abort-to-idle bound, not R. The formal bench runs at NREQ 2 with the channel at BURST_MAX 2 and 4
  and GATE_DIV 1 and 2 (8 for the abort-to-idle bound only); wider systems are covered by the
  system test (NREQ 4).
- ``zdma_sg``: after an abort or a write-back ERROR, the descriptor copied just before
  ``desc_addr`` may lack its STATUS word (its write-back is dropped with the queue), so
  ``completed`` counts STATUS words written, not copies done; there is no ownership bit, and a
  descriptor changed, or overwritten by a copy, while the walk runs may be read old, new or torn
  (a probe saw a torn one at BURST_MAX 1). Both are stated in :doc:`sg`.
- ``zdma_sg``: the unit tests at channel BURST_MAX 1 (``w32_b1_g8``) run without the channel
  checker, whose abort-to-idle premise takes the channel's own bursts as the longest tenure, while
  the fetcher's four-beat fetch is longer there.
- ``zdma_sg`` is not in ``make coverage``, ``make mutants`` or ``make gls``, which measure the
  first release.
