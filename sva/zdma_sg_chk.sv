// Checker of zdma_sg, written from its specification: the walk state machine, the endings and
// status levels, the channel side, the jobs and their bus traffic, completed and irq, and the
// AHB-Lite master rules on the fetcher's port. It reads pins only: a model of the walk follows
// the descriptors from the fetch data and the jobs from the requester's state, and each
// transition is checked in the cycle after it, once the requester shows whether a tenure ended.
`include "zdma_sg_defs.vh"
module zdma_sg_chk #(
    parameter int HDATA_W     = 32,
    parameter int COMPLETED_W = 16
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic [     `ZDMA_ADDR_W-1:0] head_addr,
    input logic                         start,
    input logic                         abort,
    input logic                         busy,
    input logic                         done,
    input logic                         error,
    input logic [`ZDMA_SG_STATUS_W-1:0] status,
    input logic                         start_ignored,
    input logic                         irq,
    input logic [      COMPLETED_W-1:0] completed,
    input logic [     `ZDMA_ADDR_W-1:0] desc_addr,
    input logic [     `ZDMA_ADDR_W-1:0] chan_src_addr,
    input logic [     `ZDMA_ADDR_W-1:0] chan_dst_addr,
    input logic [ `ZDMA_SG_COUNT_W-1:0] chan_word_count,
    input logic                         chan_start,
    input logic                         chan_abort,
    input logic                         chan_busy,
    input logic                         chan_done,
    input logic                         chan_error,
    input logic [   `ZDMA_STATUS_W-1:0] chan_status,
    input logic [     `ZDMA_ADDR_W-1:0] m_haddr,
    input logic [                  1:0] m_htrans,
    input logic [                  2:0] m_hburst,
    input logic [                  2:0] m_hsize,
    input logic                         m_hwrite,
    input logic [                  3:0] m_hprot,
    input logic [          HDATA_W-1:0] m_hwdata,
    input logic [          HDATA_W-1:0] m_hrdata,
    input logic                         m_hready,
    input logic                         m_hresp,
    input logic                         arb_req,
    input logic                         arb_cancel,
    input logic                         arb_own,
    input logic                         arb_gnt,
    input logic                         arb_taken,
    input logic [ `ZDMA_HS_STATE_W-1:0] hs_state,
    input logic [ `ZDMA_SG_STATE_W-1:0] sg_state
);

  localparam int ST_W = `ZDMA_SG_STATE_W;
  localparam int CODE_W = `ZDMA_SG_STATUS_W;
  localparam int ADDR_W = `ZDMA_ADDR_W;
  localparam int AL_W = `ZDMA_SG_ALIGN_BITS;
  localparam logic [ST_W-1:0] S_IDLE = `ZDMA_SG_S_IDLE;
  localparam logic [ST_W-1:0] S_CHECK = `ZDMA_SG_S_CHECK;
  localparam logic [ST_W-1:0] S_FETCH = `ZDMA_SG_S_FETCH;
  localparam logic [ST_W-1:0] S_START = `ZDMA_SG_S_START;
  localparam logic [ST_W-1:0] S_COPY = `ZDMA_SG_S_COPY;
  localparam logic [ST_W-1:0] S_WAIT = `ZDMA_SG_S_WAIT;
  localparam logic [ST_W-1:0] S_LAST = `ZDMA_SG_S_LAST;
  localparam logic [ST_W-1:0] S_STOP = `ZDMA_SG_S_STOP;
  localparam logic [CODE_W-1:0] ST_NONE = `ZDMA_SG_ST_NONE;
  localparam logic [CODE_W-1:0] ST_OK = `ZDMA_SG_ST_OK;
  localparam logic [CODE_W-1:0] ST_ZERO = `ZDMA_SG_ST_ZERO;
  localparam logic [CODE_W-1:0] ST_ABORTED = `ZDMA_SG_ST_ABORTED;
  localparam logic [CODE_W-1:0] ST_MISALIGNED = `ZDMA_SG_ST_MISALIGNED;
  localparam logic [CODE_W-1:0] ST_RANGE = `ZDMA_SG_ST_RANGE;
  localparam logic [CODE_W-1:0] ST_BUS_ERROR = `ZDMA_SG_ST_BUS_ERROR;
  localparam logic [CODE_W-1:0] ST_FETCH_ERROR = `ZDMA_SG_ST_FETCH_ERROR;
  localparam logic [CODE_W-1:0] ST_WB_ERROR = `ZDMA_SG_ST_WB_ERROR;
  localparam logic [CODE_W-1:0] ST_DESC_MISALIGNED = `ZDMA_SG_ST_DESC_MISALIGNED;
  localparam logic [`ZDMA_HS_STATE_W-1:0] HS_IDLE = `ZDMA_HS_IDLE;
  localparam logic [`ZDMA_HS_STATE_W-1:0] HS_REQ = `ZDMA_HS_REQ;
  localparam logic [`ZDMA_HS_STATE_W-1:0] HS_WAIT = `ZDMA_HS_WAIT;
  localparam logic [`ZDMA_HS_STATE_W-1:0] HS_OWN = `ZDMA_HS_OWN;
  localparam logic [1:0] TR_IDLE = `ZDMA_HTRANS_IDLE;
  localparam logic [1:0] TR_NONSEQ = `ZDMA_HTRANS_NONSEQ;
  localparam logic [1:0] TR_SEQ = `ZDMA_HTRANS_SEQ;
  localparam logic [1:0] TR_BUSY = 2'b01;
  localparam logic [2:0] BU_SINGLE = `ZDMA_HBURST_SINGLE;
  localparam logic [2:0] BU_INCR = `ZDMA_HBURST_INCR;
  localparam logic [2:0] BU_INCR4 = `ZDMA_HBURST_INCR4;
  localparam logic [2:0] HSIZE_WORD = (HDATA_W == 64) ? `ZDMA_HSIZE_64 : `ZDMA_HSIZE_32;
  localparam logic [3:0] HPROT_DATA = `ZDMA_HPROT_DATA;
  localparam logic RESP_ERROR = `ZDMA_HRESP_ERROR;

  // A fetch: INCR4 of 32-bit words, or INCR of two 64-bit words, at the descriptor's address;
  // a write-back: one SINGLE write at the descriptor's STATUS word.
  localparam int WB = HDATA_W / 8;
  localparam logic [ADDR_W-1:0] WB_ADDR = WB[ADDR_W-1:0];
  localparam int BEAT_W = 3;
  localparam int B_F = (HDATA_W == 64) ? 2 : 4;
  localparam logic [BEAT_W-1:0] BEATS_FETCH = BEAT_W'(B_F);
  localparam logic [BEAT_W-1:0] BEATS_WB = 3'd1;
  localparam logic [BEAT_W-1:0] BEAT_MAX = '1;
  localparam logic [BEAT_W-1:0] BEAT_0 = 3'd0;
  localparam logic [BEAT_W-1:0] BEAT_1 = 3'd1;
  localparam logic [BEAT_W-1:0] BEAT_2 = 3'd2;
  localparam logic [BEAT_W-1:0] BEAT_3 = 3'd3;
  localparam logic [2:0] FETCH_HBURST = (HDATA_W == 64) ? BU_INCR : BU_INCR4;
  localparam logic [ADDR_W-1:0] OFS_STATUS = `ZDMA_SG_OFS_STATUS;
  localparam int CTRL_W = `ZDMA_SG_CTRL_IRQ + 1;
  localparam logic [COMPLETED_W-1:0] COMPLETED_MAX = '1;
  localparam int CNT_W = 2;
  localparam logic [CNT_W-1:0] CHAIN_THREE = CNT_W'(3);

  // Rows of the transition table, in its order, for the row covers.
  localparam int ROW_W = 5;
  localparam logic [ROW_W-1:0] R_IDLE_START = 5'd0;
  localparam logic [ROW_W-1:0] R_IDLE_STAY = 5'd1;
  localparam logic [ROW_W-1:0] R_CHECK_MIS = 5'd2;
  localparam logic [ROW_W-1:0] R_CHECK_ABORT = 5'd3;
  localparam logic [ROW_W-1:0] R_CHECK_FETCH = 5'd4;
  localparam logic [ROW_W-1:0] R_FETCH_ABORT = 5'd5;
  localparam logic [ROW_W-1:0] R_FETCH_ERR = 5'd6;
  localparam logic [ROW_W-1:0] R_FETCH_OK = 5'd7;
  localparam logic [ROW_W-1:0] R_FETCH_STAY = 5'd8;
  localparam logic [ROW_W-1:0] R_START_ABORT = 5'd9;
  localparam logic [ROW_W-1:0] R_START_COPY = 5'd10;
  localparam logic [ROW_W-1:0] R_COPY_ABORT = 5'd11;
  localparam logic [ROW_W-1:0] R_COPY_WB_ERR = 5'd12;
  localparam logic [ROW_W-1:0] R_COPY_CH_ERR_END = 5'd13;
  localparam logic [ROW_W-1:0] R_COPY_CH_ERR_WAIT = 5'd14;
  localparam logic [ROW_W-1:0] R_COPY_START = 5'd15;
  localparam logic [ROW_W-1:0] R_COPY_LAST = 5'd16;
  localparam logic [ROW_W-1:0] R_COPY_WAIT = 5'd17;
  localparam logic [ROW_W-1:0] R_COPY_STAY = 5'd18;
  localparam logic [ROW_W-1:0] R_WAIT_ABORT = 5'd19;
  localparam logic [ROW_W-1:0] R_WAIT_WB_ERR = 5'd20;
  localparam logic [ROW_W-1:0] R_WAIT_CH_ERR = 5'd21;
  localparam logic [ROW_W-1:0] R_WAIT_START = 5'd22;
  localparam logic [ROW_W-1:0] R_WAIT_LAST = 5'd23;
  localparam logic [ROW_W-1:0] R_WAIT_STAY = 5'd24;
  localparam logic [ROW_W-1:0] R_LAST_ABORT = 5'd25;
  localparam logic [ROW_W-1:0] R_LAST_WB_ERR = 5'd26;
  localparam logic [ROW_W-1:0] R_LAST_OK = 5'd27;
  localparam logic [ROW_W-1:0] R_LAST_STAY = 5'd28;
  localparam logic [ROW_W-1:0] R_STOP_IDLE = 5'd29;
  localparam logic [ROW_W-1:0] R_STOP_STAY = 5'd30;

  function automatic logic aligned(input logic [AL_W-1:0] addr_low);
    aligned = (addr_low == '0);
  endfunction

  // The channel's code as the walk takes it: OK and ZERO complete a descriptor, MISALIGNED,
  // RANGE and BUS_ERROR are kept, any other code is taken as BUS_ERROR.
  function automatic logic chan_ok_zero(input logic [`ZDMA_STATUS_W-1:0] code);
    chan_ok_zero = (code == `ZDMA_ST_OK) || (code == `ZDMA_ST_ZERO);
  endfunction
  function automatic logic [CODE_W-1:0] chan_error_code(input logic [`ZDMA_STATUS_W-1:0] code);
    if ((code == `ZDMA_ST_MISALIGNED) || (code == `ZDMA_ST_RANGE) || (code == `ZDMA_ST_BUS_ERROR))
      chan_error_code = {1'b0, code};
    else chan_error_code = ST_BUS_ERROR;
  endfunction

  function automatic logic done_code(input logic [CODE_W-1:0] code);
    done_code = (code == ST_OK) || (code == ST_ABORTED);
  endfunction

  // ---------------------------------------------------------------------------------------
  // The previous cycle, c, seen from this one: pins and the requester.
  logic run_prev_reg;
  logic [ST_W-1:0] st_prev_reg;
  logic [`ZDMA_HS_STATE_W-1:0] hs_prev_reg;
  logic start_prev_reg;
  logic abort_prev_reg;
  logic busy_prev_reg;
  logic done_prev_reg;
  logic error_prev_reg;
  logic [CODE_W-1:0] status_prev_reg;
  logic ignored_prev_reg;
  logic [COMPLETED_W-1:0] completed_prev_reg;
  logic [ADDR_W-1:0] desc_prev_reg;
  logic [ADDR_W-1:0] chan_src_prev_reg;
  logic [ADDR_W-1:0] chan_dst_prev_reg;
  logic [`ZDMA_SG_COUNT_W-1:0] chan_count_prev_reg;
  logic chan_start_prev_reg;
  logic chan_busy_prev_reg;
  logic [`ZDMA_STATUS_W-1:0] chan_status_prev_reg;
  logic [1:0] htrans_prev_reg;
  logic [ADDR_W-1:0] haddr_prev_reg;
  logic [2:0] hburst_prev_reg;
  logic [2:0] hsize_prev_reg;
  logic hwrite_prev_reg;
  logic [3:0] hprot_prev_reg;
  logic [HDATA_W-1:0] hwdata_prev_reg;
  logic hready_prev_reg;
  logic hresp_prev_reg;
  logic dphase_write_prev_reg;
  logic wb_ok_prev_reg;
  logic ch_end_prev_reg;
  logic end_prev_reg;

  // ---------------------------------------------------------------------------------------
  // The fetcher's bus: data phases, and the tenure in progress (cleared while not owning).
  wire addr_active = (m_htrans == TR_NONSEQ) || (m_htrans == TR_SEQ);
  wire addr_accept = addr_active && m_hready;
  wire resp_err = (m_hresp == RESP_ERROR);
  wire addr_held = run_prev_reg && ((htrans_prev_reg == TR_NONSEQ) || (htrans_prev_reg == TR_SEQ)) && !hready_prev_reg;
  wire addr_fresh = addr_active && !addr_held;

  logic dphase_reg;
  logic dphase_write_reg;
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dphase_reg       <= 1'b0;
      dphase_write_reg <= 1'b0;
    end else if (m_hready) begin
      dphase_reg       <= addr_active;
      dphase_write_reg <= addr_active && m_hwrite;
    end
  end
  wire               rd_ok = dphase_reg && !dphase_write_reg && m_hready && !resp_err;
  wire               wb_ok = dphase_reg && dphase_write_reg && m_hready && !resp_err;

  // Beats accepted, an ERROR seen, and the read data of a fetch by beat: SRC, DST, CTRL, NEXT.
  logic [BEAT_W-1:0] ten_beats_reg;
  logic              ten_err_reg;
  logic [BEAT_W-1:0] fb_beats_reg;
  logic [ADDR_W-1:0] fb_src_reg;
  logic [ADDR_W-1:0] fb_dst_reg;
  logic [CTRL_W-1:0] fb_ctrl_reg;
  logic [ADDR_W-1:0] fb_ptr_reg;
  logic [      63:0] rdata_wide;
  if (HDATA_W == 64) begin : g_rdata_64
    assign rdata_wide = m_hrdata;
  end else begin : g_rdata_32
    assign rdata_wide = {32'd0, m_hrdata};
  end
  always_ff @(posedge clk) begin
    if (!rst_n || !arb_own) begin
      ten_beats_reg <= '0;
      ten_err_reg   <= 1'b0;
      fb_beats_reg  <= '0;
    end else begin
      if (addr_accept && (ten_beats_reg != BEAT_MAX)) ten_beats_reg <= ten_beats_reg + 1'b1;
      if (dphase_reg && resp_err) ten_err_reg <= 1'b1;
      if (rd_ok) begin
        if (fb_beats_reg != BEAT_MAX) fb_beats_reg <= fb_beats_reg + 1'b1;
        if (HDATA_W == 64) begin
          if (fb_beats_reg == '0) begin
            fb_src_reg <= rdata_wide[31:0];
            fb_dst_reg <= rdata_wide[63:32];
          end else if (fb_beats_reg == BEAT_1) begin
            fb_ctrl_reg <= rdata_wide[CTRL_W-1:0];
            fb_ptr_reg  <= rdata_wide[63:32];
          end
        end else begin
          case (fb_beats_reg)
            BEAT_0:  fb_src_reg <= rdata_wide[31:0];
            BEAT_1:  fb_dst_reg <= rdata_wide[31:0];
            BEAT_2:  fb_ctrl_reg <= rdata_wide[CTRL_W-1:0];
            BEAT_3:  fb_ptr_reg <= rdata_wide[31:0];
            default: ;
          endcase
        end
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // The walk model. Updated in each cycle y from the pins of y and of y-1, so that in cycle
  // c+1 it holds, for cycle c: the jobs queued in c (queued from the first cycle of the state
  // their transition enters, removed once their requester is back in IDLE), the fetch results
  // and channel endings before c, and the walk's registers.
  logic [ADDR_W-1:0] head_reg;
  logic abort_start_reg;
  logic handed_reg;
  logic [CNT_W-1:0] hand_cnt_reg;
  logic [ADDR_W-1:0] cur_addr_reg;
  logic cur_last_reg;
  logic cur_irq_reg;
  logic [ADDR_W-1:0] cur_ptr_reg;
  logic ch_open_reg;
  logic [CODE_W-1:0] ch_code_reg;
  logic ch_err_reg;
  logic wb_pend_reg;
  logic [ADDR_W-1:0] wb_addr_reg;
  logic [CODE_W-1:0] wb_code_reg;
  logic wb_irq_reg;
  logic f_pend_reg;
  logic [ADDR_W-1:0] f_addr_reg;
  logic [ADDR_W-1:0] fd_addr_reg;
  logic [ADDR_W-1:0] fd_src_reg;
  logic [ADDR_W-1:0] fd_dst_reg;
  logic [CTRL_W-1:0] fd_ctrl_reg;
  logic [ADDR_W-1:0] fd_ptr_reg;
  logic pre_ok_reg;
  logic stop_reg;
  logic [CODE_W-1:0] stop_code_reg;
  logic [ADDR_W-1:0] stop_addr_reg;
  logic abort_seen_reg;
  logic err_seen_reg;

  // Events of this cycle y and of y-1 that the model takes in.
  wire acc_now = start && !busy;
  wire left_c = run_prev_reg && (hs_prev_reg != HS_IDLE) && (hs_state == HS_IDLE);
  wire end_c = left_c && (hs_prev_reg == HS_OWN);
  // bus_error in the burst_end cycle: an ERROR in any data phase of the tenure.
  wire end_err_c = ten_err_reg;
  wire ch_end = ch_open_reg && !chan_busy;
  wire head_wb = wb_pend_reg;
  wire head_f = !wb_pend_reg && f_pend_reg;

  logic [ADDR_W-1:0] head_next;
  logic abort_start_next;
  logic handed_next;
  logic [CNT_W-1:0] hand_cnt_next;
  logic [ADDR_W-1:0] cur_addr_next;
  logic cur_last_next;
  logic cur_irq_next;
  logic [ADDR_W-1:0] cur_ptr_next;
  logic ch_open_next;
  logic [CODE_W-1:0] ch_code_next;
  logic ch_err_next;
  logic wb_pend_next;
  logic [ADDR_W-1:0] wb_addr_next;
  logic [CODE_W-1:0] wb_code_next;
  logic wb_irq_next;
  logic f_pend_next;
  logic [ADDR_W-1:0] f_addr_next;
  logic [ADDR_W-1:0] fd_addr_next;
  logic [ADDR_W-1:0] fd_src_next;
  logic [ADDR_W-1:0] fd_dst_next;
  logic [CTRL_W-1:0] fd_ctrl_next;
  logic [ADDR_W-1:0] fd_ptr_next;
  logic pre_ok_next;
  logic stop_next;
  logic [CODE_W-1:0] stop_code_next;
  logic [ADDR_W-1:0] stop_addr_next;
  logic abort_seen_next;
  logic err_seen_next;
  // The queue after the job that ended in y-1 left, before the jobs of y: empty at a start.
  logic left_over;

  // The expected transition from c = y-1 into y, its ending code and desc_addr, and its row.
  logic [ST_W-1:0] exp_next;
  logic [CODE_W-1:0] exp_code;
  logic [ADDR_W-1:0] exp_addr;
  logic [ROW_W-1:0] exp_row;
  logic exp_held_ok;

  // Terms of the table for cycle c (the model holds the queue of c).
  wire q_any = wb_pend_reg || f_pend_reg;
  wire q_one = wb_pend_reg ^ f_pend_reg;
  wire jobs_ended_c = (!q_any && (hs_prev_reg == HS_IDLE)) || (q_one && end_c);
  wire wb_err_end_c = end_c && head_wb && end_err_c;
  wire f_end_ok_c = end_c && head_f && !end_err_c;
  wire next_usable_c = !cur_last_reg && aligned(
      cur_ptr_reg[AL_W-1:0]
  ) && (pre_ok_reg || f_end_ok_c);
  wire chan_ended_c = !chan_busy_prev_reg;
  wire chan_okzero_c = chan_ok_zero(chan_status_prev_reg);
  wire [ADDR_W-1:0] aborted_addr = handed_reg ? cur_addr_reg : head_reg;

  always_comb begin
    exp_next    = st_prev_reg;
    exp_code    = ST_NONE;
    exp_addr    = '0;
    exp_row     = R_IDLE_STAY;
    exp_held_ok = 1'b0;
    case (st_prev_reg)
      S_IDLE: begin
        if (start_prev_reg) begin
          exp_next = S_CHECK;
          exp_row  = R_IDLE_START;
        end
      end
      S_CHECK: begin
        exp_addr = head_reg;
        if (!aligned(head_reg[AL_W-1:0])) begin
          exp_next = S_IDLE;
          exp_code = ST_DESC_MISALIGNED;
          exp_row  = R_CHECK_MIS;
        end else if (abort_prev_reg || abort_start_reg) begin
          exp_next = S_IDLE;
          exp_code = ST_ABORTED;
          exp_row  = R_CHECK_ABORT;
        end else begin
          exp_next = S_FETCH;
          exp_row  = R_CHECK_FETCH;
        end
      end
      S_FETCH: begin
        exp_addr = head_reg;
        if (abort_prev_reg) begin
          exp_next = S_STOP;
          exp_code = ST_ABORTED;
          exp_row  = R_FETCH_ABORT;
        end else if (end_c && end_err_c) begin
          exp_next = S_IDLE;
          exp_code = ST_FETCH_ERROR;
          exp_row  = R_FETCH_ERR;
        end else if (end_c) begin
          exp_next = S_START;
          exp_row  = R_FETCH_OK;
        end else begin
          exp_row = R_FETCH_STAY;
        end
      end
      S_START: begin
        // The model took the start in c: the descriptor handed over is the current one.
        exp_addr = cur_addr_reg;
        if (abort_prev_reg) begin
          exp_next = S_STOP;
          exp_code = ST_ABORTED;
          exp_row  = R_START_ABORT;
        end else begin
          exp_next = S_COPY;
          exp_row  = R_START_COPY;
        end
      end
      S_COPY: begin
        exp_addr = cur_addr_reg;
        if (abort_prev_reg) begin
          exp_next = S_STOP;
          exp_code = ST_ABORTED;
          exp_row  = R_COPY_ABORT;
        end else if (wb_err_end_c) begin
          exp_next = S_STOP;
          exp_code = ST_WB_ERROR;
          exp_addr = wb_addr_reg;
          exp_row  = R_COPY_WB_ERR;
        end else if (chan_ended_c && !chan_okzero_c && jobs_ended_c) begin
          exp_next = S_IDLE;
          exp_code = chan_error_code(chan_status_prev_reg);
          exp_row  = R_COPY_CH_ERR_END;
        end else if (chan_ended_c && !chan_okzero_c) begin
          exp_next = S_WAIT;
          exp_row  = R_COPY_CH_ERR_WAIT;
        end else if (chan_ended_c && jobs_ended_c && next_usable_c) begin
          exp_next = S_START;
          exp_row  = R_COPY_START;
        end else if (chan_ended_c && jobs_ended_c) begin
          exp_next = S_LAST;
          exp_row  = R_COPY_LAST;
        end else if (chan_ended_c) begin
          exp_next = S_WAIT;
          exp_row  = R_COPY_WAIT;
        end else begin
          exp_row = R_COPY_STAY;
        end
      end
      S_WAIT: begin
        exp_addr = cur_addr_reg;
        if (abort_prev_reg) begin
          exp_next = S_STOP;
          exp_code = ST_ABORTED;
          exp_row  = R_WAIT_ABORT;
        end else if (wb_err_end_c) begin
          exp_next = S_STOP;
          exp_code = ST_WB_ERROR;
          exp_addr = wb_addr_reg;
          exp_row  = R_WAIT_WB_ERR;
        end else if (jobs_ended_c && ch_err_reg) begin
          exp_next = S_IDLE;
          exp_code = ch_code_reg;
          exp_row  = R_WAIT_CH_ERR;
        end else if (jobs_ended_c && next_usable_c) begin
          exp_next = S_START;
          exp_row  = R_WAIT_START;
        end else if (jobs_ended_c) begin
          exp_next = S_LAST;
          exp_row  = R_WAIT_LAST;
        end else begin
          exp_row = R_WAIT_STAY;
        end
      end
      S_LAST: begin
        exp_addr = cur_addr_reg;
        if (abort_prev_reg) begin
          exp_next = S_STOP;
          exp_code = ST_ABORTED;
          exp_row  = R_LAST_ABORT;
        end else if (end_c && end_err_c) begin
          exp_next = S_IDLE;
          exp_code = ST_WB_ERROR;
          exp_addr = wb_addr_reg;
          exp_row  = R_LAST_WB_ERR;
        end else if (end_c) begin
          // The ending held for Dk: done OK after the LAST descriptor, else the pointer that
          // could not be followed.
          exp_next    = S_IDLE;
          exp_row     = R_LAST_OK;
          exp_held_ok = 1'b1;
          if (cur_last_reg) begin
            exp_code = ST_OK;
          end else if (!aligned(cur_ptr_reg[AL_W-1:0])) begin
            exp_code = ST_DESC_MISALIGNED;
            exp_addr = cur_ptr_reg;
          end else begin
            exp_code = ST_FETCH_ERROR;
            exp_addr = cur_ptr_reg;
          end
        end else begin
          exp_row = R_LAST_STAY;
        end
      end
      default: begin
        exp_code = stop_code_reg;
        exp_addr = stop_addr_reg;
        if (!chan_busy_prev_reg && (hs_prev_reg == HS_IDLE)) begin
          exp_next = S_IDLE;
          exp_row  = R_STOP_IDLE;
        end else begin
          exp_row = R_STOP_STAY;
        end
      end
    endcase
    // An abort ends with the last descriptor handed over (head_addr if none); in STOP the
    // address was taken at the first stop.
    if ((exp_code == ST_ABORTED) && (st_prev_reg != S_STOP)) exp_addr = aborted_addr;
  end

  always_comb begin
    head_next        = head_reg;
    abort_start_next = abort_start_reg;
    handed_next      = handed_reg;
    hand_cnt_next    = hand_cnt_reg;
    cur_addr_next    = cur_addr_reg;
    cur_last_next    = cur_last_reg;
    cur_irq_next     = cur_irq_reg;
    cur_ptr_next     = cur_ptr_reg;
    ch_open_next     = ch_open_reg;
    ch_code_next     = ch_code_reg;
    ch_err_next      = ch_err_reg;
    wb_pend_next     = wb_pend_reg;
    wb_addr_next     = wb_addr_reg;
    wb_code_next     = wb_code_reg;
    wb_irq_next      = wb_irq_reg;
    f_pend_next      = f_pend_reg;
    f_addr_next      = f_addr_reg;
    fd_addr_next     = fd_addr_reg;
    fd_src_next      = fd_src_reg;
    fd_dst_next      = fd_dst_reg;
    fd_ctrl_next     = fd_ctrl_reg;
    fd_ptr_next      = fd_ptr_reg;
    pre_ok_next      = pre_ok_reg;
    stop_next        = stop_reg;
    stop_code_next   = stop_code_reg;
    stop_addr_next   = stop_addr_reg;
    abort_seen_next  = abort_seen_reg;
    err_seen_next    = err_seen_reg;
    // The job whose requester went back to IDLE in y-1 leaves the queue; a fetch leaves its
    // descriptor, usable if no beat took ERROR.
    if (left_c) begin
      if (wb_pend_reg) begin
        wb_pend_next = 1'b0;
        if (end_c && end_err_c) err_seen_next = 1'b1;
      end else if (f_pend_reg) begin
        f_pend_next  = 1'b0;
        fd_addr_next = f_addr_reg;
        fd_src_next  = fb_src_reg;
        fd_dst_next  = fb_dst_reg;
        fd_ctrl_next = fb_ctrl_reg;
        fd_ptr_next  = fb_ptr_reg;
        pre_ok_next  = end_c && !end_err_c;
        if (end_c && end_err_c) err_seen_next = 1'b1;
      end
    end
    left_over = wb_pend_next || f_pend_next;
    // The channel's ending of the descriptor it was given.
    if (ch_end) begin
      ch_open_next = 1'b0;
      ch_code_next = chan_ok_zero(chan_status) ? {1'b0, chan_status} : chan_error_code(chan_status);
      ch_err_next = !chan_ok_zero(chan_status);
      if (!chan_ok_zero(chan_status)) err_seen_next = 1'b1;
    end
    if (busy && abort) abort_seen_next = 1'b1;
    // Jobs queued in the first cycle of the state that their transition enters.
    if (run_prev_reg && (st_prev_reg == S_CHECK) && (sg_state == S_FETCH)) begin
      f_pend_next = 1'b1;
      f_addr_next = head_reg;
    end
    if (sg_state == S_START) begin
      if (chan_start && !chan_busy) ch_open_next = 1'b1;
      cur_addr_next = fd_addr_next;
      cur_last_next = fd_ctrl_next[`ZDMA_SG_CTRL_LAST];
      cur_irq_next  = fd_ctrl_next[`ZDMA_SG_CTRL_IRQ];
      cur_ptr_next  = fd_ptr_next;
      handed_next   = 1'b1;
      if (hand_cnt_reg != CHAIN_THREE) hand_cnt_next = hand_cnt_reg + 1'b1;
      pre_ok_next = 1'b0;
      if (handed_reg) begin
        wb_pend_next = 1'b1;
        wb_addr_next = cur_addr_reg;
        wb_code_next = ch_code_reg;
        wb_irq_next  = cur_irq_reg;
      end
      if (!fd_ctrl_next[`ZDMA_SG_CTRL_LAST] && aligned(fd_ptr_next[AL_W-1:0])) begin
        f_pend_next = 1'b1;
        f_addr_next = fd_ptr_next;
      end
    end
    if (run_prev_reg && (sg_state == S_LAST) && (st_prev_reg != S_LAST)) begin
      wb_pend_next = 1'b1;
      wb_addr_next = cur_addr_reg;
      wb_code_next = ch_code_reg;
      wb_irq_next  = cur_irq_reg;
    end
    // A stop drops the queued jobs; a job the requester has taken up stays until it is IDLE.
    if (run_prev_reg && (sg_state == S_STOP) && (st_prev_reg != S_STOP)) begin
      stop_next      = 1'b1;
      stop_code_next = exp_code;
      stop_addr_next = exp_addr;
      if (hs_state == HS_IDLE) begin
        wb_pend_next = 1'b0;
        f_pend_next  = 1'b0;
      end else if (wb_pend_next) begin
        f_pend_next = 1'b0;
      end
    end
    // An accepted start begins a new walk.
    if (acc_now) begin
      head_next        = head_addr;
      abort_start_next = abort;
      handed_next      = 1'b0;
      hand_cnt_next    = '0;
      ch_open_next     = 1'b0;
      wb_pend_next     = 1'b0;
      f_pend_next      = 1'b0;
      pre_ok_next      = 1'b0;
      stop_next        = 1'b0;
      stop_code_next   = ST_NONE;
      abort_seen_next  = 1'b0;
      err_seen_next    = 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_reg        <= '0;
      abort_start_reg <= 1'b0;
      handed_reg      <= 1'b0;
      hand_cnt_reg    <= '0;
      cur_addr_reg    <= '0;
      cur_last_reg    <= 1'b0;
      cur_irq_reg     <= 1'b0;
      cur_ptr_reg     <= '0;
      ch_open_reg     <= 1'b0;
      ch_code_reg     <= ST_NONE;
      ch_err_reg      <= 1'b0;
      wb_pend_reg     <= 1'b0;
      wb_addr_reg     <= '0;
      wb_code_reg     <= ST_NONE;
      wb_irq_reg      <= 1'b0;
      f_pend_reg      <= 1'b0;
      f_addr_reg      <= '0;
      fd_addr_reg     <= '0;
      fd_src_reg      <= '0;
      fd_dst_reg      <= '0;
      fd_ctrl_reg     <= '0;
      fd_ptr_reg      <= '0;
      pre_ok_reg      <= 1'b0;
      stop_reg        <= 1'b0;
      stop_code_reg   <= ST_NONE;
      stop_addr_reg   <= '0;
      abort_seen_reg  <= 1'b0;
      err_seen_reg    <= 1'b0;
    end else begin
      head_reg        <= head_next;
      abort_start_reg <= abort_start_next;
      handed_reg      <= handed_next;
      hand_cnt_reg    <= hand_cnt_next;
      cur_addr_reg    <= cur_addr_next;
      cur_last_reg    <= cur_last_next;
      cur_irq_reg     <= cur_irq_next;
      cur_ptr_reg     <= cur_ptr_next;
      ch_open_reg     <= ch_open_next;
      ch_code_reg     <= ch_code_next;
      ch_err_reg      <= ch_err_next;
      wb_pend_reg     <= wb_pend_next;
      wb_addr_reg     <= wb_addr_next;
      wb_code_reg     <= wb_code_next;
      wb_irq_reg      <= wb_irq_next;
      f_pend_reg      <= f_pend_next;
      f_addr_reg      <= f_addr_next;
      fd_addr_reg     <= fd_addr_next;
      fd_src_reg      <= fd_src_next;
      fd_dst_reg      <= fd_dst_next;
      fd_ctrl_reg     <= fd_ctrl_next;
      fd_ptr_reg      <= fd_ptr_next;
      pre_ok_reg      <= pre_ok_next;
      stop_reg        <= stop_next;
      stop_code_reg   <= stop_code_next;
      stop_addr_reg   <= stop_addr_next;
      abort_seen_reg  <= abort_seen_next;
      err_seen_reg    <= err_seen_next;
    end
  end

  always_ff @(posedge clk) begin
    run_prev_reg          <= rst_n;
    st_prev_reg           <= sg_state;
    hs_prev_reg           <= hs_state;
    start_prev_reg        <= start;
    abort_prev_reg        <= abort;
    busy_prev_reg         <= busy;
    done_prev_reg         <= done;
    error_prev_reg        <= error;
    status_prev_reg       <= status;
    ignored_prev_reg      <= start_ignored;
    completed_prev_reg    <= completed;
    desc_prev_reg         <= desc_addr;
    chan_src_prev_reg     <= chan_src_addr;
    chan_dst_prev_reg     <= chan_dst_addr;
    chan_count_prev_reg   <= chan_word_count;
    chan_start_prev_reg   <= chan_start;
    chan_busy_prev_reg    <= chan_busy;
    chan_status_prev_reg  <= chan_status;
    htrans_prev_reg       <= m_htrans;
    haddr_prev_reg        <= m_haddr;
    hburst_prev_reg       <= m_hburst;
    hsize_prev_reg        <= m_hsize;
    hwrite_prev_reg       <= m_hwrite;
    hprot_prev_reg        <= m_hprot;
    hwdata_prev_reg       <= m_hwdata;
    hready_prev_reg       <= m_hready;
    hresp_prev_reg        <= m_hresp;
    dphase_write_prev_reg <= dphase_write_reg;
    wb_ok_prev_reg        <= wb_ok;
    ch_end_prev_reg       <= ch_end;
    end_prev_reg          <= end_c;
  end

  // Events of c seen from this cycle.
  wire head_aligned = aligned(head_reg[AL_W-1:0]);
  wire haddr_aligned = aligned(m_haddr[AL_W-1:0]);
  wire exp_done = done_code(exp_code);
  wire acc_c = run_prev_reg && start_prev_reg && !busy_prev_reg;
  wire busy_fell = run_prev_reg && busy_prev_reg && !busy;
  wire ending_c = run_prev_reg && (st_prev_reg != S_IDLE) && (exp_next == S_IDLE);
  wire stopped_c = stop_reg || (st_prev_reg == S_STOP) || abort_seen_reg || abort_start_reg;
  wire [COMPLETED_W-1:0] completed_inc = (completed_prev_reg == COMPLETED_MAX) ? COMPLETED_MAX :
      completed_prev_reg + 1'b1;
  wire [COMPLETED_W-1:0] completed_exp = acc_c ? '0 : (wb_ok_prev_reg ? completed_inc : completed_prev_reg);
  wire [HDATA_W-1:0] wb_word = HDATA_W'(wb_code_reg);

