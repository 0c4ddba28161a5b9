module tmg_sched
  import tmg_pkg::*;
#(
    parameter int unsigned N_THR      = 8,
    parameter int unsigned N_OUT      = 8,
    parameter int unsigned N_RO       = 2,
    parameter int unsigned IMEM_DEPTH = 4096,
    parameter int unsigned WINDOW     = WINDOW_CYCLES
) (
    input logic clk,
    input logic rst_n,

    // host
    input logic                    host_seq_abort_i,
    input logic                    host_sched_run_i,
    input thread_cfg_t [N_THR-1:0] host_thread_cfg_i,

    // fetch
    input  win_head_t [N_THR-1:0] fetch_sched_head_i,
    output logic      [N_THR-1:0] sched_fetch_pop_o,
    output redirect_t             sched_fetch_start_o,
    output logic      [N_THR-1:0] sched_fetch_brr_o,
    output logic      [N_THR-1:0] sched_fetch_owed_o,

    // exec
    output issue_t                    sched_exec_issue_o,
    output mload_t        [N_THR-1:0] sched_exec_mload_o,
    output thread_pulse_t             sched_exec_start_o,
    // the redirect pc is for fetch alone
    /* verilator lint_off UNUSEDSIGNAL */
    input  redirect_t                 exec_sched_redirect_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  thread_pulse_t             exec_sched_halt_i,
    input  thread_pulse_t             exec_sched_illegal_i,

    // queue frees
    input tq_free_t [N_OUT-1:0][TQ_RELEASE-1:0] lane_sched_free_i,
    input tq_free_t [ N_RO-1:0][TQ_RELEASE-1:0] ro_sched_free_i,

    // events and results
    input logic     [         N_THR-1:0][EVENT_COUNT_W-1:0] fb_sched_event_count_i,
    input logic     [         N_THR-1:0][       TIME_W-1:0] fb_sched_event_time_i,
    input tq_free_t [RESULT_SOURCES-1:0]                    fb_sched_result_i,
    input ro_drop_t [  MAX_RO_LANES-1:0]                    fb_sched_drop_i,
    input logic     [RESULT_SOURCES-1:0]                    fb_sched_bit_i,
    input logic     [RESULT_SOURCES-1:0][       TIME_W-1:0] fb_sched_bit_time_i,

    // status
    output thread_state_e [N_THR-1:0] sched_host_state_o,
    output logic                      sched_host_running_o,
    output logic          [N_THR-1:0] sched_host_illegal_o,
    output logic          [N_THR-1:0] sched_host_overflow_o
);

  localparam int unsigned N_QUEUES = N_OUT + N_RO;
  localparam int unsigned THR_IDX_W = (N_THR > 1) ? $clog2(N_THR) : 1;
  localparam int unsigned QUEUE_W = $clog2(N_QUEUES + 1);
  localparam int unsigned RO_W = (N_RO > 1) ? $clog2(N_RO) : 1;
  localparam int unsigned QUEUE_SLOTS = 1 << QUEUE_W;
  localparam int unsigned RO_SLOTS = 1 << RO_W;
  localparam int unsigned WIN_W = $clog2(WINDOW);
  localparam int unsigned DEBT_W = $clog2(WINDOW * WINDOW) + 2;
  localparam int unsigned PEND_SUM_W = EVENT_COUNT_W + 1;
  localparam int unsigned SUM_W = SHARE_W + $clog2(N_THR + 1);
  localparam logic [WIN_W-1:0] WIN_LAST = WIN_W'(WINDOW - 1);
  localparam logic [PENDING_W-1:0] PENDING_MAX = '1;

  // head decode
  bundle_t       [      N_THR-1:0]                            head_bundle;
  logic          [      N_THR-1:0]                            head_timed_nop;
  logic          [      N_THR-1:0]                            head_wait;
  logic          [      N_THR-1:0]                            head_brr;
  logic          [      N_THR-1:0]                            head_queue_valid;
  logic          [      N_THR-1:0][   QUEUE_W-1:0]            head_queue;
  logic          [      N_THR-1:0]                            head_acq_valid;
  logic          [      N_THR-1:0][      RO_W-1:0]            head_acq_lane;
  logic          [      N_THR-1:0][     TONES-1:0]            head_acq_tones;
  logic          [      N_THR-1:0][      RO_W-1:0]            head_brr_lane;
  logic          [      N_THR-1:0][    TONE_W-1:0]            head_brr_tone;

  // thread state
  thread_state_e [      N_THR-1:0]                            state_q;
  thread_state_e [      N_THR-1:0]                            state_next;
  thread_state_e [      N_THR-1:0]                            state_hold;
  logic          [      N_THR-1:0]                            state_settled;
  logic          [      N_THR-1:0]                            grant_run;
  logic          [      N_THR-1:0][ PENDING_W-1:0]            pending_q;
  logic          [      N_THR-1:0][ PENDING_W-1:0]            pending_next;
  logic          [      N_THR-1:0]                            overflow_next;
  logic          [      N_THR-1:0]                            overflow_q;
  logic          [      N_THR-1:0]                            illegal_q;
  logic          [      N_THR-1:0]                            start_req_q;
  logic          [      N_THR-1:0]                            start_req_next;
  logic          [      N_THR-1:0]                            start_pick;
  logic          [      N_THR-1:0]                            start_now;
  logic          [      N_THR-1:0]                            thread_live_next;
  // woken, nothing dispatched since
  logic          [      N_THR-1:0]                            wake_fresh_q;
  // woken, split by whether the share is used up
  logic          [      N_THR-1:0]                            woken_share_q;
  logic          [      N_THR-1:0]                            woken_spent_q;
  logic          [      N_THR-1:0]                            woken_next;
  logic                                                       running_q;

  // share window
  logic          [      WIN_W-1:0]                            win_q;
  logic                                                       win_last;
  logic          [      N_THR-1:0][   SHARE_W-1:0]            share_q;
  logic          [      N_THR-1:0][   SHARE_W-1:0]            charge_q;
  logic          [      N_THR-1:0][    DEBT_W-1:0]            debt_q;
  logic          [      N_THR-1:0]                            below_share;
  logic          [      N_THR-1:0]                            below_share_next;
  logic          [      N_THR-1:0]                            owed;
  logic          [      N_THR-1:0][    DEBT_W-1:0]            debt_plain;
  logic          [      N_THR-1:0][    DEBT_W-1:0]            debt_charged;
  // slots of the window that no share claims
  logic          [      SUM_W-1:0]                            share_sum;
  logic          [    SHARE_W-1:0]                            spare_q;
  logic          [    SHARE_W-1:0]                            spare_next;
  logic                                                       spare_left_q;
  logic                                                       spare_take;

  // dispatch
  logic          [      N_THR-1:0]                            exec_kill;
  logic          [      N_THR-1:0]                            in_flight;
  logic          [      N_THR-1:0]                            credit_ok;
  logic          [      N_THR-1:0]                            acq_ok;
  logic          [      N_THR-1:0]                            eligible;
  logic          [      N_THR-1:0]                            class_fresh;
  logic          [      N_THR-1:0]                            class_woken;
  logic          [      N_THR-1:0]                            class_owed;
  logic          [      N_THR-1:0]                            class_spent;
  logic          [      N_THR-1:0]                            class_fresh_spent;
  logic          [      N_THR-1:0]                            class_below;
  logic                                                       spare_open;
  logic                                                       pick_fresh;
  logic                                                       pick_fresh_spent;
  logic                                                       pick_woken;
  logic                                                       pick_spent;
  logic                                                       pick_rr;
  logic          [      N_THR-1:0]                            grant_fresh;
  logic          [      N_THR-1:0]                            grant_fresh_spent;
  logic          [      N_THR-1:0]                            grant_woken;
  logic          [      N_THR-1:0]                            grant_spent;
  logic          [      N_THR-1:0]                            grant_rr;
  logic          [      N_THR-1:0]                            rr_mask;
  logic          [      N_THR-1:0]                            grant;
  logic          [   THREAD_W-1:0]                            grant_thread;
  logic          [  THR_IDX_W-1:0]                            grant_index;
  logic                                                       dispatch;
  logic                                                       charge;
  logic          [   THREAD_W-1:0]                            rr_q;

  // dispatch records for undo
  logic                                                       d1_valid_q;
  logic          [   THREAD_W-1:0]                            d1_thread_q;
  logic                                                       d1_queue_valid_q;
  logic          [    QUEUE_W-1:0]                            d1_queue_q;
  logic                                                       d1_acq_valid_q;
  logic          [       RO_W-1:0]                            d1_acq_lane_q;
  logic          [      TONES-1:0]                            d1_acq_tones_q;
  logic                                                       d2_valid_q;
  logic          [   THREAD_W-1:0]                            d2_thread_q;
  logic                                                       d2_queue_valid_q;
  logic          [    QUEUE_W-1:0]                            d2_queue_q;
  logic                                                       d2_acq_valid_q;
  logic          [       RO_W-1:0]                            d2_acq_lane_q;
  logic          [      TONES-1:0]                            d2_acq_tones_q;
  logic                                                       undo_d1;
  logic                                                       undo_d2;

  // wait and brr completion
  logic          [      N_THR-1:0]                            quiet;
  logic          [      N_THR-1:0]                            wait_head;
  logic          [      N_THR-1:0]                            wait_ready;
  logic          [      N_THR-1:0]                            wait_done;
  logic          [      N_THR-1:0]                            brr_head;
  logic          [      N_THR-1:0]                            brr_ready;
  logic          [      N_THR-1:0]                            brr_taken;
  logic          [      N_THR-1:0]                            brr_done;
  logic          [      N_THR-1:0]                            sleep;
  logic          [      N_THR-1:0]                            done;
  logic          [      N_THR-1:0][    TIME_W-1:0]            done_time;
  logic          [      N_THR-1:0]                            mload_valid_q;
  logic          [      N_THR-1:0][    TIME_W-1:0]            mload_time_q;

  // credits and outstanding acquisitions
  logic          [   N_QUEUES-1:0][     N_THR-1:0]            queue_ok;
  logic          [QUEUE_SLOTS-1:0][     N_THR-1:0]            queue_ok_slot;
  tq_free_t      [   N_QUEUES-1:0][TQ_RELEASE-1:0]            queue_free;
  logic          [       N_RO-1:0][     N_THR-1:0][TONES-1:0] acq_full;
  logic          [   RO_SLOTS-1:0][     N_THR-1:0][TONES-1:0] acq_full_slot;
  logic          [       N_RO-1:0][     N_THR-1:0][TONES-1:0] acq_clear_next;

  issue_t                                                     issue_q;
  redirect_t                                                  start_q;
  thread_pulse_t                                              exec_start_q;

  function automatic logic [N_THR-1:0] lowest_first(input logic [N_THR-1:0] request);
    logic [N_THR-1:0] pick;
    pick = '0;
    for (int i = N_THR - 1; i >= 0; i--) begin
      if (request[i]) begin
        pick = '0;
        pick[i] = 1'b1;
      end
    end
    return pick;
  endfunction

  // head decode
  always_comb begin
    for (int t = 0; t < N_THR; t++) begin
      logic [LANE_W-1:0] lane;
      logic              queued;
      head_bundle[t] = bundle_t'(fetch_sched_head_i[t].bundle);
      lane = head_bundle[t].timed.lane;
      head_timed_nop[t] = head_bundle[t].timed.op == TOP_NOP;
      queued = head_bundle[t].timed.op inside {TOP_PLAY, TOP_FRAME, TOP_FREQ, TOP_PHASE, TOP_VZ,
                                               TOP_ACQUIRE};
      head_queue_valid[t] = 1'b0;
      head_queue[t] = '0;
      if (queued && lane < LANE_W'(N_OUT)) begin
        head_queue_valid[t] = 1'b1;
        head_queue[t] = QUEUE_W'(lane);
      end else if (queued && lane >= LANE_W'(RO_LANE_BASE)
                   && lane < LANE_W'(RO_LANE_BASE + N_RO)) begin
        head_queue_valid[t] = 1'b1;
        head_queue[t] = QUEUE_W'(N_OUT) + QUEUE_W'(lane - LANE_W'(RO_LANE_BASE));
      end
      head_acq_valid[t] = head_bundle[t].timed.op == TOP_ACQUIRE && lane >= LANE_W'(RO_LANE_BASE)
          && lane < LANE_W'(RO_LANE_BASE + N_RO);
      head_acq_lane[t] = (N_RO > 1) ? RO_W'(lane - LANE_W'(RO_LANE_BASE)) : '0;
      head_acq_tones[t] = head_bundle[t].timed.payload[$bits(acq_payload_t)-1-:TONES];

      head_wait[t] = head_bundle[t].ctl.op == CTL_WAIT && head_timed_nop[t];
      head_brr_lane[t] = (N_RO > 1) ? RO_W'(head_bundle[t].ctl.rs1[TONE_W]) : '0;
      head_brr_tone[t] = head_bundle[t].ctl.rs1[TONE_W-1:0];
      head_brr[t] = head_bundle[t].ctl.op == CTL_BRR && head_timed_nop[t]
          && 32'(head_bundle[t].ctl.rs1[TONE_W]) < N_RO
          && 32'(head_bundle[t].ctl.imm[BRANCH_TARGET_LSB+:PC_W]) < IMEM_DEPTH;
    end
  end

  // exec kills and bundles in flight
  always_comb begin
    for (int t = 0; t < N_THR; t++) begin
      exec_kill[t] = (exec_sched_redirect_i.valid && exec_sched_redirect_i.thread == THREAD_W'(t))
          || (exec_sched_halt_i.valid && exec_sched_halt_i.thread == THREAD_W'(t))
          || (exec_sched_illegal_i.valid && exec_sched_illegal_i.thread == THREAD_W'(t));
      in_flight[t] = (d1_valid_q && d1_thread_q == THREAD_W'(t))
          || (d2_valid_q && d2_thread_q == THREAD_W'(t));
      start_now[t] = start_q.valid && start_q.thread == THREAD_W'(t);
    end
  end

  assign grant_index = grant_thread[THR_IDX_W-1:0];
  assign undo_d1 = d1_valid_q && exec_kill[d1_thread_q[THR_IDX_W-1:0]];
  assign undo_d2 = d2_valid_q && exec_sched_illegal_i.valid
      && exec_sched_illegal_i.thread == d2_thread_q;

  // queue credits
  // a take is the grant masked by a queue match that does not wait for the pick
  for (genvar q = 0; q < N_QUEUES; q++) begin : g_credit
    logic          [N_THR-1:0] take;
    thread_pulse_t             undo_first;
    thread_pulse_t             undo_second;

    if (q < N_OUT) begin : g_out
      assign queue_free[q] = lane_sched_free_i[q];
    end else begin : g_ro
      assign queue_free[q] = ro_sched_free_i[q-N_OUT];
    end

    always_comb begin
      for (int t = 0; t < N_THR; t++) begin
        take[t] = grant[t] && head_queue_valid[t] && head_queue[t] == QUEUE_W'(q);
      end
    end

    assign undo_first.valid   = undo_d1 && d1_queue_valid_q && d1_queue_q == QUEUE_W'(q);
    assign undo_first.thread  = d1_thread_q;
    assign undo_second.valid  = undo_d2 && d2_queue_valid_q && d2_queue_q == QUEUE_W'(q);
    assign undo_second.thread = d2_thread_q;

    tmg_sched_credit #(
        .N_THR(N_THR)
    ) u_credit (
        .clk                   (clk),
        .rst_n                 (rst_n),
        .host_seq_abort_i      (host_seq_abort_i),
        .sched_credit_take_i   (take),
        .queue_credit_free_i   (queue_free[q]),
        .sched_credit_undo_d1_i(undo_first),
        .sched_credit_undo_d2_i(undo_second),
        .credit_sched_ok_o     (queue_ok[q])
    );
  end

  // outstanding acquisitions
  for (genvar r = 0; r < N_RO; r++) begin : g_acq
    logic          [N_THR-1:0][TONES-1:0] take;
    ro_drop_t                             undo_first;
    ro_drop_t                             undo_second;
    thread_pulse_t                        clear;

    always_comb begin
      for (int t = 0; t < N_THR; t++) begin
        take[t] = (grant[t] && head_acq_valid[t] && head_acq_lane[t] == RO_W'(r)) ?
            head_acq_tones[t] : '0;
      end
    end

    assign undo_first.valid = undo_d1 && d1_acq_valid_q && d1_acq_lane_q == RO_W'(r);
    assign undo_first.thread = d1_thread_q;
    assign undo_first.tones = d1_acq_tones_q;
    assign undo_second.valid = undo_d2 && d2_acq_valid_q && d2_acq_lane_q == RO_W'(r);
    assign undo_second.thread = d2_thread_q;
    assign undo_second.tones = d2_acq_tones_q;
    assign clear.valid = |start_pick;
    assign clear.thread = index_of(MAX_THREADS'(start_pick));

    tmg_sched_acq #(
        .N_THR(N_THR)
    ) u_acq (
        .clk                   (clk),
        .rst_n                 (rst_n),
        .host_seq_abort_i      (host_seq_abort_i),
        .sched_acq_take_i      (take),
        .sched_acq_undo_d1_i   (undo_first),
        .sched_acq_undo_d2_i   (undo_second),
        .sched_acq_clear_i     (clear),
        .fb_acq_result_i       (fb_sched_result_i[r*TONES+:TONES]),
        .fb_acq_drop_i         (fb_sched_drop_i[r]),
        .acq_sched_full_o      (acq_full[r]),
        .acq_sched_clear_next_o(acq_clear_next[r])
    );
  end

  // lookups padded with zeros to the full index range, so that no read passes the end
  always_comb begin
    queue_ok_slot = '0;
    queue_ok_slot[N_QUEUES-1:0] = queue_ok;
    acq_full_slot = '0;
    acq_full_slot[N_RO-1:0] = acq_full;
  end

  // eligibility
  // the abort is left out of the pick to keep its fan-out off the path into the credit sums.
  // every register that a dispatch writes is cleared or held by the abort itself.
  always_comb begin
    for (int t = 0; t < N_THR; t++) begin
      credit_ok[t] = !head_queue_valid[t] || queue_ok_slot[head_queue[t]][t];
      acq_ok[t] = !head_acq_valid[t]
          || !(|(acq_full_slot[head_acq_lane[t]][t] & head_acq_tones[t]));
      eligible[t] = (state_q[t] == THR_RUNNING || state_q[t] == THR_WOKEN)
          && fetch_sched_head_i[t].valid && !head_wait[t] && !head_brr[t]
          && !start_now[t] && !exec_kill[t] && credit_ok[t] && acq_ok[t];
      class_woken[t] = eligible[t] && woken_share_q[t];
      class_fresh[t] = class_woken[t] && wake_fresh_q[t];
      class_owed[t] = eligible[t] && owed[t];
      class_spent[t] = eligible[t] && woken_spent_q[t];
      class_fresh_spent[t] = class_spent[t] && wake_fresh_q[t];
      class_below[t] = eligible[t] && below_share[t];
    end
  end

  // pick
  // each class is searched alone and the class flags select one result, so the late spare gate
  // and the two spent classes add no mux level ahead of the searches
  always_comb begin
    spare_open = spare_left_q || !(|class_below);
    pick_fresh = |class_fresh;
    pick_fresh_spent = !pick_fresh && |class_fresh_spent && spare_open;
    pick_woken = !pick_fresh && !pick_fresh_spent && |class_woken;
    pick_spent = !pick_fresh && !pick_fresh_spent && !(|class_woken) && !(|class_owed)
        && |class_spent && spare_open;

    grant_fresh = lowest_first(class_fresh);
    grant_fresh_spent = lowest_first(class_fresh_spent);
    grant_woken = lowest_first(class_woken);
    grant_spent = lowest_first(class_spent);
    if (|class_owed) begin
      rr_mask = class_owed;
    end else if (|class_below) begin
      rr_mask = class_below;
    end else begin
      rr_mask = eligible;
    end
    grant_rr = N_THR'(round_robin(MAX_THREADS'(rr_mask), rr_q));

    pick_rr = !pick_fresh && !pick_fresh_spent && !pick_woken && !pick_spent;
    grant = ({N_THR{pick_fresh}} & grant_fresh) | ({N_THR{pick_fresh_spent}} & grant_fresh_spent)
        | ({N_THR{pick_woken}} & grant_woken) | ({N_THR{pick_spent}} & grant_spent)
        | ({N_THR{pick_rr}} & grant_rr);
  end

  assign grant_thread = index_of(MAX_THREADS'(grant));
  assign dispatch = |eligible;
  assign charge = |(grant & below_share);
  assign spare_take = (pick_fresh_spent || pick_spent) && |class_below;

  // wait and brr
  always_comb begin
    for (int t = 0; t < N_THR; t++) begin
      logic [$clog2(RESULT_SOURCES)-1:0] source;
      source = head_bundle[t].ctl.rs1;
      quiet[t] = fetch_sched_head_i[t].valid && !in_flight[t] && !exec_kill[t] && !start_now[t]
          && !host_seq_abort_i
          && (state_q[t] == THR_RUNNING || state_q[t] == THR_WOKEN || state_q[t] == THR_WAITING);
      wait_head[t] = quiet[t] && head_wait[t];
      wait_ready[t] = pending_q[t] != '0 || fb_sched_event_count_i[t] != '0;
      wait_done[t] = wait_head[t] && wait_ready[t];
      brr_head[t] = quiet[t] && head_brr[t];
      if (N_RO > 1) begin
        brr_ready[t] = acq_clear_next[head_brr_lane[t]][t][head_brr_tone[t]];
      end else begin
        brr_ready[t] = acq_clear_next[0][t][head_brr_tone[t]];
      end
      brr_taken[t] = fb_sched_bit_i[source] == head_bundle[t].ctl.imm[0];
      done_time[t] = head_wait[t] ? fb_sched_event_time_i[t] : fb_sched_bit_time_i[source];
      sleep[t] = (wait_head[t] && !wait_ready[t]) || (brr_head[t] && !brr_ready[t]);
    end
  end

  // any number of threads complete in one cycle
  assign brr_done = brr_head & brr_ready;
  assign done = wait_done | brr_done;

  assign sched_fetch_pop_o = (host_seq_abort_i ? '0 : grant) | done;
  assign sched_fetch_brr_o = brr_done & brr_taken;

  // pending events
  always_comb begin
    for (int t = 0; t < N_THR; t++) begin
      logic [PEND_SUM_W-1:0] sum;
      sum = PEND_SUM_W'(pending_q[t]) + PEND_SUM_W'(fb_sched_event_count_i[t])
          - PEND_SUM_W'(wait_done[t]);
      overflow_next[t] = sum > PEND_SUM_W'(PENDING_MAX);
      pending_next[t] = overflow_next[t] ? PENDING_MAX : PENDING_W'(sum);
    end
  end

  // starts
  assign start_pick = lowest_first(start_req_q);

  always_comb begin
    for (int t = 0; t < N_THR; t++) begin
      start_req_next[t] = (start_req_q[t] && !start_pick[t])
          || (host_sched_run_i && host_thread_cfg_i[t].enable && !start_req_q[t]
              && (state_q[t] == THR_IDLE || state_q[t] == THR_HALTED
                  || state_q[t] == THR_FAULTED));
    end
  end

  // thread states
  // the dispatch enters last. it only turns RUNNING or WOKEN into RUNNING, so the live and
  // woken flags need nothing of the pick but its final gate.
  always_comb begin
    for (int t = 0; t < N_THR; t++) begin
      state_hold[t] = state_q[t];
      state_settled[t] = 1'b1;
      if (start_pick[t]) begin
        state_hold[t] = THR_RUNNING;
      end else if (exec_sched_illegal_i.valid && exec_sched_illegal_i.thread == THREAD_W'(t)) begin
        state_hold[t] = THR_FAULTED;
      end else if (exec_sched_halt_i.valid && exec_sched_halt_i.thread == THREAD_W'(t)) begin
        state_hold[t] = THR_HALTED;
      end else if (done[t]) begin
        if (state_q[t] == THR_WAITING) begin
          state_hold[t] = THR_WOKEN;
        end
      end else if (sleep[t]) begin
        state_hold[t] = THR_WAITING;
      end else begin
        state_settled[t] = 1'b0;
      end
      grant_run[t] = grant[t] && !head_timed_nop[t] && !state_settled[t];
      state_next[t] = grant_run[t] ? THR_RUNNING : state_hold[t];
      thread_live_next[t] = state_hold[t] == THR_RUNNING || state_hold[t] == THR_WOKEN
          || state_hold[t] == THR_WAITING || start_req_next[t];
      woken_next[t] = state_hold[t] == THR_WOKEN && !grant_run[t];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q      <= {N_THR{THR_IDLE}};
      pending_q    <= '0;
      overflow_q   <= '0;
      illegal_q    <= '0;
      start_req_q  <= '0;
      running_q    <= 1'b0;
      wake_fresh_q <= '0;
    end else if (host_seq_abort_i) begin
      state_q      <= {N_THR{THR_IDLE}};
      pending_q    <= '0;
      overflow_q   <= '0;
      illegal_q    <= '0;
      start_req_q  <= '0;
      running_q    <= 1'b0;
      wake_fresh_q <= '0;
    end else begin
      state_q     <= state_next;
      start_req_q <= start_req_next;
      running_q   <= |thread_live_next;
      for (int t = 0; t < N_THR; t++) begin
        pending_q[t] <= start_pick[t] ? '0 : pending_next[t];
        overflow_q[t] <= overflow_next[t] && !start_pick[t];
        illegal_q[t] <= exec_sched_illegal_i.valid && exec_sched_illegal_i.thread == THREAD_W'(t);
        wake_fresh_q[t] <= (wake_fresh_q[t] && !grant[t] && !start_pick[t])
            || (done[t] && state_q[t] == THR_WAITING);
      end
    end
  end

  // woken threads by share left, a cycle ahead of the pick
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      woken_share_q <= '0;
      woken_spent_q <= '0;
    end else if (host_seq_abort_i) begin
      woken_share_q <= '0;
      woken_spent_q <= '0;
    end else begin
      woken_share_q <= woken_next & below_share_next;
      woken_spent_q <= woken_next & ~below_share_next;
    end
  end

  // M loads, the cycle after completion
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mload_valid_q <= '0;
    end else if (host_seq_abort_i) begin
      mload_valid_q <= '0;
    end else begin
      mload_valid_q <= done;
    end
  end

  always_ff @(posedge clk) begin
    for (int t = 0; t < N_THR; t++) begin
      if (done[t]) begin
        mload_time_q[t] <= done_time[t];
      end
    end
  end

  always_comb begin
    for (int t = 0; t < N_THR; t++) begin
      sched_exec_mload_o[t].valid = mload_valid_q[t];
      sched_exec_mload_o[t].time_stamp = mload_time_q[t];
    end
  end

  // share window, with the next cycle's class bits ready before the pick
  assign win_last = win_q == WIN_LAST;

  always_comb begin
    for (int t = 0; t < N_THR; t++) begin
      debt_plain[t]   = debt_q[t] + DEBT_W'(share_q[t]);
      debt_charged[t] = debt_plain[t] - DEBT_W'(WINDOW);
      if (host_seq_abort_i || win_last) begin
        below_share_next[t] = host_thread_cfg_i[t].share != '0;
      end else if (grant[t] && below_share[t]) begin
        below_share_next[t] = charge_q[t] + SHARE_W'(1) < share_q[t];
      end else begin
        below_share_next[t] = below_share[t];
      end
    end
  end

  // spare slots, one used by each spent dispatch that passes over a thread below its share
  always_comb begin
    share_sum = '0;
    for (int t = 0; t < N_THR; t++) begin
      share_sum = share_sum + SUM_W'(host_thread_cfg_i[t].share);
    end
    if (host_seq_abort_i || win_last) begin
      spare_next = (share_sum < SUM_W'(WINDOW)) ? SHARE_W'(SUM_W'(WINDOW) - share_sum) : '0;
    end else begin
      spare_next = spare_q - SHARE_W'(spare_take);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spare_q      <= SHARE_W'(WINDOW);
      spare_left_q <= 1'b1;
    end else begin
      spare_q      <= spare_next;
      spare_left_q <= spare_next != '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      win_q       <= '0;
      share_q     <= '0;
      charge_q    <= '0;
      debt_q      <= '0;
      below_share <= '0;
      owed        <= '0;
      rr_q        <= '0;
    end else begin
      if (host_seq_abort_i || win_last) begin
        win_q <= '0;
        for (int t = 0; t < N_THR; t++) begin
          share_q[t]  <= host_thread_cfg_i[t].share;
          charge_q[t] <= '0;
          debt_q[t]   <= DEBT_W'(host_thread_cfg_i[t].share);
          owed[t]     <= host_thread_cfg_i[t].share != '0;
        end
      end else begin
        win_q <= win_q + WIN_W'(1);
        for (int t = 0; t < N_THR; t++) begin
          if (charge && grant[t]) begin
            charge_q[t] <= charge_q[t] + SHARE_W'(1);
            debt_q[t]   <= debt_charged[t];
            owed[t]     <= !debt_charged[t][DEBT_W-1] && debt_charged[t] != '0;
          end else begin
            debt_q[t] <= debt_plain[t];
            owed[t]   <= !debt_plain[t][DEBT_W-1] && debt_plain[t] != '0;
          end
        end
      end
      below_share <= below_share_next;
      if (dispatch && !host_seq_abort_i) begin
        rr_q <= (grant_thread == THREAD_W'(N_THR - 1)) ? '0 : grant_thread + THREAD_W'(1);
      end
    end
  end

  // dispatch records
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      d1_valid_q <= 1'b0;
      d2_valid_q <= 1'b0;
    end else begin
      d1_valid_q <= dispatch && !host_seq_abort_i;
      d2_valid_q <= d1_valid_q && !host_seq_abort_i;
    end
  end

  always_ff @(posedge clk) begin
    if (dispatch) begin
      d1_thread_q      <= grant_thread;
      d1_queue_valid_q <= head_queue_valid[grant_thread[THR_IDX_W-1:0]];
      d1_queue_q       <= head_queue[grant_index];
      d1_acq_valid_q   <= head_acq_valid[grant_thread[THR_IDX_W-1:0]];
      d1_acq_lane_q    <= head_acq_lane[grant_index];
      d1_acq_tones_q   <= head_acq_tones[grant_index];
    end
    if (d1_valid_q) begin
      d2_thread_q      <= d1_thread_q;
      d2_queue_valid_q <= d1_queue_valid_q;
      d2_queue_q       <= d1_queue_q;
      d2_acq_valid_q   <= d1_acq_valid_q;
      d2_acq_lane_q    <= d1_acq_lane_q;
      d2_acq_tones_q   <= d1_acq_tones_q;
    end
  end

  // registered outputs
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_q      <= '0;
      start_q      <= '0;
      exec_start_q <= '0;
    end else if (host_seq_abort_i) begin
      issue_q      <= '0;
      start_q      <= '0;
      exec_start_q <= '0;
    end else begin
      issue_q.valid <= dispatch;
      if (dispatch) begin
        issue_q.thread     <= grant_thread;
        issue_q.pc         <= fetch_sched_head_i[grant_index].pc;
        issue_q.pred_taken <= fetch_sched_head_i[grant_index].pred_taken;
        issue_q.bundle     <= fetch_sched_head_i[grant_index].bundle;
      end
      start_q.valid <= |start_pick;
      exec_start_q.valid <= |start_pick;
      if (|start_pick) begin
        start_q.thread <= index_of(MAX_THREADS'(start_pick));
        start_q.pc <= host_thread_cfg_i[index_of(MAX_THREADS'(start_pick))].start_pc;
        exec_start_q.thread <= index_of(MAX_THREADS'(start_pick));
      end
    end
  end

  assign sched_fetch_owed_o = owed;
  assign sched_exec_issue_o = issue_q;
  assign sched_fetch_start_o = start_q;
  assign sched_exec_start_o = exec_start_q;
  assign sched_host_state_o = state_q;
  assign sched_host_running_o = running_q;
  assign sched_host_illegal_o = illegal_q;
  assign sched_host_overflow_o = overflow_q;

endmodule
