`timescale 1ns / 1ps

module tb_reset
  import tmg_pkg::*;
#(
    parameter int unsigned N_OUT      = 8,
    parameter int unsigned N_RO       = 2,
    parameter int unsigned N_THR      = 8,
    parameter int unsigned IMEM_DEPTH = 4096
);

  localparam int unsigned RESET_CYCLES = 8;
  localparam int unsigned LEAVE_EDGES = 2;
  localparam int unsigned CHECK_CYCLES = 64;

  logic                                     clk = 1'b0;
  logic                                     rst_n = 1'b1;

  logic [                  AXIL_ADDR_W-1:0] s_axil_awaddr = '0;
  logic [                              2:0] s_axil_awprot = '0;
  logic                                     s_axil_awvalid = 1'b0;
  logic                                     s_axil_awready;
  logic [                  AXIL_DATA_W-1:0] s_axil_wdata = '0;
  logic [                AXIL_DATA_W/8-1:0] s_axil_wstrb = '0;
  logic                                     s_axil_wvalid = 1'b0;
  logic                                     s_axil_wready;
  logic [                              1:0] s_axil_bresp;
  logic                                     s_axil_bvalid;
  logic                                     s_axil_bready = 1'b1;
  logic [                  AXIL_ADDR_W-1:0] s_axil_araddr = '0;
  logic [                              2:0] s_axil_arprot = '0;
  logic                                     s_axil_arvalid = 1'b0;
  logic                                     s_axil_arready;
  logic [                  AXIL_DATA_W-1:0] s_axil_rdata;
  logic [                              1:0] s_axil_rresp;
  logic                                     s_axil_rvalid;
  logic                                     s_axil_rready = 1'b1;

  logic [                     AXI_ID_W-1:0] s_axi_awid = '0;
  logic [                   AXI_ADDR_W-1:0] s_axi_awaddr = '0;
  logic [                              7:0] s_axi_awlen = '0;
  logic [                              2:0] s_axi_awsize = '0;
  logic [                              1:0] s_axi_awburst = '0;
  logic                                     s_axi_awvalid = 1'b0;
  logic                                     s_axi_awready;
  logic [                   AXI_DATA_W-1:0] s_axi_wdata = '0;
  logic [                 AXI_DATA_W/8-1:0] s_axi_wstrb = '0;
  logic                                     s_axi_wlast = 1'b0;
  logic                                     s_axi_wvalid = 1'b0;
  logic                                     s_axi_wready;
  logic [                     AXI_ID_W-1:0] s_axi_bid;
  logic [                              1:0] s_axi_bresp;
  logic                                     s_axi_bvalid;
  logic                                     s_axi_bready = 1'b1;
  logic [                     AXI_ID_W-1:0] s_axi_arid = '0;
  logic [                   AXI_ADDR_W-1:0] s_axi_araddr = '0;
  logic [                              7:0] s_axi_arlen = '0;
  logic [                              2:0] s_axi_arsize = '0;
  logic [                              1:0] s_axi_arburst = '0;
  logic                                     s_axi_arvalid = 1'b0;
  logic                                     s_axi_arready;
  logic [                     AXI_ID_W-1:0] s_axi_rid;
  logic [                   AXI_DATA_W-1:0] s_axi_rdata;
  logic [                              1:0] s_axi_rresp;
  logic                                     s_axi_rlast;
  logic                                     s_axi_rvalid;
  logic                                     s_axi_rready = 1'b1;

  logic [                     RESULT_W-1:0] m_axis_tdata;
  logic                                     m_axis_tlast;
  logic                                     m_axis_tvalid;
  logic                                     m_axis_tready = 1'b1;
  logic [        N_OUT-1:0][DAC_WORD_W-1:0] dac_data_o;
  logic [         N_RO-1:0][ADC_WORD_W-1:0] adc_data_i = '0;
  logic [                     TRIGGERS-1:0] trig_i = '0;
  logic                                     sync_i = 1'b0;
  logic [                       TIME_W-1:0] timebase_o;
  logic                                     irq_o;

  tmg_top #(
      .N_OUT     (N_OUT),
      .N_RO      (N_RO),
      .N_THR     (N_THR),
      .IMEM_DEPTH(IMEM_DEPTH)
  ) dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_awprot (s_axil_awprot),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wstrb  (s_axil_wstrb),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_arprot (s_axil_arprot),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .s_axi_awid    (s_axi_awid),
      .s_axi_awaddr  (s_axi_awaddr),
      .s_axi_awlen   (s_axi_awlen),
      .s_axi_awsize  (s_axi_awsize),
      .s_axi_awburst (s_axi_awburst),
      .s_axi_awvalid (s_axi_awvalid),
      .s_axi_awready (s_axi_awready),
      .s_axi_wdata   (s_axi_wdata),
      .s_axi_wstrb   (s_axi_wstrb),
      .s_axi_wlast   (s_axi_wlast),
      .s_axi_wvalid  (s_axi_wvalid),
      .s_axi_wready  (s_axi_wready),
      .s_axi_bid     (s_axi_bid),
      .s_axi_bresp   (s_axi_bresp),
      .s_axi_bvalid  (s_axi_bvalid),
      .s_axi_bready  (s_axi_bready),
      .s_axi_arid    (s_axi_arid),
      .s_axi_araddr  (s_axi_araddr),
      .s_axi_arlen   (s_axi_arlen),
      .s_axi_arsize  (s_axi_arsize),
      .s_axi_arburst (s_axi_arburst),
      .s_axi_arvalid (s_axi_arvalid),
      .s_axi_arready (s_axi_arready),
      .s_axi_rid     (s_axi_rid),
      .s_axi_rdata   (s_axi_rdata),
      .s_axi_rresp   (s_axi_rresp),
      .s_axi_rlast   (s_axi_rlast),
      .s_axi_rvalid  (s_axi_rvalid),
      .s_axi_rready  (s_axi_rready),
      .m_axis_tdata  (m_axis_tdata),
      .m_axis_tlast  (m_axis_tlast),
      .m_axis_tvalid (m_axis_tvalid),
      .m_axis_tready (m_axis_tready),
      .dac_data_o    (dac_data_o),
      .adc_data_i    (adc_data_i),
      .trig_i        (trig_i),
      .sync_i        (sync_i),
      .timebase_o    (timebase_o),
      .irq_o         (irq_o)
  );

  always #1.5625 clk = ~clk;

  int errors = 0;

  task automatic check_known(string phase, int unsigned cycle);
    logic [31:0] control;
    control = {
      s_axil_awready,
      s_axil_wready,
      s_axil_bresp,
      s_axil_bvalid,
      s_axil_arready,
      s_axil_rresp,
      s_axil_rvalid,
      s_axi_awready,
      s_axi_wready,
      s_axi_bresp,
      s_axi_bvalid,
      s_axi_arready,
      s_axi_rresp,
      s_axi_rlast,
      s_axi_rvalid,
      m_axis_tvalid,
      m_axis_tlast,
      irq_o
    };
    if ($isunknown(control)) begin
      errors++;
      $error("%s, cycle %0d: control outputs unknown: lite %b%b %b%b %b %b%b memory %b%b %b%b %b %b%b%b stream %b%b irq %b",
             phase, cycle, s_axil_awready, s_axil_wready, s_axil_bresp, s_axil_bvalid,
             s_axil_arready, s_axil_rresp, s_axil_rvalid, s_axi_awready, s_axi_wready,
             s_axi_bresp, s_axi_bvalid, s_axi_arready, s_axi_rresp, s_axi_rlast, s_axi_rvalid,
             m_axis_tvalid, m_axis_tlast, irq_o);
    end
    if ($isunknown(timebase_o)) begin
      errors++;
      $error("%s, cycle %0d: timebase_o unknown: %h", phase, cycle, timebase_o);
    end
  endtask

  // every flop starts unknown, and rst_n falls before the first edge
  initial begin
    #0.1 rst_n = 1'b0;
    repeat (RESET_CYCLES) @(posedge clk);
    for (int unsigned cycle = 1; cycle <= 2; cycle++) begin
      #1 check_known("in reset", cycle);
      @(posedge clk);
    end
    @(negedge clk);
    rst_n = 1'b1;
    repeat (LEAVE_EDGES) @(posedge clk);

    for (int unsigned cycle = 0; cycle < CHECK_CYCLES; cycle++) begin
      #1 check_known("after reset", cycle);
      if (dac_data_o !== '0) begin
        errors++;
        $error("after reset, cycle %0d: dac_data_o is %h, not zero", cycle, dac_data_o);
      end
      @(posedge clk);
    end

    if (errors == 0) $display("PASS");
    else $display("FAIL: %0d errors", errors);
    $finish;
  end

endmodule
