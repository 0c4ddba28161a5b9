module tmg_tq
  import tmg_pkg::*;
#(
    parameter int unsigned DEPTH = TQ_DEPTH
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

  localparam int unsigned WORD_W = TIME_W - WORD_SHIFT;
  localparam int unsigned LIMIT_W = WORD_W + 1;
  localparam int unsigned KEY_W = TIME_W + THREAD_W;
  localparam int unsigned MERGED = DEPTH + TQ_RELEASE;
  localparam int unsigned COUNT_W = $clog2(TQ_RELEASE + 1);

  // The timebase is registered here, so every limit is the registered word plus the cycles
  // up to the cycle it is used in. The limits assume that the timebase advances one word a cycle.
  localparam int unsigned INSERT_CYCLES = LOOKAHEAD_CYCLES + 1;
  localparam int unsigned DUE_CYCLES = LOOKAHEAD_CYCLES + 2;
  localparam int unsigned LATE_CYCLES = DUE_CYCLES - RELEASE_SLACK - 1;
  localparam logic [LIMIT_W-1:0] INSERT_LEAD = LIMIT_W'(INSERT_CYCLES);
  localparam logic [LIMIT_W-1:0] DUE_LEAD = LIMIT_W'(DUE_CYCLES);
  localparam logic [LIMIT_W-1:0] LATE_LEAD = LIMIT_W'(LATE_CYCLES);

  typedef struct packed {
    logic      valid;
    logic      late;
    tq_entry_t entry;
  } slot_t;

  function automatic logic [KEY_W-1:0] key_of(input logic [TIME_W-1:0] time_stamp,
                                              input logic [THREAD_W-1:0] thread);
    return {time_stamp, thread};
  endfunction

  function automatic logic [LIMIT_W-1:0] word_index(input logic [TIME_W-1:0] time_stamp);
    return LIMIT_W'(time_stamp >> WORD_SHIFT);
  endfunction

  // timebase copies
  logic [LIMIT_W-1:0] tq_insert_limit_q1;
  logic [LIMIT_W-1:0] tq_due_limit_q1;
  logic [LIMIT_W-1:0] tq_late_limit_q1;

  // Loaded in reset too, so that an insert in the first cycle after reset is judged right.
  always_ff @(posedge clk) begin
    tq_insert_limit_q1 <= word_index(lane_tq_timebase_i) + INSERT_LEAD;
    tq_due_limit_q1 <= word_index(lane_tq_timebase_i) + DUE_LEAD;
    tq_late_limit_q1 <= word_index(lane_tq_timebase_i) + LATE_LEAD;
  end

  // queue array, sorted, valid entries first
  logic [DEPTH-1:0] tq_valid_q;
  logic [DEPTH-1:0] tq_late_q;
  tq_entry_t [DEPTH-1:0] tq_entry_q;

  logic tq_insert;
  logic tq_insert_late;
  logic [DEPTH-1:0] tq_insert_before;
  logic [DEPTH-1:0] tq_shift;
  slot_t tq_insert_slot;
  slot_t [MERGED-1:0] tq_merged;
  logic [TQ_RELEASE-1:0] tq_release;
  logic [COUNT_W-1:0] tq_release_count;
  logic [DEPTH-1:0] tq_entry_enable;

  assign tq_insert = lane_tq_insert_i && !host_seq_abort_i;
  assign tq_insert_late = word_index(lane_tq_entry_i.time_stamp) <= tq_insert_limit_q1;
  assign tq_insert_slot = '{valid: tq_insert, late: tq_insert_late, entry: lane_tq_entry_i};

  // the new entry goes behind every entry with an equal key
  for (genvar index = 0; index < DEPTH; index++) begin : g_compare
    assign tq_insert_before[index] = !tq_valid_q[index] || (key_of(
        lane_tq_entry_i.time_stamp, lane_tq_entry_i.thread
    ) < key_of(
        tq_entry_q[index].time_stamp, tq_entry_q[index].thread
    ));
  end

  // queue with the new entry in place
  assign tq_shift = tq_insert ? tq_insert_before : '0;

  always_comb begin
    for (int unsigned index = 0; index < MERGED; index++) begin
      tq_merged[index] = '0;
      if (index < DEPTH && !tq_shift[index]) begin
        tq_merged[index] = '{
            valid: tq_valid_q[index],
            late: tq_late_q[index],
            entry: tq_entry_q[index]
        };
      end else if (index < DEPTH ? (index == 0 || !tq_shift[index-1]) :
                   (index == DEPTH && tq_insert && !tq_shift[DEPTH-1])) begin
        tq_merged[index] = tq_insert_slot;
      end else if (index >= 1 && index <= DEPTH && tq_shift[index-1]) begin
        tq_merged[index] = '{
            valid: tq_valid_q[index-1],
            late: tq_late_q[index-1],
            entry: tq_entry_q[index-1]
        };
      end
    end
  end

  // head release, in key order
  always_comb begin
    for (int unsigned index = 0; index < TQ_RELEASE; index++) begin
      tq_release[index] = tq_merged[index].valid && !host_seq_abort_i &&
          word_index(tq_merged[index].entry.time_stamp) <= tq_due_limit_q1;
      if (index > 0) tq_release[index] = tq_release[index] && tq_release[index-1];
    end
  end

  always_comb begin
    tq_release_count = '0;
    for (int unsigned index = 0; index < TQ_RELEASE; index++) begin
      tq_release_count = tq_release_count + COUNT_W'(tq_release[index]);
    end
  end

  for (genvar index = 0; index < DEPTH; index++) begin : g_entry
    slot_t tq_next;

    always_comb begin
      tq_next = tq_merged[index];
      for (int unsigned shift = 1; shift <= TQ_RELEASE; shift++) begin
        if (32'(tq_release_count) == shift) tq_next = tq_merged[index+shift];
      end
    end

    assign tq_entry_enable[index] = (tq_release_count != '0) || tq_shift[index];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        tq_valid_q[index] <= 1'b0;
      end else if (host_seq_abort_i) begin
        tq_valid_q[index] <= 1'b0;
      end else if (tq_entry_enable[index]) begin
        tq_valid_q[index] <= tq_next.valid;
      end
    end

    always_ff @(posedge clk) begin
      if (tq_entry_enable[index] && tq_next.valid) begin
        tq_late_q[index]  <= tq_next.late;
        tq_entry_q[index] <= tq_next.entry;
      end
    end
  end

  // release register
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
    logic tq_release_late;

    assign tq_release_late = tq_merged[index].late || (word_index(
        tq_merged[index].entry.time_stamp
    ) <= tq_late_limit_q1);

    always_ff @(posedge clk) begin
      if (tq_release[index]) begin
        tq_release_late_q[index]  <= tq_release_late;
        tq_release_entry_q[index] <= tq_merged[index].entry;
      end
    end

    assign tq_frame_release_o[index] = '{
            valid: tq_release_valid_q[index],
            late: tq_release_late_q[index],
            entry: tq_release_entry_q[index]
        };
  end

endmodule
