module tmg_top_chk
  import tmg_pkg::*;
#(
    parameter int unsigned N_OUT = 8,
    parameter int unsigned N_RO  = 2
) (
    input logic                                   clk,
    input logic                                   rst_n,
    input pd_set_t    [N_OUT-1:0]                 host_pd_set,
    input logic       [N_OUT-1:0]                 host_pd_commit,
    input pd_select_t [N_OUT-1:0][PD_SOURCES-1:0] lane_xt_select,
    input pd_select_t [N_OUT-1:0][PD_SOURCES-1:0] lane_xt_source
);

  default clocking cb @(posedge clk);
  endclocking

  // the asynchronous reset only gates the checks here
  /* verilator lint_off SYNCASYNCNET */
  default disable iff (!rst_n);
  /* verilator lint_on SYNCASYNCNET */

  // every unit that follows the timebase loads in exactly the host's cycles
  for (genvar lane = 0; lane < N_OUT; lane++) begin : g_lane_load
    a_lane_tb_load :
    assert property (tmg_top.g_lane[lane].u_lane.tb_load == tmg_top.u_host.tb_load);
  end

  for (genvar ro = 0; ro < N_RO; ro++) begin : g_ro_load
    a_ro_tb_load :
    assert property (tmg_top.g_ro[ro].u_ro.tb_load == tmg_top.u_host.tb_load);
  end

  a_fb_tb_load :
  assert property (tmg_top.u_fb.tb_load == tmg_top.u_host.tb_load);

  // The lane block is built once for every lane and does not know its index, so the own-lane
  // rule of its predistorter is asserted here, where each lane's index is known.
  for (genvar lane = 0; lane < N_OUT; lane++) begin : g_lane
    for (genvar source = 0; source < PD_SOURCES; source++) begin : g_source
      pd_select_t committed;
      pd_select_t selected;
      pd_select_t in_force;

      assign committed = host_pd_set[lane].source[source].select;
      assign selected  = lane_xt_select[lane][source];
      assign in_force  = lane_xt_source[lane][source];

      // a commit, the select of the crossbar word, and the set in force
      a_commit_not_own :
      assert property (host_pd_commit[lane] && committed.enable |->
          committed.lane != PD_LANE_W'(lane));
      a_commit_in_build :
      assert property (host_pd_commit[lane] && committed.enable |-> 32'(committed.lane) < N_OUT);
      a_select_not_own :
      assert property (selected.enable |-> selected.lane != PD_LANE_W'(lane));
      a_select_in_build :
      assert property (selected.enable |-> 32'(selected.lane) < N_OUT);
      a_source_not_own :
      assert property (in_force.enable |-> in_force.lane != PD_LANE_W'(lane));
      a_source_in_build :
      assert property (in_force.enable |-> 32'(in_force.lane) < N_OUT);
    end
  end

endmodule

bind tmg_top tmg_top_chk #(
    .N_OUT(N_OUT),
    .N_RO (N_RO)
) u_tmg_top_chk (
    .clk           (clk),
    .rst_n         (rst_sync_n),
    .host_pd_set   (host_pd_set),
    .host_pd_commit(host_pd_commit),
    .lane_xt_select(lane_xt_select),
    .lane_xt_source(lane_xt_source)
);
