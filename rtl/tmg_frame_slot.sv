module tmg_frame_slot
  import tmg_pkg::*;
(
    input  logic                                          clk,
    input  logic                                          rst_n,
    input  logic                                          host_seq_abort_i,
    input  logic          [    TIME_W-1:0]                lane_frame_timebase_i,
    input  logic          [TQ_RELEASE-1:0]                front_valid_i,
    input  logic          [TQ_RELEASE-1:0]                front_late_i,
    input  logic          [TQ_RELEASE-1:0]                front_play_i,
    input  logic          [TQ_RELEASE-1:0]                front_frame_op_i,
    input  logic          [TQ_RELEASE-1:0][  FRAME_W-1:0] front_frame_i,
    input  logic          [TQ_RELEASE-1:0][   TIME_W-1:0] front_time_i,
    input  logic          [TQ_RELEASE-1:0][   TIME_W-1:0] front_end_i,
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
  localparam int unsigned PREFETCH_AHEAD_SAMPLES = (ENV_PREFETCH_LEAD + 1) * DAC_SAMPLES;
  localparam logic [TIME_W-1:0] PREFETCH_AHEAD = TIME_W'(PREFETCH_AHEAD_SAMPLES);

  typedef struct packed {
    logic               used;
    logic [FRAME_W-1:0] frame;
    logic [TIME_W-1:0]  start;
    logic [TIME_W-1:0]  stop;
    logic [TIME_W-1:0]  change_word;
    logic [COUNT_W-1:0] change_count;
  } slot_state_t;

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

  function automatic slot_check_t check_slot(input slot_state_t slot,
                                             input logic [FRAME_W-1:0] frame,
                                             input logic [TIME_W-1:0] time_stamp);
    slot_check_t check;
    check.free = !slot.used || (slot.stop < time_stamp);
    check.crowded = slot.used && ((time_stamp - slot.start) < SPACING);
    check.covered = slot.used && (slot.frame == frame) && (slot.start <= time_stamp) &&
        (time_stamp <= slot.stop);
    check.count = (slot.change_word == word_of(time_stamp)) ? slot.change_count : '0;
    return check;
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
  logic [SLOTS-1:0] prefetch_set;
  logic [SLOTS-1:0][TIME_W-1:0] prefetch_word_d;
  logic [SLOTS-1:0][ENV_ROW_W-1:0] prefetch_row_d;
  logic [SLOTS-1:0] prefetch_valid_q;
  logic [SLOTS-1:0][TIME_W-1:0] prefetch_word_q;
  logic [SLOTS-1:0][ENV_ROW_W-1:0] prefetch_row_q;
  logic [TIME_W-1:0] prefetch_due_word;
  logic [SLOTS-1:0] prefetch_due;

  logic [PAIR-1:0] entry_play;
  logic [PAIR-1:0] entry_retune;
  logic [PAIR-1:0][TIME_W-1:0] entry_word;
  slot_check_t [SLOTS-1:0] older_check;
  slot_check_t [SLOTS-1:0] newer_check_kept;
  slot_check_t [SLOTS-1:0] newer_check_retuned;
  slot_check_t [SLOTS-1:0] newer_check_started;
  slot_check_t [SLOTS-1:0] newer_check;
  slot_pick_t older_pick;
  slot_pick_t newer_pick;
  logic same_word;
  logic newer_free_after_older;
  logic newer_crowded_by_older;
  logic newer_covered_by_older;

  for (genvar k = 0; k < PAIR; k++) begin : g_entry
    assign entry_play[k]   = front_valid_i[k] && !front_late_i[k] && front_play_i[k];
    assign entry_retune[k] = front_valid_i[k] && !front_late_i[k] && front_frame_op_i[k];
    assign entry_word[k]   = word_of(front_time_i[k]);
  end

  // The newer entry is checked against the three states the older one can leave in each
  // slot, all in parallel, and the older entry's pick selects among them. A pulse and a frame
  // operation are different ops, so one entry never does both.
  assign same_word = entry_word[0] == entry_word[1];
  assign newer_free_after_older = front_end_i[0] < front_time_i[1];
  assign newer_crowded_by_older = (front_time_i[1] - front_time_i[0]) < SPACING;
  assign newer_covered_by_older = (front_frame_i[0] == front_frame_i[1]) &&
      (front_time_i[0] <= front_time_i[1]) && (front_time_i[1] <= front_end_i[0]);

  for (genvar s = 0; s < SLOTS; s++) begin : g_check
    assign older_check[s] = check_slot(slot_q[s], front_frame_i[0], front_time_i[0]);
    assign newer_check_kept[s] = check_slot(slot_q[s], front_frame_i[1], front_time_i[1]);

    always_comb begin
      newer_check_retuned[s] = newer_check_kept[s];
      newer_check_retuned[s].count = same_word ? older_check[s].count + COUNT_W'(1) : '0;
      newer_check_started[s].free = newer_free_after_older;
      newer_check_started[s].crowded = newer_crowded_by_older;
      newer_check_started[s].covered = newer_covered_by_older;
      newer_check_started[s].count = same_word ? older_check[s].count + COUNT_W'(1) : '0;
    end

    assign newer_check[s] = older_pick.start[s] ? newer_check_started[s] :
        older_pick.retune[s] ? newer_check_retuned[s] : newer_check_kept[s];
  end

  assign older_pick = pick_slot(entry_play[0], entry_retune[0], older_check);
  assign newer_pick = pick_slot(entry_play[1], entry_retune[1], newer_check);

  // outputs and next slot state
  always_comb begin
    slot_d = slot_q;
    slot_enable = '0;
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
        slot_position_o[0][s] = older_check[s].count[0];
        slot_enable[s] = 1'b1;
        slot_d[s].change_word = entry_word[0];
        slot_d[s].change_count = older_check[s].count + COUNT_W'(1);
      end
      if (older_pick.start[s]) begin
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
        slot_d[s].change_word = entry_word[1];
        slot_d[s].change_count = newer_check[s].count + COUNT_W'(1);
      end
      if (newer_pick.start[s]) begin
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

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_q <= '0;
    end else if (host_seq_abort_i) begin
      slot_q <= '0;
    end else begin
      for (int unsigned s = 0; s < SLOTS; s++) begin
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
        if (prefetch_set[s]) begin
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
