// zdma_plan_cov_mst: cover points of the verification plan ("Cover points") in zdma_ahb_master.
// Each is a clocked cover of one expression, history in helper registers; make coverage reads
// their counts from the merged coverage and needs every one.
`include "zdma_defs.vh"

// AHB master: each burst type, burst done, ERROR on the first beat, an abort on the last beat of
// INCR16 (its address phase on the bus).
module zdma_plan_cov_mst #(
    parameter int BURST_MAX = 16,
    parameter int IDX_W     = 4
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic [`ZDMA_MST_STATE_W-1:0] mst_state,
    input logic [                  1:0] htrans,
    input logic [                  2:0] hburst,
    input logic                         hready,
    input logic [            IDX_W-1:0] addr_beat,
    input logic [            IDX_W-1:0] data_beat,
    input logic                         resp_error,
    input logic                         abort,
    input logic                         burst_end
);

  // Address-phase state of zdma_ahb_master.
  localparam logic [`ZDMA_MST_STATE_W-1:0] MST_ADDR = 3'd1;
  localparam logic [IDX_W-1:0] BEAT_LAST = IDX_W'(BURST_MAX - 1);

  wire first_addr = rst_n && (mst_state == MST_ADDR) && (htrans == `ZDMA_HTRANS_NONSEQ) && hready;

  c_plan_burst_single :
  cover property (@(posedge clk) first_addr && (hburst == `ZDMA_HBURST_SINGLE));
  c_plan_burst_incr :
  cover property (@(posedge clk) first_addr && (hburst == `ZDMA_HBURST_INCR));
  c_plan_burst_incr4 :
  cover property (@(posedge clk) first_addr && (hburst == `ZDMA_HBURST_INCR4));
  c_plan_burst_incr8 :
  cover property (@(posedge clk) first_addr && (hburst == `ZDMA_HBURST_INCR8));
  c_plan_burst_incr16 :
  cover property (@(posedge clk) first_addr && (hburst == `ZDMA_HBURST_INCR16));
  c_plan_burst_done :
  cover property (@(posedge clk) rst_n && burst_end);
  c_plan_error_first_beat :
  cover property (@(posedge clk) rst_n && resp_error && (data_beat == '0));
  c_plan_abort_last_beat_incr16 :
  cover property (@(posedge clk) rst_n && abort && (mst_state == MST_ADDR) &&
    (hburst == `ZDMA_HBURST_INCR16) && (BURST_MAX == 16) && (addr_beat == BEAT_LAST));

endmodule

bind zdma_ahb_master zdma_plan_cov_mst #(
    .BURST_MAX(BURST_MAX),
    .IDX_W    (IDX_W)
) u_plan_cov_mst (
    .clk       (clk),
    .rst_n     (rst_n),
    .mst_state (mst_state),
    .htrans    (m_htrans),
    .hburst    (m_hburst),
    .hready    (m_hready),
    .addr_beat (addr_beat_reg),
    .data_beat (data_beat_reg),
    .resp_error(resp_error),
    .abort     (abort),
    .burst_end (burst_end)
);
