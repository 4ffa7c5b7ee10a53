// zdma_ahb_master: address and data phases of one AHB-Lite burst per tenure, read into or
// written from the burst buffer, with the abort and two-cycle ERROR endings.
// States: IDLE 0, ADDR 1 (an address phase on the bus), LAST 2 (only the last data phase left),
// ERR 3 (second cycle of an ERROR response), HANDBACK 4 (a grant handed back with no beat).
`include "zdma_defs.vh"
module zdma_ahb_master #(
    parameter HDATA_W   = 32,
    parameter BURST_MAX = 16,
    // Widths of a beat count (1 to BURST_MAX) and of a beat index (0 to BURST_MAX-1).
    parameter BEAT_W    = $clog2(BURST_MAX + 1),
    parameter IDX_W     = (BURST_MAX > 1) ? $clog2(BURST_MAX) : 1
) (
    input  wire                         clk,
    input  wire                         rst_n,
    input  wire                         grant_take,
    input  wire                         abort,
    input  wire                         cmd_write,
    input  wire [     `ZDMA_ADDR_W-1:0] cmd_addr,
    input  wire [           BEAT_W-1:0] cmd_beats,
    input  wire [                  2:0] cmd_hburst,
    output reg                          burst_end,
    output wire                         bus_error,
    output wire [     `ZDMA_ADDR_W-1:0] m_haddr,
    output wire [                  1:0] m_htrans,
    output wire [                  2:0] m_hburst,
    output wire [                  2:0] m_hsize,
    output wire                         m_hwrite,
    output wire [                  3:0] m_hprot,
    output wire [          HDATA_W-1:0] m_hwdata,
    input  wire [          HDATA_W-1:0] m_hrdata,
    input  wire                         m_hready,
    input  wire                         m_hresp,
    output wire                         buf_wr_en,
    output wire [            IDX_W-1:0] buf_wr_addr,
    output wire [          HDATA_W-1:0] buf_wr_data,
    output wire                         buf_rd_en,
    output wire [            IDX_W-1:0] buf_rd_addr,
    input  wire [          HDATA_W-1:0] buf_rd_data,
    output wire [`ZDMA_MST_STATE_W-1:0] mst_state
);

  localparam [`ZDMA_MST_STATE_W-1:0] MST_IDLE = 3'd0;
  localparam [`ZDMA_MST_STATE_W-1:0] MST_ADDR = 3'd1;
  localparam [`ZDMA_MST_STATE_W-1:0] MST_LAST = 3'd2;
  localparam [`ZDMA_MST_STATE_W-1:0] MST_ERR = 3'd3;
  localparam [`ZDMA_MST_STATE_W-1:0] MST_HANDBACK = 3'd4;

  localparam integer WB_INT = HDATA_W / 8;
  localparam [`ZDMA_ADDR_W-1:0] WB = WB_INT[`ZDMA_ADDR_W-1:0];
  localparam [BEAT_W-1:0] BEAT_ONE = 1;
  localparam [IDX_W-1:0] IDX_ONE = 1;

  reg  [`ZDMA_MST_STATE_W-1:0] state_reg;
  reg  [`ZDMA_MST_STATE_W-1:0] state_next;
  reg  [                  1:0] htrans_reg;
  reg  [                  1:0] htrans_next;
  reg  [     `ZDMA_ADDR_W-1:0] haddr_reg;
  reg  [     `ZDMA_ADDR_W-1:0] haddr_next;
  reg  [                  2:0] hburst_reg;
  reg  [                  2:0] hburst_next;
  reg                          hwrite_reg;
  reg                          hwrite_next;
  // Beat index of the address phase on the bus, beats still to issue after it, and the beat
  // index of the data phase in progress.
  reg  [            IDX_W-1:0] addr_beat_reg;
  reg  [            IDX_W-1:0] addr_beat_next;
  reg  [           BEAT_W-1:0] beats_left_reg;
  reg  [           BEAT_W-1:0] beats_left_next;
  reg  [            IDX_W-1:0] data_beat_reg;
  reg  [            IDX_W-1:0] data_beat_next;
  reg                          data_active_reg;
  reg                          data_active_next;
  reg                          error_reg;
  reg                          error_next;

  wire                         resp_error = data_active_reg && (m_hresp == `ZDMA_HRESP_ERROR);
  wire                         more_beats = (beats_left_reg != {BEAT_W{1'b0}});

  always @* begin
    state_next       = state_reg;
    htrans_next      = htrans_reg;
    haddr_next       = haddr_reg;
    hburst_next      = hburst_reg;
    hwrite_next      = hwrite_reg;
    addr_beat_next   = addr_beat_reg;
    beats_left_next  = beats_left_reg;
    data_beat_next   = data_beat_reg;
    data_active_next = data_active_reg;
    error_next       = error_reg;
    burst_end        = 1'b0;

    case (state_reg)
      MST_IDLE: begin
        // The grant cycle loads beat 0, so the first cycle of ownership drives NONSEQ.
        if (grant_take) begin
          error_next       = 1'b0;
          data_active_next = 1'b0;
          if (abort) begin
            state_next = MST_HANDBACK;
          end else begin
            state_next      = MST_ADDR;
            htrans_next     = `ZDMA_HTRANS_NONSEQ;
            haddr_next      = cmd_addr;
            hburst_next     = cmd_hburst;
            hwrite_next     = cmd_write;
            addr_beat_next  = {IDX_W{1'b0}};
            beats_left_next = cmd_beats - BEAT_ONE;
          end
        end
      end
      MST_ADDR: begin
        if (m_hready) begin
          // The address phase is accepted: its data phase follows. An abort or an ERROR stops
          // further beats, but a beat the slave has sampled always completes.
          data_active_next = 1'b1;
          data_beat_next   = addr_beat_reg;
          if (resp_error) error_next = 1'b1;
          if (more_beats && !abort && !resp_error) begin
            htrans_next     = `ZDMA_HTRANS_SEQ;
            haddr_next      = haddr_reg + WB;
            addr_beat_next  = addr_beat_reg + IDX_ONE;
            beats_left_next = beats_left_reg - BEAT_ONE;
          end else begin
            htrans_next = `ZDMA_HTRANS_IDLE;
            state_next  = MST_LAST;
          end
        end else if (resp_error) begin
          // First cycle of an ERROR response: the pending address phase is withdrawn.
          htrans_next = `ZDMA_HTRANS_IDLE;
          error_next  = 1'b1;
          state_next  = MST_ERR;
        end
      end
      MST_LAST: begin
        if (m_hready) begin
          burst_end        = 1'b1;
          data_active_next = 1'b0;
          state_next       = MST_IDLE;
        end else if (resp_error) begin
          error_next = 1'b1;
          state_next = MST_ERR;
        end
      end
      MST_ERR: begin
        if (m_hready) begin
          burst_end        = 1'b1;
          data_active_next = 1'b0;
          state_next       = MST_IDLE;
        end
      end
      MST_HANDBACK: begin
        burst_end  = 1'b1;
        state_next = MST_IDLE;
      end
      default: begin
        // An illegal state ends the tenure, so the bus is released rather than held forever.
        burst_end        = 1'b1;
        htrans_next      = `ZDMA_HTRANS_IDLE;
        data_active_next = 1'b0;
        state_next       = MST_IDLE;
      end
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg       <= MST_IDLE;
      htrans_reg      <= `ZDMA_HTRANS_IDLE;
      haddr_reg       <= {`ZDMA_ADDR_W{1'b0}};
      hburst_reg      <= `ZDMA_HBURST_SINGLE;
      hwrite_reg      <= 1'b0;
      addr_beat_reg   <= {IDX_W{1'b0}};
      beats_left_reg  <= {BEAT_W{1'b0}};
      data_beat_reg   <= {IDX_W{1'b0}};
      data_active_reg <= 1'b0;
      error_reg       <= 1'b0;
    end else begin
      state_reg       <= state_next;
      htrans_reg      <= htrans_next;
      haddr_reg       <= haddr_next;
      hburst_reg      <= hburst_next;
      hwrite_reg      <= hwrite_next;
      addr_beat_reg   <= addr_beat_next;
      beats_left_reg  <= beats_left_next;
      data_beat_reg   <= data_beat_next;
      data_active_reg <= data_active_next;
      error_reg       <= error_next;
    end
  end

  // The ERROR may be in its second cycle right now, or seen earlier in this tenure.
  assign bus_error = error_reg || resp_error;

  // Read data goes to the buffer when its data phase completes with OKAY.
  assign buf_wr_en   = data_active_reg && m_hready && !hwrite_reg &&
                       (m_hresp == `ZDMA_HRESP_OKAY) && (state_reg != MST_ERR);
  assign buf_wr_addr = data_beat_reg;
  assign buf_wr_data = m_hrdata;

  // Write data is read from the buffer as its address phase is accepted; the buffer's read
  // register then drives HWDATA through the data phase and holds it through wait states.
  assign buf_rd_en = (state_reg == MST_ADDR) && m_hready && hwrite_reg;
  assign buf_rd_addr = addr_beat_reg;
  assign m_hwdata = buf_rd_data;

  assign m_haddr = haddr_reg;
  assign m_htrans = htrans_reg;
  assign m_hburst = hburst_reg;
  assign m_hsize = (HDATA_W == 64) ? `ZDMA_HSIZE_64 : `ZDMA_HSIZE_32;
  assign m_hwrite = hwrite_reg;
  assign m_hprot = `ZDMA_HPROT_DATA;
  assign mst_state = state_reg;

endmodule
