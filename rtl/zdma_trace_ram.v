// zdma_trace_ram: the trace RAM, DEPTH entries of WIDTH bits, behind a RAM wrapper: one write
// port and one read port with a registered read (one cycle latency, data held while rd_en is
// low), as a synchronous SRAM. This release keeps flops behind the wrapper.
module zdma_trace_ram #(
    parameter DEPTH  = 64,
    parameter WIDTH  = 49,
    parameter ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  wire              clk,
    input  wire              wr_en,
    input  wire [ADDR_W-1:0] wr_addr,
    input  wire [ WIDTH-1:0] wr_data,
    input  wire              rd_en,
    input  wire [ADDR_W-1:0] rd_addr,
    output reg  [ WIDTH-1:0] rd_data
);

  // Parameter ranges: an illegal value instantiates a module that does not exist.
  generate
    if (DEPTH < 2 || (DEPTH & (DEPTH - 1)) != 0) begin : g_bad_depth
      zdma_trace_ram_illegal_DEPTH u_bad ();
    end
    if (WIDTH < 1) begin : g_bad_width
      zdma_trace_ram_illegal_WIDTH u_bad ();
    end
  endgenerate

  // Contents and read data are datapath: not reset.
  reg [WIDTH-1:0] mem[0:DEPTH-1];

  always @(posedge clk) begin
    if (wr_en) mem[wr_addr] <= wr_data;
  end

  always @(posedge clk) begin
    if (rd_en) rd_data <= mem[rd_addr];
  end

endmodule
