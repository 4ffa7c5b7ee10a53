// zdma_apb_bridge: AHB-Lite slave to APB4 master: one APB transfer to one of NAPB slaves for each
// mapped, aligned AHB transfer, a two-cycle ERROR and no APB access for any other.
// AHB states (bit 0 is the bridge's own HREADYOUT, bit 1 its own HRESP): H_APB 0, H_IDLE 1,
// H_ERR1 2, H_ERR2 3. APB states (bit 1 is PENABLE): A_IDLE 0, A_SETUP 1, A_ACCESS 2.
`include "zdma_defs.vh"
module zdma_apb_bridge #(
    parameter NAPB = 4,
    parameter [NAPB*32-1:0] APB_BASE = default_base(NAPB),
    parameter [NAPB*32-1:0] APB_SIZE = {NAPB{32'h0000_1000}}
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
    input  wire [            31:0] s_hwdata,
    input  wire                    s_hready,
    output wire                    s_hreadyout,
    output wire                    s_hresp,
    output wire [            31:0] s_hrdata,
    output wire [        NAPB-1:0] m_psel,
    output wire                    m_penable,
    output wire [`ZDMA_ADDR_W-1:0] m_paddr,
    output wire                    m_pwrite,
    output wire [            31:0] m_pwdata,
    output wire [             3:0] m_pstrb,
    output wire [             2:0] m_pprot,
    input  wire [     NAPB*32-1:0] m_prdata,
    input  wire [        NAPB-1:0] m_pready,
    input  wire [        NAPB-1:0] m_pslverr,
    input  wire                    pclken
);

  // The default map: slave i at 0x4000_0000 + i * 4 KB. A function of NAPB, so that every NAPB
  // has a default map of its own width.
  function [NAPB*32-1:0] default_base;
    input integer count;
    integer k;
    reg [31:0] region_base;
    begin
      default_base = {NAPB * 32{1'b0}};
      region_base  = 32'h4000_0000;
      for (k = 0; k < count; k = k + 1) begin
        default_base[32*k+:32] = region_base;
        region_base = region_base + 32'h0000_1000;
      end
    end
  endfunction

  // Parameter ranges: an illegal value instantiates a module that does not exist.
  genvar g;
  generate
    if (NAPB < 1 || NAPB > 16) begin : g_bad_napb
      zdma_apb_bridge_illegal_NAPB u_bad ();
    end
    for (g = 0; g < NAPB; g = g + 1) begin : g_size
      if (APB_SIZE[32*g+:32] < 32'd4) begin : g_bad_apb_size
        zdma_apb_bridge_illegal_APB_SIZE u_bad ();
      end
    end
  endgenerate

  localparam [2:0] HSIZE_8 = 3'b000;
  localparam [2:0] HSIZE_16 = 3'b001;

  localparam [1:0] H_APB = 2'd0;
  localparam [1:0] H_IDLE = 2'd1;
  localparam [1:0] H_ERR1 = 2'd2;
  localparam [1:0] H_ERR2 = 2'd3;
  localparam OWN_READY_BIT = 0;
  localparam OWN_RESP_BIT = 1;

  localparam [1:0] A_IDLE = 2'd0;
  localparam [1:0] A_SETUP = 2'd1;
  localparam [1:0] A_ACCESS = 2'd2;
  localparam PENABLE_BIT = 1;

  reg [1:0] ahb_state_reg;
  reg [1:0] ahb_state_next;
  reg [1:0] apb_state_reg;
  reg [1:0] apb_state_next;
  reg [NAPB-1:0] psel_reg;
  reg [NAPB-1:0] psel_next;
  reg [`ZDMA_ADDR_W-1:0] paddr_reg;
  reg [`ZDMA_ADDR_W-1:0] paddr_next;
  reg pwrite_reg;
  reg pwrite_next;
  reg [31:0] pwdata_reg;
  reg [31:0] pwdata_next;
  reg [3:0] pstrb_reg;
  reg [3:0] pstrb_next;
  reg [2:0] pprot_reg;
  reg [2:0] pprot_next;
  // The accepted transfer, for an APB access that starts after its address phase.
  reg [NAPB-1:0] hold_sel_reg;
  reg [`ZDMA_ADDR_W-1:0] hold_addr_reg;
  reg hold_write_reg;
  reg [3:0] hold_strb_reg;
  reg [2:0] hold_prot_reg;

  wire accept = s_hsel && s_hready &&
      ((s_htrans == `ZDMA_HTRANS_NONSEQ) || (s_htrans == `ZDMA_HTRANS_SEQ));

  // Region decode on 33 bits, so that a region ending at 2^32 does not wrap to 0.
  reg [NAPB-1:0] region_hit;
  integer i;
  always @* begin
    for (i = 0; i < NAPB; i = i + 1) begin
      region_hit[i] = ({1'b0, s_haddr} >= {1'b0, APB_BASE[32*i+:32]}) &&
          ({1'b0, s_haddr} < ({1'b0, APB_BASE[32*i+:32]} + {1'b0, APB_SIZE[32*i+:32]}));
    end
  end

  // Overlapping regions: the lowest index wins (the lowest set bit, kept alone).
  wire [NAPB-1:0] bus_sel = region_hit & (~region_hit + 1'b1);
  wire            mapped = (region_hit != {NAPB{1'b0}});

  reg             size_ok;
  reg  [     3:0] size_strb;
  always @* begin
    case (s_hsize)
      HSIZE_8: begin
        size_ok   = 1'b1;
        size_strb = 4'b0001 << s_haddr[1:0];
      end
      HSIZE_16: begin
        size_ok   = !s_haddr[0];
        size_strb = 4'b0011 << s_haddr[1:0];
      end
      `ZDMA_HSIZE_32: begin
        size_ok   = (s_haddr[1:0] == 2'b00);
        size_strb = 4'b1111;
      end
      // Wider than the 32-bit APB data: refused like a misaligned transfer.
      default: begin
        size_ok   = 1'b0;
        size_strb = 4'b0000;
      end
    endcase
  end

  wire                    decode_error = !mapped || !size_ok;
  wire [             3:0] bus_strb = s_hwrite ? size_strb : 4'b0000;
  // PPROT: privileged from HPROT[1], secure (AHB-Lite has no attribute), instruction from HPROT[0].
  wire [             2:0] bus_prot = {!s_hprot[0], 1'b0, s_hprot[1]};

  (* unused *)
  wire [             2:0] unused_hburst = s_hburst;
  (* unused *)
  wire [             1:0] unused_hprot = s_hprot[3:2];

  // A read can start its APB access in its own address phase; a write waits in A_IDLE for the
  // first data-phase cycle, as PWDATA must be valid in SETUP. Only one AHB transfer is
  // outstanding: the next is accepted no earlier than the cycle the last one completes.
  wire                    bus_read_ready = accept && !decode_error && !s_hwrite;
  wire                    in_h_apb = (ahb_state_reg == H_APB);
  wire                    waiting = in_h_apb && (apb_state_reg == A_IDLE);
  wire                    launch_ready = waiting || bus_read_ready;

  wire [        NAPB-1:0] launch_sel = waiting ? hold_sel_reg : bus_sel;
  wire [`ZDMA_ADDR_W-1:0] launch_addr = waiting ? hold_addr_reg : s_haddr;
  wire                    launch_write = waiting ? hold_write_reg : 1'b0;
  wire [             3:0] launch_strb = waiting ? hold_strb_reg : 4'b0000;
  wire [             2:0] launch_prot = waiting ? hold_prot_reg : bus_prot;

  // The selected slave's response, sampled only in ACCESS at an APB edge.
  wire                    pready_sel = ((m_pready & psel_reg) != {NAPB{1'b0}});
  wire                    pslverr_sel = ((m_pslverr & psel_reg) != {NAPB{1'b0}});
  wire                    in_access = (apb_state_reg == A_ACCESS);
  wire                    apb_done = pclken && in_access && pready_sel;

  always @* begin
    apb_state_next = apb_state_reg;
    if (pclken) begin
      case (apb_state_reg)
        A_IDLE: begin
          if (launch_ready) apb_state_next = A_SETUP;
        end
        A_SETUP: apb_state_next = A_ACCESS;
        A_ACCESS: begin
          if (pready_sel) apb_state_next = launch_ready ? A_SETUP : A_IDLE;
        end
        default: apb_state_next = A_IDLE;
      endcase
    end
  end

  // The address and control registers hold after a transfer, so the bus does not toggle while
  // idle; PWDATA changes only for a write, whose data stays on HWDATA through its data phase.
  wire launch = pclken && launch_ready && ((apb_state_reg == A_IDLE) || (in_access && pready_sel));
  always @* begin
    paddr_next  = paddr_reg;
    pwrite_next = pwrite_reg;
    pwdata_next = pwdata_reg;
    pstrb_next  = pstrb_reg;
    pprot_next  = pprot_reg;
    if (apb_state_next == A_IDLE) psel_next = {NAPB{1'b0}};
    else if (launch) psel_next = launch_sel;
    else psel_next = psel_reg;
    if (launch) begin
      paddr_next  = launch_addr;
      pwrite_next = launch_write;
      pstrb_next  = launch_strb;
      pprot_next  = launch_prot;
      if (launch_write) pwdata_next = s_hwdata;
    end
  end

  // An APB error ends in the bridge's second ERROR cycle; a decode error takes both.
  always @* begin
    if (accept) ahb_state_next = decode_error ? H_ERR1 : H_APB;
    else begin
      case (ahb_state_reg)
        H_APB: begin
          if (apb_done) ahb_state_next = pslverr_sel ? H_ERR2 : H_IDLE;
          else ahb_state_next = H_APB;
        end
        H_ERR1:  ahb_state_next = H_ERR2;
        default: ahb_state_next = H_IDLE;
      endcase
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      ahb_state_reg <= H_IDLE;
      apb_state_reg <= A_IDLE;
      psel_reg      <= {NAPB{1'b0}};
      paddr_reg     <= {`ZDMA_ADDR_W{1'b0}};
      pwrite_reg    <= 1'b0;
      pwdata_reg    <= 32'd0;
      pstrb_reg     <= 4'd0;
      pprot_reg     <= 3'd0;
    end else begin
      ahb_state_reg <= ahb_state_next;
      apb_state_reg <= apb_state_next;
      psel_reg      <= psel_next;
      paddr_reg     <= paddr_next;
      pwrite_reg    <= pwrite_next;
      pwdata_reg    <= pwdata_next;
      pstrb_reg     <= pstrb_next;
      pprot_reg     <= pprot_next;
    end
  end

  // Loaded at every accepted transfer and read only while that transfer waits, so no reset.
  always @(posedge clk) begin
    if (accept) begin
      hold_sel_reg   <= bus_sel;
      hold_addr_reg  <= s_haddr;
      hold_write_reg <= s_hwrite;
      hold_strb_reg  <= bus_strb;
      hold_prot_reg  <= bus_prot;
    end
  end

  // The AHB response: the bridge's own bits, or the slave's answer in the cycle it completes.
  wire           apb_ok = in_h_apb && apb_done && !pslverr_sel;
  wire           apb_err = in_h_apb && apb_done && pslverr_sel;
  reg     [31:0] prdata_sel;
  integer        j;
  always @* begin
    prdata_sel = 32'd0;
    for (j = 0; j < NAPB; j = j + 1) begin
      prdata_sel = prdata_sel | (m_prdata[32*j+:32] & {32{psel_reg[j]}});
    end
  end

  assign s_hreadyout = ahb_state_reg[OWN_READY_BIT] || apb_ok;
  assign s_hresp     = ahb_state_reg[OWN_RESP_BIT] || apb_err;
  assign s_hrdata    = prdata_sel;

  assign m_psel      = psel_reg;
  assign m_penable   = apb_state_reg[PENABLE_BIT];
  assign m_paddr     = paddr_reg;
  assign m_pwrite    = pwrite_reg;
  assign m_pwdata    = pwdata_reg;
  assign m_pstrb     = pstrb_reg;
  assign m_pprot     = pprot_reg;

endmodule
