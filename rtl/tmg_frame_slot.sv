module tmg_frame_slot
  import tmg_pkg::*;
(
    input  logic                                           clk,
    input  logic                                           rst_n,
    input  logic                                           host_seq_abort_i,
    input  logic          [     TIME_W-1:0]                lane_frame_timebase_i,
    input  logic                                           lane_frame_tb_load_i,
    input  logic          [ TQ_RELEASE-1:0]                release_valid_i,
    input  logic          [ TQ_RELEASE-1:0][   TIME_W-1:0] release_time_i,
    input  logic          [PULSE_LEN_W-1:0]                release_length_i,
    input  logic                                           front_cut_i,
    input  logic          [ TQ_RELEASE-1:0]                front_valid_i,
    input  logic          [ TQ_RELEASE-1:0]                front_late_i,
    input  logic          [ TQ_RELEASE-1:0]                front_play_i,
    input  logic          [ TQ_RELEASE-1:0]                front_frame_op_i,
    input  logic          [ TQ_RELEASE-1:0][  FRAME_W-1:0] front_frame_i,
    input  logic          [ TQ_RELEASE-1:0][   TIME_W-1:0] front_time_i,
    input  logic          [ TQ_RELEASE-1:0][   TIME_W-1:0] front_end_i,
    input  logic          [ TQ_RELEASE-1:0][ENV_ROW_W-1:0] front_env_row_i,
    output logic          [ TQ_RELEASE-1:0][    SLOTS-1:0] slot_write_o,
    output logic          [ TQ_RELEASE-1:0][    SLOTS-1:0] slot_position_o,
    output logic          [ TQ_RELEASE-1:0]                slot_accept_o,
    output env_prefetch_t [      SLOTS-1:0]                frame_env_prefetch_o,
    output logic          [ TQ_RELEASE-1:0]                slot_collision_o
);

  localparam int unsigned PAIR = TQ_RELEASE;
  localparam int unsigned COUNT_W = 2;
  localparam logic [COUNT_W-1:0] MAX_CHANGES = COUNT_W'(2);
  // the spacing is a power of two, so its test is a zero test of the high gap bits
  localparam int unsigned SPACING_W = $clog2(SLOT_SPACING);
  localparam int unsigned PREFETCH_AHEAD_SAMPLES = (ENV_PREFETCH_LEAD + 1) * DAC_SAMPLES;
  localparam logic [TIME_W-1:0] PREFETCH_AHEAD = TIME_W'(PREFETCH_AHEAD_SAMPLES);

  // candidates for the state of a slot at allocation: the slot as it is, or a start or
  // retune by one of the entries being allocated now
  localparam int unsigned CANDIDATES = SLOTS + PAIR;
  localparam int unsigned CANDIDATE_W = $clog2(CANDIDATES);
  localparam int unsigned SOURCE_W = $clog2(PAIR + 1);
  localparam logic [SOURCE_W-1:0] KEPT = '0;

  typedef struct packed {
    logic               used;
    logic [FRAME_W-1:0] frame;
    logic [TIME_W-1:0]  start;
    logic [TIME_W-1:0]  stop;
    logic [TIME_W-1:0]  change_word;
    logic [COUNT_W-1:0] change_count;
  } slot_state_t;

  typedef struct packed {
    logic [FRAME_W-1:0] frame;
    logic [TIME_W-1:0]  start;
    logic [TIME_W-1:0]  stop;
    logic [TIME_W-1:0]  change_word;
  } slot_data_t;

  // time relations of an entry with a pulse and its last change word
  typedef struct packed {
    logic free;
    logic crowded;
    logic during;
    logic same_word;
  } relation_t;

  // a slot as seen by one entry
  typedef struct packed {
    logic               free;
    logic               crowded;
    logic               covered;
    logic [COUNT_W-1:0] count;
  } slot_check_t;

  typedef struct packed {
    logic [SLOTS-1:0] start;
    logic [SLOTS-1:0] retune;
    logic             collision;
  } slot_pick_t;

  localparam int unsigned TREE_W = 64;

  // a < b, unsigned, over bits 0 to msb, as a prefix tree
  function automatic logic below(input logic [TIME_W-1:0] a, input logic [TIME_W-1:0] b,
                                 input int unsigned msb);
    logic [TREE_W-1:0] less;
    logic [TREE_W-1:0] equal;
    less  = '0;
    equal = '1;
    for (int unsigned i = 0; i <= msb; i++) begin
      less[i]  = !a[i] && b[i];
      equal[i] = a[i] == b[i];
    end
    for (int unsigned span = 1; span < TREE_W; span = span * 2) begin
      for (int unsigned i = 0; i + span < TREE_W; i = i + 2 * span) begin
        less[i]  = less[i+span] || (equal[i+span] && less[i]);
        equal[i] = equal[i+span] && equal[i];
      end
    end
    return less[0];
  endfunction

  // bits msb to lsb of a - b are zero, tested without the subtraction. a and b agree there,
  // or a's bits are b's plus one when the bits below lsb borrow.
  function automatic logic gap_zero(input logic [TIME_W-1:0] a, input logic [TIME_W-1:0] b,
                                    input int unsigned lsb, input int unsigned msb);
    logic borrow;
    logic [TIME_W-1:0] carry;
    logic [TIME_W-1:0] differ;
    borrow = below(a, b, lsb - 1);
    carry = '0;
    differ = '0;
    carry[lsb] = 1'b1;
    for (int unsigned i = lsb; i <= msb; i++) begin
      if (i > lsb) begin
        carry[i] = carry[i-1] && b[i-1];
      end
      differ[i] = a[i] ^ b[i];
    end
    return borrow ? differ == carry : differ == '0;
  endfunction

  function automatic relation_t relate(
      input logic [TIME_W-1:0] time_stamp, input logic [TIME_W-1:0] start,
      input logic [TIME_W-1:0] stop, input logic [TIME_W-1:0] change_word);
    relation_t relation;
    relation.free = time_before(stop, time_stamp);
    relation.crowded = gap_zero(time_stamp, start, SPACING_W, TIME_W - 1);
    relation.during = !time_before(time_stamp, start) && !relation.free;
    relation.same_word = change_word == word_of(time_stamp);
    return relation;
  endfunction

  // source code PAIR + 1 is never written and reads as kept
  function automatic logic [CANDIDATE_W-1:0] candidate(input logic [SOURCE_W-1:0] source,
                                                       input logic [CANDIDATE_W-1:0] slot);
    if (source == KEPT || int'(source) > PAIR) begin
      return slot;
    end
    return CANDIDATE_W'(SLOTS + int'(source) - 1);
  endfunction

  // lowest free slot for a pulse, every covering slot for a retune
  function automatic slot_pick_t pick_slot(input logic play, input logic retune,
                                           input slot_check_t [SLOTS-1:0] check);
    slot_pick_t pick;
    logic found;
    pick  = '0;
    found = 1'b0;
    for (int unsigned s = 0; s < SLOTS; s++) begin
      if (!found && check[s].free) begin
        found = 1'b1;
        if (play) begin
          if (check[s].crowded || (check[s].count == MAX_CHANGES)) begin
            pick.collision = 1'b1;
          end else begin
            pick.start[s] = 1'b1;
          end
        end
      end
    end
    if (play && !found) begin
      pick.collision = 1'b1;
    end
    if (retune) begin
      for (int unsigned s = 0; s < SLOTS; s++) begin
        if (check[s].covered) begin
          if (check[s].count == MAX_CHANGES) begin
            pick.collision = 1'b1;
          end else begin
            pick.retune[s] = 1'b1;
          end
        end
      end
    end
    return pick;
  endfunction

  slot_state_t [SLOTS-1:0] slot_q;
  slot_state_t [SLOTS-1:0] slot_d;
  logic [SLOTS-1:0] slot_used_q;
  logic [SLOTS-1:0][COUNT_W-1:0] slot_count_q;
  slot_data_t [SLOTS-1:0] slot_data_q;
  logic [SLOTS-1:0] slot_enable;
  logic [SLOTS-1:0] slot_clear;
  logic [SLOTS-1:0] slot_retire;
  logic [SLOTS-1:0][SOURCE_W-1:0] pulse_source_d;
  logic [SLOTS-1:0][SOURCE_W-1:0] change_source_d;
  logic [SLOTS-1:0][SOURCE_W-1:0] pulse_source_q;
  logic [SLOTS-1:0][SOURCE_W-1:0] change_source_q;
  logic [SLOTS-1:0] prefetch_set;
  logic [SLOTS-1:0][TIME_W-1:0] prefetch_word_d;
  logic [SLOTS-1:0][ENV_ROW_W-1:0] prefetch_row_d;
  logic [SLOTS-1:0] prefetch_valid_q;
  logic [SLOTS-1:0][TIME_W-1:0] prefetch_word_q;
  logic [SLOTS-1:0][ENV_ROW_W-1:0] prefetch_row_q;
  logic [TIME_W-1:0] prefetch_due_word;
  logic [SLOTS-1:0] prefetch_due;

  // clock of the slot times, relations and prefetch words
  logic data_clk_en;
  logic data_clk;

  // relations computed a stage early
  relation_t [PAIR-1:0][CANDIDATES-1:0] relation_d;
  relation_t [PAIR-1:0][CANDIDATES-1:0] relation_q1;
  relation_t pair_d;
  relation_t pair_q1;

  logic [PAIR-1:0] entry_play;
  logic [PAIR-1:0] entry_retune;
  logic [PAIR-1:0][TIME_W-1:0] entry_word;
  slot_check_t [PAIR-1:0][SLOTS-1:0] entry_check;
  slot_check_t [SLOTS-1:0] newer_check_retuned;
  slot_check_t [SLOTS-1:0] newer_check_started;
  slot_check_t [SLOTS-1:0] newer_check;
  slot_pick_t older_pick;
  slot_pick_t newer_pick;
  logic same_word;
  logic newer_free_after_older;
  logic newer_crowded_by_older;
  logic newer_covered_by_older;

  // every time compare of an entry is made in its release cycle against each state that its
  // slots can hold a cycle later, so allocation itself only selects flags
  always_comb begin
    for (int unsigned k = 0; k < PAIR; k++) begin
      for (int unsigned s = 0; s < SLOTS; s++) begin
        relation_d[k][s] =
            relate(release_time_i[k], slot_q[s].start, slot_q[s].stop, slot_q[s].change_word);
      end
      for (int unsigned j = 0; j < PAIR; j++) begin
        relation_d[k][SLOTS+j] =
            relate(release_time_i[k], front_time_i[j], front_end_i[j], word_of(front_time_i[j]));
      end
    end
  end

  // the newer entry also sees the older one's start. the older pulse of n samples ends before
  // the newer time t1 when n - 1 - (t1 - t0) is negative modulo 2^TIME_W. n is below 2^16, so
  // this needs the low 16 bits of the gap, its sign and a zero test of the bits between.
  always_comb begin
    logic gap_negative;
    logic gap_short;
    logic gap_covers;
    gap_negative = time_before(release_time_i[1], release_time_i[0]);
    gap_short = gap_zero(release_time_i[1], release_time_i[0], PULSE_LEN_W, TIME_W - 2);
    gap_covers = PULSE_LEN_W'(release_time_i[1] - release_time_i[0]) < release_length_i;
    pair_d.free = !gap_negative ^ (gap_short && gap_covers);
    pair_d.crowded = gap_zero(release_time_i[1], release_time_i[0], SPACING_W, TIME_W - 1);
    pair_d.during = !gap_negative && !pair_d.free;
    pair_d.same_word = word_of(release_time_i[1]) == word_of(release_time_i[0]);
  end

  always_ff @(posedge data_clk) begin
    for (int unsigned k = 0; k < PAIR; k++) begin
      if (release_valid_i[k]) begin
        relation_q1[k] <= relation_d[k];
      end
    end
    if (release_valid_i[1]) begin
      pair_q1 <= pair_d;
    end
  end

  for (genvar k = 0; k < PAIR; k++) begin : g_entry
    assign entry_play[k] = front_valid_i[k] && !front_late_i[k] && !front_cut_i && front_play_i[k];
    assign entry_retune[k] = front_valid_i[k] && !front_late_i[k] && !front_cut_i &&
        front_frame_op_i[k];
    assign entry_word[k] = word_of(front_time_i[k]);

    for (genvar s = 0; s < SLOTS; s++) begin : g_slot
      logic pulse_free;
      logic pulse_crowded;
      logic pulse_during;
      logic change_same_word;

      assign pulse_free = relation_q1[k][candidate(pulse_source_q[s], CANDIDATE_W'(s))].free;
      assign pulse_crowded = relation_q1[k][candidate(pulse_source_q[s], CANDIDATE_W'(s))].crowded;
      assign pulse_during = relation_q1[k][candidate(pulse_source_q[s], CANDIDATE_W'(s))].during;
      assign change_same_word = relation_q1[k][candidate(
          change_source_q[s], CANDIDATE_W'(s)
      )].same_word;

      assign entry_check[k][s].free = !slot_q[s].used || pulse_free;
      assign entry_check[k][s].crowded = slot_q[s].used && pulse_crowded;
      assign entry_check[k][s].covered = slot_q[s].used && pulse_during &&
          (slot_q[s].frame == front_frame_i[k]);
      assign entry_check[k][s].count = change_same_word ? slot_q[s].change_count : '0;
    end
  end

  assign newer_free_after_older = pair_q1.free;
  assign newer_crowded_by_older = pair_q1.crowded;
  assign newer_covered_by_older = (front_frame_i[0] == front_frame_i[1]) && pair_q1.during;
  assign same_word = pair_q1.same_word;

  for (genvar s = 0; s < SLOTS; s++) begin : g_newer
    always_comb begin
      newer_check_retuned[s] = entry_check[1][s];
      newer_check_retuned[s].count = same_word ? entry_check[0][s].count + COUNT_W'(1) : '0;
      newer_check_started[s].free = newer_free_after_older;
      newer_check_started[s].crowded = newer_crowded_by_older;
      newer_check_started[s].covered = newer_covered_by_older;
      newer_check_started[s].count = same_word ? entry_check[0][s].count + COUNT_W'(1) : '0;
    end

    assign newer_check[s] = older_pick.start[s] ? newer_check_started[s] :
        older_pick.retune[s] ? newer_check_retuned[s] : entry_check[1][s];
  end

  assign older_pick = pick_slot(entry_play[0], entry_retune[0], entry_check[0]);
  assign newer_pick = pick_slot(entry_play[1], entry_retune[1], newer_check);

  // outputs and next slot state
  always_comb begin
    slot_d = slot_q;
    slot_enable = '0;
    pulse_source_d = '0;
    change_source_d = '0;
    slot_write_o = '0;
    slot_position_o = '0;
    prefetch_set = '0;
    prefetch_word_d = '0;
    prefetch_row_d = '0;
    slot_accept_o[0] = |older_pick.start;
    slot_accept_o[1] = |newer_pick.start;
    slot_collision_o[0] = older_pick.collision;
    slot_collision_o[1] = newer_pick.collision;

    for (int unsigned s = 0; s < SLOTS; s++) begin
      if (older_pick.start[s] || older_pick.retune[s]) begin
        slot_write_o[0][s] = 1'b1;
        slot_position_o[0][s] = entry_check[0][s].count[0];
        slot_enable[s] = 1'b1;
        change_source_d[s] = SOURCE_W'(1);
        slot_d[s].change_word = entry_word[0];
        slot_d[s].change_count = entry_check[0][s].count + COUNT_W'(1);
      end
      if (older_pick.start[s]) begin
        pulse_source_d[s] = SOURCE_W'(1);
        slot_d[s].used = 1'b1;
        slot_d[s].frame = front_frame_i[0];
        slot_d[s].start = front_time_i[0];
        slot_d[s].stop = front_end_i[0];
        prefetch_set[s] = 1'b1;
        prefetch_word_d[s] = entry_word[0];
        prefetch_row_d[s] = front_env_row_i[0];
      end

      if (newer_pick.start[s] || newer_pick.retune[s]) begin
        slot_write_o[1][s] = 1'b1;
        slot_position_o[1][s] = newer_check[s].count[0];
        slot_enable[s] = 1'b1;
        change_source_d[s] = SOURCE_W'(2);
        slot_d[s].change_word = entry_word[1];
        slot_d[s].change_count = newer_check[s].count + COUNT_W'(1);
      end
      if (newer_pick.start[s]) begin
        pulse_source_d[s] = SOURCE_W'(2);
        slot_d[s].used = 1'b1;
        slot_d[s].frame = front_frame_i[1];
        slot_d[s].start = front_time_i[1];
        slot_d[s].stop = front_end_i[1];
        prefetch_set[s] = 1'b1;
        prefetch_word_d[s] = entry_word[1];
        prefetch_row_d[s] = front_env_row_i[1];
      end
    end
  end

  // a timebase load ends every pulse with the cycle before the load cycle
  assign slot_clear = {SLOTS{host_seq_abort_i || lane_frame_tb_load_i}};

  // a slot forgets its pulse once the timebase is past it, so a pulse from more than 2^47
  // samples ago never looks busy. no entry still to come can see it anyway.
  for (genvar s = 0; s < SLOTS; s++) begin : g_retire
    assign slot_retire[s] = slot_q[s].used && time_before(slot_q[s].stop, lane_frame_timebase_i);
  end

  // frame, times and change word have no reset and load only with an allocation, because they
  // are read only while the slot is used or counts changes. a clear or retire resets the flags.
  assign data_clk_en = (release_valid_i != '0) || (front_valid_i != '0);

  tmg_clk_gate u_gate_data (
      .clk    (clk),
      .en     (data_clk_en),
      .test_en(1'b0),
      .gclk   (data_clk)
  );

  for (genvar s = 0; s < SLOTS; s++) begin : g_state
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        slot_used_q[s] <= 1'b0;
        slot_count_q[s] <= '0;
        pulse_source_q[s] <= KEPT;
        change_source_q[s] <= KEPT;
      end else if (slot_clear[s]) begin
        slot_used_q[s] <= 1'b0;
        slot_count_q[s] <= '0;
        pulse_source_q[s] <= KEPT;
        change_source_q[s] <= KEPT;
      end else begin
        pulse_source_q[s]  <= pulse_source_d[s];
        change_source_q[s] <= change_source_d[s];
        if (slot_enable[s]) begin
          slot_used_q[s]  <= slot_d[s].used;
          slot_count_q[s] <= slot_d[s].change_count;
        end else if (slot_retire[s]) begin
          slot_used_q[s]  <= 1'b0;
          slot_count_q[s] <= '0;
        end
      end
    end

    assign slot_q[s] = '{
            used: slot_used_q[s],
            frame: slot_data_q[s].frame,
            start: slot_data_q[s].start,
            stop: slot_data_q[s].stop,
            change_word: slot_data_q[s].change_word,
            change_count: slot_count_q[s]
        };
  end

  always_ff @(posedge data_clk) begin
    for (int unsigned s = 0; s < SLOTS; s++) begin
      if (slot_enable[s] && !slot_clear[s]) begin
        slot_data_q[s] <= '{
            frame: slot_d[s].frame,
            start: slot_d[s].start,
            stop: slot_d[s].stop,
            change_word: slot_d[s].change_word
        };
      end
    end
  end

  // envelope prefetch at a fixed lead, one pending start per slot
  assign prefetch_due_word = lane_frame_timebase_i + PREFETCH_AHEAD;

  for (genvar s = 0; s < SLOTS; s++) begin : g_prefetch
    assign prefetch_due[s] = prefetch_valid_q[s] && (prefetch_word_q[s] == prefetch_due_word);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        prefetch_valid_q[s] <= 1'b0;
        frame_env_prefetch_o[s] <= '0;
      end else if (host_seq_abort_i) begin
        prefetch_valid_q[s] <= 1'b0;
        frame_env_prefetch_o[s] <= '0;
      end else begin
        if (lane_frame_tb_load_i) begin
          prefetch_valid_q[s] <= 1'b0;
        end else if (prefetch_set[s]) begin
          prefetch_valid_q[s] <= 1'b1;
        end else if (prefetch_due[s]) begin
          prefetch_valid_q[s] <= 1'b0;
        end
        if (prefetch_due[s] || frame_env_prefetch_o[s].valid) begin
          frame_env_prefetch_o[s].valid <= prefetch_due[s];
          frame_env_prefetch_o[s].slot <= 1'(s);
          frame_env_prefetch_o[s].env_row <= prefetch_row_q[s];
        end
      end
    end

    always_ff @(posedge data_clk) begin
      if (prefetch_set[s]) begin
        prefetch_word_q[s] <= prefetch_word_d[s];
        prefetch_row_q[s]  <= prefetch_row_d[s];
      end
    end
  end

endmodule
