// Checker of zdma_ahb_timeout, written from its specification: a legal response on the bus
// side, the data-phase bound, the pass-through, the slave closed while it is pending outside PASS
// and open otherwise, forwarding and refusal, recovery, and the status pins. The state is read
// from the pins and the checker's own model of the slave's data phase; only the state
// cross-check and the state covers read the state register.
`include "zdma_defs.vh"
module zdma_ahb_timeout_chk #(
    parameter int HDATA_W = 32,
    parameter int TIMEOUT_CYC = 256,
    parameter int STATE_W = 3,
    parameter logic [STATE_W-1:0] ST_PASS = '0,
    parameter logic [STATE_W-1:0] ST_TO_ERR1 = '0,
    parameter logic [STATE_W-1:0] ST_TO_ERR2 = '0,
    parameter logic [STATE_W-1:0] ST_BLOCKED = '0,
    parameter logic [STATE_W-1:0] ST_BLK_ERR1 = '0,
    parameter logic [STATE_W-1:0] ST_BLK_ERR2 = '0
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    s_hsel,
    input logic [`ZDMA_ADDR_W-1:0] s_haddr,
    input logic [             1:0] s_htrans,
    input logic                    s_hwrite,
    input logic [             2:0] s_hsize,
    input logic [             2:0] s_hburst,
    input logic [             3:0] s_hprot,
    input logic [     HDATA_W-1:0] s_hwdata,
    input logic [ `ZDMA_IDX_W-1:0] s_hmaster,
    input logic                    s_hready,
    input logic                    s_hreadyout,
    input logic                    s_hresp,
    input logic [     HDATA_W-1:0] s_hrdata,
    input logic                    m_hsel,
    input logic [`ZDMA_ADDR_W-1:0] m_haddr,
    input logic [             1:0] m_htrans,
    input logic                    m_hwrite,
    input logic [             2:0] m_hsize,
    input logic [             2:0] m_hburst,
    input logic [             3:0] m_hprot,
    input logic [     HDATA_W-1:0] m_hwdata,
    input logic                    m_hready,
    input logic                    m_hreadyout,
    input logic                    m_hresp,
    input logic [     HDATA_W-1:0] m_hrdata,
    input logic                    blocked,
    input logic                    timeout_flag,
    input logic                    timeout_clear,
    input logic [             7:0] timeout_count,
    input logic [`ZDMA_ADDR_W-1:0] timeout_addr,
    input logic                    timeout_write,
    input logic [ `ZDMA_IDX_W-1:0] timeout_master,
    // The design's state register, by hierarchical reference in the bind below.
    input logic [     STATE_W-1:0] state
);
  localparam logic [1:0] TR_IDLE = `ZDMA_HTRANS_IDLE;
  localparam logic RESP_ERROR = `ZDMA_HRESP_ERROR;
  // The longest data phase: TIMEOUT_CYC wait cycles and the two cycles of the block's ERROR. The
  // wait count and the data-phase length share one width.
  localparam int LEN_W = $clog2(TIMEOUT_CYC + 3);
  localparam int LEN_LAST_INT = TIMEOUT_CYC + 1;
  localparam logic [LEN_W-1:0] LEN_LAST = LEN_LAST_INT[LEN_W-1:0];
  localparam logic [LEN_W-1:0] LEN_ONE = {{(LEN_W - 1) {1'b0}}, 1'b1};
  localparam logic [LEN_W-1:0] WAIT_FULL = TIMEOUT_CYC[LEN_W-1:0];
  localparam logic [LEN_W-1:0] WAIT_LAST = WAIT_FULL - 1'b1;
  localparam logic [7:0] COUNT_MAX = 8'd255;

  // A transfer accepted on the bus side and by the slave.
  wire bus_accept = s_hsel && s_htrans[1] && s_hready;
  wire slave_accept = m_hsel && m_htrans[1] && m_hready;
  wire bus_err_first = (s_hresp == RESP_ERROR) && !s_hreadyout;
  wire bus_err_second = (s_hresp == RESP_ERROR) && s_hreadyout;
  wire slave_err_first = (m_hresp == RESP_ERROR) && !m_hreadyout;
  wire slave_err_second = (m_hresp == RESP_ERROR) && m_hreadyout;

  logic rst_prev_reg;
  logic blocked_prev_reg;
  logic to_err1_prev_reg;
  logic blk_err1_prev_reg;
  logic refused_prev_reg;
  logic forwarded_prev_reg;
  logic recovering_prev_reg;
  logic first_wait_reg;
  logic [HDATA_W-1:0] hwdata_prev_reg;
  logic abandoned_write_reg;
  logic [HDATA_W-1:0] abandoned_wdata_reg;
  logic bus_dp_reg;
  logic slave_dp_reg;
  logic [LEN_W-1:0] dp_len_reg;
  logic [LEN_W-1:0] wait_reg;
  logic bus_err_first_prev_reg;
  logic slave_err_first_prev_reg;
  logic slave_legal_reg;
  logic [`ZDMA_ADDR_W-1:0] rec_addr_reg;
  logic rec_write_reg;
  logic [`ZDMA_IDX_W-1:0] rec_master_reg;
  logic exp_flag_reg;
  logic [7:0] exp_count_reg;
  logic [`ZDMA_ADDR_W-1:0] exp_addr_reg;
  logic exp_write_reg;
  logic [`ZDMA_IDX_W-1:0] exp_master_reg;
  logic [STATE_W-1:0] state_prev_reg;

  // The slave's data phase as the slave itself sees it (m_ pins): from the cycle after an address
  // phase it accepts up to and including the cycle with its HREADY high that ends it. The slave
  // is pending in this cycle when slave_dp_reg is set.
  wire slave_dp_next = slave_accept || (slave_dp_reg && !m_hready);

  // The state as the pins show it: PASS is blocked low; the block's own ERROR starts in the first
  // blocked cycle (TO_ERR1) or after a transfer refused while the slave was pending (BLK_ERR1).
  // When the last wait cycle was already the first cycle of the slave's own ERROR, the bus has
  // seen HREADYOUT low with ERROR, so the timeout enters TO_ERR2 at once and the bus sees one
  // two-cycle ERROR.
  wire timeout_entry = blocked && !blocked_prev_reg;
  wire obs_to_err1 = timeout_entry && !bus_err_first_prev_reg;
  wire obs_to_err2 = to_err1_prev_reg || (timeout_entry && bus_err_first_prev_reg);
  wire obs_blk_err1 = blocked && refused_prev_reg;
  wire obs_blk_err2 = blk_err1_prev_reg;
  wire obs_blocked = blocked && !obs_to_err1 && !obs_to_err2 && !obs_blk_err1 && !obs_blk_err2;
  // TO_ERR2, BLOCKED and BLK_ERR2: the block's own HREADYOUT is high, so the bus can hand it a
  // transfer, and the next state follows the specified next-state table.
  wire obs_ready = obs_to_err2 || obs_blocked || obs_blk_err2;
  // The slave is open to the bus in PASS and in those states while it is not pending.
  wire slave_open = !blocked || (obs_ready && !slave_dp_reg);
  // Outside PASS a transfer accepted while the slave is open is forwarded; one accepted while it
  // is pending, even in the cycle it completes, is refused. With no transfer the block recovers
  // once the slave is no longer pending after the cycle.
  wire forwarded_now = blocked && slave_open && bus_accept;
  wire refused_now = obs_ready && slave_dp_reg && bus_accept;
  wire recovering_now = obs_ready && !bus_accept && !slave_dp_next;
  // The straight entry to TO_ERR2: the cycle that completed the count was the slave's first ERROR
  // cycle, passed through in PASS.
  wire straight_to_err2 = timeout_entry && bus_err_first_prev_reg;

  // PASS after a recovery, until the first transfer accepted there, which the slave must see.
  wire first_after_recovery = !blocked && (blocked_prev_reg || first_wait_reg);

  // The abandoned transfer: HWRITE as recorded at its address phase, HWDATA as the bus drove it
  // in its last cycle in PASS (the master holds it through the wait states).
  wire abandoned_write_now = timeout_entry ? rec_write_reg : abandoned_write_reg;
  wire [HDATA_W-1:0] abandoned_wdata_now = timeout_entry ? hwdata_prev_reg : abandoned_wdata_reg;

  // A slave that keeps the AHB-Lite response rules: ERROR in two cycles, and HREADYOUT high when
  // it has no data phase. The bus-side rules are checked while the slave has kept them: the
  // bench leaves the slave free and assumes none of this.
  wire slave_legal_now = slave_legal_reg
      && (!slave_err_first_prev_reg || slave_err_second)
      && (!slave_err_second || slave_err_first_prev_reg)
      && (slave_dp_reg || m_hreadyout);

  always_ff @(posedge clk) begin
    rst_prev_reg    <= !rst_n;
    state_prev_reg  <= state;
    hwdata_prev_reg <= s_hwdata;
    if (!rst_n) begin
      blocked_prev_reg         <= 1'b0;
      to_err1_prev_reg         <= 1'b0;
      blk_err1_prev_reg        <= 1'b0;
      refused_prev_reg         <= 1'b0;
      forwarded_prev_reg       <= 1'b0;
      recovering_prev_reg      <= 1'b0;
      first_wait_reg           <= 1'b0;
      abandoned_write_reg      <= 1'b0;
      abandoned_wdata_reg      <= '0;
      bus_dp_reg               <= 1'b0;
      slave_dp_reg             <= 1'b0;
      dp_len_reg               <= '0;
      wait_reg                 <= '0;
      bus_err_first_prev_reg   <= 1'b0;
      slave_err_first_prev_reg <= 1'b0;
      slave_legal_reg          <= 1'b1;
      rec_addr_reg             <= '0;
      rec_write_reg            <= 1'b0;
      rec_master_reg           <= '0;
      exp_flag_reg             <= 1'b0;
      exp_count_reg            <= '0;
      exp_addr_reg             <= '0;
      exp_write_reg            <= 1'b0;
      exp_master_reg           <= '0;
    end else begin
      blocked_prev_reg         <= blocked;
      to_err1_prev_reg         <= obs_to_err1;
      blk_err1_prev_reg        <= obs_blk_err1;
      refused_prev_reg         <= refused_now;
      forwarded_prev_reg       <= forwarded_now;
      recovering_prev_reg      <= recovering_now;
      first_wait_reg           <= first_after_recovery && !bus_accept;
      abandoned_write_reg      <= abandoned_write_now;
      abandoned_wdata_reg      <= abandoned_wdata_now;
      bus_dp_reg               <= bus_accept || (bus_dp_reg && !s_hreadyout);
      slave_dp_reg             <= slave_dp_next;
      bus_err_first_prev_reg   <= bus_err_first;
      slave_err_first_prev_reg <= slave_err_first;
      slave_legal_reg          <= slave_legal_now;
      if (!(bus_dp_reg && !s_hreadyout)) dp_len_reg <= '0;
      else if (dp_len_reg != LEN_LAST) dp_len_reg <= dp_len_reg + 1'b1;
      // The wait count: data-phase cycles in PASS with the slave's HREADYOUT low.
      if (!blocked && bus_dp_reg && !m_hreadyout) begin
        if (wait_reg != WAIT_FULL) wait_reg <= wait_reg + 1'b1;
      end else begin
        wait_reg <= '0;
      end
      if (bus_accept) begin
        rec_addr_reg   <= s_haddr;
        rec_write_reg  <= s_hwrite;
        rec_master_reg <= s_hmaster;
      end
      // The status pins as specified, updated in TO_ERR2; a new timeout wins a clear.
      if (obs_to_err2) begin
        exp_flag_reg   <= 1'b1;
        exp_addr_reg   <= rec_addr_reg;
        exp_write_reg  <= rec_write_reg;
        exp_master_reg <= rec_master_reg;
        if (exp_count_reg != COUNT_MAX) exp_count_reg <= exp_count_reg + 1'b1;
      end else if (timeout_clear) begin
        exp_flag_reg <= 1'b0;
      end
    end
  end

  // Reset: PASS in the first cycle after it.
  a_reset_pass :
  assert property (@(posedge clk) disable iff (!rst_n) !rst_prev_reg || !blocked);

  // The bus side sees ERROR in two cycles, HREADYOUT low then high, and no second cycle alone.
  a_bus_error_second :
  assert property (@(posedge clk) disable iff (!rst_n)
      !slave_legal_now || !bus_err_first_prev_reg || bus_err_second);
  a_bus_error_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      !slave_legal_now || !bus_err_second || bus_err_first_prev_reg);
  // No data phase lasts more than TIMEOUT_CYC + 2 cycles.
  a_dp_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(bus_dp_reg && dp_len_reg >= LEN_LAST) || s_hreadyout);

  // Invariants of the checker's own counts, which make the bound k-inductive: in PASS the data
  // phase so far is all wait cycles; a data phase while blocked is in the block's own ERROR.
  a_inv_len_pass :
  assert property (@(posedge clk) disable iff (!rst_n)
      blocked || !bus_dp_reg || dp_len_reg == wait_reg);
  a_inv_len_blocked :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(blocked && bus_dp_reg)
      || (obs_to_err1 && dp_len_reg == WAIT_FULL)
      || (obs_to_err2 && (dp_len_reg == WAIT_FULL || dp_len_reg == LEN_LAST))
      || (obs_blk_err1 && dp_len_reg == '0) || (obs_blk_err2 && dp_len_reg == LEN_ONE));

  // PASS: the slave's response to the bus, the bus's address, control and data to the slave.
  a_pass_response :
  assert property (@(posedge clk) disable iff (!rst_n)
      blocked || (s_hreadyout == m_hreadyout && s_hresp == m_hresp && s_hrdata == m_hrdata));
  a_pass_address :
  assert property (@(posedge clk) disable iff (!rst_n)
      blocked || (m_hsel == s_hsel && m_haddr == s_haddr && m_htrans == s_htrans
                  && m_hwrite == s_hwrite && m_hsize == s_hsize && m_hburst == s_hburst
                  && m_hprot == s_hprot));
  a_pass_wdata :
  assert property (@(posedge clk) disable iff (!rst_n) blocked || m_hwdata == s_hwdata);
  a_pass_hready :
  assert property (@(posedge clk) disable iff (!rst_n) blocked || m_hready == s_hready);
  // PASS: the bus and the slave are in the same data phase.
  a_pass_same_dp :
  assert property (@(posedge clk) disable iff (!rst_n)
      blocked || !slave_legal_now || bus_dp_reg == slave_dp_reg);
  // The same whatever the slave does: PASS is entered with both data phases idle or with a
  // transfer both accepted, and in PASS both end with the bus's HREADY, which in the block's data
  // phase is its own HREADYOUT. This makes the model of the pending slave k-inductive.
  a_inv_pass_dp :
  assert property (@(posedge clk) disable iff (!rst_n) blocked || bus_dp_reg == slave_dp_reg);

  // Address and control follow the bus in every state; the slave ignores them without HSEL.
  a_control_follows :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_haddr == s_haddr && m_hwrite == s_hwrite && m_hsize == s_hsize && m_hburst == s_hburst
      && m_hprot == s_hprot);
  // Open: the slave sees the bus's HSEL, HTRANS and HREADY, so a transfer the bus accepts is
  // accepted by the slave in the same cycle.
  a_open_bus :
  assert property (@(posedge clk) disable iff (!rst_n)
      !slave_open || (m_hsel == s_hsel && m_htrans == s_htrans && m_hready == s_hready));
  a_open_forwarded :
  assert property (@(posedge clk) disable iff (!rst_n) !(slave_open && bus_accept) || slave_accept);
  // Closed (the slave pending outside PASS, and TO_ERR1 and BLK_ERR1): no address phase reaches
  // the slave, even in the cycle it completes; its HREADY is its own HREADYOUT, so the abandoned
  // data phase runs on at the slave.
  a_closed_no_address :
  assert property (@(posedge clk) disable iff (!rst_n)
      slave_open || (!m_hsel && m_htrans == TR_IDLE));
  a_closed_hready :
  assert property (@(posedge clk) disable iff (!rst_n) slave_open || m_hready == m_hreadyout);
  // Outside PASS: the bus reads 0; an abandoned write keeps its own data at the slave.
  a_blocked_hrdata :
  assert property (@(posedge clk) disable iff (!rst_n) !blocked || s_hrdata == '0);
  a_blocked_wdata :
  assert property (@(posedge clk) disable iff (!rst_n)
      !blocked || !abandoned_write_now || m_hwdata == abandoned_wdata_now);
  // A transfer forwarded outside PASS: PASS next, its data phase with the slave's response.
  a_forwarded_pass :
  assert property (@(posedge clk) disable iff (!rst_n)
      !forwarded_prev_reg
      || (!blocked && s_hreadyout == m_hreadyout && s_hresp == m_hresp && s_hrdata == m_hrdata));
  // A transfer accepted while the slave is pending: the block's own ERROR next (BLK_ERR1).
  a_refused_error :
  assert property (@(posedge clk) disable iff (!rst_n)
      !refused_prev_reg || (blocked && bus_err_first));
  // The first transfer accepted in PASS after a recovery reaches the slave.
  a_first_forwarded :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(first_after_recovery && bus_accept) || slave_accept);

  // The timeout: TIMEOUT_CYC wait cycles in PASS, then TO_ERR1; PASS is left no other way.
  a_timeout_taken :
  assert property (@(posedge clk) disable iff (!rst_n) wait_reg != WAIT_FULL || timeout_entry);
  a_timeout_not_early :
  assert property (@(posedge clk) disable iff (!rst_n) !timeout_entry || wait_reg == WAIT_FULL);
  // A timeout completed in the slave's first ERROR cycle: TO_ERR2 at once, a data phase of
  // TIMEOUT_CYC + 1 cycles.
  a_straight_to_err2 :
  assert property (@(posedge clk) disable iff (!rst_n)
      !straight_to_err2 || (blocked && bus_err_second && dp_len_reg == WAIT_FULL));
  // The slave's own ERROR is then in its second cycle: the slave is pending in that TO_ERR2, so
  // a transfer accepted there is refused.
  a_straight_pending :
  assert property (@(posedge clk) disable iff (!rst_n) !straight_to_err2 || slave_dp_reg);
  // The block's own responses.
  a_resp_to_err1 :
  assert property (@(posedge clk) disable iff (!rst_n) !obs_to_err1 || bus_err_first);
  a_resp_to_err2 :
  assert property (@(posedge clk) disable iff (!rst_n) !obs_to_err2 || (blocked && bus_err_second));
  a_resp_blk_err1 :
  assert property (@(posedge clk) disable iff (!rst_n) !obs_blk_err1 || bus_err_first);
  a_resp_blk_err2 :
  assert property (@(posedge clk) disable iff (!rst_n)
      !obs_blk_err2 || (blocked && bus_err_second));
  a_resp_blocked :
  assert property (@(posedge clk) disable iff (!rst_n)
      !obs_blocked || (s_hreadyout && s_hresp != RESP_ERROR));

  // Recovery: from TO_ERR2, BLOCKED or BLK_ERR2 with no transfer accepted, PASS once the slave
  // is not pending after the cycle; blocked while the abandoned data phase goes on, that is while
  // the slave is pending on anything but a transfer forwarded in the previous cycle.
  a_recovered_pass :
  assert property (@(posedge clk) disable iff (!rst_n) !recovering_prev_reg || !blocked);
  a_pending_blocked :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(blocked_prev_reg && slave_dp_reg && !forwarded_prev_reg) || blocked);
  // BLOCKED is entered only while the slave stays pending, and left once it completes, so the
  // slave is pending in every BLOCKED cycle and no transfer is ever forwarded there.
  a_inv_blocked_pending :
  assert property (@(posedge clk) disable iff (!rst_n) !obs_blocked || slave_dp_reg);

  // Status pins.
  a_flag :
  assert property (@(posedge clk) disable iff (!rst_n) timeout_flag == exp_flag_reg);
  a_count :
  assert property (@(posedge clk) disable iff (!rst_n) timeout_count == exp_count_reg);
  a_capture :
  assert property (@(posedge clk) disable iff (!rst_n)
      timeout_addr == exp_addr_reg && timeout_write == exp_write_reg
      && timeout_master == exp_master_reg);

  // The design's state register agrees with the state the pins show.
  a_state_pass :
  assert property (@(posedge clk) disable iff (!rst_n) (state == ST_PASS) == !blocked);
  a_state_to_err1 :
  assert property (@(posedge clk) disable iff (!rst_n) (state == ST_TO_ERR1) == obs_to_err1);
  a_state_to_err2 :
  assert property (@(posedge clk) disable iff (!rst_n) (state == ST_TO_ERR2) == obs_to_err2);
  a_state_blocked :
  assert property (@(posedge clk) disable iff (!rst_n) (state == ST_BLOCKED) == obs_blocked);
  a_state_blk_err1 :
  assert property (@(posedge clk) disable iff (!rst_n) (state == ST_BLK_ERR1) == obs_blk_err1);
  a_state_blk_err2 :
  assert property (@(posedge clk) disable iff (!rst_n) (state == ST_BLK_ERR2) == obs_blk_err2);

  // Every state and every transition of the specified state table.
  c_st_pass :
  cover property (@(posedge clk) disable iff (!rst_n) state == ST_PASS);
  c_st_to_err1 :
  cover property (@(posedge clk) disable iff (!rst_n) state == ST_TO_ERR1);
  c_st_to_err2 :
  cover property (@(posedge clk) disable iff (!rst_n) state == ST_TO_ERR2);
  c_st_blocked :
  cover property (@(posedge clk) disable iff (!rst_n) state == ST_BLOCKED);
  c_st_blk_err1 :
  cover property (@(posedge clk) disable iff (!rst_n) state == ST_BLK_ERR1);
  c_st_blk_err2 :
  cover property (@(posedge clk) disable iff (!rst_n) state == ST_BLK_ERR2);
  c_tr_pass_to_err1 :
  cover property (@(posedge clk) disable iff (!rst_n)
      !rst_prev_reg && state_prev_reg == ST_PASS && state == ST_TO_ERR1);
  c_tr_pass_to_err2 :
  cover property (@(posedge clk) disable iff (!rst_n)
      !rst_prev_reg && state_prev_reg == ST_PASS && state == ST_TO_ERR2);
  c_tr_to_err2_pass :
  cover property (@(posedge clk) disable iff (!rst_n)
      !rst_prev_reg && state_prev_reg == ST_TO_ERR2 && state == ST_PASS);
  c_tr_to_err2_blocked :
  cover property (@(posedge clk) disable iff (!rst_n)
      !rst_prev_reg && state_prev_reg == ST_TO_ERR2 && state == ST_BLOCKED);
  c_tr_to_err2_blk_err1 :
  cover property (@(posedge clk) disable iff (!rst_n)
      !rst_prev_reg && state_prev_reg == ST_TO_ERR2 && state == ST_BLK_ERR1);
  c_tr_blocked_blocked :
  cover property (@(posedge clk) disable iff (!rst_n)
      !rst_prev_reg && state_prev_reg == ST_BLOCKED && state == ST_BLOCKED);
  c_tr_blocked_pass :
  cover property (@(posedge clk) disable iff (!rst_n)
      !rst_prev_reg && state_prev_reg == ST_BLOCKED && state == ST_PASS);
  c_tr_blocked_blk_err1 :
  cover property (@(posedge clk) disable iff (!rst_n)
      !rst_prev_reg && state_prev_reg == ST_BLOCKED && state == ST_BLK_ERR1);
  c_tr_blk_err2_pass :
  cover property (@(posedge clk) disable iff (!rst_n)
      !rst_prev_reg && state_prev_reg == ST_BLK_ERR2 && state == ST_PASS);
  c_tr_blk_err2_blocked :
  cover property (@(posedge clk) disable iff (!rst_n)
      !rst_prev_reg && state_prev_reg == ST_BLK_ERR2 && state == ST_BLOCKED);
  c_tr_blk_err2_blk_err1 :
  cover property (@(posedge clk) disable iff (!rst_n)
      !rst_prev_reg && state_prev_reg == ST_BLK_ERR2 && state == ST_BLK_ERR1);

  // The two recoveries with a forwarded transfer: the master kept its next transfer through the
  // block's ERROR, and a retry right after a refusal.
  c_tr_to_err2_pass_forwarded :
  cover property (@(posedge clk) disable iff (!rst_n)
      !rst_prev_reg && state_prev_reg == ST_TO_ERR2 && state == ST_PASS && forwarded_prev_reg);
  c_tr_blk_err2_pass_forwarded :
  cover property (@(posedge clk) disable iff (!rst_n)
      !rst_prev_reg && state_prev_reg == ST_BLK_ERR2 && state == ST_PASS && forwarded_prev_reg);

  // Ordinary activity: a normal transfer, a wait just below the limit, a slave ERROR passed on,
  // a timeout, one straight to TO_ERR2, a recovery, a transfer forwarded in TO_ERR2 and one in
  // BLK_ERR2, a transfer refused in the cycle the slave completes, the first transfer forwarded
  // in PASS after a recovery, an abandoned write, status clear.
  c_normal_transfer :
  cover property (@(posedge clk) disable iff (!rst_n)
      !blocked && bus_dp_reg && s_hreadyout && s_hresp != RESP_ERROR);
  c_wait_below_limit :
  cover property (@(posedge clk) disable iff (!rst_n)
      !blocked && bus_dp_reg && m_hreadyout && wait_reg == WAIT_LAST);
  c_slave_error :
  cover property (@(posedge clk) disable iff (!rst_n) !blocked && bus_dp_reg && bus_err_second);
  c_timeout :
  cover property (@(posedge clk) disable iff (!rst_n) timeout_entry);
  c_recovery :
  cover property (@(posedge clk) disable iff (!rst_n) blocked_prev_reg && !blocked);
  c_straight_to_err2 :
  cover property (@(posedge clk) disable iff (!rst_n) straight_to_err2);
  c_forwarded_to_err2 :
  cover property (@(posedge clk) disable iff (!rst_n) obs_to_err2 && forwarded_now && slave_accept);
  c_forwarded_blk_err2 :
  cover property (@(posedge clk) disable iff (!rst_n)
      obs_blk_err2 && forwarded_now && slave_accept);
  c_refused_on_completion :
  cover property (@(posedge clk) disable iff (!rst_n) refused_now && m_hready);
  c_first_forwarded :
  cover property (@(posedge clk) disable iff (!rst_n)
      first_after_recovery && bus_accept && slave_accept);
  c_abandoned_write :
  cover property (@(posedge clk) disable iff (!rst_n)
      blocked && abandoned_write_now && slave_dp_reg && m_hreadyout);
  c_flag_clear :
  cover property (@(posedge clk) disable iff (!rst_n)
      timeout_flag && timeout_clear && !obs_to_err2);
  c_clear_in_timeout :
  cover property (@(posedge clk) disable iff (!rst_n) obs_to_err2 && timeout_clear);
  // 255 timeouts take over a thousand cycles: reached in simulation, left out of the formal covers.
  c_count_saturated :
  cover property (@(posedge clk) disable iff (!rst_n) obs_to_err2 && timeout_count == COUNT_MAX);
