// The pair zdma_req_hs + zdma_arb at NREQ 1, GATE_DIV 2 behind the ports of the documents' module,
// tied as doc/handshake.rst section "Reduction to the documents' module" says; compared by eqy.
`include "zdma_defs.vh"
module zdma_hs2_equiv (
    input  wire clk,
    input  wire rst,
    input  wire start,
    input  wire abort,
    input  wire dma_en,
    input  wire cg_en,
    output wire gnt,
    output wire stuck
);

  localparam NREQ = 1;
  localparam GATE_DIV = 2;

  wire                         rst_n = !rst;
  // The documents' channel side: a request when started and enabled, a burst that ends at once.
  wire                         need = start && dma_en;
  wire                         burst_end = 1'b1;
  wire                         req;
  wire                         cancel;
  wire                         own;
  wire                         grant_take;
  wire                         taken;
  wire [ `ZDMA_HS_STATE_W-1:0] hs_state;
  wire                         step_en;
  wire [`ZDMA_ARB_STATE_W-1:0] arb_state;
  wire [      `ZDMA_IDX_W-1:0] winner;
  wire [      `ZDMA_IDX_W-1:0] pointer;
  wire                         pending;

  zdma_req_hs u_req_hs (
      .clk       (clk),
      .rst_n     (rst_n),
      .need      (need),
      .abort     (abort),
      .burst_end (burst_end),
      .gnt       (gnt),
      .taken     (taken),
      .req       (req),
      .cancel    (cancel),
      .own       (own),
      .grant_take(grant_take),
      .hs_state  (hs_state)
  );

  zdma_arb #(
      .NREQ    (NREQ),
      .GATE_DIV(GATE_DIV)
  ) u_arb (
      .clk      (clk),
      .rst_n    (rst_n),
      .cg_en    (cg_en),
      .req      (req),
      .cancel   (cancel),
      .own      (own),
      .gnt      (gnt),
      .taken    (taken),
      .step_en  (step_en),
      .arb_state(arb_state),
      .winner   (winner),
      .pointer  (pointer),
      .pending  (pending)
  );

  // Status outputs of the pair that the documents' module does not have.
  wire unused_status = &{grant_take, step_en, arb_state, winner, pointer};

  // The checker's stuck at NREQ 1: waiting, nothing pending, not sampled.
  assign stuck = (hs_state == `ZDMA_HS_WAIT) && !pending && !taken;

endmodule
