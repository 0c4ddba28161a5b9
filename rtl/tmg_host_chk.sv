// assertions sample the reset that the flops use asynchronously
/* verilator lint_off SYNCASYNCNET */
module tmg_host_chk
  import tmg_pkg::*;
(
    input logic              clk,
    input logic              rst_n,
    input logic [TIME_W-1:0] host_timebase_o,
    input logic              host_tb_load_o,
    input logic [TIME_W-1:0] host_tb_value_o,
    input logic [TIME_W-1:0] host_lane_tb_value_o
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // the load strobe comes one cycle ahead of the loaded value
  // disable iff reads rst_n as it is, so the steps also wait for its sampled value
  a_tb_loaded :
  assert property (host_tb_load_o |=> host_timebase_o == $past(host_tb_value_o));
  a_tb_steps :
  assert property (rst_n && !host_tb_load_o |=> host_timebase_o == $past(
      host_timebase_o
  ) + TIME_W'(DAC_SAMPLES));
  // output lanes load their own time with the predistorter's lead added
  a_tb_lane_value :
  assert property (host_lane_tb_value_o == host_tb_value_o + TIME_W'(PD_LATENCY * DAC_SAMPLES));
  a_tb_word :
  assert property (host_tb_value_o[WORD_SHIFT-1:0] == '0 && host_timebase_o[WORD_SHIFT-1:0] == '0);

endmodule
/* verilator lint_on SYNCASYNCNET */

bind tmg_host tmg_host_chk u_tmg_host_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .host_timebase_o     (host_timebase_o),
    .host_tb_load_o      (host_tb_load_o),
    .host_tb_value_o     (host_tb_value_o),
    .host_lane_tb_value_o(host_lane_tb_value_o)
);
