// zdma_hang_mon_fv: formal bench top of the hang monitor. Every input is free; the only
// assumption is reset in step 0. The bound checker carries the assertions and covers.
module zdma_hang_mon_fv #(
    parameter NREQ     = 4,
    parameter STATE_W  = 46,
    parameter HANG_CYC = 64
) (
    input wire               clk,
    input wire               rst_n,
    input wire [   NREQ-1:0] waiting,
    input wire               arb_idle,
    input wire [   NREQ-1:0] pending,
    input wire [STATE_W-1:0] state_in,
    input wire               hang_clear
);
  wire               hang;
  wire [STATE_W-1:0] frozen_state;

  zdma_hang_mon #(
      .NREQ    (NREQ),
      .STATE_W (STATE_W),
      .HANG_CYC(HANG_CYC)
  ) u_zdma_hang_mon (
      .clk         (clk),
      .rst_n       (rst_n),
      .waiting     (waiting),
      .arb_idle    (arb_idle),
      .pending     (pending),
      .state_in    (state_in),
      .hang_clear  (hang_clear),
      .hang        (hang),
      .frozen_state(frozen_state)
  );

  // Reset in step 0; afterwards rst_n is free, so a reset in operation is part of the proof.
  reg init_reg = 1'b1;
  always @(posedge clk) init_reg <= 1'b0;
  always @(*) if (init_reg) assume (!rst_n);
endmodule
