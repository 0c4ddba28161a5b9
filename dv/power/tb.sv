`timescale 1ns / 1ps

module tb;
  import tmg_pkg::*;

  // clock of 3.125 ns, rising edge n at 3.125 n + 1.562 ns
  localparam realtime HIGH_DELAY = 1.562ns;
  localparam realtime LOW_DELAY = 1.563ns;
  localparam realtime PERIOD = 3.125ns;

  localparam int unsigned RESET_CYCLES = 4;
  localparam int unsigned WATCHDOG_CYCLES = 100000;

  // envelope load, 16 rows of bank 1 on both lanes
  localparam int unsigned ENV_LOAD_ROWS = 16;
  localparam int unsigned BEATS_PER_ROW = ENV_ROW_BITS / AXI_DATA_W;
  localparam int unsigned POINTS_PER_BEAT = AXI_DATA_W / (2 * SAMPLE_W);
  localparam int unsigned BANK_BEAT_BIT = ENV_ROW_W + $clog2(BEATS_PER_ROW);
  localparam int unsigned LOAD_BANK = 1;

  // pulse stream: two slots back to back, one frame each
  localparam int unsigned PULSE_LEN = 64;
  localparam int unsigned PERIOD_SAMPLES = PULSE_LEN;
  localparam int unsigned VZ_OFFSET = 29;
  localparam int unsigned FREQ_OFFSET = 37;
  localparam int unsigned FIRST_PULSE_DELAY = 64;
  localparam int unsigned INSERT_LEAD = 48;
  localparam int unsigned QUEUE_LIMIT = 24;

  localparam logic [FREQ_W-1:0] FREQ_A = 40'h0A3D70A3D7;
  localparam logic [FREQ_W-1:0] FREQ_B0 = 40'h1999999999;
  localparam logic [FREQ_W-1:0] FREQ_B1 = 40'h1C71C71C71;
  localparam logic [PHASE_W-1:0] PHASE_B = 40'h2000000000;
  localparam logic [PHASE_W-1:0] VZ_STEP = 40'h4000000000;
  localparam logic [AMP_W-1:0] AMP_A = 16'h4000;
  localparam logic [AMP_W-1:0] AMP_B = 16'h6000;

  logic clk;
  logic rst_n;
  logic [TIME_W-1:0] timebase;
  logic play_insert;
  tq_entry_t play_entry;
  logic idle_insert;
  tq_entry_t idle_entry;
  logic lane_enable;
  logic bank_sel;
  mem_req_t mem_req;
  tq_free_t [TQ_RELEASE-1:0] play_free;
  tq_free_t [TQ_RELEASE-1:0] idle_free;
  mem_rsp_t play_mem_rsp;
  mem_rsp_t idle_mem_rsp;
  lane_status_t play_status;
  lane_status_t idle_status;
  logic [DAC_WORD_W-1:0] play_dac;
  logic [DAC_WORD_W-1:0] idle_dac;

  // both lanes keep the identity set, and the crossbar register between them is modelled here
  pd_set_t pd_identity;
  logic [1:0] clip;
  logic [1:0][DAC_WORD_W-1:0] xt_word;
  logic [1:0][DAC_WORD_W-1:0] xt_word_q;
  pd_select_t [1:0][PD_SOURCES-1:0] xt_select;
  pd_select_t [1:0][PD_SOURCES-1:0] xt_source;
  logic [1:0][PD_SOURCES-1:0][DAC_WORD_W-1:0] xt_lane_word;
  logic [1:0][PD_SOURCES-1:0] xt_lane_nonzero;
  logic [1:0][PD_SOURCES-1:0][SAMPLE_W-1:0] xt_lane_precursor;

  always_comb begin
    pd_identity = '0;
    pd_identity.tap[PD_PRECURSOR] = PD_COEF_W'(1) << PD_FRAC_W;
    for (int unsigned lane = 0; lane < 2; lane++) begin
      for (int unsigned source = 0; source < PD_SOURCES; source++) begin
        xt_lane_word[lane][source] = (xt_select[lane][source].enable &&
            xt_select[lane][source].lane < 2) ? xt_word_q[xt_select[lane][source].lane[0]] : '0;
        xt_lane_nonzero[lane][source] = xt_lane_word[lane][source] != '0;
        xt_lane_precursor[lane][source] = (xt_source[lane][source].enable &&
            xt_source[lane][source].lane < 2) ?
            xt_word_q[xt_source[lane][source].lane[0]][SAMPLE_W-1:0] : '0;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) xt_word_q <= '0;
    else xt_word_q <= xt_word;
  end

  tmg_lane u_play (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .host_seq_abort_i       (1'b0),
      .host_timebase_i        (timebase),
      .host_tb_load_i         (1'b0),
      .host_tb_value_i        ('0),
      .exec_lane_insert_i     (play_insert),
      .exec_tq_entry_i        (play_entry),
      .lane_sched_free_o      (play_free),
      .host_lane_enable_i     (lane_enable),
      .host_lane_bank_sel_i   (bank_sel),
      .host_lane_fault_clear_i('0),
      .host_lane_mem_i        (mem_req),
      .lane_host_mem_o        (play_mem_rsp),
      .lane_host_status_o     (play_status),
      .host_pd_set_i          (pd_identity),
      .host_pd_commit_i       (1'b0),
      .lane_host_clip_o       (clip[0]),
      .lane_xt_word_o         (xt_word[0]),
      .lane_xt_select_o       (xt_select[0]),
      .lane_xt_source_o       (xt_source[0]),
      .xt_lane_word_i         (xt_lane_word[0]),
      .xt_lane_nonzero_i      (xt_lane_nonzero[0]),
      .xt_lane_precursor_i    (xt_lane_precursor[0]),
      .lane_dac_data_o        (play_dac)
  );

  tmg_lane u_idle (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .host_seq_abort_i       (1'b0),
      .host_timebase_i        (timebase),
      .host_tb_load_i         (1'b0),
      .host_tb_value_i        ('0),
      .exec_lane_insert_i     (idle_insert),
      .exec_tq_entry_i        (idle_entry),
      .lane_sched_free_o      (idle_free),
      .host_lane_enable_i     (lane_enable),
      .host_lane_bank_sel_i   (bank_sel),
      .host_lane_fault_clear_i('0),
      .host_lane_mem_i        (mem_req),
      .lane_host_mem_o        (idle_mem_rsp),
      .lane_host_status_o     (idle_status),
      .host_pd_set_i          (pd_identity),
      .host_pd_commit_i       (1'b0),
      .lane_host_clip_o       (clip[1]),
      .lane_xt_word_o         (xt_word[1]),
      .lane_xt_select_o       (xt_select[1]),
      .lane_xt_source_o       (xt_source[1]),
      .xt_lane_word_i         (xt_lane_word[1]),
      .xt_lane_nonzero_i      (xt_lane_nonzero[1]),
      .xt_lane_precursor_i    (xt_lane_precursor[1]),
      .lane_dac_data_o        (idle_dac)
  );

  assign idle_insert = 1'b0;
  assign idle_entry  = '0;

  initial begin
    clk = 1'b0;
    forever begin
      #HIGH_DELAY clk = 1'b1;
      #LOW_DELAY clk = 1'b0;
    end
  end

  // cycle count and timebase, zero in the first cycle out of reset
  int unsigned edges;
  int unsigned cycle;

  always @(posedge clk) begin
    edges <= edges + 1;
    if (edges > WATCHDOG_CYCLES) $fatal(1, "watchdog expired");
    if (!rst_n) begin
      cycle <= 0;
      timebase <= '0;
    end else begin
      cycle <= cycle + 1;
      timebase <= timebase + TIME_W'(DAC_SAMPLES);
    end
  end

  // envelope points: a half sine on I, a full sine on Q
  function automatic logic [2*SAMPLE_W-1:0] env_point(int unsigned point);
    real angle;
    logic signed [SAMPLE_W-1:0] i_value;
    logic signed [SAMPLE_W-1:0] q_value;
    angle   = 3.14159265358979 * real'(point % PULSE_LEN) / real'(PULSE_LEN);
    i_value = SAMPLE_W'($rtoi(24000.0 * $sin(angle)));
    q_value = SAMPLE_W'($rtoi(9000.0 * $sin(2.0 * angle)));
    return {q_value, i_value};
  endfunction

  task automatic load_envelope();
    for (int unsigned beat = 0; beat < ENV_LOAD_ROWS * BEATS_PER_ROW; beat++) begin
      mem_req_t request;
      request = '0;
      request.valid = 1'b1;
      request.write = 1'b1;
      request.addr = MEM_ADDR_W'((LOAD_BANK << BANK_BEAT_BIT) + beat);
      for (int unsigned k = 0; k < POINTS_PER_BEAT; k++) begin
        request.wdata[k*2*SAMPLE_W+:2*SAMPLE_W] = env_point(beat * POINTS_PER_BEAT + k);
      end
      mem_req <= request;
      @(posedge clk);
      if (play_mem_rsp.error || idle_mem_rsp.error) $fatal(1, "envelope write refused");
    end
    mem_req <= '0;
    @(posedge clk);
    if (play_mem_rsp.error || idle_mem_rsp.error) $fatal(1, "envelope write refused");
  endtask

  // entry stream of the playing lane, in time order
  tq_entry_t stream[$];
  longint unsigned next_period;
  int unsigned queued;

  function automatic tq_entry_t make_entry(longint unsigned t, timed_op_e op, int unsigned frame,
                                           logic [TQ_DATA_W-1:0] data);
    tq_entry_t entry;
    entry.time_stamp = TIME_W'(t);
    entry.thread = '0;
    entry.op = op;
    entry.frame = FRAME_W'(frame);
    entry.data = data;
    return entry;
  endfunction

  function automatic logic [TQ_DATA_W-1:0] play_data(logic [AMP_W-1:0] amp, int unsigned row,
                                                     int unsigned interp_m1);
    tq_play_t play;
    play.amp = amp;
    play.env_row = ENV_ROW_W'(row);
    play.interp_m1 = INTERP_W'(interp_m1);
    play.length = PULSE_LEN_W'(PULSE_LEN);
    return TQ_DATA_W'(play);
  endfunction

  function automatic void add_period(longint unsigned t, int unsigned index);
    stream.push_back(make_entry(t, TOP_PLAY, 0, play_data(AMP_A, 0, 0)));
    stream.push_back(make_entry(t, TOP_PLAY, 1, play_data(AMP_B, 8, 1)));
    stream.push_back(make_entry(t + VZ_OFFSET, TOP_VZ, 0, {VZ_STEP, FREQ_W'(0)}));
    stream.push_back(
        make_entry(t + FREQ_OFFSET, TOP_FREQ, 1, {PHASE_W'(0), (index % 2 == 0) ? FREQ_B1 : FREQ_B0}
        ));
  endfunction

  // one insert a cycle, at most INSERT_LEAD cycles ahead of the entry's word
  bit streaming;
  int unsigned period_index;

  always @(posedge clk) begin
    int unsigned freed;
    freed = 0;
    for (int unsigned k = 0; k < TQ_RELEASE; k++) begin
      freed += play_free[k].valid;
    end
    play_insert <= 1'b0;
    if (streaming) begin
      if (stream.size() < 4) begin
        add_period(next_period, period_index);
        next_period += PERIOD_SAMPLES;
        period_index++;
      end
      if ((stream[0].time_stamp >> WORD_SHIFT) <= longint'(cycle + INSERT_LEAD) &&
          queued + 1 - freed <= QUEUE_LIMIT) begin
        play_insert <= 1'b1;
        play_entry <= stream.pop_front();
        queued <= queued + 1 - freed;
      end else begin
        queued <= queued - freed;
      end
    end
  end

  // window
  int unsigned window_start;
  int unsigned window_cycles;
  int unsigned play_words;
  int unsigned idle_words;
  bit in_window;

  always @(posedge clk) begin
    if (in_window) begin
      play_words <= play_words + (play_dac != '0);
      idle_words <= idle_words + (idle_dac != '0);
    end
  end

  initial begin
    if (!$value$plusargs("window_start=%d", window_start)) window_start = 600;
    if (!$value$plusargs("window_cycles=%d", window_cycles)) window_cycles = 1000;
    edges = 0;
    rst_n = 1'b0;
    lane_enable = 1'b0;
    bank_sel = 1'b0;
    mem_req = '0;
    play_insert = 1'b0;
    play_entry = '0;
    streaming = 1'b0;
    queued = 0;
    period_index = 0;
    in_window = 1'b0;
    play_words = 0;
    idle_words = 0;
    repeat (RESET_CYCLES) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    load_envelope();
    bank_sel <= 1'b1;
    lane_enable <= 1'b1;
    repeat (4) @(posedge clk);
    if (!play_status.bank_active || !idle_status.bank_active) $fatal(1, "bank swap missing");

    // frames set ahead of the first pulse
    next_period = longint'(cycle + FIRST_PULSE_DELAY) * DAC_SAMPLES;
    stream.push_back(make_entry(next_period - DAC_SAMPLES, TOP_FRAME, 0, {PHASE_W'(0), FREQ_A}));
    stream.push_back(make_entry(next_period - DAC_SAMPLES, TOP_FRAME, 1, {PHASE_B, FREQ_B0}));
    streaming = 1'b1;

    // the window lies in steady playback
    if (window_start < edges + 2 * FIRST_PULSE_DELAY) $fatal(1, "window starts before playback");
    #(PERIOD * window_start - $realtime);
    $display("window from %0d ps, %0d cycles", longint'(PERIOD * window_start / 1ps),
             window_cycles);
    in_window = 1'b1;
    #(PERIOD * window_cycles);
    in_window = 1'b0;

    if (play_status.late || play_status.collision) $error("playing lane fault");
    if (idle_status.late || idle_status.collision) $error("idle lane fault");
    if (play_words * 10 < window_cycles * 9)
      $error("playing lane silent in %0d of %0d words", window_cycles - play_words, window_cycles);
    if (idle_words != 0) $error("idle lane output in %0d words", idle_words);
    $display("playing lane words %0d of %0d", play_words, window_cycles);
    $display("PASS");
    $finish;
  end

endmodule
