// assertions sample the reset that the flops use asynchronously
/* verilator lint_off SYNCASYNCNET */
module tmg_sched_chk
  import tmg_pkg::*;
#(
    parameter int unsigned N_THR  = 8,
    parameter int unsigned N_OUT  = 8,
    parameter int unsigned N_RO   = 2,
    parameter int unsigned WINDOW = WINDOW_CYCLES
) (
    input logic                                                          clk,
    input logic                                                          rst_n,
    input logic                                                          host_seq_abort_i,
    input logic                                                          win_last,
    input logic          [         N_THR-1:0]                            eligible,
    input logic          [         N_THR-1:0]                            grant,
    input logic          [         N_THR-1:0]                            class_fresh,
    input logic          [         N_THR-1:0]                            class_owed,
    input logic          [         N_THR-1:0]                            class_below,
    input thread_state_e [         N_THR-1:0]                            state_q,
    input logic          [         N_THR-1:0]                            woken_share_q,
    input logic          [         N_THR-1:0]                            woken_spent_q,
    input logic          [         N_THR-1:0]                            wake_fresh_q,
    input logic          [       SHARE_W-1:0]                            spare_q,
    input logic                                                          spare_left_q,
    input logic                                                          dispatch,
    input logic                                                          charge,
    input logic          [         N_THR-1:0][              SHARE_W-1:0] charge_q,
    input logic          [         N_THR-1:0][              SHARE_W-1:0] share_q,
    input logic          [         N_THR-1:0][$clog2(WINDOW*WINDOW)+1:0] debt_q,
    input logic          [$clog2(WINDOW)-1:0]                            win_q,
    input logic          [         N_THR-1:0]                            below_share,
    input logic          [         N_THR-1:0]                            owed,
    input logic          [         N_THR-1:0]                            sched_fetch_owed_o,
    input logic          [         N_THR-1:0][            PENDING_W-1:0] pending_q,
    input logic          [         N_THR-1:0][        EVENT_COUNT_W-1:0] fb_sched_event_count_i,
    input logic          [         N_THR-1:0]                            wait_done,
    input logic          [         N_THR-1:0]                            done,
    input mload_t        [         N_THR-1:0]                            sched_exec_mload_o,
    input logic          [         N_THR-1:0]                            start_pick,
    input logic          [         N_THR-1:0]                            exec_kill,
    input logic          [         N_THR-1:0]                            sched_host_overflow_o,
    input logic          [         N_THR-1:0]                            sched_host_illegal_o,
    input logic          [         N_THR-1:0]                            sched_fetch_pop_o,
    /* verilator lint_off UNUSEDSIGNAL */
    input issue_t                                                        sched_exec_issue_o,
    /* verilator lint_on UNUSEDSIGNAL */
    input thread_pulse_t                                                 exec_sched_illegal_i,
    input tq_free_t      [    N_OUT+N_RO-1:0][           TQ_RELEASE-1:0] queue_free,
    input logic          [         N_THR-1:0]                            head_queue_valid,
    input logic          [         N_THR-1:0][ $clog2(N_OUT+N_RO+1)-1:0] head_queue,
    input logic          [      THREAD_W-1:0]                            grant_thread
);

  localparam int unsigned N_QUEUES = N_OUT + N_RO;
  localparam int unsigned QUEUE_W = $clog2(N_QUEUES + 1);
  localparam int unsigned COUNT_W = $clog2(TQ_DEPTH + 1) + 1;
  localparam int unsigned SHARED = TQ_DEPTH - TQ_RESERVED * N_THR;
  localparam int unsigned PEND_SUM_W = EVENT_COUNT_W + 2;

  // eligible through the whole window
  logic [N_THR-1:0] steady_q;
  logic [N_THR-1:0] share_met;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      steady_q <= '0;
    end else if (host_seq_abort_i || win_last) begin
      steady_q <= '1;
    end else begin
      steady_q <= steady_q & eligible;
    end
  end

  always_comb begin
    for (int t = 0; t < N_THR; t++) begin
      share_met[t] = !(win_last && !host_seq_abort_i && steady_q[t] && eligible[t])
          || (SHARE_W + 1)'(charge_q[t]) + (SHARE_W + 1)'(charge && grant[t])
             >= (SHARE_W + 1)'(share_q[t]);
    end
  end

  // pending count model
  logic [N_THR-1:0][PENDING_W-1:0] model_pending_q;
  logic [N_THR-1:0]                model_lost_q;
  logic [N_THR-1:0]                model_valid_q;
  logic [N_THR-1:0]                pending_match;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_pending_q <= '0;
      model_lost_q    <= '0;
      model_valid_q   <= '0;
    end else begin
      for (int t = 0; t < N_THR; t++) begin
        logic [PEND_SUM_W-1:0] sum;
        sum = PEND_SUM_W'(pending_q[t]) + PEND_SUM_W'(fb_sched_event_count_i[t]);
        sum = sum - PEND_SUM_W'(wait_done[t]);
        model_pending_q[t] <= (sum > PEND_SUM_W'(2 ** PENDING_W - 1)) ? '1 : PENDING_W'(sum);
        model_lost_q[t] <= sum > PEND_SUM_W'(2 ** PENDING_W - 1);
        model_valid_q[t] <= !host_seq_abort_i && !start_pick[t];
      end
    end
  end

  always_comb begin
    for (int t = 0; t < N_THR; t++) begin
      pending_match[t] = !model_valid_q[t]
          || (pending_q[t] == model_pending_q[t] && sched_host_overflow_o[t] == model_lost_q[t]);
    end
  end

  // dispatch class order, from the thread states and not the scheduler's class vectors
  logic [N_THR-1:0] woken_ref;
  logic [N_THR-1:0] fresh_ref;
  logic [N_THR-1:0] spent_ref;
  logic [N_THR-1:0] fresh_spent_ref;
  logic [N_THR-1:0] spent_pool;
  logic [N_THR-1:0] woken_match;
  logic             spare_ok;
  logic             spent_grant;
  logic             spent_order;

  always_comb begin
    for (int t = 0; t < N_THR; t++) begin
      woken_ref[t] = eligible[t] && state_q[t] == THR_WOKEN && below_share[t];
      spent_ref[t] = eligible[t] && state_q[t] == THR_WOKEN && !below_share[t];
      woken_match[t] = woken_share_q[t] == (state_q[t] == THR_WOKEN && below_share[t])
          && woken_spent_q[t] == (state_q[t] == THR_WOKEN && !below_share[t]);
    end
    fresh_ref = woken_ref & wake_fresh_q;
    fresh_spent_ref = spent_ref & wake_fresh_q;
    spent_pool = (fresh_spent_ref != '0) ? fresh_spent_ref : spent_ref;
    spare_ok = spare_left_q || class_below == '0;
    spent_grant = |(grant & spent_ref);
    // a spent grant comes from class 2 while a fresh spent thread is eligible, otherwise from
    // class 5, lowest first, uncharged and within the spare slots. with a slot open, no class
    // between them and the spent thread may win.
    spent_order = spent_grant ?
        (grant & spent_pool) != '0 && (spent_pool & (grant - N_THR'(1))) == '0 && !charge
            && spare_ok && fresh_ref == '0
            && (fresh_spent_ref != '0 || (woken_ref == '0 && class_owed == '0)) :
        (!spare_ok || ((fresh_spent_ref == '0 || (grant & fresh_ref) != '0)
            && (spent_ref == '0 || (grant & (woken_ref | class_owed)) != '0)));
  end

  // window bookkeeping, also closing the induction
  logic [N_THR-1:0] debt_match;
  logic [N_THR-1:0] charge_bound;
  logic [N_THR-1:0] steady_busy;
  logic             shares_fit;
  logic             spare_bound;
  int               charge_sum;
  int               share_sum;

  always_comb begin
    charge_sum = 0;
    share_sum  = 0;
    for (int t = 0; t < N_THR; t++) begin
      charge_sum = charge_sum + int'(charge_q[t]);
      share_sum  = share_sum + int'(share_q[t]);
    end
    shares_fit  = share_sum <= int'(WINDOW) && charge_sum <= int'(win_q);
    spare_bound = int'(spare_q) <= int'(WINDOW) - share_sum && spare_left_q == (spare_q != '0);
    for (int t = 0; t < N_THR; t++) begin
      debt_match[t] = int'(debt_q[t]) == ((int'(share_q[t]) * (int'(win_q) + 1)
          - int'(WINDOW) * int'(charge_q[t])) & (2 ** $bits(debt_q[t]) - 1));
      charge_bound[t] = charge_q[t] <= share_q[t] && below_share[t] == (charge_q[t] < share_q[t])
          && owed[t] == (int'(charge_q[t]) * int'(WINDOW) < int'(share_q[t]) * (int'(win_q) + 1))
          && sched_fetch_owed_o[t] == owed[t];
      // a thread eligible and below its share all along leaves no slot uncharged, except those
      // that the spent classes take from the spare slots
      steady_busy[t] = !steady_q[t] || charge_q[t] >= share_q[t]
          || charge_sum + int'(WINDOW) - share_sum - int'(spare_q) == int'(win_q);
    end
  end

  assert property (@(posedge clk) !rst_n || &debt_match);
  assert property (@(posedge clk) !rst_n || &charge_bound);
  assert property (@(posedge clk) !rst_n || shares_fit);
  assert property (@(posedge clk) !rst_n || &steady_busy);
  assert property (@(posedge clk) !rst_n || spare_bound);
  assert property (@(posedge clk) !rst_n || &woken_match);

  // proof properties, one expression each
  assert property (@(posedge clk) !rst_n || &share_met);
  assert property (@(posedge clk) !rst_n || &pending_match);
  assert property (@(posedge clk) !rst_n || spent_order);

