module tmg_env_recip
  import tmg_pkg::*;
(
    input  logic [       INTERP_W-1:0] interp_m1_i,
    output logic [INTERP_WEIGHT_W-1:0] recip_o
);

  // round(2^15 / L), half up
  always_comb begin
    unique case (interp_m1_i)
      4'd0:    recip_o = 16'd32768;
      4'd1:    recip_o = 16'd16384;
      4'd2:    recip_o = 16'd10923;
      4'd3:    recip_o = 16'd8192;
      4'd4:    recip_o = 16'd6554;
      4'd5:    recip_o = 16'd5461;
      4'd6:    recip_o = 16'd4681;
      4'd7:    recip_o = 16'd4096;
      4'd8:    recip_o = 16'd3641;
      4'd9:    recip_o = 16'd3277;
      4'd10:   recip_o = 16'd2979;
      4'd11:   recip_o = 16'd2731;
      4'd12:   recip_o = 16'd2521;
      4'd13:   recip_o = 16'd2341;
      4'd14:   recip_o = 16'd2185;
      default: recip_o = 16'd2048;
    endcase
  end

endmodule
