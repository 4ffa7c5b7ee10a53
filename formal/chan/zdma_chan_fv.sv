// Formal bench of the channel: one zdma_chan behind the real zdma_arb at NREQ 1, as the channel
// is used alone. Pins, cg_en and the AHB slave are free inputs; the slave environment assumes
// the AHB-Lite slave rules and nothing else. The checkers carry the assertions and covers; the
// bench adds the strengthening invariants of the chunk-plan proof.
`include "zdma_defs.vh"
module zdma_chan_fv #(
    parameter int HDATA_W   = 32,
    parameter int BURST_MAX = 16,
    parameter int COUNT_W   = 16,
    parameter int GATE_DIV  = 2
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    cg_en,
    input logic [`ZDMA_ADDR_W-1:0] src_addr,
    input logic [`ZDMA_ADDR_W-1:0] dst_addr,
    input logic [     COUNT_W-1:0] word_count,
    input logic                    start,
    input logic                    abort,
    input logic [     HDATA_W-1:0] m_hrdata,
    input logic                    m_hready,
    input logic                    m_hresp
);

  logic                         done;
  logic                         error;
  logic [   `ZDMA_STATUS_W-1:0] status;
  logic                         busy;
  logic                         start_ignored;
  logic [     `ZDMA_ADDR_W-1:0] m_haddr;
  logic [                  1:0] m_htrans;
  logic [                  2:0] m_hburst;
  logic [                  2:0] m_hsize;
  logic                         m_hwrite;
  logic [                  3:0] m_hprot;
  logic [          HDATA_W-1:0] m_hwdata;
  logic                         arb_req;
  logic                         arb_cancel;
  logic                         arb_own;
  logic                         arb_gnt;
  logic                         arb_taken;
  logic [ `ZDMA_HS_STATE_W-1:0] hs_state;
  logic [`ZDMA_CTL_STATE_W-1:0] ctl_state;
  logic [`ZDMA_MST_STATE_W-1:0] mst_state;
  logic                         step_en;
  logic [`ZDMA_ARB_STATE_W-1:0] arb_state;
  logic [      `ZDMA_IDX_W-1:0] winner;
  logic [      `ZDMA_IDX_W-1:0] pointer;
  logic                         pending;

  zdma_chan #(
      .HDATA_W  (HDATA_W),
      .BURST_MAX(BURST_MAX),
      .COUNT_W  (COUNT_W)
  ) u_chan (
      .clk          (clk),
      .rst_n        (rst_n),
      .src_addr     (src_addr),
      .dst_addr     (dst_addr),
      .word_count   (word_count),
      .start        (start),
      .abort        (abort),
      .done         (done),
      .error        (error),
      .status       (status),
      .busy         (busy),
      .start_ignored(start_ignored),
      .m_haddr      (m_haddr),
      .m_htrans     (m_htrans),
      .m_hburst     (m_hburst),
      .m_hsize      (m_hsize),
      .m_hwrite     (m_hwrite),
      .m_hprot      (m_hprot),
      .m_hwdata     (m_hwdata),
      .m_hrdata     (m_hrdata),
      .m_hready     (m_hready),
      .m_hresp      (m_hresp),
      .arb_req      (arb_req),
      .arb_cancel   (arb_cancel),
      .arb_own      (arb_own),
      .arb_gnt      (arb_gnt),
      .arb_taken    (arb_taken),
      .hs_state     (hs_state),
      .ctl_state    (ctl_state),
      .mst_state    (mst_state)
  );

  zdma_arb #(
      .NREQ    (1),
      .GATE_DIV(GATE_DIV)
  ) u_arb (
      .clk      (clk),
      .rst_n    (rst_n),
      .cg_en    (cg_en),
      .req      (arb_req),
      .cancel   (arb_cancel),
      .own      (arb_own),
      .gnt      (arb_gnt),
      .taken    (arb_taken),
      .step_en  (step_en),
      .arb_state(arb_state),
      .winner   (winner),
      .pointer  (pointer),
      .pending  (pending)
  );

  // The channel checker, in the context of an NREQ 1 arbiter and any pattern of cg_en.
  zdma_chan_chk #(
      .HDATA_W  (HDATA_W),
      .BURST_MAX(BURST_MAX),
      .COUNT_W  (COUNT_W),
      .GATE_DIV (GATE_DIV),
      .NREQ     (1)
  ) u_chan_chk (
      .clk          (clk),
      .rst_n        (rst_n),
      .src_addr     (src_addr),
      .dst_addr     (dst_addr),
      .word_count   (word_count),
      .start        (start),
      .abort_pin    (abort),
      .done         (done),
      .error        (error),
      .status       (status),
      .busy         (busy),
      .start_ignored(start_ignored),
      .m_haddr      (m_haddr),
      .m_htrans     (m_htrans),
      .m_hburst     (m_hburst),
      .m_hsize      (m_hsize),
      .m_hwrite     (m_hwrite),
      .m_hprot      (m_hprot),
      .m_hwdata     (m_hwdata),
      .m_hready     (m_hready),
      .m_hresp      (m_hresp),
      .arb_req      (arb_req),
      .arb_cancel   (arb_cancel),
      .arb_own      (arb_own),
      .arb_gnt      (arb_gnt),
      .arb_taken    (arb_taken),
      .hs_state     (hs_state),
      .ctl_state    (ctl_state),
      .mst_state    (mst_state)
  );

  // The requester/arbiter pair checker: no stuck state, the pair invariants, the grant bound.
  zdma_pair_chk #(
      .NREQ     (1),
      .GATE_DIV (GATE_DIV),
      .BURST_MAX(BURST_MAX)
  ) u_pair_chk (
      .clk      (clk),
      .rst_n    (rst_n),
      .cg_en    (cg_en),
      .step_en  (step_en),
      .arb_state(arb_state),
      .hs_state (hs_state),
      .req      (arb_req),
      .cancel   (arb_cancel),
      .own      (arb_own),
      .gnt      (arb_gnt),
      .taken    (arb_taken),
      .pending  (pending)
  );

  zdma_ahb_slave_env u_slave_env (
      .clk     (clk),
      .rst_n   (rst_n),
      .m_htrans(m_htrans),
      .m_hready(m_hready),
      .m_hresp (m_hresp)
  );

  // Strengthening invariants of the chunk-plan proof: the checker's copy of the command and of
  // the plan (next source and destination, words left, the current chunk) against the transfer
  // control's registers, and the tenure in flight against the AHB master's. Each is asserted and
  // proven with the rest, never assumed; they read the units' registers by hierarchical name.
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

  wire [`ZDMA_CTL_STATE_W-1:0] inv_ctl = u_chan.u_ctl.state_reg;
  wire [`ZDMA_MST_STATE_W-1:0] inv_mst = u_chan.u_master.state_reg;
  wire inv_read_phase = (inv_ctl == CTL_RD_REQ) || (inv_ctl == CTL_RD_BURST);
  wire inv_write_phase = (inv_ctl == CTL_WR_REQ) || (inv_ctl == CTL_WR_BURST);
  wire inv_burst = (inv_ctl == CTL_RD_BURST) || (inv_ctl == CTL_WR_BURST);
  wire [31:0] inv_plan = 32'(u_chan.u_ctl.plan);
  wire [31:0] inv_ten_beats = 32'(u_chan_chk.ten_beats_reg);
  wire [31:0] inv_burst_plan = 32'(u_chan_chk.burst_plan_reg);
  wire [`ZDMA_ADDR_W-1:0] inv_tenure_addr =
      (inv_ctl == CTL_WR_BURST) ? u_chan.u_ctl.dst_reg : u_chan.u_ctl.src_reg;

