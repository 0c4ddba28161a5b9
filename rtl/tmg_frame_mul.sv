module tmg_frame_mul #(
    parameter int unsigned WIDTH = 40
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             frame_mul_valid_i,
    input  logic [WIDTH-1:0] frame_mul_a_i,
    input  logic [WIDTH-1:0] frame_mul_b_i,
    output logic [WIDTH-1:0] mul_frame_product_o
);

  // three chunks a side, so every partial product fits a 16 x 16 multiplier
  localparam int unsigned CHUNKS = 3;
  localparam int unsigned CHUNK_W = (WIDTH + CHUNKS - 1) / CHUNKS;
  localparam int unsigned PAD_W = CHUNK_W * CHUNKS;
  localparam int unsigned PARTIALS = 6;

  logic [PAD_W-1:0] a_padded;
  logic [PAD_W-1:0] b_padded;
  logic [PARTIALS-1:0][WIDTH-1:0] partial_d1;
  logic [PARTIALS-1:0][WIDTH-1:0] partial_q1;
  logic valid_q1;
  logic [WIDTH-1:0] product_d2;
  logic [WIDTH-1:0] product_q2;

  assign a_padded = PAD_W'(frame_mul_a_i);
  assign b_padded = PAD_W'(frame_mul_b_i);

  // partial products whose weight lands below 2^WIDTH
  always_comb begin
    int unsigned index;
    logic [WIDTH-1:0] a_chunk;
    logic [WIDTH-1:0] b_chunk;
    index = 0;
    partial_d1 = '0;
    for (int unsigned i = 0; i < CHUNKS; i++) begin
      for (int unsigned j = 0; j < CHUNKS; j++) begin
        if (i + j < CHUNKS) begin
          a_chunk = WIDTH'(a_padded[i*CHUNK_W+:CHUNK_W]);
          b_chunk = WIDTH'(b_padded[j*CHUNK_W+:CHUNK_W]);
          partial_d1[index] = (a_chunk * b_chunk) << (CHUNK_W * (i + j));
          index++;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q1 <= 1'b0;
    end else begin
      valid_q1 <= frame_mul_valid_i;
    end
  end

  // partials and product clock
  logic data_clk_en;
  logic data_clk;

  assign data_clk_en = frame_mul_valid_i || valid_q1;

  tmg_clk_gate u_gate_data (
      .clk    (clk),
      .en     (data_clk_en),
      .test_en(1'b0),
      .gclk   (data_clk)
  );

  always_ff @(posedge data_clk) begin
    if (frame_mul_valid_i) begin
      partial_q1 <= partial_d1;
    end
  end

  // sum of partials
  always_comb begin
    product_d2 = '0;
    for (int unsigned p = 0; p < PARTIALS; p++) begin
      product_d2 = product_d2 + partial_q1[p];
    end
  end

  always_ff @(posedge data_clk) begin
    if (valid_q1) begin
      product_q2 <= product_d2;
    end
  end

  assign mul_frame_product_o = product_q2;

endmodule
