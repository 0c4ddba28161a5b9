module tmg_host_pd_chk
  import tmg_pkg::*;
#(
    parameter int unsigned N_OUT = 8
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic    [AXIL_ADDR_W-1:0] host_pd_wr_addr_i,
    input logic    [AXIL_DATA_W-1:0] host_pd_wr_data_i,
    input logic                      host_pd_wr_i,
    input logic                      pd_host_wr_hit_o,
    input logic                      pd_host_wr_refuse_o,
    input logic    [      N_OUT-1:0] lane_host_clip_i,
    input logic    [      N_OUT-1:0] clip_clear_q,
    input logic    [      N_OUT-1:0] clip_q,
    input pd_set_t [      N_OUT-1:0] shadow_q,
    input logic    [      N_OUT-1:0] commit_q
);

  localparam logic [AXIL_ADDR_W-1:0] REG_PD_COMMIT = 16'h064;
  localparam logic [AXIL_ADDR_W-1:0] REG_PD_CLIP = 16'h068;

  default clocking cb @(posedge clk);
  endclocking

  // the asynchronous reset only gates the checks here
  /* verilator lint_off SYNCASYNCNET */
  default disable iff (!rst_n);
  /* verilator lint_on SYNCASYNCNET */

  logic commit_write;
  logic clip_write;

  assign commit_write = host_pd_wr_i && host_pd_wr_addr_i == REG_PD_COMMIT;
  assign clip_write   = host_pd_wr_i && host_pd_wr_addr_i == REG_PD_CLIP;

  // a refused write changes no shadow register, and only writes that are taken change them
  a_refused_unchanged :
  assert property (pd_host_wr_refuse_o |-> !host_pd_wr_i);
  a_shadow_held :
  assert property (!(host_pd_wr_i && pd_host_wr_hit_o) |=> $stable(shadow_q));
  a_refuse_hit :
  assert property (pd_host_wr_refuse_o |-> pd_host_wr_hit_o);

  // one commit pulse per commit write, in the cycle after it
  a_commit_pulse :
  assert property (commit_q == ($past(commit_write) ? $past(host_pd_wr_data_i[N_OUT-1:0]) : '0));
  a_commit_single :
  assert property (commit_q != '0 |=> commit_q == '0);

  // clip clears act in the cycle after the write
  a_clear_pulse :
  assert property (clip_clear_q == ($past(clip_write) ? $past(host_pd_wr_data_i[N_OUT-1:0]) : '0));

  // an enabled source never names its own lane or one outside the build
  for (genvar lane = 0; lane < N_OUT; lane++) begin : g_lane
    for (genvar source = 0; source < PD_SOURCES; source++) begin : g_source
      a_source_legal :
      assert property (shadow_q[lane].source[source].select.enable |->
          shadow_q[lane].source[source].select.lane != PD_LANE_W'(lane) &&
          32'(shadow_q[lane].source[source].select.lane) < N_OUT);
    end

    // clip is sticky, set by any clipped word, and cleared only by a clear without a clip
    a_clip_set :
    assert property (lane_host_clip_i[lane] |=> clip_q[lane]);
    a_clip_held :
    assert property (clip_q[lane] && !clip_clear_q[lane] |=> clip_q[lane]);
    a_clip_cleared :
    assert property (clip_clear_q[lane] && !lane_host_clip_i[lane] |=> !clip_q[lane]);
    a_clip_rise :
    assert property (!clip_q[lane] && !lane_host_clip_i[lane] |=> !clip_q[lane]);

    c_clip_in_clear :
    cover property (clip_clear_q[lane] && lane_host_clip_i[lane]);
  end

  c_refused :
  cover property (pd_host_wr_refuse_o);

endmodule

bind tmg_host_pd tmg_host_pd_chk #(
    .N_OUT(N_OUT)
) u_tmg_host_pd_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .host_pd_wr_addr_i  (host_pd_wr_addr_i),
    .host_pd_wr_data_i  (host_pd_wr_data_i),
    .host_pd_wr_i       (host_pd_wr_i),
    .pd_host_wr_hit_o   (pd_host_wr_hit_o),
    .pd_host_wr_refuse_o(pd_host_wr_refuse_o),
    .lane_host_clip_i   (lane_host_clip_i),
    .clip_clear_q       (clip_clear_q),
    .clip_q             (clip_q),
    .shadow_q           (shadow_q),
    .commit_q           (commit_q)
);
