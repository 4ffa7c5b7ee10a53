// Post-silicon bench around the documents' handshake module (Formal for Post-Silicon Debug).
// The fixture is read without FORMAL, so its own lab-note block stays out; each run's assumptions
// are chosen here by macro, one run per row of the documents' table, with reset in step 0 in all.
module hs2_repro_bench (
    input clk,
    input rst,
    input start,
    input abort,
    input dma_en,
    input cg_en
);

  wire gnt;
  wire stuck;

  // HS2_REPRO_DUT names the module under test: hs2 or its fixed form hs2_fixed.
  `HS2_REPRO_DUT u_dut (
      .clk   (clk),
      .rst   (rst),
      .start (start),
      .abort (abort),
      .dma_en(dma_en),
      .cg_en (cg_en),
      .gnt   (gnt),
      .stuck (stuck)
  );

  // Reset in step 0, released afterwards: the bench's reset rule in every row.
  always @(posedge clk) begin
    if ($initstate) begin
      assume (rst);
    end else begin
      assume (!rst);
    end
  end

  // The environment of each row, written as the documents write the lab notes.
`ifdef ENV_LAB
  // Lab notes: DMA enabled, clock gating on.
  always @(*) begin
    assume (dma_en);
    assume (cg_en);
  end
`endif
`ifdef ENV_NO_GATING
  // Clock gating forced off: the arbiter steps every cycle.
  always @(*) assume (!cg_en);
`endif
`ifdef ENV_NO_ABORT
  // The trap row: "the lab saw no abort" removes the cause.
  always @(*) assume (!abort);
`endif

`ifdef CHECK_PROVE
  // The fix as a claim: the symptom is impossible from reset.
  always @(posedge clk) if (!rst) assert (!stuck);
`else
  // The symptom as a question; a grant cover shows the environment still lets the handshake run.
  always @(posedge clk) begin
    if (!rst) begin
      cover_stuck : cover (stuck);
      cover_grant : cover (gnt);
    end
  end
`endif

endmodule
