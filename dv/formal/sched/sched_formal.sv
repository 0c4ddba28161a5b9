module sched_formal
  import tmg_pkg::*;
#(
    parameter int unsigned N_THR  = 2,
    parameter int unsigned N_OUT  = 1,
    parameter int unsigned N_RO   = 1,
    parameter int unsigned WINDOW = 8
) (
    input logic                                                  clk,
    input logic                                                  host_seq_abort_i,
    input logic                                                  host_sched_run_i,
    input thread_cfg_t   [         N_THR-1:0]                    host_thread_cfg_i,
    input win_head_t     [         N_THR-1:0]                    fetch_sched_head_i,
    input redirect_t                                             exec_sched_redirect_i,
    input thread_pulse_t                                         exec_sched_halt_i,
    input thread_pulse_t                                         exec_sched_illegal_i,
    input tq_free_t      [         N_OUT-1:0][   TQ_RELEASE-1:0] lane_sched_free_i,
    input tq_free_t      [          N_RO-1:0][   TQ_RELEASE-1:0] ro_sched_free_i,
    input logic          [         N_THR-1:0][EVENT_COUNT_W-1:0] fb_sched_event_count_i,
    input logic          [         N_THR-1:0][       TIME_W-1:0] fb_sched_event_time_i,
    input tq_free_t      [RESULT_SOURCES-1:0]                    fb_sched_result_i,
    input ro_drop_t      [  MAX_RO_LANES-1:0]                    fb_sched_drop_i,
    input logic          [RESULT_SOURCES-1:0]                    fb_sched_bit_i,
    input logic          [RESULT_SOURCES-1:0][       TIME_W-1:0] fb_sched_bit_time_i
);

  logic                      rst_n;
  logic                      started_q = 1'b0;

  logic          [N_THR-1:0] sched_fetch_pop;
  redirect_t                 sched_fetch_start;
  logic          [N_THR-1:0] sched_fetch_brr;
  logic          [N_THR-1:0] sched_fetch_owed;
  issue_t                    sched_exec_issue;
  mload_t        [N_THR-1:0] sched_exec_mload;
  thread_pulse_t             sched_exec_start;
  thread_state_e [N_THR-1:0] sched_host_state;
  logic                      sched_host_running;
  logic          [N_THR-1:0] sched_host_illegal;
  logic          [N_THR-1:0] sched_host_overflow;
  logic          [      7:0] share_sum;
  logic                      share_wide;

  // reset in the first cycle only
  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  assign rst_n = started_q;

  // host keeps the share table within the window
  always_comb begin
    share_sum  = '0;
    share_wide = 1'b0;
    for (int t = 0; t < N_THR; t++) begin
      share_sum  = share_sum + 8'(host_thread_cfg_i[t].share);
      share_wide = share_wide || host_thread_cfg_i[t].share > SHARE_W'(WINDOW);
    end
  end

  always_comb begin
    assume (!share_wide && share_sum <= 8'(WINDOW));
  end

  tmg_sched #(
      .N_THR     (N_THR),
      .N_OUT     (N_OUT),
      .N_RO      (N_RO),
      .IMEM_DEPTH(1024),
      .WINDOW    (WINDOW)
  ) u_sched (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .host_seq_abort_i      (host_seq_abort_i),
      .host_sched_run_i      (host_sched_run_i),
      .host_thread_cfg_i     (host_thread_cfg_i),
      .fetch_sched_head_i    (fetch_sched_head_i),
      .sched_fetch_pop_o     (sched_fetch_pop),
      .sched_fetch_start_o   (sched_fetch_start),
      .sched_fetch_brr_o     (sched_fetch_brr),
      .sched_fetch_owed_o    (sched_fetch_owed),
      .sched_exec_issue_o    (sched_exec_issue),
      .sched_exec_mload_o    (sched_exec_mload),
      .sched_exec_start_o    (sched_exec_start),
      .exec_sched_redirect_i (exec_sched_redirect_i),
      .exec_sched_halt_i     (exec_sched_halt_i),
      .exec_sched_illegal_i  (exec_sched_illegal_i),
      .lane_sched_free_i     (lane_sched_free_i),
      .ro_sched_free_i       (ro_sched_free_i),
      .fb_sched_event_count_i(fb_sched_event_count_i),
      .fb_sched_event_time_i (fb_sched_event_time_i),
      .fb_sched_result_i     (fb_sched_result_i),
      .fb_sched_drop_i       (fb_sched_drop_i),
      .fb_sched_bit_i        (fb_sched_bit_i),
      .fb_sched_bit_time_i   (fb_sched_bit_time_i),
      .sched_host_state_o    (sched_host_state),
      .sched_host_running_o  (sched_host_running),
      .sched_host_illegal_o  (sched_host_illegal),
      .sched_host_overflow_o (sched_host_overflow)
  );

endmodule
