module tmg_tq_chk
  import tmg_pkg::*;
#(
    parameter int unsigned DEPTH   = TQ_DEPTH,
    parameter int unsigned STAMP_W = TIME_W
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         host_seq_abort_i,
    input logic        [    TIME_W-1:0] lane_tq_timebase_i,
    input logic                         lane_tq_tb_load_i,
    input logic                         lane_tq_insert_i,
    input tq_entry_t                    lane_tq_entry_i,
    input tq_release_t [TQ_RELEASE-1:0] tq_frame_release_o,
    input logic        [     DEPTH-1:0] tq_valid_q,
    input logic        [     DEPTH-1:0] tq_late_q,
    input tq_entry_t   [     DEPTH-1:0] tq_entry_q,
    input logic        [TQ_RELEASE-1:0] tq_release
);

  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);
  localparam logic [TIME_W-1:0] LEAD = TIME_W'(LOOKAHEAD_CYCLES * DAC_SAMPLES);
  localparam logic [TIME_W-1:0] SLACK = TIME_W'(RELEASE_SLACK * DAC_SAMPLES);

  // the package rule on the queue's own width
  function automatic logic earlier(input logic [TIME_W-1:0] a, input logic [TIME_W-1:0] b);
    return time_before(a << (TIME_W - STAMP_W), b << (TIME_W - STAMP_W));
  endfunction

  function automatic logic same_stamp(input logic [TIME_W-1:0] a, input logic [TIME_W-1:0] b);
    return (a << (TIME_W - STAMP_W)) == (b << (TIME_W - STAMP_W));
  endfunction

  function automatic logic key_before(input tq_entry_t a, input tq_entry_t b);
    return earlier(a.time_stamp, b.time_stamp) || (same_stamp(a.time_stamp, b.time_stamp) && a.thread < b.thread);
  endfunction

  // a may stand ahead of b; two times exactly half the range apart are each before the other
  function automatic logic in_order(input tq_entry_t a, input tq_entry_t b);
    return key_before(a, b) || !key_before(b, a);
  endfunction

  // the cycle in which the timebase equals W - 128
  function automatic logic [TIME_W-1:0] release_at(input tq_entry_t entry);
    return word_of(entry.time_stamp) - LEAD;
  endfunction

  // the entry sits in the queue or on a port with its late flag set
  function automatic logic held_late(input tq_entry_t entry, input logic [DEPTH-1:0] valid,
                                     input logic [DEPTH-1:0] late,
                                     input tq_entry_t [DEPTH-1:0] entries,
                                     input tq_release_t [TQ_RELEASE-1:0] ports);
    held_late = 1'b0;
    for (int unsigned index = 0; index < DEPTH; index++) begin
      held_late |= valid[index] && late[index] && entries[index] == entry;
    end
    for (int unsigned index = 0; index < TQ_RELEASE; index++) begin
      held_late |= ports[index].valid && ports[index].late && ports[index].entry == entry;
    end
  endfunction

  logic [TIME_W-1:0] now;
  logic [COUNT_W-1:0] held;
  logic [COUNT_W-1:0] released;
  logic inserting;
  logic insert_late;
  tq_entry_t ordered_q;
  logic ordered_valid_q;

  assign now = lane_tq_timebase_i;
  assign held = COUNT_W'($countones(tq_valid_q));
  assign released = COUNT_W'($countones(tq_release));
  assign inserting = lane_tq_insert_i && !host_seq_abort_i;
  assign insert_late = !earlier(now, release_at(lane_tq_entry_i));

  // largest key released since the last load or abort
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ordered_valid_q <= 1'b0;
      ordered_q <= '0;
    end else if (host_seq_abort_i || lane_tq_tb_load_i) begin
      ordered_valid_q <= 1'b0;
    end else begin
      for (int unsigned index = 0; index < TQ_RELEASE; index++) begin
        if (tq_frame_release_o[index].valid &&
            (!ordered_valid_q || key_before(ordered_q, tq_frame_release_o[index].entry))) begin
          ordered_valid_q <= 1'b1;
          ordered_q <= tq_frame_release_o[index].entry;
        end
      end
    end
  end

  for (genvar index = 0; index < TQ_RELEASE; index++) begin : g_port
    tq_release_t port;

    assign port = tq_frame_release_o[index];

    // never before the release cycle, as the lane counts it
    a_never_early :
    assert property (@(posedge clk) disable iff (!rst_n)
        port.valid |-> !earlier(now, release_at(port.entry)));

    // late once past R + 3
    a_late_past_slack :
    assert property (@(posedge clk) disable iff (!rst_n)
        port.valid && earlier(release_at(port.entry) + SLACK, now) |-> port.late);

    // an on-time entry never follows a later key released since the last load
    a_on_time_order :
    assert property (@(posedge clk) disable iff (!rst_n)
        port.valid && !port.late && ordered_valid_q |-> in_order(ordered_q, port.entry));

    // nothing left in the queue comes before it
    for (genvar slot = 0; slot < DEPTH; slot++) begin : g_queued
      a_head_first :
      assert property (@(posedge clk) disable iff (!rst_n)
          port.valid && tq_valid_q[slot] |-> in_order(port.entry, tq_entry_q[slot]));
    end
  end

  // pair in order, port 0 first
  a_pair_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      tq_frame_release_o[1].valid |-> tq_frame_release_o[0].valid && in_order(
      tq_frame_release_o[0].entry, tq_frame_release_o[1].entry
  ));

  // an entry inserted in or after its release cycle is flagged, queued or released
  a_late_insert :
  assert property (@(posedge clk) disable iff (!rst_n)
      inserting && insert_late |=> held_late(
      $past(lane_tq_entry_i), tq_valid_q, tq_late_q, tq_entry_q, tq_frame_release_o
  ));

  // the scheduler credits keep the queue from overflowing
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      inserting && &tq_valid_q |-> tq_release[0]);

  // entries are neither lost nor duplicated
  a_count :
  assert property (@(posedge clk) disable iff (!rst_n) !host_seq_abort_i |=> held == $past(
      held + COUNT_W'(lane_tq_insert_i) - released
  ));

  a_abort :
  assert property (@(posedge clk) disable iff (!rst_n)
      host_seq_abort_i |=> held == '0 && tq_frame_release_o[0].valid == 1'b0);

  // valid entries first, sorted
  for (genvar slot = 1; slot < DEPTH; slot++) begin : g_sorted
    a_valid_first :
    assert property (@(posedge clk) disable iff (!rst_n) tq_valid_q[slot] |-> tq_valid_q[slot-1]);

    a_sorted :
    assert property (@(posedge clk) disable iff (!rst_n)
        tq_valid_q[slot] |-> in_order(tq_entry_q[slot-1], tq_entry_q[slot]));
  end

  // cover points
  logic late_out;
  logic equal_pair;
  logic equal_next;

  assign late_out = |{tq_frame_release_o[1].valid && tq_frame_release_o[1].late,
                      tq_frame_release_o[0].valid && tq_frame_release_o[0].late};
  assign equal_pair = tq_frame_release_o[1].valid &&
      same_stamp(tq_frame_release_o[1].entry.time_stamp, tq_frame_release_o[0].entry.time_stamp) &&
      tq_frame_release_o[1].entry.thread != tq_frame_release_o[0].entry.thread;
  assign equal_next = tq_frame_release_o[0].valid && ordered_valid_q &&
      same_stamp(tq_frame_release_o[0].entry.time_stamp, ordered_q.time_stamp) &&
      tq_frame_release_o[0].entry.thread != ordered_q.thread;

  c_queue_full :
  cover property (@(posedge clk) disable iff (!rst_n) &tq_valid_q);

  c_late_entry :
  cover property (@(posedge clk) disable iff (!rst_n) late_out);

  // two threads with one timestamp, in one release pair or in consecutive ones
  c_equal_time :
  cover property (@(posedge clk) disable iff (!rst_n) equal_pair || equal_next);

endmodule

bind tmg_tq tmg_tq_chk #(
    .DEPTH  (DEPTH),
    .STAMP_W(STAMP_W)
) u_tmg_tq_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .host_seq_abort_i  (host_seq_abort_i),
    .lane_tq_timebase_i(lane_tq_timebase_i),
    .lane_tq_tb_load_i (lane_tq_tb_load_i),
    .lane_tq_insert_i  (lane_tq_insert_i),
    .lane_tq_entry_i   (lane_tq_entry_i),
    .tq_frame_release_o(tq_frame_release_o),
    .tq_valid_q        (tq_valid_q),
    .tq_late_q         (tq_late_q),
    .tq_entry_q        (tq_entry_q),
    .tq_release        (tq_release)
);