endmodule

bind zdma_ahb_timeout zdma_ahb_timeout_chk #(
    .HDATA_W    (HDATA_W),
    .TIMEOUT_CYC(TIMEOUT_CYC),
    .STATE_W    (STATE_W),
    .ST_PASS    (ST_PASS),
    .ST_TO_ERR1 (ST_TO_ERR1),
    .ST_TO_ERR2 (ST_TO_ERR2),
    .ST_BLOCKED (ST_BLOCKED),
    .ST_BLK_ERR1(ST_BLK_ERR1),
    .ST_BLK_ERR2(ST_BLK_ERR2)
) u_zdma_ahb_timeout_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .s_hsel        (s_hsel),
    .s_haddr       (s_haddr),
    .s_htrans      (s_htrans),
    .s_hwrite      (s_hwrite),
    .s_hsize       (s_hsize),
    .s_hburst      (s_hburst),
    .s_hprot       (s_hprot),
    .s_hwdata      (s_hwdata),
    .s_hmaster     (s_hmaster),
    .s_hready      (s_hready),
    .s_hreadyout   (s_hreadyout),
    .s_hresp       (s_hresp),
    .s_hrdata      (s_hrdata),
    .m_hsel        (m_hsel),
    .m_haddr       (m_haddr),
    .m_htrans      (m_htrans),
    .m_hwrite      (m_hwrite),
    .m_hsize       (m_hsize),
    .m_hburst      (m_hburst),
    .m_hprot       (m_hprot),
    .m_hwdata      (m_hwdata),
    .m_hready      (m_hready),
    .m_hreadyout   (m_hreadyout),
    .m_hresp       (m_hresp),
    .m_hrdata      (m_hrdata),
    .blocked       (blocked),
    .timeout_flag  (timeout_flag),
    .timeout_clear (timeout_clear),
    .timeout_count (timeout_count),
    .timeout_addr  (timeout_addr),
    .timeout_write (timeout_write),
    .timeout_master(timeout_master),
    .state         (state_reg)
);
