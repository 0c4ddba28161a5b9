`timescale 1ns / 1ps

module tb;
  import tmg_pkg::*;

  localparam int N_THR = 8;
  localparam int N_OUT = 8;
  localparam int N_RO = 2;
  localparam int N_QUEUES = N_OUT + N_RO;
  localparam int IMEM_DEPTH = 4096;
  localparam int WINDOW = 64;
  localparam int SHARED = TQ_DEPTH - TQ_RESERVED * N_THR;
  localparam int WINDOWS_PER_SEED = 160;
  localparam int WATCHDOG = 200000;
  localparam int NUM_SEEDS = 5;
  localparam int unsigned SEEDS[NUM_SEEDS] = '{32'd1, 32'd7, 32'd42, 32'd1234, 32'd99991};
  localparam int WINDOWS_PER_DIRECTED = 24;
  localparam int NUM_DIRECTED = 6;

  // thread roles
  localparam int ROLE_SAT = 0;
  localparam int ROLE_WAKER = 1;
  localparam int ROLE_SCRIPT = 2;

  // steps of a scripted program, run in a loop
  localparam int STEP_WAIT = 0;
  localparam int STEP_ALU = 1;
  localparam int STEP_PLAY = 2;
  localparam int STEP_PLAY_FAR = 3;
  localparam int FAR_LANE = 4;

  logic                                                  clk = 1'b0;
  logic                                                  rst_n = 1'b0;

  // dut inputs
  logic                                                  host_seq_abort;
  logic                                                  host_sched_run;
  thread_cfg_t   [         N_THR-1:0]                    host_thread_cfg;
  win_head_t     [         N_THR-1:0]                    fetch_sched_head;
  redirect_t                                             exec_sched_redirect;
  thread_pulse_t                                         exec_sched_halt;
  thread_pulse_t                                         exec_sched_illegal;
  tq_free_t      [         N_OUT-1:0][   TQ_RELEASE-1:0] lane_sched_free;
  tq_free_t      [          N_RO-1:0][   TQ_RELEASE-1:0] ro_sched_free;
  logic          [         N_THR-1:0][EVENT_COUNT_W-1:0] fb_sched_event_count;
  logic          [         N_THR-1:0][       TIME_W-1:0] fb_sched_event_time;
  tq_free_t      [RESULT_SOURCES-1:0]                    fb_sched_result;
  ro_drop_t      [  MAX_RO_LANES-1:0]                    fb_sched_drop;
  logic          [RESULT_SOURCES-1:0]                    fb_sched_bit;
  logic          [RESULT_SOURCES-1:0][       TIME_W-1:0] fb_sched_bit_time;

  // dut outputs
  logic          [         N_THR-1:0]                    sched_fetch_pop;
  redirect_t                                             sched_fetch_start;
  logic          [         N_THR-1:0]                    sched_fetch_brr;
  logic          [         N_THR-1:0]                    sched_fetch_owed;
  issue_t                                                sched_exec_issue;
  mload_t        [         N_THR-1:0]                    sched_exec_mload;
  thread_pulse_t                                         sched_exec_start;
  thread_state_e [         N_THR-1:0]                    sched_host_state;
  // the bench does not check the running flag
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                                  sched_host_running;
  /* verilator lint_on UNUSEDSIGNAL */
  logic          [         N_THR-1:0]                    sched_host_illegal;
  logic          [         N_THR-1:0]                    sched_host_overflow;

  always #1.5625 clk = ~clk;

  tmg_sched #(
      .N_THR     (N_THR),
      .N_OUT     (N_OUT),
      .N_RO      (N_RO),
      .IMEM_DEPTH(IMEM_DEPTH)
  ) u_dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .host_seq_abort_i      (host_seq_abort),
      .host_sched_run_i      (host_sched_run),
      .host_thread_cfg_i     (host_thread_cfg),
      .fetch_sched_head_i    (fetch_sched_head),
      .sched_fetch_pop_o     (sched_fetch_pop),
      .sched_fetch_start_o   (sched_fetch_start),
      .sched_fetch_brr_o     (sched_fetch_brr),
      .sched_fetch_owed_o    (sched_fetch_owed),
      .sched_exec_issue_o    (sched_exec_issue),
      .sched_exec_mload_o    (sched_exec_mload),
      .sched_exec_start_o    (sched_exec_start),
      .exec_sched_redirect_i (exec_sched_redirect),
      .exec_sched_halt_i     (exec_sched_halt),
      .exec_sched_illegal_i  (exec_sched_illegal),
      .lane_sched_free_i     (lane_sched_free),
      .ro_sched_free_i       (ro_sched_free),
      .fb_sched_event_count_i(fb_sched_event_count),
      .fb_sched_event_time_i (fb_sched_event_time),
      .fb_sched_result_i     (fb_sched_result),
      .fb_sched_drop_i       (fb_sched_drop),
      .fb_sched_bit_i        (fb_sched_bit),
      .fb_sched_bit_time_i   (fb_sched_bit_time),
      .sched_host_state_o    (sched_host_state),
      .sched_host_running_o  (sched_host_running),
      .sched_host_illegal_o  (sched_host_illegal),
      .sched_host_overflow_o (sched_host_overflow)
  );

  // test state
  int unsigned cycle;
  int unsigned errors;
  bit active;
  int role[N_THR];
  int cfg_share[N_THR];
  int waker_step[N_THR];
  int waker_left[N_THR];
  int waker_lead[N_THR];
  int waker_source[N_THR];
  int thread_pc[N_THR];
  int refill_wait[N_THR];
  int event_rate;
  int redirect_rate;
  int halt_rate;
  int slow_lane_min;
  int slow_lane_delay;

  // directed tests: scripted programs and events at fixed window cycles
  int script[N_THR][$];
  int script_pos[N_THR];
  int event_at[N_THR][$];

  // behavioural fetch windows
  logic [BUNDLE_W-1:0] win_bundle[N_THR][$];
  int win_pc[N_THR][$];

  // behavioural exec outputs for the next cycle
  redirect_t next_redirect;
  thread_pulse_t next_halt;
  thread_pulse_t next_illegal;

  // behavioural lane queues: thread and release cycle per entry
  int queue_thread[N_QUEUES][$];
  int queue_release[N_QUEUES][$];
  int in_flight_queue[N_QUEUES];

  // scheduled results and drops
  int result_cycle[RESULT_SOURCES][$];
  int result_thread[RESULT_SOURCES][$];
  int drop_cycle[N_RO][$];
  int drop_thread[N_RO][$];
  int drop_tones[N_RO][$];

  // views of the spec's counters, in flight included
  int used_view[N_QUEUES][N_THR];
  int out_view[N_THR][RESULT_SOURCES];
  int pending_model[N_THR];
  bit overflow_expect[N_THR];
  bit illegal_expect[N_THR];

  // share model
  int win_k;
  int share_model[N_THR];
  int charge_model[N_THR];
  bit steady[N_THR];
  int checked_windows;
  int woken_checked;
  int count_dispatch;
  int count_wait;
  int count_brr;
  int count_kill;
  int count_overflow;
  int count_fresh_first;
  int count_multi_done;
  int spare_model;
  int rr_model;
  // woken threads that have used their share
  int count_spent_first;
  int count_spent_behind_owed;
  int count_spent_lowest;
  int count_spent_no_spare;
  int count_spent_share;
  int count_fresh_spent_ahead;
  // dispatches into a lane whose shared part is full, on the thread's own reservation
  int count_reserved;

  // previous dispatches, for the in-flight rule
  int disp_thread_d1;
  int disp_thread_d2;
  int last_issue_thread;
  bit last_issue_killed;
  int last_issue_queue;
  int last_issue_acq_lane;
  logic [TONES-1:0] last_issue_tones;
  int prev_issue_thread;
  int prev_issue_queue;
  int prev_issue_acq_lane;
  logic [TONES-1:0] prev_issue_tones;

  // mloads and wakes
  bit mload_wait[N_THR];
  logic [TIME_W-1:0] mload_value[N_THR];
  int wake_cycle[N_THR];
  // woken, nothing dispatched since
  bit fresh[N_THR];
  bit wake_check[N_THR];
  int wake_history[$];

  // next-cycle inputs
  logic [N_THR-1:0][EVENT_COUNT_W-1:0] next_event_count;
  logic [N_THR-1:0][TIME_W-1:0] next_event_time;
  tq_free_t [N_QUEUES-1:0][TQ_RELEASE-1:0] next_free;
  tq_free_t [RESULT_SOURCES-1:0] next_result;
  ro_drop_t [MAX_RO_LANES-1:0] next_drop;
  logic [RESULT_SOURCES-1:0] next_bit;
  logic [RESULT_SOURCES-1:0][TIME_W-1:0] next_bit_time;
  logic next_run;
  logic next_abort;
  bit shares_pending;

  task automatic fail(input string message);
    errors++;
    $error("cycle %0d: %s", cycle, message);
    if (errors > 20) begin
      $fatal(1, "too many errors");
    end
  endtask

  function automatic int rand_range(input int low, input int high);
    return low + int'($urandom % (high - low + 1));
  endfunction

  // bundle fields
  function automatic logic [BUNDLE_W-1:0] make_bundle(
      input ctl_op_e ctl_op, input logic [3:0] rs1, input logic [31:0] imm, input logic [1:0] mark,
      input timed_op_e timed_op, input logic [3:0] lane, input logic [51:0] payload);
    bundle_t b;
    b = '0;
    b.ctl.op = ctl_op;
    b.ctl.rs1 = rs1;
    b.ctl.imm = imm;
    b.ctl.reserved = mark;
    b.timed.op = timed_op;
    b.timed.lane = lane;
    b.timed.payload = payload;
    return b;
  endfunction

  function automatic bit is_wait(input logic [BUNDLE_W-1:0] raw);
    bundle_t b;
    b = raw;
    return b.ctl.op == CTL_WAIT && b.timed.op == TOP_NOP;
  endfunction

  function automatic bit is_brr(input logic [BUNDLE_W-1:0] raw);
    bundle_t b;
    b = raw;
    return b.ctl.op == CTL_BRR && b.timed.op == TOP_NOP;
  endfunction

  // queue of a timed operation, -1 for none
  function automatic int queue_of(input logic [BUNDLE_W-1:0] raw);
    bundle_t b;
    b = raw;
    if (!(b.timed.op inside {TOP_PLAY, TOP_FRAME, TOP_FREQ, TOP_PHASE, TOP_VZ, TOP_ACQUIRE})) begin
      return -1;
    end
    if (32'(b.timed.lane) < N_OUT) begin
      return int'(b.timed.lane);
    end
    if (b.timed.lane >= 8 && 32'(b.timed.lane) < 8 + N_RO) begin
      return N_OUT + int'(b.timed.lane) - 8;
    end
    return -1;
  endfunction

  function automatic int acq_lane_of(input logic [BUNDLE_W-1:0] raw);
    bundle_t b;
    b = raw;
    if (b.timed.op == TOP_ACQUIRE && b.timed.lane >= 8 && 32'(b.timed.lane) < 8 + N_RO) begin
      return int'(b.timed.lane) - 8;
    end
    return -1;
  endfunction

  function automatic logic [TONES-1:0] tones_of(input logic [BUNDLE_W-1:0] raw);
    bundle_t b;
    b = raw;
    return b.timed.payload[51:44];
  endfunction

  function automatic logic [BUNDLE_W-1:0] random_timed(input bit fast_only);
    int pick;
    int lane;
    pick = rand_range(0, 99);
    lane = fast_only ? rand_range(0, 3) : rand_range(0, N_OUT - 1);
    if (pick < 55) begin
      return make_bundle(
          CTL_ADD,
          4'(rand_range(
              0, 15
          )),
          $urandom,
          2'b00,
          TOP_PLAY,
          4'(lane),
          52'(rand_range(
              1, 200))
      );
    end else if (pick < 70) begin
      return make_bundle(
          CTL_NOP,
          4'd0,
          32'd0,
          2'b00,
          timed_op_e'(rand_range(
              3, 5
          )),
          4'(fast_only ? lane : rand_range(
              0, 9
          )),
          '0
      );
    end else if (pick < 85) begin
      return make_bundle(CTL_ADD, 4'(rand_range(0, 15)), $urandom, 2'b00, TOP_NOP, 4'd0, '0);
    end else begin
      return make_bundle(CTL_TADD, 4'd0, $urandom, 2'b00, TOP_TIMER, 4'd0, '0);
    end
  endfunction

  function automatic logic [BUNDLE_W-1:0] acquire_bundle(input int lane,
                                                         input logic [TONES-1:0] tones);
    logic [51:0] payload;
    payload = '0;
    payload[51:44] = tones;
    payload[15:0] = 16'd4;
    return make_bundle(CTL_NOP, 4'd0, 32'd0, 2'b00, TOP_ACQUIRE, 4'(8 + lane), payload);
  endfunction

  // synthetic program of one thread
  function automatic logic [BUNDLE_W-1:0] next_bundle(input int t);
    int pick;
    int lane;
    if (role[t] == ROLE_SCRIPT) begin
      pick = script[t][script_pos[t]];
      script_pos[t] = (script_pos[t] + 1) % script[t].size();
      case (pick)
        STEP_WAIT: return make_bundle(CTL_WAIT, 4'd0, 32'd0, 2'b00, TOP_NOP, 4'd0, '0);
        STEP_ALU:
        return make_bundle(CTL_ADD, 4'(rand_range(0, 15)), $urandom, 2'b00, TOP_NOP, 4'd0, '0);
        STEP_PLAY_FAR:
        return make_bundle(
            CTL_NOP, 4'd0, 32'd0, 2'b00, TOP_PLAY, 4'(FAR_LANE), 52'(rand_range(1, 100))
        );
        default:
        return make_bundle(
            CTL_NOP, 4'd0, 32'd0, 2'b00, TOP_PLAY, 4'(rand_range(0, 3)), 52'(rand_range(1, 100))
        );
      endcase
    end
    if (role[t] == ROLE_WAKER) begin
      case (waker_step[t])
        0: begin
          waker_step[t] = 1;
          waker_lead[t] = rand_range(0, 3);
          return make_bundle(CTL_WAIT, 4'd0, 32'd0, 2'b00, TOP_NOP, 4'd0, '0);
        end
        1: begin
          if (waker_lead[t] > 0) begin
            waker_lead[t]--;
            return make_bundle(CTL_ADD, 4'(rand_range(0, 15)), $urandom, 2'b00, TOP_NOP, 4'd0, '0);
          end
          waker_step[t] = 2;
          waker_left[t] = rand_range(0, 3);
          return make_bundle(
              CTL_NOP, 4'd0, 32'd0, 2'b00, TOP_PLAY, 4'(rand_range(0, 3)), 52'(rand_range(1, 100))
          );
        end
        2: begin
          if (waker_left[t] > 0) begin
            waker_left[t]--;
            return random_timed(1'b1);
          end
          if (rand_range(0, 99) < 30) begin
            lane = rand_range(0, N_RO - 1);
            waker_source[t] = 8 * lane + rand_range(0, TONES - 1);
            waker_step[t] = 3;
            return acquire_bundle(lane, TONES'(1 << (waker_source[t] % 8)) | TONES'($urandom));
          end
          waker_step[t] = 0;
          return random_timed(1'b1);
        end
        default: begin
          waker_step[t] = 1;
          waker_lead[t] = rand_range(0, 3);
          return make_bundle(
              CTL_BRR,
              4'(waker_source[t]),
              {
                4'd0, 12'(rand_range(0, 1023)), 15'd0, 1'($urandom)
              },
              2'b00,
              TOP_NOP,
              4'd0,
              '0
          );
        end
      endcase
    end
    pick = rand_range(0, 999);
    if (pick < halt_rate) begin
      return make_bundle(CTL_HALT, 4'd0, 32'd0, 2'b00, TOP_NOP, 4'd0, '0);
    end
    if (pick < 2 * halt_rate) begin
      return make_bundle(ctl_op_e'(5'd13), 4'd0, 32'd0, 2'b00, TOP_PLAY, 4'd0, 52'd1);
    end
    if (pick < 2 * halt_rate + 60) begin
      return make_bundle(
          CTL_BEQ,
          4'd1,
          {
            4'd0, 12'(rand_range(0, 1023)), 16'd0
          },
          2'(rand_range(
              0, 999
          ) < redirect_rate),
          TOP_NOP,
          4'd0,
          '0
      );
    end
    if (pick < 2 * halt_rate + 100) begin
      lane = rand_range(0, N_RO - 1);
      return acquire_bundle(lane, TONES'($urandom) | TONES'(1));
    end
    return random_timed(1'b0);
  endfunction

  task automatic flush_window(input int t, input int pc, input int wait_cycles);
    win_bundle[t].delete();
    win_pc[t].delete();
    thread_pc[t]   = pc;
    refill_wait[t] = wait_cycles;
    if (role[t] == ROLE_WAKER) begin
      waker_step[t] = 0;
    end
    script_pos[t] = 0;
  endtask

  task automatic refill_windows();
    for (int t = 0; t < N_THR; t++) begin
      if (refill_wait[t] > 0) begin
        refill_wait[t]--;
      end else begin
        while (win_bundle[t].size() < FETCH_WINDOW) begin
          win_bundle[t].push_back(next_bundle(t));
          win_pc[t].push_back(thread_pc[t]);
          thread_pc[t] = (thread_pc[t] + 1) % IMEM_DEPTH;
        end
      end
    end
  endtask

  // random share table, sum 64 or less
  task automatic new_shares();
    int total;
    int left;
    int order [N_THR];
    total = (rand_range(0, 2) == 0) ? rand_range(8, 63) : WINDOW;
    left  = total;
    foreach (order[i]) order[i] = i;
    order.shuffle();
    foreach (cfg_share[t]) cfg_share[t] = 0;
    for (int i = 0; i < N_THR && left > 0; i++) begin
      int s;
      s = (i == N_THR - 1) ? left : rand_range(0, left);
      if (rand_range(0, 3) == 0) begin
        s = 0;
      end
      cfg_share[order[i]] = s;
      left -= s;
    end
    shares_pending = 1'b1;
  endtask

  task automatic clear_models();
    for (int q = 0; q < N_QUEUES; q++) begin
      queue_thread[q].delete();
      queue_release[q].delete();
      in_flight_queue[q] = 0;
      for (int t = 0; t < N_THR; t++) used_view[q][t] = 0;
    end
    for (int s = 0; s < RESULT_SOURCES; s++) begin
      result_cycle[s].delete();
      result_thread[s].delete();
    end
    for (int r = 0; r < N_RO; r++) begin
      drop_cycle[r].delete();
      drop_thread[r].delete();
      drop_tones[r].delete();
    end
    for (int t = 0; t < N_THR; t++) begin
      for (int s = 0; s < RESULT_SOURCES; s++) out_view[t][s] = 0;
      pending_model[t] = 0;
      overflow_expect[t] = 1'b0;
      illegal_expect[t] = 1'b0;
      charge_model[t] = 0;
      steady[t] = 1'b0;
      mload_wait[t] = 1'b0;
      wake_check[t] = 1'b0;
      fresh[t] = 1'b0;
      win_bundle[t].delete();
      win_pc[t].delete();
      refill_wait[t] = 0;
    end
    wake_history.delete();
    disp_thread_d1 = -1;
    disp_thread_d2 = -1;
    last_issue_thread = -1;
    prev_issue_thread = -1;
    next_redirect = '0;
    next_halt = '0;
    next_illegal = '0;
    next_free = '0;
    next_result = '0;
    next_drop = '0;
    win_k = 0;
  endtask

  // first thread of the set at or after the round-robin pointer
  function automatic int round_robin_pick(input bit member[N_THR]);
    for (int i = 0; i < N_THR; i++) begin
      if (member[(rr_model+i)%N_THR]) return (rr_model + i) % N_THR;
    end
    return -1;
  endfunction

  // a killed dispatch gives back its queue entry and outstanding tones
  function automatic void undo_view(int t, int queue, int acq_lane, logic [TONES-1:0] tones);
    if (queue >= 0) begin
      used_view[queue][t]--;
      in_flight_queue[queue]--;
    end
    if (acq_lane >= 0) begin
      for (int k = 0; k < TONES; k++) begin
        if (tones[k]) out_view[t][8*acq_lane+k]--;
      end
    end
  endfunction

  // one cycle of checks and models, at the falling edge
  task automatic step();
    bit                  eligible        [   N_THR];
    bit                  killed          [   N_THR];
    int                  shared_view     [N_QUEUES];
    int                  dispatched;
    int                  completed_count;
    int                  lowest_woken;
    int                  lowest_fresh;
    int                  lowest_spent;
    int                  lowest_fresh_spent;
    bit                  spare_open;
    int                  spent_count;
    int                  expected;
    int                  expected_class;
    bit                  owed            [   N_THR];
    bit                  below           [   N_THR];
    bit                  any_owed;
    bit                  any_below;
    bit                  any_eligible;
    bundle_t             head;
    int                  q;
    int                  lane;
    logic    [N_THR-1:0] done_mask;

    // exec outcome in force now
    for (int t = 0; t < N_THR; t++) begin
      killed[t] = (exec_sched_redirect.valid && exec_sched_redirect.thread == THREAD_W'(t))
          || (exec_sched_halt.valid && exec_sched_halt.thread == THREAD_W'(t))
          || (exec_sched_illegal.valid && exec_sched_illegal.thread == THREAD_W'(t));
    end

    // every completion loads M in the next cycle
    for (int t = 0; t < N_THR; t++) begin
      if (sched_exec_mload[t].valid) begin
        if (!mload_wait[t]) begin
          fail($sformatf("unexpected mload for thread %0d", t));
        end else if (sched_exec_mload[t].time_stamp != mload_value[t]) begin
          fail($sformatf(
               "mload of thread %0d is %0h, expected %0h",
               t,
               sched_exec_mload[t].time_stamp,
               mload_value[t]
               ));
        end
      end else if (mload_wait[t]) begin
        fail($sformatf("mload of thread %0d missing", t));
      end
      mload_wait[t] = 1'b0;
    end

    // illegal and overflow pulses
    for (int t = 0; t < N_THR; t++) begin
      if (sched_host_illegal[t] != illegal_expect[t]) begin
        fail($sformatf("illegal pulse of thread %0d is %0b", t, sched_host_illegal[t]));
      end
      if (sched_host_overflow[t] != overflow_expect[t]
          && !(sched_fetch_start.valid && sched_fetch_start.thread == THREAD_W'(t))) begin
        fail($sformatf("overflow pulse of thread %0d is %0b", t, sched_host_overflow[t]));
      end
      illegal_expect[t] = exec_sched_illegal.valid && exec_sched_illegal.thread == THREAD_W'(t);
      if (killed[t]) count_kill++;
      if (sched_host_overflow[t]) count_overflow++;
    end

    // owed flags for fetch, from the share counters alone
    for (int t = 0; t < N_THR; t++) begin
      if (sched_fetch_owed[t] != (charge_model[t] * WINDOW < share_model[t] * (win_k + 1))) begin
        fail($sformatf("owed flag of thread %0d is %0b", t, sched_fetch_owed[t]));
      end
    end

    // eligibility from the specification
    for (int qi = 0; qi < N_QUEUES; qi++) begin
      shared_view[qi] = 0;
      for (int t = 0; t < N_THR; t++) begin
        if (used_view[qi][t] > TQ_RESERVED) shared_view[qi] += used_view[qi][t] - TQ_RESERVED;
      end
    end
    any_owed = 1'b0;
    any_below = 1'b0;
    any_eligible = 1'b0;
    lowest_woken = -1;
    lowest_fresh = -1;
    lowest_spent = -1;
    lowest_fresh_spent = -1;
    spent_count = 0;
    for (int t = 0; t < N_THR; t++) begin
      bit credit;
      bit acq;
      eligible[t] = 1'b0;
      owed[t] = 1'b0;
      below[t] = 1'b0;
      if (win_bundle[t].size() == 0) continue;
      head = win_bundle[t][0];
      q = queue_of(head);
      credit = q < 0 || used_view[q][t] < TQ_RESERVED || shared_view[q] < SHARED;
      acq = 1'b1;
      lane = acq_lane_of(head);
      if (lane >= 0) begin
        for (int k = 0; k < TONES; k++) begin
          if (tones_of(head) [k] && out_view[t][8*lane+k] >= 7) acq = 1'b0;
        end
      end
      eligible[t] = (sched_host_state[t] == THR_RUNNING || sched_host_state[t] == THR_WOKEN)
          && !is_wait(head) && !is_brr(head) && !killed[t] && credit && acq &&
          !(sched_fetch_start.valid && sched_fetch_start.thread == THREAD_W'(t)) && !host_seq_abort;
      if (!eligible[t]) continue;
      any_eligible = 1'b1;
      owed[t] = charge_model[t] * WINDOW < share_model[t] * (win_k + 1);
      below[t] = charge_model[t] < share_model[t];
      if (owed[t]) any_owed = 1'b1;
      if (below[t]) any_below = 1'b1;
      if (sched_host_state[t] == THR_WOKEN && !below[t]) begin
        spent_count++;
        if (lowest_spent < 0) lowest_spent = t;
        if (lowest_fresh_spent < 0 && fresh[t]) lowest_fresh_spent = t;
      end
      if (lowest_woken < 0 && sched_host_state[t] == THR_WOKEN
          && charge_model[t] < share_model[t]) begin
        lowest_woken = t;
      end
      if (lowest_fresh < 0 && sched_host_state[t] == THR_WOKEN && fresh[t]
          && charge_model[t] < share_model[t]) begin
        lowest_fresh = t;
      end
    end

    // what the scheduler did
    dispatched = -1;
    done_mask = '0;
    completed_count = 0;
    for (int t = 0; t < N_THR; t++) begin
      if (!sched_fetch_pop[t]) continue;
      if (win_bundle[t].size() == 0) begin
        fail($sformatf("pop of empty window %0d", t));
        continue;
      end
      head = win_bundle[t][0];
      if (is_wait(head) || is_brr(head)) begin
        done_mask[t] = 1'b1;
      end else if (dispatched >= 0) begin
        fail("two dispatches in one cycle");
      end else begin
        dispatched = t;
      end
    end

    // expected dispatch, class by class
    expected = -1;
    expected_class = 0;
    spare_open = spare_model > 0 || !any_below;
    if (lowest_fresh >= 0) begin
      expected = lowest_fresh;
      expected_class = 1;
    end else if (lowest_fresh_spent >= 0 && spare_open) begin
      expected = lowest_fresh_spent;
      expected_class = 2;
    end else if (lowest_woken >= 0) begin
      expected = lowest_woken;
      expected_class = 3;
    end else if (any_owed) begin
      expected = round_robin_pick(owed);
      expected_class = 4;
    end else if (lowest_spent >= 0 && spare_open) begin
      expected = lowest_spent;
      expected_class = 5;
    end else if (any_below) begin
      expected = round_robin_pick(below);
      expected_class = 6;
    end else if (any_eligible) begin
      expected = round_robin_pick(eligible);
      expected_class = 7;
    end

    if (lowest_spent >= 0 && expected_class == 4) count_spent_behind_owed++;
    if (lowest_spent >= 0 && expected_class == 6) count_spent_no_spare++;
    if (expected_class == 2 && lowest_woken >= 0 && any_owed) count_fresh_spent_ahead++;
    if (expected_class == 2 || expected_class == 5) begin
      if (any_below) begin
        count_spent_first++;
        spare_model--;
      end
      if (spent_count > 1) count_spent_lowest++;
      if (share_model[expected] > 0) count_spent_share++;
    end

    if (dispatched != expected) begin
      fail($sformatf(
           "thread %0d dispatched, expected %0d of class %0d", dispatched, expected, expected_class
           ));
    end
    if (dispatched >= 0) begin
      int t;
      t = dispatched;
      q = queue_of(win_bundle[t][0]);
      if (q >= 0 && shared_view[q] >= SHARED && used_view[q][t] < TQ_RESERVED) count_reserved++;
      rr_model = (t + 1) % N_THR;
      if (charge_model[t] < share_model[t]) charge_model[t]++;
      if (wake_check[t]) woken_checked++;
      if (lowest_fresh >= 0 && lowest_woken != lowest_fresh) count_fresh_first++;
      fresh[t] = 1'b0;
      count_dispatch++;
      wake_check[t] = 1'b0;
    end

    // wait and brr completions
    for (int t = 0; t < N_THR; t++) begin
      int src;
      int down;
      bit taken;
      if (!done_mask[t]) begin
        if (sched_fetch_brr[t]) begin
          fail($sformatf("brr swap for thread %0d without a brr", t));
        end
        continue;
      end
      head = win_bundle[t][0];
      if (disp_thread_d1 == t || disp_thread_d2 == t || killed[t]) begin
        fail($sformatf("wait or brr of thread %0d completed with an older bundle in flight", t));
      end
      if (is_wait(head)) begin
        if (pending_model[t] + int'(fb_sched_event_count[t]) == 0) begin
          fail($sformatf("wait of thread %0d completed with no event", t));
        end
        mload_value[t] = fb_sched_event_time[t];
        count_wait++;
      end else begin
        count_brr++;
        src  = int'(head.ctl.rs1);
        down = 0;
        if (fb_sched_result[src].valid && fb_sched_result[src].thread == THREAD_W'(t)) down++;
        if (fb_sched_drop[src/8].valid && fb_sched_drop[src/8].thread == THREAD_W'(t)
            && fb_sched_drop[src/8].tones[src%8]) begin
          down++;
        end
        if (out_view[t][src] - down > 0) begin
          fail($sformatf("brr of thread %0d completed with an acquisition outstanding", t));
        end
        taken = fb_sched_bit[src] == head.ctl.imm[0];
        if (taken != sched_fetch_brr[t]) begin
          fail($sformatf("brr of thread %0d resolved wrongly", t));
        end
        mload_value[t] = fb_sched_bit_time[src];
      end
      if (mload_wait[t]) begin
        fail($sformatf("thread %0d completed before its mload", t));
      end
      mload_wait[t] = 1'b1;
      if (sched_host_state[t] == THR_WAITING) begin
        completed_count++;
        fresh[t] = 1'b1;
        wake_history.push_back(cycle);
        if (charge_model[t] < share_model[t]) begin
          wake_cycle[t] = cycle;
          wake_check[t] = 1'b1;
        end
      end
    end

    if ($countones(done_mask) > 1) count_multi_done++;

    // wake latency, unless more than four wake together
    while (wake_history.size() > 0 && wake_history[0] + 4 < cycle) void'(wake_history.pop_front());
    for (int t = 0; t < N_THR; t++) begin
      if (!wake_check[t]) continue;
      if (wake_history.size() > 4) begin
        wake_check[t] = 1'b0;
      end else if (cycle > wake_cycle[t] && !eligible[t] && !mload_wait[t]) begin
        wake_check[t] = 1'b0;
      end else if (cycle >= wake_cycle[t] + 4) begin
        fail($sformatf("woken thread %0d not issued within 4 cycles", t));
        wake_check[t] = 1'b0;
      end
    end

    // share guarantee at the window end
    for (int t = 0; t < N_THR; t++) begin
      steady[t] = steady[t] && eligible[t];
    end
    if (win_k == WINDOW - 1) begin
      for (int t = 0; t < N_THR; t++) begin
        if (steady[t]) begin
          checked_windows++;
          if (charge_model[t] < share_model[t]) begin
            fail($sformatf("thread %0d got %0d of share %0d", t, charge_model[t], share_model[t]));
          end
        end
      end
    end

    // pending counts
    for (int t = 0; t < N_THR; t++) begin
      int sum;
      sum = pending_model[t] + int'(fb_sched_event_count[t]);
      if (done_mask[t] && is_wait(win_bundle[t][0])) sum--;
      overflow_expect[t] = sum > 15;
      pending_model[t]   = (sum > 15) ? 15 : sum;
    end

    // fetch pops
    for (int t = 0; t < N_THR; t++) begin
      if (sched_fetch_pop[t] && win_bundle[t].size() > 0) begin
        void'(win_bundle[t].pop_front());
        void'(win_pc[t].pop_front());
      end
      if (sched_fetch_brr[t]) begin
        flush_window(t, rand_range(0, IMEM_DEPTH - 1), 0);
        waker_step[t] = 1;
        waker_lead[t] = rand_range(0, 3);
      end
    end
    disp_thread_d2 = disp_thread_d1;
    disp_thread_d1 = dispatched;

    // exec: the issued bundle was dispatched last cycle
    next_redirect = '0;
    next_halt = '0;
    next_illegal = '0;
    prev_issue_thread = last_issue_killed ? -1 : last_issue_thread;
    prev_issue_queue = last_issue_queue;
    prev_issue_acq_lane = last_issue_acq_lane;
    prev_issue_tones = last_issue_tones;
    last_issue_thread = -1;
    if (sched_exec_issue.valid) begin
      int t;
      bundle_t b;
      t = int'(sched_exec_issue.thread);
      b = sched_exec_issue.bundle;
      last_issue_thread = t;
      last_issue_killed = killed[t];
      last_issue_queue = queue_of(b);
      last_issue_acq_lane = acq_lane_of(b);
      last_issue_tones = tones_of(b);
      if (!killed[t]) begin
        if (b.ctl.op == CTL_HALT) begin
          next_halt = '{valid: 1'b1, thread: THREAD_W'(t)};
        end else if (b.ctl.op == ctl_op_e'(5'd13)) begin
          next_illegal = '{valid: 1'b1, thread: THREAD_W'(t)};
        end else if (b.ctl.op == CTL_BEQ && b.ctl.reserved != 2'b00) begin
          next_redirect = '{valid: 1'b1, thread: THREAD_W'(t), pc: PC_W'(rand_range(0, 1023))};
        end
      end
    end

    // undo the views for killed dispatches
    for (int t = 0; t < N_THR; t++) begin
      if (!killed[t]) continue;
      if (prev_issue_thread == t && exec_sched_illegal.valid
          && exec_sched_illegal.thread == THREAD_W'(t)) begin
        undo_view(t, prev_issue_queue, prev_issue_acq_lane, prev_issue_tones);
        prev_issue_thread = -1;
      end
      if (last_issue_thread == t) begin
        undo_view(t, last_issue_queue, last_issue_acq_lane, last_issue_tones);
        last_issue_thread = -1;
        last_issue_killed = 1'b1;
      end
    end

    // inserts two cycles after dispatch
    if (prev_issue_thread >= 0) begin
      if (prev_issue_queue >= 0) begin
        in_flight_queue[prev_issue_queue]--;
        queue_thread[prev_issue_queue].push_back(prev_issue_thread);
        queue_release[prev_issue_queue].push_back(
            cycle + ((prev_issue_queue >= 4 && prev_issue_queue < N_OUT) ? rand_range(
            slow_lane_min, slow_lane_delay) : rand_range(1, 6)));
      end
      if (prev_issue_acq_lane >= 0) begin
        schedule_results(prev_issue_thread, prev_issue_acq_lane, prev_issue_tones);
      end
    end

    // frees and results of this cycle reach the counts next cycle
    for (int qi = 0; qi < N_QUEUES; qi++) begin
      for (int i = 0; i < TQ_RELEASE; i++) begin
        tq_free_t f;
        f = (qi < N_OUT) ? lane_sched_free[qi][i] : ro_sched_free[qi-N_OUT][i];
        if (f.valid) used_view[qi][int'(f.thread)]--;
      end
    end
    for (int s = 0; s < RESULT_SOURCES; s++) begin
      if (fb_sched_result[s].valid && out_view[int'(fb_sched_result[s].thread)][s] > 0) begin
        out_view[int'(fb_sched_result[s].thread)][s]--;
      end
    end
    for (int r = 0; r < N_RO; r++) begin
      if (!fb_sched_drop[r].valid) continue;
      for (int k = 0; k < TONES; k++) begin
        if (fb_sched_drop[r].tones[k] && out_view[int'(fb_sched_drop[r].thread)][8*r+k] > 0) begin
          out_view[int'(fb_sched_drop[r].thread)][8*r+k]--;
        end
      end
    end

    // starts
    if (sched_fetch_start.valid) begin
      int t;
      t = int'(sched_fetch_start.thread);
      if (!(sched_exec_start.valid && sched_exec_start.thread == sched_fetch_start.thread)) begin
        fail("fetch and exec starts differ");
      end
      flush_window(t, int'(sched_fetch_start.pc), 2);
      pending_model[t]   = (fb_sched_event_count[t] > 15) ? 15 : int'(fb_sched_event_count[t]);
      overflow_expect[t] = fb_sched_event_count[t] > 15;
      for (int s = 0; s < RESULT_SOURCES; s++) out_view[t][s] = 0;
      mload_wait[t] = 1'b0;
      fresh[t] = 1'b0;
    end
    if (exec_sched_redirect.valid) begin
      flush_window(int'(exec_sched_redirect.thread), int'(exec_sched_redirect.pc), 2);
    end

    // credit bound per lane
    for (int qi = 0; qi < N_QUEUES; qi++) begin
      if (queue_thread[qi].size() + in_flight_queue[qi] > TQ_DEPTH) begin
        fail($sformatf(
             "queue %0d holds %0d entries", qi, queue_thread[qi].size() + in_flight_queue[qi]));
      end
    end
  endtask

  task automatic schedule_results(input int t, input int lane, input logic [TONES-1:0] tones);
    if (rand_range(0, 9) == 0) begin
      drop_cycle[lane].push_back(cycle + rand_range(5, 40));
      drop_thread[lane].push_back(t);
      drop_tones[lane].push_back(int'(tones));
      return;
    end
    for (int k = 0; k < TONES; k++) begin
      if (tones[k]) begin
        result_cycle[8*lane+k].push_back(cycle + rand_range(10, 80));
        result_thread[8*lane+k].push_back(t);
      end
    end
  endtask

  // new dispatches enter the views at the start of the next cycle
  task automatic count_issue();
    if (sched_exec_issue.valid) begin
      int t;
      int q;
      int lane;
      bundle_t b;
      t = int'(sched_exec_issue.thread);
      b = sched_exec_issue.bundle;
      q = queue_of(b);
      lane = acq_lane_of(b);
      if (q >= 0) begin
        used_view[q][t]++;
        in_flight_queue[q]++;
        if (used_view[q][t] > TQ_RESERVED) begin
          int shared;
          shared = 0;
          for (int u = 0; u < N_THR; u++) begin
            if (used_view[q][u] > TQ_RESERVED) shared += used_view[q][u] - TQ_RESERVED;
          end
          if (shared > SHARED)
            fail($sformatf("thread %0d took a credit of queue %0d with none left", t, q));
        end
      end
      if (lane >= 0) begin
        for (int k = 0; k < TONES; k++) begin
          if (tones_of(b) [k]) begin
            out_view[t][8*lane+k]++;
            if (out_view[t][8*lane+k] > 7) fail("eighth outstanding acquisition");
          end
        end
      end
    end
  endtask

  // inputs for the next cycle
  task automatic plan_inputs();
    next_event_count = '0;
    next_event_time = fb_sched_event_time;
    if (rand_range(0, 999) < event_rate) begin
      // sometimes several threads at once
      int n;
      n = (rand_range(0, 9) == 0) ? rand_range(2, 6) : 1;
      for (int i = 0; i < n; i++) begin
        int t;
        t = rand_range(0, N_THR - 1);
        next_event_count[t] = EVENT_COUNT_W'(rand_range(1, 2));
        next_event_time[t] = TIME_W'(cycle) * 8 + TIME_W'(rand_range(0, 7));
      end
    end
    for (int t = 0; t < N_THR; t++) begin
      foreach (event_at[t][i]) begin
        if (event_at[t][i] == (win_k + 1) % WINDOW) begin
          next_event_count[t] = EVENT_COUNT_W'(1);
          next_event_time[t]  = TIME_W'(cycle) * 8;
        end
      end
    end
    // bursts that overflow a pending count
    if (event_rate > 0 && rand_range(0, 4999) == 0) begin
      next_event_count[rand_range(0, N_THR-1)] = EVENT_COUNT_W'(rand_range(10, 20));
    end

    next_free = '0;
    for (int qi = 0; qi < N_QUEUES; qi++) begin
      int n;
      int i;
      n = 0;
      i = 0;
      while (i < queue_thread[qi].size() && n < TQ_RELEASE) begin
        if (queue_release[qi][i] <= int'(cycle)) begin
          next_free[qi][n] = '{valid: 1'b1, thread: THREAD_W'(queue_thread[qi][i])};
          queue_thread[qi].delete(i);
          queue_release[qi].delete(i);
          n++;
        end else begin
          i++;
        end
      end
    end

    next_result = '0;
    next_bit = fb_sched_bit;
    next_bit_time = fb_sched_bit_time;
    for (int s = 0; s < RESULT_SOURCES; s++) begin
      for (int i = 0; i < result_cycle[s].size(); i++) begin
        if (result_cycle[s][i] <= int'(cycle)) begin
          next_result[s] = '{valid: 1'b1, thread: THREAD_W'(result_thread[s][i])};
          next_bit[s] = 1'($urandom);
          next_bit_time[s] = TIME_W'(cycle) * 8;
          result_cycle[s].delete(i);
          result_thread[s].delete(i);
          break;
        end
      end
    end
    next_drop = '0;
    for (int r = 0; r < N_RO; r++) begin
      for (int i = 0; i < drop_cycle[r].size(); i++) begin
        if (drop_cycle[r][i] <= int'(cycle)) begin
          next_drop[r] = '{
              valid: 1'b1,
              thread: THREAD_W'(drop_thread[r][i]),
              tones: TONES'(drop_tones[r][i])
          };
          drop_cycle[r].delete(i);
          drop_thread[r].delete(i);
          drop_tones[r].delete(i);
          break;
        end
      end
    end
  endtask

  always @(negedge clk) begin
    if (active) begin
      count_issue();
      step();
      refill_windows();
      plan_inputs();
      win_k = (win_k + 1) % WINDOW;
      if (host_seq_abort) begin
        // models restart with the cycle after the abort
        clear_models();
        win_k = 0;
      end
      if (win_k == 0) begin
        spare_model = WINDOW;
        for (int t = 0; t < N_THR; t++) begin
          share_model[t] = int'(host_thread_cfg[t].share);
          charge_model[t] = 0;
          steady[t] = 1'b1;
          spare_model -= share_model[t];
        end
        if (spare_model < 0) spare_model = 0;
      end
    end
  end

  // inputs change at the rising edge, like registers
  always @(posedge clk) begin
    if (active) begin
      fb_sched_event_count <= next_event_count;
      fb_sched_event_time  <= next_event_time;
      for (int qi = 0; qi < N_QUEUES; qi++) begin
        if (qi < N_OUT) lane_sched_free[qi] <= next_free[qi];
        else ro_sched_free[qi-N_OUT] <= next_free[qi];
      end
      fb_sched_result <= next_result;
      fb_sched_bit <= next_bit;
      fb_sched_bit_time <= next_bit_time;
      fb_sched_drop <= next_drop;
      exec_sched_redirect <= next_redirect;
      exec_sched_halt <= next_halt;
      exec_sched_illegal <= next_illegal;
      host_sched_run <= next_run;
      host_seq_abort <= next_abort;
      for (int t = 0; t < N_THR; t++) begin
        fetch_sched_head[t].valid <= 1'b0;
        fetch_sched_head[t].pc <= '0;
        fetch_sched_head[t].pred_taken <= 1'b0;
        fetch_sched_head[t].bundle <= '0;
        if (win_bundle[t].size() > 0) begin
          fetch_sched_head[t].valid <= 1'b1;
          fetch_sched_head[t].pc <= PC_W'(win_pc[t][0]);
          fetch_sched_head[t].bundle <= win_bundle[t][0];
        end
      end
      if (shares_pending) begin
        for (int t = 0; t < N_THR; t++) host_thread_cfg[t].share <= SHARE_W'(cfg_share[t]);
        shares_pending <= 1'b0;
      end
      cycle <= cycle + 1;
    end
  end

  // watchdog
  initial begin
    repeat (WATCHDOG * (NUM_SEEDS + NUM_DIRECTED)) @(posedge clk);
    $fatal(1, "watchdog expired");
  end

  task automatic quiet_inputs();
    host_seq_abort = 1'b0;
    host_sched_run = 1'b0;
    fetch_sched_head = '0;
    exec_sched_redirect = '0;
    exec_sched_halt = '0;
    exec_sched_illegal = '0;
    lane_sched_free = '0;
    ro_sched_free = '0;
    fb_sched_event_count = '0;
    fb_sched_event_time = '0;
    fb_sched_result = '0;
    fb_sched_drop = '0;
    fb_sched_bit = '0;
    fb_sched_bit_time = '0;
    next_run = 1'b0;
    next_abort = 1'b0;
  endtask

  task automatic leave_reset();
    clear_models();
    for (int t = 0; t < N_THR; t++) share_model[t] = 0;
    repeat (3) @(posedge clk);
    // release at a rising edge so that window cycle 0 is the next cycle
    rst_n  <= 1'b1;
    active <= 1'b1;
    cycle = 0;
    @(negedge clk);
  endtask

  task automatic run_seed(input int unsigned seed);
    int abort_at;
    int run_every;
    void'($urandom(seed));
    active = 1'b0;
    rst_n  = 1'b0;
    quiet_inputs();
    event_rate = rand_range(20, 120);
    redirect_rate = rand_range(0, 300);
    halt_rate = (seed % 2 == 0) ? 1 : 0;
    slow_lane_min = 1;
    slow_lane_delay = rand_range(20, 400);
    rr_model = 0;
    spare_model = WINDOW;
    for (int t = 0; t < N_THR; t++) begin
      role[t] = (rand_range(0, 2) == 0) ? ROLE_WAKER : ROLE_SAT;
      script[t].delete();
      event_at[t].delete();
      waker_step[t] = 0;
      host_thread_cfg[t].enable = 1'b1;
      host_thread_cfg[t].start_pc = PC_W'(rand_range(0, IMEM_DEPTH - 1));
      host_thread_cfg[t].wake_mask = '1;
      host_thread_cfg[t].share = '0;
    end
    leave_reset();
    new_shares();
    next_run  = 1'b1;
    abort_at  = rand_range(WINDOW * 40, WINDOW * 80);
    run_every = rand_range(300, 900);
    for (int c = 0; c < WINDOWS_PER_SEED * WINDOW; c++) begin
      @(negedge clk);
      next_run   = (c % run_every) == 0;
      next_abort = c == abort_at;
      if (next_abort) next_run = 1'b0;
      if (c % (WINDOW * 17) == 5) new_shares();
      if (next_abort) next_run = 1'b0;
    end
    active = 1'b0;
    @(posedge clk);
  endtask

  function automatic void set_script(input int t, input int share, input int steps[$],
                                     input int events[$]);
    role[t] = ROLE_SCRIPT;
    script[t] = steps;
    event_at[t] = events;
    cfg_share[t] = share;
    host_thread_cfg[t].enable = 1'b1;
  endfunction

  function automatic void set_busy(input int t, input int share);
    set_script(t, share, '{STEP_ALU}, '{});
  endfunction

  // fixed share tables, programs and wake cycles, checked by the same reference as the seeds
  task automatic run_directed(input int test);
    int alu_run[$];
    void'($urandom(32'd5000 + 32'(test)));
    active = 1'b0;
    rst_n  = 1'b0;
    quiet_inputs();
    event_rate = 0;
    redirect_rate = 0;
    halt_rate = 0;
    slow_lane_min = 1;
    slow_lane_delay = 20;
    rr_model = 0;
    spare_model = WINDOW;
    for (int t = 0; t < N_THR; t++) begin
      role[t] = ROLE_SCRIPT;
      script[t].delete();
      event_at[t].delete();
      script_pos[t] = 0;
      cfg_share[t] = 0;
      host_thread_cfg[t].enable = 1'b0;
      host_thread_cfg[t].start_pc = PC_W'(64 * t);
      host_thread_cfg[t].wake_mask = '1;
      host_thread_cfg[t].share = '0;
    end
    case (test)
      // a woken thread that has used its share takes the first slot that no owed thread needs
      0: begin
        set_busy(0, 36);
        set_busy(1, 16);
        set_busy(2, 0);
        set_script(3, 4, '{STEP_WAIT, STEP_ALU, STEP_ALU, STEP_ALU, STEP_ALU, STEP_ALU, STEP_PLAY},
                   '{37});
        set_script(7, 0, '{STEP_WAIT, STEP_PLAY}, '{2, 45});
      end
      // with the shares summing to 64 the owed threads take every slot first
      1: begin
        set_busy(0, 32);
        set_busy(1, 32);
        set_script(7, 0, '{STEP_WAIT, STEP_PLAY}, '{10, 42});
      end
      // several woken threads with no share left go lowest number first
      2: begin
        set_busy(0, 24);
        set_busy(1, 24);
        for (int t = 5; t < 8; t++) begin
          set_script(t, 0, '{STEP_WAIT, STEP_PLAY}, '{10, 40});
        end
      end
      // a spent thread that stays woken uses the spare slots and no more, so a late wake
      // of a thread with share left cannot push the steady thread below its share
      3: begin
        set_busy(0, 14);
        alu_run = '{STEP_WAIT};
        repeat (44) alu_run.push_back(STEP_ALU);
        alu_run.push_back(STEP_PLAY);
        set_script(1, 48, alu_run, '{19});
        alu_run = '{STEP_WAIT};
        repeat (200) alu_run.push_back(STEP_ALU);
        set_script(7, 0, alu_run, '{0});
      end
      // a fresh spent wake goes ahead of a woken thread still working through its share and of
      // the owed thread that it keeps waiting
      4: begin
        set_busy(0, 20);
        alu_run = '{STEP_WAIT};
        repeat (30) alu_run.push_back(STEP_ALU);
        alu_run.push_back(STEP_PLAY);
        set_script(1, 20, alu_run, '{2});
        set_script(7, 0, '{STEP_WAIT, STEP_PLAY}, '{8, 14, 40});
      end
      // thread 1 fills a slow lane with entries held for 1,500 cycles or more, and thread 2,
      // which comes to the lane later, must still reach it through its own two reserved entries
      default: begin
        slow_lane_min = 1500;
        slow_lane_delay = 2000;
        set_busy(0, 16);
        set_script(1, 32, '{STEP_PLAY_FAR}, '{});
        alu_run = '{};
        repeat (60) alu_run.push_back(STEP_ALU);
        alu_run.push_back(STEP_PLAY_FAR);
        set_script(2, 16, alu_run, '{});
      end
    endcase
    leave_reset();
    shares_pending = 1'b1;
    next_run = 1'b1;
    for (int c = 0; c < WINDOWS_PER_DIRECTED * WINDOW; c++) begin
      @(negedge clk);
      next_run = 1'b0;
    end
    active = 1'b0;
    @(posedge clk);
  endtask

  initial begin
    int before_errors;
    int before_windows;
    int before_first;
    int before_owed;
    int before_lowest;
    int before_no_spare;
    int before_share;
    int before_ahead;
    int before_reserved;
    int seed;
    // +seed=n moves every seed below by n - 1, so seed 1 keeps the fixed ones
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    errors = 0;
    checked_windows = 0;
    woken_checked = 0;
    count_dispatch = 0;
    count_wait = 0;
    count_brr = 0;
    count_kill = 0;
    count_overflow = 0;
    count_fresh_first = 0;
    count_multi_done = 0;
    count_spent_first = 0;
    count_spent_behind_owed = 0;
    count_spent_lowest = 0;
    count_spent_no_spare = 0;
    count_spent_share = 0;
    count_fresh_spent_ahead = 0;
    count_reserved = 0;
    last_issue_killed = 1'b0;
    for (int test = 0; test < NUM_DIRECTED; test++) begin
      before_errors = errors;
      before_windows = checked_windows;
      before_first = count_spent_first;
      before_owed = count_spent_behind_owed;
      before_lowest = count_spent_lowest;
      before_no_spare = count_spent_no_spare;
      before_share = count_spent_share;
      before_ahead = count_fresh_spent_ahead;
      before_reserved = count_reserved;
      run_directed(test);
      $display(
          "directed %0d done: %0d steady windows, %0d spent dispatches over a thread below share, %0d behind an owed thread, %0d with several spent, %0d spent with a share, %0d with no spare, %0d fresh spent ahead of woken and owed",
          test, checked_windows - before_windows, count_spent_first - before_first,
          count_spent_behind_owed - before_owed, count_spent_lowest - before_lowest,
          count_spent_share - before_share, count_spent_no_spare - before_no_spare,
          count_fresh_spent_ahead - before_ahead);
      $display("  %0d dispatches on a reservation with the shared entries full",
               count_reserved - before_reserved);
      if (checked_windows == before_windows)
        fail($sformatf("directed %0d checked no window", test));
      case (test)
        0: begin
          if (count_spent_first == before_first || count_spent_behind_owed == before_owed
              || count_spent_share == before_share) begin
            fail("directed 0 did not reach its cases");
          end
        end
        1: begin
          if (count_spent_behind_owed == before_owed || count_spent_first != before_first) begin
            fail("directed 1 did not reach its cases");
          end
        end
        2: begin
          if (count_spent_lowest == before_lowest || count_spent_first == before_first) begin
            fail("directed 2 did not reach its cases");
          end
        end
        3: begin
          if (count_spent_first == before_first || count_spent_no_spare == before_no_spare) begin
            fail("directed 3 did not reach its cases");
          end
        end
        4: begin
          if (count_fresh_spent_ahead == before_ahead) begin
            fail("directed 4 did not reach its cases");
          end
        end
        default: begin
          if (count_reserved == before_reserved) begin
            fail("directed 5 did not reach its cases");
          end
        end
      endcase
      if (errors != before_errors) $display("  directed %0d failed", test);
    end
    foreach (SEEDS[i]) begin
      run_seed(SEEDS[i] + seed - 1);
      $display(
          "seed %0d done: %0d steady windows, %0d wakes, %0d dispatches, %0d waits, %0d brr, %0d kills, %0d overflows",
          SEEDS[i] + seed - 1, checked_windows, woken_checked, count_dispatch, count_wait, count_brr,
          count_kill, count_overflow);
      $display("  %0d cycles with several completions, %0d new wakes served first",
               count_multi_done, count_fresh_first);
      $display("  %0d spent dispatches over a thread below share, %0d behind an owed thread",
               count_spent_first, count_spent_behind_owed);
      $display("  %0d dispatches on a reservation with the shared entries full", count_reserved);
    end
    if (errors == 0 && checked_windows > 0 && woken_checked > 0 && count_multi_done > 0
        && count_fresh_first > 0) begin
      $display("PASS");
    end else begin
      $error("FAIL with %0d errors", errors);
    end
    $finish;
  end

endmodule
