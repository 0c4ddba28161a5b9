module tmg_tq_formal
  import tmg_pkg::*;
#(
    parameter int unsigned DEPTH = 4,
    parameter int unsigned TAG_W = 5
) (
    input logic                clk,
    input logic                host_seq_abort_i,
    input logic [  TIME_W-1:0] lane_tq_timebase_i,
    input logic                lane_tq_insert_i,
    input logic [  TIME_W-1:0] insert_time_i,
    input logic [THREAD_W-1:0] insert_thread_i
);

  localparam int unsigned KEY_W = TIME_W + THREAD_W + TAG_W;
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1) + 1;
  localparam int unsigned TAGS = 1 << TAG_W;
  localparam logic [TIME_W:0] LEAD = (TIME_W + 1)'(LOOKAHEAD_CYCLES * DAC_SAMPLES);
  localparam logic [TIME_W:0] SLACK = (TIME_W + 1)'(RELEASE_SLACK * DAC_SAMPLES);
  localparam logic [TIME_W:0] WINDOW = (TIME_W + 1)'(24 * DAC_SAMPLES);
  localparam int unsigned LATE_BIT = TAG_W;
  localparam longint unsigned NARROW_TIME = 1 << 12;

  logic rst_n;
  logic [1:0] reset_count_q = '0;
  tq_entry_t insert_entry;
  tq_release_t [TQ_RELEASE-1:0] release_port;

  // the data field carries a tag and whether the entry was late when inserted
  logic [TAG_W-1:0] next_tag_q;
  logic [TAGS-1:0] live_tags_q;
  logic [COUNT_W-1:0] live_count_q;
  logic [TIME_W-1:0] previous_timebase_q;
  logic [KEY_W-1:0] ordered_key_q;
  logic ordered_valid_q;
  logic [TIME_W:0] now;
  logic insert_late;
  logic inserting;

  assign rst_n = reset_count_q == 2'd2;
  assign now = {1'b0, lane_tq_timebase_i};
  assign inserting = lane_tq_insert_i && !host_seq_abort_i;
  assign insert_late = now + LEAD >= {1'b0, word_of(insert_time_i)};

  always_comb begin
    insert_entry = '0;
    insert_entry.time_stamp = insert_time_i;
    insert_entry.thread = insert_thread_i;
    insert_entry.data[TAG_W-1:0] = next_tag_q;
    insert_entry.data[LATE_BIT] = insert_late;
  end

  tmg_tq #(
      .DEPTH(DEPTH)
  ) u_tq (
      .clk               (clk),
      .rst_n             (rst_n),
      .host_seq_abort_i  (host_seq_abort_i),
      .lane_tq_timebase_i(lane_tq_timebase_i),
      .lane_tq_tb_load_i (1'b0),
      .lane_tq_tb_value_i('0),
      .lane_tq_insert_i  (lane_tq_insert_i),
      .lane_tq_entry_i   (insert_entry),
      .tq_frame_release_o(release_port)
  );

  function automatic logic [KEY_W-1:0] key_of(input tq_entry_t entry);
    return {entry.time_stamp, entry.thread, entry.data[TAG_W-1:0]};
  endfunction

  function automatic logic [TIME_W:0] word_at(input tq_entry_t entry);
    return {1'b0, word_of(entry.time_stamp)};
  endfunction

  // environment: one word a cycle, times near the timebase, credits, fresh tags
  always_comb begin
    assume (lane_tq_timebase_i[WORD_SHIFT-1:0] == '0);
    // narrow time keeps the proof small; the compares stay full width
    assume (lane_tq_timebase_i < TIME_W'(NARROW_TIME));
    if (rst_n) assume (lane_tq_timebase_i == previous_timebase_q + TIME_W'(DAC_SAMPLES));
    if (lane_tq_insert_i) begin
      assume ({1'b0, insert_time_i} + LEAD + SLACK >= now);
      assume (insert_time_i < TIME_W'(NARROW_TIME));
      assume ({1'b0, insert_time_i} <= now + LEAD + WINDOW);
      assume (live_count_q < COUNT_W'(DEPTH));
      assume (next_tag_q != '1);
    end
  end

  always_ff @(posedge clk) begin
    if (reset_count_q != 2'd2) reset_count_q <= reset_count_q + 2'd1;
    previous_timebase_q <= lane_tq_timebase_i;
  end

  // tags in the queue and the largest key released so far
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      next_tag_q <= '0;
      live_tags_q <= '0;
      live_count_q <= '0;
      ordered_valid_q <= 1'b0;
      ordered_key_q <= '0;
    end else begin
      logic [TAGS-1:0] live_tags;
      logic [COUNT_W-1:0] live_count;
      live_tags  = live_tags_q;
      live_count = live_count_q;
      for (int unsigned index = 0; index < TQ_RELEASE; index++) begin
        if (release_port[index].valid) begin
          live_tags[release_port[index].entry.data[TAG_W-1:0]] = 1'b0;
          live_count = live_count - 1'b1;
          if (!ordered_valid_q || key_of(release_port[index].entry) > ordered_key_q) begin
            ordered_valid_q <= 1'b1;
            ordered_key_q   <= key_of(release_port[index].entry);
          end
        end
      end
      if (host_seq_abort_i) begin
        live_tags  = '0;
        live_count = '0;
        ordered_valid_q <= 1'b0;
      end else if (lane_tq_insert_i) begin
        live_tags[next_tag_q] = 1'b1;
        live_count = live_count + 1'b1;
      end
      if (lane_tq_insert_i) next_tag_q <= next_tag_q + 1'b1;
      live_tags_q  <= live_tags;
      live_count_q <= live_count;
    end
  end

  // release properties
  always_comb begin
    if (rst_n) begin
      for (int unsigned index = 0; index < TQ_RELEASE; index++) begin
        if (release_port[index].valid) begin
          // nothing early
          assert (now + LEAD >= word_at(release_port[index].entry));
          // nothing twice, nothing that was not queued
          assert (live_tags_q[release_port[index].entry.data[TAG_W-1:0]]);
          // late exactly when inserted late or released after R + 3
          assert (release_port[index].late == (release_port[index].entry.data[LATE_BIT] ||
                                               now + LEAD > word_at(
              release_port[index].entry
          ) + SLACK));
          // an entry inserted on time follows every earlier release
          if (!release_port[index].entry.data[LATE_BIT] && ordered_valid_q) begin
            assert (key_of(release_port[index].entry) > ordered_key_q);
          end
        end
      end
      if (release_port[1].valid) begin
        assert (release_port[0].valid);
        assert (release_port[0].entry.data[TAG_W-1:0] != release_port[1].entry.data[TAG_W-1:0]);
        assert (key_of(release_port[1].entry) > key_of(release_port[0].entry));
      end
    end
  end

endmodule
