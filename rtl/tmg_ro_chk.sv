module tmg_ro_chk
  import tmg_pkg::*;
#(
    parameter int unsigned RESULT_CYCLES = 12,
    parameter int unsigned CTRL_STAGES   = LANE_CMD_LEAD + RESULT_CYCLES - 1,
    parameter int unsigned WORD_FIRST    = NCO_LAT,
    parameter int unsigned WORD_LAST     = LANE_CMD_LEAD + 5,
    parameter int unsigned RESULT_FIRST  = LANE_CMD_LEAD + 6
) (
    input logic                                  clk,
    input logic                                  rst_n,
    input logic                                  host_seq_abort_i,
    input logic       [   TIME_W-1:0]            host_timebase_i,
    input logic                                  host_tb_load_i,
    input logic       [CTRL_STAGES:0][TONES-1:0] word_tones,
    input logic       [CTRL_STAGES:0][TONES-1:0] last_tones,
    input logic       [CTRL_STAGES:0]            ctrl_valid,
    input slot_word_t [    TONES-1:0]            frame_word,
    input logic       [    TONES-1:0]            nco_gate_q,
    input logic       [    TONES-1:0]            word_gate_q,
    input logic       [    TONES-1:0]            result_gate_q,
    input logic                                  adc_gate_q,
    input logic                                  window_notice,
    input logic                                  window_active_q,
    input logic                                  host_request,
    input logic                                  host_ready,
    input ro_result_t [    TONES-1:0]            ro_fb_result_o
);

  int failures = 0;

  localparam logic [TIME_W-1:0] RESULT_AGE = TIME_W'(RESULT_CYCLES << WORD_SHIFT);

  // cycles since the last timebase load, saturating
  int load_age = 0;

  always @(posedge clk) begin
    if (host_tb_load_i) begin
      load_age <= 0;
    end else if (load_age <= RESULT_CYCLES + LANE_CMD_LEAD) begin
      load_age <= load_age + 1;
    end
  end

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

    // A load leaves the adc words of its next eight cycles in the old count, so a result's time
    // follows the timebase only when no load came in the command lead before its last word.
    assert property (@(posedge clk) disable iff (!rst_n)
        ro_fb_result_o[k].valid && (load_age > RESULT_CYCLES + LANE_CMD_LEAD) |->
        ro_fb_result_o[k].time_stamp == host_timebase_i - RESULT_AGE)
    else begin
      $error("tone %0d result time is not the last word", k);
      failures++;
    end
  end

  // every register behind a clock gate loads only while its gate is open
  logic [TONES-1:0] nco_busy;
  logic [TONES-1:0][NCO_LAT-1:1] nco_history;
  logic [TONES-1:0] word_busy;
  logic [TONES-1:0] result_busy;

  always_comb begin
    word_busy   = '0;
    result_busy = '0;
    for (int k = 0; k < TONES; k++) begin
      nco_busy[k] = frame_word[k].active || (|nco_history[k]);
    end
    for (int n = WORD_FIRST; n <= WORD_LAST; n++) begin
      word_busy = word_busy | word_tones[n];
    end
    for (int n = RESULT_FIRST; n <= CTRL_STAGES; n++) begin
      result_busy = result_busy | last_tones[n];
    end
  end

  // the nco's own active pipeline, NCO_LAT stages behind its word input
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nco_history <= '0;
    end else begin
      for (int k = 0; k < TONES; k++) begin
        nco_history[k] <= host_seq_abort_i ? '0 : (NCO_LAT - 1)'({nco_history[k], frame_word[k].active});
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) (nco_busy & ~nco_gate_q) == '0)
  else begin
    $error("tone nco active behind a closed clock gate");
    failures++;
  end

  assert property (@(posedge clk) disable iff (!rst_n) (word_busy & ~word_gate_q) == '0)
  else begin
    $error("tone word stage active behind a closed clock gate");
    failures++;
  end

  assert property (@(posedge clk) disable iff (!rst_n) (result_busy & ~result_gate_q) == '0)
  else begin
    $error("tone result stage active behind a closed clock gate");
    failures++;
  end

  assert property (@(posedge clk) disable iff (!rst_n) ctrl_valid[LANE_CMD_LEAD] |-> adc_gate_q)
  else begin
    $error("adc capture behind a closed clock gate");
    failures++;
  end

  // one window at a time
  assert property (@(posedge clk) disable iff (!rst_n) window_notice |-> !window_active_q)
  else begin
    $error("window notice while a window runs");
    failures++;
  end

  // host port answers every request in the next cycle, one beat a cycle
  assert property (@(posedge clk) disable iff (!rst_n) host_request |=> host_ready)
  else begin
    $error("weight port did not answer");
    failures++;
  end

  assert property (@(posedge clk) disable iff (!rst_n) host_ready |-> $past(host_request))
  else begin
    $error("weight port answered no request");
    failures++;
  end

endmodule

bind tmg_ro tmg_ro_chk #(
    .WORD_FIRST  (WORD_FIRST),
    .WORD_LAST   (WORD_LAST),
    .RESULT_FIRST(RESULT_FIRST)
) u_ro_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .host_seq_abort_i(host_seq_abort_i),
    .host_timebase_i (host_timebase_i),
    .host_tb_load_i  (host_tb_load_i),
    .word_tones      (word_tones),
    .last_tones      (last_tones),
    .ctrl_valid      (ctrl_valid),
    .frame_word      (frame_word),
    .nco_gate_q      (nco_gate_q),
    .word_gate_q     (word_gate_q),
    .result_gate_q   (result_gate_q),
    .adc_gate_q      (adc_gate_q),
    .window_notice   (frame_ro_window.valid),
    .window_active_q (window_active_q),
    .host_request    (host_ro_mem_i.valid),
    .host_ready      (ro_host_mem_o.ready),
    .ro_fb_result_o  (ro_fb_result_o)
);
