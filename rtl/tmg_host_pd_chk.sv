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
    input logic                      host_pd_wr_offer_i,
    input logic                      host_pd_wr_free_i,
    input logic                      host_pd_wr_ok_i,
    input logic                      pd_host_wr_hold_o,
    input logic    [AXIL_ADDR_W-1:0] host_pd_rd_addr_i,
    input logic                      pd_host_rd_hit_o,
    input logic    [AXIL_DATA_W-1:0] pd_host_rd_data_o,
    input logic    [      N_OUT-1:0] lane_host_clip_i,
    input logic    [      N_OUT-1:0] clip_clear_q,
    input logic    [      N_OUT-1:0] clip_q,
    input pd_set_t [      N_OUT-1:0] shadow_q,
    input logic                      commit_ready_q,
    input logic    [      N_OUT-1:0] commit_q
);

  localparam logic [AXIL_ADDR_W-1:0] REG_PD_COMMIT = 16'h064;
  localparam logic [AXIL_ADDR_W-1:0] REG_PD_CLIP = 16'h068;
  localparam int unsigned LANE_BASE = 'h400;
  localparam int unsigned LANE_SPAN = 'h40;
  localparam int unsigned SOURCE_BASE = 'h20;
  localparam int unsigned SOURCE_STRIDE = 'h10;
  localparam int unsigned SOURCE_ENABLE = 8;
  localparam int unsigned HOLE = 'h0c;

  default clocking cb @(posedge clk);
  endclocking

  // the asynchronous reset only gates the checks here
  /* verilator lint_off SYNCASYNCNET */
  default disable iff (!rst_n);
  /* verilator lint_on SYNCASYNCNET */

  logic commit_addr;
  logic clip_write;
  logic write_mapped;
  logic write_source_select;
  logic read_mapped;

  assign commit_addr = host_pd_wr_addr_i == REG_PD_COMMIT;
  assign clip_write  = host_pd_wr_i && host_pd_wr_addr_i == REG_PD_CLIP;

  // the register map, lanes 0x400 to 0x7ff with the lane in bits 9 to 6 and two holes a lane
  function automatic logic mapped(input logic [AXIL_ADDR_W-1:0] addr);
    logic in_lanes;
    logic hole;
    in_lanes = 32'(addr) >= LANE_BASE && 32'(addr) < LANE_BASE + 16 * LANE_SPAN &&
        32'(addr[9:6]) < N_OUT && addr[1:0] == 2'b00;
    hole = 32'(addr[5:0]) == SOURCE_BASE + HOLE ||
        32'(addr[5:0]) == SOURCE_BASE + SOURCE_STRIDE + HOLE;
    return (in_lanes && !hole) || addr == REG_PD_COMMIT || addr == REG_PD_CLIP;
  endfunction

  assign write_mapped = mapped(host_pd_wr_addr_i);
  assign read_mapped = mapped(host_pd_rd_addr_i);
  assign write_source_select = write_mapped &&
      (32'(host_pd_wr_addr_i[5:0]) == SOURCE_BASE ||
       32'(host_pd_wr_addr_i[5:0]) == SOURCE_BASE + SOURCE_STRIDE);

  // a refused write changes no shadow register, and only writes that are taken change them
  a_refused_unchanged :
  assert property (pd_host_wr_refuse_o |-> !host_pd_wr_i);
  a_shadow_held :
  assert property (!(host_pd_wr_i && pd_host_wr_hit_o) |=> $stable(shadow_q));
  a_refuse_hit :
  assert property (pd_host_wr_refuse_o |-> pd_host_wr_hit_o);
  a_refuse_select :
  assert property (pd_host_wr_refuse_o |-> write_source_select);

  // hits of the map
  a_write_hit :
  assert property (pd_host_wr_hit_o == write_mapped);
  a_read_hit :
  assert property (pd_host_rd_hit_o == read_mapped);

  // a commit is held while it is first presented, and taken in the next cycle with the port
  // free. the pulse comes in the cycle of the handshake with the write's own lanes, and none for
  // a write that the port refuses for its strobes
  a_commit_hold :
  assert property (pd_host_wr_hold_o == (commit_addr && !commit_ready_q));
  a_commit_ready :
  assert property (commit_ready_q == ($past(
      rst_n
  ) && $past(
      host_pd_wr_offer_i && host_pd_wr_free_i && commit_addr && !commit_ready_q
  )));
  a_commit_taken :
  assert property (commit_ready_q |-> host_pd_wr_offer_i && commit_addr);
  a_commit_pulse :
  assert property (commit_q == ((commit_ready_q && host_pd_wr_ok_i) ?
      host_pd_wr_data_i[N_OUT-1:0] : '0));
  a_commit_single :
  assert property (commit_q != '0 |=> commit_q == '0);
  // the shadow sets hold still in the cycle of the pulse and the next, in which the lanes copy
  a_commit_set :
  assert property (commit_q != '0 |-> $stable(shadow_q) ##1 $stable(shadow_q));
  a_commit_read :
  assert property (host_pd_rd_addr_i == REG_PD_COMMIT |-> pd_host_rd_hit_o &&
      pd_host_rd_data_o == '0);

  // clip clears act in the cycle after the write
  a_clear_pulse :
  assert property (clip_clear_q == ($past(clip_write) ? $past(host_pd_wr_data_i[N_OUT-1:0]) : '0));
  a_clip_read :
  assert property (host_pd_rd_addr_i == REG_PD_CLIP |-> pd_host_rd_hit_o &&
      pd_host_rd_data_o == AXIL_DATA_W'(clip_q));

  // the register map, lane by lane
  for (genvar lane = 0; lane < N_OUT; lane++) begin : g_lane
    localparam logic [AXIL_ADDR_W-1:0] LANE_ADDR = AXIL_ADDR_W'(LANE_BASE + lane * LANE_SPAN);

    // taps written and read back in pairs
    for (genvar pair = 0; pair < PD_TAPS / 2; pair++) begin : g_tap
      localparam logic [AXIL_ADDR_W-1:0] TAP_ADDR = LANE_ADDR + AXIL_ADDR_W'(4 * pair);
      logic [AXIL_DATA_W-1:0] stored;

      assign stored = {shadow_q[lane].tap[2*pair+1], shadow_q[lane].tap[2*pair]};

      a_tap_write :
      assert property (host_pd_wr_i && host_pd_wr_addr_i == TAP_ADDR |=> stored == $past(
          host_pd_wr_data_i
      ));
      a_tap_read :
      assert property (host_pd_rd_addr_i == TAP_ADDR |-> pd_host_rd_hit_o &&
          pd_host_rd_data_o == stored);
    end

    for (genvar source = 0; source < PD_SOURCES; source++) begin : g_source
      localparam logic [AXIL_ADDR_W-1:0] SELECT_ADDR =
          LANE_ADDR + AXIL_ADDR_W'(SOURCE_BASE + source * SOURCE_STRIDE);
      localparam logic [AXIL_ADDR_W-1:0] LOW_ADDR = SELECT_ADDR + AXIL_ADDR_W'(4);
      localparam logic [AXIL_ADDR_W-1:0] HIGH_ADDR = SELECT_ADDR + AXIL_ADDR_W'(8);
      pd_select_t written;
      logic written_bad;
      logic [AXIL_DATA_W-1:0] select_read;
      logic [AXIL_DATA_W-1:0] low_stored;
      logic [AXIL_DATA_W-1:0] high_stored;

      always_comb begin
        written.enable = host_pd_wr_data_i[SOURCE_ENABLE];
        written.lane = host_pd_wr_data_i[PD_LANE_W-1:0];
        written_bad = written.enable &&
            (written.lane == PD_LANE_W'(lane) || 32'(written.lane) >= N_OUT);
        select_read = '0;
        select_read[SOURCE_ENABLE] = shadow_q[lane].source[source].select.enable;
        select_read[PD_LANE_W-1:0] = shadow_q[lane].source[source].select.lane;
        low_stored = {shadow_q[lane].source[source].tap[1], shadow_q[lane].source[source].tap[0]};
        high_stored = {shadow_q[lane].source[source].tap[3], shadow_q[lane].source[source].tap[2]};
      end

      // a source naming its own lane or one outside the build is refused, any other is taken
      a_select_refuse :
      assert property (host_pd_wr_addr_i == SELECT_ADDR |-> pd_host_wr_refuse_o == written_bad);
      a_select_write :
      assert property (host_pd_wr_i && host_pd_wr_addr_i == SELECT_ADDR |=>
          shadow_q[lane].source[source].select == $past(
          written
      ));
      a_select_read :
      assert property (host_pd_rd_addr_i == SELECT_ADDR |-> pd_host_rd_hit_o &&
          pd_host_rd_data_o == select_read);
      a_low_write :
      assert property (host_pd_wr_i && host_pd_wr_addr_i == LOW_ADDR |=> low_stored == $past(
          host_pd_wr_data_i
      ));
      a_low_read :
      assert property (host_pd_rd_addr_i == LOW_ADDR |-> pd_host_rd_hit_o &&
          pd_host_rd_data_o == low_stored);
      a_high_write :
      assert property (host_pd_wr_i && host_pd_wr_addr_i == HIGH_ADDR |=> high_stored == $past(
          host_pd_wr_data_i
      ));
      a_high_read :
      assert property (host_pd_rd_addr_i == HIGH_ADDR |-> pd_host_rd_hit_o &&
          pd_host_rd_data_o == high_stored);

      // an enabled source never names its own lane or one outside the build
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
    .host_pd_wr_offer_i (host_pd_wr_offer_i),
    .host_pd_wr_free_i  (host_pd_wr_free_i),
    .host_pd_wr_ok_i    (host_pd_wr_ok_i),
    .pd_host_wr_hold_o  (pd_host_wr_hold_o),
    .host_pd_rd_addr_i  (host_pd_rd_addr_i),
    .pd_host_rd_hit_o   (pd_host_rd_hit_o),
    .pd_host_rd_data_o  (pd_host_rd_data_o),
    .lane_host_clip_i   (lane_host_clip_i),
    .clip_clear_q       (clip_clear_q),
    .clip_q             (clip_q),
    .shadow_q           (shadow_q),
    .commit_ready_q     (commit_ready_q),
    .commit_q           (commit_q)
);
