module tmg_env
  import tmg_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic host_seq_abort_i,

    input slot_word_t    [SLOTS-1:0] frame_env_word_i,
    input env_prefetch_t [SLOTS-1:0] frame_env_prefetch_i,

    input  logic     host_lane_bank_sel_i,
    input  mem_req_t host_lane_mem_i,
    output mem_rsp_t lane_host_mem_o,

    output logic [SLOTS-1:0][DAC_SAMPLES-1:0][SAMPLE_W-1:0] env_mix_i_o,
    output logic [SLOTS-1:0][DAC_SAMPLES-1:0][SAMPLE_W-1:0] env_mix_q_o,
    output logic [SLOTS-1:0][DAC_SAMPLES-1:0]               env_mix_valid_o,
    output logic                                            env_bank_active_o
);

  localparam int unsigned PAIR_W = 2 * ENV_ROW_BITS;
  localparam int unsigned HALF_ROWS = (1 << ENV_ROW_W) / 2;
  localparam int unsigned HALF_ADDR_W = ENV_ROW_W - 1;
  localparam int unsigned HALVES = 2;
  localparam int unsigned BEATS = ENV_ROW_BITS / AXI_DATA_W;
  localparam int unsigned BEAT_W = $clog2(BEATS);
  localparam int unsigned BANK_BIT = ENV_ROW_W + BEAT_W;

  // read turns alternate between the slots, held while the lane is idle
  logic turn_q;
  logic turn_enable;
  logic [SLOTS-1:0] slot_announced;

  assign turn_enable = frame_env_word_i[0].active || frame_env_word_i[1].active
      || (|slot_announced);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      turn_q <= 1'b0;
    end else if (turn_enable) begin
      turn_q <= !turn_q;
    end
  end

  // bank select
  // a swap also waits while an announced pulse has not started, because its first rows were
  // read from the bank active at the announcement
  logic bank_active_q;
  logic bank_pending;
  logic bank_swap;

  assign bank_pending = host_lane_bank_sel_i != bank_active_q;
  assign bank_swap = bank_pending && !frame_env_word_i[0].active && !frame_env_word_i[1].active
      && !(|slot_announced);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_active_q <= 1'b0;
    end else if (bank_swap) begin
      bank_active_q <= host_lane_bank_sel_i;
    end
  end

  assign env_bank_active_o = bank_active_q;

  // slots
  logic [ SLOTS-1:0]                                       slot_read;
  logic [ SLOTS-1:0][  ENV_ROW_W-1:0]                      slot_read_row;
  logic [ SLOTS-1:0]                                       slot_return;
  logic [PAIR_W-1:0]                                       read_pair;
  logic [ SLOTS-1:0][DAC_SAMPLES-1:0]                      interp_valid;
  logic [ SLOTS-1:0][DAC_SAMPLES-1:0]                      interp_new;
  logic [ SLOTS-1:0][DAC_SAMPLES-1:0][       SAMPLE_W-1:0] interp_base_i;
  logic [ SLOTS-1:0][DAC_SAMPLES-1:0][       SAMPLE_W-1:0] interp_base_q;
  logic [ SLOTS-1:0][DAC_SAMPLES-1:0][         SAMPLE_W:0] interp_diff_i;
  logic [ SLOTS-1:0][DAC_SAMPLES-1:0][         SAMPLE_W:0] interp_diff_q;
  logic [ SLOTS-1:0][DAC_SAMPLES-1:0][INTERP_WEIGHT_W-1:0] interp_weight;
  logic [ SLOTS-1:0][      AMP_W-1:0]                      interp_amp_old;
  logic [ SLOTS-1:0][      AMP_W-1:0]                      interp_amp_new;
  logic [ SLOTS-1:0][DAC_SAMPLES-1:0][       SAMPLE_W-1:0] mix_i;
  logic [ SLOTS-1:0][DAC_SAMPLES-1:0][       SAMPLE_W-1:0] mix_q;

  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_slot
    logic env_clk_en;
    logic env_clk;
    logic ctrl_clk_en;
    logic ctrl_clk;

    tmg_clk_gate u_gate_env (
        .clk    (clk),
        .en     (env_clk_en),
        .test_en(1'b0),
        .gclk   (env_clk)
    );

    // control and valid bits of the slot and its interpolator
    tmg_clk_gate u_gate_ctrl (
        .clk    (clk),
        .en     (ctrl_clk_en),
        .test_en(1'b0),
        .gclk   (ctrl_clk)
    );

    tmg_env_slot u_slot (
        .clk                   (ctrl_clk),
        .data_clk              (env_clk),
        .rst_n                 (rst_n),
        .host_seq_abort_i      (host_seq_abort_i),
        .slot_env_data_clk_en_o(env_clk_en),
        .slot_env_ctrl_clk_en_o(ctrl_clk_en),
        .env_slot_word_i       (frame_env_word_i[slot]),
        .env_slot_prefetch_i   (frame_env_prefetch_i[slot]),
        .env_slot_turn_i       (turn_q == 1'(slot)),
        .slot_env_read_o       (slot_read[slot]),
        .slot_env_read_row_o   (slot_read_row[slot]),
        .env_slot_return_i     (slot_return[slot]),
        .env_slot_pair_i       (read_pair),
        .slot_env_announced_o  (slot_announced[slot]),
        .slot_interp_valid_o   (interp_valid[slot]),
        .slot_interp_new_o     (interp_new[slot]),
        .slot_interp_base_i_o  (interp_base_i[slot]),
        .slot_interp_base_q_o  (interp_base_q[slot]),
        .slot_interp_diff_i_o  (interp_diff_i[slot]),
        .slot_interp_diff_q_o  (interp_diff_q[slot]),
        .slot_interp_weight_o  (interp_weight[slot]),
        .slot_interp_amp_old_o (interp_amp_old[slot]),
        .slot_interp_amp_new_o (interp_amp_new[slot])
    );

    tmg_env_interp u_interp (
        .clk                  (ctrl_clk),
        .data_clk             (env_clk),
        .rst_n                (rst_n),
        .host_seq_abort_i     (host_seq_abort_i),
        .slot_interp_valid_i  (interp_valid[slot]),
        .slot_interp_new_i    (interp_new[slot]),
        .slot_interp_base_i_i (interp_base_i[slot]),
        .slot_interp_base_q_i (interp_base_q[slot]),
        .slot_interp_diff_i_i (interp_diff_i[slot]),
        .slot_interp_diff_q_i (interp_diff_q[slot]),
        .slot_interp_weight_i (interp_weight[slot]),
        .slot_interp_amp_old_i(interp_amp_old[slot]),
        .slot_interp_amp_new_i(interp_amp_new[slot]),
        .interp_mix_i_o       (mix_i[slot]),
        .interp_mix_q_o       (mix_q[slot]),
        .interp_mix_valid_o   (env_mix_valid_o[slot])
    );

    // silent samples read zero
    for (genvar j = 0; j < DAC_SAMPLES; j++) begin : g_gate
      assign env_mix_i_o[slot][j] = env_mix_valid_o[slot][j] ? mix_i[slot][j] : '0;
      assign env_mix_q_o[slot][j] = env_mix_valid_o[slot][j] ? mix_q[slot][j] : '0;
    end
  end

  // slot read of this turn
  logic                 read;
  logic [ENV_ROW_W-1:0] read_row;
  logic                 read_valid_q;
  logic                 read_slot_q;
  logic                 read_odd_q;
  logic                 read_bank_q;

  assign read = slot_read[turn_q];
  assign read_row = slot_read_row[turn_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_q <= 1'b0;
      read_slot_q  <= 1'b0;
      read_odd_q   <= 1'b0;
      read_bank_q  <= 1'b0;
    end else begin
      read_valid_q <= read;
      if (read) begin
        read_slot_q <= turn_q;
        read_odd_q  <= read_row[0];
        read_bank_q <= bank_active_q;
      end
    end
  end

  assign slot_return[0] = read_valid_q && (read_slot_q == 1'b0);
  assign slot_return[1] = read_valid_q && (read_slot_q == 1'b1);

  // host port
  logic                 host_bank;
  logic [ENV_ROW_W-1:0] host_row;
  logic [   BEAT_W-1:0] host_beat;
  logic                 host_issue;
  logic                 host_refused;
  logic                 host_access;
  logic                 host_answer_q;
  logic                 host_refused_q;
  logic                 host_write_q;
  logic                 host_bank_q;
  logic                 host_odd_q;
  logic [   BEAT_W-1:0] host_beat_q;

  assign host_bank = host_lane_mem_i.addr[BANK_BIT];
  assign host_row = host_lane_mem_i.addr[BEAT_W+:ENV_ROW_W];
  assign host_beat = host_lane_mem_i.addr[BEAT_W-1:0];
  assign host_issue = host_lane_mem_i.valid;
  assign host_refused = (host_bank == bank_active_q) || (host_bank == host_lane_bank_sel_i);
  assign host_access = host_issue && !host_refused;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_answer_q <= 1'b0;
      host_refused_q <= 1'b0;
      host_write_q <= 1'b0;
      host_bank_q <= 1'b0;
      host_odd_q <= 1'b0;
      host_beat_q <= '0;
    end else begin
      host_answer_q <= host_issue;
      if (host_issue) begin
        host_refused_q <= host_refused;
        host_write_q <= host_lane_mem_i.write;
        host_bank_q <= host_bank;
        host_odd_q <= host_row[0];
        host_beat_q <= host_beat;
      end
    end
  end

  // banks of even and odd rows
  logic [ENV_BANKS-1:0][HALVES-1:0][ENV_ROW_BITS-1:0] ram_rdata;

  for (genvar bank = 0; bank < ENV_BANKS; bank++) begin : g_bank
    for (genvar half = 0; half < HALVES; half++) begin : g_half
      logic                   ram_en;
      logic [      BEATS-1:0] ram_we;
      logic [HALF_ADDR_W-1:0] ram_addr;
      logic                   host_hit;

      assign host_hit = host_access && (host_bank == 1'(bank)) && (host_row[0] == 1'(half));

      // combinational request, latched by the memory clock gate at the rising edge
      always_comb begin
        if (bank_active_q == 1'(bank)) begin
          ram_en = read;
          ram_we = '0;
          // with an odd first row, the even row after it is one address up
          if (half == 0) begin
            ram_addr = read_row[ENV_ROW_W-1:1] + HALF_ADDR_W'(read_row[0]);
          end else begin
            ram_addr = read_row[ENV_ROW_W-1:1];
          end
        end else begin
          ram_en   = host_hit;
          ram_we   = (host_hit && host_lane_mem_i.write) ? BEATS'(1) << host_beat : '0;
          ram_addr = host_row[ENV_ROW_W-1:1];
        end
      end

      tmg_ram_sp #(
          .DEPTH  (HALF_ROWS),
          .WIDTH  (ENV_ROW_BITS),
          .SLICE_W(AXI_DATA_W)
      ) u_ram (
          .clk  (clk),
          .en   (ram_en),
          .we   (ram_we),
          .addr (ram_addr),
          .wdata({BEATS{host_lane_mem_i.wdata}}),
          .rdata(ram_rdata[bank][half])
      );
    end
  end

  // first row of the pair in the low half
  assign read_pair = read_odd_q ? {ram_rdata[read_bank_q][0], ram_rdata[read_bank_q][1]} :
                                  {ram_rdata[read_bank_q][1], ram_rdata[read_bank_q][0]};

  // host answer registers
  logic                    host_read_answer;
  logic [ENV_ROW_BITS-1:0] host_rdata_row;

  assign host_read_answer = host_answer_q && !host_refused_q && !host_write_q;
  assign host_rdata_row = ram_rdata[host_bank_q][host_odd_q];

  tmg_mem_answer #(
      .DATA_W(AXI_DATA_W)
  ) u_host_answer (
      .clk     (clk),
      .rst_n   (rst_n),
      .answer_i(host_answer_q),
      .error_i (host_answer_q && host_refused_q),
      .read_i  (host_read_answer),
      .rdata_i (host_rdata_row[host_beat_q*AXI_DATA_W+:AXI_DATA_W]),
      .ready_o (lane_host_mem_o.ready),
      .error_o (lane_host_mem_o.error),
      .rdata_o (lane_host_mem_o.rdata)
  );

endmodule
