module tmg_mem_answer #(
    parameter int unsigned DATA_W = 1
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              answer_i,
    input  logic              error_i,
    input  logic              read_i,
    input  logic [DATA_W-1:0] rdata_i,
    output logic              ready_o,
    output logic              error_o,
    output logic [DATA_W-1:0] rdata_o
);

  logic              clk_en;
  logic              gclk;
  logic              ready_q;
  logic              error_q;
  logic [DATA_W-1:0] rdata_q;

  // ready and error
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q <= 1'b0;
      error_q <= 1'b0;
    end else if (answer_i || ready_q) begin
      ready_q <= answer_i;
      error_q <= error_i;
    end
  end

  // reset opens the gate, because a simulation that starts in reset gives the clear no edge
  assign clk_en = !rst_n || read_i;

  tmg_clk_gate u_gate (
      .clk    (clk),
      .en     (clk_en),
      .test_en(1'b0),
      .gclk   (gclk)
  );

  // read data holds until the next read answer
  always_ff @(posedge gclk or negedge rst_n) begin
    if (!rst_n) begin
      rdata_q <= '0;
    end else if (read_i) begin
      rdata_q <= rdata_i;
    end
  end

  assign ready_o = ready_q;
  assign error_o = error_q;
  assign rdata_o = rdata_q;

endmodule