`ifndef ZDMA_CHK_NO_ASSERT
  // ---------------------------------------------------------------------------------------
  // Reset: IDLE with HTRANS IDLE from the next cycle, every flag, count and code cleared.
  a_reset_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
    run_prev_reg || ((sg_state == S_IDLE) && !busy && !done && !error && (status == ST_NONE) &&
              !start_ignored && !irq && (completed == '0) && !chan_start && !chan_abort &&
              (m_htrans == TR_IDLE) && (hs_state == HS_IDLE)));

  // ---------------------------------------------------------------------------------------
  // The walk state machine: every transition of the table and no other; busy and the
  // channel's start and abort follow the state.
  a_walk_next :
  assert property (@(posedge clk) disable iff (!rst_n) !run_prev_reg || (sg_state == exp_next));
  a_busy_state :
  assert property (@(posedge clk) disable iff (!rst_n) busy == (sg_state != S_IDLE));
  a_chan_start_state :
  assert property (@(posedge clk) disable iff (!rst_n) chan_start == (sg_state == S_START));
  a_chan_abort_state :
  assert property (@(posedge clk) disable iff (!rst_n) chan_abort == (sg_state == S_STOP));
  // The restart rule s_(k+1) = max(d_k, e_(k+1)) + 1: once the channel has ended Dk with OK or
  // ZERO, the jobs of s_k have ended and D(k+1) is usable, D(k+1) is started in the next cycle.
  a_restart :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(run_prev_reg && !abort_prev_reg && !wb_err_end_c && jobs_ended_c && next_usable_c &&
      (((st_prev_reg == S_COPY) && chan_ended_c && chan_okzero_c) || ((st_prev_reg == S_WAIT) && !ch_err_reg)))
    || (sg_state == S_START));

  // ---------------------------------------------------------------------------------------
  // Endings: one per accepted start, posted the cycle after the transition to IDLE.
  a_busy_rise :
  assert property (@(posedge clk) disable iff (!rst_n) !(run_prev_reg && !busy_prev_reg && busy) || acc_c);
  a_busy_fall_ends :
  assert property (@(posedge clk) disable iff (!rst_n) !busy_fell || (done ^ error));
  a_start_clears :
  assert property (@(posedge clk) disable iff (!rst_n)
    !acc_c || (busy && !done && !error && (status == ST_NONE) && !start_ignored &&
               (completed == '0) && (desc_addr == head_reg)));
  a_busy_no_ending :
  assert property (@(posedge clk) disable iff (!rst_n)
    !busy || (!done && !error && (status == ST_NONE)));
  a_end_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) !(done && error));
  a_done_class :
  assert property (@(posedge clk) disable iff (!rst_n)
    !done || (status == ST_OK) || (status == ST_ABORTED));
  a_error_class :
  assert property (@(posedge clk) disable iff (!rst_n)
    !error || (status == ST_MISALIGNED) || (status == ST_RANGE) || (status == ST_BUS_ERROR) ||
    (status == ST_FETCH_ERROR) || (status == ST_WB_ERROR) || (status == ST_DESC_MISALIGNED));
  a_status_none :
  assert property (@(posedge clk) disable iff (!rst_n) done || error || (status == ST_NONE));
  a_ending_code :
  assert property (@(posedge clk) disable iff (!rst_n)
    !ending_c || (!busy && (done == exp_done) && (error == !exp_done) && (status == exp_code)));
  a_ending_desc_addr :
  assert property (@(posedge clk) disable iff (!rst_n) !ending_c || (desc_addr == exp_addr));
  // The CHECK endings come at start+2, with no request and no bus traffic.
  a_check_ending :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(run_prev_reg && (st_prev_reg == S_CHECK) && (!head_aligned || abort_prev_reg || abort_start_reg)) ||
    (!busy && (status == (head_aligned ? ST_ABORTED : ST_DESC_MISALIGNED)) &&
     (hs_state == HS_IDLE) && (m_htrans == TR_IDLE)));
  a_check_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
    (sg_state != S_CHECK) || ((hs_state == HS_IDLE) && (m_htrans == TR_IDLE)));
  // The levels hold until the next accepted start; desc_addr too while no walk runs.
  a_levels_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    !run_prev_reg || acc_c || busy_fell ||
    ((done == done_prev_reg) && (error == error_prev_reg) && (status == status_prev_reg)));
  a_desc_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(run_prev_reg && (st_prev_reg == S_IDLE) && !start_prev_reg) || (desc_addr == desc_prev_reg));
  // desc_addr in a walk: head_addr from the CHECK cycle, Dk's address from s_k.
  a_desc_walk :
  assert property (@(posedge clk) disable iff (!rst_n)
    !run_prev_reg || ((((st_prev_reg != S_CHECK) && (st_prev_reg != S_FETCH)) || (desc_prev_reg == head_reg)) &&
               (((st_prev_reg != S_START) && (st_prev_reg != S_COPY) && (st_prev_reg != S_WAIT) && (st_prev_reg != S_LAST)) ||
                (desc_prev_reg == cur_addr_reg))));
  // Start while busy is ignored and flagged from the next cycle; abort while idle is ignored.
  a_ignored_set :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(run_prev_reg && start_prev_reg && busy_prev_reg) || start_ignored);
  a_ignored_clear :
  assert property (@(posedge clk) disable iff (!rst_n) !acc_c || !start_ignored);
  a_ignored_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(run_prev_reg && !start_prev_reg) || (start_ignored == ignored_prev_reg));
  a_abort_idle_ignored :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(run_prev_reg && (st_prev_reg == S_IDLE) && abort_prev_reg && !start_prev_reg) ||
    ((sg_state == S_IDLE) && !chan_abort && (hs_state == HS_IDLE)));

  // ---------------------------------------------------------------------------------------
  // Channel side: chan_start only with the channel idle and the previous descriptor ended,
  // with the fetched descriptor's command; never after an abort or an error of this walk; the
  // walk ends only once the channel has ended every descriptor it was given.
  a_chan_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) !chan_start || !chan_busy);
  a_chan_start_ended :
  assert property (@(posedge clk) disable iff (!rst_n) !chan_start || !ch_open_reg);
  a_chan_start_clean :
  assert property (@(posedge clk) disable iff (!rst_n)
    !chan_start || (!abort_seen_reg && !abort_start_reg && !stop_reg && !err_seen_reg &&
                    !(end_c && end_err_c)));
  a_chan_command :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(run_prev_reg && chan_start_prev_reg) || ((chan_src_prev_reg == fd_src_reg) && (chan_dst_prev_reg == fd_dst_reg) &&
                                 (chan_count_prev_reg == fd_ctrl_reg[`ZDMA_SG_COUNT_W-1:0]) &&
                                 (cur_addr_reg == fd_addr_reg)));
  a_idle_chan_ended :
  assert property (@(posedge clk) disable iff (!rst_n) (sg_state != S_IDLE) || !ch_open_reg);

  // ---------------------------------------------------------------------------------------
  // Jobs: need exactly as specified (a job queued, the requester IDLE, no abort, not STOP),
  // one job per tenure in queue order, the bus side idle at every start, none left at the end.
  a_need :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(run_prev_reg && (hs_prev_reg == HS_IDLE)) ||
    ((hs_state == HS_REQ) == (q_any && !abort_prev_reg && (st_prev_reg != S_STOP))));
  a_no_request_after_stop :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(run_prev_reg && (hs_prev_reg == HS_IDLE) && (hs_state == HS_REQ)) || (!stopped_c && !abort_prev_reg));
  a_start_bus_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
    (sg_state != S_START) || ((hs_state == HS_IDLE) && !left_over && (m_htrans == TR_IDLE)));
  a_idle_no_jobs :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(run_prev_reg && (st_prev_reg == S_IDLE)) || (!q_any && (hs_prev_reg == HS_IDLE)));
  a_fetch_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
    !((m_htrans == TR_NONSEQ) && !head_wb) ||
    (f_pend_reg && (m_haddr == f_addr_reg) && haddr_aligned && !m_hwrite &&
     (m_hburst == FETCH_HBURST)));
  a_wb_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
    !((m_htrans == TR_NONSEQ) && head_wb) ||
    ((m_haddr == wb_addr_reg + OFS_STATUS) && m_hwrite && (m_hburst == BU_SINGLE)));
  // The STATUS word, OK or ZERO of the descriptor written back, in every data-phase cycle.
  a_wb_data :
  assert property (@(posedge clk) disable iff (!rst_n)
    !dphase_write_reg || (head_wb && (m_hwdata == wb_word)));
  a_wb_status_code :
  assert property (@(posedge clk) disable iff (!rst_n)
    !dphase_write_reg || (m_hwdata == HDATA_W'(ST_OK)) || (m_hwdata == HDATA_W'(ST_ZERO)));
  // A tenure carries its job's beats, B_F for a fetch and one for a write-back, unless a stop or
  // an ERROR cut it; a fetch then has all its read data.
  a_job_beats :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(end_c && !end_err_c && !stop_reg && (st_prev_reg != S_STOP)) ||
    (head_wb ? (ten_beats_reg == BEATS_WB) :
                 ((ten_beats_reg == BEATS_FETCH) && (fb_beats_reg == BEATS_FETCH))));
  a_seq_count :
  assert property (@(posedge clk) disable iff (!rst_n)
    (m_htrans != TR_SEQ) || (!head_wb && (ten_beats_reg < BEATS_FETCH)));
  // After an abort or a stop no new address phase: the one on the bus completes.
  a_stop_no_new_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(run_prev_reg && addr_fresh) || (!stopped_c && !(abort_prev_reg && busy_prev_reg)));

  // ---------------------------------------------------------------------------------------
  // completed and irq: one more (saturating) the cycle after a write-back's data phase ends
  // OKAY, irq then for a descriptor flagged IRQ; cleared at an accepted start.
  a_completed :
  assert property (@(posedge clk) disable iff (!rst_n) !run_prev_reg || (completed == completed_exp));
  a_irq :
  assert property (@(posedge clk) disable iff (!rst_n)
    !run_prev_reg || (irq == (wb_ok_prev_reg && head_wb && wb_irq_reg)));

  // ---------------------------------------------------------------------------------------
  // Requester pins and the abort it takes (the pin while busy, every STOP cycle); the state
  // table itself is zdma_req_hs_chk's.
  a_req_pin :
  assert property (@(posedge clk) disable iff (!rst_n) arb_req == (hs_state == HS_REQ));
  a_own_pin :
  assert property (@(posedge clk) disable iff (!rst_n) arb_own == (hs_state == HS_OWN));
  a_cancel_cause :
  assert property (@(posedge clk) disable iff (!rst_n)
    !arb_cancel || (!arb_taken && (abort || (sg_state == S_STOP))));
  a_cancel_abort :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(((abort && busy) || (sg_state == S_STOP)) && !arb_taken) || arb_cancel);

  // ---------------------------------------------------------------------------------------
  // AHB-Lite master rules of the channel page on the fetcher's port.
  a_no_busy_trans :
  assert property (@(posedge clk) disable iff (!rst_n) m_htrans != TR_BUSY);
  a_idle_unless_own :
  assert property (@(posedge clk) disable iff (!rst_n) arb_own || (m_htrans == TR_IDLE));
  a_own_covers_data :
  assert property (@(posedge clk) disable iff (!rst_n) arb_own || !dphase_reg);
  a_nonseq_first :
  assert property (@(posedge clk) disable iff (!rst_n)
    (m_htrans != TR_NONSEQ) || (ten_beats_reg == '0));
  a_seq_follows :
  assert property (@(posedge clk) disable iff (!rst_n)
    (m_htrans != TR_SEQ) ||
    (run_prev_reg && ((htrans_prev_reg == TR_NONSEQ) || (htrans_prev_reg == TR_SEQ)) &&
     (!hready_prev_reg || ((m_haddr == haddr_prev_reg + WB_ADDR) && (m_hburst == hburst_prev_reg) &&
                    (m_hwrite == hwrite_prev_reg)))));
  // Held while HREADY is low; the second cycle of an ERROR may withdraw it to IDLE.
  a_addr_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    !addr_held || (hresp_prev_reg == RESP_ERROR) ||
    ((m_htrans == htrans_prev_reg) && (m_haddr == haddr_prev_reg) && (m_hburst == hburst_prev_reg) &&
     (m_hsize == hsize_prev_reg) && (m_hwrite == hwrite_prev_reg) && (m_hprot == hprot_prev_reg)));
  a_hwdata_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(run_prev_reg && dphase_write_prev_reg && !hready_prev_reg) || (m_hwdata == hwdata_prev_reg));
  a_hsize_word :
  assert property (@(posedge clk) disable iff (!rst_n) m_hsize == HSIZE_WORD);
  a_hprot_data :
  assert property (@(posedge clk) disable iff (!rst_n) m_hprot == HPROT_DATA);
