module tb
  import tmg_pkg::*;
#(
    parameter int unsigned N_THR = 8,
    parameter int unsigned N_RO  = 2
);
  localparam int unsigned LEVEL_W = $clog2(RESULT_FIFO_DEPTH + 1);
  localparam int unsigned HISTORY = 64;
  localparam int unsigned WATCHDOG_CYCLES = 20000;
  localparam int unsigned SEED = 7;

  logic clk;
  logic rst_n;
  logic host_seq_abort;
  logic [TIME_W-1:0] timebase;
  logic tb_load;
  logic tb_load_now;
  logic tb_armed;
  logic sync;
  logic load_on_sync_q;
  logic [TIME_W-1:0] tb_value;
  thread_cfg_t [N_THR-1:0] thread_cfg;
  ro_result_t [N_RO-1:0][TONES-1:0] ro_result;
  ro_drop_t [N_RO-1:0] ro_drop;
  logic [TRIGGERS-1:0] trig;
  thread_time_t timer_arm;
  logic [N_THR-1:0][EVENT_COUNT_W-1:0] event_count;
  logic [N_THR-1:0][TIME_W-1:0] event_time;
  tq_free_t [RESULT_SOURCES-1:0] sched_result;
  ro_drop_t [MAX_RO_LANES-1:0] sched_drop;
  logic [RESULT_SOURCES-1:0] sched_bit;
  logic [RESULT_SOURCES-1:0][TIME_W-1:0] sched_bit_time;
  logic [RESULT_W-1:0] tdata;
  logic tlast;
  logic tvalid;
  logic tready;
  logic [LEVEL_W-1:0] result_level;
  logic [REG_W-1:0] result_drops;
  logic result_overflow;
  logic overflow_clear;

  tmg_fb #(
      .N_THR(N_THR),
      .N_RO (N_RO)
  ) u_dut (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .host_seq_abort_i         (host_seq_abort),
      .host_timebase_i          (timebase),
      .sync_i                   (sync),
      .host_tb_armed_i          (tb_armed),
      .host_tb_load_now_i       (tb_load_now),
      .host_tb_value_i          (tb_value),
      .host_thread_cfg_i        (thread_cfg),
      .ro_fb_result_i           (ro_result),
      .ro_fb_drop_i             (ro_drop),
      .trig_i                   (trig),
      .exec_fb_timer_i          (timer_arm),
      .fb_sched_event_count_o   (event_count),
      .fb_sched_event_time_o    (event_time),
      .fb_sched_result_o        (sched_result),
      .fb_sched_drop_o          (sched_drop),
      .fb_sched_bit_o           (sched_bit),
      .fb_sched_bit_time_o      (sched_bit_time),
      .m_axis_tdata             (tdata),
      .m_axis_tlast             (tlast),
      .m_axis_tvalid            (tvalid),
      .m_axis_tready            (tready),
      .fb_host_result_level_o   (result_level),
      .fb_host_result_drops_o   (result_drops),
      .fb_host_result_overflow_o(result_overflow),
      .host_fb_overflow_clear_i (overflow_clear)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // cycle count and timebase
  int cycle;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle    <= 0;
      timebase <= TIME_W'(48'h7fff_ffff_ff00);
    end else begin
      cycle    <= cycle + 1;
      timebase <= tb_load ? tb_value : timebase + TIME_W'(DAC_SAMPLES);
    end
  end

  // a load alternates between the immediate form and an armed sync_i. between loads the arm
  // state and sync_i are each high alone in some cycles, and must not load
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_on_sync_q <= 1'b0;
    end else if (tb_load) begin
      load_on_sync_q <= !load_on_sync_q;
    end
  end

  always_comb begin
    tb_load_now = tb_load && !load_on_sync_q;
    tb_armed = cycle[1] || (tb_load && load_on_sync_q);
    sync = tb_load ? (cycle[0] || load_on_sync_q) : (cycle[0] && !cycle[1]);
  end

  int errors;

  // expected routing outputs, indexed by cycle modulo HISTORY
  int exp_count[HISTORY][N_THR];
  logic [TIME_W-1:0] exp_time[HISTORY][N_THR];
  logic exp_result_valid[HISTORY][RESULT_SOURCES];
  logic [THREAD_W-1:0] exp_result_thread[HISTORY][RESULT_SOURCES];
  logic exp_drop_valid[HISTORY][MAX_RO_LANES];
  logic [THREAD_W-1:0] exp_drop_thread[HISTORY][MAX_RO_LANES];
  logic [TONES-1:0] exp_drop_tones[HISTORY][MAX_RO_LANES];
  logic model_bit[RESULT_SOURCES];
  logic [TIME_W-1:0] model_bit_time[RESULT_SOURCES];
  logic [TIME_W-1:0] model_event_time[N_THR];

  // record model
  logic [RESULT_W-1:0] model_fifo[$];
  logic [RESULT_W-1:0] model_batch[$];
  logic model_out_valid;
  logic [RESULT_W-1:0] model_out_data;
  longint model_drops;
  logic model_overflow;

  // timer model
  logic model_timer_armed[N_THR];
  logic [TIME_W-1:0] model_timer_time[N_THR];
  int model_timer_earliest[N_THR];
  int timers_fired;
  int timers_fired_by_load;

  // trigger history, sampled values of the last cycles
  logic [TRIGGERS-1:0] trig_seen[4];

  function automatic logic later_eq(input logic [TIME_W-1:0] a, input logic [TIME_W-1:0] b);
    logic [TIME_W-1:0] diff;
    diff = a - b;
    return !diff[TIME_W-1];
  endfunction

  function automatic void post_event(int slot, int thread, logic [TIME_W-1:0] time_stamp);
    if (exp_count[slot][thread] == 0 || later_eq(time_stamp, exp_time[slot][thread])) begin
      exp_time[slot][thread] = time_stamp;
    end
    exp_count[slot][thread]++;
  endfunction

  function automatic void clear_slot(int slot);
    for (int t = 0; t < N_THR; t++) begin
      exp_count[slot][t] = 0;
      exp_time[slot][t]  = '0;
    end
    for (int s = 0; s < RESULT_SOURCES; s++) begin
      exp_result_valid[slot][s]  = 1'b0;
      exp_result_thread[slot][s] = '0;
    end
    for (int r = 0; r < MAX_RO_LANES; r++) begin
      exp_drop_valid[slot][r]  = 1'b0;
      exp_drop_thread[slot][r] = '0;
      exp_drop_tones[slot][r]  = '0;
    end
  endfunction

  function automatic logic [RESULT_W-1:0] make_record(int lane, int tone, ro_result_t result);
    logic [RESULT_W-1:0] record;
    record = '0;
    record[47:0] = result.time_stamp;
    record[51:48] = 4'(lane);
    record[54:52] = 3'(tone);
    record[55] = result.state;
    record[58:56] = result.thread;
    record[95:64] = result.i_value;
    record[127:96] = result.q_value;
    return record;
  endfunction

  // model step, called at every rising edge with the inputs of the ending cycle
  int   drop_batch_size;
  int   model_drop_pending;

  task automatic model_step();
    int   slot_out;
    int   accepted;
    logic do_pop;

    slot_out = (cycle + 2) % HISTORY;
    clear_slot(slot_out);

    // stream register and fifo
    do_pop = (model_fifo.size() > 0) && !host_seq_abort && (!model_out_valid || tready);
    if (do_pop) begin
      model_out_valid = 1'b1;
      model_out_data  = model_fifo.pop_front();
    end else if (tready) begin
      model_out_valid = 1'b0;
    end

    // records of the previous cycle enter the fifo now, judged against the level before the pop
    accepted = 0;
    drop_batch_size = 0;
    foreach (model_batch[i]) begin
      if (model_fifo.size() + accepted + (do_pop ? 1 : 0) < RESULT_FIFO_DEPTH && !host_seq_abort) begin
        accepted++;
      end else if (!host_seq_abort) begin
        drop_batch_size++;
      end
    end
    for (int i = 0; i < accepted; i++) begin
      model_fifo.push_back(model_batch[i]);
    end
    if (overflow_clear) begin
      model_drops = 0;
      model_overflow = 1'b0;
    end
    if (model_drop_pending > 0) begin
      model_overflow = 1'b1;
      model_drops += longint'(model_drop_pending);
      if (model_drops > 64'hffff_ffff) model_drops = 64'hffff_ffff;
    end
    model_drop_pending = drop_batch_size;
    model_batch.delete();
    if (host_seq_abort) begin
      model_fifo.delete();
      clear_slot((cycle + 1) % HISTORY);
    end

    // results of this cycle
    for (int r = 0; r < N_RO; r++) begin
      for (int k = 0; k < TONES; k++) begin
        int s;
        s = r * TONES + k;
        if (ro_result[r][k].valid && !host_seq_abort) begin
          exp_result_valid[slot_out][s]  = 1'b1;
          exp_result_thread[slot_out][s] = ro_result[r][k].thread;
          for (int t = 0; t < N_THR; t++) begin
            if (thread_cfg[t].wake_mask[s] &&
                !(ro_result[r][k].no_wake && ro_result[r][k].thread == THREAD_W'(t))) begin
              post_event(slot_out, t, ro_result[r][k].time_stamp);
            end
          end
          model_batch.push_back(make_record(r, k, ro_result[r][k]));
        end
      end
      if (ro_drop[r].valid && !host_seq_abort) begin
        exp_drop_valid[(cycle+1)%HISTORY][r]  = 1'b1;
        exp_drop_thread[(cycle+1)%HISTORY][r] = ro_drop[r].thread;
        exp_drop_tones[(cycle+1)%HISTORY][r]  = ro_drop[r].tones;
      end
    end

    // triggers, seen two cycles after they are sampled
    trig_seen[3] = trig_seen[2];
    trig_seen[2] = trig_seen[1];
    trig_seen[1] = trig_seen[0];
    trig_seen[0] = trig;
    for (int i = 0; i < TRIGGERS; i++) begin
      if (trig_seen[2][i] && !trig_seen[3][i] && !host_seq_abort) begin
        for (int t = 0; t < N_THR; t++) begin
          if (thread_cfg[t].wake_mask[SRC_TRIGGER_BASE+i]) begin
            post_event(slot_out, t, timebase);
          end
        end
      end
    end

    // A timer posts in the first cycle, three or more after its arm, whose timebase has reached
    // its word. The next cycle's timebase is known now, loads included.
    begin
      logic [TIME_W-1:0] next_timebase;
      next_timebase = tb_load ? tb_value : timebase + TIME_W'(DAC_SAMPLES);
      for (int t = 0; t < N_THR; t++) begin
        if (model_timer_armed[t] && cycle + 1 >= model_timer_earliest[t] &&
            !(timer_arm.valid && timer_arm.thread == THREAD_W'(t)) &&
            later_eq(next_timebase, word_of(model_timer_time[t]))) begin
          model_timer_armed[t] = 1'b0;
          if (!host_seq_abort) begin
            timers_fired++;
            if (tb_load) timers_fired_by_load++;
            if (thread_cfg[t].wake_mask[SRC_TIMER]) begin
              post_event((cycle + 1) % HISTORY, t, model_timer_time[t]);
            end
          end
        end
        if (host_seq_abort) begin
          model_timer_armed[t] = 1'b0;
        end else if (timer_arm.valid && timer_arm.thread == THREAD_W'(t)) begin
          model_timer_armed[t] = 1'b1;
          model_timer_time[t] = timer_arm.time_stamp;
          model_timer_earliest[t] = cycle + 3;
        end
      end
    end
  endtask

  // compare outputs of the cycle that is ending
  task automatic check_step();
    int slot;
    slot = cycle % HISTORY;
    for (int t = 0; t < N_THR; t++) begin
      if (int'(event_count[t]) != exp_count[slot][t]) begin
        $error("cycle %0d thread %0d event count %0d expected %0d", cycle, t, event_count[t],
               exp_count[slot][t]);
        errors++;
      end
      if (exp_count[slot][t] != 0) begin
        model_event_time[t] = exp_time[slot][t];
      end
      if (event_time[t] != model_event_time[t]) begin
        $error("cycle %0d thread %0d event time %0h expected %0h", cycle, t, event_time[t],
               model_event_time[t]);
        errors++;
      end
    end
    for (int s = 0; s < RESULT_SOURCES; s++) begin
      if (sched_result[s].valid != exp_result_valid[slot][s] ||
          (exp_result_valid[slot][s] && sched_result[s].thread != exp_result_thread[slot][s])) begin
        $error("cycle %0d source %0d result routing mismatch", cycle, s);
        errors++;
      end
    end
    for (int r = 0; r < MAX_RO_LANES; r++) begin
      if (sched_drop[r].valid != exp_drop_valid[slot][r] || (exp_drop_valid[slot][r] &&
          (sched_drop[r].thread != exp_drop_thread[slot][r] ||
           sched_drop[r].tones != exp_drop_tones[slot][r]))) begin
        $error("cycle %0d lane %0d drop mismatch", cycle, r);
        errors++;
      end
    end
    if (tvalid != model_out_valid || (tvalid && tdata != model_out_data)) begin
      $error("cycle %0d stream mismatch valid %0b data %h expected %0b %h", cycle, tvalid, tdata,
             model_out_valid, model_out_data);
      errors++;
    end
    if (!tlast) begin
      $error("tlast low");
      errors++;
    end
    if (int'(result_level) != model_fifo.size()) begin
      $error("cycle %0d level %0d expected %0d", cycle, result_level, model_fifo.size());
      errors++;
    end
    if (longint'(result_drops) != model_drops || result_overflow != model_overflow) begin
      $error("cycle %0d drops %0d/%0b expected %0d/%0b", cycle, result_drops, result_overflow,
             model_drops, model_overflow);
      errors++;
    end
  endtask

  // latest bits follow the routed results
  task automatic bits_step();
    for (int s = 0; s < RESULT_SOURCES; s++) begin
      if (sched_bit[s] != model_bit[s] || sched_bit_time[s] != model_bit_time[s]) begin
        $error("cycle %0d source %0d latest bit mismatch", cycle, s);
        errors++;
      end
    end
  endtask

  // bit model: updated in the cycle the routed result is presented
  logic pend_bit_valid[HISTORY][RESULT_SOURCES];
  logic pend_bit[HISTORY][RESULT_SOURCES];
  logic [TIME_W-1:0] pend_bit_time[HISTORY][RESULT_SOURCES];

  always @(posedge clk) begin
    if (rst_n) begin
      int slot_out;
      int slot_now;
      slot_now = cycle % HISTORY;
      slot_out = (cycle + 2) % HISTORY;
      for (int s = 0; s < RESULT_SOURCES; s++) begin
        if (pend_bit_valid[slot_now][s]) begin
          model_bit[s] = pend_bit[slot_now][s];
          model_bit_time[s] = pend_bit_time[slot_now][s];
        end
      end
      bits_step();
      check_step();
      for (int s = 0; s < RESULT_SOURCES; s++) begin
        pend_bit_valid[slot_now][s] = 1'b0;
        pend_bit_valid[slot_out][s] = 1'b0;
        if (host_seq_abort) begin
          pend_bit_valid[(cycle+1)%HISTORY][s] = 1'b0;
        end
      end
      for (int r = 0; r < N_RO; r++) begin
        for (int k = 0; k < TONES; k++) begin
          if (ro_result[r][k].valid && !host_seq_abort) begin
            pend_bit_valid[slot_out][r*TONES+k] = 1'b1;
            pend_bit[slot_out][r*TONES+k] = ro_result[r][k].state;
            pend_bit_time[slot_out][r*TONES+k] = ro_result[r][k].time_stamp;
          end
        end
      end
      model_step();
    end
  end

  // nothing valid in reset, checked from the second falling edge of a reset on, after the reset
  // values have settled
  logic reset_held;

  always @(negedge clk) begin
    reset_held <= !rst_n;
    if (reset_held && !rst_n && (tvalid || (|event_count))) begin
      $error("output valid in reset");
      errors++;
    end
    for (int s = 0; s < RESULT_SOURCES; s++) begin
      if (reset_held && !rst_n && sched_result[s].valid) begin
        $error("routed result valid in reset");
        errors++;
      end
    end
    for (int r = 0; r < MAX_RO_LANES; r++) begin
      if (reset_held && !rst_n && sched_drop[r].valid) begin
        $error("drop valid in reset");
        errors++;
      end
    end
  end

  // stimulus tasks, driven after the falling edge
  task automatic idle_inputs();
    ro_result = '0;
    ro_drop = '0;
    timer_arm = '0;
    host_seq_abort = 1'b0;
    overflow_clear = 1'b0;
    tb_load = 1'b0;
  endtask

  task automatic next_cycle();
    @(negedge clk);
    idle_inputs();
  endtask

  task automatic drive_window(int lane, logic [TONES-1:0] tones, int thread, logic no_wake);
    for (int k = 0; k < TONES; k++) begin
      if (tones[k]) begin
        ro_result[lane][k].valid = 1'b1;
        ro_result[lane][k].state = 1'($urandom());
        ro_result[lane][k].no_wake = no_wake;
        ro_result[lane][k].thread = THREAD_W'(thread);
        ro_result[lane][k].time_stamp = timebase - TIME_W'(96);
        ro_result[lane][k].i_value = $urandom();
        ro_result[lane][k].q_value = $urandom();
      end
    end
  endtask

  int load_permille = 0;

  task automatic random_traffic(int cycles, int window_percent, int ready_percent);
    for (int c = 0; c < cycles; c++) begin
      next_cycle();
      tready = ($urandom_range(99) < ready_percent);
      for (int r = 0; r < N_RO; r++) begin
        if ($urandom_range(99) < window_percent) begin
          drive_window(r, TONES'($urandom()), $urandom_range(N_THR - 1), 1'($urandom_range(3
                       ) == 0));
        end
        if ($urandom_range(99) < 5) begin
          ro_drop[r].valid  = 1'b1;
          ro_drop[r].thread = THREAD_W'($urandom());
          ro_drop[r].tones  = TONES'($urandom());
        end
      end
      if ($urandom_range(99) < 10) begin
        trig = TRIGGERS'($urandom());
      end
      if ($urandom_range(99) < 4) begin
        timer_arm.valid = 1'b1;
        timer_arm.thread = THREAD_W'($urandom_range(N_THR - 1));
        timer_arm.time_stamp = timebase + TIME_W'($urandom_range(400)) - TIME_W'(100);
      end
      if ($urandom_range(999) < 3) begin
        overflow_clear = 1'b1;
      end
      if ($urandom_range(999) < load_permille) begin
        load_timebase(timebase + TIME_W'(DAC_SAMPLES) + TIME_W'($urandom_range(1200)) -
                      TIME_W'(600));
      end
    end
  endtask

  // the load strobe is high in the cycle before the timebase shows the word-aligned value
  task automatic load_timebase(logic [TIME_W-1:0] value);
    tb_load  = 1'b1;
    tb_value = word_of(value);
  endtask

  task automatic arm_timer(int thread, logic [TIME_W-1:0] when);
    timer_arm.valid = 1'b1;
    timer_arm.thread = THREAD_W'(thread);
    timer_arm.time_stamp = when;
  endtask

  task automatic model_reset();
    model_fifo.delete();
    model_batch.delete();
    model_out_valid = 1'b0;
    model_out_data = '0;
    model_drops = 0;
    model_drop_pending = 0;
    model_overflow = 1'b0;
    for (int t = 0; t < N_THR; t++) begin
      model_timer_armed[t] = 1'b0;
      model_timer_earliest[t] = 0;
      model_event_time[t] = '0;
    end
    for (int s = 0; s < RESULT_SOURCES; s++) begin
      model_bit[s] = 1'b0;
      model_bit_time[s] = '0;
    end
    for (int h = 0; h < HISTORY; h++) begin
      clear_slot(h);
      for (int s = 0; s < RESULT_SOURCES; s++) pend_bit_valid[h][s] = 1'b0;
    end
    for (int i = 0; i < 4; i++) trig_seen[i] = '0;
  endtask

  // watchdog
  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $fatal(1, "watchdog expired");
  end

  initial begin
    int seed;
    // +seed=n draws from SEED + n - 1, so seed 1 keeps the fixed stimulus
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(SEED + seed - 1));
    errors = 0;
    timers_fired = 0;
    timers_fired_by_load = 0;
    tb_value = '0;
    rst_n = 1'b0;
    trig = '0;
    tready = 1'b0;
    thread_cfg = '0;
    idle_inputs();
    model_reset();

    repeat (5) @(negedge clk);
    rst_n = 1'b1;

    // eight tones wake eight threads, no_wake skips the issuer
    for (int t = 0; t < N_THR; t++) begin
      thread_cfg[t].wake_mask = WAKE_W'(32'h001f_ffff);
    end
    next_cycle();
    drive_window(0, 8'hff, 2, 1'b1);
    if (N_RO > 1) drive_window(1, 8'hff, 5 % N_THR, 1'b0);
    tready = 1'b1;
    repeat (40) next_cycle();

    // timer at a future word, a passed word, and without its mask bit
    timer_arm.valid = 1'b1;
    timer_arm.thread = 3'd1;
    timer_arm.time_stamp = timebase + TIME_W'(203);
    next_cycle();
    timer_arm.valid = 1'b1;
    timer_arm.thread = THREAD_W'(4 % N_THR);
    timer_arm.time_stamp = timebase - TIME_W'(50);
    thread_cfg[6%N_THR].wake_mask[SRC_TIMER] = 1'b0;
    next_cycle();
    timer_arm.valid = 1'b1;
    timer_arm.thread = THREAD_W'(6 % N_THR);
    timer_arm.time_stamp = timebase + TIME_W'(16);
    repeat (40) next_cycle();

    // trigger edges and a result in the same cycle
    trig = 4'b0101;
    next_cycle();
    drive_window(0, 8'h81, 0, 1'b0);
    repeat (3) next_cycle();
    trig = 4'b0000;
    repeat (10) next_cycle();

    // timers across the wrap of the timebase, and one more than 2^47 ahead, which counts as past
    load_timebase(48'hffff_ffff_fd00);
    next_cycle();
    next_cycle();
    arm_timer(0, 48'hffff_ffff_fe03);
    next_cycle();
    arm_timer(1, 48'h0000_0000_0011);
    next_cycle();
    arm_timer(2, 48'h0000_0000_0000);
    next_cycle();
    arm_timer(3 % N_THR, timebase + 48'h8000_0000_0100);
    repeat (120) next_cycle();

    // a forward load past an armed time fires it in the load cycle, a backward one delays it
    arm_timer(0, timebase + TIME_W'(800));
    arm_timer(1, timebase);
    next_cycle();
    arm_timer(1, timebase + TIME_W'(200));
    next_cycle();
    arm_timer(2, timebase + TIME_W'(64));
    next_cycle();
    load_timebase(timebase + TIME_W'(1000));
    next_cycle();
    next_cycle();
    arm_timer(3 % N_THR, timebase + TIME_W'(40));
    next_cycle();
    load_timebase(timebase - TIME_W'(4000));
    next_cycle();
    load_timebase(timebase + TIME_W'(8));
    next_cycle();
    repeat (520) next_cycle();

    // a re-arm in the cycle before the old time would post cancels it, one in the posting cycle
    // does not
    for (int offset = 4; offset <= 5; offset++) begin
      arm_timer(7 % N_THR, timebase + TIME_W'(40));
      repeat (offset) next_cycle();
      arm_timer(7 % N_THR, timebase + TIME_W'(400));
      repeat (60) next_cycle();
    end

    // a load in each of the cycles around a timer's word
    for (int offset = -3; offset <= 3; offset++) begin
      arm_timer(4 % N_THR, timebase + TIME_W'(80));
      repeat (7 + offset) next_cycle();
      load_timebase(timebase - TIME_W'(48));
      next_cycle();
      repeat (20) next_cycle();
      arm_timer(5 % N_THR, timebase + TIME_W'(80));
      repeat (7 + offset) next_cycle();
      load_timebase(timebase + TIME_W'(48));
      next_cycle();
      repeat (20) next_cycle();
    end

    // random traffic with backpressure, mixed masks and timebase loads
    for (int t = 0; t < N_THR; t++) begin
      thread_cfg[t].wake_mask = WAKE_W'($urandom());
    end
    load_permille = 10;
    random_traffic(2000, 20, 60);

    // burst into a stalled stream overflows the fifo
    tready = 1'b0;
    repeat (80) next_cycle();
    for (int b = 0; b < 6; b++) begin
      drive_window(0, 8'hff, b % N_THR, 1'b0);
      if (N_RO > 1) drive_window(1, 8'hff, (b + 1) % N_THR, 1'b0);
      next_cycle();
    end
    repeat (5) next_cycle();
    overflow_clear = 1'b1;
    next_cycle();

    // abort with a stalled record, then drain
    drive_window(0, 8'h3c, 3, 1'b0);
    repeat (4) next_cycle();
    host_seq_abort = 1'b1;
    next_cycle();
    repeat (10) next_cycle();
    tready = 1'b1;
    repeat (10) next_cycle();

    // reset in mid traffic, then traffic from the first cycle after it
    random_traffic(700, 30, 40);
    rst_n = 1'b0;
    model_reset();
    repeat (3) next_cycle();
    rst_n = 1'b1;
    random_traffic(800, 30, 40);
    tready = 1'b1;
    repeat (100) next_cycle();

    $display("%0d timers fired, %0d of them by a load", timers_fired, timers_fired_by_load);
    if (timers_fired < 100 || timers_fired_by_load < 3) begin
      $error("too few timers fired");
      errors++;
    end
    errors += u_dut.u_fb_chk.failures;
    if (errors == 0) begin
      $display("PASS");
    end else begin
      $fatal(1, "%0d errors", errors);
    end
    $finish;
  end

endmodule
