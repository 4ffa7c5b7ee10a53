// zdma_cg_ctl: clock-gating controller with wake-on-request for one downstream domain.
// A mode machine (RUN, DIV, OFF) and a DIV phase counter decide gate_en_reg one cycle ahead;
// the gated clock leaves through zdma_clock_gate. gate_en is that register ORed with the reset;
// every other output but gclk is a register or a decode.
// Mode encoding (on the mode pins): RUN 0, DIV 1, OFF 2.
module zdma_cg_ctl #(
    parameter NACT     = 1,
    parameter NWAKE    = 4,
    parameter DIV      = 2,
    parameter IDLE_CYC = 16
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire [ NACT-1:0] activity,
    input  wire [NWAKE-1:0] wake,
    input  wire             force_on,
    input  wire             idle_off,
    input  wire             test_en,
    output wire             gclk,
    output wire             gate_en,
    output wire [      1:0] mode,
    output wire             running,
    output wire             cg_en,
    output wire [NWAKE-1:0] wake_pending
);

  // Parameter ranges: an illegal value instantiates a module that does not exist.
  generate
    if (NACT < 1 || NACT > 16) begin : g_bad_nact
      zdma_cg_ctl_illegal_NACT u_bad ();
    end
    if (NWAKE < 1 || NWAKE > 16) begin : g_bad_nwake
      zdma_cg_ctl_illegal_NWAKE u_bad ();
    end
    if (DIV < 1 || DIV > 8) begin : g_bad_div
      zdma_cg_ctl_illegal_DIV u_bad ();
    end
    if (IDLE_CYC < 1 || IDLE_CYC > 65535) begin : g_bad_idle_cyc
      zdma_cg_ctl_illegal_IDLE_CYC u_bad ();
    end
  endgenerate

  localparam [1:0] MODE_RUN = 2'd0;
  localparam [1:0] MODE_DIV = 2'd1;
  localparam [1:0] MODE_OFF = 2'd2;

  localparam PHASE_W = (DIV > 1) ? $clog2(DIV) : 1;
  localparam IDLE_W = (IDLE_CYC > 1) ? $clog2(IDLE_CYC) : 1;
  localparam integer PHASE_LAST_INT = DIV - 1;
  localparam integer IDLE_LAST_INT = IDLE_CYC - 1;
  localparam [PHASE_W-1:0] PHASE_LAST = PHASE_LAST_INT[PHASE_W-1:0];
  localparam [IDLE_W-1:0] IDLE_LAST = IDLE_LAST_INT[IDLE_W-1:0];

  reg  [        1:0] mode_reg;
  reg  [        1:0] mode_next;
  reg                gate_en_reg;
  reg                gate_en_next;
  reg  [  NWAKE-1:0] wake_pending_reg;
  wire [  NWAKE-1:0] wake_pending_next;
  wire [PHASE_W-1:0] phase_cnt;
  wire               phase_last;
  wire               idle_done;

  // A reason to run: a wake arriving now or still pending, software force-on, or a busy domain.
  wire               wake_any = (wake != {NWAKE{1'b0}}) || (wake_pending_reg != {NWAKE{1'b0}});
  wire               busy = (activity != {NACT{1'b0}});
  wire               run_request = wake_any || force_on || busy;

  // A request stays pending until a pulse in which it is already pending has reached the domain;
  // a new wake in that pulse keeps it set.
  assign wake_pending_next = wake | (wake_pending_reg & {NWAKE{!gate_en_reg}});

  // DIV phase counter: 0 to DIV-1 while in DIV, 0 in every other mode, so each DIV spell starts
  // with a pulse in phase 0.
  generate
    if (DIV > 1) begin : g_phase
      reg [PHASE_W-1:0] phase_reg;
      reg [PHASE_W-1:0] phase_next;
      always @* begin
        if (mode_reg != MODE_DIV || mode_next != MODE_DIV) phase_next = {PHASE_W{1'b0}};
        else if (phase_reg == PHASE_LAST) phase_next = {PHASE_W{1'b0}};
        else phase_next = phase_reg + 1'b1;
      end
      always @(posedge clk) begin
        if (!rst_n) phase_reg <= {PHASE_W{1'b0}};
        else phase_reg <= phase_next;
      end
      assign phase_cnt = phase_reg;
    end else begin : g_no_phase
      // At DIV 1 every DIV cycle is a whole period: DIV is RUN with cg_en high.
      assign phase_cnt = {PHASE_W{1'b0}};
    end
  endgenerate

  assign phase_last = (phase_cnt == PHASE_LAST);

  // Idle counter: quiet cycles in RUN in a row; the step down follows the IDLE_CYC-th.
  generate
    if (IDLE_CYC > 1) begin : g_idle
      reg [IDLE_W-1:0] idle_cnt_reg;
      reg [IDLE_W-1:0] idle_cnt_next;
      always @* begin
        if (mode_reg != MODE_RUN || run_request) idle_cnt_next = {IDLE_W{1'b0}};
        else if (idle_cnt_reg == IDLE_LAST) idle_cnt_next = {IDLE_W{1'b0}};
        else idle_cnt_next = idle_cnt_reg + 1'b1;
      end
      always @(posedge clk) begin
        if (!rst_n) idle_cnt_reg <= {IDLE_W{1'b0}};
        else idle_cnt_reg <= idle_cnt_next;
      end
      assign idle_done = !run_request && (idle_cnt_reg == IDLE_LAST);
    end else begin : g_no_idle
      // At IDLE_CYC 1 a single quiet cycle in RUN is enough.
      assign idle_done = !run_request;
    end
  endgenerate

  // Mode machine. DIV is left only in the last cycle of a period, so no period is cut short and
  // no pulse doubled; OFF has no pulse to wait for and leaves at once.
  always @* begin
    mode_next = mode_reg;
    case (mode_reg)
      MODE_RUN: begin
        if (idle_done) mode_next = idle_off ? MODE_OFF : MODE_DIV;
      end
      MODE_DIV: begin
        if (run_request && phase_last) mode_next = MODE_RUN;
      end
      MODE_OFF: begin
        if (run_request) mode_next = MODE_RUN;
      end
      // The unused code runs the clock: a domain is never left gated by a fault.
      default: mode_next = MODE_RUN;
    endcase
  end

  // The enable of the next cycle, registered so that it changes just after the rising edge,
  // while the gate's latch is closed.
  always @* begin
    case (mode_next)
      MODE_DIV: gate_en_next = (mode_reg != MODE_DIV) || phase_last;
      MODE_OFF: gate_en_next = 1'b0;
      default:  gate_en_next = 1'b1;
    endcase
  end

  // Reset puts the domain in RUN with its clock running. The register alone is set only at the
  // edge that samples the reset, so the gate also opens in every cycle with rst_n low: that edge
  // reaches gclk and the domain's own synchronous reset takes, even for a single reset cycle in
  // DIV or OFF. rst_n is launched by a register on clk, so the OR changes only while the latch
  // is closed and adds no glitch.
  assign gate_en = gate_en_reg || !rst_n;

  always @(posedge clk) begin
    if (!rst_n) begin
      mode_reg         <= MODE_RUN;
      gate_en_reg      <= 1'b1;
      wake_pending_reg <= {NWAKE{1'b0}};
    end else begin
      mode_reg         <= mode_next;
      gate_en_reg      <= gate_en_next;
      wake_pending_reg <= wake_pending_next;
    end
  end

  zdma_clock_gate u_gate (
      .clk        (clk),
      .enable     (gate_en),
      .test_enable(test_en),
      .gclk       (gclk)
  );

  assign mode         = mode_reg;
  assign running      = (mode_reg == MODE_RUN);
  assign cg_en        = (mode_reg == MODE_DIV);
  assign wake_pending = wake_pending_reg;

endmodule
