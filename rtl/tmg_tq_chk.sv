module tmg_tq_chk
  import tmg_pkg::*;
#(
    parameter int unsigned DEPTH = TQ_DEPTH
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         host_seq_abort_i,
    input logic        [    TIME_W-1:0] lane_tq_timebase_i,
    input logic                         lane_tq_insert_i,
    input tq_release_t [TQ_RELEASE-1:0] tq_frame_release_o,
    input logic        [     DEPTH-1:0] tq_valid_q,
    input logic        [TQ_RELEASE-1:0] tq_release
);

  localparam int unsigned KEY_W = TIME_W + THREAD_W;
  localparam int unsigned TQ_ENTRY_W = $bits(tq_entry_t);
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);
  localparam logic [TIME_W:0] LEAD = (TIME_W + 1)'(LOOKAHEAD_CYCLES * DAC_SAMPLES);
  localparam logic [TIME_W:0] SLACK = (TIME_W + 1)'(RELEASE_SLACK * DAC_SAMPLES);

  function automatic logic [TIME_W:0] word_at(input logic [TIME_W-1:0] time_stamp);
    return {1'b0, word_of(time_stamp)};
  endfunction

  function automatic logic [KEY_W-1:0] key_of(input tq_entry_t entry);
    return KEY_W'(entry >> (TQ_ENTRY_W - KEY_W));
  endfunction

  logic [TIME_W:0] now;
  logic [COUNT_W-1:0] held;
  logic [COUNT_W-1:0] released;
  logic [KEY_W-1:0] ordered_key_q;
  logic ordered_valid_q;

  assign now = {1'b0, lane_tq_timebase_i};
  assign held = COUNT_W'($countones(tq_valid_q));
  assign released = COUNT_W'($countones(tq_release));

  // largest key released so far, cleared by abort
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ordered_valid_q <= 1'b0;
      ordered_key_q   <= '0;
    end else if (host_seq_abort_i) begin
      ordered_valid_q <= 1'b0;
    end else begin
      for (int unsigned index = 0; index < TQ_RELEASE; index++) begin
        if (tq_frame_release_o[index].valid && (!ordered_valid_q || key_of(
                tq_frame_release_o[index].entry
            ) > ordered_key_q)) begin
          ordered_valid_q <= 1'b1;
          ordered_key_q   <= key_of(tq_frame_release_o[index].entry);
        end
      end
    end
  end

  for (genvar index = 0; index < TQ_RELEASE; index++) begin : g_port
    // never before the release cycle
    assert property (@(posedge clk) disable iff (!rst_n)
        tq_frame_release_o[index].valid |-> now + LEAD >= word_at(
        tq_frame_release_o[index].entry.time_stamp
    ));

    // late once past R + 3
    assert property (@(posedge clk) disable iff (!rst_n)
        tq_frame_release_o[index].valid &&
        now + LEAD > word_at(
        tq_frame_release_o[index].entry.time_stamp
    ) + SLACK |-> tq_frame_release_o[index].late);

    // an on-time entry is never behind an earlier release
    assert property (@(posedge clk) disable iff (!rst_n)
        tq_frame_release_o[index].valid && !tq_frame_release_o[index].late && ordered_valid_q
        |-> key_of(
        tq_frame_release_o[index].entry
    ) >= ordered_key_q);
  end

  // pair in order, port 0 first
  assert property (@(posedge clk) disable iff (!rst_n)
      tq_frame_release_o[1].valid
      |-> tq_frame_release_o[0].valid &&
          key_of(
      tq_frame_release_o[1].entry
  ) >= key_of(
      tq_frame_release_o[0].entry
  ));

  // the scheduler credits keep the queue from overflowing
  assert property (@(posedge clk) disable iff (!rst_n)
      lane_tq_insert_i && !host_seq_abort_i && &tq_valid_q |-> tq_release[0]);

  // entries are neither lost nor duplicated
  assert property (@(posedge clk) disable iff (!rst_n) !host_seq_abort_i |=> held == $past(
      held + COUNT_W'(lane_tq_insert_i) - released
  ));

  assert property (@(posedge clk) disable iff (!rst_n)
      host_seq_abort_i |=> held == '0 && tq_frame_release_o[0].valid == 1'b0);

  // cover points
  logic late_out;
  logic equal_pair;
  logic equal_next;

  assign late_out = |{tq_frame_release_o[1].valid && tq_frame_release_o[1].late,
                      tq_frame_release_o[0].valid && tq_frame_release_o[0].late};
  assign equal_pair = tq_frame_release_o[1].valid &&
      tq_frame_release_o[1].entry.time_stamp == tq_frame_release_o[0].entry.time_stamp &&
      tq_frame_release_o[1].entry.thread != tq_frame_release_o[0].entry.thread;
  assign equal_next = tq_frame_release_o[0].valid && ordered_valid_q &&
      tq_frame_release_o[0].entry.time_stamp == ordered_key_q[KEY_W-1-:TIME_W] &&
      tq_frame_release_o[0].entry.thread != ordered_key_q[THREAD_W-1:0];

  c_queue_full :
  cover property (@(posedge clk) disable iff (!rst_n) &tq_valid_q);

  c_late_entry :
  cover property (@(posedge clk) disable iff (!rst_n) late_out);

  // two threads with one timestamp, in one release pair or in consecutive ones
  c_equal_time :
  cover property (@(posedge clk) disable iff (!rst_n) equal_pair || equal_next);

endmodule

bind tmg_tq tmg_tq_chk #(
    .DEPTH(DEPTH)
) u_tmg_tq_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .host_seq_abort_i  (host_seq_abort_i),
    .lane_tq_timebase_i(lane_tq_timebase_i),
    .lane_tq_insert_i  (lane_tq_insert_i),
    .tq_frame_release_o(tq_frame_release_o),
    .tq_valid_q        (tq_valid_q),
    .tq_release        (tq_release)
);
