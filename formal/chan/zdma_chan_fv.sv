// Formal bench of the channel: one zdma_chan behind the real zdma_arb at NREQ 1, as the channel
// is used alone. Pins, cg_en and the AHB slave are free inputs; the slave environment assumes
// the AHB-Lite slave rules and nothing else. The checkers carry the assertions and covers.
`include "zdma_defs.vh"
module zdma_chan_fv #(
    parameter int HDATA_W   = 32,
    parameter int BURST_MAX = 16,
    parameter int COUNT_W   = 16,
    parameter int GATE_DIV  = 2
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    cg_en,
    input logic [`ZDMA_ADDR_W-1:0] src_addr,
    input logic [`ZDMA_ADDR_W-1:0] dst_addr,
    input logic [     COUNT_W-1:0] word_count,
    input logic                    start,
    input logic                    abort,
    input logic [     HDATA_W-1:0] m_hrdata,
    input logic                    m_hready,
    input logic                    m_hresp
);

  logic                         done;
  logic                         error;
  logic [   `ZDMA_STATUS_W-1:0] status;
  logic                         busy;
  logic                         start_ignored;
  logic [     `ZDMA_ADDR_W-1:0] m_haddr;
  logic [                  1:0] m_htrans;
  logic [                  2:0] m_hburst;
  logic [                  2:0] m_hsize;
  logic                         m_hwrite;
  logic [                  3:0] m_hprot;
  logic [          HDATA_W-1:0] m_hwdata;
  logic                         arb_req;
  logic                         arb_cancel;
  logic                         arb_own;
  logic                         arb_gnt;
  logic                         arb_taken;
  logic [ `ZDMA_HS_STATE_W-1:0] hs_state;
  logic [`ZDMA_CTL_STATE_W-1:0] ctl_state;
  logic [`ZDMA_MST_STATE_W-1:0] mst_state;
  logic                         step_en;
  logic [`ZDMA_ARB_STATE_W-1:0] arb_state;
  logic [      `ZDMA_IDX_W-1:0] winner;
  logic [      `ZDMA_IDX_W-1:0] pointer;
  logic                         pending;

  zdma_chan #(
      .HDATA_W  (HDATA_W),
      .BURST_MAX(BURST_MAX),
      .COUNT_W  (COUNT_W)
  ) u_chan (
      .clk          (clk),
      .rst_n        (rst_n),
      .src_addr     (src_addr),
      .dst_addr     (dst_addr),
      .word_count   (word_count),
      .start        (start),
      .abort        (abort),
      .done         (done),
      .error        (error),
      .status       (status),
      .busy         (busy),
      .start_ignored(start_ignored),
      .m_haddr      (m_haddr),
      .m_htrans     (m_htrans),
      .m_hburst     (m_hburst),
      .m_hsize      (m_hsize),
      .m_hwrite     (m_hwrite),
      .m_hprot      (m_hprot),
      .m_hwdata     (m_hwdata),
      .m_hrdata     (m_hrdata),
      .m_hready     (m_hready),
      .m_hresp      (m_hresp),
      .arb_req      (arb_req),
      .arb_cancel   (arb_cancel),
      .arb_own      (arb_own),
      .arb_gnt      (arb_gnt),
      .arb_taken    (arb_taken),
      .hs_state     (hs_state),
      .ctl_state    (ctl_state),
      .mst_state    (mst_state)
  );

  zdma_arb #(
      .NREQ    (1),
      .GATE_DIV(GATE_DIV)
  ) u_arb (
      .clk      (clk),
      .rst_n    (rst_n),
      .cg_en    (cg_en),
      .req      (arb_req),
      .cancel   (arb_cancel),
      .own      (arb_own),
      .gnt      (arb_gnt),
      .taken    (arb_taken),
      .step_en  (step_en),
      .arb_state(arb_state),
      .winner   (winner),
      .pointer  (pointer),
      .pending  (pending)
  );

  // The channel checker, in the context of an NREQ 1 arbiter; the latency figures hold where
  // cg_en is high.
  zdma_chan_chk #(
      .HDATA_W  (HDATA_W),
      .BURST_MAX(BURST_MAX),
      .COUNT_W  (COUNT_W),
      .GATE_DIV (GATE_DIV),
      .NREQ     (1)
  ) u_chan_chk (
      .clk          (clk),
      .rst_n        (rst_n),
      .lat_en       (cg_en),
      .src_addr     (src_addr),
      .dst_addr     (dst_addr),
      .word_count   (word_count),
      .start        (start),
      .abort_pin    (abort),
      .done         (done),
      .error        (error),
      .status       (status),
      .busy         (busy),
      .start_ignored(start_ignored),
      .m_haddr      (m_haddr),
      .m_htrans     (m_htrans),
      .m_hburst     (m_hburst),
      .m_hsize      (m_hsize),
      .m_hwrite     (m_hwrite),
      .m_hprot      (m_hprot),
      .m_hwdata     (m_hwdata),
      .m_hready     (m_hready),
      .m_hresp      (m_hresp),
      .arb_req      (arb_req),
      .arb_cancel   (arb_cancel),
      .arb_own      (arb_own),
      .arb_gnt      (arb_gnt),
      .arb_taken    (arb_taken),
      .hs_state     (hs_state),
      .ctl_state    (ctl_state),
      .mst_state    (mst_state)
  );

  // The requester/arbiter pair checker: no stuck state, the pair invariants, the grant bound.
  zdma_pair_chk #(
      .NREQ     (1),
      .GATE_DIV (GATE_DIV),
      .BURST_MAX(BURST_MAX)
  ) u_pair_chk (
      .clk      (clk),
      .rst_n    (rst_n),
      .cg_en    (cg_en),
      .step_en  (step_en),
      .arb_state(arb_state),
      .hs_state (hs_state),
      .req      (arb_req),
      .cancel   (arb_cancel),
      .own      (arb_own),
      .gnt      (arb_gnt),
      .taken    (arb_taken),
      .pending  (pending)
  );

  zdma_ahb_slave_env u_slave_env (
      .clk     (clk),
      .rst_n   (rst_n),
      .m_htrans(m_htrans),
      .m_hready(m_hready),
      .m_hresp (m_hresp)
  );

  // An abort in a cycle when the arbiter's step enable is low, with the requester waiting.
  c_abort_step_low_wait :
  cover property (@(posedge clk) disable iff (!rst_n)
    !step_en && abort && busy && (hs_state == `ZDMA_HS_WAIT) && arb_cancel);

endmodule
