module tb;

  localparam int unsigned WATCHDOG_CYCLES = 200000;

  logic clk;
  logic large_done;
  logic small_done;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  exec_bench #(
      .N_THR     (8),
      .N_OUT     (8),
      .N_RO      (2),
      .IMEM_DEPTH(4096)
  ) u_large (
      .clk (clk),
      .done(large_done)
  );

  exec_bench #(
      .N_THR     (4),
      .N_OUT     (2),
      .N_RO      (1),
      .IMEM_DEPTH(1024)
  ) u_small (
      .clk (clk),
      .done(small_done)
  );

  initial begin
    wait (large_done === 1'b1 && small_done === 1'b1);
    $display("PASS");
    $finish;
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $fatal(1, "watchdog expired");
  end

endmodule
