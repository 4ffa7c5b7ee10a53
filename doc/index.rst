zugzwang-dma specification
==========================

zugzwang-dma is a DMA subsystem for the I/O controller chips of PLC racks: three Verilog-2005 cores
and the subsystem top that joins them. It runs at 50 MHz on sky130hd, with one clock ``clk`` and one
synchronous active-low reset ``rst_n``; every port is synchronous to ``clk``.

.. toctree::
   :maxdepth: 2

   interfaces
   handshake
   channel
   hang_monitor
   latency
   verification
   results_formal_eqy
   results_formal_arb
   results_formal_hang
   results_formal_chan
   results_formal_top
   results_flow
   results_coverage
   results_gls
   results_mutants
   ahb_timeout
   results_formal_ahb_timeout
   apb_bridge
   results_formal_apb_bridge
   cg_ctl
   results_formal_cg_ctl
   trace
   results_formal_trace
   sg
   results_formal_sg
   known_issues
