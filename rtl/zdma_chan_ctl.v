// zdma_chan_ctl: transfer control of one DMA channel: registered start command and its
// validation, chunk plan, read and write tenures per chunk, abort and error endings, status.
// States: IDLE 0, RD_REQ 1 (read tenure asked for), RD_BURST 2 (read tenure owns the bus),
// WR_REQ 3 (write tenure asked for), WR_BURST 4 (write tenure owns the bus), CHECK 5 (the
// registered command is validated).
`include "zdma_defs.vh"
module zdma_chan_ctl #(
    parameter HDATA_W   = 32,
    parameter BURST_MAX = 16,
    parameter COUNT_W   = 16,
    // Width of a beat count, 1 to BURST_MAX.
    parameter BEAT_W    = $clog2(BURST_MAX + 1)
) (
    input  wire                         clk,
    input  wire                         rst_n,
    input  wire [     `ZDMA_ADDR_W-1:0] src_addr,
    input  wire [     `ZDMA_ADDR_W-1:0] dst_addr,
    input  wire [          COUNT_W-1:0] word_count,
    input  wire                         start,
    input  wire                         abort,
    output wire                         done,
    output wire                         error,
    output wire [   `ZDMA_STATUS_W-1:0] status,
    output wire                         busy,
    output wire                         start_ignored,
    output wire                         need,
    output wire                         abort_active,
    input  wire [ `ZDMA_HS_STATE_W-1:0] hs_state,
    input  wire                         arb_taken,
    input  wire                         grant_take,
    output wire                         cmd_write,
    output wire [     `ZDMA_ADDR_W-1:0] cmd_addr,
    output wire [           BEAT_W-1:0] cmd_beats,
    output reg  [                  2:0] cmd_hburst,
    input  wire                         burst_end,
    input  wire                         bus_error,
    output wire [`ZDMA_CTL_STATE_W-1:0] ctl_state
);

  localparam [`ZDMA_CTL_STATE_W-1:0] CTL_IDLE = 3'd0;
  localparam [`ZDMA_CTL_STATE_W-1:0] CTL_RD_REQ = 3'd1;
  localparam [`ZDMA_CTL_STATE_W-1:0] CTL_RD_BURST = 3'd2;
  localparam [`ZDMA_CTL_STATE_W-1:0] CTL_WR_REQ = 3'd3;
  localparam [`ZDMA_CTL_STATE_W-1:0] CTL_WR_BURST = 3'd4;
  localparam [`ZDMA_CTL_STATE_W-1:0] CTL_CHECK = 3'd5;

  // Word size in bytes as a shift, and the words from a word-aligned address to the next 1 KB.
  localparam WB_SHIFT = (HDATA_W == 64) ? 3 : 2;
  localparam integer KB_WORDS_INT = `ZDMA_KB_BYTES >> WB_SHIFT;
  // Chunk arithmetic runs in PLAN_W bits, wide enough for the count and the 1 KB room.
  localparam PLAN_W = 17;
  localparam ROOM_W = 9;
  localparam OFF_W = 10 - WB_SHIFT;
  localparam [ROOM_W-1:0] KB_WORDS = KB_WORDS_INT[ROOM_W-1:0];
  localparam integer BURST_MAX_INT = BURST_MAX;
  localparam [PLAN_W-1:0] PLAN_BURST_MAX = BURST_MAX_INT[PLAN_W-1:0];
  localparam [PLAN_W-1:0] PLAN_ONE = 17'd1;
  localparam [PLAN_W-1:0] PLAN_FOUR = 17'd4;
  localparam [PLAN_W-1:0] PLAN_EIGHT = 17'd8;
  localparam [PLAN_W-1:0] PLAN_SIXTEEN = 17'd16;
  // The byte range of a transfer may end at 2^32 exactly, never beyond.
  localparam RANGE_W = 33;
  localparam [RANGE_W-1:0] RANGE_LIMIT = 33'h1_0000_0000;

  reg [`ZDMA_CTL_STATE_W-1:0] state_reg;
  reg [`ZDMA_CTL_STATE_W-1:0] state_next;
  reg [`ZDMA_ADDR_W-1:0] src_reg;
  reg [`ZDMA_ADDR_W-1:0] src_next;
  reg [`ZDMA_ADDR_W-1:0] dst_reg;
  reg [`ZDMA_ADDR_W-1:0] dst_next;
  reg [COUNT_W-1:0] left_reg;
  reg [COUNT_W-1:0] left_next;
  reg abort_seen_reg;
  reg done_reg;
  reg error_reg;
  reg [`ZDMA_STATUS_W-1:0] status_reg;
  reg start_ignored_reg;
  reg abort_seen_next;
  reg done_next;
  reg error_next;
  reg [`ZDMA_STATUS_W-1:0] status_next;
  reg start_ignored_next;

  wire in_request = (state_reg == CTL_RD_REQ) || (state_reg == CTL_WR_REQ);
  wire in_burst = (state_reg == CTL_RD_BURST) || (state_reg == CTL_WR_BURST);

  assign busy          = (state_reg != CTL_IDLE);
  assign done          = done_reg;
  assign error         = error_reg;
  assign status        = status_reg;
  assign start_ignored = start_ignored_reg;
  assign ctl_state     = state_reg;

  // An abort counts only while busy; once seen it is held until the ending.
  assign abort_active  = busy && (abort || abort_seen_reg);
  // No request in any cycle with an abort, so an abort between tenures makes none.
  assign need          = in_request && !abort_active;

  // The command is registered at an accepted start (src, dst and left hold it in CHECK) and
  // validated from those registers, so the pins see no logic beyond the load multiplexers and
  // the 33-bit range adders sit between registers. The order is the specification's table.
  wire start_accept = start && !busy;
  reg [RANGE_W-1:0] count_bytes;
  always @* begin
    count_bytes = {RANGE_W{1'b0}};
    count_bytes[COUNT_W+WB_SHIFT-1:WB_SHIFT] = left_reg;
  end
  wire [RANGE_W-1:0] src_end = {1'b0, src_reg} + count_bytes;
  wire [RANGE_W-1:0] dst_end = {1'b0, dst_reg} + count_bytes;
  wire check_misaligned = (src_reg[WB_SHIFT-1:0] != {WB_SHIFT{1'b0}}) ||
                          (dst_reg[WB_SHIFT-1:0] != {WB_SHIFT{1'b0}});
  wire check_zero = (left_reg == {COUNT_W{1'b0}});
  wire check_range = (src_end > RANGE_LIMIT) || (dst_end > RANGE_LIMIT);
  // An abort in the start cycle is held in abort_seen_reg, one in CHECK is on the pin.
  wire check_fail = check_misaligned || check_zero || check_range || abort_active;

  // Chunk plan: N = min(left, BURST_MAX, words to the next 1 KB of src, of dst).
  reg [PLAN_W-1:0] left_ext;
  reg [PLAN_W-1:0] src_room;
  reg [PLAN_W-1:0] dst_room;
  reg [PLAN_W-1:0] plan;
  wire [ROOM_W-1:0] src_off = {{(ROOM_W - OFF_W) {1'b0}}, src_reg[9:WB_SHIFT]};
  wire [ROOM_W-1:0] dst_off = {{(ROOM_W - OFF_W) {1'b0}}, dst_reg[9:WB_SHIFT]};
  always @* begin
    left_ext = {PLAN_W{1'b0}};
    left_ext[COUNT_W-1:0] = left_reg;
    src_room = {PLAN_W{1'b0}};
    src_room[ROOM_W-1:0] = KB_WORDS - src_off;
    dst_room = {PLAN_W{1'b0}};
    dst_room[ROOM_W-1:0] = KB_WORDS - dst_off;
    plan = PLAN_BURST_MAX;
    if (left_ext < plan) plan = left_ext;
    if (src_room < plan) plan = src_room;
    if (dst_room < plan) plan = dst_room;
  end

  always @* begin
    if (plan == PLAN_ONE) cmd_hburst = `ZDMA_HBURST_SINGLE;
    else if (plan == PLAN_FOUR) cmd_hburst = `ZDMA_HBURST_INCR4;
    else if (plan == PLAN_EIGHT) cmd_hburst = `ZDMA_HBURST_INCR8;
    else if (plan == PLAN_SIXTEEN) cmd_hburst = `ZDMA_HBURST_INCR16;
    else cmd_hburst = `ZDMA_HBURST_INCR;
  end

  assign cmd_beats = plan[BEAT_W-1:0];
  assign cmd_write = (state_reg == CTL_WR_REQ);
  assign cmd_addr  = cmd_write ? dst_reg : src_reg;

  reg [`ZDMA_ADDR_W-1:0] chunk_bytes;
  always @* begin
    chunk_bytes = {`ZDMA_ADDR_W{1'b0}};
    chunk_bytes[BEAT_W+WB_SHIFT-1:WB_SHIFT] = cmd_beats;
  end
  wire last_chunk = (plan == left_ext);

  // The requester leaves for IDLE on this abort: it is in IDLE or REQ, or in WAIT not yet
  // sampled, and no grant is taken in this cycle (a grant wins over an abort).
  wire cancel_end = in_request && abort_active && !grant_take &&
                    ((hs_state == `ZDMA_HS_IDLE) || (hs_state == `ZDMA_HS_REQ) ||
                     ((hs_state == `ZDMA_HS_WAIT) && !arb_taken));
  wire tenure_end = in_burst && burst_end;

  always @* begin
    state_next         = state_reg;
    src_next           = src_reg;
    dst_next           = dst_reg;
    left_next          = left_reg;
    abort_seen_next    = abort_seen_reg || abort_active;
    done_next          = done_reg;
    error_next         = error_reg;
    status_next        = status_reg;
    start_ignored_next = start_ignored_reg;

    if (start && busy) start_ignored_next = 1'b1;

    case (state_reg)
      CTL_IDLE: begin
        abort_seen_next = 1'b0;
        if (start_accept) begin
          src_next           = src_addr;
          dst_next           = dst_addr;
          left_next          = word_count;
          abort_seen_next    = abort;
          done_next          = 1'b0;
          error_next         = 1'b0;
          status_next        = `ZDMA_ST_NONE;
          start_ignored_next = 1'b0;
          state_next         = CTL_CHECK;
        end
      end
      CTL_CHECK: begin
        if (check_fail) state_next = CTL_IDLE;
        else state_next = CTL_RD_REQ;
      end
      CTL_RD_REQ, CTL_WR_REQ: begin
        if (cancel_end) begin
          state_next = CTL_IDLE;
        end else if (grant_take) begin
          state_next = (state_reg == CTL_WR_REQ) ? CTL_WR_BURST : CTL_RD_BURST;
        end
      end
      CTL_RD_BURST: begin
        if (tenure_end) begin
          if (bus_error || abort_active) state_next = CTL_IDLE;
          else state_next = CTL_WR_REQ;
        end
      end
      CTL_WR_BURST: begin
        if (tenure_end) begin
          src_next  = src_reg + chunk_bytes;
          dst_next  = dst_reg + chunk_bytes;
          left_next = left_reg - plan[COUNT_W-1:0];
          if (bus_error || abort_active || last_chunk) state_next = CTL_IDLE;
          else state_next = CTL_RD_REQ;
        end
      end
      default: state_next = CTL_IDLE;
    endcase

    // Endings: the validation endings in CHECK, then those of a running transfer, where
    // BUS_ERROR wins over ABORTED and ABORTED over OK.
    if (busy && (state_next == CTL_IDLE)) begin
      abort_seen_next = 1'b0;
      if (state_reg == CTL_CHECK) begin
        if (check_misaligned) begin
          done_next   = 1'b0;
          error_next  = 1'b1;
          status_next = `ZDMA_ST_MISALIGNED;
        end else if (check_zero) begin
          done_next   = 1'b1;
          error_next  = 1'b0;
          status_next = `ZDMA_ST_ZERO;
        end else if (check_range) begin
          done_next   = 1'b0;
          error_next  = 1'b1;
          status_next = `ZDMA_ST_RANGE;
        end else begin
          done_next   = 1'b1;
          error_next  = 1'b0;
          status_next = `ZDMA_ST_ABORTED;
        end
      end else if (tenure_end && bus_error) begin
        done_next   = 1'b0;
        error_next  = 1'b1;
        status_next = `ZDMA_ST_BUS_ERROR;
      end else if (abort_active) begin
        done_next   = 1'b1;
        error_next  = 1'b0;
        status_next = `ZDMA_ST_ABORTED;
      end else begin
        done_next   = 1'b1;
        error_next  = 1'b0;
        status_next = `ZDMA_ST_OK;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg         <= CTL_IDLE;
      src_reg           <= {`ZDMA_ADDR_W{1'b0}};
      dst_reg           <= {`ZDMA_ADDR_W{1'b0}};
      left_reg          <= {COUNT_W{1'b0}};
      abort_seen_reg    <= 1'b0;
      done_reg          <= 1'b0;
      error_reg         <= 1'b0;
      status_reg        <= `ZDMA_ST_NONE;
      start_ignored_reg <= 1'b0;
    end else begin
      state_reg         <= state_next;
      src_reg           <= src_next;
      dst_reg           <= dst_next;
      left_reg          <= left_next;
      abort_seen_reg    <= abort_seen_next;
      done_reg          <= done_next;
      error_reg         <= error_next;
      status_reg        <= status_next;
      start_ignored_reg <= start_ignored_next;
    end
  end

endmodule