`ifndef TMG_FORMAL
  // queue credit model
  localparam int unsigned THR_IDX_W = (N_THR > 1) ? $clog2(N_THR) : 1;

  logic [ N_QUEUES-1:0][  N_THR-1:0][COUNT_W-1:0] used_q;
  logic [ N_QUEUES-1:0][COUNT_W-1:0]              total;
  logic [ N_QUEUES-1:0][COUNT_W-1:0]              shared;
  logic [ N_QUEUES-1:0]                           free_counted;
  logic                                           d1_valid_q;
  logic [ THREAD_W-1:0]                           d1_thread_q;
  logic                                           d1_queue_valid_q;
  logic [  QUEUE_W-1:0]                           d1_queue_q;
  logic                                           d2_valid_q;
  logic [ THREAD_W-1:0]                           d2_thread_q;
  logic                                           d2_queue_valid_q;
  logic [  QUEUE_W-1:0]                           d2_queue_q;
  logic                                           take_valid;
  logic [  QUEUE_W-1:0]                           take_queue;
  logic [THR_IDX_W-1:0]                           grant_index;

  assign grant_index = grant_thread[THR_IDX_W-1:0];
  assign take_valid  = dispatch && head_queue_valid[grant_index];
  assign take_queue  = head_queue[grant_index];

  always_comb begin
    for (int q = 0; q < N_QUEUES; q++) begin
      total[q]  = '0;
      shared[q] = '0;
      for (int t = 0; t < N_THR; t++) begin
        total[q] = total[q] + used_q[q][t];
        if (used_q[q][t] > COUNT_W'(TQ_RESERVED)) begin
          shared[q] = shared[q] + used_q[q][t] - COUNT_W'(TQ_RESERVED);
        end
      end
    end
  end

  // frees against the entries counted
  always_comb begin
    for (int q = 0; q < N_QUEUES; q++) begin
      free_counted[q] = 1'b1;
      for (int t = 0; t < N_THR; t++) begin
        logic [COUNT_W-1:0] freed;
        freed = '0;
        for (int i = 0; i < TQ_RELEASE; i++) begin
          if (queue_free[q][i].valid && queue_free[q][i].thread == THREAD_W'(t)) begin
            freed = freed + COUNT_W'(1);
          end
        end
        if (freed > used_q[q][t]) free_counted[q] = 1'b0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      used_q     <= '0;
      d1_valid_q <= 1'b0;
      d2_valid_q <= 1'b0;
    end else if (host_seq_abort_i) begin
      used_q     <= '0;
      d1_valid_q <= 1'b0;
      d2_valid_q <= 1'b0;
    end else begin
      d1_valid_q       <= dispatch;
      d1_thread_q      <= grant_thread;
      d1_queue_valid_q <= take_valid;
      d1_queue_q       <= take_queue;
      d2_valid_q       <= d1_valid_q;
      d2_thread_q      <= d1_thread_q;
      d2_queue_valid_q <= d1_queue_valid_q;
      d2_queue_q       <= d1_queue_q;
      for (int q = 0; q < N_QUEUES; q++) begin
        for (int t = 0; t < N_THR; t++) begin
          logic [COUNT_W-1:0] next;
          next = used_q[q][t];
          if (take_valid && take_queue == QUEUE_W'(q) && grant_thread == THREAD_W'(t)) begin
            next = next + COUNT_W'(1);
          end
          for (int i = 0; i < TQ_RELEASE; i++) begin
            if (queue_free[q][i].valid && queue_free[q][i].thread == THREAD_W'(t)) begin
              next = next - COUNT_W'(1);
            end
          end
          if (d1_valid_q && d1_queue_valid_q && d1_queue_q == QUEUE_W'(q)
              && d1_thread_q == THREAD_W'(t) && exec_kill[t]) begin
            next = next - COUNT_W'(1);
          end
          if (d2_valid_q && d2_queue_valid_q && d2_queue_q == QUEUE_W'(q)
              && d2_thread_q == THREAD_W'(t) && exec_sched_illegal_i.valid
              && exec_sched_illegal_i.thread == THREAD_W'(t)) begin
            next = next - COUNT_W'(1);
          end
          used_q[q][t] <= next;
        end
      end
    end
  end

  for (genvar q = 0; q < N_QUEUES; q++) begin : g_queue
    a_queue_bound :
    assert property (@(posedge clk) disable iff (!rst_n) total[q] <= COUNT_W'(TQ_DEPTH));
    a_free_counted :
    assert property (@(posedge clk) disable iff (!rst_n) free_counted[q]);
    a_take_has_room :
    assert property (@(posedge clk) disable iff (!rst_n || host_seq_abort_i)
        take_valid && take_queue == QUEUE_W'(q) |->
        used_q[q][grant_index] < COUNT_W'(TQ_RESERVED) || shared[q] < COUNT_W'(SHARED));
  end

  // dispatch and completion rules
  a_grant_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(grant));
  a_grant_eligible :
  assert property (@(posedge clk) disable iff (!rst_n) (grant & ~eligible) == '0);
  a_work_conserving :
  assert property (@(posedge clk) disable iff (!rst_n) |eligible |-> dispatch);
  a_pop_once :
  assert property (@(posedge clk) disable iff (!rst_n) (grant & done) == '0);
  a_fresh_first :
  assert property (@(posedge clk) disable iff (!rst_n) |class_fresh |-> (grant & class_fresh) != '0);

  // woken threads that have used their share
  a_spent_fresh_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      spent_grant && fresh_spent_ref != '0 |-> (grant & fresh_spent_ref) != '0);
  a_spent_after_fresh :
  assert property (@(posedge clk) disable iff (!rst_n) spent_grant |-> fresh_ref == '0);
  a_spent_after_owed :
  assert property (@(posedge clk) disable iff (!rst_n)
      spent_grant && fresh_spent_ref == '0 |-> class_owed == '0 && woken_ref == '0);
  a_spent_lowest :
  assert property (@(posedge clk) disable iff (!rst_n)
      spent_grant |-> (spent_pool & (grant - N_THR'(1))) == '0);
  a_spent_free :
  assert property (@(posedge clk) disable iff (!rst_n) spent_grant |-> !charge);
  a_spent_spare :
  assert property (@(posedge clk) disable iff (!rst_n) spent_grant |-> spare_ok);
  a_fresh_spent_before_woken :
  assert property (@(posedge clk) disable iff (!rst_n)
      spare_ok && fresh_spent_ref != '0 |-> (grant & (fresh_ref | fresh_spent_ref)) != '0);
  a_spent_before_rest :
  assert property (@(posedge clk) disable iff (!rst_n)
      spare_ok && spent_ref != '0 |-> (grant & (woken_ref | class_owed | spent_ref)) != '0);
  a_spare_bound :
  assert property (@(posedge clk) disable iff (!rst_n) spare_bound);
  a_woken_split :
  assert property (@(posedge clk) disable iff (!rst_n) &woken_match);

  for (genvar t = 0; t < N_THR; t++) begin : g_thread
    a_pop_is_grant_or_done :
    assert property (@(posedge clk) disable iff (!rst_n)
        sched_fetch_pop_o[t] |-> grant[t] || done[t]);
    a_done_quiet :
    assert property (@(posedge clk) disable iff (!rst_n)
        done[t] |-> !exec_kill[t] && !(sched_exec_issue_o.valid
            && sched_exec_issue_o.thread == THREAD_W'(t)) && !(d2_valid_q && d2_thread_q == THREAD_W'(t)));
    a_illegal_pulse :
    assert property (@(posedge clk) disable iff (!rst_n)
        sched_host_illegal_o[t] |=> !sched_host_illegal_o[t]);
    a_mload_next :
    assert property (@(posedge clk) disable iff (!rst_n || host_seq_abort_i)
        !host_seq_abort_i && done[t] |=> sched_exec_mload_o[t].valid);
    a_wait_has_event :
    assert property (@(posedge clk) disable iff (!rst_n)
        wait_done[t] |-> pending_q[t] != '0 || fb_sched_event_count_i[t] != '0);
    a_share_met :
    assert property (@(posedge clk) disable iff (!rst_n)
        win_last && !host_seq_abort_i && steady_q[t] && eligible[t] |->
        (SHARE_W + 1)'(charge_q[t]) + (SHARE_W + 1)'(charge && grant[t])
            >= (SHARE_W + 1)'(share_q[t]));
    a_pending_kept :
    assert property (@(posedge clk) disable iff (!rst_n)
        model_valid_q[t] |-> pending_q[t] == model_pending_q[t]
            && sched_host_overflow_o[t] == model_lost_q[t]);
  end
`endif

  // cover points
  logic [N_THR-1:0] event_at_full;
  logic [N_THR-1:0] event_in;

  always_comb begin
    for (int unsigned t = 0; t < N_THR; t++) begin
      event_in[t] = fb_sched_event_count_i[t] != '0;
      event_at_full[t] = event_in[t] && pending_q[t] == '1;
    end
  end

  c_event_at_15 :
  cover property (@(posedge clk) disable iff (!rst_n) |event_at_full);

  c_every_thread_woken :
  cover property (@(posedge clk) disable iff (!rst_n) &event_in);

endmodule
/* verilator lint_on SYNCASYNCNET */

bind tmg_sched tmg_sched_chk #(
    .N_THR (N_THR),
    .N_OUT (N_OUT),
    .N_RO  (N_RO),
    .WINDOW(WINDOW)
) u_tmg_sched_chk (.*);
