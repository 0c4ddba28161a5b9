module tmg_clk_gate (
    input  logic clk,
    input  logic en,
    input  logic test_en,
    output logic gclk
);

  // Proofs run on one clock, so the gate passes every edge. A harness that uses
  // it must show that no flop behind a gate changes while its enable is low.
  assign gclk = clk;

endmodule
