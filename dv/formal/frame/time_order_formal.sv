module time_order_formal
  import tmg_pkg::*;
(
    input logic [TIME_W-1:0] a_i,
    input logic [TIME_W-1:0] b_i
);

  logic [TIME_W-1:0] difference;

  assign difference = a_i - b_i;

  // the prefix-tree order equals the sign of the subtraction for every pair of times
  always_comb begin
    assert (time_before(a_i, b_i) == difference[TIME_W-1]);
  end

endmodule
