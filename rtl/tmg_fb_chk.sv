module tmg_fb_chk
  import tmg_pkg::*;
#(
    parameter int unsigned N_THR = 8,
    parameter int unsigned N_RO  = 2
) (
    input logic                                                     clk,
    input logic                                                     rst_n,
    input logic                                                     host_seq_abort_i,
    input logic       [                     TIME_W-1:0]             host_timebase_i,
    input logic       [                     TIME_W-1:0]             timebase_ahead_q,
    input logic       [                     TIME_W-1:0]             result_time_in,
    input logic       [                      N_THR-1:0]             timer_fire,
    input logic       [                      N_THR-1:0][TIME_W-1:0] timer_time_q,
    input ro_result_t [                       N_RO-1:0][ TONES-1:0] ro_fb_result_i,
    // sized for the largest build, and a smaller build leaves the upper sources idle
    /* verilator lint_off UNUSEDSIGNAL */
    input tq_free_t   [             RESULT_SOURCES-1:0]             fb_sched_result_o,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic       [                   RESULT_W-1:0]             m_axis_tdata,
    input logic                                                     m_axis_tvalid,
    input logic                                                     m_axis_tready,
    input logic       [$clog2(RESULT_FIFO_DEPTH+1)-1:0]             fifo_level_q,
    input logic       [$clog2(RESULT_FIFO_DEPTH+1)-1:0]             fifo_room,
    input logic                                                     fifo_pop,
    input logic       [       $clog2(N_RO*TONES+1)-1:0]             record_accept_count
);

  int failures = 0;

  localparam int unsigned RECORDS = N_RO * TONES;

  // stream stability
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid && !m_axis_tready |=> m_axis_tvalid && $stable(
      m_axis_tdata
  ))
  else begin
    $error("stream record changed before tready");
    failures++;
  end

  // fifo bounds
  assert property (@(posedge clk) disable iff (!rst_n) 32'(fifo_level_q) <= RESULT_FIFO_DEPTH)
  else begin
    $error("result fifo overflow");
    failures++;
  end

  assert property (@(posedge clk) disable iff (!rst_n) fifo_pop |-> fifo_level_q != '0)
  else begin
    $error("result fifo underflow");
    failures++;
  end

  assert property (@(posedge clk) disable iff (!rst_n) 32'(record_accept_count) <= 32'(fifo_room))
  else begin
    $error("result fifo written past its room");
    failures++;
  end

  // fixed routing latency
  for (genvar s = 0; s < RECORDS; s++) begin : g_route
    assert property (@(posedge clk) disable iff (!rst_n)
        ro_fb_result_i[s/TONES][s%TONES].valid && !host_seq_abort_i ##1 !host_seq_abort_i
        |=> fb_sched_result_o[s].valid &&
            fb_sched_result_o[s].thread == $past(
        ro_fb_result_i[s/TONES][s%TONES].thread, 2
    ))
    else begin
      $error("result %0d not routed in two cycles", s);
      failures++;
    end

    assert property (@(posedge clk) disable iff (!rst_n) fb_sched_result_o[s].valid |-> $past(
        ro_fb_result_i[s/TONES][s%TONES].valid, 2
    ))
    else begin
      $error("result %0d routed without a result", s);
      failures++;
    end
  end

  // the registered timebase for the timers is two words ahead of the timebase of its cycle
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> timebase_ahead_q == host_timebase_i + TIME_W'(2 * DAC_SAMPLES))
  else begin
    $error("timer timebase differs from the timebase");
    failures++;
  end

  // a timer is counted in a cycle whose timebase has reached its word, never earlier
  for (genvar t = 0; t < N_THR; t++) begin : g_timer
    assert property (@(posedge clk) disable iff (!rst_n) timer_fire[t] |=> !time_before(
        host_timebase_i, word_of($past(timer_time_q[t]))
    ))
    else begin
      $error("timer %0d fired before its word", t);
      failures++;
    end
  end

  // the results of one cycle carry one time
  for (genvar s = 0; s < RECORDS; s++) begin : g_result_time
    assert property (@(posedge clk) disable iff (!rst_n) ro_fb_result_i[s/TONES][s%TONES].valid |->
        ro_fb_result_i[s/TONES][s%TONES].time_stamp == result_time_in)
    else begin
      $error("result %0d differs in time from the others of its cycle", s);
      failures++;
    end
  end

  // cover points
  c_fifo_full :
  cover property (@(posedge clk) disable iff (!rst_n) 32'(fifo_level_q) == RESULT_FIFO_DEPTH);

  c_record_held :
  cover property (@(posedge clk) disable iff (!rst_n) m_axis_tvalid && !m_axis_tready);

endmodule

bind tmg_fb tmg_fb_chk #(
    .N_THR(N_THR),
    .N_RO (N_RO)
) u_fb_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .host_seq_abort_i   (host_seq_abort_i),
    .host_timebase_i    (host_timebase_i),
    .timebase_ahead_q   (timebase_ahead_q),
    .result_time_in     (result_time_in),
    .timer_fire         (timer_fire),
    .timer_time_q       (timer_time_q),
    .ro_fb_result_i     (ro_fb_result_i),
    .fb_sched_result_o  (fb_sched_result_o),
    .m_axis_tdata       (m_axis_tdata),
    .m_axis_tvalid      (m_axis_tvalid),
    .m_axis_tready      (m_axis_tready),
    .fifo_level_q       (fifo_level_q),
    .fifo_room          (fifo_room),
    .fifo_pop           (fifo_pop),
    .record_accept_count(record_accept_count)
);
