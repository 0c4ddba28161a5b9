module host_pd_formal
  import tmg_pkg::*;
#(
    parameter int unsigned N_OUT = 3
) (
    input logic                   clk,
    input logic                   rst_n,
    // a write presented on the register port, AWVALID and WVALID together, with whole strobes
    // or not, and BREADY
    input logic                   write_valid_i,
    input logic [AXIL_ADDR_W-1:0] write_addr_i,
    input logic [AXIL_DATA_W-1:0] write_data_i,
    input logic                   write_strobe_whole_i,
    input logic                   bready_i,
    input logic [AXIL_ADDR_W-1:0] read_addr_i,
    input logic [      N_OUT-1:0] lane_clip_i
);

  // register map of the interface manual
  localparam int unsigned REG_COMMIT = 'h064;
  localparam int unsigned REG_CLIP = 'h068;
  localparam int unsigned LANE_BASE = 'h400;
  localparam int unsigned LANE_SPAN = 64;
  localparam int unsigned OFFSET_SOURCE = 'h20;
  localparam int unsigned OFFSET_XT_LO = 'h24;
  localparam int unsigned OFFSET_XT_HI = 'h28;
  localparam int unsigned OFFSET_HOLE = 'h2c;
  localparam int unsigned SOURCE_STRIDE = 'h10;
  localparam int unsigned ENABLE_BIT = 8;

  typedef struct packed {
    logic       hit;
    logic [3:0] lane;
    logic [5:0] offset;
  } access_t;

  logic started_q = 1'b0;

  // the write channel of tmg_host: closed in the first cycle after reset, one write taken at a
  // time, the next once the response is accepted, and a commit held as the predistorter asks
  logic alive_q;
  logic bvalid_q;
  logic write_offer;
  logic write_free;
  logic write_take;
  logic write_hold;

  // the write of the cycle before, which the master holds until it is taken
  logic reset_q;
  logic valid_q;
  logic taken_q;
  logic offered_q;
  logic [AXIL_ADDR_W-1:0] addr_q;
  logic [AXIL_DATA_W-1:0] data_q;
  logic strobe_q;

  logic host_pd_wr;
  logic wr_hit;
  logic wr_refuse;
  logic rd_hit;
  logic [AXIL_DATA_W-1:0] rd_data;
  logic clip_any;
  pd_set_t [N_OUT-1:0] host_pd_set;
  logic [N_OUT-1:0] host_pd_commit;

  // reference registers, written from the map
  pd_set_t [N_OUT-1:0] shadow_q;
  logic [N_OUT-1:0] clear_q;
  logic [N_OUT-1:0] clip_q;

  // the design's state of the cycle before, for the one-step rules
  pd_set_t [N_OUT-1:0] set_before_q;
  logic [N_OUT-1:0] clip_before_q;
  logic [N_OUT-1:0] clear_before_q;
  logic [N_OUT-1:0] commit_before_q;
  logic [N_OUT-1:0] lane_clip_q;
  logic refused_q;
  logic reset_before_q;

  access_t write_access;
  access_t read_access;
  logic write_commit;
  logic write_clip;
  logic read_commit;
  logic read_clip;
  logic write_source;
  logic expected_refuse;
  logic expected_commit_take;
  logic [N_OUT-1:0] expected_commit;
  logic [AXIL_DATA_W-1:0] expected_read;

  function automatic access_t lane_access(input logic [AXIL_ADDR_W-1:0] addr);
    access_t access;
    int unsigned offset;
    offset = int'(addr) - LANE_BASE;
    access.lane = 4'(offset / LANE_SPAN);
    access.offset = 6'(offset % LANE_SPAN);
    access.hit = int'(addr) >= LANE_BASE && int'(addr) < LANE_BASE + N_OUT * LANE_SPAN &&
        addr[1:0] == 2'b00 && access.offset != 6'(OFFSET_HOLE) &&
        access.offset != 6'(OFFSET_HOLE + SOURCE_STRIDE);
    return access;
  endfunction

  // the first cycle is a reset cycle, and a reset may come in any later one
  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) assume (!rst_n);
  end

  assign write_offer = rst_n && alive_q && write_valid_i;
  assign write_free  = !bvalid_q || bready_i;
  assign write_take  = write_offer && !bvalid_q && !write_hold;

  always_ff @(posedge clk) begin
    alive_q <= rst_n;
    if (!rst_n) begin
      bvalid_q <= 1'b0;
    end else if (write_take) begin
      bvalid_q <= 1'b1;
    end else if (bready_i) begin
      bvalid_q <= 1'b0;
    end
  end

  // a write once presented stays, unchanged, until it is taken
  always_ff @(posedge clk) begin
    reset_q <= !rst_n;
    valid_q <= write_valid_i;
    taken_q <= write_take;
    offered_q <= write_offer;
    addr_q <= write_addr_i;
    data_q <= write_data_i;
    strobe_q <= write_strobe_whole_i;
  end

  always_comb begin
    if (rst_n && started_q && !reset_q && valid_q && !taken_q) begin
      assume (write_valid_i && write_addr_i == addr_q && write_data_i == data_q &&
              write_strobe_whole_i == strobe_q);
    end
  end

  // the register port writes only with whole strobes and holds back a refused write, as tmg_host
  // does
  assign host_pd_wr = write_take && write_strobe_whole_i && !wr_refuse;

  tmg_host_pd #(
      .N_OUT(N_OUT)
  ) u_host_pd (
      .clk                (clk),
      .rst_n              (rst_n),
      .host_pd_wr_addr_i  (write_addr_i),
      .host_pd_wr_data_i  (write_data_i),
      .host_pd_wr_i       (host_pd_wr),
      .pd_host_wr_hit_o   (wr_hit),
      .pd_host_wr_refuse_o(wr_refuse),
      .host_pd_wr_offer_i (write_offer),
      .host_pd_wr_free_i  (write_free),
      .host_pd_wr_ok_i    (write_strobe_whole_i),
      .pd_host_wr_hold_o  (write_hold),
      .host_pd_rd_addr_i  (read_addr_i),
      .pd_host_rd_hit_o   (rd_hit),
      .pd_host_rd_data_o  (rd_data),
      .lane_host_clip_i   (lane_clip_i),
      .pd_host_clip_o     (clip_any),
      .host_pd_set_o      (host_pd_set),
      .host_pd_commit_o   (host_pd_commit)
  );

  // decode and refusal
  always_comb begin
    pd_select_t requested;

    write_access = lane_access(write_addr_i);
    read_access = lane_access(read_addr_i);
    write_commit = int'(write_addr_i) == REG_COMMIT;
    write_clip = int'(write_addr_i) == REG_CLIP;
    read_commit = int'(read_addr_i) == REG_COMMIT;
    read_clip = int'(read_addr_i) == REG_CLIP;
    write_source = write_access.hit && (write_access.offset == 6'(OFFSET_SOURCE) ||
        write_access.offset == 6'(OFFSET_SOURCE + SOURCE_STRIDE));
    requested.enable = write_data_i[ENABLE_BIT];
    requested.lane = write_data_i[PD_LANE_W-1:0];
    expected_refuse = write_source && requested.enable &&
        (requested.lane == write_access.lane || 32'(requested.lane) >= N_OUT);
    // a commit is taken in the first cycle in which the port would take another write and whose
    // previous cycle already had the write presented with the port open, and only there. the
    // pulse comes in that cycle, with the write's lanes for whole strobes and with none otherwise
    expected_commit_take = write_offer && write_commit && !bvalid_q && offered_q;
    expected_commit = (expected_commit_take && write_strobe_whole_i) ?
        write_data_i[N_OUT-1:0] : '0;
  end

  // shadow sets and clip bits
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int unsigned lane = 0; lane < N_OUT; lane++) begin
        shadow_q[lane] <= pd_identity_set();
      end
      clear_q <= '0;
      clip_q  <= '0;
    end else begin
      if (write_take && write_strobe_whole_i && write_access.hit && !expected_refuse) begin
        automatic int unsigned lane = int'(write_access.lane);
        automatic int unsigned offset = int'(write_access.offset);
        automatic int unsigned source = offset >= OFFSET_SOURCE + SOURCE_STRIDE ? 1 : 0;
        automatic int unsigned field = offset - OFFSET_SOURCE - source * SOURCE_STRIDE;
        if (offset < OFFSET_SOURCE) begin
          shadow_q[lane].tap[offset/2] <= write_data_i[PD_COEF_W-1:0];
          shadow_q[lane].tap[offset/2+1] <= write_data_i[2*PD_COEF_W-1:PD_COEF_W];
        end else if (field == 0) begin
          shadow_q[lane].source[source].select.enable <= write_data_i[ENABLE_BIT];
          shadow_q[lane].source[source].select.lane <= write_data_i[PD_LANE_W-1:0];
        end else begin
          automatic int unsigned tap = field == OFFSET_XT_HI - OFFSET_SOURCE ? 2 : 0;
          shadow_q[lane].source[source].tap[tap] <= write_data_i[PD_COEF_W-1:0];
          shadow_q[lane].source[source].tap[tap+1] <= write_data_i[2*PD_COEF_W-1:PD_COEF_W];
        end
      end
      clear_q <= (write_take && write_strobe_whole_i && write_clip) ?
          write_data_i[N_OUT-1:0] : '0;
      clip_q <= (clip_q & ~clear_q) | lane_clip_i;
    end
  end

  always_comb begin
    expected_read = '0;
    if (read_clip) begin
      expected_read[N_OUT-1:0] = clip_q;
    end else if (read_access.hit) begin
      automatic int unsigned lane = int'(read_access.lane);
      automatic int unsigned offset = int'(read_access.offset);
      automatic int unsigned source = offset >= OFFSET_SOURCE + SOURCE_STRIDE ? 1 : 0;
      automatic int unsigned field = offset - OFFSET_SOURCE - source * SOURCE_STRIDE;
      if (offset < OFFSET_SOURCE) begin
        expected_read = {shadow_q[lane].tap[offset/2+1], shadow_q[lane].tap[offset/2]};
      end else if (field == 0) begin
        expected_read[ENABLE_BIT] = shadow_q[lane].source[source].select.enable;
        expected_read[PD_LANE_W-1:0] = shadow_q[lane].source[source].select.lane;
      end else begin
        automatic int unsigned tap = field == OFFSET_XT_HI - OFFSET_SOURCE ? 2 : 0;
        expected_read = {
          shadow_q[lane].source[source].tap[tap+1], shadow_q[lane].source[source].tap[tap]
        };
      end
    end
  end

  always_ff @(posedge clk) begin
    set_before_q <= host_pd_set;
    clip_before_q <= u_host_pd.clip_q;
    clear_before_q <= u_host_pd.clip_clear_q;
    commit_before_q <= host_pd_commit;
    lane_clip_q <= lane_clip_i;
    refused_q <= write_take && wr_refuse;
    reset_before_q <= !rst_n;
  end

  // port responses
  always_comb begin
    if (rst_n) begin
      assert (wr_refuse == expected_refuse);
      assert (wr_hit == (write_access.hit || write_commit || write_clip));
      assert (rd_hit == (read_access.hit || read_commit || read_clip));
      assert (rd_data == expected_read);
      assert (clip_any == (u_host_pd.clip_q != '0));
    end
  end

  // commit acceptance. a write to any other address is never held
  always_comb begin
    if (rst_n) begin
      assert ((write_take && write_commit) == expected_commit_take);
      assert (host_pd_commit == expected_commit);
      assert (write_commit || !write_hold);
    end
  end

  // register rules
  always_comb begin
    if (rst_n) begin
      assert (host_pd_set == shadow_q);
      assert (u_host_pd.clip_clear_q == clear_q);
      assert (u_host_pd.clip_q == clip_q);
      if (refused_q && !reset_before_q) begin
        assert (host_pd_set == set_before_q);
      end
      // the lanes copy the shadow set in the cycle after the pulse, so it holds still then
      if (commit_before_q != '0 && !reset_before_q) begin
        assert (host_pd_set == set_before_q);
      end
      for (int unsigned lane = 0; lane < N_OUT; lane++) begin
        for (int unsigned source = 0; source < PD_SOURCES; source++) begin
          assert (!host_pd_set[lane].source[source].select.enable ||
              (host_pd_set[lane].source[source].select.lane != PD_LANE_W'(lane) &&
               32'(host_pd_set[lane].source[source].select.lane) < N_OUT));
        end
        if (!reset_before_q) begin
          if (lane_clip_q[lane]) assert (u_host_pd.clip_q[lane]);
          if (clip_before_q[lane] && !clear_before_q[lane]) assert (u_host_pd.clip_q[lane]);
          if (clear_before_q[lane] && !lane_clip_q[lane]) assert (!u_host_pd.clip_q[lane]);
          if (!clip_before_q[lane] && !lane_clip_q[lane]) assert (!u_host_pd.clip_q[lane]);
        end
      end
    end
  end

endmodule
