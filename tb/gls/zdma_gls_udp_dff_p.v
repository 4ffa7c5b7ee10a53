// The kit's rising-edge flop table as a module, for the 2-state Verilator build only: Verilator
// evaluates the kit's sequential tables with blocking updates, so a flop fed by another flop takes
// that flop's new value on the same edge. Defining the kit's guard macro makes its primitives file
// skip this one table; every other table and every cell model of the kit is used as it is.
`define SKY130_FD_SC_HD__UDP_DFF_P_V
`timescale 1ns / 1ps
module sky130_fd_sc_hd__udp_dff$P (
    output reg  Q,
    input  wire D,
    input  wire CLK
);
  always @(posedge CLK) Q <= D;
endmodule
