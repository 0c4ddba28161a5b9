module tmg_exec_chk
  import tmg_pkg::*;
#(
    parameter int unsigned N_OUT = 8,
    parameter int unsigned N_RO  = 2
) (
    input logic clk,
    input logic rst_n,
    input logic host_seq_abort_i,

    input logic                sched_exec_issue_valid,
    input logic [THREAD_W-1:0] sched_exec_issue_thread,
    input logic                x1_kill,
    input logic                x1_illegal,

    input redirect_t                  exec_redirect_o,
    input thread_pulse_t              exec_sched_halt_o,
    input thread_pulse_t              exec_sched_illegal_o,
    input tq_entry_t                  exec_tq_entry_o,
    input logic          [ N_OUT-1:0] exec_lane_insert_o,
    input logic          [  N_RO-1:0] exec_ro_insert_o,
    input thread_time_t               exec_fb_timer_o,
    input logic          [TIME_W-1:0] timebase_q1
);

  logic insert_any;
  logic effect_any;
  logic flag_any;
  logic output_any;
  logic x1_flagged_thread;

  assign insert_any = |{exec_lane_insert_o, exec_ro_insert_o};
  assign effect_any = insert_any || exec_fb_timer_o.valid || exec_redirect_o.valid ||
                      exec_sched_halt_o.valid;
  assign flag_any = exec_redirect_o.valid || exec_sched_halt_o.valid || exec_sched_illegal_o.valid;
  assign output_any = effect_any || exec_sched_illegal_o.valid;

  // thread of the X1 bundle was flagged by the older bundle now in X2
  assign x1_flagged_thread = sched_exec_issue_valid && flag_any &&
                             ((exec_redirect_o.valid &&
                               (exec_redirect_o.thread == sched_exec_issue_thread)) ||
                              (exec_sched_halt_o.valid &&
                               (exec_sched_halt_o.thread == sched_exec_issue_thread)) ||
                              (exec_sched_illegal_o.valid &&
                               (exec_sched_illegal_o.thread == sched_exec_issue_thread)));

  // one insert per cycle
  a_one_insert :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {exec_lane_insert_o, exec_ro_insert_o}
  ));

  a_one_flag :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {exec_redirect_o.valid, exec_sched_halt_o.valid, exec_sched_illegal_o.valid}
  ));

  // illegal bundle has no other effect
  a_illegal_alone :
  assert property (@(posedge clk) disable iff (!rst_n) exec_sched_illegal_o.valid |-> !effect_any);

  a_illegal_flagged :
  assert property (@(posedge clk) disable iff (!rst_n)
      (sched_exec_issue_valid && !x1_kill && x1_illegal) |=> exec_sched_illegal_o.valid && !effect_any);

  // killed bundles leave nothing
  a_killed_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      (sched_exec_issue_valid && x1_kill) |=> !output_any);

  a_flagged_thread_killed :
  assert property (@(posedge clk) disable iff (!rst_n) x1_flagged_thread |=> !output_any);

  a_abort_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) host_seq_abort_i |=> !output_any);

  a_output_from_issue :
  assert property (@(posedge clk) disable iff (!rst_n) output_any |-> $past(
      sched_exec_issue_valid
  ) && (exec_redirect_o.thread == $past(
      sched_exec_issue_thread
  )));

  // known outputs
  a_valids_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        exec_lane_insert_o,
        exec_ro_insert_o,
        exec_fb_timer_o.valid,
        exec_redirect_o.valid,
        exec_sched_halt_o.valid,
        exec_sched_illegal_o.valid
      }
  ));

  a_entry_known :
  assert property (@(posedge clk) disable iff (!rst_n) insert_any |-> !$isunknown(exec_tq_entry_o));

  a_timer_known :
  assert property (@(posedge clk) disable iff (!rst_n) exec_fb_timer_o.valid |-> !$isunknown(
      exec_fb_timer_o
  ));

  a_redirect_known :
  assert property (@(posedge clk) disable iff (!rst_n) exec_redirect_o.valid |-> !$isunknown(
      exec_redirect_o
  ));

  a_flag_thread_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      (exec_sched_halt_o.valid || exec_sched_illegal_o.valid) |->
      !$isunknown(
      {exec_sched_halt_o.thread, exec_sched_illegal_o.thread}
  ));

  // a timed operation naming a time the timebase has already reached at its dispatch
  c_time_now :
  cover property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && insert_any && exec_tq_entry_o.time_stamp <= $past(
      timebase_q1
  ));

endmodule

bind tmg_exec tmg_exec_chk #(
    .N_OUT(N_OUT),
    .N_RO (N_RO)
) u_exec_chk (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .host_seq_abort_i       (host_seq_abort_i),
    .sched_exec_issue_valid (sched_exec_issue_i.valid),
    .sched_exec_issue_thread(sched_exec_issue_i.thread),
    .x1_kill                (x1_kill),
    .x1_illegal             (x1_illegal),
    .exec_redirect_o        (exec_redirect_o),
    .exec_sched_halt_o      (exec_sched_halt_o),
    .exec_sched_illegal_o   (exec_sched_illegal_o),
    .exec_tq_entry_o        (exec_tq_entry_o),
    .exec_lane_insert_o     (exec_lane_insert_o),
    .exec_ro_insert_o       (exec_ro_insert_o),
    .exec_fb_timer_o        (exec_fb_timer_o),
    .timebase_q1            (timebase_q1)
);
