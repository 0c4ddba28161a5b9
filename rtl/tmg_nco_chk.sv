module tmg_nco_chk
  import tmg_pkg::*;
#(
    parameter int unsigned PHASES = DAC_SAMPLES
) (
    input logic                               clk,
    input logic                               rst_n,
    // only the order of the two changes is checked here
    /* verilator lint_off UNUSEDSIGNAL */
    input slot_word_t                         frame_nco_word_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic       [PHASES-1:0][NCO_W-1:0] nco_cos_o,
    input logic       [PHASES-1:0][NCO_W-1:0] nco_sin_o,
    input logic                               active_q4
);

  localparam logic [NCO_W-1:0] NCO_MIN = {1'b1, {(NCO_W - 1) {1'b0}}};

  // idle pipeline holds its outputs
  assert property (@(posedge clk) disable iff (!rst_n) !active_q4 |=> $stable(
      nco_cos_o
  ) && $stable(
      nco_sin_o
  ));

  // changes of a word come in offset order
  assert property (@(posedge clk) disable iff (!rst_n)
      frame_nco_word_i.active && frame_nco_word_i.change[1].valid
      |-> frame_nco_word_i.change[0].valid &&
          frame_nco_word_i.change[0].offset <= frame_nco_word_i.change[1].offset);

  // outputs stay inside the clamp
  for (genvar sample = 0; sample < PHASES; sample ++) begin : g_sample
    assert property (@(posedge clk) disable iff (!rst_n)
        active_q4 |=> nco_cos_o[sample] != NCO_MIN && nco_sin_o[sample] != NCO_MIN);
  end

endmodule

bind tmg_nco tmg_nco_chk #(
    .PHASES(PHASES)
) u_tmg_nco_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .frame_nco_word_i(frame_nco_word_i),
    .nco_cos_o       (nco_cos_o),
    .nco_sin_o       (nco_sin_o),
    .active_q4       (active_q4)
);
