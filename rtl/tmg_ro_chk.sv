module tmg_ro_chk
  import tmg_pkg::*;
#(
    parameter int unsigned RESULT_CYCLES = 12,
    parameter int unsigned CTRL_STAGES   = LANE_CMD_LEAD + RESULT_CYCLES - 1
) (
    input logic                                  clk,
    input logic                                  rst_n,
    input logic                                  host_seq_abort_i,
    input logic       [   TIME_W-1:0]            host_timebase_i,
    input logic       [CTRL_STAGES:0][TONES-1:0] last_tones,
    input logic                                  window_notice,
    input logic                                  window_active_q,
    input logic                                  host_request,
    input logic                                  host_ready,
    input ro_result_t [    TONES-1:0]            ro_fb_result_o
);

  int failures = 0;

  localparam logic [TIME_W-1:0] RESULT_AGE = TIME_W'(RESULT_CYCLES << WORD_SHIFT);

  // result exactly twelve cycles after the last adc word
  for (genvar k = 0; k < TONES; k++) begin : g_tone
    assert property (@(posedge clk) disable iff (!rst_n || host_seq_abort_i)
        last_tones[LANE_CMD_LEAD][k] |-> ##RESULT_CYCLES ro_fb_result_o[k].valid)
    else begin
      $error("tone %0d result missing twelve cycles after its last word", k);
      failures++;
    end

    // a long $past is cheap here, the pipeline is one bit per tone
    /* verilator lint_off TICKCOUNT */
    assert property (@(posedge clk) disable iff (!rst_n) ro_fb_result_o[k].valid |-> $past(
        last_tones[LANE_CMD_LEAD][k], RESULT_CYCLES
    ))
    else begin
      $error("tone %0d result without a window end", k);
      failures++;
    end
    /* verilator lint_on TICKCOUNT */

    assert property (@(posedge clk) disable iff (!rst_n)
        ro_fb_result_o[k].valid |-> ro_fb_result_o[k].time_stamp == host_timebase_i - RESULT_AGE)
    else begin
      $error("tone %0d result time is not the last word", k);
      failures++;
    end
  end

  // one window at a time
  assert property (@(posedge clk) disable iff (!rst_n) window_notice |-> !window_active_q)
  else begin
    $error("window notice while a window runs");
    failures++;
  end

  // host port answers every request in the next cycle, for one cycle
  assert property (@(posedge clk) disable iff (!rst_n) host_request && !host_ready |=> host_ready)
  else begin
    $error("weight port did not answer");
    failures++;
  end

  assert property (@(posedge clk) disable iff (!rst_n) host_ready |=> !host_ready)
  else begin
    $error("weight port ready longer than a cycle");
    failures++;
  end

endmodule

bind tmg_ro tmg_ro_chk u_ro_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .host_seq_abort_i(host_seq_abort_i),
    .host_timebase_i (host_timebase_i),
    .last_tones      (last_tones),
    .window_notice   (frame_ro_window.valid),
    .window_active_q (window_active_q),
    .host_request    (host_ro_mem_i.valid),
    .host_ready      (ro_host_mem_o.ready),
    .ro_fb_result_o  (ro_fb_result_o)
);
