module tmg_sched_acq
  import tmg_pkg::*;
#(
    parameter int unsigned N_THR = 8
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic                                 host_seq_abort_i,
    input  logic          [N_THR-1:0][TONES-1:0] sched_acq_take_i,
    input  ro_drop_t                             sched_acq_undo_d1_i,
    input  ro_drop_t                             sched_acq_undo_d2_i,
    input  thread_pulse_t                        sched_acq_clear_i,
    input  tq_free_t      [TONES-1:0]            fb_acq_result_i,
    input  ro_drop_t                             fb_acq_drop_i,
    output logic          [N_THR-1:0][TONES-1:0] acq_sched_full_o,
    output logic          [N_THR-1:0][TONES-1:0] acq_sched_clear_next_o
);

  localparam logic [OUTSTANDING_W-1:0] OUT_MAX = '1;
  localparam int unsigned STEP_W = OUTSTANDING_W + 2;

  logic [N_THR-1:0][TONES-1:0][OUTSTANDING_W-1:0] count_q;
  logic [N_THR-1:0][TONES-1:0][OUTSTANDING_W-1:0] count_next;
  logic [N_THR-1:0][TONES-1:0][STEP_W-1:0] count_done;
  logic [N_THR-1:0][TONES-1:0][STEP_W-1:0] count_down;
  logic [N_THR-1:0][TONES-1:0] count_inc;

  function automatic logic hit(input ro_drop_t event_in, input logic [THREAD_W-1:0] thread,
                               input logic [TONE_W-1:0] tone);
    return event_in.valid && event_in.thread == thread && event_in.tones[tone];
  endfunction

  // results, drops and undone dispatches subtract, a result of an old run clamps at zero
  always_comb begin
    for (int t = 0; t < N_THR; t++) begin
      for (int k = 0; k < TONES; k++) begin
        count_inc[t][k] = sched_acq_take_i[t][k];
        count_done[t][k] = STEP_W'(fb_acq_result_i[k].valid && fb_acq_result_i[k].thread == THREAD_W'(t))
            + STEP_W'(hit(fb_acq_drop_i, THREAD_W'(t), TONE_W'(k)));
        count_down[t][k] = count_done[t][k] +
            STEP_W'(hit(sched_acq_undo_d1_i, THREAD_W'(t), TONE_W'(k))) +
            STEP_W'(hit(sched_acq_undo_d2_i, THREAD_W'(t), TONE_W'(k)));
        if (sched_acq_clear_i.valid && sched_acq_clear_i.thread == THREAD_W'(t)) begin
          count_next[t][k] = '0;
        end else if (STEP_W'(count_q[t][k]) + STEP_W'(count_inc[t][k]) <= count_down[t][k]) begin
          count_next[t][k] = '0;
        end else begin
          count_next[t][k] = count_q[t][k] + OUTSTANDING_W'(count_inc[t][k])
              - OUTSTANDING_W'(count_down[t][k]);
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
    end else if (host_seq_abort_i) begin
      count_q <= '0;
    end else begin
      count_q <= count_next;
    end
  end

  // the clear flag leaves out this cycle's take and undone dispatches, to keep the pick and the
  // exec kills off the brr completion path. only a quiet brr head reads it, and its thread is
  // never granted and has nothing in flight.
  always_comb begin
    for (int t = 0; t < N_THR; t++) begin
      for (int k = 0; k < TONES; k++) begin
        acq_sched_full_o[t][k] = count_q[t][k] == OUT_MAX;
        acq_sched_clear_next_o[t][k] = (sched_acq_clear_i.valid
            && sched_acq_clear_i.thread == THREAD_W'(t))
            || STEP_W'(count_q[t][k]) <= count_done[t][k];
      end
    end
  end

endmodule
