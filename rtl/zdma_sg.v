// zdma_sg: scatter-gather descriptor fetcher in front of one zdma_chan. It walks a linked list of
// 32-byte descriptors, hands each to the channel through its pins, writes a status word back and
// prefetches the next descriptor while the channel copies, on its own requester and AHB-Lite master.
// Walk states (ZDMA_SG_S_* in zdma_sg_defs.vh): IDLE 0, CHECK 1, FETCH 2, START 3, COPY 4, WAIT 5,
// LAST 6, STOP 7.
`include "zdma_sg_defs.vh"
module zdma_sg #(
    parameter HDATA_W     = 32,
    parameter COMPLETED_W = 16
) (
    input  wire                         clk,
    input  wire                         rst_n,
    input  wire [     `ZDMA_ADDR_W-1:0] head_addr,
    input  wire                         start,
    input  wire                         abort,
    output wire                         busy,
    output wire                         done,
    output wire                         error,
    output wire [`ZDMA_SG_STATUS_W-1:0] status,
    output wire                         start_ignored,
    output wire                         irq,
    output wire [      COMPLETED_W-1:0] completed,
    output wire [     `ZDMA_ADDR_W-1:0] desc_addr,
    output wire [     `ZDMA_ADDR_W-1:0] chan_src_addr,
    output wire [     `ZDMA_ADDR_W-1:0] chan_dst_addr,
    output wire [ `ZDMA_SG_COUNT_W-1:0] chan_word_count,
    output wire                         chan_start,
    output wire                         chan_abort,
    input  wire                         chan_busy,
    input  wire                         chan_done,
    input  wire                         chan_error,
    input  wire [   `ZDMA_STATUS_W-1:0] chan_status,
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
    output wire                         arb_req,
    output wire                         arb_cancel,
    output wire                         arb_own,
    input  wire                         arb_gnt,
    input  wire                         arb_taken,
    output wire [ `ZDMA_HS_STATE_W-1:0] hs_state,
    output wire [ `ZDMA_SG_STATE_W-1:0] sg_state
);

  // Parameter ranges: an illegal value instantiates a module that does not exist.
  generate
    if (HDATA_W != 32 && HDATA_W != 64) begin : g_bad_hdata_w
      zdma_sg_illegal_HDATA_W u_bad ();
    end
    if (COMPLETED_W < 1 || COMPLETED_W > 32) begin : g_bad_completed_w
      zdma_sg_illegal_COMPLETED_W u_bad ();
    end
  endgenerate

  // A fetch reads the first 16 bytes of a descriptor (SRC, DST, CTRL, NEXT) in one burst: four
  // beats at 32 bits (INCR4), two at 64 (INCR, as AHB-Lite has no fixed two-beat burst).
  localparam integer WB_INT = HDATA_W / 8;
  localparam integer FETCH_BEATS_INT = 16 / WB_INT;
  localparam BEAT_W = $clog2(FETCH_BEATS_INT + 1);
  localparam IDX_W = $clog2(FETCH_BEATS_INT);
  localparam [BEAT_W-1:0] FETCH_BEATS = FETCH_BEATS_INT[BEAT_W-1:0];
  localparam [BEAT_W-1:0] WB_BEATS = 1;
  localparam [2:0] FETCH_HBURST = (HDATA_W == 64) ? `ZDMA_HBURST_INCR : `ZDMA_HBURST_INCR4;

  // Beat and 32-bit lane of each descriptor word within the fetch burst, from its byte offset.
  localparam integer SRC_BEAT = `ZDMA_SG_OFS_SRC / WB_INT;
  localparam integer DST_BEAT = `ZDMA_SG_OFS_DST / WB_INT;
  localparam integer CTRL_BEAT = `ZDMA_SG_OFS_CTRL / WB_INT;
  localparam integer NEXT_BEAT = `ZDMA_SG_OFS_NEXT / WB_INT;
  localparam integer SRC_LANE = (`ZDMA_SG_OFS_SRC % WB_INT) / 4;
  localparam integer DST_LANE = (`ZDMA_SG_OFS_DST % WB_INT) / 4;
  localparam integer CTRL_LANE = (`ZDMA_SG_OFS_CTRL % WB_INT) / 4;
  localparam integer NEXT_LANE = (`ZDMA_SG_OFS_NEXT % WB_INT) / 4;
  localparam [IDX_W-1:0] SRC_IDX = SRC_BEAT[IDX_W-1:0];
  localparam [IDX_W-1:0] DST_IDX = DST_BEAT[IDX_W-1:0];
  localparam [IDX_W-1:0] CTRL_IDX = CTRL_BEAT[IDX_W-1:0];
  localparam [IDX_W-1:0] NEXT_IDX = NEXT_BEAT[IDX_W-1:0];

  // A descriptor pointer keeps only its bits above the 32-byte alignment where it is known to be
  // aligned; the write-back goes to the STATUS word, lane 0 of its beat at either width.
  localparam ALIGN_W = `ZDMA_SG_ALIGN_BITS;
  localparam COUNT_W = `ZDMA_SG_COUNT_W;
  localparam ST_W = `ZDMA_SG_STATUS_W;
  localparam [`ZDMA_ADDR_W-1:0] OFS_STATUS = `ZDMA_SG_OFS_STATUS;
  localparam [COMPLETED_W-1:0] COMPLETED_ONE = 1;
  // The master's state of the last data phase of a tenure, as zdma_ahb_master encodes it.
  localparam [`ZDMA_MST_STATE_W-1:0] MST_LAST = 3'd2;

  wire                          need;
  wire                          hs_abort;
  wire                          grant_take;
  wire                          burst_end;
  wire                          bus_error;
  wire                          cmd_write;
  wire [      `ZDMA_ADDR_W-1:0] cmd_addr;
  wire [            BEAT_W-1:0] cmd_beats;
  wire [                   2:0] cmd_hburst;
  wire                          buf_wr_en;
  wire [             IDX_W-1:0] buf_wr_addr;
  wire [           HDATA_W-1:0] buf_wr_data;
  wire                          buf_rd_en;
  wire [             IDX_W-1:0] buf_rd_addr;
  wire [           HDATA_W-1:0] buf_rd_data;
  wire [ `ZDMA_MST_STATE_W-1:0] mst_state;

  // Write data is a single word, so the master's read port needs no buffer behind it.
  (* unused *)
  wire                          unused_buf_rd_en = buf_rd_en;
  (* unused *)
  wire [             IDX_W-1:0] unused_buf_rd_addr = buf_rd_addr;
  // The channel's ending is read from its status code; done and error are decodes of it.
  (* unused *)
  wire [                   1:0] unused_chan_flags = {chan_done, chan_error};

  reg  [  `ZDMA_SG_STATE_W-1:0] state_reg;
  reg  [  `ZDMA_SG_STATE_W-1:0] state_next;
  reg                           busy_reg;
  reg                           busy_next;
  reg                           done_reg;
  reg                           done_next;
  reg                           error_reg;
  reg                           error_next;
  reg  [              ST_W-1:0] status_reg;
  reg  [              ST_W-1:0] status_next;
  reg                           start_ignored_reg;
  reg                           start_ignored_next;
  reg                           irq_reg;
  reg                           irq_next;
  reg  [       COMPLETED_W-1:0] completed_reg;
  reg  [       COMPLETED_W-1:0] completed_next;
  reg  [      `ZDMA_ADDR_W-1:0] desc_addr_reg;
  reg  [      `ZDMA_ADDR_W-1:0] desc_addr_next;
  reg                           chan_start_reg;
  reg                           chan_start_next;
  reg                           chan_abort_reg;
  reg                           chan_abort_next;
  // An abort in the cycle of an accepted start, for the CHECK cycle.
  reg                           abort_seen_reg;
  reg                           abort_seen_next;
  // Prefetched descriptor, filled beat by beat from the read data of a fetch. It drives the
  // channel's command pins directly: the channel registers them at the accepted start, so the
  // next prefetch may overwrite them from the cycle after.
  reg  [      `ZDMA_ADDR_W-1:0] pf_src_reg;
  reg  [      `ZDMA_ADDR_W-1:0] pf_src_next;
  reg  [      `ZDMA_ADDR_W-1:0] pf_dst_reg;
  reg  [      `ZDMA_ADDR_W-1:0] pf_dst_next;
  reg  [           COUNT_W-1:0] pf_count_reg;
  reg  [           COUNT_W-1:0] pf_count_next;
  reg                           pf_last_reg;
  reg                           pf_last_next;
  reg                           pf_irq_reg;
  reg                           pf_irq_next;
  reg  [      `ZDMA_ADDR_W-1:0] pf_ptr_reg;
  reg  [      `ZDMA_ADDR_W-1:0] pf_ptr_next;
  // The active descriptor's flags and NEXT, kept from its hand-off while the prefetch reloads the
  // descriptor above. Before D0 is handed over, next_ptr holds head_addr: the first fetch's address.
  reg                           act_last_reg;
  reg                           act_last_next;
  reg                           act_irq_reg;
  reg                           act_irq_next;
  reg  [      `ZDMA_ADDR_W-1:0] next_ptr_reg;
  reg  [      `ZDMA_ADDR_W-1:0] next_ptr_next;
  // Job queue: a write-back runs before the prefetch; a flag clears at its job's burst_end.
  reg                           wb_pending_reg;
  reg                           wb_pending_next;
  reg                           fetch_pending_reg;
  reg                           fetch_pending_next;
  // The queued write-back: its descriptor, its IRQ flag and the STATUS word it writes.
  reg  [`ZDMA_ADDR_W-1:ALIGN_W] wb_ptr_reg;
  reg  [`ZDMA_ADDR_W-1:ALIGN_W] wb_ptr_next;
  reg                           wb_irq_reg;
  reg                           wb_irq_next;
  reg  [    `ZDMA_STATUS_W-1:0] wb_code_reg;
  reg  [    `ZDMA_STATUS_W-1:0] wb_code_next;

  // The prefetch of the next descriptor took an ERROR.
  reg                           fetch_err_reg;
  reg                           fetch_err_next;
  // The code held for the ending: the channel's ending of the active descriptor (with whether it
  // is an error) in WAIT, the stop's code in STOP.
  reg  [              ST_W-1:0] held_code_reg;
  reg  [              ST_W-1:0] held_code_next;
  reg                           held_err_reg;
  reg                           held_err_next;

  // The requester and the master take an abort as the channel's do: the pin while busy, and every
  // STOP cycle, so a tenure asked for before the stop is cancelled, handed back or cut short.
  wire                          in_stop = (state_reg == `ZDMA_SG_S_STOP);
  assign hs_abort = (abort && busy_reg) || in_stop;
  // A queued job asks for the bus while the requester is IDLE, never in a cycle with an abort, so
  // nothing is asked for after a stop.
  wire hs_idle = (hs_state == `ZDMA_HS_IDLE);
  assign need = (wb_pending_reg || fetch_pending_reg) && hs_idle && !hs_abort;

  zdma_req_hs u_req_hs (
      .clk       (clk),
      .rst_n     (rst_n),
      .need      (need),
      .abort     (hs_abort),
      .burst_end (burst_end),
      .gnt       (arb_gnt),
      .taken     (arb_taken),
      .req       (arb_req),
      .cancel    (arb_cancel),
      .own       (arb_own),
      .grant_take(grant_take),
      .hs_state  (hs_state)
  );

  // The head of the queue is the command the master loads at the grant.
  assign cmd_write = wb_pending_reg;
  assign cmd_addr = wb_pending_reg ? {wb_ptr_reg, OFS_STATUS[ALIGN_W-1:0]} : next_ptr_reg;
  assign cmd_beats = wb_pending_reg ? WB_BEATS : FETCH_BEATS;
  assign cmd_hburst = wb_pending_reg ? `ZDMA_HBURST_SINGLE : FETCH_HBURST;
  // The STATUS word, zero-extended: at 64 bits the write-back also clears the word at 0x14.
  assign buf_rd_data = {{(HDATA_W - `ZDMA_STATUS_W) {1'b0}}, wb_code_reg};

  zdma_ahb_master #(
      .HDATA_W  (HDATA_W),
      .BURST_MAX(FETCH_BEATS_INT),
      .BEAT_W   (BEAT_W),
      .IDX_W    (IDX_W)
  ) u_master (
      .clk        (clk),
      .rst_n      (rst_n),
      .grant_take (grant_take),
      .abort      (hs_abort),
      .cmd_write  (cmd_write),
      .cmd_addr   (cmd_addr),
      .cmd_beats  (cmd_beats),
      .cmd_hburst (cmd_hburst),
      .burst_end  (burst_end),
      .bus_error  (bus_error),
      .m_haddr    (m_haddr),
      .m_htrans   (m_htrans),
      .m_hburst   (m_hburst),
      .m_hsize    (m_hsize),
      .m_hwrite   (m_hwrite),
      .m_hprot    (m_hprot),
      .m_hwdata   (m_hwdata),
      .m_hrdata   (m_hrdata),
      .m_hready   (m_hready),
      .m_hresp    (m_hresp),
      .buf_wr_en  (buf_wr_en),
      .buf_wr_addr(buf_wr_addr),
      .buf_wr_data(buf_wr_data),
      .buf_rd_en  (buf_rd_en),
      .buf_rd_addr(buf_rd_addr),
      .buf_rd_data(buf_rd_data),
      .mst_state  (mst_state)
  );

  // Descriptor capture: each word of a fetch is stored as its data phase completes with OKAY. The
  // hand-off and the queue read the _next values, so a descriptor whose last beat completes in
  // the hand-off cycle is seen whole.
  wire [31:0] src_word = buf_wr_data[SRC_LANE*32+:32];
  wire [31:0] dst_word = buf_wr_data[DST_LANE*32+:32];
  wire [31:0] ctrl_word = buf_wr_data[CTRL_LANE*32+:32];
  wire [31:0] next_word = buf_wr_data[NEXT_LANE*32+:32];
  // CTRL bits 31:18 are reserved and ignored.
  (* unused *)
  wire [31:`ZDMA_SG_CTRL_IRQ+1] unused_ctrl_reserved = ctrl_word[31:`ZDMA_SG_CTRL_IRQ+1];

  always @* begin
    pf_src_next   = pf_src_reg;
    pf_dst_next   = pf_dst_reg;
    pf_count_next = pf_count_reg;
    pf_last_next  = pf_last_reg;
    pf_irq_next   = pf_irq_reg;
    pf_ptr_next   = pf_ptr_reg;
    if (buf_wr_en && (buf_wr_addr == SRC_IDX)) pf_src_next = src_word;
    if (buf_wr_en && (buf_wr_addr == DST_IDX)) pf_dst_next = dst_word;
    if (buf_wr_en && (buf_wr_addr == CTRL_IDX)) begin
      pf_count_next = ctrl_word[COUNT_W-1:0];
      pf_last_next  = ctrl_word[`ZDMA_SG_CTRL_LAST];
      pf_irq_next   = ctrl_word[`ZDMA_SG_CTRL_IRQ];
    end
    if (buf_wr_en && (buf_wr_addr == NEXT_IDX)) pf_ptr_next = next_word;
  end

  wire start_accept = start && !busy_reg;
  wire ptr_misaligned = (next_ptr_reg[ALIGN_W-1:0] != {ALIGN_W{1'b0}});
  wire pf_ptr_aligned = (pf_ptr_next[ALIGN_W-1:0] == {ALIGN_W{1'b0}});

  // Job endings. The queue runs the write-back first, so the tenure ending is the write-back's
  // whenever one is queued. A write-back counts once its beat's data phase completed with OKAY:
  // it then ends in the master's last data phase, which an ERROR or a grant handed back never does.
  wire wb_end = burst_end && wb_pending_reg;
  wire fetch_end = burst_end && !wb_pending_reg && fetch_pending_reg;
  wire wb_fail = wb_end && bus_error;
  wire wb_ok = wb_end && !bus_error && (mst_state == MST_LAST);
  wire fetch_fail = fetch_end && bus_error;
  // Jobs ended: nothing queued and the requester IDLE, or the last queued job ending now.
  wire queue_empty = !wb_pending_reg && !fetch_pending_reg;
  wire last_job_end = burst_end && !(wb_pending_reg && fetch_pending_reg);
  wire jobs_ended = (queue_empty && hs_idle) || last_job_end;
  // The prefetched descriptor can follow the active one: not LAST, NEXT aligned, and its fetch
  // ended OKAY (an ERROR in this very cycle counts).
  wire next_usable = !act_last_reg && !ptr_misaligned && !fetch_err_reg && !fetch_fail;

  // The channel's ending in COPY is busy low again after the start, told apart by its code. A
  // code the channel gives only under an abort, or none, is taken as a bus error, so the walk
  // stops rather than write back a descriptor that was not copied.
  wire chan_ended = !chan_busy;
  wire chan_good = (chan_status == `ZDMA_ST_OK) || (chan_status == `ZDMA_ST_ZERO);
  wire chan_known_err = (chan_status == `ZDMA_ST_MISALIGNED) ||
                        (chan_status == `ZDMA_ST_RANGE) || (chan_status == `ZDMA_ST_BUS_ERROR);
  wire [ST_W-1:0] chan_status_ext = {{(ST_W - `ZDMA_STATUS_W) {1'b0}}, chan_status};
  wire [ST_W-1:0] chan_code = chan_known_err ? chan_status_ext : `ZDMA_SG_ST_BUS_ERROR;

  always @* begin
    state_next         = state_reg;
    done_next          = done_reg;
    error_next         = error_reg;
    status_next        = status_reg;
    start_ignored_next = start_ignored_reg;
    completed_next     = completed_reg;
    desc_addr_next     = desc_addr_reg;
    abort_seen_next    = abort_seen_reg;
    act_last_next      = act_last_reg;
    act_irq_next       = act_irq_reg;
    next_ptr_next      = next_ptr_reg;
    wb_pending_next    = wb_pending_reg;
    fetch_pending_next = fetch_pending_reg;
    wb_ptr_next        = wb_ptr_reg;
    wb_irq_next        = wb_irq_reg;
    wb_code_next       = wb_code_reg;

    fetch_err_next     = fetch_err_reg;
    held_code_next     = held_code_reg;
    held_err_next      = held_err_reg;

    if (start && busy_reg) start_ignored_next = 1'b1;


    if (wb_end) wb_pending_next = 1'b0;
    if (fetch_end) begin
      fetch_pending_next = 1'b0;
      if (bus_error) fetch_err_next = 1'b1;
    end

    // The count is of STATUS words written, so it also counts a write-back finishing under an
    // abort; irq marks the same cycle.
    irq_next = wb_ok && wb_irq_reg;
    if (wb_ok && (completed_reg != {COMPLETED_W{1'b1}}))
      completed_next = completed_reg + COMPLETED_ONE;

    case (state_reg)
      `ZDMA_SG_S_IDLE: begin
        if (start_accept) begin
          desc_addr_next     = head_addr;
          next_ptr_next      = head_addr;
          abort_seen_next    = abort;
          done_next          = 1'b0;
          error_next         = 1'b0;
          status_next        = `ZDMA_SG_ST_NONE;
          start_ignored_next = 1'b0;
          completed_next     = {COMPLETED_W{1'b0}};
          fetch_err_next     = 1'b0;
          state_next         = `ZDMA_SG_S_CHECK;
        end
      end
      `ZDMA_SG_S_CHECK: begin
        if (ptr_misaligned) begin
          error_next  = 1'b1;
          status_next = `ZDMA_SG_ST_DESC_MISALIGNED;
          state_next  = `ZDMA_SG_S_IDLE;
        end else if (abort || abort_seen_reg) begin
          done_next   = 1'b1;
          status_next = `ZDMA_SG_ST_ABORTED;
          state_next  = `ZDMA_SG_S_IDLE;
        end else begin
          fetch_pending_next = 1'b1;
          state_next         = `ZDMA_SG_S_FETCH;
        end
      end
      `ZDMA_SG_S_FETCH: begin
        if (abort) begin
          held_code_next = `ZDMA_SG_ST_ABORTED;
          state_next     = `ZDMA_SG_S_STOP;
        end else if (fetch_end && bus_error) begin
          error_next  = 1'b1;
          status_next = `ZDMA_SG_ST_FETCH_ERROR;
          state_next  = `ZDMA_SG_S_IDLE;
        end else if (fetch_end) begin
          state_next = `ZDMA_SG_S_START;
        end
      end
      `ZDMA_SG_S_START: begin
        if (abort) begin
          held_code_next = `ZDMA_SG_ST_ABORTED;
          state_next     = `ZDMA_SG_S_STOP;
        end else begin
          state_next = `ZDMA_SG_S_COPY;
        end
      end
      `ZDMA_SG_S_COPY: begin
        if (abort) begin
          held_code_next = `ZDMA_SG_ST_ABORTED;
          state_next     = `ZDMA_SG_S_STOP;
        end else if (wb_fail) begin
          held_code_next = `ZDMA_SG_ST_WB_ERROR;
          state_next     = `ZDMA_SG_S_STOP;
        end else if (chan_ended && !chan_good && jobs_ended) begin
          error_next  = 1'b1;
          status_next = chan_code;
          state_next  = `ZDMA_SG_S_IDLE;
        end else if (chan_ended && !chan_good) begin
          held_code_next = chan_code;
          held_err_next  = 1'b1;
          state_next     = `ZDMA_SG_S_WAIT;
        end else if (chan_ended && jobs_ended && next_usable) begin
          wb_code_next = chan_status;
          state_next   = `ZDMA_SG_S_START;
        end else if (chan_ended && jobs_ended) begin
          wb_code_next = chan_status;
          state_next   = `ZDMA_SG_S_LAST;
        end else if (chan_ended) begin
          held_code_next = chan_status_ext;
          held_err_next  = 1'b0;
          state_next     = `ZDMA_SG_S_WAIT;
        end
      end
      `ZDMA_SG_S_WAIT: begin
        if (abort) begin
          held_code_next = `ZDMA_SG_ST_ABORTED;
          state_next     = `ZDMA_SG_S_STOP;
        end else if (wb_fail) begin
          held_code_next = `ZDMA_SG_ST_WB_ERROR;
          state_next     = `ZDMA_SG_S_STOP;
        end else if (jobs_ended && held_err_reg) begin
          error_next  = 1'b1;
          status_next = held_code_reg;
          state_next  = `ZDMA_SG_S_IDLE;
        end else if (jobs_ended && next_usable) begin
          wb_code_next = held_code_reg[`ZDMA_STATUS_W-1:0];
          state_next   = `ZDMA_SG_S_START;
        end else if (jobs_ended) begin
          wb_code_next = held_code_reg[`ZDMA_STATUS_W-1:0];
          state_next   = `ZDMA_SG_S_LAST;
        end
      end
      `ZDMA_SG_S_LAST: begin
        if (abort) begin
          held_code_next = `ZDMA_SG_ST_ABORTED;
          state_next     = `ZDMA_SG_S_STOP;
        end else if (wb_fail) begin
          error_next  = 1'b1;
          status_next = `ZDMA_SG_ST_WB_ERROR;
          state_next  = `ZDMA_SG_S_IDLE;
        end else if (wb_end) begin
          // The ending held for the last descriptor written back: the chain's end, or the pointer
          // that could not be followed.
          if (act_last_reg) begin
            done_next   = 1'b1;
            status_next = `ZDMA_SG_ST_OK;
          end else if (ptr_misaligned) begin
            error_next     = 1'b1;
            status_next    = `ZDMA_SG_ST_DESC_MISALIGNED;
            desc_addr_next = next_ptr_reg;
          end else begin
            error_next     = 1'b1;
            status_next    = `ZDMA_SG_ST_FETCH_ERROR;
            desc_addr_next = next_ptr_reg;
          end
          state_next = `ZDMA_SG_S_IDLE;
        end
      end
      `ZDMA_SG_S_STOP: begin
        // The walk ends once the channel has taken the abort and the tenure is over.
        if (!chan_busy && hs_idle) begin
          status_next = held_code_reg;
          if (held_code_reg == `ZDMA_SG_ST_ABORTED) begin
            done_next = 1'b1;
          end else begin
            error_next     = 1'b1;
            desc_addr_next = {wb_ptr_reg, {ALIGN_W{1'b0}}};
          end
          state_next = `ZDMA_SG_S_IDLE;
        end
      end
      default: state_next = `ZDMA_SG_S_IDLE;
    endcase

    // Hand-off: the channel takes the prefetched descriptor, which becomes the active one; the
    // previous one's write-back is queued, then the next prefetch if its pointer can be followed.
    if (state_next == `ZDMA_SG_S_START) begin
      desc_addr_next     = next_ptr_reg;
      act_last_next      = pf_last_next;
      act_irq_next       = pf_irq_next;
      next_ptr_next      = pf_ptr_next;
      fetch_err_next     = 1'b0;
      wb_pending_next    = (state_reg != `ZDMA_SG_S_FETCH);
      fetch_pending_next = !pf_last_next && pf_ptr_aligned;
      wb_ptr_next        = desc_addr_reg[`ZDMA_ADDR_W-1:ALIGN_W];
      wb_irq_next        = act_irq_reg;
    end
    // The final write-back, of the active descriptor.
    if (state_next == `ZDMA_SG_S_LAST && state_reg != `ZDMA_SG_S_LAST) begin
      wb_pending_next = 1'b1;
      wb_ptr_next     = desc_addr_reg[`ZDMA_ADDR_W-1:ALIGN_W];
      wb_irq_next     = act_irq_reg;
    end
    // A stop drops every job not yet in its tenure; only a tenure under way runs on, so that a
    // write-back whose beat is on the bus still counts.
    if (state_next == `ZDMA_SG_S_STOP && state_reg != `ZDMA_SG_S_STOP) begin
      if (hs_state != `ZDMA_HS_OWN) begin
        wb_pending_next    = 1'b0;
        fetch_pending_next = 1'b0;
      end else if (wb_pending_reg) begin
        fetch_pending_next = 1'b0;
      end
    end
    // A walk ends with an empty queue.
    if (state_next == `ZDMA_SG_S_IDLE) begin
      wb_pending_next    = 1'b0;
      fetch_pending_next = 1'b0;
    end

    busy_next       = (state_next != `ZDMA_SG_S_IDLE);
    chan_start_next = (state_next == `ZDMA_SG_S_START);
    chan_abort_next = (state_next == `ZDMA_SG_S_STOP);
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg         <= `ZDMA_SG_S_IDLE;
      busy_reg          <= 1'b0;
      done_reg          <= 1'b0;
      error_reg         <= 1'b0;
      status_reg        <= `ZDMA_SG_ST_NONE;
      start_ignored_reg <= 1'b0;
      irq_reg           <= 1'b0;
      completed_reg     <= {COMPLETED_W{1'b0}};
      desc_addr_reg     <= {`ZDMA_ADDR_W{1'b0}};
      chan_start_reg    <= 1'b0;
      chan_abort_reg    <= 1'b0;
      abort_seen_reg    <= 1'b0;
      pf_src_reg        <= {`ZDMA_ADDR_W{1'b0}};
      pf_dst_reg        <= {`ZDMA_ADDR_W{1'b0}};
      pf_count_reg      <= {COUNT_W{1'b0}};
      pf_last_reg       <= 1'b0;
      pf_irq_reg        <= 1'b0;
      pf_ptr_reg        <= {`ZDMA_ADDR_W{1'b0}};
      act_last_reg      <= 1'b0;
      act_irq_reg       <= 1'b0;
      next_ptr_reg      <= {`ZDMA_ADDR_W{1'b0}};
      wb_pending_reg    <= 1'b0;
      fetch_pending_reg <= 1'b0;
      wb_ptr_reg        <= {(`ZDMA_ADDR_W - ALIGN_W) {1'b0}};
      wb_irq_reg        <= 1'b0;
      wb_code_reg       <= `ZDMA_ST_NONE;

      fetch_err_reg     <= 1'b0;
      held_code_reg     <= `ZDMA_SG_ST_NONE;
      held_err_reg      <= 1'b0;
    end else begin
      state_reg         <= state_next;
      busy_reg          <= busy_next;
      done_reg          <= done_next;
      error_reg         <= error_next;
      status_reg        <= status_next;
      start_ignored_reg <= start_ignored_next;
      irq_reg           <= irq_next;
      completed_reg     <= completed_next;
      desc_addr_reg     <= desc_addr_next;
      chan_start_reg    <= chan_start_next;
      chan_abort_reg    <= chan_abort_next;
      abort_seen_reg    <= abort_seen_next;
      pf_src_reg        <= pf_src_next;
      pf_dst_reg        <= pf_dst_next;
      pf_count_reg      <= pf_count_next;
      pf_last_reg       <= pf_last_next;
      pf_irq_reg        <= pf_irq_next;
      pf_ptr_reg        <= pf_ptr_next;
      act_last_reg      <= act_last_next;
      act_irq_reg       <= act_irq_next;
      next_ptr_reg      <= next_ptr_next;
      wb_pending_reg    <= wb_pending_next;
      fetch_pending_reg <= fetch_pending_next;
      wb_ptr_reg        <= wb_ptr_next;
      wb_irq_reg        <= wb_irq_next;
      wb_code_reg       <= wb_code_next;

      fetch_err_reg     <= fetch_err_next;
      held_code_reg     <= held_code_next;
      held_err_reg      <= held_err_next;
    end
  end

  assign busy            = busy_reg;
  assign done            = done_reg;
  assign error           = error_reg;
  assign status          = status_reg;
  assign start_ignored   = start_ignored_reg;
  assign irq             = irq_reg;
  assign completed       = completed_reg;
  assign desc_addr       = desc_addr_reg;
  assign chan_src_addr   = pf_src_reg;
  assign chan_dst_addr   = pf_dst_reg;
  assign chan_word_count = pf_count_reg;
  assign chan_start      = chan_start_reg;
  assign chan_abort      = chan_abort_reg;
  assign sg_state        = state_reg;

endmodule
