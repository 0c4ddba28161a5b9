module frame_formal #(
    parameter int unsigned WIDTH = 8
) (
    input logic             clk,
    input logic             retune_i,
    input logic             hold_i,
    input logic [WIDTH-1:0] freq_i,
    input logic [WIDTH-1:0] phase_i,
    input logic [WIDTH-1:0] tref_i
);

  localparam int unsigned MUL_LAT = 2;

  logic rst_n;
  logic started_q = 1'b0;

  // frame state and the sample counter
  logic [WIDTH-1:0] freq_q;
  logic [WIDTH-1:0] phase_q;
  logic [WIDTH-1:0] tref_q;
  logic [WIDTH-1:0] sample_q;

  // running accumulator, one frequency step per sample
  logic [WIDTH-1:0] accumulator_q;

  logic [MUL_LAT-1:0][WIDTH-1:0] phase_delay_q;
  logic [MUL_LAT-1:0][WIDTH-1:0] accumulator_delay_q;
  logic [MUL_LAT-1:0] check_delay_q = '0;
  logic [WIDTH-1:0] product;
  logic [WIDTH-1:0] closed_phase;
  logic [WIDTH-1:0] spec_phase;
  logic mul_valid;

  // multiplier bank and gate enable of the cycle before
  localparam int unsigned BANK_W = 7 * WIDTH;
  logic [BANK_W-1:0] mul_bank;
  logic [BANK_W-1:0] mul_bank_q;
  logic mul_gate_q = 1'b1;
  logic mul_loaded_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  assign rst_n = started_q;

  // the first cycle loads any state; a retune is a phase-continuous frequency change
  always_ff @(posedge clk) begin
    if (!started_q) begin
      freq_q <= freq_i;
      phase_q <= phase_i;
      tref_q <= tref_i;
      sample_q <= tref_i;
      accumulator_q <= phase_i;
    end else begin
      sample_q <= sample_q + WIDTH'(1);
      if (retune_i) begin
        freq_q <= freq_i;
        phase_q <= accumulator_q;
        tref_q <= sample_q;
        accumulator_q <= accumulator_q + freq_i;
      end else begin
        accumulator_q <= accumulator_q + freq_q;
      end
    end
  end

  tmg_frame_mul #(
      .WIDTH(WIDTH)
  ) u_mul (
      .clk                (clk),
      .rst_n              (rst_n),
      .frame_mul_valid_i  (mul_valid),
      .frame_mul_a_i      (freq_q),
      .frame_mul_b_i      (sample_q - tref_q),
      .mul_frame_product_o(product)
  );

  // a held cycle gives no product, and the gate may close
  assign mul_valid = started_q && !hold_i;

  always_ff @(posedge clk) begin
    if (!started_q) begin
      check_delay_q <= '0;
    end else begin
      check_delay_q <= {check_delay_q[MUL_LAT-2:0], mul_valid};
    end
    phase_delay_q <= {phase_delay_q[MUL_LAT-2:0], phase_q};
    accumulator_delay_q <= {accumulator_delay_q[MUL_LAT-2:0], accumulator_q};
  end

  assign closed_phase = phase_delay_q[MUL_LAT-1] + product;

  // closed form equals the accumulator, bit for bit, in the frame state and out of the multiplier
  assign spec_phase = phase_q + freq_q * (sample_q - tref_q);

  assign mul_bank = {u_mul.partial_q1, u_mul.product_q2};

  always_ff @(posedge clk) begin
    mul_bank_q <= mul_bank;
    mul_gate_q <= u_mul.data_clk_en;
    if (check_delay_q[MUL_LAT-1]) begin
      mul_loaded_q <= 1'b1;
    end
  end

  // The gate model passes every edge, so these show that no flop behind the gate loads with
  // its enable low: the gate then changes nothing that the phase proof relies on. The hold is
  // checked once partials and product have loaded, so that the simulation of this harness
  // compares no unknown values.
  always_ff @(posedge clk) begin
    if (u_mul.frame_mul_valid_i || u_mul.valid_q1) begin
      assert (u_mul.data_clk_en);
    end
    if (mul_loaded_q && !mul_gate_q) begin
      assert (mul_bank == mul_bank_q);
    end
  end

  always_ff @(posedge clk) begin
    if (started_q) begin
      assert (spec_phase == accumulator_q);
    end
    if (check_delay_q[MUL_LAT-1]) begin
      assert (closed_phase == accumulator_delay_q[MUL_LAT-1]);
    end
  end

`ifndef TMG_FORMAL
  assert property (@(posedge clk) disable iff (!rst_n) started_q |-> spec_phase == accumulator_q);

  assert property (@(posedge clk) disable iff (!rst_n)
      check_delay_q[MUL_LAT-1] |-> closed_phase == accumulator_delay_q[MUL_LAT-1]);
`endif

endmodule
