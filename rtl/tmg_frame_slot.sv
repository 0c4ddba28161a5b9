module tmg_frame_slot
  import tmg_pkg::*;
(
    input  logic                                          clk,
    input  logic                                          rst_n,
    input  logic                                          host_seq_abort_i,
    input  logic          [    TIME_W-1:0]                lane_frame_timebase_i,
    input  logic                                          lane_frame_tb_load_i,
    input  logic          [TQ_RELEASE-1:0]                release_valid_i,
    input  logic          [TQ_RELEASE-1:0][   TIME_W-1:0] release_time_i,
    input  logic                                          front_cut_i,
    input  logic          [TQ_RELEASE-1:0]                front_valid_i,
    input  logic          [TQ_RELEASE-1:0]                front_late_i,
    input  logic          [TQ_RELEASE-1:0]                front_play_i,
    input  logic          [TQ_RELEASE-1:0]                front_frame_op_i,
    input  logic          [TQ_RELEASE-1:0][  FRAME_W-1:0] front_frame_i,
    input  logic          [TQ_RELEASE-1:0][   TIME_W-1:0] front_time_i,
    input  logic          [TQ_RELEASE-1:0][   TIME_W-1:0] front_end_i,
    input  logic          [PULSE_LEN_W-1:0]                older_length_i,
    input  logic          [TQ_RELEASE-1:0][ENV_ROW_W-1:0] front_env_row_i,
    output logic          [TQ_RELEASE-1:0][    SLOTS-1:0] slot_write_o,
    output logic          [TQ_RELEASE-1:0][    SLOTS-1:0] slot_position_o,
    output logic          [TQ_RELEASE-1:0]                slot_accept_o,
    output env_prefetch_t [     SLOTS-1:0]                frame_env_prefetch_o,
    output logic          [TQ_RELEASE-1:0]                slot_collision_o
);

  localparam int unsigned PAIR = TQ_RELEASE;
  localparam int unsigned COUNT_W = 2;
  localparam logic [COUNT_W-1:0] MAX_CHANGES = COUNT_W'(2);
  localparam logic [TIME_W-1:0] SPACING = TIME_W'(SLOT_SPACING);
  localparam int unsigned SPACING_W = $clog2(SLOT_SPACING);
  localparam int unsigned PREFETCH_AHEAD_SAMPLES = (ENV_PREFETCH_LEAD + 1) * DAC_SAMPLES;
  localparam logic [TIME_W-1:0] PREFETCH_AHEAD = TIME_W'(PREFETCH_AHEAD_SAMPLES);

  // candidates for the state of a slot at allocation: the slot as it is, or a start or
  // retune by one of the entries being allocated now
  localparam int unsigned CANDIDATES = SLOTS + PAIR;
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

  function automatic relation_t relate(input logic [TIME_W-1:0] time_stamp,
                                       input logic [TIME_W-1:0] start,
                                       input logic [TIME_W-1:0] stop,
                                       input logic [TIME_W-1:0] change_word);
    relation_t relation;
    logic [TIME_W-1:0] since_start;
    since_start = time_stamp - start;
    relation.free = time_before(stop, time_stamp);
    relation.crowded = since_start < SPACING;
    relation.during = !since_start[TIME_W-1] && !relation.free;
    relation.same_word = change_word == word_of(time_stamp);
    return relation;
  endfunction

  function automatic int unsigned candidate(input logic [SOURCE_W-1:0] source,
                                           input int unsigned slot);
    return (source == KEPT) ? slot : SLOTS + int'(source) - 1;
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
  logic [SLOTS-1:0] slot_enable;
  logic [SLOTS-1:0] slot_clear;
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

  // relations computed a stage early
  relation_t [PAIR-1:0][CANDIDATES-1:0] relation_d;
  relation_t [PAIR-1:0][CANDIDATES-1:0] relation_q1;
  logic [TIME_W-1:0] pair_gap_d;
  logic [TIME_W-1:0] pair_gap_q1;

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

  // Every time comparison of an entry is made in its release cycle, against each state that
  // its slots can hold one cycle later, so that allocation itself only selects flags.
  always_comb begin
    for (int unsigned k = 0; k < PAIR; k++) begin
      for (int unsigned s = 0; s < SLOTS; s++) begin
        relation_d[k][s] = relate(release_time_i[k], slot_q[s].start, slot_q[s].stop,
                                  slot_q[s].change_word);
      end
      for (int unsigned j = 0; j < PAIR; j++) begin
        relation_d[k][SLOTS+j] = relate(release_time_i[k], front_time_i[j], front_end_i[j],
                                        word_of(front_time_i[j]));
      end
    end
  end

  assign pair_gap_d = release_time_i[1] - release_time_i[0];

  always_ff @(posedge clk) begin
    for (int unsigned k = 0; k < PAIR; k++) begin
      if (release_valid_i[k]) begin
        relation_q1[k] <= relation_d[k];
      end
    end
    if (release_valid_i[1]) begin
      pair_gap_q1 <= pair_gap_d;
    end
  end

  for (genvar k = 0; k < PAIR; k++) begin : g_entry
    assign entry_play[k] = front_valid_i[k] && !front_late_i[k] && !front_cut_i &&
        front_play_i[k];
    assign entry_retune[k] = front_valid_i[k] && !front_late_i[k] && !front_cut_i &&
        front_frame_op_i[k];
    assign entry_word[k] = word_of(front_time_i[k]);

    for (genvar s = 0; s < SLOTS; s++) begin : g_slot
      logic pulse_free;
      logic pulse_crowded;
      logic pulse_during;
      logic change_same_word;

      assign pulse_free = relation_q1[k][candidate(pulse_source_q[s], s)].free;
      assign pulse_crowded = relation_q1[k][candidate(pulse_source_q[s], s)].crowded;
      assign pulse_during = relation_q1[k][candidate(pulse_source_q[s], s)].during;
      assign change_same_word = relation_q1[k][candidate(change_source_q[s], s)].same_word;

      assign entry_check[k][s].free = !slot_q[s].used || pulse_free;
      assign entry_check[k][s].crowded = slot_q[s].used && pulse_crowded;
      assign entry_check[k][s].covered = slot_q[s].used && pulse_during &&
          (slot_q[s].frame == front_frame_i[k]);
      assign entry_check[k][s].count = change_same_word ? slot_q[s].change_count : '0;
    end
  end

  // The newer entry also sees the older one's start. The older pulse of n samples ends before
  // the newer time when n - 1 - gap is negative modulo 2^TIME_W, with gap = newer - older time.
  // Because n is below 2^16 this takes a 16-bit compare and a zero test, not a subtraction.
  always_comb begin
    logic low_borrow;
    logic high_zero;
    low_borrow = older_length_i <= pair_gap_q1[PULSE_LEN_W-1:0];
    high_zero = pair_gap_q1[TIME_W-2:PULSE_LEN_W] == '0;
    newer_free_after_older = !pair_gap_q1[TIME_W-1] ^ (!low_borrow && high_zero);
    newer_crowded_by_older = pair_gap_q1[TIME_W-1:SPACING_W] == '0;
    newer_covered_by_older = (front_frame_i[0] == front_frame_i[1]) &&
        !pair_gap_q1[TIME_W-1] && !newer_free_after_older;
    same_word = entry_word[0] == entry_word[1];
  end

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

  for (genvar s = 0; s < SLOTS; s++) begin : g_state
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        slot_q[s] <= '0;
        pulse_source_q[s] <= KEPT;
        change_source_q[s] <= KEPT;
      end else if (slot_clear[s]) begin
        slot_q[s] <= '0;
        pulse_source_q[s] <= KEPT;
        change_source_q[s] <= KEPT;
      end else begin
        pulse_source_q[s] <= pulse_source_d[s];
        change_source_q[s] <= change_source_d[s];
        if (slot_enable[s]) begin
          slot_q[s] <= slot_d[s];
        end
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

    always_ff @(posedge clk) begin
      if (prefetch_set[s]) begin
        prefetch_word_q[s] <= prefetch_word_d[s];
        prefetch_row_q[s]  <= prefetch_row_d[s];
      end
    end
  end

endmodule
