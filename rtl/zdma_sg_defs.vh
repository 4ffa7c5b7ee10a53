// zdma_sg shared definitions: descriptor layout, walk status codes and walk states.
`ifndef ZDMA_SG_DEFS_VH
`define ZDMA_SG_DEFS_VH

`include "zdma_defs.vh"

// A descriptor is 32 bytes, aligned to its size.
`define ZDMA_SG_DESC_BYTES 32
`define ZDMA_SG_ALIGN_BITS 5
`define ZDMA_SG_OFS_SRC 32'h00
`define ZDMA_SG_OFS_DST 32'h04
`define ZDMA_SG_OFS_CTRL 32'h08
`define ZDMA_SG_OFS_NEXT 32'h0c
`define ZDMA_SG_OFS_STATUS 32'h10
`define ZDMA_SG_COUNT_W 16
`define ZDMA_SG_CTRL_LAST 16
`define ZDMA_SG_CTRL_IRQ 17

// Walk status: codes 0 to 6 are the channel's, zero-extended; 7 to 9 are the fetcher's.
`define ZDMA_SG_STATUS_W 4
`define ZDMA_SG_ST_NONE 4'd0
`define ZDMA_SG_ST_OK 4'd1
`define ZDMA_SG_ST_ZERO 4'd2
`define ZDMA_SG_ST_ABORTED 4'd3
`define ZDMA_SG_ST_MISALIGNED 4'd4
`define ZDMA_SG_ST_RANGE 4'd5
`define ZDMA_SG_ST_BUS_ERROR 4'd6
`define ZDMA_SG_ST_FETCH_ERROR 4'd7
`define ZDMA_SG_ST_WB_ERROR 4'd8
`define ZDMA_SG_ST_DESC_MISALIGNED 4'd9

// Walk states, fixed for the state pin, the checker and the models.
`define ZDMA_SG_STATE_W 3
`define ZDMA_SG_S_IDLE 3'd0
`define ZDMA_SG_S_CHECK 3'd1
`define ZDMA_SG_S_FETCH 3'd2
`define ZDMA_SG_S_START 3'd3
`define ZDMA_SG_S_COPY 3'd4
`define ZDMA_SG_S_WAIT 3'd5
`define ZDMA_SG_S_LAST 3'd6
`define ZDMA_SG_S_STOP 3'd7

`endif
