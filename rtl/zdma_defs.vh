// zugzwang-dma shared definitions: AHB-Lite encodings, status codes and agreed widths.
`ifndef ZDMA_DEFS_VH
`define ZDMA_DEFS_VH

`define ZDMA_HTRANS_IDLE 2'b00
`define ZDMA_HTRANS_NONSEQ 2'b10
`define ZDMA_HTRANS_SEQ 2'b11

`define ZDMA_HBURST_SINGLE 3'b000
`define ZDMA_HBURST_INCR 3'b001
`define ZDMA_HBURST_INCR4 3'b011
`define ZDMA_HBURST_INCR8 3'b101
`define ZDMA_HBURST_INCR16 3'b111

`define ZDMA_HSIZE_32 3'b010
`define ZDMA_HSIZE_64 3'b011

// Data access, privileged, not bufferable, not cacheable.
`define ZDMA_HPROT_DATA 4'b0011

`define ZDMA_HRESP_OKAY 1'b0
`define ZDMA_HRESP_ERROR 1'b1

`define ZDMA_ADDR_W 32
`define ZDMA_IDX_W 4
`define ZDMA_HS_STATE_W 2
`define ZDMA_CTL_STATE_W 3
`define ZDMA_MST_STATE_W 3
`define ZDMA_ARB_STATE_W 2
// The arbiter's divider phase, 0 to GATE_DIV-1 with GATE_DIV up to 8.
`define ZDMA_PHASE_W 3
`define ZDMA_STATUS_W 3
`define ZDMA_KB_BYTES 1024

`define ZDMA_ST_NONE 3'd0
`define ZDMA_ST_OK 3'd1
`define ZDMA_ST_ZERO 3'd2
`define ZDMA_ST_ABORTED 3'd3
`define ZDMA_ST_MISALIGNED 3'd4
`define ZDMA_ST_RANGE 3'd5
`define ZDMA_ST_BUS_ERROR 3'd6

// Requester and arbiter encodings, fixed for the frozen pins and the models.
`define ZDMA_HS_IDLE 2'd0
`define ZDMA_HS_REQ 2'd1
`define ZDMA_HS_WAIT 2'd2
`define ZDMA_HS_OWN 2'd3
`define ZDMA_ARB_IDLE 2'd0
`define ZDMA_ARB_SAMPLE 2'd1
`define ZDMA_ARB_GRANT 2'd2

`endif
