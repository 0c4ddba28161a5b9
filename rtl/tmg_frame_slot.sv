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

  // entries in queue order against the slot state left by the older one
  always_comb begin
    slot_d = slot_q;
    slot_enable = '0;
    slot_collision_o = '0;
    slot_write_o = '0;
    slot_position_o = '0;
    slot_accept_o = '0;
    prefetch_set = '0;
    prefetch_word_d = '0;
    prefetch_row_d = '0;
    for (int unsigned k = 0; k < PAIR; k++) begin
      logic [TIME_W-1:0] word;
      logic [SLOTS-1:0][COUNT_W-1:0] count;
      logic [SLOTS-1:0] free;
      logic found;
      int unsigned chosen;

      word = word_of(front_time_i[k]);
      for (int unsigned s = 0; s < SLOTS; s++) begin
        count[s] = (slot_d[s].change_word == word) ? slot_d[s].change_count : '0;
        free[s]  = !slot_d[s].used || (slot_d[s].stop < front_time_i[k]);
      end

      // lowest free slot at the first sample
      found  = 1'b0;
      chosen = 0;
      for (int unsigned s = 0; s < SLOTS; s++) begin
        if (!found && free[s]) begin
          found  = 1'b1;
          chosen = s;
        end
      end

      if (front_valid_i[k] && !front_late_i[k] && front_play_i[k]) begin
        if (!found) begin
          slot_collision_o[k] = 1'b1;
        end else if (slot_d[chosen].used &&
                     (front_time_i[k] - slot_d[chosen].start) < SPACING) begin
          slot_collision_o[k] = 1'b1;
        end else if (count[chosen] == MAX_CHANGES) begin
          slot_collision_o[k] = 1'b1;
        end else begin
          slot_accept_o[k] = 1'b1;
          slot_write_o[k][chosen] = 1'b1;
          slot_position_o[k][chosen] = count[chosen][0];
          slot_enable[chosen] = 1'b1;
          slot_d[chosen].used = 1'b1;
          slot_d[chosen].frame = front_frame_i[k];
          slot_d[chosen].start = front_time_i[k];
          slot_d[chosen].stop = front_end_i[k];
          slot_d[chosen].change_word = word;
          slot_d[chosen].change_count = count[chosen] + COUNT_W'(1);
          prefetch_set[chosen] = 1'b1;
          prefetch_word_d[chosen] = word;
          prefetch_row_d[chosen] = front_env_row_i[k];
        end
      end

      // retune of every slot playing on the frame at this sample
      if (front_valid_i[k] && !front_late_i[k] && front_frame_op_i[k]) begin
        for (int unsigned s = 0; s < SLOTS; s++) begin
          if (slot_d[s].used && slot_d[s].frame == front_frame_i[k] &&
              slot_d[s].start <= front_time_i[k] && front_time_i[k] <= slot_d[s].stop) begin
            if (count[s] == MAX_CHANGES) begin
              slot_collision_o[k] = 1'b1;
            end else begin
              slot_write_o[k][s] = 1'b1;
              slot_position_o[k][s] = count[s][0];
              slot_enable[s] = 1'b1;
              slot_d[s].change_word = word;
              slot_d[s].change_count = count[s] + COUNT_W'(1);
            end
          end
        end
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
