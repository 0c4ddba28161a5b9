module tb;

  localparam int unsigned CYCLES = 20000;

  logic clk;
  logic retune;
  logic hold;
  logic [7:0] freq;
  logic [7:0] phase;
  logic [7:0] tref;

  frame_formal #(
      .WIDTH(8)
  ) u_formal (
      .clk     (clk),
      .retune_i(retune),
      .hold_i  (hold),
      .freq_i  (freq),
      .phase_i (phase),
      .tref_i  (tref)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // random frequency changes against the concurrent form of the proof
  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    retune = 1'b0;
    hold   = 1'b0;
    freq   = 8'($urandom());
    phase  = 8'($urandom());
    tref   = 8'($urandom());
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      retune = ($urandom_range(7) == 0);
      hold   = ($urandom_range(3) == 0);
      freq   = 8'($urandom());
    end
    $display("PASS");
    $finish;
  end

endmodule
