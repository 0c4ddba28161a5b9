module tmg_lane_chk
  import tmg_pkg::*;
#(
    localparam int unsigned ACTIVE_DEPTH = 8
) (
    input logic                                       clk,
    input logic                                       rst_n,
    input logic                                       host_seq_abort_i,
    input logic         [      TIME_W-1:0]            host_timebase_i,
    input logic         [      TIME_W-1:0]            lane_timebase_q,
    input tq_release_t  [  TQ_RELEASE-1:0]            tq_frame_release,
    input tq_free_t     [  TQ_RELEASE-1:0]            lane_sched_free_o,
    input fault_clear_t                               host_lane_fault_clear_i,
    input logic                                       frame_late,
    input logic                                       collision_at_port,
    input logic                                       late_q,
    input logic                                       collision_q,
    input logic                                       muted_q,
    input logic         [ACTIVE_DEPTH-1:0][SLOTS-1:0] active_q,
    input slot_word_t   [       SLOTS-1:0]            frame_word,
    input logic         [  DAC_WORD_W-1:0]            lane_dac_data_o
);

  localparam int unsigned PORT_STAGE = ACTIVE_DEPTH - 1;

  // own timebase copy equals timebase_o, loads included
  assert property (@(posedge clk) disable iff (!rst_n) lane_timebase_q == host_timebase_i);

  // one credit back for every released entry that the abort did not clear
  for (genvar k = 0; k < TQ_RELEASE; k++) begin : g_free
    assert property (@(posedge clk) disable iff (!rst_n) lane_sched_free_o[k].valid == $past(
        tq_frame_release[k].valid && !host_seq_abort_i
    ) && (!lane_sched_free_o[k].valid || lane_sched_free_o[k].thread == $past(
        tq_frame_release[k].entry.thread
    )));
  end

  // sticky faults, set by the frame unit and cleared by the host
  assert property (@(posedge clk) disable iff (!rst_n) frame_late |=> late_q);

  assert property (@(posedge clk) disable iff (!rst_n) collision_at_port |=> collision_q);

  assert property (@(posedge clk) disable iff (!rst_n)
      late_q && !host_lane_fault_clear_i.late |=> late_q);

  assert property (@(posedge clk) disable iff (!rst_n)
      collision_q && !host_lane_fault_clear_i.collision |=> collision_q);

  // muted while a fault is set, silent while muted
  assert property (@(posedge clk) disable iff (!rst_n) late_q || collision_q |-> muted_q);

  assert property (@(posedge clk) disable iff (!rst_n) muted_q |-> lane_dac_data_o == '0);

  // unmute only on a word in which both slots are idle
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && $fell(
      muted_q
  ) |-> active_q[PORT_STAGE] == '0);

  cover property (@(posedge clk) disable iff (!rst_n) $fell(muted_q));

  // the word cut by a timebase load reaches the port as zero
  assert property (@(posedge clk) disable iff (!rst_n)
      frame_word[0].cut |-> ##(ACTIVE_DEPTH) lane_dac_data_o == '0);

endmodule

bind tmg_lane tmg_lane_chk u_tmg_lane_chk (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .host_seq_abort_i       (host_seq_abort_i),
    .host_timebase_i        (host_timebase_i),
    .lane_timebase_q        (lane_timebase_q),
    .tq_frame_release       (tq_frame_release),
    .lane_sched_free_o      (lane_sched_free_o),
    .host_lane_fault_clear_i(host_lane_fault_clear_i),
    .frame_late             (frame_late),
    .collision_at_port      (collision_at_port),
    .late_q                 (late_q),
    .collision_q            (collision_q),
    .muted_q                (muted_q),
    .active_q               (active_q),
    .frame_word             (frame_word),
    .lane_dac_data_o        (lane_dac_data_o)
);