`ifndef ZDMA_FV_NO_PLAN_INV
  // The command copy: in CHECK and in every tenure state the checker's next source, next
  // destination and words left are the control's, and so is the direction.
  a_inv_copy :
  assert property (@(posedge clk) disable iff (!rst_n)
    !((inv_ctl == CTL_CHECK) || inv_read_phase || inv_write_phase) ||
    ((u_chan_chk.next_src_reg == u_chan.u_ctl.src_reg) &&
     (u_chan_chk.next_dst_reg == u_chan.u_ctl.dst_reg) &&
     (u_chan_chk.left_reg == u_chan.u_ctl.left_reg) &&
     (u_chan_chk.expect_write_reg == inv_write_phase)));
  // Words are left in every tenure state.
  a_inv_left :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(inv_read_phase || inv_write_phase) || (u_chan.u_ctl.left_reg != '0));
  // The abort the control remembers is the checker's, from the start cycle on.
  a_inv_abort :
  assert property (@(posedge clk) disable iff (!rst_n)
    !busy ||
    (u_chan.u_ctl.abort_seen_reg == (u_chan_chk.abort_seen_reg || u_chan_chk.abort_at_start_reg)));
  // An ERROR seen by the checker is the master's, in the tenure that ends the transfer.
  a_inv_error :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(busy && u_chan_chk.err_seen_reg) || (inv_burst && u_chan.u_master.error_reg));
  // The master's data phase is the checker's.
  a_inv_data_phase :
  assert property (@(posedge clk) disable iff (!rst_n)
    u_chan.u_master.data_active_reg == u_chan_chk.dphase_reg);
  // The master is busy only in a tenure, and drives a transfer exactly in its address state.
  a_inv_master_tenure :
  assert property (@(posedge clk) disable iff (!rst_n)
    ((inv_mst == MST_IDLE) || inv_burst) &&
    ((u_chan.u_master.htrans_reg != `ZDMA_HTRANS_IDLE) == (inv_mst == MST_ADDR)));
  // The requester owns the bus exactly in the control's tenure states; the checker's tenure is
  // open, with a beat accepted once the master has left its address state.
  a_inv_own :
  assert property (@(posedge clk) disable iff (!rst_n) (hs_state == `ZDMA_HS_OWN) == inv_burst);
  a_inv_tenure_open :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(inv_burst && (inv_mst != MST_IDLE)) ||
    (!u_chan_chk.ten_closed_reg &&
     (((inv_mst != MST_LAST) && (inv_mst != MST_ERR)) || (inv_ten_beats != 0))));
  // The first beat on the bus carries the control's command: address, direction, HBURST and
  // the beats still to come after it.
  a_inv_master_first :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(inv_burst && (inv_mst == MST_ADDR) && (inv_ten_beats == 0)) ||
    ((u_chan.u_master.haddr_reg == inv_tenure_addr) &&
     (u_chan.u_master.hwrite_reg == (inv_ctl == CTL_WR_BURST)) &&
     (u_chan.u_master.hburst_reg == u_chan.u_ctl.cmd_hburst) &&
     (32'(u_chan.u_master.beats_left_reg) + 1 == inv_plan)));
  // Later beats: the beats accepted, the one on the bus and those still to come make the
  // burst's planned beats.
  a_inv_master_beats :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(inv_burst && (inv_mst == MST_ADDR) && (inv_ten_beats != 0)) ||
    (inv_ten_beats + 1 + 32'(u_chan.u_master.beats_left_reg) == inv_burst_plan));
  // After the last address phase: every beat issued, unless an abort or an ERROR cut the burst.
  a_inv_master_last :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(inv_burst && ((inv_mst == MST_LAST) || (inv_mst == MST_ERR))) ||
    (inv_ten_beats == inv_burst_plan) || u_chan_chk.abort_seen_reg || u_chan_chk.err_seen_reg);
`endif

  // An abort in a cycle when the arbiter's step enable is low, with the requester waiting.
  c_abort_step_low_wait :
  cover property (@(posedge clk) disable iff (!rst_n)
    !step_en && abort && busy && (hs_state == `ZDMA_HS_WAIT) && arb_cancel);

endmodule
