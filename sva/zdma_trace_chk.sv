// zdma_trace_chk: bound checker of the trace buffer, written from its specification page. APB rules
// are stated at APB edges (cycles with pclken high); the capture is checked every cycle. It keeps
// the configuration from accepted writes (0 at reset) and counts each capture's RAM writes; the
// bind reaches the RAM wrapper's write port by name (u_ram.wr_en, u_ram.wr_data, an entry
// {mark, delta, sample}); all else comes from the ports. History lives in helper registers.
module zdma_trace_chk #(
    parameter WIDTH   = 32,
    parameter DEPTH   = 64,
    parameter DELTA_W = 16
) (
    input wire                       clk,
    input wire                       rst_n,
    input wire [          WIDTH-1:0] probe,
    input wire                       s_psel,
    input wire                       s_penable,
    // s_paddr[11:2]: s_paddr[1:0] is ignored.
    input wire [                9:0] s_paddr_word,
    input wire                       s_pwrite,
    input wire [               31:0] s_pwdata,
    input wire [                3:0] s_pstrb,
    input wire                       pclken,
    input wire [               31:0] s_prdata,
    input wire                       s_pready,
    input wire                       s_pslverr,
    input wire [                1:0] state,
    // The RAM wrapper's write port, by name in the bind.
    input wire                       ram_wr_en,
    input wire [WIDTH+DELTA_W+1-1:0] ram_wr_data
);
  localparam [1:0] IDLE = 2'd0;
  localparam [1:0] ARMED = 2'd1;
  localparam [1:0] TRIGGERED = 2'd2;
  localparam [1:0] DONE = 2'd3;
  // Word addresses, s_paddr[11:2]: s_paddr[1:0] is ignored.
  localparam [9:0] A_CTRL = 10'h000;
  localparam [9:0] A_MASK = 10'h001;
  localparam [9:0] A_MATCH = 10'h002;
  localparam [9:0] A_EDGE = 10'h003;
  localparam [9:0] A_PRE = 10'h004;
  localparam [9:0] A_POST = 10'h005;
  localparam [9:0] A_STATUS = 10'h006;
  localparam [9:0] A_TRIG_POS = 10'h007;
  localparam [9:0] A_WINDOW = 10'h008;
  localparam ENTRY_W = WIDTH + DELTA_W + 1;
  // Counts of RAM writes, saturating above any window.
  localparam CNT_W = $clog2(DEPTH) + 2;
  localparam [CNT_W-1:0] CNT_FULL = {CNT_W{1'b1}};
  localparam [CNT_W-1:0] CNT_ONE = 1;
  localparam [DELTA_W-1:0] DELTA_MAX = {DELTA_W{1'b1}};
  localparam [DELTA_W:0] GAP_ONE = 1;
  localparam [31:0] PRE_MAX = DEPTH - 2;
  localparam [31:0] LAST = DEPTH - 1;
  localparam [31:0] DEPTH32 = DEPTH;
  // Readout pages of 256 entries, one when DEPTH is 256 or less.
  localparam [31:0] PAGES = (DEPTH > 256) ? DEPTH32 / 32'd256 : 32'd1;
  // The probe bits of MASK, MATCH and EDGE; the rest read as 0.
  localparam [31:0] PROBE_BITS = {32{1'b1}} >> (32 - WIDTH);
  // CTRL's bits.
  localparam CTRL_ARM = 0;
  localparam CTRL_DISARM = 1;
  localparam CTRL_EN_MATCH = 4;
  localparam CTRL_EN_EDGE = 5;
  localparam CTRL_EN_EXT = 6;
  localparam CTRL_COMBINE_AND = 8;

  // ---- APB, from the pins: a phase is taken at its APB edge, the cycle with pclken high ----
  wire setup = s_psel && !s_penable;
  wire access = s_psel && s_penable;
  wire setup_edge = setup && pclken;
  wire access_edge = access && pclken;
  wire complete = access_edge && s_pready;
  wire wr_done = complete && s_pwrite;
  wire rd_done = complete && !s_pwrite;
  wire [9:0] word = s_paddr_word;
  wire readout = !s_pwrite && word[9];
  wire busy = (state == ARMED) || (state == TRIGGERED);
  wire is_cfg = (word == A_CTRL) || (word == A_MASK) || (word == A_MATCH) || (word == A_EDGE) ||
      (word == A_PRE) || (word == A_POST);
  wire is_mapped = is_cfg || (word == A_STATUS) || (word == A_TRIG_POS) || (word == A_WINDOW) ||
      word[9];
  wire is_disarm = (word == A_CTRL) && s_pwdata[CTRL_DISARM];

  // ---- RAM write port ----
  wire ram_mark = ram_wr_data[ENTRY_W-1];
  wire [DELTA_W-1:0] ram_delta = ram_wr_data[WIDTH+:DELTA_W];
  wire [WIDTH-1:0] ram_sample = ram_wr_data[WIDTH-1:0];

  // ---- Helper registers ----
  // The configuration as accepted by the core.
  reg [31:0] pre_reg;
  reg [31:0] post_reg;
  reg [23:0] window_reg;
  reg [WIDTH-1:0] mask_reg;
  reg [WIDTH-1:0] match_reg;
  reg [WIDTH-1:0] edge_reg;
  reg en_match_reg;
  reg en_edge_reg;
  reg en_ext_reg;
  reg combine_and_reg;
  // The current ACCESS has passed an ACCESS edge (with PREADY low: the wait state); it was in
  // ACCESS in the previous cycle.
  reg acc_edge_seen_reg;
  reg access_prev_reg;
  // The previous cycle's pclken and APB outputs, for the hold between APB edges.
  reg pclken_prev_reg;
  reg pready_prev_reg;
  reg [31:0] prdata_prev_reg;
  // The capture since the last arm: RAM writes before, of and after the trigger entry.
  reg [CNT_W-1:0] before_reg;
  reg [CNT_W-1:0] marks_reg;
  reg [CNT_W-1:0] after_reg;
  reg [WIDTH-1:0] last_sample_reg;
  // Cycles since the last RAM write, one past DELTA_MAX when the delta saturates.
  reg [DELTA_W:0] gap_reg;
  // The window of this capture, as configured when it was armed.
  reg [31:0] cap_pre_reg;
  reg [31:0] cap_post_reg;
  reg [1:0] state_prev_reg;
  reg arm_ok_prev_reg;
  reg disarm_ok_prev_reg;
  reg mark_prev_reg;
  // The last result read in DONE, for the read-stability check.
  reg [9:0] held_word_reg;
  reg [31:0] held_data_reg;
  reg held_valid_reg;
  // The current transfer's SETUP edge was in DONE, or in ARMED or TRIGGERED.
  reg setup_done_reg;
  reg setup_busy_reg;
  // For the covers: pclken was low in this transfer's SETUP, in its first ACCESS phase, in a later
  // ACCESS phase; the trigger entry was written in a held cycle of this ACCESS.
  reg setup_low_reg;
  reg acc_first_low_reg;
  reg acc_later_low_reg;
  reg trig_held_reg;
  // Not reset: they record the reset itself, and whether it came in a held ACCESS during a
  // capture.
  reg rst_prev_reg;
  reg rst_held_reg;

  // The capture's results: STATUS, TRIG_POS and the readout window.
  wire is_result = word == A_STATUS || word == A_TRIG_POS || word[9];
  // Read data is decided at the SETUP edge: a read with its SETUP edge and completion in DONE
  // shows DONE's values.
  wire rd_in_done = rd_done && state == DONE && setup_done_reg;
  // A write takes effect at its ACCESS edge, once: the one completion of the transfer.
  wire wr_taken = wr_done && !s_pslverr;
  wire arm_ok = wr_taken && (word == A_CTRL) && s_pwdata[CTRL_ARM] && !s_pwdata[CTRL_DISARM];
  wire disarm_ok = wr_taken && is_disarm;
  // The first ACCESS phase: up to and including the first ACCESS edge.
  wire first_access = access && !acc_edge_seen_reg;
  wire between_edges = !rst_prev_reg && !pclken_prev_reg;
  wire first_cycle = (state == ARMED) && (state_prev_reg != ARMED);
  wire changed = probe != last_sample_reg;
  wire [CNT_W-1:0] kept_before =
      ({{(32 - CNT_W) {1'b0}}, before_reg} > cap_pre_reg) ? cap_pre_reg[CNT_W-1:0] : before_reg;
  wire after_rst = !rst_prev_reg;
  wire [31:0] pre_fit_sum = s_pwdata + post_reg;
  wire [31:0] post_fit_sum = s_pwdata + pre_reg;
  wire pre_bad = (word == A_PRE) && (s_pwdata > PRE_MAX || pre_fit_sum > LAST);
  wire post_bad = (word == A_POST) && (s_pwdata > LAST || post_fit_sum > LAST);
  wire window_bad = (word == A_WINDOW) && (s_pwdata >= PAGES);
  // A write the page refuses. WINDOW is the readout page, not capture configuration: readout
  // works in every state, so it is taken while a capture runs.
  wire must_refuse = (s_pstrb != 4'b1111) || !(is_cfg || word == A_WINDOW) || pre_bad ||
      post_bad || window_bad || (busy && is_cfg && !is_disarm);
  wire first_entry = before_reg == {CNT_W{1'b0}} && marks_reg == {CNT_W{1'b0}};
  wire [DELTA_W-1:0] want_delta =
      first_entry ? {DELTA_W{1'b0}} : (gap_reg[DELTA_W] ? DELTA_MAX : gap_reg[DELTA_W-1:0]);
  // Window positions in 32 bits.
  wire [31:0] read_index = {window_reg, word[8:1]};
  wire [31:0] before32 = {{(32 - CNT_W) {1'b0}}, kept_before};
  wire [31:0] after32 = {{(32 - CNT_W) {1'b0}}, after_reg};
  wire [31:0] kept_total = before32 + 32'd1 + cap_post_reg;

  // Configuration read back: MASK, MATCH or EDGE by address; PRE, POST or WINDOW by address.
  wire [WIDTH-1:0] trig_cfg = (word == A_MASK) ? mask_reg : ((word == A_MATCH) ? match_reg :
      edge_reg);
  wire [31:0] range_cfg = (word == A_PRE) ? pre_reg : ((word == A_POST) ? post_reg :
      {8'd0, window_reg});
  wire is_trig_cfg = (word == A_MASK) || (word == A_MATCH) || (word == A_EDGE);
  wire is_range_cfg = (word == A_PRE) || (word == A_POST) || (word == A_WINDOW);

  always @(posedge clk) begin
    rst_prev_reg    <= !rst_n;
    rst_held_reg    <= !rst_n && access && !pclken && busy;
    pclken_prev_reg <= pclken;
    pready_prev_reg <= s_pready;
    prdata_prev_reg <= s_prdata;
    if (!rst_n) begin
      pre_reg            <= 32'd0;
      post_reg           <= 32'd0;
      window_reg         <= 24'd0;
      mask_reg           <= {WIDTH{1'b0}};
      match_reg          <= {WIDTH{1'b0}};
      edge_reg           <= {WIDTH{1'b0}};
      en_match_reg       <= 1'b0;
      en_edge_reg        <= 1'b0;
      en_ext_reg         <= 1'b0;
      combine_and_reg    <= 1'b0;
      acc_edge_seen_reg  <= 1'b0;
      access_prev_reg    <= 1'b0;
      before_reg         <= {CNT_W{1'b0}};
      marks_reg          <= {CNT_W{1'b0}};
      after_reg          <= {CNT_W{1'b0}};
      last_sample_reg    <= {WIDTH{1'b0}};
      gap_reg            <= {(DELTA_W + 1) {1'b0}};
      cap_pre_reg        <= 32'd0;
      cap_post_reg       <= 32'd0;
      state_prev_reg     <= IDLE;
      arm_ok_prev_reg    <= 1'b0;
      disarm_ok_prev_reg <= 1'b0;
      mark_prev_reg      <= 1'b0;
      held_word_reg      <= 10'd0;
      held_data_reg      <= 32'd0;
      held_valid_reg     <= 1'b0;
      setup_done_reg     <= 1'b0;
      setup_busy_reg     <= 1'b0;
      setup_low_reg      <= 1'b0;
      acc_first_low_reg  <= 1'b0;
      acc_later_low_reg  <= 1'b0;
      trig_held_reg      <= 1'b0;
    end else begin
      if (setup_edge) begin
        setup_done_reg <= state == DONE;
        setup_busy_reg <= busy;
      end
      access_prev_reg <= access;
      if (!access) begin
        acc_edge_seen_reg <= 1'b0;
        acc_first_low_reg <= 1'b0;
        acc_later_low_reg <= 1'b0;
        trig_held_reg     <= 1'b0;
      end else begin
        if (pclken) acc_edge_seen_reg <= 1'b1;
        if (!pclken && !acc_edge_seen_reg) acc_first_low_reg <= 1'b1;
        if (!pclken && acc_edge_seen_reg) acc_later_low_reg <= 1'b1;
        if (!pclken && ram_wr_en && ram_mark) trig_held_reg <= 1'b1;
      end
      if (complete || !s_psel) setup_low_reg <= 1'b0;
      else if (setup && !pclken) setup_low_reg <= 1'b1;
      state_prev_reg     <= state;
      arm_ok_prev_reg    <= arm_ok;
      disarm_ok_prev_reg <= disarm_ok;
      mark_prev_reg      <= ram_wr_en && ram_mark;
      if (wr_taken && word == A_PRE) pre_reg <= s_pwdata;
      if (wr_taken && word == A_POST) post_reg <= s_pwdata;
      if (wr_taken && word == A_WINDOW) window_reg <= s_pwdata[23:0];
      if (wr_taken && word == A_MASK) mask_reg <= s_pwdata[WIDTH-1:0];
      if (wr_taken && word == A_MATCH) match_reg <= s_pwdata[WIDTH-1:0];
      if (wr_taken && word == A_EDGE) edge_reg <= s_pwdata[WIDTH-1:0];
      // A CTRL write taken in IDLE or DONE writes the enables; a disarm during a capture leaves
      // them.
      if (wr_taken && word == A_CTRL && !busy) begin
        en_match_reg    <= s_pwdata[CTRL_EN_MATCH];
        en_edge_reg     <= s_pwdata[CTRL_EN_EDGE];
        en_ext_reg      <= s_pwdata[CTRL_EN_EXT];
        combine_and_reg <= s_pwdata[CTRL_COMBINE_AND];
      end
      if (ram_wr_en) begin
        last_sample_reg <= ram_sample;
        gap_reg         <= GAP_ONE;
        if (ram_mark) marks_reg <= marks_reg + CNT_ONE;
        else if (marks_reg == {CNT_W{1'b0}}) begin
          if (before_reg != CNT_FULL) before_reg <= before_reg + CNT_ONE;
        end else if (after_reg != CNT_FULL) after_reg <= after_reg + CNT_ONE;
      end else if (!gap_reg[DELTA_W]) begin
        gap_reg <= gap_reg + GAP_ONE;
      end
      if (arm_ok) begin
        before_reg   <= {CNT_W{1'b0}};
        marks_reg    <= {CNT_W{1'b0}};
        after_reg    <= {CNT_W{1'b0}};
        gap_reg      <= {(DELTA_W + 1) {1'b0}};
        cap_pre_reg  <= pre_reg;
        cap_post_reg <= post_reg;
      end
      // A WINDOW write moves the readout page: the held result is dropped.
      if (state != DONE || (wr_done && word == A_WINDOW)) held_valid_reg <= 1'b0;
      else if (rd_in_done && is_result) begin
        held_word_reg  <= word;
        held_data_reg  <= s_prdata;
        held_valid_reg <= 1'b1;
      end
    end
  end

  // ---- APB4 slave at APB edges: PREADY and PSLVERR count at the ACCESS edge only ----
  // A readout read has one APB wait state: PREADY low through its first ACCESS phase, up to and
  // including the first ACCESS edge, and high after that edge.
  a_readout_wait :
  assert property (@(posedge clk) disable iff (!rst_n) !(first_access && readout) || !s_pready);
  a_readout_one_wait :
  assert property (@(posedge clk) disable iff (!rst_n) !(access && acc_edge_seen_reg) || s_pready);
  // PREADY is low nowhere else: not in SETUP, not when idle, not in any other ACCESS.
  a_pready_low_readout :
  assert property (@(posedge clk) disable iff (!rst_n) s_pready || (first_access && readout));
  // PRDATA is stable through ACCESS of a read, over every held cycle and both phases.
  a_prdata_held :
  assert property (@(posedge clk) disable iff (!rst_n) !(access && access_prev_reg && !s_pwrite) ||
      s_prdata == prdata_prev_reg);
  // Between APB edges the slave's registers hold: PREADY and PRDATA keep the previous cycle's
  // value after a cycle with pclken low (a reset acts in any cycle).
  a_pready_hold :
  assert property (@(posedge clk) disable iff (!rst_n) !between_edges ||
      s_pready == pready_prev_reg);
  a_prdata_hold :
  assert property (@(posedge clk) disable iff (!rst_n) !between_edges ||
      s_prdata == prdata_prev_reg);
  // PSLVERR only in ACCESS; its value at the ACCESS edge is the answer, never an error on a read;
  // a read outside the map returns 0.
  a_pslverr_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) !s_pslverr || access);
  a_read_no_error :
  assert property (@(posedge clk) disable iff (!rst_n) !rd_done || !s_pslverr);
  a_unmapped_read_zero :
  assert property (@(posedge clk) disable iff (!rst_n) !rd_done || is_mapped || s_prdata == 32'd0);
  // Refused writes, at the ACCESS edge: read-only, outside the map, partial strobe, a PRE/POST pair
  // that does not fit, a WINDOW past the last page (decided at SETUP from values that cannot change
  // before the ACCESS edge), configuration while a capture runs at the ACCESS edge; every other
  // write is taken.
  a_write_refused :
  assert property (@(posedge clk) disable iff (!rst_n) !wr_done || s_pslverr == must_refuse);
  // The configuration reads back as taken, once per transfer at its ACCESS edge, 0 from reset.
  a_read_ctrl :
  assert property (@(posedge clk) disable iff (!rst_n) !(rd_done && word == A_CTRL) ||
      (!s_prdata[CTRL_ARM] && !s_prdata[CTRL_DISARM] && s_prdata[CTRL_EN_MATCH] == en_match_reg &&
      s_prdata[CTRL_EN_EDGE] == en_edge_reg && s_prdata[CTRL_EN_EXT] == en_ext_reg &&
      s_prdata[CTRL_COMBINE_AND] == combine_and_reg));
  a_read_trigger_cfg :
  assert property (@(posedge clk) disable iff (!rst_n) !(rd_done && is_trig_cfg) ||
      ((s_prdata & ~PROBE_BITS) == 32'd0 && s_prdata[WIDTH-1:0] == trig_cfg));
  a_read_range_cfg :
  assert property (@(posedge clk) disable iff (!rst_n) !(rd_done && is_range_cfg) ||
      s_prdata == range_cfg);
  // The capture's results are stable in DONE: a read of the same address returns what the last
  // one did.
  a_read_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(rd_in_done && held_valid_reg && word == held_word_reg) || s_prdata == held_data_reg);

  // ---- State machine, every clk cycle ----
  a_idle_next :
  assert property (@(posedge clk) disable iff (!rst_n) rst_prev_reg || state_prev_reg != IDLE ||
      state == IDLE || state == ARMED);
  a_armed_next :
  assert property (@(posedge clk) disable iff (!rst_n) rst_prev_reg || state_prev_reg != ARMED ||
      state != DONE);
  a_triggered_next :
  assert property (@(posedge clk) disable iff (!rst_n) rst_prev_reg ||
      state_prev_reg != TRIGGERED || state != ARMED);
  a_done_next :
  assert property (@(posedge clk) disable iff (!rst_n) rst_prev_reg || state_prev_reg != DONE ||
      state != TRIGGERED);
  // ARMED is entered exactly in the cycle after the ACCESS edge of an accepted arm, IDLE from
  // another state exactly after that of an accepted disarm: never between edges, never twice in
  // one transfer.
  a_arm_enters :
  assert property (@(posedge clk) disable iff (!rst_n) rst_prev_reg ||
      (state == ARMED && state_prev_reg != ARMED) == arm_ok_prev_reg);
  a_disarm_leaves :
  assert property (@(posedge clk) disable iff (!rst_n) rst_prev_reg ||
      (state == IDLE && state_prev_reg != IDLE) == (disarm_ok_prev_reg && state_prev_reg != IDLE));
  // TRIGGERED is entered exactly after the marked write (or left at once by a disarm).
  a_trigger_enters :
  assert property (@(posedge clk) disable iff (!rst_n) rst_prev_reg || disarm_ok_prev_reg ||
      (state == TRIGGERED && state_prev_reg == ARMED) == mark_prev_reg);
  // Reset acts at every clk edge, whatever pclken does: IDLE, PREADY high.
  a_reset_idle :
  assert property (@(posedge clk) disable iff (!rst_n) !rst_prev_reg || state == IDLE);
  a_reset_pready :
  assert property (@(posedge clk) disable iff (!rst_n) !rst_prev_reg || s_pready);

  // ---- RAM writes: store-on-change ----
  a_no_write_idle_done :
  assert property (@(posedge clk) disable iff (!rst_n) !ram_wr_en || busy);
  a_write_sample :
  assert property (@(posedge clk) disable iff (!rst_n) !ram_wr_en || ram_sample == probe);
  a_write_delta :
  assert property (@(posedge clk) disable iff (!rst_n) !ram_wr_en || ram_delta == want_delta);
  // ARMED stores in its first cycle and on a change; TRIGGERED on a change until POST follow.
  a_store_armed :
  assert property (@(posedge clk) disable iff (!rst_n) !(state == ARMED && (first_cycle ||
      changed)) || ram_wr_en);
  a_store_triggered :
  assert property (@(posedge clk) disable iff (!rst_n) !(after_rst && state == TRIGGERED &&
      changed && after32 < cap_post_reg) || ram_wr_en);
  a_store_only_change :
  assert property (@(posedge clk) disable iff (!rst_n) !ram_wr_en || first_cycle || changed ||
      ram_mark);
  // The mark: only in ARMED, never in its first cycle, once per capture.
  a_mark_armed :
  assert property (@(posedge clk) disable iff (!rst_n) !(ram_wr_en && ram_mark) ||
      (state == ARMED && !first_cycle));
  a_one_mark :
  assert property (@(posedge clk) disable iff (!rst_n) marks_reg <= CNT_ONE);
  // At most POST entries after the trigger entry, exactly POST at DONE.
  a_post_at_most :
  assert property (@(posedge clk) disable iff (!rst_n) !after_rst || after32 <= cap_post_reg);
  a_post_exact_done :
  assert property (@(posedge clk) disable iff (!rst_n) !(after_rst && state == DONE) ||
      (marks_reg == CNT_ONE && after32 == cap_post_reg));
  // TRIG_POS in DONE: the trigger entry's index is what was kept before it, at most PRE.
  a_trig_index :
  assert property (@(posedge clk) disable iff (!rst_n) !(after_rst && rd_in_done && word == A_TRIG_POS) || {16'd0, s_prdata[15:0]} == before32);
  // STATUS in DONE: the state and the entries kept, kept before + 1 + POST.
  a_status_done :
  assert property (@(posedge clk) disable iff (!rst_n) !(after_rst && rd_in_done && word == A_STATUS) || (s_prdata[1:0] == DONE &&
      {16'd0, s_prdata[31:16]} == kept_total));
  // The readout in DONE: the trigger entry, and only it, is marked.
  a_readout_mark :
  assert property (@(posedge clk) disable iff (!rst_n) !(after_rst && rd_in_done && word[9] && word[0] && read_index < kept_total) ||
      s_prdata[31] == (read_index == before32));

  // ---- Covers ----
  c_idle :
  cover property (@(posedge clk) disable iff (!rst_n) state == IDLE);
  c_armed :
  cover property (@(posedge clk) disable iff (!rst_n) state == ARMED);
  c_triggered :
  cover property (@(posedge clk) disable iff (!rst_n) state == TRIGGERED);
  c_done :
  cover property (@(posedge clk) disable iff (!rst_n) state == DONE);
  c_idle_to_armed :
  cover property (@(posedge clk) disable iff (!rst_n) state_prev_reg == IDLE && state == ARMED);
  c_trigger_taken :
  cover property (@(posedge clk) disable iff (!rst_n) state_prev_reg == ARMED &&
      state == TRIGGERED);
  c_armed_disarm :
  cover property (@(posedge clk) disable iff (!rst_n) state_prev_reg == ARMED && state == IDLE);
  c_triggered_done :
  cover property (@(posedge clk) disable iff (!rst_n) state_prev_reg == TRIGGERED && state == DONE);
  c_triggered_disarm :
  cover property (@(posedge clk) disable iff (!rst_n) state_prev_reg == TRIGGERED && state == IDLE);
  c_done_rearm :
  cover property (@(posedge clk) disable iff (!rst_n) state_prev_reg == DONE && state == ARMED);
  c_done_disarm :
  cover property (@(posedge clk) disable iff (!rst_n) state_prev_reg == DONE && state == IDLE);
  c_store_on_change :
  cover property (@(posedge clk) disable iff (!rst_n) ram_wr_en && !first_cycle && !ram_mark);
  c_store_post :
  cover property (@(posedge clk) disable iff (!rst_n) ram_wr_en && state == TRIGGERED);
  // The ring overwrote its oldest entry before the trigger (PRE + 1 entries or more stored).
  c_ring_wrapped :
  cover property (@(posedge clk) disable iff (!rst_n) after_rst && state == TRIGGERED &&
      {{(32 - CNT_W) {1'b0}}, before_reg} > cap_pre_reg);
  // A window filled: DONE with the whole RAM kept.
  c_window_full :
  cover property (@(posedge clk) disable iff (!rst_n) after_rst && state == DONE &&
      kept_total == DEPTH32);
  c_readout :
  cover property (@(posedge clk) disable iff (!rst_n) rd_done && state == DONE && word[9]);
  c_readout_mark :
  cover property (@(posedge clk) disable iff (!rst_n) rd_done && state == DONE && word[9] &&
      word[0] && s_prdata[31]);
  c_delta_saturated :
  cover property (@(posedge clk) disable iff (!rst_n) ram_wr_en && ram_delta == DELTA_MAX &&
      gap_reg[DELTA_W]);
  c_write_refused :
  cover property (@(posedge clk) disable iff (!rst_n) wr_done && s_pslverr);
  c_disarm_while_busy :
  cover property (@(posedge clk) disable iff (!rst_n) wr_done && !s_pslverr && busy);
  // Phases held over several cycles: an arm with pclken low in SETUP and in ACCESS; a readout
  // read with pclken low in SETUP and in both ACCESS phases.
  c_held_arm :
  cover property (@(posedge clk) disable iff (!rst_n) arm_ok && setup_low_reg && acc_first_low_reg);
  c_held_readout :
  cover property (@(posedge clk) disable iff (!rst_n) rd_done && readout && setup_low_reg &&
      acc_first_low_reg && acc_later_low_reg);
  // A capture triggers in a held ACCESS cycle and reaches DONE before that ACCESS ends.
  c_done_in_held_access :
  cover property (@(posedge clk) disable iff (!rst_n) access && trig_held_reg && state == DONE);
  // Configuration set up during a capture and taken, as the capture ended before the ACCESS edge.
  c_cfg_taken_after_busy_setup :
  cover property (@(posedge clk) disable iff (!rst_n) wr_taken && is_cfg && !is_disarm &&
      setup_busy_reg);
  // A reset in a held ACCESS cycle during a capture.
  c_reset_between_edges :
  cover property (@(posedge clk) disable iff (!rst_n) rst_prev_reg && rst_held_reg);
endmodule

bind zdma_trace zdma_trace_chk #(
    .WIDTH  (WIDTH),
    .DEPTH  (DEPTH),
    .DELTA_W(DELTA_W)
) u_zdma_trace_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .probe       (probe),
    .s_psel      (s_psel),
    .s_penable   (s_penable),
    .s_paddr_word(s_paddr[11:2]),
    .s_pwrite    (s_pwrite),
    .s_pwdata    (s_pwdata),
    .s_pstrb     (s_pstrb),
    .pclken      (pclken),
    .s_prdata    (s_prdata),
    .s_pready    (s_pready),
    .s_pslverr   (s_pslverr),
    .state       (state),
    .ram_wr_en   (u_ram.wr_en),
    .ram_wr_data (u_ram.wr_data)
);
