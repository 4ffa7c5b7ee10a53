// Checker of zdma_chan, written from the channel and latency specifications: the AHB-Lite master
// rules, the chunk plan, the error table and status levels, abort-to-idle within L_AI and the
// tenure bound, with covers of every state of the transfer control and the AHB master.
// GATE_DIV and NREQ describe the arbiter behind the channel; abort_pin is the channel's abort pin.
`include "zdma_defs.vh"
module zdma_chan_chk #(
    parameter int HDATA_W   = 32,
    parameter int BURST_MAX = 16,
    parameter int COUNT_W   = 16,
    parameter int GATE_DIV  = 2,
    parameter int NREQ      = 1
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic [     `ZDMA_ADDR_W-1:0] src_addr,
    input logic [     `ZDMA_ADDR_W-1:0] dst_addr,
    input logic [          COUNT_W-1:0] word_count,
    input logic                         start,
    input logic                         abort_pin,
    input logic                         done,
    input logic                         error,
    input logic [   `ZDMA_STATUS_W-1:0] status,
    input logic                         busy,
    input logic                         start_ignored,
    input logic [     `ZDMA_ADDR_W-1:0] m_haddr,
    input logic [                  1:0] m_htrans,
    input logic [                  2:0] m_hburst,
    input logic [                  2:0] m_hsize,
    input logic                         m_hwrite,
    input logic [                  3:0] m_hprot,
    input logic [          HDATA_W-1:0] m_hwdata,
    input logic                         m_hready,
    input logic                         m_hresp,
    input logic                         arb_req,
    input logic                         arb_cancel,
    input logic                         arb_own,
    input logic                         arb_gnt,
    input logic                         arb_taken,
    input logic [ `ZDMA_HS_STATE_W-1:0] hs_state,
    input logic [`ZDMA_CTL_STATE_W-1:0] ctl_state,
    input logic [`ZDMA_MST_STATE_W-1:0] mst_state
);

  localparam logic [1:0] TR_IDLE = `ZDMA_HTRANS_IDLE;
  localparam logic [1:0] TR_NONSEQ = `ZDMA_HTRANS_NONSEQ;
  localparam logic [1:0] TR_SEQ = `ZDMA_HTRANS_SEQ;
  localparam logic [1:0] TR_BUSY = 2'b01;
  localparam logic [2:0] BU_SINGLE = `ZDMA_HBURST_SINGLE;
  localparam logic [2:0] BU_INCR = `ZDMA_HBURST_INCR;
  localparam logic [2:0] BU_INCR4 = `ZDMA_HBURST_INCR4;
  localparam logic [2:0] BU_INCR8 = `ZDMA_HBURST_INCR8;
  localparam logic [2:0] BU_INCR16 = `ZDMA_HBURST_INCR16;
  localparam logic [2:0] HSIZE_WORD = (HDATA_W == 64) ? `ZDMA_HSIZE_64 : `ZDMA_HSIZE_32;
  localparam logic [3:0] HPROT_DATA = `ZDMA_HPROT_DATA;
  localparam logic RESP_ERROR = `ZDMA_HRESP_ERROR;
  localparam logic [`ZDMA_STATUS_W-1:0] ST_NONE = `ZDMA_ST_NONE;
  localparam logic [`ZDMA_STATUS_W-1:0] ST_OK = `ZDMA_ST_OK;
  localparam logic [`ZDMA_STATUS_W-1:0] ST_ZERO = `ZDMA_ST_ZERO;
  localparam logic [`ZDMA_STATUS_W-1:0] ST_ABORTED = `ZDMA_ST_ABORTED;
  localparam logic [`ZDMA_STATUS_W-1:0] ST_MISALIGNED = `ZDMA_ST_MISALIGNED;
  localparam logic [`ZDMA_STATUS_W-1:0] ST_RANGE = `ZDMA_ST_RANGE;
  localparam logic [`ZDMA_STATUS_W-1:0] ST_BUS_ERROR = `ZDMA_ST_BUS_ERROR;
  localparam logic [`ZDMA_HS_STATE_W-1:0] HS_IDLE = `ZDMA_HS_IDLE;
  localparam logic [`ZDMA_HS_STATE_W-1:0] HS_REQ = `ZDMA_HS_REQ;
  localparam logic [`ZDMA_HS_STATE_W-1:0] HS_WAIT = `ZDMA_HS_WAIT;
  localparam logic [`ZDMA_HS_STATE_W-1:0] HS_OWN = `ZDMA_HS_OWN;
  // Transfer-control and AHB-master encodings, as listed in their file headers.
  localparam logic [`ZDMA_CTL_STATE_W-1:0] CTL_IDLE = 3'd0;
  localparam logic [`ZDMA_CTL_STATE_W-1:0] CTL_RD_REQ = 3'd1;
  localparam logic [`ZDMA_CTL_STATE_W-1:0] CTL_RD_BURST = 3'd2;
  localparam logic [`ZDMA_CTL_STATE_W-1:0] CTL_WR_REQ = 3'd3;
  localparam logic [`ZDMA_CTL_STATE_W-1:0] CTL_WR_BURST = 3'd4;
  localparam logic [`ZDMA_CTL_STATE_W-1:0] CTL_CHECK = 3'd5;
  localparam logic [`ZDMA_MST_STATE_W-1:0] MST_IDLE = 3'd0;
  localparam logic [`ZDMA_MST_STATE_W-1:0] MST_ADDR = 3'd1;
  localparam logic [`ZDMA_MST_STATE_W-1:0] MST_LAST = 3'd2;
  localparam logic [`ZDMA_MST_STATE_W-1:0] MST_ERR = 3'd3;
  localparam logic [`ZDMA_MST_STATE_W-1:0] MST_HANDBACK = 3'd4;

  // Word size and the 1 KB block in words.
  localparam int WB = HDATA_W / 8;
  localparam int WB_LOG = (HDATA_W == 64) ? 3 : 2;
  localparam logic [`ZDMA_ADDR_W-1:0] WB_ADDR = WB[`ZDMA_ADDR_W-1:0];
  localparam int KB_LOG = 10;
  localparam int BEAT_W = 5;
  localparam int PLAN_W = 17;

  // Abort-to-idle bound for a zero-wait slave and any pattern of cg_en, with D = GATE_DIV and
  // T = BURST_MAX + 1 the longest tenure: 2D + 1 at NREQ 1 (sample, GRANT, grant handed back),
  // max(2D + 1, T + D) at NREQ 2 or more (the sample may come one cycle after another channel's
  // grant, whose tenure of T cycles the handed-back grant waits out, plus up to D cycles to the
  // next step enable). The step enable is never more than D cycles apart, whatever cg_en does.
  function automatic int abort_to_idle_bound(input int nreq, input int gate_div,
                                             input int burst_max);
    int own_round;
    int other_tenure;
    own_round    = 2 * gate_div + 1;
    other_tenure = burst_max + 1 + gate_div;
    if ((nreq == 1) || (own_round >= other_tenure)) return own_round;
    return other_tenure;
  endfunction
  localparam int LAT_AI = abort_to_idle_bound(NREQ, GATE_DIV, BURST_MAX);
  // An abort is measured only when HREADY was high for QUIET_CYC cycles before it and stays
  // high until busy falls: a tenure with wait states that began earlier has then ended before
  // the abort (at most BURST_MAX beats remain, each in one ready cycle), so the zero-wait figure
  // applies. Wait states add as the latency specification says: with at most W in any one
  // tenure, T grows by W (so does the bound at NREQ 2 or more), and an abort mid-burst adds the
  // wait states of the data phases it lets complete; the first ERROR cycle counts as one.
  localparam int QUIET_CYC = BURST_MAX + 4;
  localparam int CNT_W = 8;
  localparam logic [CNT_W-1:0] QUIET_LIMIT = QUIET_CYC[CNT_W-1:0];
  // Unsigned constants of the chunk arithmetic.
  localparam logic [PLAN_W-1:0] PLAN_ONE = PLAN_W'(1);
  localparam logic [PLAN_W-1:0] PLAN_FOUR = PLAN_W'(4);
  localparam logic [PLAN_W-1:0] PLAN_EIGHT = PLAN_W'(8);
  localparam logic [PLAN_W-1:0] PLAN_SIXTEEN = PLAN_W'(16);
  localparam logic [PLAN_W-1:0] PLAN_BURST_MAX = BURST_MAX[PLAN_W-1:0];
  localparam logic [KB_LOG:0] KB_BYTES = (KB_LOG + 1)'(`ZDMA_KB_BYTES);
  localparam int KB_LAST_INT = `ZDMA_KB_BYTES - WB;
  localparam logic [KB_LOG-1:0] KB_LAST_WORD = KB_LAST_INT[KB_LOG-1:0];
  localparam logic [BEAT_W-1:0] BEAT_ONE = BEAT_W'(1);
  localparam logic [BEAT_W-1:0] BEAT_FOUR = BEAT_W'(4);
  localparam logic [BEAT_W-1:0] BEAT_EIGHT = BEAT_W'(8);
  localparam logic [BEAT_W-1:0] BEAT_FIFTEEN = BEAT_W'(15);
  localparam logic [BEAT_W-1:0] BEAT_SIXTEEN = BEAT_W'(16);
  localparam logic [BEAT_W-1:0] BEAT_BURST_MAX = BURST_MAX[BEAT_W-1:0];
  localparam logic [CNT_W-1:0] LAT_AI_CNT = LAT_AI[CNT_W-1:0];
  localparam logic [CNT_W-1:0] CNT_MAX = '1;

  function automatic logic [BEAT_W-1:0] burst_len(input logic [2:0] hburst);
    case (hburst)
      BU_SINGLE: burst_len = BEAT_ONE;
      BU_INCR4:  burst_len = BEAT_FOUR;
      BU_INCR8:  burst_len = BEAT_EIGHT;
      BU_INCR16: burst_len = BEAT_SIXTEEN;
      default:   burst_len = BEAT_BURST_MAX;
    endcase
  endfunction

  function automatic logic [2:0] burst_of(input logic [PLAN_W-1:0] beats);
    case (beats)
      PLAN_ONE:     burst_of = BU_SINGLE;
      PLAN_FOUR:    burst_of = BU_INCR4;
      PLAN_EIGHT:   burst_of = BU_INCR8;
      PLAN_SIXTEEN: burst_of = BU_INCR16;
      default:      burst_of = BU_INCR;
    endcase
  endfunction

  // Words from a word-aligned address to the next 1 KB boundary.
  function automatic logic [PLAN_W-1:0] words_to_kb(input logic [KB_LOG-1:0] addr_low);
    logic [KB_LOG:0] bytes_left;
    bytes_left  = KB_BYTES - {1'b0, addr_low};
    words_to_kb = PLAN_W'(bytes_left >> WB_LOG);
  endfunction

  // ---------------------------------------------------------------------------------------
  // Events of this cycle.
  wire start_acc = start && !busy;
  wire addr_active = (m_htrans == TR_NONSEQ) || (m_htrans == TR_SEQ);
  wire addr_accept = addr_active && m_hready;
  wire grant_take = (hs_state == HS_WAIT) && arb_gnt;
  wire resp_err = (m_hresp == RESP_ERROR);
  wire err_first = resp_err && !m_hready;
  wire err_second = resp_err && m_hready;

  // Validation of a command, orders 1 to 3 of the specification's table; NONE means it passes.
  function automatic logic [`ZDMA_STATUS_W-1:0] validate(input logic [`ZDMA_ADDR_W-1:0] src,
                                                         input logic [`ZDMA_ADDR_W-1:0] dst,
                                                         input logic [COUNT_W-1:0] count);
    logic [`ZDMA_ADDR_W+1:0] copy_bytes;
    logic [`ZDMA_ADDR_W+1:0] space_end;
    copy_bytes = (`ZDMA_ADDR_W + 2)'(count) << WB_LOG;
    space_end  = (`ZDMA_ADDR_W + 2)'(1) << `ZDMA_ADDR_W;
    if ((src[WB_LOG-1:0] != '0) || (dst[WB_LOG-1:0] != '0)) validate = ST_MISALIGNED;
    else if (count == '0) validate = ST_ZERO;
    else if ((((`ZDMA_ADDR_W + 2)'(src) + copy_bytes) > space_end) ||
             (((`ZDMA_ADDR_W + 2)'(dst) + copy_bytes) > space_end))
      validate = ST_RANGE;
    else validate = ST_NONE;
  endfunction

  // ---------------------------------------------------------------------------------------
  // History of the previous cycle.
  logic                         start_acc_prev_reg;
  logic                         busy_prev_reg;
  logic                         done_prev_reg;
  logic                         error_prev_reg;
  logic [   `ZDMA_STATUS_W-1:0] status_prev_reg;
  logic                         ignored_prev_reg;
  logic                         start_prev_reg;
  logic                         abort_prev_reg;
  logic [                  1:0] htrans_prev_reg;
  logic [     `ZDMA_ADDR_W-1:0] haddr_prev_reg;
  logic [                  2:0] hburst_prev_reg;
  logic [                  2:0] hsize_prev_reg;
  logic                         hwrite_prev_reg;
  logic [                  3:0] hprot_prev_reg;
  logic [          HDATA_W-1:0] hwdata_prev_reg;
  logic                         hready_prev_reg;
  logic                         hresp_prev_reg;
  logic [ `ZDMA_HS_STATE_W-1:0] hs_prev_reg;
  logic [`ZDMA_CTL_STATE_W-1:0] ctl_prev_reg;
  logic [`ZDMA_MST_STATE_W-1:0] mst_prev_reg;
  logic                         grant_take_prev_reg;
  logic                         reset_prev_reg;
  logic                         post_check_reg;
  logic                         post_check_prev_reg;
  logic [   `ZDMA_STATUS_W-1:0] val_status_reg;
  logic [   `ZDMA_STATUS_W-1:0] val_status_prev_reg;
  logic                         in_check;
  logic [   `ZDMA_STATUS_W-1:0] val_status;
  always_ff @(posedge clk) begin
    reset_prev_reg <= !rst_n;
    if (!rst_n) begin
      start_acc_prev_reg  <= 1'b0;
      busy_prev_reg       <= 1'b0;
      done_prev_reg       <= 1'b0;
      error_prev_reg      <= 1'b0;
      status_prev_reg     <= ST_NONE;
      ignored_prev_reg    <= 1'b0;
      start_prev_reg      <= 1'b0;
      abort_prev_reg      <= 1'b0;
      htrans_prev_reg     <= TR_IDLE;
      haddr_prev_reg      <= '0;
      hburst_prev_reg     <= '0;
      hsize_prev_reg      <= '0;
      hwrite_prev_reg     <= 1'b0;
      hprot_prev_reg      <= '0;
      hwdata_prev_reg     <= '0;
      hready_prev_reg     <= 1'b1;
      hresp_prev_reg      <= 1'b0;
      hs_prev_reg         <= HS_IDLE;
      ctl_prev_reg        <= CTL_IDLE;
      mst_prev_reg        <= MST_IDLE;
      grant_take_prev_reg <= 1'b0;
      post_check_reg      <= 1'b0;
      post_check_prev_reg <= 1'b0;
      val_status_reg      <= ST_NONE;
      val_status_prev_reg <= ST_NONE;
    end else begin
      start_acc_prev_reg  <= start_acc;
      busy_prev_reg       <= busy;
      done_prev_reg       <= done;
      error_prev_reg      <= error;
      status_prev_reg     <= status;
      ignored_prev_reg    <= start_ignored;
      start_prev_reg      <= start;
      abort_prev_reg      <= abort_pin;
      htrans_prev_reg     <= m_htrans;
      haddr_prev_reg      <= m_haddr;
      hburst_prev_reg     <= m_hburst;
      hsize_prev_reg      <= m_hsize;
      hwrite_prev_reg     <= m_hwrite;
      hprot_prev_reg      <= m_hprot;
      hwdata_prev_reg     <= m_hwdata;
      hready_prev_reg     <= m_hready;
      hresp_prev_reg      <= m_hresp;
      hs_prev_reg         <= hs_state;
      ctl_prev_reg        <= ctl_state;
      mst_prev_reg        <= mst_state;
      grant_take_prev_reg <= grant_take;
      post_check_reg      <= start_acc_prev_reg;
      post_check_prev_reg <= post_check_reg;
      val_status_reg      <= val_status;
      val_status_prev_reg <= val_status_reg;
    end
  end
  assign in_check = start_acc_prev_reg;
  wire  busy_fell = busy_prev_reg && !busy;
  // An address phase is held from the previous cycle: it was on the bus and not accepted.
  wire  addr_held = (htrans_prev_reg != TR_IDLE) && !hready_prev_reg;
  wire  addr_fresh = addr_active && !addr_held;

  // ---------------------------------------------------------------------------------------
  // Data phase of this channel: set by an accepted address phase, ended by HREADY.
  logic dphase_reg;
  logic dphase_write_reg;
  logic dphase_first_reg;
  logic dphase_write_prev_reg;
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dphase_reg            <= 1'b0;
      dphase_write_reg      <= 1'b0;
      dphase_first_reg      <= 1'b0;
      dphase_write_prev_reg <= 1'b0;
    end else begin
      if (m_hready) begin
        dphase_reg       <= addr_active;
        dphase_write_reg <= addr_active && m_hwrite;
        dphase_first_reg <= (m_htrans == TR_NONSEQ);
      end
      dphase_write_prev_reg <= dphase_write_reg;
    end
  end
  wire err_own_first = dphase_reg && err_first;
  wire err_own_second = dphase_reg && err_second;

  // ---------------------------------------------------------------------------------------
  // Current tenure: beats accepted, burst closed by an accepted IDLE, cycles with HREADY high.
  logic [BEAT_W-1:0] ten_beats_reg;
  logic ten_closed_reg;
  logic [BEAT_W-1:0] ten_ready_reg;
  logic [`ZDMA_ADDR_W-1:0] last_addr_reg;
  logic [2:0] burst_hburst_reg;
  logic burst_hwrite_reg;

  // The burst ends: an accepted IDLE after at least one accepted beat.
  wire burst_close = arb_own && m_hready && !addr_active && (ten_beats_reg != '0) &&
      !ten_closed_reg;
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ten_beats_reg    <= '0;
      ten_closed_reg   <= 1'b0;
      ten_ready_reg    <= '0;
      last_addr_reg    <= '0;
      burst_hburst_reg <= '0;
      burst_hwrite_reg <= 1'b0;
    end else if (!arb_own) begin
      ten_beats_reg  <= '0;
      ten_closed_reg <= 1'b0;
      ten_ready_reg  <= '0;
    end else begin
      if (m_hready && (ten_ready_reg != '1)) ten_ready_reg <= ten_ready_reg + 1'b1;
      if (addr_accept) begin
        ten_beats_reg <= ten_beats_reg + 1'b1;
        last_addr_reg <= m_haddr;
        if (m_htrans == TR_NONSEQ) begin
          burst_hburst_reg <= m_hburst;
          burst_hwrite_reg <= m_hwrite;
        end
      end else if (burst_close) begin
        ten_closed_reg <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // The running transfer: abort and ERROR seen, and the chunk plan of the specification.
  logic                    abort_seen_reg;
  logic                    abort_seen_prev_reg;
  logic                    abort_at_start_reg;
  logic                    err_seen_reg;
  logic [`ZDMA_ADDR_W-1:0] next_src_reg;
  logic [`ZDMA_ADDR_W-1:0] next_dst_reg;
  logic [     COUNT_W-1:0] left_reg;
  logic                    expect_write_reg;
  logic [      BEAT_W-1:0] burst_plan_reg;
  wire                     burst_cut = abort_seen_reg || err_seen_reg || resp_err;

  // The chunk: N = min(left, BURST_MAX, words to 1 KB of src and of dst), read from src, then
  // written to dst.
  logic [      PLAN_W-1:0] plan_beats;
  always_comb begin
    plan_beats = PLAN_W'(left_reg);
    if (plan_beats > PLAN_BURST_MAX) plan_beats = PLAN_BURST_MAX;
    if (plan_beats > words_to_kb(next_src_reg[KB_LOG-1:0]))
      plan_beats = words_to_kb(next_src_reg[KB_LOG-1:0]);
    if (plan_beats > words_to_kb(next_dst_reg[KB_LOG-1:0]))
      plan_beats = words_to_kb(next_dst_reg[KB_LOG-1:0]);
  end
  wire [BEAT_W-1:0] tenure_plan = BEAT_W'(plan_beats);
  wire [`ZDMA_ADDR_W-1:0] tenure_addr = expect_write_reg ? next_dst_reg : next_src_reg;
  wire [2:0] tenure_hburst = burst_of(plan_beats);
  wire [`ZDMA_ADDR_W-1:0] chunk_bytes = `ZDMA_ADDR_W'(plan_beats) << WB_LOG;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      abort_seen_reg      <= 1'b0;
      abort_seen_prev_reg <= 1'b0;
      abort_at_start_reg  <= 1'b0;
      err_seen_reg        <= 1'b0;
      next_src_reg        <= '0;
      next_dst_reg        <= '0;
      left_reg            <= '0;
      expect_write_reg    <= 1'b0;
      burst_plan_reg      <= '0;
    end else if (start_acc) begin
      abort_seen_reg      <= 1'b0;
      abort_seen_prev_reg <= 1'b0;
      abort_at_start_reg  <= abort_pin;
      err_seen_reg        <= 1'b0;
      next_src_reg        <= src_addr;
      next_dst_reg        <= dst_addr;
      left_reg            <= word_count;
      expect_write_reg    <= 1'b0;
    end else begin
      abort_seen_prev_reg <= abort_seen_reg;
      if (busy && abort_pin) abort_seen_reg <= 1'b1;
      if (err_own_first || err_own_second) err_seen_reg <= 1'b1;
      // The burst's planned beats, kept from its first beat to its end.
      if (arb_own && addr_accept && (m_htrans == TR_NONSEQ)) burst_plan_reg <= tenure_plan;
      if (burst_close) begin
        expect_write_reg <= !burst_hwrite_reg;
        // After the write burst of a chunk, src and dst advance by N words and left by N.
        if (burst_hwrite_reg) begin
          next_src_reg <= next_src_reg + chunk_bytes;
          next_dst_reg <= next_dst_reg + chunk_bytes;
          left_reg     <= left_reg - COUNT_W'(plan_beats);
        end
      end
    end
  end

  // The CHECK cycle follows an accepted start: the registered command's status, or ABORTED for
  // an abort in the start cycle or in this one, decides the validation ending of the next cycle.
  // The command is the checker's copy, loaded at the start (a start in CHECK is not taken).
  wire [`ZDMA_STATUS_W-1:0] cmd_status = validate(next_src_reg, next_dst_reg, left_reg);
  assign val_status = (cmd_status != ST_NONE) ? cmd_status :
      ((abort_at_start_reg || abort_pin) ? ST_ABORTED : ST_NONE);

  wire [BEAT_W-1:0] hburst_len = burst_len(m_hburst);
  wire [BEAT_W-1:0] burst_beats = burst_len(burst_hburst_reg);
  wire [`ZDMA_STATUS_W-1:0] end_status = err_seen_reg ? ST_BUS_ERROR :
      abort_seen_reg ? ST_ABORTED : ST_OK;

  // ---------------------------------------------------------------------------------------
  // Abort endings: an abort before the sample ends in the next cycle; a grant taken with an
  // abort remembered is handed back in one OWN cycle and the ending follows.
  logic quick_end_reg;
  logic handback_own_reg;
  logic handback_end_reg;
  logic err_end_reg;
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      quick_end_reg    <= 1'b0;
      handback_own_reg <= 1'b0;
      handback_end_reg <= 1'b0;
      err_end_reg      <= 1'b0;
    end else begin
      // An abort in the CHECK cycle ends through validation (an error found there wins).
      quick_end_reg <= busy && abort_pin && !in_check &&
          ((hs_state == HS_IDLE) || (hs_state == HS_REQ) ||
           ((hs_state == HS_WAIT) && !arb_taken));
      handback_own_reg <= grant_take && abort_seen_reg;
      handback_end_reg <= handback_own_reg;
      err_end_reg <= err_own_second;
    end
  end

  // Abort-to-idle: cycles since the first abort of a busy channel.
  logic [CNT_W-1:0] quiet_run_reg;
  logic             ai_active_reg;
  logic             ai_valid_reg;
  logic [CNT_W-1:0] ai_cnt_reg;
  wire              quiet_now = m_hready;
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      // After a reset no tenure with wait states is in flight.
      quiet_run_reg <= QUIET_LIMIT;
      ai_active_reg <= 1'b0;
      ai_valid_reg  <= 1'b0;
      ai_cnt_reg    <= '0;
    end else begin
      if (!quiet_now) quiet_run_reg <= '0;
      else if (quiet_run_reg < QUIET_LIMIT) quiet_run_reg <= quiet_run_reg + 1'b1;
      if (!busy) begin
        ai_active_reg <= 1'b0;
        ai_valid_reg  <= 1'b0;
        ai_cnt_reg    <= '0;
      end else if (!ai_active_reg) begin
        if (abort_pin) begin
          ai_active_reg <= 1'b1;
          ai_valid_reg  <= quiet_now && (quiet_run_reg >= QUIET_LIMIT);
          ai_cnt_reg    <= CNT_W'(1);
        end
      end else begin
        ai_valid_reg <= ai_valid_reg && quiet_now;
        if (ai_cnt_reg != CNT_MAX) ai_cnt_reg <= ai_cnt_reg + 1'b1;
      end
    end
  end

`ifndef ZDMA_CHK_NO_ASSERT
  // ---------------------------------------------------------------------------------------
  // After reset: idle, no ending, status NONE.
  a_reset_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
    !reset_prev_reg || (!busy && !done && !error && (status == ST_NONE) && !start_ignored &&
                        (hs_state == HS_IDLE) && (ctl_state == CTL_IDLE) &&
                        (mst_state == MST_IDLE) && (m_htrans == TR_IDLE)));

  // Status levels and endings.
  a_end_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) !(done && error));
  a_done_class :
  assert property (@(posedge clk) disable iff (!rst_n)
    !done || (status == ST_OK) || (status == ST_ZERO) || (status == ST_ABORTED));
  a_error_class :
  assert property (@(posedge clk) disable iff (!rst_n)
    !error || (status == ST_MISALIGNED) || (status == ST_RANGE) || (status == ST_BUS_ERROR));
  a_status_none :
  assert property (@(posedge clk) disable iff (!rst_n) done || error || (status == ST_NONE));
  a_busy_no_ending :
  assert property (@(posedge clk) disable iff (!rst_n)
    !busy || (!done && !error && (status == ST_NONE)));
  // An accepted start in t: CHECK in t+1, busy, no ending yet, no request and no bus traffic;
  // CHECK in no other cycle.
  a_check_state :
  assert property (@(posedge clk) disable iff (!rst_n)
    !in_check || (busy && (ctl_state == CTL_CHECK) && (hs_state == HS_IDLE) &&
                  (mst_state == MST_IDLE) && (m_htrans == TR_IDLE)));
  a_check_only_after_start :
  assert property (@(posedge clk) disable iff (!rst_n) (ctl_state != CTL_CHECK) || in_check);
  // The validation ending is posted in t+2, from the command of t (a start in CHECK is not
  // taken); otherwise the copy runs, the requester still idle in t+2.
  a_check_ending :
  assert property (@(posedge clk) disable iff (!rst_n)
    !post_check_reg || (val_status_reg == ST_NONE) ||
    (!busy && (done || error) && (status == val_status_reg)));
  a_check_runs :
  assert property (@(posedge clk) disable iff (!rst_n)
    !post_check_reg || (val_status_reg != ST_NONE) ||
    (busy && (ctl_state == CTL_RD_REQ) && (hs_state == HS_IDLE) && (m_htrans == TR_IDLE)));
  // The first request: the requester in REQ in t+3, unless an abort came in t+2.
  a_check_first_request :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(post_check_prev_reg && (val_status_prev_reg == ST_NONE)) || abort_prev_reg ||
    (hs_state == HS_REQ));
  // A start in the CHECK cycle is ignored and flagged in the next cycle.
  a_check_start_ignored :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(post_check_reg && start_prev_reg) || start_ignored);
  a_busy_rise :
  assert property (@(posedge clk) disable iff (!rst_n)
    busy_prev_reg || !busy || start_acc_prev_reg);
  // The ending of a running transfer: BUS_ERROR over ABORTED over OK.
  a_run_ending :
  assert property (@(posedge clk) disable iff (!rst_n)
    !busy_fell || post_check_reg || ((done || error) && (status == end_status)));
  a_run_ok_all_copied :
  assert property (@(posedge clk) disable iff (!rst_n)
    !busy_fell || (status != ST_OK) || (left_reg == '0));
  a_levels_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    start_acc_prev_reg || busy_fell ||
    ((done == done_prev_reg) && (error == error_prev_reg) && (status == status_prev_reg)));
  a_ignored_set :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(start_prev_reg && busy_prev_reg) || start_ignored);
  a_ignored_clear :
  assert property (@(posedge clk) disable iff (!rst_n) !start_acc_prev_reg || !start_ignored);
  a_ignored_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    start_prev_reg || (start_ignored == ignored_prev_reg));
  // Not busy: no request, no ownership, no bus traffic; control and master idle.
  a_idle_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
    busy || ((hs_state == HS_IDLE) && (m_htrans == TR_IDLE) && (ctl_state == CTL_IDLE) &&
             (mst_state == MST_IDLE)));

  // Arbiter side.
  a_req_state :
  assert property (@(posedge clk) disable iff (!rst_n) arb_req == (hs_state == HS_REQ));
  a_own_state :
  assert property (@(posedge clk) disable iff (!rst_n) arb_own == (hs_state == HS_OWN));
  a_cancel_cause :
  assert property (@(posedge clk) disable iff (!rst_n)
    !arb_cancel || (!arb_taken && (abort_pin || abort_seen_reg || abort_at_start_reg)));
  // No request in a cycle with abort high, and none once an abort is remembered.
  a_abort_no_request :
  assert property (@(posedge clk) disable iff (!rst_n)
    !((hs_prev_reg == HS_IDLE) && (hs_state == HS_REQ)) ||
    (!abort_prev_reg && !abort_seen_reg && !abort_at_start_reg));
  a_ctl_legal :
  assert property (@(posedge clk) disable iff (!rst_n) ctl_state <= CTL_CHECK);
  a_mst_legal :
  assert property (@(posedge clk) disable iff (!rst_n) mst_state <= MST_HANDBACK);

  // AHB-Lite master rules.
  a_no_busy_trans :
  assert property (@(posedge clk) disable iff (!rst_n) m_htrans != TR_BUSY);
  a_idle_unless_own :
  assert property (@(posedge clk) disable iff (!rst_n) arb_own || (m_htrans == TR_IDLE));
  a_own_covers_data :
  assert property (@(posedge clk) disable iff (!rst_n) arb_own || !dphase_reg);
  // Held while HREADY is low; the second ERROR cycle may cancel the phase (checked below).
  a_addr_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    !addr_held || (hresp_prev_reg == RESP_ERROR) ||
    ((m_htrans == htrans_prev_reg) && (m_haddr == haddr_prev_reg) &&
     (m_hburst == hburst_prev_reg) && (m_hsize == hsize_prev_reg) &&
     (m_hwrite == hwrite_prev_reg) && (m_hprot == hprot_prev_reg)));
  a_hwdata_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(dphase_write_prev_reg && !hready_prev_reg) || (m_hwdata == hwdata_prev_reg));
  a_err_second_idle :
  assert property (@(posedge clk) disable iff (!rst_n) !err_second || (m_htrans == TR_IDLE));
  a_err_ending :
  assert property (@(posedge clk) disable iff (!rst_n)
    !err_end_reg || (!busy && error && (status == ST_BUS_ERROR)));
  a_nonseq_first :
  assert property (@(posedge clk) disable iff (!rst_n)
    (m_htrans != TR_NONSEQ) || ((ten_beats_reg == '0) && !ten_closed_reg));
  a_seq_follows :
  assert property (@(posedge clk) disable iff (!rst_n)
    (m_htrans != TR_SEQ) || ((ten_beats_reg != '0) && !ten_closed_reg &&
                             (m_haddr == last_addr_reg + WB_ADDR) &&
                             (m_hburst == burst_hburst_reg) && (m_hwrite == burst_hwrite_reg)));
  a_beats_max :
  assert property (@(posedge clk) disable iff (!rst_n)
    (m_htrans != TR_SEQ) || (ten_beats_reg < burst_beats));
  a_hburst_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
    (m_htrans != TR_NONSEQ) || (m_hburst == BU_SINGLE) || (m_hburst == BU_INCR) ||
    (((m_hburst == BU_INCR4) || (m_hburst == BU_INCR8) || (m_hburst == BU_INCR16)) &&
     (hburst_len <= BEAT_BURST_MAX)));
  // A burst closes with exactly its beats unless an abort or an ERROR cut it; INCR is used
  // only for counts that have no fixed-length type.
  a_beats_exact :
  assert property (@(posedge clk) disable iff (!rst_n)
    !burst_close || burst_cut ||
    ((burst_hburst_reg == BU_INCR) ? ((ten_beats_reg != BEAT_ONE) &&
                                      (ten_beats_reg != BEAT_FOUR) &&
                                      (ten_beats_reg != BEAT_EIGHT) &&
                                      (ten_beats_reg != BEAT_SIXTEEN)) :
                                     (ten_beats_reg == burst_beats)));
  // With the increment rule, a SEQ beat at a 1 KB boundary is the only way to cross one.
  a_no_kb_cross :
  assert property (@(posedge clk) disable iff (!rst_n)
    (m_htrans != TR_SEQ) || (m_haddr[KB_LOG-1:0] != '0));
  a_addr_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) !addr_active || (m_haddr[WB_LOG-1:0] == '0));
  a_hsize_word :
  assert property (@(posedge clk) disable iff (!rst_n) !addr_active || (m_hsize == HSIZE_WORD));
  a_hprot_data :
  assert property (@(posedge clk) disable iff (!rst_n) m_hprot == HPROT_DATA);

  // Chunk plan: a read burst of N beats from the next source address, then a write burst of
  // the same beats to the next destination address.
  a_plan_first_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
    (m_htrans != TR_NONSEQ) || ((m_hwrite == expect_write_reg) && (m_haddr == tenure_addr) &&
                                (tenure_plan != '0) && (m_hburst == tenure_hburst)));
  a_plan_beats :
  assert property (@(posedge clk) disable iff (!rst_n)
    !burst_close || burst_cut || (ten_beats_reg == burst_plan_reg));

  // Aborts: no new address phase once an abort is remembered (the one on the bus completes;
  // an abort in the very cycle of the grant may still let beat 0 out).
  a_abort_no_new_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
    !addr_fresh || !abort_seen_reg ||
    ((m_htrans == TR_NONSEQ) && grant_take_prev_reg && !abort_seen_prev_reg));
  a_abort_quick_ending :
  assert property (@(posedge clk) disable iff (!rst_n) !quick_end_reg || (!busy && done));
  a_handback_own :
  assert property (@(posedge clk) disable iff (!rst_n)
    !handback_own_reg || ((hs_state == HS_OWN) && (m_htrans == TR_IDLE)));
  a_handback_ending :
  assert property (@(posedge clk) disable iff (!rst_n)
    !handback_end_reg || (!busy && done && (status == ST_ABORTED)));

  // Latency: abort-to-idle within L_AI, and a tenure of at most BURST_MAX + 1 cycles plus its
  // wait states (the arbiter's tenure bound T at a zero-wait slave).
`ifndef ZDMA_CHK_NO_LATENCY
  a_abort_to_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(ai_active_reg && ai_valid_reg && busy) || (ai_cnt_reg < LAT_AI_CNT));
`endif
  // The tenure bound stays in runs without the latency bounds.
  a_tenure_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
    !arb_own || (ten_ready_reg <= BEAT_BURST_MAX));
`endif

  // ---------------------------------------------------------------------------------------
  // Covers: states and transitions of the transfer control and the AHB master.
  c_ctl_idle :
  cover property (@(posedge clk) disable iff (!rst_n) ctl_state == CTL_IDLE);
  c_ctl_rd_req :
  cover property (@(posedge clk) disable iff (!rst_n) ctl_state == CTL_RD_REQ);
  c_ctl_rd_burst :
  cover property (@(posedge clk) disable iff (!rst_n) ctl_state == CTL_RD_BURST);
  c_ctl_wr_req :
  cover property (@(posedge clk) disable iff (!rst_n) ctl_state == CTL_WR_REQ);
  c_ctl_wr_burst :
  cover property (@(posedge clk) disable iff (!rst_n) ctl_state == CTL_WR_BURST);
  c_ctl_check :
  cover property (@(posedge clk) disable iff (!rst_n) ctl_state == CTL_CHECK);
  c_ctl_idle_check :
  cover property (@(posedge clk) disable iff (!rst_n)
    (ctl_prev_reg == CTL_IDLE) && (ctl_state == CTL_CHECK));
  c_ctl_check_rd_req :
  cover property (@(posedge clk) disable iff (!rst_n)
    (ctl_prev_reg == CTL_CHECK) && (ctl_state == CTL_RD_REQ));
  c_ctl_check_idle :
  cover property (@(posedge clk) disable iff (!rst_n)
    (ctl_prev_reg == CTL_CHECK) && (ctl_state == CTL_IDLE));
  c_ctl_rd_req_burst :
  cover property (@(posedge clk) disable iff (!rst_n)
    (ctl_prev_reg == CTL_RD_REQ) && (ctl_state == CTL_RD_BURST));
  c_ctl_rd_req_idle :
  cover property (@(posedge clk) disable iff (!rst_n)
    (ctl_prev_reg == CTL_RD_REQ) && (ctl_state == CTL_IDLE));
  c_ctl_rd_burst_wr_req :
  cover property (@(posedge clk) disable iff (!rst_n)
    (ctl_prev_reg == CTL_RD_BURST) && (ctl_state == CTL_WR_REQ));
  c_ctl_rd_burst_idle :
  cover property (@(posedge clk) disable iff (!rst_n)
    (ctl_prev_reg == CTL_RD_BURST) && (ctl_state == CTL_IDLE));
  c_ctl_wr_req_burst :
  cover property (@(posedge clk) disable iff (!rst_n)
    (ctl_prev_reg == CTL_WR_REQ) && (ctl_state == CTL_WR_BURST));
  c_ctl_wr_req_idle :
  cover property (@(posedge clk) disable iff (!rst_n)
    (ctl_prev_reg == CTL_WR_REQ) && (ctl_state == CTL_IDLE));
  c_ctl_wr_burst_rd_req :
  cover property (@(posedge clk) disable iff (!rst_n)
    (ctl_prev_reg == CTL_WR_BURST) && (ctl_state == CTL_RD_REQ));
  c_ctl_wr_burst_idle :
  cover property (@(posedge clk) disable iff (!rst_n)
    (ctl_prev_reg == CTL_WR_BURST) && (ctl_state == CTL_IDLE));
  c_mst_idle :
  cover property (@(posedge clk) disable iff (!rst_n) mst_state == MST_IDLE);
  c_mst_addr :
  cover property (@(posedge clk) disable iff (!rst_n) mst_state == MST_ADDR);
  c_mst_last :
  cover property (@(posedge clk) disable iff (!rst_n) mst_state == MST_LAST);
  c_mst_err :
  cover property (@(posedge clk) disable iff (!rst_n) mst_state == MST_ERR);
  c_mst_handback :
  cover property (@(posedge clk) disable iff (!rst_n) mst_state == MST_HANDBACK);
  c_mst_idle_addr :
  cover property (@(posedge clk) disable iff (!rst_n)
    (mst_prev_reg == MST_IDLE) && (mst_state == MST_ADDR));
  c_mst_addr_last :
  cover property (@(posedge clk) disable iff (!rst_n)
    (mst_prev_reg == MST_ADDR) && (mst_state == MST_LAST));
  c_mst_addr_err :
  cover property (@(posedge clk) disable iff (!rst_n)
    (mst_prev_reg == MST_ADDR) && (mst_state == MST_ERR));
  c_mst_last_err :
  cover property (@(posedge clk) disable iff (!rst_n)
    (mst_prev_reg == MST_LAST) && (mst_state == MST_ERR));
  c_mst_last_idle :
  cover property (@(posedge clk) disable iff (!rst_n)
    (mst_prev_reg == MST_LAST) && (mst_state == MST_IDLE));
  c_mst_err_idle :
  cover property (@(posedge clk) disable iff (!rst_n)
    (mst_prev_reg == MST_ERR) && (mst_state == MST_IDLE));
  c_mst_idle_handback :
  cover property (@(posedge clk) disable iff (!rst_n)
    (mst_prev_reg == MST_IDLE) && (mst_state == MST_HANDBACK));
  c_mst_handback_idle :
  cover property (@(posedge clk) disable iff (!rst_n)
    (mst_prev_reg == MST_HANDBACK) && (mst_state == MST_IDLE));

  // Each burst type, in each direction.
  c_burst_single :
  cover property (@(posedge clk) disable iff (!rst_n)
    addr_accept && (m_htrans == TR_NONSEQ) && (m_hburst == BU_SINGLE));
  c_burst_incr :
  cover property (@(posedge clk) disable iff (!rst_n)
    addr_accept && (m_htrans == TR_NONSEQ) && (m_hburst == BU_INCR));
  if (BURST_MAX >= 4) begin : g_cover_incr4
    c_burst_incr4 :
    cover property (@(posedge clk) disable iff (!rst_n)
      addr_accept && (m_htrans == TR_NONSEQ) && (m_hburst == BU_INCR4));
  end
  if (BURST_MAX >= 8) begin : g_cover_incr8
    c_burst_incr8 :
    cover property (@(posedge clk) disable iff (!rst_n)
      addr_accept && (m_htrans == TR_NONSEQ) && (m_hburst == BU_INCR8));
  end
  if (BURST_MAX >= 16) begin : g_cover_incr16
    c_burst_incr16 :
    cover property (@(posedge clk) disable iff (!rst_n)
      addr_accept && (m_htrans == TR_NONSEQ) && (m_hburst == BU_INCR16));
    // Abort on the last beat of INCR16: beat 15 on the address bus.
    c_abort_last_incr16 :
    cover property (@(posedge clk) disable iff (!rst_n)
      busy && abort_pin && (m_htrans == TR_SEQ) && (burst_hburst_reg == BU_INCR16) &&
      (ten_beats_reg == BEAT_FIFTEEN));
  end
  c_read_burst_done :
  cover property (@(posedge clk) disable iff (!rst_n) burst_close && !burst_hwrite_reg);
  c_write_burst_done :
  cover property (@(posedge clk) disable iff (!rst_n) burst_close && burst_hwrite_reg);
  // A burst cut short by the 1 KB boundary.
  c_kb_split :
  cover property (@(posedge clk) disable iff (!rst_n)
    burst_close && (last_addr_reg[KB_LOG-1:0] == KB_LAST_WORD) &&
    (ten_beats_reg < BEAT_BURST_MAX) && (left_reg > COUNT_W'(ten_beats_reg)));
  c_write_wait :
  cover property (@(posedge clk) disable iff (!rst_n) dphase_write_reg && !m_hready);

  // ERROR on the first beat, and on a later beat; the next address phase shown in its first cycle.
  c_err_first_beat :
  cover property (@(posedge clk) disable iff (!rst_n) err_own_first && dphase_first_reg);
  c_err_later_beat :
  cover property (@(posedge clk) disable iff (!rst_n) err_own_first && !dphase_first_reg);
  c_err_next_phase :
  cover property (@(posedge clk) disable iff (!rst_n) err_own_first && addr_active);

  // Endings and the ignored start.
  c_done_ok :
  cover property (@(posedge clk) disable iff (!rst_n) busy_fell && done && (status == ST_OK));
  c_done_zero :
  cover property (@(posedge clk) disable iff (!rst_n)
    post_check_reg && done && (status == ST_ZERO));
  c_done_aborted :
  cover property (@(posedge clk) disable iff (!rst_n) busy_fell && done && (status == ST_ABORTED));
  c_done_aborted_check :
  cover property (@(posedge clk) disable iff (!rst_n)
    post_check_reg && done && (status == ST_ABORTED));
  c_error_misaligned :
  cover property (@(posedge clk) disable iff (!rst_n)
    post_check_reg && error && (status == ST_MISALIGNED));
  c_error_range :
  cover property (@(posedge clk) disable iff (!rst_n)
    post_check_reg && error && (status == ST_RANGE));
  // Aborts around validation: in the start cycle, in CHECK, and in CHECK with a validation
  // error that wins over it.
  c_abort_at_start :
  cover property (@(posedge clk) disable iff (!rst_n) start_acc && abort_pin && (validate(
      src_addr, dst_addr, word_count
  ) == ST_NONE));
  c_abort_in_check :
  cover property (@(posedge clk) disable iff (!rst_n)
    in_check && abort_pin && !abort_at_start_reg && (cmd_status == ST_NONE));
  c_abort_in_check_error :
  cover property (@(posedge clk) disable iff (!rst_n)
    in_check && abort_pin && ((cmd_status == ST_MISALIGNED) || (cmd_status == ST_RANGE)));
  c_start_in_check :
  cover property (@(posedge clk) disable iff (!rst_n) start && (ctl_state == CTL_CHECK));
  c_error_bus :
  cover property (@(posedge clk) disable iff (!rst_n)
    busy_fell && error && (status == ST_BUS_ERROR));
  c_start_ignored :
  cover property (@(posedge clk) disable iff (!rst_n) start && busy);

  // Aborts in each requester phase, the grant handed back, and the tight L_AI.
  c_abort_idle_between :
  cover property (@(posedge clk) disable iff (!rst_n) busy && abort_pin && (hs_state == HS_IDLE));
  c_abort_req :
  cover property (@(posedge clk) disable iff (!rst_n) busy && abort_pin && (hs_state == HS_REQ));
  c_abort_wait_untaken :
  cover property (@(posedge clk) disable iff (!rst_n)
    busy && abort_pin && (hs_state == HS_WAIT) && !arb_taken);
  c_abort_wait_taken :
  cover property (@(posedge clk) disable iff (!rst_n)
    busy && abort_pin && (hs_state == HS_WAIT) && arb_taken && !arb_gnt);
  c_abort_mid_burst :
  cover property (@(posedge clk) disable iff (!rst_n) busy && abort_pin && arb_own && addr_active);
  c_handback :
  cover property (@(posedge clk) disable iff (!rst_n) handback_end_reg);
  c_abort_to_idle_tight :
  cover property (@(posedge clk) disable iff (!rst_n)
    busy_fell && ai_active_reg && ai_valid_reg && (ai_cnt_reg == LAT_AI_CNT));
  c_tenure_longest :
  cover property (@(posedge clk) disable iff (!rst_n) arb_own && (ten_ready_reg == BEAT_BURST_MAX));

endmodule
