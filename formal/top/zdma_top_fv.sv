// Formal bench of the subsystem: zdma_top with every pin, cg_en and hang_clear free and the AHB
// slave keeping the AHB-Lite slave rules. The top checker and the requester/arbiter pair checker
// are bound to zdma_top by their own files.
`include "zdma_defs.vh"
module zdma_top_fv #(
    parameter int NREQ      = 2,
    parameter int GATE_DIV  = 2,
    parameter int HDATA_W   = 32,
    parameter int BURST_MAX = 16,
    parameter int COUNT_W   = 16
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         cg_en,
    input logic [NREQ*`ZDMA_ADDR_W-1:0] src_addr,
    input logic [NREQ*`ZDMA_ADDR_W-1:0] dst_addr,
    input logic [     NREQ*COUNT_W-1:0] word_count,
    input logic [             NREQ-1:0] start,
    input logic [             NREQ-1:0] abort,
    input logic [          HDATA_W-1:0] m_hrdata,
    input logic                         m_hready,
    input logic                         m_hresp,
    input logic                         hang_clear
);

  // Frozen pins: 8 state bits per channel and one pending bit per requester, then arbiter
  // state, winner, pointer, divider phase and step enable.
  localparam int FROZEN_W = 9 * NREQ + `ZDMA_ARB_STATE_W + 2 * `ZDMA_IDX_W + `ZDMA_PHASE_W + 1;

  logic [               NREQ-1:0] done;
  logic [               NREQ-1:0] error;
  logic [NREQ*`ZDMA_STATUS_W-1:0] status;
  logic [               NREQ-1:0] busy;
  logic [               NREQ-1:0] start_ignored;
  logic [       `ZDMA_ADDR_W-1:0] m_haddr;
  logic [                    1:0] m_htrans;
  logic [                    2:0] m_hburst;
  logic [                    2:0] m_hsize;
  logic                           m_hwrite;
  logic [                    3:0] m_hprot;
  logic [            HDATA_W-1:0] m_hwdata;
  logic [        `ZDMA_IDX_W-1:0] m_hmaster;
  logic                           hang;
  logic [           FROZEN_W-1:0] frozen_state;

  zdma_top #(
      .NREQ     (NREQ),
      .GATE_DIV (GATE_DIV),
      .HDATA_W  (HDATA_W),
      .BURST_MAX(BURST_MAX),
      .COUNT_W  (COUNT_W)
  ) u_top (
      .clk          (clk),
      .rst_n        (rst_n),
      .cg_en        (cg_en),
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
      .m_hmaster    (m_hmaster),
      .m_hrdata     (m_hrdata),
      .m_hready     (m_hready),
      .m_hresp      (m_hresp),
      .hang         (hang),
      .hang_clear   (hang_clear),
      .frozen_state (frozen_state)
  );

  zdma_ahb_slave_env u_slave_env (
      .clk     (clk),
      .rst_n   (rst_n),
      .m_htrans(m_htrans),
      .m_hready(m_hready),
      .m_hresp (m_hresp)
  );

endmodule
