// Reset from X on the zdma_top netlist: every flop starts unknown, rst_n is held low with the
// other inputs idle, and every control output must be 0 or 1 from the last reset cycle on.
`timescale 1ns / 1ps
`include "zdma_defs.vh"
module zdma_gls_reset_tb;
  // The netlist's parameters (zdma_top's defaults); FROZEN_W is read from the netlist's port.
  parameter NREQ = 4;
  parameter HDATA_W = 32;
  parameter COUNT_W = 16;
  parameter FROZEN_W = 1;
  localparam CLK_HALF = 10;
  localparam RESET_CYCLES = 4;
  localparam IDLE_CYCLES = 8;

  reg                            clk = 1'b0;
  reg                            rst_n = 1'b0;
  reg                            cg_en = 1'b1;
  reg  [  NREQ*`ZDMA_ADDR_W-1:0] src_addr = {NREQ * `ZDMA_ADDR_W{1'b0}};
  reg  [  NREQ*`ZDMA_ADDR_W-1:0] dst_addr = {NREQ * `ZDMA_ADDR_W{1'b0}};
  reg  [       NREQ*COUNT_W-1:0] word_count = {NREQ * COUNT_W{1'b0}};
  reg  [               NREQ-1:0] start = {NREQ{1'b0}};
  reg  [               NREQ-1:0] abort = {NREQ{1'b0}};
  reg  [            HDATA_W-1:0] m_hrdata = {HDATA_W{1'b0}};
  reg                            m_hready = 1'b1;
  reg                            m_hresp = `ZDMA_HRESP_OKAY;
  reg                            hang_clear = 1'b0;
  wire [               NREQ-1:0] done;
  wire [               NREQ-1:0] error;
  wire [NREQ*`ZDMA_STATUS_W-1:0] status;
  wire [               NREQ-1:0] busy;
  wire [               NREQ-1:0] start_ignored;
  wire [       `ZDMA_ADDR_W-1:0] m_haddr;
  wire [                    1:0] m_htrans;
  wire [                    2:0] m_hburst;
  wire [                    2:0] m_hsize;
  wire                           m_hwrite;
  wire [                    3:0] m_hprot;
  wire [            HDATA_W-1:0] m_hwdata;
  wire [        `ZDMA_IDX_W-1:0] m_hmaster;
  wire                           hang;
  wire [           FROZEN_W-1:0] frozen_state;

  zdma_top u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .cg_en        (cg_en),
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
      .m_hmaster    (m_hmaster),
      .m_hrdata     (m_hrdata),
      .m_hready     (m_hready),
      .m_hresp      (m_hresp),
      .hang         (hang),
      .hang_clear   (hang_clear),
      .frozen_state (frozen_state)
  );

  always #CLK_HALF clk = ~clk;

  integer failures = 0;
  integer cycle;

  // A vector with an X or Z bit reduces to X; the unknown bits are listed by index.
  task check_known;
    input [8*16-1:0] name;
    input [1023:0] value;
    input integer width;
    input integer at_cycle;
    integer bit_index;
    begin
      if (^(value & ({1024{1'b1}} >> (1024 - width))) === 1'bx) begin
        $write("FAIL cycle %0d: %0s unknown in bits", at_cycle, name);
        for (bit_index = 0; bit_index < width; bit_index = bit_index + 1) begin
          if (value[bit_index] !== 1'b0 && value[bit_index] !== 1'b1) $write(" %0d", bit_index);
        end
        $write("\n");
        failures = failures + 1;
      end
    end
  endtask

  task check_outputs;
    input integer at_cycle;
    begin
      check_known("done", done, NREQ, at_cycle);
      check_known("error", error, NREQ, at_cycle);
      check_known("status", status, NREQ * `ZDMA_STATUS_W, at_cycle);
      check_known("busy", busy, NREQ, at_cycle);
      check_known("start_ignored", start_ignored, NREQ, at_cycle);
      check_known("m_htrans", m_htrans, 2, at_cycle);
      check_known("m_hburst", m_hburst, 3, at_cycle);
      check_known("m_hwrite", m_hwrite, 1, at_cycle);
      check_known("m_hmaster", m_hmaster, `ZDMA_IDX_W, at_cycle);
      check_known("hang", hang, 1, at_cycle);
      check_known("frozen_state", frozen_state, FROZEN_W, at_cycle);
      check_known("m_haddr", m_haddr, `ZDMA_ADDR_W, at_cycle);
      check_known("m_hsize", m_hsize, 3, at_cycle);
      check_known("m_hprot", m_hprot, 4, at_cycle);
    end
  endtask

  initial begin
    // Before the first clock edge the flops are unknown, so the outputs are too: without this the
    // check below could not fail.
    #1;
    if (^{done, busy, status, m_htrans, frozen_state} !== 1'bx) begin
      $display("FAIL before reset: outputs already known, flops did not start at X");
      failures = failures + 1;
    end
    // Sample each cycle's outputs half a period after its rising edge.
    for (cycle = 1; cycle <= RESET_CYCLES + IDLE_CYCLES; cycle = cycle + 1) begin
      @(posedge clk);
      #(CLK_HALF);
      if (cycle >= RESET_CYCLES) check_outputs(cycle);
      if (cycle == RESET_CYCLES) rst_n = 1'b1;
    end
    // The burst buffer's read register is data that is not reset: reported, not required.
    $display("m_hwdata after reset (not reset, data only): %b", m_hwdata);
    if (failures == 0) begin
      $display("PASS gls_reset_x");
      $finish;
    end else begin
      $fatal(1, "gls_reset_x: %0d unknown control outputs", failures);
    end
  end
endmodule
