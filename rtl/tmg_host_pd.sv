module tmg_host_pd
  import tmg_pkg::*;
#(
    parameter int unsigned N_OUT = 8
) (
    input logic clk,
    input logic rst_n,

    // register port, decoded and judged by tmg_host
    input  logic [AXIL_ADDR_W-1:0] host_pd_wr_addr_i,
    input  logic [AXIL_DATA_W-1:0] host_pd_wr_data_i,
    input  logic                   host_pd_wr_i,
    output logic                   pd_host_wr_hit_o,
    output logic                   pd_host_wr_refuse_o,
    // commit acceptance, free when the port can take a write in the next cycle
    input  logic                   host_pd_wr_offer_i,
    input  logic                   host_pd_wr_free_i,
    input  logic                   host_pd_wr_ok_i,
    output logic                   pd_host_wr_hold_o,
    input  logic [AXIL_ADDR_W-1:0] host_pd_rd_addr_i,
    output logic                   pd_host_rd_hit_o,
    output logic [AXIL_DATA_W-1:0] pd_host_rd_data_o,

    // lanes
    input  logic    [N_OUT-1:0] lane_host_clip_i,
    output logic                pd_host_clip_o,
    output pd_set_t [N_OUT-1:0] host_pd_set_o,
    output logic    [N_OUT-1:0] host_pd_commit_o
);

  localparam logic [AXIL_ADDR_W-1:0] REG_PD_COMMIT = 16'h064;
  localparam logic [AXIL_ADDR_W-1:0] REG_PD_CLIP = 16'h068;
  localparam logic [AXIL_ADDR_W-1:0] LANE_BASE = 16'h400;
  localparam int unsigned LANE_SHIFT = 6;
  localparam int unsigned LANE_REGS = 16;
  localparam int unsigned INDEX_W = $clog2(LANE_REGS);
  localparam int unsigned LANE_SPAN = PD_LANE_W + LANE_SHIFT;
  localparam int unsigned LANE_INDEX_W = (N_OUT > 1) ? $clog2(N_OUT) : 1;
  localparam int unsigned TAP_INDEX_W = $clog2(PD_TAPS);

  // register index within a lane
  localparam logic [INDEX_W-1:0] INDEX_SOURCE = INDEX_W'(8);
  localparam logic [INDEX_W-1:0] INDEX_XT_LO = INDEX_W'(9);
  localparam logic [INDEX_W-1:0] INDEX_XT_HI = INDEX_W'(10);
  localparam logic [INDEX_W-1:0] INDEX_HOLE = INDEX_W'(11);

  // source register fields
  localparam int unsigned SOURCE_ENABLE = 8;

  typedef struct packed {
    logic                 lane_reg;
    logic                 commit;
    logic                 clip;
    logic [PD_LANE_W-1:0] lane;
    logic [INDEX_W-1:0]   index;
    logic                 source;
  } pd_decode_t;

  function automatic pd_decode_t decode(input logic [AXIL_ADDR_W-1:0] addr);
    pd_decode_t result;
    logic [INDEX_W-1:0] slot;
    result = '0;
    slot = addr[LANE_SHIFT-1:2];
    result.lane = addr[LANE_SPAN-1:LANE_SHIFT];
    result.index = slot;
    result.source = slot[2];
    result.commit = addr == REG_PD_COMMIT;
    result.clip = addr == REG_PD_CLIP;
    result.lane_reg = addr[AXIL_ADDR_W-1:LANE_SPAN] == LANE_BASE[AXIL_ADDR_W-1:LANE_SPAN] &&
        32'(result.lane) < N_OUT && addr[1:0] == 2'b00 &&
        (slot[INDEX_W-1] == 1'b0 || slot[1:0] != INDEX_HOLE[1:0]);
    return result;
  endfunction

  pd_decode_t wr_dec;
  pd_decode_t rd_dec;
  logic [LANE_INDEX_W-1:0] wr_lane;
  logic [LANE_INDEX_W-1:0] rd_lane;
  logic [TAP_INDEX_W-2:0] wr_pair;
  logic [TAP_INDEX_W-2:0] rd_pair;
  pd_select_t wr_select;
  logic wr_source_bad;

  pd_set_t [N_OUT-1:0] shadow_q;
  logic commit_ahead;
  logic commit_ready_q;
  logic [N_OUT-1:0] commit_q;
  logic [N_OUT-1:0] clip_clear_q;
  logic [N_OUT-1:0] clip_q;

  assign wr_dec  = decode(host_pd_wr_addr_i);
  assign rd_dec  = decode(host_pd_rd_addr_i);
  assign wr_lane = wr_dec.lane[LANE_INDEX_W-1:0];
  assign rd_lane = rd_dec.lane[LANE_INDEX_W-1:0];
  assign wr_pair = wr_dec.index[INDEX_W-2:0];
  assign rd_pair = rd_dec.index[INDEX_W-2:0];

  // a source may name neither its own lane nor one outside the build
  always_comb begin
    wr_select.enable = host_pd_wr_data_i[SOURCE_ENABLE];
    wr_select.lane = host_pd_wr_data_i[PD_LANE_W-1:0];
    wr_source_bad = wr_dec.lane_reg && wr_dec.index[INDEX_W-1] &&
        wr_dec.index[1:0] == INDEX_SOURCE[1:0] && wr_select.enable &&
        (wr_select.lane == wr_dec.lane || 32'(wr_select.lane) >= N_OUT);
  end

  assign pd_host_wr_hit_o = wr_dec.lane_reg || wr_dec.commit || wr_dec.clip;
  assign pd_host_wr_refuse_o = wr_source_bad;

  // shadow sets
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned lane = 0; lane < N_OUT; lane++) begin
        shadow_q[lane] <= pd_identity_set();
      end
    end else if (host_pd_wr_i && wr_dec.lane_reg) begin
      if (!wr_dec.index[INDEX_W-1]) begin
        shadow_q[wr_lane].tap[{wr_pair, 1'b0}] <= host_pd_wr_data_i[PD_COEF_W-1:0];
        shadow_q[wr_lane].tap[{wr_pair, 1'b1}] <= host_pd_wr_data_i[2*PD_COEF_W-1:PD_COEF_W];
      end else begin
        unique case (wr_dec.index[1:0])
          INDEX_SOURCE[1:0]: shadow_q[wr_lane].source[wr_dec.source].select <= wr_select;
          INDEX_XT_LO[1:0]: begin
            shadow_q[wr_lane].source[wr_dec.source].tap[0] <= host_pd_wr_data_i[PD_COEF_W-1:0];
            shadow_q[wr_lane].source[wr_dec.source].tap[1] <=
                host_pd_wr_data_i[2*PD_COEF_W-1:PD_COEF_W];
          end
          INDEX_XT_HI[1:0]: begin
            shadow_q[wr_lane].source[wr_dec.source].tap[2] <= host_pd_wr_data_i[PD_COEF_W-1:0];
            shadow_q[wr_lane].source[wr_dec.source].tap[3] <=
                host_pd_wr_data_i[2*PD_COEF_W-1:PD_COEF_W];
          end
          default: ;
        endcase
      end
    end
  end

  // a commit is held for a cycle and decoded while it waits, so that the pulse to the lanes
  // leaves a register in the cycle of its handshake. the port takes the held write in the next
  // cycle for certain, since the master keeps it stable and the response channel is free then
  assign commit_ahead = host_pd_wr_offer_i && wr_dec.commit && !commit_ready_q && host_pd_wr_free_i;
  assign pd_host_wr_hold_o = wr_dec.commit && !commit_ready_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commit_ready_q <= 1'b0;
      commit_q <= '0;
    end else begin
      commit_ready_q <= commit_ahead;
      commit_q <= (commit_ahead && host_pd_wr_ok_i) ? host_pd_wr_data_i[N_OUT-1:0] : '0;
    end
  end

  // clip clears act in the cycle after the write
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clip_clear_q <= '0;
    end else begin
      clip_clear_q <= (host_pd_wr_i && wr_dec.clip) ? host_pd_wr_data_i[N_OUT-1:0] : '0;
    end
  end

  // sticky clip, a clip in the clear cycle wins
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clip_q <= '0;
    end else begin
      clip_q <= (clip_q & ~clip_clear_q) | lane_host_clip_i;
    end
  end

  // readback of the shadow sets
  always_comb begin
    pd_host_rd_hit_o  = rd_dec.lane_reg || rd_dec.commit || rd_dec.clip;
    pd_host_rd_data_o = '0;
    if (rd_dec.clip) begin
      pd_host_rd_data_o[N_OUT-1:0] = clip_q;
    end else if (rd_dec.lane_reg) begin
      if (!rd_dec.index[INDEX_W-1]) begin
        pd_host_rd_data_o = {
          shadow_q[rd_lane].tap[{rd_pair, 1'b1}], shadow_q[rd_lane].tap[{rd_pair, 1'b0}]
        };
      end else begin
        unique case (rd_dec.index[1:0])
          INDEX_SOURCE[1:0]: begin
            pd_host_rd_data_o[PD_LANE_W-1:0] = shadow_q[rd_lane].source[rd_dec.source].select.lane;
            pd_host_rd_data_o[SOURCE_ENABLE] =
                shadow_q[rd_lane].source[rd_dec.source].select.enable;
          end
          INDEX_XT_LO[1:0]: begin
            pd_host_rd_data_o = {
              shadow_q[rd_lane].source[rd_dec.source].tap[1],
              shadow_q[rd_lane].source[rd_dec.source].tap[0]
            };
          end
          INDEX_XT_HI[1:0]: begin
            pd_host_rd_data_o = {
              shadow_q[rd_lane].source[rd_dec.source].tap[3],
              shadow_q[rd_lane].source[rd_dec.source].tap[2]
            };
          end
          default: ;
        endcase
      end
    end
  end

  assign pd_host_clip_o = clip_q != '0;
  assign host_pd_set_o = shadow_q;
  assign host_pd_commit_o = commit_q;

endmodule
