module tmg_frame_slot_chk
  import tmg_pkg::*;
#(
    parameter int unsigned COUNT_W = 2,
    parameter int unsigned DATA_W  = 1
) (
    input logic                               clk,
    input logic                               rst_n,
    input logic                               data_clk_en,
    input logic [TQ_RELEASE-1:0]              release_valid_i,
    input logic [     SLOTS-1:0]              slot_enable,
    input logic [     SLOTS-1:0]              slot_clear,
    input logic [     SLOTS-1:0]              prefetch_set,
    input logic [     SLOTS-1:0]              slot_used_q,
    input logic [     SLOTS-1:0][COUNT_W-1:0] slot_count_q,
    input logic [    DATA_W-1:0]              data_bank
);

  // relations, pair relation, slot data and prefetch words
  tmg_gate_chk #(
      .WIDTH(DATA_W)
  ) u_data_gate_chk (
      .clk(clk),
      .rst_n(rst_n),
      .gate_en_i(data_clk_en),
      .bank_write_i((release_valid_i != '0) || ((slot_enable & ~slot_clear) != '0) ||
                    (prefetch_set != '0)),
      .bank_i(data_bank)
  );

  // the data of a slot are read only under these flags
  for (genvar s = 0; s < SLOTS; s++) begin : g_slot
    a_unused_no_changes :
    assert property (@(posedge clk) disable iff (!rst_n) !slot_used_q[s] |-> slot_count_q[s] == '0);
  end

endmodule

bind tmg_frame_slot tmg_frame_slot_chk #(
    .COUNT_W(COUNT_W),
    .DATA_W($bits(
        relation_q1
    ) + $bits(
        pair_q1
    ) + $bits(
        slot_data_q
    ) + $bits(
        prefetch_word_q
    ) + $bits(
        prefetch_row_q
    ))
) u_tmg_frame_slot_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .data_clk_en    (data_clk_en),
    .release_valid_i(release_valid_i),
    .slot_enable    (slot_enable),
    .slot_clear     (slot_clear),
    .prefetch_set   (prefetch_set),
    .slot_used_q    (slot_used_q),
    .slot_count_q   (slot_count_q),
    .data_bank      ({relation_q1, pair_q1, slot_data_q, prefetch_word_q, prefetch_row_q})
);
