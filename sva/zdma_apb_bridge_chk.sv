// zdma_apb_bridge_chk: bound checker of the AHB-Lite to APB4 bridge, written from its specification
// page. It follows each AHB transfer from the ports and checks the APB4 protocol, the AHB response,
// the one APB access of each transfer and the cycle formulas against it. The bind below reads the
// design registers ahb_state_reg and apb_state_reg by name. History lives in helper registers.
module zdma_apb_bridge_chk #(
    parameter NAPB = 4,
    parameter [NAPB*32-1:0] APB_BASE = {NAPB{32'h4000_0000}},
    parameter [NAPB*32-1:0] APB_SIZE = {NAPB{32'h0000_1000}}
) (
    input wire               clk,
    input wire               rst_n,
    input wire               s_hsel,
    input wire [       31:0] s_haddr,
    input wire [        1:0] s_htrans,
    input wire               s_hwrite,
    input wire [        2:0] s_hsize,
    // HPROT[3:2] (bufferable, cacheable) have no APB4 counterpart.
    input wire [        1:0] s_hprot,
    input wire [       31:0] s_hwdata,
    input wire               s_hready,
    input wire               s_hreadyout,
    input wire               s_hresp,
    input wire [       31:0] s_hrdata,
    input wire [   NAPB-1:0] m_psel,
    input wire               m_penable,
    input wire [       31:0] m_paddr,
    input wire               m_pwrite,
    input wire [       31:0] m_pwdata,
    input wire [        3:0] m_pstrb,
    input wire [        2:0] m_pprot,
    input wire [NAPB*32-1:0] m_prdata,
    input wire [   NAPB-1:0] m_pready,
    input wire [   NAPB-1:0] m_pslverr,
    input wire               pclken,
    // Design registers, by hierarchical reference in the bind.
    input wire [        1:0] ahb_state,
    input wire [        1:0] apb_state
);
  // The checker's view of the AHB data phase.
  localparam [1:0] PH_NONE = 2'd0;
  localparam [1:0] PH_APB = 2'd1;
  localparam [1:0] PH_ERR1 = 2'd2;
  localparam [1:0] PH_ERR2 = 2'd3;
  // State encodings of the specification page.
  localparam [1:0] H_APB = 2'd0;
  localparam [1:0] H_IDLE = 2'd1;
  localparam [1:0] H_ERR1 = 2'd2;
  localparam [1:0] H_ERR2 = 2'd3;
  localparam [1:0] A_IDLE = 2'd0;
  localparam [1:0] A_SETUP = 2'd1;
  localparam [1:0] A_ACCESS = 2'd2;
  localparam [1:0] A_ILLEGAL = 2'd3;
  localparam [1:0] HTRANS_IDLE = 2'b00;
  localparam [1:0] HTRANS_BUSY = 2'b01;
  localparam [2:0] HSIZE_BYTE = 3'd0;
  localparam [2:0] HSIZE_HALF = 3'd1;
  localparam [2:0] HSIZE_WORD = 3'd2;
  // Saturating counts of data-phase cycles and APB wait states; the formulas stop at WAITS_MAX.
  localparam [3:0] COUNT_FULL = 4'd15;
  localparam [3:0] WAITS_MAX = 4'd11;

  // ---- Decode of the bus, from the page's map and alignment table ----
  wire               accept = s_hsel && s_hready && s_htrans[1];
  reg     [NAPB-1:0] bus_sel;
  reg                bus_mapped;
  reg                bus_aligned;
  reg     [     3:0] bus_strb;
  integer            i;
  always @* begin
    bus_sel    = {NAPB{1'b0}};
    bus_mapped = 1'b0;
    for (i = 0; i < NAPB; i = i + 1) begin
      if (!bus_mapped && ({1'b0, s_haddr} >= {1'b0, APB_BASE[32*i+:32]}) &&
          ({1'b0, s_haddr} < {1'b0, APB_BASE[32*i+:32]} + {1'b0, APB_SIZE[32*i+:32]})) begin
        bus_sel[i] = 1'b1;
        bus_mapped = 1'b1;
      end
    end
  end
  always @* begin
    case (s_hsize)
      HSIZE_BYTE: begin
        bus_aligned = 1'b1;
        bus_strb    = 4'b0001 << s_haddr[1:0];
      end
      HSIZE_HALF: begin
        bus_aligned = !s_haddr[0];
        bus_strb    = 4'b0011 << s_haddr[1:0];
      end
      HSIZE_WORD: begin
        bus_aligned = s_haddr[1:0] == 2'b00;
        bus_strb    = 4'b1111;
      end
      default: begin
        bus_aligned = 1'b0;
        bus_strb    = 4'b0000;
      end
    endcase
  end
  wire           bus_refused = !bus_mapped || !bus_aligned;
  wire    [ 2:0] bus_prot = {!s_hprot[0], 1'b0, s_hprot[1]};

  // ---- APB side as seen on the pins ----
  wire           psel_any = m_psel != {NAPB{1'b0}};
  wire           apb_idle = !psel_any && !m_penable;
  wire           apb_setup = psel_any && !m_penable;
  wire           apb_access = psel_any && m_penable;
  wire           pready_sel = (m_pready & m_psel) != {NAPB{1'b0}};
  wire           pslverr_sel = (m_pslverr & m_psel) != {NAPB{1'b0}};
  reg     [31:0] prdata_sel;
  integer        j;
  always @* begin
    prdata_sel = 32'd0;
    for (j = 0; j < NAPB; j = j + 1) if (m_psel[j]) prdata_sel = prdata_sel | m_prdata[32*j+:32];
  end
  // An ACCESS that samples PREADY high at an APB edge ends the APB transfer.
  wire            apb_complete = apb_access && pclken && pready_sel;
  wire            apb_wait = apb_access && pclken && !pready_sel;

  // ---- Helper registers ----
  reg  [     1:0] phase_reg;
  // The transfer in data phase: its slave and the APB fields it must produce.
  reg  [NAPB-1:0] t_sel_reg;
  reg  [    31:0] t_addr_reg;
  reg             t_write_reg;
  reg  [     3:0] t_strb_reg;
  reg  [     2:0] t_prot_reg;
  // due: the transfer's SETUP must show in this cycle; started: it showed in an earlier cycle.
  reg             t_due_reg;
  reg             t_started_reg;
  // Data-phase cycle number (1 in the first), wait states so far, pclken high in every cycle since
  // the address phase.
  reg  [     3:0] dp_cycle_reg;
  reg  [     3:0] waits_reg;
  reg             k1_reg;
  // Mapped, aligned transfers accepted and APB SETUPs entered, modulo 16.
  reg  [     3:0] accepted_count_reg;
  reg  [     3:0] setup_count_reg;
  // The previous cycle's pins. rst_prev_reg is not reset: it records the reset itself.
  reg             rst_prev_reg;
  reg             pclken_prev_reg;
  reg  [NAPB-1:0] psel_prev_reg;
  reg             penable_prev_reg;
  reg  [    31:0] paddr_prev_reg;
  reg             pwrite_prev_reg;
  reg  [    31:0] pwdata_prev_reg;
  reg  [     3:0] pstrb_prev_reg;
  reg  [     2:0] pprot_prev_reg;
  reg             pready_sel_prev_reg;
  reg             hreadyout_prev_reg;
  reg             hresp_prev_reg;
  reg             complete_prev_reg;
  reg             b2b_read_prev_reg;
  // Checker only, an initial value: tells the power-up reset from a reset in operation for one
  // cover. No design register relies on an initial value.
  reg             past_valid_reg;
  initial past_valid_reg = 1'b0;

  wire setup_entry = apb_setup && !(psel_prev_reg != {NAPB{1'b0}} && !penable_prev_reg &&
      !pclken_prev_reg);
  wire in_apb = phase_reg == PH_APB;
  wire t_waiting = in_apb && !t_started_reg && !t_due_reg;

  always @(posedge clk) begin
    past_valid_reg <= 1'b1;
    rst_prev_reg   <= !rst_n;
    if (!rst_n) begin
      phase_reg          <= PH_NONE;
      t_due_reg          <= 1'b0;
      t_started_reg      <= 1'b0;
      accepted_count_reg <= 4'd0;
      setup_count_reg    <= 4'd0;
    end else begin
      if (setup_entry) setup_count_reg <= setup_count_reg + 1'b1;
      if (accept) begin
        phase_reg     <= bus_refused ? PH_ERR1 : PH_APB;
        // A read is ready in its address phase; a write from its first data-phase cycle.
        t_due_reg     <= !bus_refused && !s_hwrite && pclken;
        t_started_reg <= 1'b0;
        if (!bus_refused) accepted_count_reg <= accepted_count_reg + 1'b1;
      end else begin
        case (phase_reg)
          PH_APB: begin
            if (apb_complete) phase_reg <= pslverr_sel ? PH_ERR2 : PH_NONE;
            t_due_reg     <= t_waiting && pclken;
            t_started_reg <= t_started_reg || t_due_reg;
          end
          PH_ERR1: phase_reg <= PH_ERR2;
          default: phase_reg <= PH_NONE;
        endcase
      end
    end
  end

  // Transfer fields and counts, read only while a transfer is in data phase: no reset.
  always @(posedge clk) begin
    if (accept) begin
      t_sel_reg    <= bus_sel;
      t_addr_reg   <= s_haddr;
      t_write_reg  <= s_hwrite;
      t_strb_reg   <= s_hwrite ? bus_strb : 4'b0000;
      t_prot_reg   <= bus_prot;
      dp_cycle_reg <= 4'd1;
      waits_reg    <= 4'd0;
      k1_reg       <= pclken;
    end else begin
      if (dp_cycle_reg != COUNT_FULL) dp_cycle_reg <= dp_cycle_reg + 1'b1;
      if (apb_wait && waits_reg != COUNT_FULL) waits_reg <= waits_reg + 1'b1;
      k1_reg <= k1_reg && pclken;
    end
    pclken_prev_reg <= pclken;
    psel_prev_reg <= m_psel;
    penable_prev_reg <= m_penable;
    paddr_prev_reg <= m_paddr;
    pwrite_prev_reg <= m_pwrite;
    pwdata_prev_reg <= m_pwdata;
    pstrb_prev_reg <= m_pstrb;
    pprot_prev_reg <= m_pprot;
    pready_sel_prev_reg <= pready_sel;
    hreadyout_prev_reg <= s_hreadyout;
    hresp_prev_reg <= s_hresp;
    complete_prev_reg <= apb_complete;
    b2b_read_prev_reg   <= in_apb && apb_complete && !pslverr_sel && !t_write_reg && accept &&
        !bus_refused && !s_hwrite;
  end

  wire prev_setup = (psel_prev_reg != {NAPB{1'b0}}) && !penable_prev_reg;
  wire prev_access = (psel_prev_reg != {NAPB{1'b0}}) && penable_prev_reg;
  // Every APB field but PENABLE as in the previous cycle.
  wire fields_held = m_psel == psel_prev_reg && m_paddr == paddr_prev_reg &&
      m_pwrite == pwrite_prev_reg && m_pwdata == pwdata_prev_reg && m_pstrb == pstrb_prev_reg &&
      m_pprot == pprot_prev_reg;
  wire idle_fields_held = m_paddr == paddr_prev_reg && m_pwrite == pwrite_prev_reg &&
      m_pwdata == pwdata_prev_reg && m_pstrb == pstrb_prev_reg && m_pprot == pprot_prev_reg;
  wire apb_zero = !psel_any && !m_penable && m_paddr == 32'd0 && !m_pwrite && m_pwdata == 32'd0 &&
      m_pstrb == 4'd0 && m_pprot == 3'd0;
  wire setup_matches = m_psel == t_sel_reg && m_paddr == t_addr_reg && m_pwrite == t_write_reg &&
      m_pstrb == t_strb_reg && m_pprot == t_prot_reg &&
      (t_write_reg ? m_pwdata == s_hwdata : m_pwdata == pwdata_prev_reg);
  wire [1:0] ahb_state_expected = phase_reg == PH_APB ? H_APB : phase_reg == PH_ERR1 ? H_ERR1 :
      phase_reg == PH_ERR2 ? H_ERR2 : H_IDLE;
  wire [1:0] apb_state_seen = apb_access ? A_ACCESS : apb_setup ? A_SETUP : apb_idle ? A_IDLE :
      A_ILLEGAL;
  wire k1_now = k1_reg && pclken && waits_reg <= WAITS_MAX;
  wire [3:0] read_last = 4'd2 + waits_reg;
  wire [3:0] write_last = 4'd3 + waits_reg;

  // ---- APB4 protocol ----
  a_psel_onehot0 :
  assert property (@(posedge clk) disable iff (!rst_n) (m_psel & (m_psel - 1'b1)) == {NAPB{1'b0}});
  a_penable_with_psel :
  assert property (@(posedge clk) disable iff (!rst_n) !m_penable || psel_any);
  // SETUP lasts one APB edge and is followed by ACCESS with every field held.
  a_setup_to_access :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_prev_reg || !(prev_setup && pclken_prev_reg) || (apb_access && fields_held));
  // ACCESS only after SETUP or a waited ACCESS.
  a_access_after_setup :
  assert property (@(posedge clk) disable iff (!rst_n)
      !apb_access || (!rst_prev_reg && (prev_setup || prev_access)));
  a_access_wait_holds :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_prev_reg || !(prev_access && pclken_prev_reg && !pready_sel_prev_reg) ||
      (apb_access && fields_held));
  a_access_ends :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_prev_reg || !(prev_access && pclken_prev_reg && pready_sel_prev_reg) || !m_penable);
  // Every APB output changes only after an APB edge, or at a reset.
  a_stable_between_edges :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_prev_reg || pclken_prev_reg || (fields_held && m_penable == penable_prev_reg));
  a_idle_keeps_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_prev_reg || !apb_idle || idle_fields_held);
  a_pstrb_read_zero :
  assert property (@(posedge clk) disable iff (!rst_n) !psel_any || m_pwrite || m_pstrb == 4'd0);
  a_reset_values :
  assert property (@(posedge clk) disable iff (!rst_n) !rst_prev_reg || apb_zero);

  // ---- One APB access per mapped, aligned transfer, none for any other ----
  a_setup_on_time :
  assert property (@(posedge clk) disable iff (!rst_n) !t_due_reg || (apb_setup && setup_matches));
  a_setup_only_when_due :
  assert property (@(posedge clk) disable iff (!rst_n) !setup_entry || t_due_reg);
  a_no_early_setup :
  assert property (@(posedge clk) disable iff (!rst_n) !t_waiting || apb_idle);
  a_apb_idle_outside :
  assert property (@(posedge clk) disable iff (!rst_n) in_apb || apb_idle);
  a_complete_started :
  assert property (@(posedge clk) disable iff (!rst_n) !apb_complete || (in_apb && t_started_reg));
  a_count_match :
  assert property (@(posedge clk) disable iff (!rst_n)
      setup_count_reg + {3'd0, in_apb && !t_started_reg} == accepted_count_reg);

  // ---- AHB-Lite response ----
  a_resp_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      phase_reg != PH_NONE || (s_hreadyout && !s_hresp));
  a_resp_err1 :
  assert property (@(posedge clk) disable iff (!rst_n)
      phase_reg != PH_ERR1 || (!s_hreadyout && s_hresp));
  a_resp_err2 :
  assert property (@(posedge clk) disable iff (!rst_n)
      phase_reg != PH_ERR2 || (s_hreadyout && s_hresp));
  a_resp_apb_wait :
  assert property (@(posedge clk) disable iff (!rst_n)
      !in_apb || apb_complete || (!s_hreadyout && !s_hresp));
  a_resp_apb_okay :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(in_apb && apb_complete && !pslverr_sel) || (s_hreadyout && !s_hresp));
  a_resp_apb_error :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(in_apb && apb_complete && pslverr_sel) || (!s_hreadyout && s_hresp));
  a_hrdata_mux :
  assert property (@(posedge clk) disable iff (!rst_n) s_hrdata == prdata_sel);
  // ERROR is two cycles, HREADYOUT low then high.
  a_error_second_cycle :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_prev_reg || !(hresp_prev_reg && !hreadyout_prev_reg) || (s_hresp && s_hreadyout));
  a_error_first_cycle :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(s_hresp && s_hreadyout) || (!rst_prev_reg && hresp_prev_reg && !hreadyout_prev_reg));
  // The environment: HREADY equals HREADYOUT in the bridge's own data phase.
  a_hready_trusted :
  assert property (@(posedge clk) disable iff (!rst_n)
      phase_reg == PH_NONE || s_hready == s_hreadyout);

  // ---- State registers against the page's encodings ----
  a_ahb_state :
  assert property (@(posedge clk) disable iff (!rst_n) ahb_state == ahb_state_expected);
  a_apb_state :
  assert property (@(posedge clk) disable iff (!rst_n) apb_state == apb_state_seen);

  // ---- Cycle formulas at K = 1: read 2, write 3, plus one per wait state ----
  a_k1_read_complete :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(in_apb && !t_write_reg && k1_now && apb_complete) || dp_cycle_reg == read_last);
  // With pclken high since the address phase: a read's SETUP shows in its first data-phase cycle
  // and its ACCESS from the second, a write's one cycle later; each wait state adds one cycle.
  a_k1_read_progress :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(in_apb && !t_write_reg && k1_reg && waits_reg <= WAITS_MAX) ||
      (dp_cycle_reg == 4'd1 ? t_due_reg : apb_access && dp_cycle_reg == read_last));
  a_k1_write_complete :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(in_apb && t_write_reg && k1_now && apb_complete) || dp_cycle_reg == write_last);
  a_k1_write_progress :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(in_apb && t_write_reg && k1_reg && waits_reg <= WAITS_MAX) ||
      (dp_cycle_reg == 4'd1 ? t_waiting : dp_cycle_reg == 4'd2 ? t_due_reg :
       apb_access && dp_cycle_reg == write_last));

  // ---- Covers ----
  c_ahb_state_apb :
  cover property (@(posedge clk) disable iff (!rst_n) ahb_state == H_APB);
  c_ahb_state_idle :
  cover property (@(posedge clk) disable iff (!rst_n) ahb_state == H_IDLE);
  c_ahb_state_err1 :
  cover property (@(posedge clk) disable iff (!rst_n) ahb_state == H_ERR1);
  c_ahb_state_err2 :
  cover property (@(posedge clk) disable iff (!rst_n) ahb_state == H_ERR2);
  c_apb_state_idle :
  cover property (@(posedge clk) disable iff (!rst_n) apb_state == A_IDLE);
  c_apb_state_setup :
  cover property (@(posedge clk) disable iff (!rst_n) apb_state == A_SETUP);
  c_apb_state_access :
  cover property (@(posedge clk) disable iff (!rst_n) apb_state == A_ACCESS);
  // APB branches: SETUP straight from the bus, SETUP from the held transfer (a read waiting for
  // an APB edge, a write), SETUP held between edges, ACCESS waits, ACCESS to SETUP and to IDLE.
  c_setup_from_bus :
  cover property (@(posedge clk) disable iff (!rst_n)
      accept && !bus_refused && !s_hwrite && pclken && apb_idle);
  c_read_waits_for_edge :
  cover property (@(posedge clk) disable iff (!rst_n) t_due_reg && !t_write_reg && dp_cycle_reg > 4'd1);
  c_write_setup :
  cover property (@(posedge clk) disable iff (!rst_n) t_due_reg && t_write_reg);
  c_setup_between_edges :
  cover property (@(posedge clk) disable iff (!rst_n) apb_setup && !pclken);
  c_access_wait :
  cover property (@(posedge clk) disable iff (!rst_n) apb_wait);
  c_access_between_edges :
  cover property (@(posedge clk) disable iff (!rst_n) apb_access && !pclken);
  c_access_to_idle :
  cover property (@(posedge clk) disable iff (!rst_n) complete_prev_reg && apb_idle);
  c_access_to_setup :
  cover property (@(posedge clk) disable iff (!rst_n) complete_prev_reg && apb_setup);
  // Response kinds.
  c_okay_read :
  cover property (@(posedge clk) disable iff (!rst_n)
      in_apb && apb_complete && !pslverr_sel && !t_write_reg);
  c_okay_write :
  cover property (@(posedge clk) disable iff (!rst_n)
      in_apb && apb_complete && !pslverr_sel && t_write_reg);
  c_pslverr_read :
  cover property (@(posedge clk) disable iff (!rst_n)
      in_apb && apb_complete && pslverr_sel && !t_write_reg);
  c_pslverr_write :
  cover property (@(posedge clk) disable iff (!rst_n)
      in_apb && apb_complete && pslverr_sel && t_write_reg);
  c_unmapped :
  cover property (@(posedge clk) disable iff (!rst_n) accept && !bus_mapped);
  c_misaligned_half :
  cover property (@(posedge clk) disable iff (!rst_n)
      accept && bus_mapped && s_hsize == HSIZE_HALF && s_haddr[0]);
  c_misaligned_word :
  cover property (@(posedge clk) disable iff (!rst_n)
      accept && bus_mapped && s_hsize == HSIZE_WORD && s_haddr[1:0] != 2'b00);
  c_hsize_over_word :
  cover property (@(posedge clk) disable iff (!rst_n) accept && bus_mapped && s_hsize > HSIZE_WORD);
  c_htrans_idle :
  cover property (@(posedge clk) disable iff (!rst_n) s_hsel && s_hready && s_htrans == HTRANS_IDLE);
  c_htrans_busy :
  cover property (@(posedge clk) disable iff (!rst_n) s_hsel && s_hready && s_htrans == HTRANS_BUSY);
  c_accept_in_err2 :
  cover property (@(posedge clk) disable iff (!rst_n) phase_reg == PH_ERR2 && accept);
  c_refused_after_okay :
  cover property (@(posedge clk) disable iff (!rst_n)
      in_apb && apb_complete && !pslverr_sel && accept && bus_refused);
  // Back to back: the next read's SETUP follows the ACCESS that completes a read.
  c_b2b_reads :
  cover property (@(posedge clk) disable iff (!rst_n) b2b_read_prev_reg && apb_setup);
  c_b2b_writes :
  cover property (@(posedge clk) disable iff (!rst_n)
      in_apb && apb_complete && !pslverr_sel && t_write_reg && accept && !bus_refused && s_hwrite);
  c_k1_read :
  cover property (@(posedge clk) disable iff (!rst_n)
      in_apb && !t_write_reg && k1_now && apb_complete && waits_reg == 4'd0);
  c_k1_write :
  cover property (@(posedge clk) disable iff (!rst_n)
      in_apb && t_write_reg && k1_now && apb_complete && waits_reg == 4'd0);
  c_k1_read_waited :
  cover property (@(posedge clk) disable iff (!rst_n)
      in_apb && !t_write_reg && k1_now && apb_complete && waits_reg == 4'd2);
  c_reset_in_access :
  cover property (@(posedge clk) past_valid_reg && !rst_n && apb_access);
  genvar g;
  generate
    for (g = 0; g < NAPB; g = g + 1) begin : g_slave
      c_psel :
      cover property (@(posedge clk) disable iff (!rst_n) apb_setup && m_psel[g]);
    end
  endgenerate
endmodule

bind zdma_apb_bridge zdma_apb_bridge_chk #(
    .NAPB    (NAPB),
    .APB_BASE(APB_BASE),
    .APB_SIZE(APB_SIZE)
) u_zdma_apb_bridge_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .s_hsel     (s_hsel),
    .s_haddr    (s_haddr),
    .s_htrans   (s_htrans),
    .s_hwrite   (s_hwrite),
    .s_hsize    (s_hsize),
    .s_hprot    (s_hprot[1:0]),
    .s_hwdata   (s_hwdata),
    .s_hready   (s_hready),
    .s_hreadyout(s_hreadyout),
    .s_hresp    (s_hresp),
    .s_hrdata   (s_hrdata),
    .m_psel     (m_psel),
    .m_penable  (m_penable),
    .m_paddr    (m_paddr),
    .m_pwrite   (m_pwrite),
    .m_pwdata   (m_pwdata),
    .m_pstrb    (m_pstrb),
    .m_pprot    (m_pprot),
    .m_prdata   (m_prdata),
    .m_pready   (m_pready),
    .m_pslverr  (m_pslverr),
    .pclken     (pclken),
    .ahb_state  (ahb_state_reg),
    .apb_state  (apb_state_reg)
);
