// zdma_arb: clock-gated round-robin arbiter of NREQ requesters.
// Pending bits are clocked every cycle; state, winner and pointer only on step-enable cycles, so
// an integrated clock gate can later replace the enable. gnt and taken decode registers and own.
// Arbiter state encoding (fixed, ZDMA_ARB_* in zdma_defs.vh): IDLE 0, SAMPLE 1, GRANT 2.
`include "zdma_defs.vh"
module zdma_arb #(
    parameter NREQ     = 4,
    parameter GATE_DIV = 2
) (
    input  wire                         clk,
    input  wire                         rst_n,
    input  wire                         cg_en,
    input  wire [             NREQ-1:0] req,
    input  wire [             NREQ-1:0] cancel,
    input  wire [             NREQ-1:0] own,
    output wire [             NREQ-1:0] gnt,
    output wire [             NREQ-1:0] taken,
    output wire                         step_en,
    output wire [    `ZDMA_PHASE_W-1:0] phase,
    output wire [`ZDMA_ARB_STATE_W-1:0] arb_state,
    output wire [      `ZDMA_IDX_W-1:0] winner,
    output wire [      `ZDMA_IDX_W-1:0] pointer,
    output wire [             NREQ-1:0] pending
);

  // Parameter ranges: an illegal value instantiates a module that does not exist.
  generate
    if (NREQ < 1 || NREQ > 16) begin : g_bad_nreq
      zdma_arb_illegal_NREQ u_bad ();
    end
    if (GATE_DIV < 1 || GATE_DIV > 8) begin : g_bad_gate_div
      zdma_arb_illegal_GATE_DIV u_bad ();
    end
  endgenerate

  localparam PHASE_W = (GATE_DIV > 1) ? $clog2(GATE_DIV) : 1;
  localparam integer PHASE_LAST_INT = GATE_DIV - 1;
  localparam integer IDX_LAST_INT = NREQ - 1;
  localparam [PHASE_W-1:0] PHASE_LAST = PHASE_LAST_INT[PHASE_W-1:0];
  localparam [`ZDMA_IDX_W-1:0] IDX_LAST = IDX_LAST_INT[`ZDMA_IDX_W-1:0];
  localparam [NREQ-1:0] ONE_HOT_ZERO = 1;

  reg  [`ZDMA_ARB_STATE_W-1:0] state_reg;
  reg  [`ZDMA_ARB_STATE_W-1:0] state_next;
  reg  [      `ZDMA_IDX_W-1:0] winner_reg;
  reg  [      `ZDMA_IDX_W-1:0] winner_next;
  reg  [      `ZDMA_IDX_W-1:0] pointer_reg;
  reg  [      `ZDMA_IDX_W-1:0] pointer_next;
  reg  [             NREQ-1:0] pending_reg;
  reg  [             NREQ-1:0] pending_next;
  wire [          PHASE_W-1:0] phase_cnt;

  // The phase on the pins, zero-extended to the agreed width.
  reg  [    `ZDMA_PHASE_W-1:0] phase_out;
  always @* begin
    phase_out = {`ZDMA_PHASE_W{1'b0}};
    phase_out[PHASE_W-1:0] = phase_cnt;
  end

  // Step enable: high once every GATE_DIV cycles while cg_en is high, every cycle while it is low.
  generate
    if (GATE_DIV > 1) begin : g_phase
      reg [PHASE_W-1:0] phase_reg;
      reg [PHASE_W-1:0] phase_next;
      always @* begin
        if (!cg_en) phase_next = {PHASE_W{1'b0}};
        else if (phase_reg == PHASE_LAST) phase_next = {PHASE_W{1'b0}};
        else phase_next = phase_reg + 1'b1;
      end
      always @(posedge clk) begin
        if (!rst_n) phase_reg <= {PHASE_W{1'b0}};
        else phase_reg <= phase_next;
      end
      assign phase_cnt = phase_reg;
    end else begin : g_no_phase
      // At GATE_DIV 1 every cycle is enabled and cg_en has no effect.
      (* unused *) wire unused_cg_en = cg_en;
      assign phase_cnt = {PHASE_W{1'b0}};
    end
  endgenerate

  assign step_en   = (phase_cnt == {PHASE_W{1'b0}});
  assign phase     = phase_out;
  assign arb_state = state_reg;
  assign winner    = winner_reg;
  assign pointer   = pointer_reg;
  assign pending   = pending_reg;

  // No combinational path from req or cancel reaches a grant.
  wire            grant_now = step_en && (state_reg == `ZDMA_ARB_GRANT) && (own == {NREQ{1'b0}});
  wire [NREQ-1:0] winner_hot = ONE_HOT_ZERO << winner_reg;
  assign gnt   = {NREQ{grant_now}} & winner_hot;
  assign taken = {NREQ{state_reg != `ZDMA_ARB_IDLE}} & winner_hot;

  // Round-robin pick: the lowest pending index at or after the pointer, else the lowest pending
  // index (the search wraps). Each loop runs downwards, so the last match kept is the lowest.
  reg [`ZDMA_IDX_W-1:0] pick;
  integer j;
  always @* begin
    pick = {`ZDMA_IDX_W{1'b0}};
    for (j = NREQ - 1; j >= 0; j = j - 1) begin
      if (pending_reg[j]) pick = j[`ZDMA_IDX_W-1:0];
    end
    for (j = NREQ - 1; j >= 0; j = j - 1) begin
      if (pending_reg[j] && (j[`ZDMA_IDX_W-1:0] >= pointer_reg)) pick = j[`ZDMA_IDX_W-1:0];
    end
  end

  wire [`ZDMA_IDX_W-1:0] pick_after = (pick == IDX_LAST) ? {`ZDMA_IDX_W{1'b0}} : pick + 1'b1;

  // Ungated side: a cancel wins, then a request, then the grant.
  integer i;
  always @* begin
    for (i = 0; i < NREQ; i = i + 1) begin
      if (cancel[i]) pending_next[i] = 1'b0;
      else if (req[i]) pending_next[i] = 1'b1;
      else if (gnt[i]) pending_next[i] = 1'b0;
      else pending_next[i] = pending_reg[i];
    end
  end

  // Gated side.
  always @* begin
    state_next   = state_reg;
    winner_next  = winner_reg;
    pointer_next = pointer_reg;
    if (step_en) begin
      case (state_reg)
        `ZDMA_ARB_IDLE: begin
          if (pending_reg != {NREQ{1'b0}}) begin
            state_next   = `ZDMA_ARB_SAMPLE;
            winner_next  = pick;
            pointer_next = pick_after;
          end
        end
        `ZDMA_ARB_SAMPLE: state_next = `ZDMA_ARB_GRANT;
        `ZDMA_ARB_GRANT: begin
          if (own == {NREQ{1'b0}}) state_next = `ZDMA_ARB_IDLE;
        end
        default: state_next = `ZDMA_ARB_IDLE;
      endcase
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg   <= `ZDMA_ARB_IDLE;
      winner_reg  <= {`ZDMA_IDX_W{1'b0}};
      pointer_reg <= {`ZDMA_IDX_W{1'b0}};
      pending_reg <= {NREQ{1'b0}};
    end else begin
      state_reg   <= state_next;
      winner_reg  <= winner_next;
      pointer_reg <= pointer_next;
      pending_reg <= pending_next;
    end
  end

endmodule
