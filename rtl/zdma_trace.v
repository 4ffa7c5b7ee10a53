// zdma_trace: trigger-and-capture trace buffer. Stores the probe on change with the cycles since
// the previous entry, keeps at most PRE entries before the trigger entry and POST after it, and
// reads them out oldest first through an APB4 slave that steps only at APB edges (pclken high),
// while the capture steps every cycle. States: IDLE 0, ARMED 1, TRIGGERED 2, DONE 3. A RAM entry
// is {mark, delta, sample}; the kept entries run from start_reg for count_reg.
module zdma_trace #(
    parameter WIDTH   = 32,
    parameter DEPTH   = 64,
    parameter DELTA_W = 16
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire [WIDTH-1:0] probe,
    input  wire             ext_trig,
    input  wire             s_psel,
    input  wire             s_penable,
    input  wire [     11:0] s_paddr,
    input  wire             s_pwrite,
    input  wire [     31:0] s_pwdata,
    input  wire [      3:0] s_pstrb,
    input  wire [      2:0] s_pprot,
    input  wire             pclken,
    output wire [     31:0] s_prdata,
    output wire             s_pready,
    output wire             s_pslverr,
    output wire [      1:0] state
);

  // Parameter ranges: an illegal value instantiates a module that does not exist.
  generate
    if (WIDTH < 1 || WIDTH > 32) begin : g_bad_width
      zdma_trace_illegal_WIDTH u_bad ();
    end
    if (DEPTH < 4 || DEPTH > 1024 || (DEPTH & (DEPTH - 1)) != 0) begin : g_bad_depth
      zdma_trace_illegal_DEPTH u_bad ();
    end
    if (DELTA_W < 4 || DELTA_W > 16) begin : g_bad_delta_w
      zdma_trace_illegal_DELTA_W u_bad ();
    end
  endgenerate

  localparam [1:0] IDLE = 2'd0;
  localparam [1:0] ARMED = 2'd1;
  localparam [1:0] TRIGGERED = 2'd2;
  localparam [1:0] DONE = 2'd3;

  localparam ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  // Entries kept run from 0 to DEPTH.
  localparam CNT_W = ADDR_W + 1;
  localparam ENTRY_W = WIDTH + DELTA_W + 1;
  localparam STAMP_W = 16;
  // The window at 0x800 has room for 256 entries; a larger RAM is read in pages of 256 chosen by
  // WINDOW.
  localparam IDX_W = (ADDR_W > 8) ? ADDR_W : 8;
  localparam PAGE_W = (ADDR_W > 8) ? ADDR_W - 8 : 1;
  localparam integer NPAGE = (DEPTH > 256) ? DEPTH / 256 : 1;
  localparam CMP_W = IDX_W + 1;
  localparam integer PRE_MAX_INT = DEPTH - 2;
  localparam integer LAST_INT = DEPTH - 1;
  localparam [31:0] PRE_MAX = PRE_MAX_INT;
  localparam [31:0] WINDOW_END = NPAGE;
  localparam [CNT_W-1:0] LAST_CNT = LAST_INT[CNT_W-1:0];
  localparam [CNT_W-1:0] ONE_CNT = 1;
  localparam [DELTA_W:0] ONE_DELTA = 1;

  // Register word addresses (s_paddr[10:2]) below the readout window.
  localparam [8:0] REG_CTRL = 9'h000;
  localparam [8:0] REG_MASK = 9'h001;
  localparam [8:0] REG_MATCH = 9'h002;
  localparam [8:0] REG_EDGE = 9'h003;
  localparam [8:0] REG_PRE = 9'h004;
  localparam [8:0] REG_POST = 9'h005;
  localparam [8:0] REG_STATUS = 9'h006;
  localparam [8:0] REG_TRIG_POS = 9'h007;
  localparam [8:0] REG_WINDOW = 9'h008;

  localparam CTRL_ARM = 0;
  localparam CTRL_DISARM = 1;
  localparam CTRL_EN_MATCH = 4;
  localparam CTRL_EN_EDGE = 5;
  localparam CTRL_EN_EXT = 6;
  localparam CTRL_COMBINE_AND = 8;
  localparam STATUS_OVERFLOW = 4;
  localparam FULL_STROBE = 4'b1111;

  // Capture state.
  reg [1:0] state_reg;
  reg [1:0] state_next;
  reg [CNT_W-1:0] count_reg;
  reg [CNT_W-1:0] count_next;
  reg [ADDR_W-1:0] start_reg;
  reg [ADDR_W-1:0] start_next;
  reg [ADDR_W-1:0] wr_ptr_reg;
  reg [ADDR_W-1:0] wr_ptr_next;
  reg [ADDR_W-1:0] post_count_reg;
  reg [ADDR_W-1:0] post_count_next;
  reg [ADDR_W-1:0] trig_idx_reg;
  reg [ADDR_W-1:0] trig_idx_next;
  reg [STAMP_W-1:0] stamp_reg;
  reg [STAMP_W-1:0] stamp_next;
  // Cycles since the last stored entry; the top value 2^DELTA_W means more than the field holds.
  reg [DELTA_W:0] delta_count_reg;
  reg [DELTA_W:0] delta_count_next;
  reg overflow_reg;
  reg overflow_next;
  reg [WIDTH-1:0] last_sample_reg;
  reg [WIDTH-1:0] last_sample_next;
  reg [WIDTH-1:0] prev_probe_reg;

  // Configuration.
  reg en_match_reg;
  reg en_match_next;
  reg en_edge_reg;
  reg en_edge_next;
  reg en_ext_reg;
  reg en_ext_next;
  reg combine_and_reg;
  reg combine_and_next;
  reg [WIDTH-1:0] mask_reg;
  reg [WIDTH-1:0] mask_next;
  reg [WIDTH-1:0] match_reg;
  reg [WIDTH-1:0] match_next;
  reg [WIDTH-1:0] edge_reg;
  reg [WIDTH-1:0] edge_next;
  reg [ADDR_W-1:0] pre_reg;
  reg [ADDR_W-1:0] pre_next;
  reg [ADDR_W-1:0] post_reg;
  reg [ADDR_W-1:0] post_next;
  reg [PAGE_W-1:0] window_reg;
  reg [PAGE_W-1:0] window_next;

  // APB transfer, decided at the SETUP edge and answered at the ACCESS edge; loaded only at APB
  // edges.
  reg [31:0] prdata_reg;
  reg [31:0] prdata_next;
  reg wait_reg;
  reg wait_next;
  reg werr_reg;
  reg werr_next;
  reg wcfg_reg;
  reg wcfg_next;
  reg rd_entry_reg;
  reg rd_entry_next;
  reg rd_hi_reg;
  reg rd_hi_next;
  reg rd_valid_reg;
  reg rd_valid_next;

  wire [ENTRY_W-1:0] ram_rd_data;

  (* unused *)
  wire [2:0] unused_pprot = s_pprot;
  (* unused *)
  wire [1:0] unused_paddr = s_paddr[1:0];

  // Trigger and store-on-change.
  wire armed = (state_reg == ARMED);
  wire triggered = (state_reg == TRIGGERED);
  wire busy = armed || triggered;
  // The first armed cycle is the only armed cycle with nothing kept yet.
  wire first_cycle = armed && (count_reg == {CNT_W{1'b0}});
  wire changed = (probe != last_sample_reg);

  wire match_hit = (((probe ^ match_reg) & mask_reg) == {WIDTH{1'b0}});
  wire edge_hit = (((probe ^ prev_probe_reg) & edge_reg) != {WIDTH{1'b0}});
  wire any_source = en_match_reg || en_edge_reg || en_ext_reg;
  wire all_sources = any_source && (!en_match_reg || match_hit) && (!en_edge_reg || edge_hit) &&
      (!en_ext_reg || ext_trig);
  wire one_source = (en_match_reg && match_hit) || (en_edge_reg && edge_hit) ||
      (en_ext_reg && ext_trig);
  wire trigger = combine_and_reg ? all_sources : one_source;
  wire trig_take = armed && !first_cycle && trigger;

  wire post_open = (post_count_reg != post_reg);
  wire store_pre = armed && (first_cycle || trig_take || changed);
  wire store_post = triggered && post_open && changed;
  wire store = store_pre || store_post;
  // Before the trigger the kept entries form a ring of PRE + 1: a new entry drops the oldest.
  wire ring_full = (count_reg == ({1'b0, pre_reg} + ONE_CNT));
  wire delta_sat = delta_count_reg[DELTA_W];
  wire [DELTA_W-1:0] entry_delta = delta_sat ? {DELTA_W{1'b1}} : delta_count_reg[DELTA_W-1:0];
  wire [ENTRY_W-1:0] entry = {trig_take, entry_delta, probe};

  // APB decode. The master holds every APB signal between APB edges (cycles with pclken high), so
  // a phase is taken only at its edge: once per transfer, however many cycles the phase is held.
  wire setup = s_psel && !s_penable;
  wire access = s_psel && s_penable;
  wire setup_edge = pclken && setup;
  wire access_edge = pclken && access;
  wire in_entries = s_paddr[11];
  wire [8:0] reg_word = s_paddr[10:2];
  wire is_ctrl = !in_entries && (reg_word == REG_CTRL);
  wire is_mask = !in_entries && (reg_word == REG_MASK);
  wire is_match = !in_entries && (reg_word == REG_MATCH);
  wire is_edge = !in_entries && (reg_word == REG_EDGE);
  wire is_pre = !in_entries && (reg_word == REG_PRE);
  wire is_post = !in_entries && (reg_word == REG_POST);
  wire is_window = !in_entries && (reg_word == REG_WINDOW);
  wire writable = is_ctrl || is_mask || is_match || is_edge || is_pre || is_post || is_window;

  // PRE and POST must fit together in the RAM: PRE + 1 + POST <= DEPTH.
  wire [CNT_W-1:0] pre_sum = {1'b0, s_pwdata[ADDR_W-1:0]} + {1'b0, post_reg};
  wire [CNT_W-1:0] post_sum = {1'b0, s_pwdata[ADDR_W-1:0]} + {1'b0, pre_reg};
  wire pre_fits = (s_pwdata <= PRE_MAX) && (pre_sum <= LAST_CNT);
  wire post_fits = (s_pwdata[31:ADDR_W] == {(32 - ADDR_W) {1'b0}}) && (post_sum <= LAST_CNT);
  wire window_fits = (s_pwdata < WINDOW_END);
  wire value_bad = (is_pre && !pre_fits) || (is_post && !post_fits) || (is_window && !window_fits);
  // Capture configuration, refused while a capture runs; a CTRL write with disarm is always taken.
  wire cfg_word = (is_ctrl && !s_pwdata[CTRL_DISARM]) || is_mask || is_match || is_edge ||
      is_pre || is_post;

  wire refused = werr_reg || (wcfg_reg && busy);
  // A write never has a wait state, so its ACCESS edge is the one with PREADY high.
  wire write_ok = access_edge && s_pwrite && !refused;

  // Readout index: capture order, 0 the oldest kept entry; the RAM address counts from the ring's
  // start, modulo DEPTH.
  wire [IDX_W-1:0] read_index;
  generate
    if (DEPTH > 256) begin : g_window
      assign read_index = {window_reg, s_paddr[10:3]};
    end else begin : g_no_window
      assign read_index = s_paddr[10:3];
    end
  endgenerate
  wire [ADDR_W-1:0] ram_rd_addr = start_reg + read_index[ADDR_W-1:0];
  wire ram_rd_en = setup_edge && !s_pwrite && in_entries;

  reg [CMP_W-1:0] index_ext;
  reg [CMP_W-1:0] count_ext;
  always @* begin
    index_ext = {CMP_W{1'b0}};
    index_ext[IDX_W-1:0] = read_index;
    count_ext = {CMP_W{1'b0}};
    count_ext[CNT_W-1:0] = count_reg;
  end

  // Register read data, taken at the SETUP edge.
  reg [31:0] reg_rdata;
  always @* begin
    reg_rdata = 32'd0;
    if (!in_entries) begin
      case (reg_word)
        REG_CTRL: begin
          reg_rdata[CTRL_EN_MATCH] = en_match_reg;
          reg_rdata[CTRL_EN_EDGE] = en_edge_reg;
          reg_rdata[CTRL_EN_EXT] = en_ext_reg;
          reg_rdata[CTRL_COMBINE_AND] = combine_and_reg;
        end
        REG_MASK: reg_rdata[WIDTH-1:0] = mask_reg;
        REG_MATCH: reg_rdata[WIDTH-1:0] = match_reg;
        REG_EDGE: reg_rdata[WIDTH-1:0] = edge_reg;
        REG_PRE: reg_rdata[ADDR_W-1:0] = pre_reg;
        REG_POST: reg_rdata[ADDR_W-1:0] = post_reg;
        REG_STATUS: begin
          reg_rdata[1:0] = state_reg;
          reg_rdata[STATUS_OVERFLOW] = overflow_reg;
          reg_rdata[16+:CNT_W] = count_reg;
        end
        REG_TRIG_POS: begin
          reg_rdata[ADDR_W-1:0] = trig_idx_reg;
          reg_rdata[31:16] = stamp_reg;
        end
        REG_WINDOW: reg_rdata[PAGE_W-1:0] = window_reg;
        default: reg_rdata = 32'd0;
      endcase
    end
  end

  // Readout data: the entry as ENTRY_LO or ENTRY_HI, zero past the kept entries.
  reg [31:0] entry_rdata;
  always @* begin
    entry_rdata = 32'd0;
    if (rd_valid_reg) begin
      if (rd_hi_reg) begin
        entry_rdata[DELTA_W-1:0] = ram_rd_data[WIDTH+:DELTA_W];
        entry_rdata[31] = ram_rd_data[ENTRY_W-1];
      end else begin
        entry_rdata[WIDTH-1:0] = ram_rd_data[WIDTH-1:0];
      end
    end
  end

  // Next state: capture first, then the APB write of an ACCESS edge, which takes precedence.
  always @* begin
    state_next = state_reg;
    count_next = count_reg;
    start_next = start_reg;
    wr_ptr_next = wr_ptr_reg;
    post_count_next = post_count_reg;
    trig_idx_next = trig_idx_reg;
    stamp_next = stamp_reg;
    delta_count_next = delta_count_reg;
    overflow_next = overflow_reg;
    last_sample_next = last_sample_reg;
    en_match_next = en_match_reg;
    en_edge_next = en_edge_reg;
    en_ext_next = en_ext_reg;
    combine_and_next = combine_and_reg;
    mask_next = mask_reg;
    match_next = match_reg;
    edge_next = edge_reg;
    pre_next = pre_reg;
    post_next = post_reg;
    window_next = window_reg;

    if (store) begin
      wr_ptr_next = wr_ptr_reg + 1'b1;
      last_sample_next = probe;
      delta_count_next = ONE_DELTA;
      if (delta_sat) overflow_next = 1'b1;
      if (armed && ring_full) start_next = start_reg + 1'b1;
      else count_next = count_reg + 1'b1;
      if (store_post) post_count_next = post_count_reg + 1'b1;
    end else if (busy && !delta_sat) begin
      delta_count_next = delta_count_reg + 1'b1;
    end
    // The trigger entry's index: what is kept before it, at most PRE.
    if (trig_take) trig_idx_next = ring_full ? pre_reg : count_reg[ADDR_W-1:0];
    // Cycles from the first armed cycle to the trigger cycle, saturating.
    if (armed && !trig_take && (stamp_reg != {STAMP_W{1'b1}})) stamp_next = stamp_reg + 1'b1;

    case (state_reg)
      ARMED: begin
        if (trig_take) state_next = TRIGGERED;
      end
      TRIGGERED: begin
        if (post_count_next == post_reg) state_next = DONE;
      end
      default: state_next = state_reg;
    endcase

    if (write_ok) begin
      if (is_mask) mask_next = s_pwdata[WIDTH-1:0];
      if (is_match) match_next = s_pwdata[WIDTH-1:0];
      if (is_edge) edge_next = s_pwdata[WIDTH-1:0];
      if (is_pre) pre_next = s_pwdata[ADDR_W-1:0];
      if (is_post) post_next = s_pwdata[ADDR_W-1:0];
      if (is_window) window_next = s_pwdata[PAGE_W-1:0];
      if (is_ctrl) begin
        if (!busy) begin
          en_match_next = s_pwdata[CTRL_EN_MATCH];
          en_edge_next = s_pwdata[CTRL_EN_EDGE];
          en_ext_next = s_pwdata[CTRL_EN_EXT];
          combine_and_next = s_pwdata[CTRL_COMBINE_AND];
        end
        // Disarm wins over arm in the same write.
        if (s_pwdata[CTRL_DISARM]) begin
          state_next = IDLE;
        end else if (s_pwdata[CTRL_ARM]) begin
          state_next = ARMED;
          count_next = {CNT_W{1'b0}};
          start_next = {ADDR_W{1'b0}};
          wr_ptr_next = {ADDR_W{1'b0}};
          post_count_next = {ADDR_W{1'b0}};
          trig_idx_next = {ADDR_W{1'b0}};
          stamp_next = {STAMP_W{1'b0}};
          delta_count_next = {(DELTA_W + 1) {1'b0}};
          overflow_next = 1'b0;
        end
      end
    end
  end

  // The APB answer is decided at the SETUP edge from the stable address, data and strobe; only the
  // state check waits for the ACCESS edge, as a capture can end between the two. Between APB edges
  // these registers hold, so the wait state lasts the whole first ACCESS phase.
  always @* begin
    prdata_next = prdata_reg;
    rd_entry_next = rd_entry_reg;
    rd_hi_next = rd_hi_reg;
    rd_valid_next = rd_valid_reg;
    werr_next = werr_reg;
    wcfg_next = wcfg_reg;
    wait_next = wait_reg;
    if (pclken) wait_next = 1'b0;
    if (setup_edge) begin
      werr_next = s_pwrite && ((s_pstrb != FULL_STROBE) || !writable || value_bad);
      wcfg_next = s_pwrite && cfg_word;
      wait_next = ram_rd_en;
      if (!s_pwrite) begin
        prdata_next = reg_rdata;
        rd_entry_next = in_entries;
        rd_hi_next = s_paddr[2];
        rd_valid_next = in_entries && (index_ext < count_ext);
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg       <= IDLE;
      count_reg       <= {CNT_W{1'b0}};
      start_reg       <= {ADDR_W{1'b0}};
      wr_ptr_reg      <= {ADDR_W{1'b0}};
      post_count_reg  <= {ADDR_W{1'b0}};
      trig_idx_reg    <= {ADDR_W{1'b0}};
      stamp_reg       <= {STAMP_W{1'b0}};
      delta_count_reg <= {(DELTA_W + 1) {1'b0}};
      overflow_reg    <= 1'b0;
      last_sample_reg <= {WIDTH{1'b0}};
      prev_probe_reg  <= {WIDTH{1'b0}};
      en_match_reg    <= 1'b0;
      en_edge_reg     <= 1'b0;
      en_ext_reg      <= 1'b0;
      combine_and_reg <= 1'b0;
      mask_reg        <= {WIDTH{1'b0}};
      match_reg       <= {WIDTH{1'b0}};
      edge_reg        <= {WIDTH{1'b0}};
      pre_reg         <= {ADDR_W{1'b0}};
      post_reg        <= {ADDR_W{1'b0}};
      window_reg      <= {PAGE_W{1'b0}};
      prdata_reg      <= 32'd0;
      wait_reg        <= 1'b0;
      werr_reg        <= 1'b0;
      wcfg_reg        <= 1'b0;
      rd_entry_reg    <= 1'b0;
      rd_hi_reg       <= 1'b0;
      rd_valid_reg    <= 1'b0;
    end else begin
      state_reg       <= state_next;
      count_reg       <= count_next;
      start_reg       <= start_next;
      wr_ptr_reg      <= wr_ptr_next;
      post_count_reg  <= post_count_next;
      trig_idx_reg    <= trig_idx_next;
      stamp_reg       <= stamp_next;
      delta_count_reg <= delta_count_next;
      overflow_reg    <= overflow_next;
      last_sample_reg <= last_sample_next;
      prev_probe_reg  <= probe;
      en_match_reg    <= en_match_next;
      en_edge_reg     <= en_edge_next;
      en_ext_reg      <= en_ext_next;
      combine_and_reg <= combine_and_next;
      mask_reg        <= mask_next;
      match_reg       <= match_next;
      edge_reg        <= edge_next;
      pre_reg         <= pre_next;
      post_reg        <= post_next;
      window_reg      <= window_next;
      prdata_reg      <= prdata_next;
      wait_reg        <= wait_next;
      werr_reg        <= werr_next;
      wcfg_reg        <= wcfg_next;
      rd_entry_reg    <= rd_entry_next;
      rd_hi_reg       <= rd_hi_next;
      rd_valid_reg    <= rd_valid_next;
    end
  end

  zdma_trace_ram #(
      .DEPTH (DEPTH),
      .WIDTH (ENTRY_W),
      .ADDR_W(ADDR_W)
  ) u_ram (
      .clk    (clk),
      .wr_en  (store),
      .wr_addr(wr_ptr_reg),
      .wr_data(entry),
      .rd_en  (ram_rd_en),
      .rd_addr(ram_rd_addr),
      .rd_data(ram_rd_data)
  );

  // PREADY is low only through the first ACCESS phase of a readout read, up to and including its
  // first ACCESS edge. PSLVERR is high only in ACCESS and is not gated by pclken, which keeps
  // pclken off the output path: the master samples it at the ACCESS edge, where it is the same
  // refusal that blocks the write.
  assign s_pready  = !wait_reg;
  assign s_pslverr = access && refused;
  assign s_prdata  = rd_entry_reg ? entry_rdata : prdata_reg;
  assign state     = state_reg;

endmodule
