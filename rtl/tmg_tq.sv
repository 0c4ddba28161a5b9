module tmg_tq
  import tmg_pkg::*;
#(
    parameter int unsigned DEPTH = TQ_DEPTH,
    // the queue orders and judges times on their low STAMP_W bits, modulo 2^STAMP_W
    parameter int unsigned STAMP_W = TIME_W,
    // entries behind one clock gate
    parameter int unsigned GATE_ENTRIES = 8
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         host_seq_abort_i,
    input  logic        [    TIME_W-1:0] lane_tq_timebase_i,
    input  logic                         lane_tq_tb_load_i,
    input  logic        [    TIME_W-1:0] lane_tq_tb_value_i,
    input  logic                         lane_tq_insert_i,
    input  tq_entry_t                    lane_tq_entry_i,
    output tq_release_t [TQ_RELEASE-1:0] tq_frame_release_o
);

  localparam int unsigned WORD_W = STAMP_W - WORD_SHIFT;
  localparam int unsigned MERGED = DEPTH + TQ_RELEASE;
  localparam int unsigned COUNT_W = $clog2(TQ_RELEASE + 1);
  localparam int unsigned GROUPS = (DEPTH + GATE_ENTRIES - 1) / GATE_ENTRIES;

  typedef logic [WORD_W-1:0] word_t;

  // due and overdue judge entries that reach the port a cycle after their release, so they
  // look one word further ahead than the insert limit
  localparam int unsigned OVERDUE_CYCLES = LOOKAHEAD_CYCLES - RELEASE_SLACK - 1;

  localparam word_t INSERT_LEAD = word_t'(LOOKAHEAD_CYCLES);
  localparam word_t DUE_LEAD = word_t'(LOOKAHEAD_CYCLES);
  localparam word_t OVERDUE_LEAD = word_t'(OVERDUE_CYCLES);

  typedef struct packed {
    logic      valid;
    logic      late;
    tq_entry_t entry;
  } slot_t;

  // a slot with its judgement against the timebase of the next cycle
  typedef struct packed {
    logic  due;
    logic  overdue;
    slot_t slot;
  } head_t;

  // times and words are ordered by the package rule, on their own width
  function automatic logic stamp_before(input logic [TIME_W-1:0] a, input logic [TIME_W-1:0] b);
    return time_before(a << (TIME_W - STAMP_W), b << (TIME_W - STAMP_W));
  endfunction

  function automatic logic word_before(input word_t a, input word_t b);
    return time_before(TIME_W'(a) << (TIME_W - WORD_W), TIME_W'(b) << (TIME_W - WORD_W));
  endfunction

  function automatic logic key_before(
      input logic [TIME_W-1:0] a_time, input logic [THREAD_W-1:0] a_thread,
      input logic [TIME_W-1:0] b_time, input logic [THREAD_W-1:0] b_thread);
    logic same_stamp;
    same_stamp = (a_time << (TIME_W - STAMP_W)) == (b_time << (TIME_W - STAMP_W));
    return stamp_before(a_time, b_time) || (same_stamp && a_thread < b_thread);
  endfunction

  function automatic word_t word_index(input logic [TIME_W-1:0] time_stamp);
    return word_t'(time_stamp >> WORD_SHIFT);
  endfunction

  function automatic logic not_after(input logic [TIME_W-1:0] time_stamp, input word_t limit);
    return !word_before(limit, word_index(time_stamp));
  endfunction

  typedef struct packed {
    word_t due;
    word_t overdue;
  } limits_t;

  function automatic head_t judged(input slot_t slot, input logic load, input limits_t step,
                                   input limits_t loaded);
    logic [TIME_W-1:0] time_stamp;
    time_stamp = slot.entry.time_stamp;
    // both compares run and the load strobe only picks one, to keep the strobe out of the
    // 45-bit carry chain
    judged.slot = slot;
    judged.due = (load && not_after(time_stamp, loaded.due)) ||
        (!load && not_after(time_stamp, step.due));
    judged.overdue = (load && not_after(time_stamp, loaded.overdue)) ||
        (!load && not_after(time_stamp, step.overdue));
  endfunction

  // timebase limits
  word_t   tq_next_word;
  word_t   tq_load_word;
  word_t   tq_insert_limit_q1;
  limits_t tq_step_limits_q1;
  limits_t tq_load_limits;

  assign tq_load_word = word_index(lane_tq_tb_value_i);
  assign tq_next_word = lane_tq_tb_load_i ? tq_load_word : word_index(lane_tq_timebase_i) + 1'b1;

  // loaded in reset too, so an insert in the first cycle after reset is judged right
  always_ff @(posedge clk) begin
    tq_insert_limit_q1 <= tq_next_word + INSERT_LEAD;
    tq_step_limits_q1.due <= tq_next_word + 1'b1 + DUE_LEAD;
    tq_step_limits_q1.overdue <= tq_next_word + 1'b1 + OVERDUE_LEAD;
  end

  // with a load strobe, entries released now are judged against the load value
  assign tq_load_limits = '{due: tq_load_word + DUE_LEAD, overdue: tq_load_word + OVERDUE_LEAD};

  // queue array, sorted, valid entries first
  logic [DEPTH-1:0] tq_valid_q;
  logic [DEPTH-1:0] tq_late_q;
  tq_entry_t [DEPTH-1:0] tq_entry_q;

  // clocks of the entry groups
  logic [GROUPS-1:0] tq_group_clk_en;
  logic [GROUPS-1:0] tq_group_clk;

  logic tq_insert;
  logic tq_insert_late;
  logic [DEPTH-1:0] tq_insert_ahead;
  logic [DEPTH-1:0] tq_insert_before;
  logic [DEPTH-1:0] tq_shift;
  head_t tq_insert_head;
  head_t [DEPTH-1:0] tq_stored;
  head_t [MERGED-1:0] tq_merged;
  logic [TQ_RELEASE-1:0] tq_release;
  logic [COUNT_W-1:0] tq_release_count;
  logic [DEPTH-1:0] tq_ahead_valid;
  logic [DEPTH-1:0] tq_entry_enable;

  assign tq_insert = lane_tq_insert_i && !host_seq_abort_i;
  assign tq_insert_late = not_after(lane_tq_entry_i.time_stamp, tq_insert_limit_q1);
  assign tq_insert_head = judged(
      '{valid: tq_insert, late: tq_insert_late, entry: lane_tq_entry_i},
      lane_tq_tb_load_i,
      tq_step_limits_q1,
      tq_load_limits
  );

  // only the heads can be released, so only they are judged
  for (genvar index = 0; index < DEPTH; index++) begin : g_stored
    slot_t tq_slot;

    assign tq_slot = '{
            valid: tq_valid_q[index],
            late: tq_late_q[index],
            entry: tq_entry_q[index]
        };

    if (index < TQ_RELEASE) begin : g_head
      assign tq_stored[index] = judged(
          tq_slot, lane_tq_tb_load_i, tq_step_limits_q1, tq_load_limits
      );
    end else begin : g_rest
      assign tq_stored[index] = '{due: 1'b0, overdue: 1'b0, slot: tq_slot};
    end
  end

  // the new entry goes behind equal keys, and every place from the first later key on shifts.
  // times too far apart to order as one sequence then still give one place and lose no entry.
  for (genvar index = 0; index < DEPTH; index++) begin : g_compare
    assign tq_insert_ahead[index] = !tq_valid_q[index] || key_before(
        lane_tq_entry_i.time_stamp,
        lane_tq_entry_i.thread,
        tq_entry_q[index].time_stamp,
        tq_entry_q[index].thread
    );

    assign tq_insert_before[index] = |tq_insert_ahead[index:0];
  end

  // queue with the new entry in place
  assign tq_shift = tq_insert ? tq_insert_before : '0;

  always_comb begin
    for (int unsigned index = 0; index < MERGED; index++) begin
      tq_merged[index] = '0;
      if (index < DEPTH && !tq_shift[index]) begin
        tq_merged[index] = tq_stored[index];
      end else if (index < DEPTH ? (index == 0 || !tq_shift[index-1]) :
                   (index == DEPTH && tq_insert && !tq_shift[DEPTH-1])) begin
        tq_merged[index] = tq_insert_head;
      end else if (index >= 1 && index <= DEPTH && tq_shift[index-1]) begin
        tq_merged[index] = tq_stored[index-1];
      end
    end
  end

  // head release, in key order
  always_comb begin
    for (int unsigned index = 0; index < TQ_RELEASE; index++) begin
      tq_release[index] = tq_merged[index].slot.valid && tq_merged[index].due && !host_seq_abort_i;
      if (index > 0) tq_release[index] = tq_release[index] && tq_release[index-1];
    end
  end

  always_comb begin
    tq_release_count = '0;
    for (int unsigned index = 0; index < TQ_RELEASE; index++) begin
      tq_release_count = tq_release_count + COUNT_W'(tq_release[index]);
    end
  end

  // a release loads only valid places and a shift only places behind a valid one, so an empty
  // group keeps its clock stopped
  assign tq_ahead_valid = {tq_valid_q[DEPTH-2:0], 1'b1};
  assign tq_entry_enable = ((tq_release_count != '0) ? tq_valid_q : '0) |
      (tq_shift & tq_ahead_valid);

  for (genvar index = 0; index < DEPTH; index++) begin : g_entry
    slot_t tq_next;
    logic valid_q;
    logic late_q;
    tq_entry_t entry_q;

    always_comb begin
      tq_next = tq_merged[index].slot;
      for (int unsigned shift = 1; shift <= TQ_RELEASE; shift++) begin
        if (32'(tq_release_count) == shift) tq_next = tq_merged[index+shift].slot;
      end
    end

    always_ff @(posedge tq_group_clk[index/GATE_ENTRIES] or negedge rst_n) begin
      if (!rst_n) begin
        valid_q <= 1'b0;
      end else if (host_seq_abort_i) begin
        valid_q <= 1'b0;
      end else if (tq_entry_enable[index]) begin
        valid_q <= tq_next.valid;
      end
    end

    always_ff @(posedge tq_group_clk[index/GATE_ENTRIES]) begin
      if (tq_entry_enable[index] && tq_next.valid) begin
        late_q  <= tq_next.late;
        entry_q <= tq_next.entry;
      end
    end

    assign tq_valid_q[index] = valid_q;
    assign tq_late_q[index]  = late_q;
    assign tq_entry_q[index] = entry_q;
  end

  // group clocks. reset opens them because a simulation that starts in reset gives the
  // asynchronous clear of the valid bits no edge, and the clock must clear them instead.
  for (genvar group = 0; group < GROUPS; group++) begin : g_gate
    localparam int unsigned FIRST = group * GATE_ENTRIES;

    assign tq_group_clk_en[group] = !rst_n || host_seq_abort_i || tq_valid_q[FIRST] ||
        (lane_tq_insert_i && tq_ahead_valid[FIRST]);

    tmg_clk_gate u_gate_group (
        .clk    (clk),
        .en     (tq_group_clk_en[group]),
        .test_en(1'b0),
        .gclk   (tq_group_clk[group])
    );
  end

  // release register, its data on the first group's gate, which is open whenever a head
  // place or an insert can load it
  logic [TQ_RELEASE-1:0] tq_release_valid_q;
  logic [TQ_RELEASE-1:0] tq_release_late_q;
  tq_entry_t [TQ_RELEASE-1:0] tq_release_entry_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tq_release_valid_q <= '0;
    end else begin
      tq_release_valid_q <= tq_release;
    end
  end

  for (genvar index = 0; index < TQ_RELEASE; index++) begin : g_release
    always_ff @(posedge tq_group_clk[0]) begin
      if (tq_release[index]) begin
        tq_release_late_q[index]  <= tq_merged[index].slot.late || tq_merged[index].overdue;
        tq_release_entry_q[index] <= tq_merged[index].slot.entry;
      end
    end

    assign tq_frame_release_o[index] = '{
            valid: tq_release_valid_q[index],
            late: tq_release_late_q[index],
            entry: tq_release_entry_q[index]
        };
  end

endmodule
