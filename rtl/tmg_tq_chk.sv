module tmg_tq_chk
  import tmg_pkg::*;
#(
    parameter  int unsigned DEPTH        = TQ_DEPTH,
    parameter  int unsigned STAMP_W      = TIME_W,
    parameter  int unsigned GATE_ENTRIES = 8,
    localparam int unsigned GROUPS       = (DEPTH + GATE_ENTRIES - 1) / GATE_ENTRIES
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
    input logic        [TQ_RELEASE-1:0] tq_release,
    input logic        [     DEPTH-1:0] tq_entry_enable,
    input logic        [    GROUPS-1:0] tq_group_clk_en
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

  // the order functions take whole entries and read their time and thread alone
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic key_before(input tq_entry_t a, input tq_entry_t b);
    return earlier(a.time_stamp, b.time_stamp) ||
        (same_stamp(a.time_stamp, b.time_stamp) && a.thread < b.thread);
  endfunction

  // a may stand ahead of b. two times exactly half the range apart are each before the other
  function automatic logic in_order(input tq_entry_t a, input tq_entry_t b);
    return key_before(a, b) || !key_before(b, a);
  endfunction

  // the cycle in which the timebase equals W - 128
  function automatic logic [TIME_W-1:0] release_at(input tq_entry_t entry);
    return word_of(entry.time_stamp) - LEAD;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // the entry sits in the queue or on a port with its late flag set
  function automatic logic held_late(
      input tq_entry_t entry, input logic [DEPTH-1:0] valid, input logic [DEPTH-1:0] late,
      input tq_entry_t [DEPTH-1:0] entries, input tq_release_t [TQ_RELEASE-1:0] ports);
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
        if (tq_frame_release_o[index].valid && (!ordered_valid_q || key_before(
                ordered_q, tq_frame_release_o[index].entry
            ))) begin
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
    assert property (@(posedge clk) disable iff (!rst_n) port.valid |-> !earlier(
        now, release_at(port.entry)
    ));

    // late once past R + 3
    a_late_past_slack :
    assert property (@(posedge clk) disable iff (!rst_n) port.valid && earlier(
        release_at(port.entry) + SLACK, now
    ) |-> port.late);

    // an on-time entry never follows a later key released since the last load
    a_on_time_order :
    assert property (@(posedge clk) disable iff (!rst_n)
        port.valid && !port.late && ordered_valid_q |-> in_order(
        ordered_q, port.entry
    ));

    // nothing left in the queue comes before it
    for (genvar slot = 0; slot < DEPTH; slot++) begin : g_queued
      a_head_first :
      assert property (@(posedge clk) disable iff (!rst_n)
          port.valid && tq_valid_q[slot] |-> in_order(
          port.entry, tq_entry_q[slot]
      ));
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
  assert property (@(posedge clk) disable iff (!rst_n) inserting && insert_late |=> held_late(
      $past(lane_tq_entry_i), tq_valid_q, tq_late_q, tq_entry_q, tq_frame_release_o
  ));

  // the scheduler credits keep the queue from overflowing
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) inserting && &tq_valid_q |-> tq_release[0]);

  // entries are neither lost nor duplicated
  a_count :
  assert property (@(posedge clk) disable iff (!rst_n) !host_seq_abort_i |=> held == $past(
      held + COUNT_W'(lane_tq_insert_i) - released
  ));

  a_abort :
  assert property (@(posedge clk) disable iff (!rst_n)
      host_seq_abort_i |=> held == '0 && tq_frame_release_o[0].valid == 1'b0);

  // one entry is watched at a time, from an insert with no copy (same time, thread and payload)
  // in the queue or on the ports until no copy of it is left. its copies in the queue and on the
  // ports must match the count inserted and released. a later entry with the same key and no
  // live copy is its follower. the copies live at the follower's insert leave ahead of it, and
  // no copy inserted behind it leaves first.
  localparam int unsigned LIVE_W = $clog2(DEPTH + TQ_RELEASE + 1);

  function automatic logic [LIVE_W-1:0] copies(
      input tq_entry_t entry, input logic [DEPTH-1:0] valid, input tq_entry_t [DEPTH-1:0] entries);
    copies = '0;
    for (int unsigned index = 0; index < DEPTH; index++) begin
      copies += LIVE_W'(valid[index] && entries[index] == entry);
    end
  endfunction

  function automatic logic [LIVE_W-1:0] released_copies(input tq_entry_t entry,
                                                        input tq_release_t [TQ_RELEASE-1:0] ports);
    released_copies = '0;
    for (int unsigned index = 0; index < TQ_RELEASE; index++) begin
      released_copies += LIVE_W'(ports[index].valid && ports[index].entry == entry);
    end
  endfunction

  tq_entry_t watched_q;
  tq_entry_t follower_q;
  logic [LIVE_W-1:0] watched_live_q;
  logic [LIVE_W-1:0] follower_ahead_q;
  logic follower_valid_q;
  logic [LIVE_W-1:0] watched_queued;
  logic [LIVE_W-1:0] watched_out;
  logic [LIVE_W-1:0] watched_out_ahead;
  logic follower_out;
  logic insert_alone;
  logic new_follower;

  assign watched_queued = copies(watched_q, tq_valid_q, tq_entry_q);
  assign watched_out = released_copies(watched_q, tq_frame_release_o);
  assign follower_out = released_copies(follower_q, tq_frame_release_o) != '0;
  assign insert_alone = inserting && copies(
      lane_tq_entry_i, tq_valid_q, tq_entry_q
  ) == '0 && released_copies(
      lane_tq_entry_i, tq_frame_release_o
  ) == '0;
  assign new_follower = insert_alone && watched_live_q != '0 && !follower_valid_q &&
      lane_tq_entry_i != watched_q &&
      lane_tq_entry_i.time_stamp == watched_q.time_stamp &&
      lane_tq_entry_i.thread == watched_q.thread;

  // copies of the watched entry on the ports ahead of the follower
  always_comb begin
    logic follower_seen;
    follower_seen = 1'b0;
    watched_out_ahead = '0;
    for (int unsigned index = 0; index < TQ_RELEASE; index++) begin
      follower_seen |= tq_frame_release_o[index].valid &&
          tq_frame_release_o[index].entry == follower_q;
      watched_out_ahead += LIVE_W'(!follower_seen && tq_frame_release_o[index].valid &&
                                   tq_frame_release_o[index].entry == watched_q);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      watched_live_q <= '0;
      follower_valid_q <= 1'b0;
      follower_ahead_q <= '0;
      watched_q <= '0;
      follower_q <= '0;
    end else if (host_seq_abort_i) begin
      watched_live_q   <= '0;
      follower_valid_q <= 1'b0;
    end else if (watched_live_q == '0) begin
      watched_live_q <= LIVE_W'(insert_alone);
      if (insert_alone) watched_q <= lane_tq_entry_i;
      follower_valid_q <= 1'b0;
    end else begin
      watched_live_q <= watched_live_q + LIVE_W'(inserting && lane_tq_entry_i == watched_q) -
          watched_out;
      follower_ahead_q <= (follower_ahead_q > watched_out) ? follower_ahead_q - watched_out : '0;
      if (follower_out) follower_valid_q <= 1'b0;
      if (new_follower) begin
        follower_valid_q <= 1'b1;
        follower_q <= lane_tq_entry_i;
        follower_ahead_q <= watched_live_q - watched_out;
      end
    end
  end

  a_watched_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      watched_live_q != '0 |-> watched_queued + watched_out == watched_live_q);

  a_follower_behind :
  assert property (@(posedge clk) disable iff (!rst_n)
      follower_valid_q |-> watched_out_ahead <= follower_ahead_q &&
      (!follower_out || watched_out_ahead == follower_ahead_q));

  // valid entries first, sorted
  for (genvar slot = 1; slot < DEPTH; slot++) begin : g_sorted
    a_valid_first :
    assert property (@(posedge clk) disable iff (!rst_n) tq_valid_q[slot] |-> tq_valid_q[slot-1]);

    a_sorted :
    assert property (@(posedge clk) disable iff (!rst_n) tq_valid_q[slot] |-> in_order(
        tq_entry_q[slot-1], tq_entry_q[slot]
    ));
  end

  // release register behind the gate of the first group
  logic [TQ_RELEASE-1:0] release_late;
  tq_entry_t [TQ_RELEASE-1:0] release_entry;
  logic [TQ_RELEASE-1:0] release_valid;

  for (genvar index = 0; index < TQ_RELEASE; index++) begin : g_release
    assign release_late[index]  = tq_frame_release_o[index].late;
    assign release_entry[index] = tq_frame_release_o[index].entry;
    assign release_valid[index] = tq_frame_release_o[index].valid;
  end

  // every write of a group falls in a cycle with its gate open, and a closed group holds. an
  // abort writes the valid bits of every group.
  logic [GROUPS-1:0] group_opening;

  for (genvar group = 0; group < GROUPS; group++) begin : g_gate
    localparam int unsigned FIRST = group * GATE_ENTRIES;
    localparam int unsigned LAST = (FIRST + GATE_ENTRIES < DEPTH) ? FIRST + GATE_ENTRIES - 1 :
        DEPTH - 1;

    logic group_write;

    assign group_write = host_seq_abort_i || (tq_entry_enable[LAST:FIRST] != '0) ||
        (group == 0 && tq_release != '0);

    a_gate_write :
    assert property (@(posedge clk) disable iff (!rst_n) group_write |-> tq_group_clk_en[group]);

    a_gate_hold :
    assert property (@(posedge clk) disable iff (!rst_n) !tq_group_clk_en[group] |=> $stable(
        tq_valid_q[LAST:FIRST]
    ) && $stable(
        tq_late_q[LAST:FIRST]
    ) && $stable(
        tq_entry_q[LAST:FIRST]
    ) && (group != 0 || ($stable(
        release_late
    ) && $stable(
        release_entry
    ))));

    // an insert with every place ahead of the group full
    if (group == 0) begin : g_head
      assign group_opening[group] = inserting && !tq_valid_q[0];
    end else begin : g_tail
      assign group_opening[group] = inserting && !tq_valid_q[FIRST] && tq_valid_q[FIRST-1];
    end
  end

  // reset clears the valid bits. the check starts at the second edge of reset, because a
  // simulation that starts in reset clears them only at the first gated edge, which the first
  // edge samples too early.
  a_reset_clear :
  assert property (@(posedge clk) !rst_n ##1 !rst_n |-> tq_valid_q == '0 && release_valid == '0);

  // gates opening and closing
  c_insert_empty :
  cover property (@(posedge clk) disable iff (!rst_n) group_opening[0]);

  if (GROUPS > 1) begin : g_open_1
    c_open_group_1 :
    cover property (@(posedge clk) disable iff (!rst_n) group_opening[1]);
  end

  if (GROUPS > 2) begin : g_open_2
    c_open_group_2 :
    cover property (@(posedge clk) disable iff (!rst_n) group_opening[2]);
  end

  if (GROUPS > 3) begin : g_open_3
    c_open_group_3 :
    cover property (@(posedge clk) disable iff (!rst_n) group_opening[3]);
  end

  c_last_release :
  cover property (@(posedge clk) disable iff (!rst_n)
      !inserting && released != '0 && released == held ##1 tq_group_clk_en == '0);

  // cover points
  logic late_out;
  logic equal_pair;
  logic equal_next;

  assign late_out = |{tq_frame_release_o[1].valid && tq_frame_release_o[1].late,
                      tq_frame_release_o[0].valid && tq_frame_release_o[0].late};
  assign equal_pair = tq_frame_release_o[1].valid && same_stamp(
      tq_frame_release_o[1].entry.time_stamp, tq_frame_release_o[0].entry.time_stamp
  ) && tq_frame_release_o[1].entry.thread != tq_frame_release_o[0].entry.thread;
  assign equal_next = tq_frame_release_o[0].valid && ordered_valid_q && same_stamp(
      tq_frame_release_o[0].entry.time_stamp, ordered_q.time_stamp
  ) && tq_frame_release_o[0].entry.thread != ordered_q.thread;

  c_follower_out :
  cover property (@(posedge clk) disable iff (!rst_n) follower_valid_q && follower_out);

  c_queue_full :
  cover property (@(posedge clk) disable iff (!rst_n) &tq_valid_q);

  c_late_entry :
  cover property (@(posedge clk) disable iff (!rst_n) late_out);

  // two threads with one timestamp, in one release pair or in consecutive ones
  c_equal_time :
  cover property (@(posedge clk) disable iff (!rst_n) equal_pair || equal_next);

endmodule

bind tmg_tq tmg_tq_chk #(
    .DEPTH       (DEPTH),
    .STAMP_W     (STAMP_W),
    .GATE_ENTRIES(GATE_ENTRIES)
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
    .tq_release        (tq_release),
    .tq_entry_enable   (tq_entry_enable),
    .tq_group_clk_en   (tq_group_clk_en)
);
