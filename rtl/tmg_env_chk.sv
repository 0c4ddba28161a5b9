module tmg_env_chk
  import tmg_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic host_seq_abort_i,

    input slot_word_t    [SLOTS-1:0] frame_env_word_i,
    input env_prefetch_t [SLOTS-1:0] frame_env_prefetch_i,

    input logic     host_lane_bank_sel_i,
    input mem_req_t host_lane_mem_i,
    // read data is checked by the testbench
    /* verilator lint_off UNUSEDSIGNAL */
    input mem_rsp_t lane_host_mem_o,
    /* verilator lint_on UNUSEDSIGNAL */

    input logic [SLOTS-1:0][DAC_SAMPLES-1:0] env_mix_valid_o,
    input logic                              env_bank_active_o,
    input logic                              env_bank_pending_o,

    input logic             turn_q,
    input logic [SLOTS-1:0] slot_read,
    input logic [SLOTS-1:0] slot_announced,
    input logic             host_access,
    input logic             host_bank,
    input logic             bank_active_q
);

  default clocking cb @(posedge clk);
  endclocking

  // the asynchronous reset only gates the checks here
  /* verilator lint_off SYNCASYNCNET */
  default disable iff (!rst_n);
  /* verilator lint_on SYNCASYNCNET */

  // host port
  a_host_answered :
  assert property (host_lane_mem_i.valid |=> lane_host_mem_o.ready);
  a_host_asked :
  assert property (lane_host_mem_o.ready |-> $past(host_lane_mem_i.valid));
  a_host_error_with_ready :
  assert property (lane_host_mem_o.error |-> lane_host_mem_o.ready);
  a_host_not_active :
  assert property (host_access |-> host_bank != bank_active_q);

  // banks
  a_swap_idle :
  assert property (env_bank_active_o != $past(
      env_bank_active_o
  ) |-> $past(
      !frame_env_word_i[0].active && !frame_env_word_i[1].active && !(|slot_announced)
  ));
  a_pending :
  assert property (env_bank_pending_o == (host_lane_bank_sel_i != env_bank_active_o));

  // prefetch and starts, per slot
  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_slot
    logic start;
    logic [OFFSET_W-1:0] start_offset;
    logic announced_q;
    logic [3:0] words_q;
    logic [OFFSET_W-1:0] last_offset_q;

    always_comb begin
      start = 1'b0;
      start_offset = frame_env_word_i[slot].change[0].offset;
      if (frame_env_word_i[slot].change[0].valid && frame_env_word_i[slot].change[0].start) begin
        start = 1'b1;
      end else if (frame_env_word_i[slot].change[1].valid &&
                   frame_env_word_i[slot].change[1].start) begin
        start = 1'b1;
        start_offset = frame_env_word_i[slot].change[1].offset;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        announced_q <= 1'b0;
        words_q <= '1;
        last_offset_q <= '0;
      end else if (host_seq_abort_i) begin
        announced_q <= 1'b0;
        words_q <= '1;
      end else begin
        if (frame_env_prefetch_i[slot].valid) begin
          announced_q <= 1'b1;
        end else if (start) begin
          announced_q <= 1'b0;
        end
        if (start) begin
          words_q <= 4'd1;
          last_offset_q <= start_offset;
        end else if (words_q != '1) begin
          words_q <= words_q + 1'b1;
        end
      end
    end

    a_prefetch_slot :
    assert property (frame_env_prefetch_i[slot].valid |->
        frame_env_prefetch_i[slot].slot == 1'(slot));
    a_prefetch_not_with_start :
    assert property (frame_env_prefetch_i[slot].valid |-> !start);
    // a bank swap may fall on the cut word, so it must neither play nor announce
    a_cut_idle :
    assert property (frame_env_word_i[slot].cut |->
        !frame_env_word_i[slot].active && !frame_env_prefetch_i[slot].valid);
    a_start_announced :
    assert property (start |-> announced_q);
    a_start_spacing :
    assert property (start |->
        (32'(words_q) * DAC_SAMPLES + 32'(start_offset) >= SLOT_SPACING + 32'(last_offset_q)));
    // the slot's data clock runs in active words, which must hold every start
    a_start_active :
    assert property (start |-> frame_env_word_i[slot].active);
    a_read_turn :
    assert property (slot_read[slot] |-> turn_q == 1'(slot));

    // own counters agree with the frame unit
    // the word held by the frame unit in the abort cycle is dropped. disable iff reads the
    // abort flop after the edge, so that word is left out of the antecedent instead.
    a_active_valid :
    assert property (disable iff (!rst_n || host_seq_abort_i)
        frame_env_word_i[slot].active && !host_seq_abort_i |-> ##ENV_LAT |env_mix_valid_o[slot]);
    a_valid_active :
    assert property (|env_mix_valid_o[slot] |-> $past(frame_env_word_i[slot].active, ENV_LAT));
  end

endmodule

bind tmg_env tmg_env_chk u_tmg_env_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .host_seq_abort_i    (host_seq_abort_i),
    .frame_env_word_i    (frame_env_word_i),
    .frame_env_prefetch_i(frame_env_prefetch_i),
    .host_lane_bank_sel_i(host_lane_bank_sel_i),
    .host_lane_mem_i     (host_lane_mem_i),
    .lane_host_mem_o     (lane_host_mem_o),
    .env_mix_valid_o     (env_mix_valid_o),
    .env_bank_active_o   (env_bank_active_o),
    .env_bank_pending_o  (env_bank_pending_o),
    .turn_q              (turn_q),
    .slot_read           (slot_read),
    .slot_announced      (slot_announced),
    .host_access         (host_access),
    .host_bank           (host_bank),
    .bank_active_q       (bank_active_q)
);