`endif

  // ---------------------------------------------------------------------------------------
  // Covers: every state and every row of the transition table.
  c_st_idle :
  cover property (@(posedge clk) disable iff (!rst_n) sg_state == S_IDLE);
  c_st_check :
  cover property (@(posedge clk) disable iff (!rst_n) sg_state == S_CHECK);
  c_st_fetch :
  cover property (@(posedge clk) disable iff (!rst_n) sg_state == S_FETCH);
  c_st_start :
  cover property (@(posedge clk) disable iff (!rst_n) sg_state == S_START);
  c_st_copy :
  cover property (@(posedge clk) disable iff (!rst_n) sg_state == S_COPY);
  c_st_wait :
  cover property (@(posedge clk) disable iff (!rst_n) sg_state == S_WAIT);
  c_st_last :
  cover property (@(posedge clk) disable iff (!rst_n) sg_state == S_LAST);
  c_st_stop :
  cover property (@(posedge clk) disable iff (!rst_n) sg_state == S_STOP);

  wire row_taken = run_prev_reg && (sg_state == exp_next);
  c_row_idle_start :
  cover property (@(posedge clk) disable iff (!rst_n) row_taken && (exp_row == R_IDLE_START));
  c_row_idle_stay :
  cover property (@(posedge clk) disable iff (!rst_n) row_taken && (exp_row == R_IDLE_STAY));
  c_row_check_mis :
  cover property (@(posedge clk) disable iff (!rst_n) row_taken && (exp_row == R_CHECK_MIS));
  c_row_check_abort :
  cover property (@(posedge clk) disable iff (!rst_n) row_taken && (exp_row == R_CHECK_ABORT));
  c_row_check_fetch :
  cover property (@(posedge clk) disable iff (!rst_n) row_taken && (exp_row == R_CHECK_FETCH));
  c_row_fetch_abort :
  cover property (@(posedge clk) disable iff (!rst_n) row_taken && (exp_row == R_FETCH_ABORT));
  c_row_fetch_err :
  cover property (@(posedge clk) disable iff (!rst_n) row_taken && (exp_row == R_FETCH_ERR));
  c_row_fetch_ok :
  cover property (@(posedge clk) disable iff (!rst_n) row_taken && (exp_row == R_FETCH_OK));
  c_row_fetch_stay :
  cover property (@(posedge clk) disable iff (!rst_n) row_taken && (exp_row == R_FETCH_STAY));
  c_row_start_abort :
  cover property (@(posedge clk) disable iff (!rst_n) row_taken && (exp_row == R_START_ABORT));
  c_row_start_copy :
  cover property (@(posedge clk) disable iff (!rst_n) row_taken && (exp_row == R_START_COPY));
  c_row_copy_abort :
  cover property (@(posedge clk) disable iff (!rst_n) row_taken && (exp_row == R_COPY_ABORT));
  c_row_copy_wb_err :
  cover property (@(posedge clk) disable iff (!rst_n) row_taken && (exp_row == R_COPY_WB_ERR));
  c_row_copy_ch_err_end :
  cover property (@(posedge clk) disable iff (!rst_n) row_taken && (exp_row == R_COPY_CH_ERR_END));
  c_row_copy_ch_err_wait :
  cover property (@(posedge clk) disable iff (!rst_n) row_taken && (exp_row == R_COPY_CH_ERR_WAIT));
  c_row_copy_start :
  cover property (@(posedge clk) disable iff (!rst_n) row_taken && (exp_row == R_COPY_START));
  c_row_copy_last :
  cover property (@(posedge clk) disable iff (!rst_n) row_taken && (exp_row == R_COPY_LAST));
  c_row_copy_wait :
  cover property (@(posedge clk) disable iff (!rst_n) row_taken && (exp_row == R_COPY_WAIT));
  c_row_copy_stay :
  cover property (@(posedge clk) disable iff (!rst_n) row_taken && (exp_row == R_COPY_STAY));
  c_row_wait_abort :
  cover property (@(posedge clk) disable iff (!rst_n) row_taken && (exp_row == R_WAIT_ABORT));
  c_row_wait_wb_err :
  cover property (@(posedge clk) disable iff (!rst_n) row_taken && (exp_row == R_WAIT_WB_ERR));
  c_row_wait_ch_err :
  cover property (@(posedge clk) disable iff (!rst_n) row_taken && (exp_row == R_WAIT_CH_ERR));
  c_row_wait_start :
  cover property (@(posedge clk) disable iff (!rst_n) row_taken && (exp_row == R_WAIT_START));
  c_row_wait_last :
  cover property (@(posedge clk) disable iff (!rst_n) row_taken && (exp_row == R_WAIT_LAST));
  c_row_wait_stay :
  cover property (@(posedge clk) disable iff (!rst_n) row_taken && (exp_row == R_WAIT_STAY));
  c_row_last_abort :
  cover property (@(posedge clk) disable iff (!rst_n) row_taken && (exp_row == R_LAST_ABORT));
  c_row_last_wb_err :
  cover property (@(posedge clk) disable iff (!rst_n) row_taken && (exp_row == R_LAST_WB_ERR));
  c_row_last_ok :
  cover property (@(posedge clk) disable iff (!rst_n) row_taken && (exp_row == R_LAST_OK));
  c_row_last_stay :
  cover property (@(posedge clk) disable iff (!rst_n) row_taken && (exp_row == R_LAST_STAY));
  c_row_stop_idle :
  cover property (@(posedge clk) disable iff (!rst_n) row_taken && (exp_row == R_STOP_IDLE));
  c_row_stop_stay :
  cover property (@(posedge clk) disable iff (!rst_n) row_taken && (exp_row == R_STOP_STAY));

  // The three endings held for Dk in LAST.
  c_last_done_ok :
  cover property (@(posedge clk) disable iff (!rst_n)
    row_taken && exp_held_ok && (exp_code == ST_OK));
  c_last_desc_misaligned :
  cover property (@(posedge clk) disable iff (!rst_n)
    row_taken && exp_held_ok && (exp_code == ST_DESC_MISALIGNED));
  c_last_fetch_error :
  cover property (@(posedge clk) disable iff (!rst_n)
    row_taken && exp_held_ok && (exp_code == ST_FETCH_ERROR));

  // Every ending code on the pins.
  wire ending_posted = busy_fell && (done || error);
  c_end_ok :
  cover property (@(posedge clk) disable iff (!rst_n) ending_posted && (status == ST_OK));
  c_end_aborted :
  cover property (@(posedge clk) disable iff (!rst_n) ending_posted && (status == ST_ABORTED));
  c_end_misaligned :
  cover property (@(posedge clk) disable iff (!rst_n) ending_posted && (status == ST_MISALIGNED));
  c_end_range :
  cover property (@(posedge clk) disable iff (!rst_n) ending_posted && (status == ST_RANGE));
  c_end_bus_error :
  cover property (@(posedge clk) disable iff (!rst_n) ending_posted && (status == ST_BUS_ERROR));
  c_end_fetch_error :
  cover property (@(posedge clk) disable iff (!rst_n) ending_posted && (status == ST_FETCH_ERROR));
  c_end_wb_error :
  cover property (@(posedge clk) disable iff (!rst_n) ending_posted && (status == ST_WB_ERROR));
  c_end_desc_misaligned :
  cover property (@(posedge clk) disable iff (!rst_n)
    ending_posted && (status == ST_DESC_MISALIGNED));

  // An abort taken in each busy state, and in the start cycle.
  c_abort_start_cycle :
  cover property (@(posedge clk) disable iff (!rst_n) start && abort && !busy);
  c_abort_check :
  cover property (@(posedge clk) disable iff (!rst_n) abort && (sg_state == S_CHECK));
  c_abort_fetch :
  cover property (@(posedge clk) disable iff (!rst_n) abort && (sg_state == S_FETCH));
  c_abort_start :
  cover property (@(posedge clk) disable iff (!rst_n) abort && (sg_state == S_START));
  c_abort_copy :
  cover property (@(posedge clk) disable iff (!rst_n) abort && (sg_state == S_COPY));
  c_abort_wait :
  cover property (@(posedge clk) disable iff (!rst_n) abort && (sg_state == S_WAIT));
  c_abort_last :
  cover property (@(posedge clk) disable iff (!rst_n) abort && (sg_state == S_LAST));
  c_abort_stop :
  cover property (@(posedge clk) disable iff (!rst_n) abort && (sg_state == S_STOP));
  c_abort_idle :
  cover property (@(posedge clk) disable iff (!rst_n) abort && !start && !busy);

  // The channel's endings as the walk sees them in COPY.
  c_chan_done :
  cover property (@(posedge clk) disable iff (!rst_n)
    (sg_state == S_COPY) && !chan_busy && chan_done);
  c_chan_error :
  cover property (@(posedge clk) disable iff (!rst_n)
    (sg_state == S_COPY) && !chan_busy && chan_error);

  // Activity: a descriptor fetched, a grant given, a hand-off with R = 1 and one after WAIT, a
  // chain of three done OK, a zero count written back, a write-back counted after an abort,
  // irq, start ignored, completed saturating (reached at small COMPLETED_W only).
  c_fetched :
  cover property (@(posedge clk) disable iff (!rst_n) f_end_ok_c && (fb_beats_reg == BEATS_FETCH));
  c_grant :
  cover property (@(posedge clk) disable iff (!rst_n) arb_gnt && (hs_state == HS_WAIT));
  c_restart_one :
  cover property (@(posedge clk) disable iff (!rst_n) run_prev_reg && (sg_state == S_START) && ch_end_prev_reg);
  c_restart_wait :
  cover property (@(posedge clk) disable iff (!rst_n) row_taken && (exp_row == R_WAIT_START));
  c_chain_three_done :
  cover property (@(posedge clk) disable iff (!rst_n)
    ending_c && (exp_code == ST_OK) && (hand_cnt_reg == CHAIN_THREE) && (status == ST_OK));
  c_wb_zero :
  cover property (@(posedge clk) disable iff (!rst_n) wb_ok && (m_hwdata == HDATA_W'(ST_ZERO)));
  c_wb_counted_in_stop :
  cover property (@(posedge clk) disable iff (!rst_n) run_prev_reg && wb_ok_prev_reg && (st_prev_reg == S_STOP));
  c_irq :
  cover property (@(posedge clk) disable iff (!rst_n) irq);
  c_start_ignored :
  cover property (@(posedge clk) disable iff (!rst_n) start && busy);
  c_completed_saturated :
  cover property (@(posedge clk) disable iff (!rst_n)
    run_prev_reg && wb_ok_prev_reg && (completed_prev_reg == COMPLETED_MAX));
  c_second_job_next :
  cover property (@(posedge clk) disable iff (!rst_n)
    run_prev_reg && end_prev_reg && (hs_prev_reg == HS_IDLE) && (hs_state == HS_REQ));

endmodule

bind zdma_sg zdma_sg_chk #(
    .HDATA_W    (HDATA_W),
    .COMPLETED_W(COMPLETED_W)
) u_zdma_sg_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .head_addr      (head_addr),
    .start          (start),
    .abort          (abort),
    .busy           (busy),
    .done           (done),
    .error          (error),
    .status         (status),
    .start_ignored  (start_ignored),
    .irq            (irq),
    .completed      (completed),
    .desc_addr      (desc_addr),
    .chan_src_addr  (chan_src_addr),
    .chan_dst_addr  (chan_dst_addr),
    .chan_word_count(chan_word_count),
    .chan_start     (chan_start),
    .chan_abort     (chan_abort),
    .chan_busy      (chan_busy),
    .chan_done      (chan_done),
    .chan_error     (chan_error),
    .chan_status    (chan_status),
    .m_haddr        (m_haddr),
    .m_htrans       (m_htrans),
    .m_hburst       (m_hburst),
    .m_hsize        (m_hsize),
    .m_hwrite       (m_hwrite),
    .m_hprot        (m_hprot),
    .m_hwdata       (m_hwdata),
    .m_hrdata       (m_hrdata),
    .m_hready       (m_hready),
    .m_hresp        (m_hresp),
    .arb_req        (arb_req),
    .arb_cancel     (arb_cancel),
    .arb_own        (arb_own),
    .arb_gnt        (arb_gnt),
    .arb_taken      (arb_taken),
    .hs_state       (hs_state),
    .sg_state       (sg_state)
);
