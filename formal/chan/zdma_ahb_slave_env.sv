// Formal environment of the channel and top benches: reset in step 0 and the AHB-Lite slave
// rules on the master port, each assumption named for its rule. HRDATA stays a free input.
module zdma_ahb_slave_env (
    input logic       clk,
    input logic       rst_n,
    input logic [1:0] m_htrans,
    input logic       m_hready,
    input logic       m_hresp
);

  localparam logic RESP_ERROR = 1'b1;

  // Formal-only step marker: its initial value defines step 0 of every trace.
  logic init_step_reg = 1'b1;
  always_ff @(posedge clk) init_step_reg <= 1'b0;

  // Reset in step 0; afterwards rst_n is free, so a reset in operation is part of the proof.
  always_comb if (init_step_reg) f1_reset_step0 : assume (!rst_n);

  // A data phase runs from an accepted NONSEQ or SEQ until HREADY is high.
  logic data_phase_reg;
  logic err_first_prev_reg;
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      data_phase_reg     <= 1'b0;
      err_first_prev_reg <= 1'b0;
    end else begin
      if (m_hready) data_phase_reg <= m_htrans[1];
      err_first_prev_reg <= (m_hresp == RESP_ERROR) && !m_hready;
    end
  end

  // AHB-Lite: with no data phase (no transfer, or IDLE) the slave answers zero-wait OKAY.
  s1_idle_okay :
  assume property (@(posedge clk) disable iff (!rst_n)
    data_phase_reg || (m_hready && (m_hresp != RESP_ERROR)));

  // AHB-Lite: ERROR is a two-cycle response, HREADY low in the first cycle and high in the
  // second; OKAY otherwise, with any HREADY.
  s2_error_second :
  assume property (@(posedge clk) disable iff (!rst_n)
    !err_first_prev_reg || ((m_hresp == RESP_ERROR) && m_hready));
  s2_error_first_before :
  assume property (@(posedge clk) disable iff (!rst_n)
    !((m_hresp == RESP_ERROR) && m_hready) || err_first_prev_reg);

endmodule
