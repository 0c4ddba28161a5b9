module tmg_tq_formal
  import tmg_pkg::*;
#(
    parameter int unsigned DEPTH        = 4,
    parameter int unsigned STAMP_W      = 10,
    parameter int unsigned GATE_ENTRIES = 2,
    // inserts stay close to the queued times, which the order properties need
    parameter bit          CLOSE        = 1'b1
) (
    input logic                clk,
    input logic                host_seq_abort_i,
    input logic [  TIME_W-1:0] lane_tq_timebase_i,
    input logic                lane_tq_tb_load_i,
    input logic [  TIME_W-1:0] lane_tq_tb_value_i,
    input logic                lane_tq_insert_i,
    input logic [ STAMP_W-1:0] insert_time_i,
    input logic [THREAD_W-1:0] insert_thread_i,
    input logic                mark_first_i,
    input logic                mark_second_i
);

  typedef logic [STAMP_W-1:0] stamp_t;
  typedef logic [STAMP_W-WORD_SHIFT-1:0] word_t;

  localparam stamp_t STEP = stamp_t'(DAC_SAMPLES);
  localparam stamp_t LEAD = stamp_t'(LOOKAHEAD_CYCLES * DAC_SAMPLES);
  localparam stamp_t SLACK = stamp_t'(RELEASE_SLACK * DAC_SAMPLES);
  localparam stamp_t WORD_MASK = ~stamp_t'(DAC_SAMPLES - 1);
  // every two live times are less than a quarter of the range apart, so that the rule orders
  // all of them as one sequence
  localparam stamp_t SPREAD = stamp_t'(1) << (STAMP_W - 2);

  // the data field carries two marks and whether the entry was late when inserted
  localparam int unsigned FIRST_BIT = 0;
  localparam int unsigned SECOND_BIT = 1;
  localparam int unsigned LATE_BIT = 2;
  localparam int unsigned COUNT_W = $clog2(DEPTH + TQ_RELEASE + 1);

  logic [1:0] reset_count_q = '0;
  logic rst_n;
  logic started_q = 1'b0;
  stamp_t expected_timebase_q;
  logic first_live_q;
  logic second_live_q;

  stamp_t now;
  tq_entry_t insert_entry;
  tq_release_t [TQ_RELEASE-1:0] release_port;

  assign rst_n = reset_count_q == 2'd2;
  assign now = lane_tq_timebase_i[STAMP_W-1:0];

  function automatic logic earlier(input stamp_t a, input stamp_t b);
    stamp_t difference;
    difference = a - b;
    return difference[STAMP_W-1];
  endfunction

  function automatic stamp_t stamp_of(input tq_entry_t entry);
    return entry.time_stamp[STAMP_W-1:0];
  endfunction

  // the cycle in which the timebase equals W - 128
  function automatic stamp_t release_at(input tq_entry_t entry);
    return (stamp_of(entry) & WORD_MASK) - LEAD;
  endfunction

  function automatic logic key_before(input tq_entry_t a, input tq_entry_t b);
    return earlier(stamp_of(a), stamp_of(b)) ||
        (stamp_of(a) == stamp_of(b) && a.thread < b.thread);
  endfunction

  // a may stand ahead of b; two times exactly half the range apart are each before the other
  function automatic logic in_order(input tq_entry_t a, input tq_entry_t b);
    return key_before(a, b) || !key_before(b, a);
  endfunction

  function automatic logic same_key(input tq_entry_t a, input tq_entry_t b);
    return stamp_of(a) == stamp_of(b) && a.thread == b.thread;
  endfunction

  function automatic logic close(input tq_entry_t a, input tq_entry_t b);
    stamp_t difference;
    difference = stamp_of(a) - stamp_of(b);
    return difference < SPREAD || difference > -SPREAD;
  endfunction

  always_comb begin
    insert_entry = '0;
    insert_entry.time_stamp = TIME_W'(insert_time_i);
    insert_entry.thread = insert_thread_i;
    insert_entry.data[FIRST_BIT] = mark_first_i;
    insert_entry.data[SECOND_BIT] = mark_second_i;
    insert_entry.data[LATE_BIT] = !earlier(now, release_at(insert_entry));
  end

  tmg_tq #(
      .DEPTH       (DEPTH),
      .STAMP_W     (STAMP_W),
      .GATE_ENTRIES(GATE_ENTRIES)
  ) u_tq (
      .clk               (clk),
      .rst_n             (rst_n),
      .host_seq_abort_i  (host_seq_abort_i),
      .lane_tq_timebase_i(lane_tq_timebase_i),
      .lane_tq_tb_load_i (lane_tq_tb_load_i),
      .lane_tq_tb_value_i(lane_tq_tb_value_i),
      .lane_tq_insert_i  (lane_tq_insert_i),
      .lane_tq_entry_i   (insert_entry),
      .tq_frame_release_o(release_port)
  );

  // queue contents
  logic [DEPTH-1:0] valid;
  tq_entry_t [DEPTH-1:0] entries;
  logic [COUNT_W-1:0] first_count;
  logic [COUNT_W-1:0] second_count;

  assign valid = u_tq.tq_valid_q;
  assign entries = u_tq.tq_entry_q;

  always_comb begin
    first_count  = '0;
    second_count = '0;
    for (int unsigned index = 0; index < DEPTH; index++) begin
      first_count  = first_count + COUNT_W'(valid[index] && entries[index].data[FIRST_BIT]);
      second_count = second_count + COUNT_W'(valid[index] && entries[index].data[SECOND_BIT]);
    end
    for (int unsigned port = 0; port < TQ_RELEASE; port++) begin
      first_count = first_count +
          COUNT_W'(release_port[port].valid && release_port[port].entry.data[FIRST_BIT]);
      second_count = second_count +
          COUNT_W'(release_port[port].valid && release_port[port].entry.data[SECOND_BIT]);
    end
  end

  // environment: the timebase steps one word a cycle or loads any word, and wraps; inserts
  // find room and mark one entry and then a later one
  always_comb begin
    assume (lane_tq_timebase_i[WORD_SHIFT-1:0] == '0);
    assume (lane_tq_tb_value_i[WORD_SHIFT-1:0] == '0);
    if (started_q) assume (now == expected_timebase_q);
    if (!rst_n) assume (!lane_tq_insert_i);
    if (lane_tq_insert_i) begin
      assume (!(&valid));
      for (int unsigned index = 0; index < DEPTH; index++) begin
        if (CLOSE && valid[index]) assume (close(insert_entry, entries[index]));
      end
    end
    if (mark_first_i) begin
      assume (lane_tq_insert_i && !host_seq_abort_i && !first_live_q && !second_live_q &&
              !mark_second_i);
    end
    if (mark_second_i) begin
      assume (lane_tq_insert_i && !host_seq_abort_i && first_live_q && !second_live_q);
    end
  end

  always_ff @(posedge clk) begin
    if (reset_count_q != 2'd2) reset_count_q <= reset_count_q + 2'd1;
    started_q <= 1'b1;
    expected_timebase_q <= lane_tq_tb_load_i ? lane_tq_tb_value_i[STAMP_W-1:0] : now + STEP;
  end

  // marked entries not yet seen on a port
  logic first_out;
  logic second_out;

  always_comb begin
    first_out  = 1'b0;
    second_out = 1'b0;
    for (int unsigned port = 0; port < TQ_RELEASE; port++) begin
      first_out  |= release_port[port].valid && release_port[port].entry.data[FIRST_BIT];
      second_out |= release_port[port].valid && release_port[port].entry.data[SECOND_BIT];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || host_seq_abort_i) begin
      first_live_q  <= 1'b0;
      second_live_q <= 1'b0;
    end else begin
      first_live_q  <= (first_live_q && !first_out) || mark_first_i;
      second_live_q <= (second_live_q && !second_out) || mark_second_i;
    end
  end

  // release properties
  always_comb begin
    if (rst_n) begin
      for (int unsigned port = 0; port < TQ_RELEASE; port++) begin
        if (release_port[port].valid) begin
          // nothing early
          assert (!earlier(now, release_at(release_port[port].entry)));
          // late exactly when inserted late or released after R + 3
          assert (release_port[port].late == (release_port[port].entry.data[LATE_BIT] ||
                                              earlier(release_at(release_port[port].entry) + SLACK,
                                                     now)));
          // nothing behind it is still queued
          for (int unsigned index = 0; index < DEPTH; index++) begin
            if (CLOSE && valid[index]) begin
              assert (!key_before(entries[index], release_port[port].entry));
              assert (!(entries[index].data[FIRST_BIT] &&
                        release_port[port].entry.data[SECOND_BIT] &&
                        same_key(entries[index], release_port[port].entry)));
            end
          end
        end
      end
      // a pair leaves in order, port 0 first
      if (release_port[1].valid) begin
        assert (release_port[0].valid);
        assert (in_order(release_port[0].entry, release_port[1].entry));
        if (CLOSE) begin
          assert (!(release_port[0].entry.data[SECOND_BIT] &&
                    release_port[1].entry.data[FIRST_BIT] &&
                    same_key(release_port[0].entry, release_port[1].entry)));
        end
      end
      // nothing twice, nothing lost
      assert (first_count == COUNT_W'(first_live_q));
      assert (second_count == COUNT_W'(second_live_q));
    end
  end

  // queue invariants
  always_comb begin
    if (rst_n) begin
      for (int unsigned index = 0; index < DEPTH; index++) begin
        if (valid[index]) begin
          assert (u_tq.tq_late_q[index] == entries[index].data[LATE_BIT]);
          for (int unsigned other = 0; other < DEPTH; other++) begin
            if (CLOSE && valid[other]) begin
              assert (close(entries[index], entries[other]));
              if (entries[index].data[FIRST_BIT] && entries[other].data[SECOND_BIT] &&
                  same_key(entries[index], entries[other])) begin
                assert (index < other);
              end
            end
          end
          for (int unsigned port = 0; port < TQ_RELEASE; port++) begin
            if (CLOSE && release_port[port].valid) begin
              assert (close(entries[index], release_port[port].entry));
            end
          end
        end
        if (index > 0 && valid[index]) begin
          // valid entries first, sorted
          assert (valid[index-1]);
          assert (in_order(entries[index-1], entries[index]));
        end
      end
      if (started_q) begin
        // the limits follow the timebase, loads included
        assert (u_tq.tq_insert_limit_q1 == word_t'((now >> WORD_SHIFT) + LOOKAHEAD_CYCLES));
        assert (u_tq.tq_step_limits_q1.due == word_t'((now >> WORD_SHIFT) + LOOKAHEAD_CYCLES + 1));
        assert (u_tq.tq_step_limits_q1.overdue ==
                word_t'((now >> WORD_SHIFT) + LOOKAHEAD_CYCLES - RELEASE_SLACK));
      end
    end
  end

  // The gate model passes every edge. Every load of a group falls in a cycle with its enable
  // high, and a group whose enable was low holds, so the gate removes only edges in which
  // nothing changes and the properties above carry over to the gated queue.
  localparam int unsigned GROUPS = (DEPTH + GATE_ENTRIES - 1) / GATE_ENTRIES;

  logic checked_q = 1'b0;
  logic [GROUPS-1:0] group_enable_q;
  logic [DEPTH-1:0] valid_q;
  logic [DEPTH-1:0] late_q;
  tq_entry_t [DEPTH-1:0] entries_q;
  tq_release_t [TQ_RELEASE-1:0] release_port_q;

  always_ff @(posedge clk) begin
    checked_q <= rst_n;
    group_enable_q <= u_tq.tq_group_clk_en;
    valid_q <= valid;
    late_q <= u_tq.tq_late_q;
    entries_q <= entries;
    release_port_q <= release_port;
  end

  // every load implies the enable of its group
  always_comb begin
    if (rst_n) begin
      for (int unsigned index = 0; index < DEPTH; index++) begin
        if (host_seq_abort_i || u_tq.tq_entry_enable[index]) begin
          assert (u_tq.tq_group_clk_en[index/GATE_ENTRIES]);
        end
      end
      for (int unsigned port = 0; port < TQ_RELEASE; port++) begin
        if (u_tq.tq_release[port]) assert (u_tq.tq_group_clk_en[0]);
      end
    end
  end

  // a group with its enable low holds, and so does the release register of the first group
  always_comb begin
    if (rst_n && checked_q) begin
      for (int unsigned index = 0; index < DEPTH; index++) begin
        if (!group_enable_q[index/GATE_ENTRIES]) begin
          assert (valid[index] == valid_q[index]);
          assert (u_tq.tq_late_q[index] == late_q[index]);
          assert (entries[index] == entries_q[index]);
        end
      end
      for (int unsigned port = 0; port < TQ_RELEASE; port++) begin
        if (!group_enable_q[0]) begin
          assert (release_port[port].late == release_port_q[port].late);
          assert (release_port[port].entry == release_port_q[port].entry);
        end
      end
    end
  end

endmodule
