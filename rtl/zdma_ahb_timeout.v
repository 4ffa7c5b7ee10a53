// zdma_ahb_timeout: transparent AHB-Lite stage in front of one slave that ends a data phase held
// in wait states for TIMEOUT_CYC cycles with its own ERROR, then blocks the slave until it ends.
// States (bit 1 is the block's own HREADYOUT, bit 0 its own HRESP): PASS 0, TO_ERR1 1,
// TO_ERR2 3, BLOCKED 2, BLK_ERR1 5, BLK_ERR2 7.
`include "zdma_defs.vh"
module zdma_ahb_timeout #(
    parameter HDATA_W     = 32,
    parameter TIMEOUT_CYC = 256
) (
    input  wire                    clk,
    input  wire                    rst_n,
    input  wire                    s_hsel,
    input  wire [`ZDMA_ADDR_W-1:0] s_haddr,
    input  wire [             1:0] s_htrans,
    input  wire                    s_hwrite,
    input  wire [             2:0] s_hsize,
    input  wire [             2:0] s_hburst,
    input  wire [             3:0] s_hprot,
    input  wire [     HDATA_W-1:0] s_hwdata,
    input  wire [ `ZDMA_IDX_W-1:0] s_hmaster,
    input  wire                    s_hready,
    output wire                    s_hreadyout,
    output wire                    s_hresp,
    output wire [     HDATA_W-1:0] s_hrdata,
    output wire                    m_hsel,
    output wire [`ZDMA_ADDR_W-1:0] m_haddr,
    output wire [             1:0] m_htrans,
    output wire                    m_hwrite,
    output wire [             2:0] m_hsize,
    output wire [             2:0] m_hburst,
    output wire [             3:0] m_hprot,
    output wire [     HDATA_W-1:0] m_hwdata,
    output wire                    m_hready,
    input  wire                    m_hreadyout,
    input  wire                    m_hresp,
    input  wire [     HDATA_W-1:0] m_hrdata,
    output wire                    blocked,
    output wire                    timeout_flag,
    input  wire                    timeout_clear,
    output wire [             7:0] timeout_count,
    output wire [`ZDMA_ADDR_W-1:0] timeout_addr,
    output wire                    timeout_write,
    output wire [ `ZDMA_IDX_W-1:0] timeout_master
);

  // Parameter ranges: an illegal value instantiates a module that does not exist.
  generate
    if (HDATA_W != 32 && HDATA_W != 64) begin : g_bad_hdata_w
      zdma_ahb_timeout_illegal_HDATA_W u_bad ();
    end
    if (TIMEOUT_CYC < 2 || TIMEOUT_CYC > 65535) begin : g_bad_timeout_cyc
      zdma_ahb_timeout_illegal_TIMEOUT_CYC u_bad ();
    end
  endgenerate

  // The encoding puts the block's own response on two state bits, so that outside PASS the
  // bus-side response comes straight from the state register.
  localparam STATE_W = 3;
  localparam [STATE_W-1:0] ST_PASS = 3'd0;
  localparam [STATE_W-1:0] ST_TO_ERR1 = 3'd1;
  localparam [STATE_W-1:0] ST_TO_ERR2 = 3'd3;
  localparam [STATE_W-1:0] ST_BLOCKED = 3'd2;
  localparam [STATE_W-1:0] ST_BLK_ERR1 = 3'd5;
  localparam [STATE_W-1:0] ST_BLK_ERR2 = 3'd7;
  localparam OWN_READY_BIT = 1;
  localparam OWN_RESP_BIT = 0;

  // The wait counter runs from 0 to TIMEOUT_CYC-1; the wait cycle that finds it at the top is
  // the TIMEOUT_CYC-th one.
  localparam WAIT_W = $clog2(TIMEOUT_CYC);
  localparam integer WAIT_LAST_INT = TIMEOUT_CYC - 1;
  localparam [WAIT_W-1:0] WAIT_LAST = WAIT_LAST_INT[WAIT_W-1:0];
  localparam [7:0] COUNT_MAX = 8'd255;

  reg  [     STATE_W-1:0] state_reg;
  reg  [     STATE_W-1:0] state_next;
  reg                     pending_reg;
  reg                     pending_next;
  reg  [      WAIT_W-1:0] wait_reg;
  reg  [      WAIT_W-1:0] wait_next;
  reg                     blocked_reg;
  reg                     blocked_next;
  reg                     flag_reg;
  reg                     flag_next;
  reg  [             7:0] count_reg;
  reg  [             7:0] count_next;
  reg  [`ZDMA_ADDR_W-1:0] rec_addr_reg;
  reg  [`ZDMA_ADDR_W-1:0] rec_addr_next;
  reg                     rec_write_reg;
  reg                     rec_write_next;
  reg  [ `ZDMA_IDX_W-1:0] rec_master_reg;
  reg  [ `ZDMA_IDX_W-1:0] rec_master_next;
  reg  [`ZDMA_ADDR_W-1:0] cap_addr_reg;
  reg  [`ZDMA_ADDR_W-1:0] cap_addr_next;
  reg                     cap_write_reg;
  reg                     cap_write_next;
  reg  [ `ZDMA_IDX_W-1:0] cap_master_reg;
  reg  [ `ZDMA_IDX_W-1:0] cap_master_next;
  reg  [     HDATA_W-1:0] hold_wdata_reg;
  reg  [     HDATA_W-1:0] hold_wdata_next;

  wire                    in_pass = (state_reg == ST_PASS);
  wire                    accept = s_hsel && s_htrans[1] && s_hready;
  // The slave's own view of its data phase: it starts with an address phase it samples and ends
  // in a cycle with its HREADY input high.
  wire                    slave_addr_phase = m_hsel && m_htrans[1];
  wire                    slave_pending_next = m_hready ? slave_addr_phase : pending_reg;
  wire                    wait_cycle = in_pass && pending_reg && !m_hreadyout;
  wire                    limit_hit = wait_cycle && (wait_reg == WAIT_LAST);
  wire                    in_to_err2 = (state_reg == ST_TO_ERR2);
  wire                    in_blocked = (state_reg == ST_BLOCKED);
  wire                    in_blk_err2 = (state_reg == ST_BLK_ERR2);
  // The states whose own HREADYOUT is high, in which the bus can hand the block a transfer.
  wire                    in_ready_state = in_to_err2 || in_blocked || in_blk_err2;
  // The slave is open to the bus in PASS, and in a ready state once its abandoned data phase has
  // ended. It decodes only the state and pending registers, so the bus-to-slave paths keep one
  // 2:1 selection.
  wire                    slave_open = in_pass || (in_ready_state && !pending_reg);

  always @* begin
    state_next = state_reg;
    case (state_reg)
      // A limit reached in the first cycle of the slave's own ERROR goes straight to the second
      // cycle, so the bus never sees a three-cycle ERROR.
      ST_PASS: begin
        if (limit_hit) state_next = m_hresp ? ST_TO_ERR2 : ST_TO_ERR1;
      end
      ST_TO_ERR1: state_next = ST_TO_ERR2;
      ST_BLK_ERR1: state_next = ST_BLK_ERR2;
      // A transfer accepted while the slave is open has reached it, so its data phase runs in
      // PASS. One accepted while the slave is still pending, even in the cycle it completes the
      // abandoned data phase, never reached it and is answered by the block.
      ST_TO_ERR2, ST_BLOCKED, ST_BLK_ERR2: begin
        if (accept) state_next = pending_reg ? ST_BLK_ERR1 : ST_PASS;
        else if (!slave_pending_next) state_next = ST_PASS;
        else state_next = ST_BLOCKED;
      end
      // Unused codes: the slave's state is unknown, so wait for it as after a timeout.
      default: state_next = ST_BLOCKED;
    endcase

    pending_next = slave_pending_next;
    if (wait_cycle && !limit_hit) wait_next = wait_reg + 1'b1;
    else wait_next = {WAIT_W{1'b0}};
    blocked_next = (state_next != ST_PASS);

    flag_next = in_to_err2 || (flag_reg && !timeout_clear);
    if (in_to_err2 && count_reg != COUNT_MAX) count_next = count_reg + 1'b1;
    else count_next = count_reg;

    if (accept) begin
      rec_addr_next   = s_haddr;
      rec_write_next  = s_hwrite;
      rec_master_next = s_hmaster;
    end else begin
      rec_addr_next   = rec_addr_reg;
      rec_write_next  = rec_write_reg;
      rec_master_next = rec_master_reg;
    end
    if (in_to_err2) begin
      cap_addr_next   = rec_addr_reg;
      cap_write_next  = rec_write_reg;
      cap_master_next = rec_master_reg;
    end else begin
      cap_addr_next   = cap_addr_reg;
      cap_write_next  = cap_write_reg;
      cap_master_next = cap_master_reg;
    end
    // The abandoned data phase goes on at the slave after the master has moved on: an abandoned
    // write must still carry its own data, not the next transfer's.
    if (limit_hit) hold_wdata_next = s_hwdata;
    else hold_wdata_next = hold_wdata_reg;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg      <= ST_PASS;
      pending_reg    <= 1'b0;
      wait_reg       <= {WAIT_W{1'b0}};
      blocked_reg    <= 1'b0;
      flag_reg       <= 1'b0;
      count_reg      <= 8'd0;
      cap_addr_reg   <= {`ZDMA_ADDR_W{1'b0}};
      cap_write_reg  <= 1'b0;
      cap_master_reg <= {`ZDMA_IDX_W{1'b0}};
    end else begin
      state_reg      <= state_next;
      pending_reg    <= pending_next;
      wait_reg       <= wait_next;
      blocked_reg    <= blocked_next;
      flag_reg       <= flag_next;
      count_reg      <= count_next;
      cap_addr_reg   <= cap_addr_next;
      cap_write_reg  <= cap_write_next;
      cap_master_reg <= cap_master_next;
    end
  end

  // Data registers: each is loaded before it is read (a timeout needs an accepted transfer
  // first), so they need no reset.
  always @(posedge clk) begin
    rec_addr_reg   <= rec_addr_next;
    rec_write_reg  <= rec_write_next;
    rec_master_reg <= rec_master_next;
    hold_wdata_reg <= hold_wdata_next;
  end

  // Pass-through: HSEL, HTRANS and HREADY select on the slave being open, the response and write
  // data on PASS. Address and control go to the slave unchanged; with HSEL low and HTRANS IDLE
  // while it is closed it ignores them, and HREADY from its own HREADYOUT lets it finish the
  // abandoned data phase.
  assign m_hsel         = slave_open && s_hsel;
  assign m_haddr        = s_haddr;
  assign m_htrans       = slave_open ? s_htrans : `ZDMA_HTRANS_IDLE;
  assign m_hwrite       = s_hwrite;
  assign m_hsize        = s_hsize;
  assign m_hburst       = s_hburst;
  assign m_hprot        = s_hprot;
  assign m_hwdata       = in_pass ? s_hwdata : hold_wdata_reg;
  assign m_hready       = slave_open ? s_hready : m_hreadyout;
  assign s_hreadyout    = in_pass ? m_hreadyout : state_reg[OWN_READY_BIT];
  assign s_hresp        = in_pass ? m_hresp : state_reg[OWN_RESP_BIT];
  assign s_hrdata       = in_pass ? m_hrdata : {HDATA_W{1'b0}};

  assign blocked        = blocked_reg;
  assign timeout_flag   = flag_reg;
  assign timeout_count  = count_reg;
  assign timeout_addr   = cap_addr_reg;
  assign timeout_write  = cap_write_reg;
  assign timeout_master = cap_master_reg;

endmodule
