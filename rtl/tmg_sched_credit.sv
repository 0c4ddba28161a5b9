module tmg_sched_credit
  import tmg_pkg::*;
#(
    parameter int unsigned N_THR = 8
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           host_seq_abort_i,
    input  logic          [     N_THR-1:0] sched_credit_take_i,
    input  tq_free_t      [TQ_RELEASE-1:0] queue_credit_free_i,
    input  thread_pulse_t                  sched_credit_undo_d1_i,
    input  thread_pulse_t                  sched_credit_undo_d2_i,
    output logic          [     N_THR-1:0] credit_sched_ok_o
);

  localparam int unsigned COUNT_W = $clog2(TQ_DEPTH + 1);
  localparam int unsigned SHARED = TQ_DEPTH - TQ_RESERVED * N_THR;

  logic [  N_THR-1:0][COUNT_W-1:0] used_q;
  logic [  N_THR-1:0][COUNT_W-1:0] used_base;
  logic [  N_THR-1:0][COUNT_W-1:0] used_next;
  logic [  N_THR-1:0][COUNT_W-1:0] over_base;
  logic [  N_THR-1:0]              take_shared;
  logic [  N_THR-1:0]              take_hit;
  logic [COUNT_W-1:0]              shared_q;
  logic [COUNT_W-1:0]              shared_base;
  logic [COUNT_W-1:0]              shared_next;

  // per-thread entries, in flight included
  always_comb begin
    for (int t = 0; t < N_THR; t++) begin
      used_base[t] = used_q[t];
      for (int i = 0; i < TQ_RELEASE; i++) begin
        if (queue_credit_free_i[i].valid && queue_credit_free_i[i].thread == THREAD_W'(t)) begin
          used_base[t] = used_base[t] - COUNT_W'(1);
        end
      end
      if (sched_credit_undo_d1_i.valid && sched_credit_undo_d1_i.thread == THREAD_W'(t)) begin
        used_base[t] = used_base[t] - COUNT_W'(1);
      end
      if (sched_credit_undo_d2_i.valid && sched_credit_undo_d2_i.thread == THREAD_W'(t)) begin
        used_base[t] = used_base[t] - COUNT_W'(1);
      end
      take_hit[t]  = sched_credit_take_i[t];
      used_next[t] = used_base[t] + COUNT_W'(take_hit[t]);
    end
  end

  // shared part in use
  // the take arrives late from the pick, so it only adds one when its thread is already
  // at or past its reserve, on top of a sum that does not wait for it
  always_comb begin
    shared_base = '0;
    for (int t = 0; t < N_THR; t++) begin
      over_base[t] = (used_base[t] > COUNT_W'(TQ_RESERVED)) ?
          used_base[t] - COUNT_W'(TQ_RESERVED) : '0;
      take_shared[t] = used_base[t] >= COUNT_W'(TQ_RESERVED);
      shared_base = shared_base + over_base[t];
    end
    shared_next = shared_base + COUNT_W'(|(take_hit & take_shared));
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      used_q   <= '0;
      shared_q <= '0;
    end else if (host_seq_abort_i) begin
      used_q   <= '0;
      shared_q <= '0;
    end else begin
      used_q   <= used_next;
      shared_q <= shared_next;
    end
  end

  always_comb begin
    for (int t = 0; t < N_THR; t++) begin
      credit_sched_ok_o[t] = (used_q[t] < COUNT_W'(TQ_RESERVED)) || (shared_q < COUNT_W'(SHARED));
    end
  end

endmodule
