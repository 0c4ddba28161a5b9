`timescale 1ns / 1ps

module tb
  import tmg_tb_pkg::*;
#(
    parameter int unsigned N_OUT      = 8,
    parameter int unsigned N_RO       = 2,
    parameter int unsigned N_THR      = 8,
    parameter int unsigned IMEM_DEPTH = 4096
);

  localparam int unsigned ADC_DEPTH = 1 << 17;
  localparam int unsigned DRAIN_QUIET = 64;

  logic                                clk = 1'b0;
  logic                                rst_n = 1'b1;

  // register port
  logic [  LITE_ADDR_W-1:0]            s_axil_awaddr;
  logic [              2:0]            s_axil_awprot;
  logic                                s_axil_awvalid;
  logic                                s_axil_awready;
  logic [  LITE_DATA_W-1:0]            s_axil_wdata;
  logic [LITE_DATA_W/8-1:0]            s_axil_wstrb;
  logic                                s_axil_wvalid;
  logic                                s_axil_wready;
  logic [              1:0]            s_axil_bresp;
  logic                                s_axil_bvalid;
  logic                                s_axil_bready;
  logic [  LITE_ADDR_W-1:0]            s_axil_araddr;
  logic [              2:0]            s_axil_arprot;
  logic                                s_axil_arvalid;
  logic                                s_axil_arready;
  logic [  LITE_DATA_W-1:0]            s_axil_rdata;
  logic [              1:0]            s_axil_rresp;
  logic                                s_axil_rvalid;
  logic                                s_axil_rready;

  // memory port
  logic [     MEM_ID_W-1:0]            s_axi_awid;
  logic [   MEM_ADDR_W-1:0]            s_axi_awaddr;
  logic [              7:0]            s_axi_awlen;
  logic [              2:0]            s_axi_awsize;
  logic [              1:0]            s_axi_awburst;
  logic                                s_axi_awvalid;
  logic                                s_axi_awready;
  logic [   MEM_DATA_W-1:0]            s_axi_wdata;
  logic [ MEM_DATA_W/8-1:0]            s_axi_wstrb;
  logic                                s_axi_wlast;
  logic                                s_axi_wvalid;
  logic                                s_axi_wready;
  logic [     MEM_ID_W-1:0]            s_axi_bid;
  logic [              1:0]            s_axi_bresp;
  logic                                s_axi_bvalid;
  logic                                s_axi_bready;
  logic [     MEM_ID_W-1:0]            s_axi_arid;
  logic [   MEM_ADDR_W-1:0]            s_axi_araddr;
  logic [              7:0]            s_axi_arlen;
  logic [              2:0]            s_axi_arsize;
  logic [              1:0]            s_axi_arburst;
  logic                                s_axi_arvalid;
  logic                                s_axi_arready;
  logic [     MEM_ID_W-1:0]            s_axi_rid;
  logic [   MEM_DATA_W-1:0]            s_axi_rdata;
  logic [              1:0]            s_axi_rresp;
  logic                                s_axi_rlast;
  logic                                s_axi_rvalid;
  logic                                s_axi_rready;

  // stream, converters, timing
  logic [     RECORD_W-1:0]            m_axis_tdata;
  logic                                m_axis_tlast;
  logic                                m_axis_tvalid;
  logic                                m_axis_tready;
  logic [        N_OUT-1:0][DAC_W-1:0] dac_data_o;
  logic [         N_RO-1:0][ADC_W-1:0] adc_data_i;
  logic [       TRIG_W-1:0]            trig_i;
  logic                                sync_i;
  logic [   TIMEBASE_W-1:0]            timebase_o;
  logic                                irq_o;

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

  // 320 MHz
  always #1.5625 clk = ~clk;

  int errors = 0;
  longint unsigned cycle = 0;
  // Case cycles count from the cycle in which the restarted timebase first
  // shows zero, so they go on counting through timebase loads.
  longint case_origin = -1;
  longint unsigned max_cycles = 200000;
  bit traffic_kill = 1'b0;

  function automatic void fail(string message);
    errors++;
    $error("%s", message);
  endfunction

  task automatic expect_value(string what, logic [31:0] seen, logic [31:0] expected);
    if (seen !== expected) fail($sformatf("%s: expected %08h, seen %08h", what, expected, seen));
  endtask

  task automatic expect_resp(string what, logic [1:0] seen, logic [1:0] expected);
    if (seen !== expected)
      fail($sformatf("%s: expected response %0d, seen %0d", what, expected, seen));
  endtask

  // watchdog
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > max_cycles) $fatal(1, "watchdog: no end after %0d cycles", max_cycles);
  end

  // reset quiet check
  // The first edge is not judged: flops that start from random values see
  // no falling reset edge if their synchronized reset already starts low.
  // The readies and valids can first rise after the third edge of the
  // release, so they are judged low at the first three edges as well.
  bit   reset_seen = 1'b0;
  logic rst_sampled_q = 1'b0;
  int   release_edges = 0;
  always @(negedge rst_n) reset_seen = 1'b1;
  always @(posedge clk) begin
    if (reset_seen && cycle > 0 && (!rst_n || !rst_sampled_q || release_edges < 3)) begin
      if (s_axil_awready || s_axil_wready || s_axil_bvalid || s_axil_arready || s_axil_rvalid
          || s_axi_awready || s_axi_wready || s_axi_bvalid || s_axi_arready || s_axi_rvalid
          || m_axis_tvalid)
        fail($sformatf(
             {
               "ready or valid output high in reset or in the three cycles after it (cycle %0d):",
               " lite %b%b%b%b%b memory %b%b%b%b%b stream %b"
             },
             cycle,
             s_axil_awready,
             s_axil_wready,
             s_axil_bvalid,
             s_axil_arready,
             s_axil_rvalid,
             s_axi_awready,
             s_axi_wready,
             s_axi_bvalid,
             s_axi_arready,
             s_axi_rvalid,
             m_axis_tvalid
             ));
    end
    rst_sampled_q <= rst_n;
    release_edges <= !rst_n ? 0 : release_edges < 3 ? release_edges + 1 : release_edges;
  end

  // response queues
  logic [MEM_ID_W+1:0] mem_b_queue[$];
  logic [MEM_ID_W+MEM_DATA_W+2:0] mem_r_queue[$];
  longint mem_r_cycle_queue[$];

  always @(posedge clk) begin
    if (rst_n) begin
      if (s_axi_bvalid && s_axi_bready) mem_b_queue.push_back({s_axi_bid, s_axi_bresp});
      if (s_axi_rvalid && s_axi_rready) begin
        mem_r_queue.push_back({s_axi_rid, s_axi_rlast, s_axi_rresp, s_axi_rdata});
        mem_r_cycle_queue.push_back(case_cycle_now());
      end
    end
  end

  task automatic idle_ports();
    s_axil_awaddr <= '0;
    s_axil_awprot <= '0;
    s_axil_awvalid <= 1'b0;
    s_axil_wdata <= '0;
    s_axil_wstrb <= '0;
    s_axil_wvalid <= 1'b0;
    s_axil_bready <= 1'b1;
    s_axil_araddr <= '0;
    s_axil_arprot <= '0;
    s_axil_arvalid <= 1'b0;
    s_axil_rready <= 1'b1;
    s_axi_awid <= '0;
    s_axi_awaddr <= '0;
    s_axi_awlen <= '0;
    s_axi_awsize <= '0;
    s_axi_awburst <= '0;
    s_axi_awvalid <= 1'b0;
    s_axi_wdata <= '0;
    s_axi_wstrb <= '0;
    s_axi_wlast <= 1'b0;
    s_axi_wvalid <= 1'b0;
    s_axi_bready <= 1'b1;
    s_axi_arid <= '0;
    s_axi_araddr <= '0;
    s_axi_arlen <= '0;
    s_axi_arsize <= '0;
    s_axi_arburst <= '0;
    s_axi_arvalid <= 1'b0;
    s_axi_rready <= 1'b1;
  endtask

  // rst_n alone; returns just after the first rising edge after release, so
  // a valid driven by the caller is seen at the second edge. The cycle that
  // this edge ends is release_cycle, and the port can first take an access
  // three cycles later.
  longint release_cycle = -1;

  task automatic reset_block(int cycles_low = 8);
    traffic_kill = 1'b1;
    @(negedge clk);
    rst_n = 1'b0;
    idle_ports();
    repeat (cycles_low) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    @(posedge clk);
    release_cycle = longint'(cycle);
    mem_b_queue.delete();
    mem_r_queue.delete();
    mem_r_cycle_queue.delete();
    traffic_kill = 1'b0;
  endtask

  // AXI4-Lite master
  // Each channel serves its accesses in order. The next access goes out in
  // the cycle after the previous handshake at the earliest, while that
  // response is still offered, so the port can take one every second cycle.
  // An access with a target cycle is presented so that its handshake falls
  // in that cycle, and fails the test where it does not.
  lite_access write_queue[$];
  lite_access write_open = null;
  lite_access write_answer[$];
  lite_access read_queue[$];
  lite_access read_open = null;
  lite_access read_answer[$];
  event lite_write_handshake;
  event lite_done;
  int lite_write_latency = 0;
  // cycle and timebase of the last write handshake, taken at its edge, because a process woken
  // by lite_write_handshake may run before or after that edge's updates
  longint lite_write_cycle = -1;
  logic [TIMEBASE_W-1:0] lite_write_timebase;

  // cycle in the words of a message, as a case cycle once a case counts
  function automatic string cycle_text(longint value);
    if (case_origin < 0) return $sformatf("cycle %0d", value);
    return $sformatf("case cycle %0d", value - case_origin);
  endfunction

  // The port takes an access in the first cycle in which it is presented and
  // no response of its channel is offered. An access therefore goes out in
  // its target cycle, or in the cycle before while a response is offered
  // then. A PD_COMMIT write is taken one cycle after it is first presented,
  // so it always goes out in the cycle before its target.
  function automatic longint present_cycle(lite_access access, logic response_offered);
    if (access.write && access.addr == REG_PD_COMMIT) return access.target - 1;
    return access.target - longint'(response_offered === 1'b1);
  endfunction

  function automatic bit present_now(lite_access access, logic response_offered);
    longint latest;
    if (access.target < 0) return 1'b1;
    latest = present_cycle(access, response_offered);
    if (longint'(cycle) > latest) begin
      fail($sformatf("timed %s %03h for %s comes too late", access.write ? "write" : "read",
                     access.addr, cycle_text(access.target)));
      return 1'b1;
    end
    return longint'(cycle) == latest;
  endfunction

  function automatic void lite_kill_all();
    lite_access all[$];
    all = {write_queue, write_answer, read_queue, read_answer};
    if (write_open != null) all.push_back(write_open);
    if (read_open != null) all.push_back(read_open);
    foreach (all[k]) begin
      all[k].killed = 1'b1;
      all[k].done   = 1'b1;
    end
    write_queue.delete();
    write_answer.delete();
    read_queue.delete();
    read_answer.delete();
    write_open = null;
    read_open  = null;
    if (all.size() > 0) ->lite_done;
  endfunction

  // presentation, half a cycle ahead of the edge that judges it
  always @(negedge clk) begin
    if (traffic_kill) begin
      lite_kill_all();
      s_axil_awvalid = 1'b0;
      s_axil_wvalid  = 1'b0;
      s_axil_arvalid = 1'b0;
    end else begin
      if (write_open == null) begin
        if (write_queue.size() > 0 && present_now(write_queue[0], s_axil_bvalid)) begin
          write_open = write_queue.pop_front();
          write_open.presented = longint'(cycle);
          s_axil_awaddr = write_open.addr;
          s_axil_wdata = write_open.data;
          s_axil_wstrb = write_open.strobe;
          s_axil_awvalid = 1'b1;
          s_axil_wvalid = 1'b1;
        end else begin
          s_axil_awvalid = 1'b0;
          s_axil_wvalid  = 1'b0;
        end
      end
      if (read_open == null) begin
        if (read_queue.size() > 0 && present_now(read_queue[0], s_axil_rvalid)) begin
          read_open = read_queue.pop_front();
          read_open.presented = longint'(cycle);
          s_axil_araddr = read_open.addr;
          s_axil_arvalid = 1'b1;
        end else s_axil_arvalid = 1'b0;
      end
    end
  end

  function automatic void lite_taken(lite_access access);
    access.handshake = longint'(cycle);
    if (access.target >= 0 && access.handshake != access.target)
      fail($sformatf("timed %s %03h for %s took its handshake in %s",
                     access.write ? "write" : "read", access.addr, cycle_text(access.target),
                     cycle_text(access.handshake)));
  endfunction

  // handshakes and responses
  always @(posedge clk) begin
    if (rst_n && !traffic_kill) begin
      if (s_axil_awvalid && s_axil_wvalid && (s_axil_awready || s_axil_wready)) begin
        if (!(s_axil_awready && s_axil_wready))
          fail($sformatf("AWREADY %b and WREADY %b apart in cycle %0d", s_axil_awready,
                         s_axil_wready, cycle));
        else if (write_open == null) fail($sformatf("write handshake in cycle %0d unasked", cycle));
        else begin
          lite_taken(write_open);
          lite_write_latency = int'(write_open.handshake - write_open.presented);
          lite_write_cycle = write_open.handshake;
          lite_write_timebase = timebase_o;
          if (write_open.addr == REG_CTRL)
            $display("CTRL write %08h handshake at timebase %0d (cycle %0d, time %0t)",
                     write_open.data, timebase_o, cycle, $time);
          write_answer.push_back(write_open);
          write_open = null;
          ->lite_write_handshake;
        end
      end
      if (s_axil_bvalid && s_axil_bready) begin
        if (write_answer.size() == 0)
          fail($sformatf("write response in cycle %0d for no write", cycle));
        else begin
          automatic lite_access access = write_answer.pop_front();
          access.resp = s_axil_bresp;
          access.done = 1'b1;
          ->lite_done;
        end
      end
      if (s_axil_arvalid && s_axil_arready) begin
        if (read_open == null) fail($sformatf("read handshake in cycle %0d unasked", cycle));
        else begin
          lite_taken(read_open);
          read_answer.push_back(read_open);
          read_open = null;
        end
      end
      if (s_axil_rvalid && s_axil_rready) begin
        if (read_answer.size() == 0) fail($sformatf("read data in cycle %0d for no read", cycle));
        else begin
          automatic lite_access access = read_answer.pop_front();
          access.resp = s_axil_rresp;
          access.data = s_axil_rdata;
          access.done = 1'b1;
          ->lite_done;
        end
      end
    end
  end

  // target is a cycle of the cycle counter, or -1 for the first the port takes
  function automatic lite_access lite_post(bit write, logic [15:0] addr, logic [31:0] data = '0,
                                           logic [3:0] strobe = '1, longint target = -1);
    lite_access access = new(write, addr, data, strobe, target);
    if (traffic_kill) begin
      access.killed = 1'b1;
      access.done   = 1'b1;
    end else if (write) write_queue.push_back(access);
    else read_queue.push_back(access);
    return access;
  endfunction

  task automatic lite_wait(lite_access access);
    while (!access.done) @(lite_done);
  endtask

  task automatic lite_write(input logic [15:0] addr, input logic [31:0] data,
                            output logic [1:0] resp, input logic [3:0] strobe = '1);
    lite_access access = lite_post(1'b1, addr, data, strobe);
    lite_wait(access);
    resp = access.resp;
  endtask

  task automatic lite_read(input logic [15:0] addr, output logic [31:0] data,
                           output logic [1:0] resp);
    lite_access access = lite_post(1'b0, addr);
    lite_wait(access);
    data = access.killed ? 'x : access.data;
    resp = access.resp;
  endtask

  task automatic reg_write(logic [15:0] addr, logic [31:0] data, logic [1:0] expected = OKAY);
    logic [1:0] resp;
    lite_write(addr, data, resp);
    expect_resp($sformatf("register write %03h", addr), resp, expected);
  endtask

  task automatic reg_read(input logic [15:0] addr, output logic [31:0] data,
                          input logic [1:0] expected = OKAY);
    logic [1:0] resp;
    lite_read(addr, data, resp);
    expect_resp($sformatf("register read %03h", addr), resp, expected);
  endtask

  task automatic reg_check(logic [15:0] addr, logic [31:0] expected, logic [31:0] mask = '1);
    logic [31:0] data;
    reg_read(addr, data);
    expect_value($sformatf("register %03h", addr), data & mask, expected & mask);
  endtask

  // AXI4 master
  task automatic mem_address(bit write, mem_burst burst);
    if (write) begin
      s_axi_awid <= burst.id;
      s_axi_awaddr <= burst.addr;
      s_axi_awlen <= 8'(burst.beats() - 1);
      s_axi_awsize <= burst.size;
      s_axi_awburst <= burst.kind;
      s_axi_awvalid <= 1'b1;
      do begin
        @(posedge clk);
        if (traffic_kill) return;
      end while (!s_axi_awready);
      burst.address_cycle = case_cycle_now();
      s_axi_awvalid <= 1'b0;
    end else begin
      s_axi_arid <= burst.id;
      s_axi_araddr <= burst.addr;
      s_axi_arlen <= 8'(burst.beats() - 1);
      s_axi_arsize <= burst.size;
      s_axi_arburst <= burst.kind;
      s_axi_arvalid <= 1'b1;
      do begin
        @(posedge clk);
        if (traffic_kill) return;
      end while (!s_axi_arready);
      burst.address_cycle = case_cycle_now();
      s_axi_arvalid <= 1'b0;
    end
  endtask

  task automatic mem_data(mem_burst burst);
    for (int k = 0; k < burst.beats(); k++) begin
      s_axi_wdata  <= burst.data[k];
      s_axi_wstrb  <= burst.strobe[k];
      s_axi_wlast  <= (k == burst.beats() - 1);
      s_axi_wvalid <= 1'b1;
      do begin
        @(posedge clk);
        if (traffic_kill) return;
      end while (!s_axi_wready);
      burst.beat_cycle.push_back(case_cycle_now());
      // one assignment per signal and step, so the next beat is not lost
      if (burst.gap > 0 || k == burst.beats() - 1) begin
        s_axi_wvalid <= 1'b0;
        s_axi_wlast  <= 1'b0;
      end
      repeat (burst.gap) begin
        @(posedge clk);
        if (traffic_kill) return;
      end
    end
  endtask

  task automatic mem_write(mem_burst burst);
    logic [MEM_ID_W+1:0] beat;
    burst.resp.delete();
    burst.beat_cycle.delete();
    fork
      mem_address(1'b1, burst);
      mem_data(burst);
    join
    if (traffic_kill) return;
    while (mem_b_queue.size() == 0) begin
      @(posedge clk);
      if (traffic_kill) return;
    end
    beat = mem_b_queue.pop_front();
    if (beat[MEM_ID_W+1:2] !== burst.id)
      fail($sformatf("write response id %0h for burst id %0h", beat[MEM_ID_W+1:2], burst.id));
    burst.resp.push_back(beat[1:0]);
  endtask

  task automatic mem_read(mem_burst burst);
    logic [MEM_ID_W+MEM_DATA_W+2:0] beat;
    burst.resp.delete();
    burst.beat_cycle.delete();
    mem_address(1'b0, burst);
    for (int k = 0; k < burst.beats(); k++) begin
      while (mem_r_queue.size() == 0) begin
        @(posedge clk);
        if (traffic_kill) return;
      end
      beat = mem_r_queue.pop_front();
      burst.beat_cycle.push_back(mem_r_cycle_queue.pop_front());
      burst.data[k] = beat[MEM_DATA_W-1:0];
      burst.resp.push_back(beat[MEM_DATA_W+1:MEM_DATA_W]);
      if (beat[MEM_DATA_W+2] !== (k == burst.beats() - 1))
        fail($sformatf("read %08h beat %0d: rlast %b", burst.addr, k, beat[MEM_DATA_W+2]));
      if (beat[MEM_ID_W+MEM_DATA_W+2:MEM_DATA_W+3] !== burst.id)
        fail($sformatf("read %08h beat %0d: wrong rid", burst.addr, k));
    end
  endtask

  task automatic mem_write_one(logic [31:0] addr, logic [127:0] data, logic [1:0] expected);
    mem_burst burst = new(addr, 1);
    burst.data[0] = data;
    mem_write(burst);
    expect_resp($sformatf("memory write %08h", addr), burst.resp[0], expected);
  endtask

  task automatic mem_read_one(input logic [31:0] addr, output logic [127:0] data,
                              input logic [1:0] expected);
    mem_burst burst = new(addr, 1);
    mem_read(burst);
    data = burst.data[0];
    expect_resp($sformatf("memory read %08h", addr), burst.resp[0], expected);
  endtask

  // result stream sink
  mailbox #(stream_record) stream_box = new();
  int stream_mode = 0;  // 0 random, 1 never ready, 2 always ready
  int stream_records = 0;
  logic [31:0] stream_lfsr = 32'h1;
  logic stream_hold_q = 1'b0;
  logic [RECORD_W-1:0] stream_data_q;
  integer result_fd = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      stream_hold_q <= 1'b0;
    end else begin
      if (stream_hold_q && (!m_axis_tvalid || m_axis_tdata !== stream_data_q))
        fail($sformatf("stream record withdrawn or changed before TREADY (cycle %0d)", cycle));
      if (m_axis_tvalid && m_axis_tlast !== 1'b1) fail("stream record without TLAST");
      if (m_axis_tvalid && m_axis_tready) begin
        stream_record record;
        record = new(m_axis_tdata, timebase_o);
        void'(stream_box.try_put(record));
        stream_records++;
        if (result_fd != 0) $fwrite(result_fd, "%032h %012h\n", m_axis_tdata, timebase_o);
      end
      stream_hold_q <= m_axis_tvalid && !m_axis_tready;
      stream_data_q <= m_axis_tdata;
    end
    stream_lfsr <= {
      stream_lfsr[30:0], stream_lfsr[31] ^ stream_lfsr[21] ^ stream_lfsr[1] ^ stream_lfsr[0]
    };
    case (stream_mode)
      1: m_axis_tready <= 1'b0;
      2: m_axis_tready <= 1'b1;
      default: m_axis_tready <= next_ready();
    endcase
  end

  bit dac_arm = 1'b0;

  function automatic longint case_cycle_now();
    return case_origin < 0 ? -1 : longint'(cycle) - case_origin;
  endfunction

  task automatic wait_case_cycle(longint value);
    while (case_cycle_now() != value) @(posedge clk);
  endtask

  // ADC model, row n carries the word of case cycle n, or of timebase 8n
  // outside a case
  logic [ADC_W-1:0] adc_memory[2*ADC_DEPTH];

  always_comb begin
    longint row;
    if (case_origin >= 0) row = longint'(cycle) - case_origin;
    else if (dac_arm && timebase_o == '0) row = 0;
    else if (timebase_o < TIMEBASE_W'(8 * ADC_DEPTH)) row = longint'(timebase_o) >> 3;
    else row = -1;
    for (int r = 0; r < N_RO; r++) begin
      if (row >= 0 && row < longint'(ADC_DEPTH)) adc_data_i[r] = adc_memory[r*ADC_DEPTH+int'(row)];
      else adc_data_i[r] = '0;
    end
  end

  // DAC model
  bit dac_capture = 1'b0;
  longint unsigned dac_words = 0;
  longint unsigned dac_end = 0;
  integer dac_fd = 0;
  integer irq_fd = 0;
  logic irq_last = 1'b0;
  bit dac_zero_check = 1'b0;

  always @(posedge clk) begin
    if (dac_arm && timebase_o == '0) begin
      case_origin = longint'(cycle);
      dac_capture = 1'b1;
      dac_arm = 1'b0;
    end
    if (dac_capture && case_cycle_now() >= longint'(dac_end)) dac_capture = 1'b0;
    if (dac_capture) begin
      for (int lane = 0; lane < N_OUT; lane++) begin
        $fwrite(dac_fd, "%0d %012h %032h %0d\n", lane, timebase_o, dac_data_o[lane],
                case_cycle_now());
      end
      dac_words++;
      // irq_o in the first case cycle and wherever it changes
      if (irq_fd != 0 && (case_cycle_now() == 0 || irq_o !== irq_last))
        $fwrite(irq_fd, "%0d %b\n", case_cycle_now(), irq_o);
      irq_last = irq_o;
    end else if (dac_zero_check && rst_n) begin
      for (int lane = 0; lane < N_OUT; lane++)
      if (dac_data_o[lane] !== '0)
        fail($sformatf(
             "lane %0d: DAC word %032h before the run (timebase %012h)",
             lane,
             dac_data_o[lane],
             timebase_o
             ));
    end
  end

  task automatic wait_time(longint unsigned value);
    while (timebase_o != TIMEBASE_W'(value)) @(posedge clk);
  endtask

  task automatic wait_cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  // writes whose handshakes fall in given case cycles, all queued at once
  // so that each can go out while the response to the one before is offered
  typedef struct {
    lite_access access;
    logic [1:0] expected;
  } timed_write_t;

  timed_write_t timed_writes[$];

  function automatic void timed_write_post(logic [15:0] addr, logic [31:0] data, longint target,
                                           logic [1:0] expected = OKAY);
    timed_write_t write;
    write.access = lite_post(1'b1, addr, data, '1, case_origin + target);
    write.expected = expected;
    timed_writes.push_back(write);
  endfunction

  task automatic timed_writes_done();
    foreach (timed_writes[k]) begin
      lite_wait(timed_writes[k].access);
      if (!timed_writes[k].access.killed)
        expect_resp($sformatf("timed register write %03h", timed_writes[k].access.addr),
                    timed_writes[k].access.resp, timed_writes[k].expected);
    end
    timed_writes.delete();
  endtask

  task automatic timed_write(logic [15:0] addr, logic [31:0] data, longint target,
                             logic [1:0] expected = OKAY);
    timed_write_post(addr, data, target, expected);
    timed_writes_done();
  endtask

  // case run
  typedef struct {
    logic [15:0] addr;
    logic [31:0] data;
    longint when;
    logic [1:0] resp;
  } reg_write_t;

  logic [15:0] status_regs[10] = '{
      REG_STATUS,
      REG_LANE_FAULT,
      REG_RO_FAULT,
      REG_THREAD_FAULT,
      REG_MISC_FAULT,
      REG_THREAD_STATE,
      REG_RESULT_LEVEL,
      REG_RESULT_DROPS,
      REG_BANK_STATUS,
      REG_PD_CLIP
  };

  reg_write_t case_writes[$];
  reg_write_t case_triggers[$];
  longint case_syncs[$];

  // INCR bursts of up to 16 beats inside one 4 KiB page
  task automatic read_bursts(string path, output mem_burst bursts[$]);
    integer fd;
    int count;
    logic [31:0] addr;
    logic [127:0] data;
    mem_burst burst;
    bursts.delete();
    fd = $fopen(path, "r");
    if (fd == 0) return;
    while (!$feof(
        fd
    )) begin
      count = $fscanf(fd, "%h %h\n", addr, data);
      if (count != 2) break;
      if (burst != null && addr == burst.addr + 32'(16 * burst.beats()) && burst.beats() < 16
          && addr[11:0] != 12'h000) begin
        burst.data.push_back(data);
        burst.strobe.push_back('1);
      end else begin
        burst = new(addr, 1);
        burst.data[0] = data;
        burst.id = 4'(bursts.size());
        bursts.push_back(burst);
      end
    end
    $fclose(fd);
  endtask

  task automatic load_case(string stim, output mem_burst bursts[$]);
    integer fd;
    int count;
    bursts.delete();
    case_writes.delete();
    case_triggers.delete();
    case_syncs.delete();
    fd = $fopen({stim, "/mem.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open %s/mem.txt", stim);
    $fclose(fd);
    read_bursts({stim, "/mem.txt"}, bursts);

    fd = $fopen({stim, "/regs.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open %s/regs.txt", stim);
    while (!$feof(
        fd
    )) begin
      reg_write_t write;
      count = $fscanf(fd, "%h %h %d %d\n", write.addr, write.data, write.when, write.resp);
      if (count != 4) break;
      case_writes.push_back(write);
    end
    $fclose(fd);

    fd = $fopen({stim, "/trig.txt"}, "r");
    if (fd != 0) begin
      while (!$feof(
          fd
      )) begin
        reg_write_t trigger;
        count = $fscanf(fd, "%d %d\n", trigger.data, trigger.when);
        if (count != 2) break;
        case_triggers.push_back(trigger);
      end
      $fclose(fd);
    end

    fd = $fopen({stim, "/sync.txt"}, "r");
    if (fd != 0) begin
      while (!$feof(
          fd
      )) begin
        longint when;
        count = $fscanf(fd, "%d\n", when);
        if (count != 1) break;
        case_syncs.push_back(when);
      end
      $fclose(fd);
    end

    load_stream_stimulus(stim);

    for (int k = 0; k < 2 * ADC_DEPTH; k++) adc_memory[k] = '0;
    for (int r = 0; r < N_RO; r++) begin
      string name = $sformatf("%s/adc%0d.hex", stim, r);
      fd = $fopen(name, "r");
      if (fd != 0) begin
        $fclose(fd);
        $readmemh(name, adc_memory, r * ADC_DEPTH);
      end
    end
    for (int k = 0; k < 2 * ADC_DEPTH; k++) if ($isunknown(adc_memory[k])) adc_memory[k] = '0;
  endtask

  task automatic drive_triggers(longint limit = -1);
    foreach (case_triggers[k]) begin
      if (limit >= 0 && case_triggers[k].when >= limit) break;
      wait_case_cycle(case_triggers[k].when - 1);
      trig_i[case_triggers[k].data] <= 1'b1;
      wait_cycles(4);
      trig_i[case_triggers[k].data] <= 1'b0;
    end
  endtask

  // sync_i high for the one case cycle named
  task automatic drive_syncs(longint limit = -1);
    foreach (case_syncs[k]) begin
      if (limit >= 0 && case_syncs[k] >= limit) break;
      wait_case_cycle(case_syncs[k] - 1);
      sync_i <= 1'b1;
      @(posedge clk);
      sync_i <= 1'b0;
    end
  endtask

  // A waveform bank that is active refuses writes, so its bursts wait until
  // the case's own BANK_SEL write has moved the lane to the other bank.
  task automatic load_burst(mem_burst burst);
    mem_write(burst);
    foreach (burst.resp[j])
      if (burst.resp[j] !== OKAY)
        fail($sformatf("load burst at %08h: response %0d", burst.addr, burst.resp[j]));
  endtask

  task automatic load_idle_banks(mem_burst bursts[$], output mem_burst deferred[$]);
    logic [31:0] status;
    deferred.delete();
    reg_read(REG_BANK_STATUS, status);
    foreach (bursts[k]) begin
      logic [31:0] offset = bursts[k].addr - WAVE_BASE;
      if (bursts[k].addr >= WAVE_BASE && bursts[k].addr < WEIGHT_BASE
          && int'(offset[14]) == int'(status[5'(offset[18:15])]))
        deferred.push_back(bursts[k]);
      else load_burst(bursts[k]);
    end
  endtask

  task automatic load_active_banks(mem_burst deferred[$]);
    logic [31:0] status;
    if (deferred.size() == 0) return;
    do reg_read(REG_BANK_STATUS, status); while (status[15:8] != '0);
    foreach (deferred[k]) load_burst(deferred[k]);
  endtask

  // case cycles count from zero at the timebase load
  task automatic restart_timebase(longint capture_end);
    reg_write(REG_TB_LOAD_LO, '0);
    reg_write(REG_TB_LOAD_HI, '0);
    dac_end = capture_end;
    case_origin = -1;
    dac_arm = 1'b1;
    reg_write(REG_TB_CTRL, TB_LOAD_NOW);
    while (!dac_capture) @(posedge clk);
    dac_zero_check = 1'b0;
  endtask

  task automatic run_case();
    string stim;
    string out;
    longint cycles;
    mem_burst bursts[$];
    mem_burst late_bursts[$];
    if (!$value$plusargs("stim=%s", stim)) $fatal(1, "no +stim=DIR");
    if (!$value$plusargs("out=%s", out)) out = stim;
    if (!$value$plusargs("cycles=%d", cycles)) $fatal(1, "no +cycles=N");
    load_case(stim, bursts);
    $display("case read: %0d bursts, %0d register writes, %0d cycles", bursts.size(),
             case_writes.size(), cycles);
    max_cycles = 40 * bursts.size() + 8 * case_writes.size() + 2 * cycles + 10000;

    dac_fd = $fopen({out, "/dac_seen.txt"}, "w");
    irq_fd = $fopen({out, "/irq_trace.txt"}, "w");
    result_fd = $fopen({out, "/results_seen.txt"}, "w");
    reset_block();
    dac_zero_check = 1'b1;

    // memories, then registers in order, then the banks that were active
    load_idle_banks(bursts, late_bursts);
    $display("memories loaded: %0d bursts (timebase %0d)", bursts.size(), timebase_o);
    foreach (case_writes[k])
      if (case_writes[k].when < 0) reg_write(case_writes[k].addr, case_writes[k].data);
    load_active_banks(late_bursts);
    $display("registers written (timebase %0d)", timebase_o);

    restart_timebase(cycles);

    fork
      drive_triggers();
      drive_syncs();
      drive_reads(out);
    join_none
    foreach (case_writes[k])
      if (case_writes[k].when >= 0)
        timed_write_post(case_writes[k].addr, case_writes[k].data, case_writes[k].when,
                         case_writes[k].resp);
    timed_writes_done();
    while (dac_capture) @(posedge clk);

    drain_stream();
    write_status(out);
    $fclose(dac_fd);
    $fclose(irq_fd);
    irq_fd = 0;
    $fclose(result_fd);
    $display("case done: %0d DAC words a lane, %0d records, %0d errors", dac_words, stream_records,
             errors);
  endtask


  // random programs
  // A plan runs segments one after another. A segment can be cut by rst_n or
  // by CTRL.ABORT at a given cycle, and the next one then starts on the block
  // as the cut left it.
  localparam int CUT_NONE = 0;
  localparam int CUT_RESET = 1;
  localparam int CUT_ABORT = 2;

  typedef struct {
    longint when;
    int feature;
    int lane;
  } mark_t;

  mark_t marks[$];
  bit [MARK_KINDS-1:0] mark_seen;
  // the marks seen so far, printed after each segment, since not every
  // simulator reports cover points
  bit [MARK_KINDS-1:0] marks_hit = '0;
  always @(posedge clk) marks_hit <= marks_hit | mark_seen;
  bit cut_reset_now = 1'b0;
  bit cut_abort_now = 1'b0;
  bit plan_mode = 1'b0;

  function automatic bit mute_mark(int feature);
    return feature == MARK_LOAD_MUTE || feature == MARK_PD_COMMIT_COLLISION
        || feature == MARK_PD_COMMIT_LANE_EN;
  endfunction

  // a mark is seen in its case cycle, and a mark that names a lane only
  // when that lane's DAC word is not zero, or for a mute when it is zero
  always @(posedge clk) begin
    mark_seen <= '0;
    if (dac_capture) begin
      while (marks.size() > 0 && marks[0].when < case_cycle_now()) void'(marks.pop_front());
      while (marks.size() > 0 && marks[0].when == case_cycle_now()) begin
        // automatic, or the initializer runs once at time zero and the loop never pops
        automatic mark_t mark = marks.pop_front();
        if (mark.lane < 0 || (mark.lane < N_OUT
            && (dac_data_o[mark.lane] == '0) == mute_mark(mark.feature)))
          mark_seen[mark.feature] <= 1'b1;
      end
    end
  end

  c_random_pair : cover property (@(posedge clk) mark_seen[MARK_PAIR]);
  c_random_retune : cover property (@(posedge clk) mark_seen[MARK_RETUNE]);
  c_random_equal_time : cover property (@(posedge clk) mark_seen[MARK_EQUAL_TIME]);
  c_random_offset7 : cover property (@(posedge clk) mark_seen[MARK_OFFSET7]);
  c_random_interp16 : cover property (@(posedge clk) mark_seen[MARK_INTERP16]);
  c_random_late : cover property (@(posedge clk) mark_seen[MARK_LATE]);
  c_random_collision : cover property (@(posedge clk) mark_seen[MARK_COLLISION]);
  c_random_adjacent_windows : cover property (@(posedge clk) mark_seen[MARK_ADJACENT_WINDOWS]);
  c_random_overlap_window : cover property (@(posedge clk) mark_seen[MARK_OVERLAP_WINDOW]);
  c_random_brr_taken : cover property (@(posedge clk) mark_seen[MARK_BRR_TAKEN]);
  c_random_brr_not_taken : cover property (@(posedge clk) mark_seen[MARK_BRR_NOT_TAKEN]);
  c_random_wait_wake : cover property (@(posedge clk) mark_seen[MARK_WAIT_WAKE]);
  c_random_timer : cover property (@(posedge clk) mark_seen[MARK_TIMER]);
  c_random_trigger : cover property (@(posedge clk) mark_seen[MARK_TRIGGER]);
  c_random_reaction : cover property (@(posedge clk) mark_seen[MARK_REACTION]);
  c_random_event_overflow : cover property (@(posedge clk) mark_seen[MARK_EVENT_OVERFLOW]);
  c_random_load_forward : cover property (@(posedge clk) mark_seen[MARK_LOAD_FORWARD]);
  c_random_load_backward : cover property (@(posedge clk) mark_seen[MARK_LOAD_BACKWARD]);
  c_random_load_sync : cover property (@(posedge clk) mark_seen[MARK_LOAD_SYNC]);
  c_random_load_cut : cover property (@(posedge clk) mark_seen[MARK_LOAD_CUT]);
  c_random_host_wave_done : cover property (@(posedge clk) mark_seen[MARK_HOST_WAVE_DONE]);
  c_random_host_wave_refused : cover property (@(posedge clk) mark_seen[MARK_HOST_WAVE_REFUSED]);
  c_random_host_weight_done : cover property (@(posedge clk) mark_seen[MARK_HOST_WEIGHT_DONE]);
  c_random_host_weight_refused : cover property (@(posedge clk)
      mark_seen[MARK_HOST_WEIGHT_REFUSED]);
  c_random_stream_stall : cover property (@(posedge clk) plan_mode && m_axis_tvalid && !m_axis_tready);
  c_random_reset_busy : cover property (@(posedge clk)
      cut_reset_now && (m_axis_tvalid || dac_data_o != '0));
  c_random_abort_busy : cover property (@(posedge clk)
      cut_abort_now && (m_axis_tvalid || dac_data_o != '0));
  c_random_result_overflow : cover property (@(posedge clk)
      mark_seen[MARK_RESULT_OVERFLOW] && m_axis_tvalid && !m_axis_tready);
  c_random_illegal : cover property (@(posedge clk) mark_seen[MARK_ILLEGAL]);
  c_random_host_imem_refused : cover property (@(posedge clk) mark_seen[MARK_HOST_IMEM_REFUSED]);
  c_random_host_run_edge : cover property (@(posedge clk) mark_seen[MARK_HOST_RUN_EDGE]);
  c_random_host_abort_edge : cover property (@(posedge clk) mark_seen[MARK_HOST_ABORT_EDGE]);
  c_random_host_bank_sel_edge : cover property (@(posedge clk)
      mark_seen[MARK_HOST_BANK_SEL_EDGE]);
  c_random_load_mute : cover property (@(posedge clk) mark_seen[MARK_LOAD_MUTE]);
  c_random_pd_commit_mid : cover property (@(posedge clk) mark_seen[MARK_PD_COMMIT_MID]);
  c_random_pd_source_move : cover property (@(posedge clk) mark_seen[MARK_PD_SOURCE_MOVE]);
  c_random_pd_clip : cover property (@(posedge clk) mark_seen[MARK_PD_CLIP]);
  c_random_pd_shadow_next : cover property (@(posedge clk) mark_seen[MARK_PD_SHADOW_NEXT]);
  c_random_pd_commit_collision : cover property (@(posedge clk)
      mark_seen[MARK_PD_COMMIT_COLLISION]);
  c_random_pd_commit_lane_en : cover property (@(posedge clk) mark_seen[MARK_PD_COMMIT_LANE_EN]);
  c_random_pd_commit_clear : cover property (@(posedge clk) mark_seen[MARK_PD_COMMIT_CLEAR]);
  c_random_pd_commit_abort : cover property (@(posedge clk) mark_seen[MARK_PD_COMMIT_ABORT]);

  task automatic load_marks(string stim);
    integer fd;
    mark_t mark;
    marks.delete();
    fd = $fopen({stim, "/marks.txt"}, "r");
    if (fd == 0) return;
    while ($fscanf(fd, "%d %d %d\n", mark.when, mark.feature, mark.lane) == 3)
      marks.push_back(mark);
    $fclose(fd);
  endtask

  task automatic drain_stream();
    int quiet = 0;
    while (quiet < DRAIN_QUIET) begin
      @(posedge clk);
      quiet = m_axis_tvalid ? 0 : quiet + 1;
    end
  endtask

  task automatic write_status(string out);
    integer reg_fd = $fopen({out, "/regs_seen.txt"}, "w");
    foreach (status_regs[k]) begin
      logic [31:0] value;
      logic [ 1:0] resp;
      lite_read(status_regs[k], value, resp);
      $fwrite(reg_fd, "%03h %08h %0d\n", status_regs[k], value, resp);
    end
    $fclose(reg_fd);
    write_irq(out);
  endtask

  // host bursts in mid-run, one line each in host.txt: cycle, 1 for a write
  // or 0 for a read, address, beats and the data of a write
  typedef struct {
    longint when;
    bit write;
    logic [31:0] addr;
    int beats;
    logic [127:0] data[$];
  } host_access_t;

  host_access_t host_accesses[$];
  host_access_t readback_regions[$];
  bit host_busy = 1'b0;

  task automatic load_host(string stim);
    integer fd;
    host_accesses.delete();
    readback_regions.delete();
    fd = $fopen({stim, "/readback.txt"}, "r");
    if (fd != 0) begin
      host_access_t region;
      while ($fscanf(fd, "%h %d\n", region.addr, region.beats) == 2)
        readback_regions.push_back(region);
      $fclose(fd);
    end
    fd = $fopen({stim, "/host.txt"}, "r");
    if (fd == 0) return;
    while (!$feof(
        fd
    )) begin
      host_access_t access;
      int kind;
      if ($fscanf(fd, "%d %d %h %d", access.when, kind, access.addr, access.beats) != 4) break;
      access.write = kind == 1;
      if (access.write)
        for (int k = 0; k < access.beats; k++) begin
          logic [127:0] data;
          void'($fscanf(fd, "%h", data));
          access.data.push_back(data);
        end
      host_accesses.push_back(access);
    end
    $fclose(fd);
  endtask

  // each burst puts its address out in its own case cycle
  task automatic drive_host(string out, longint limit);
    integer fd;
    if (host_accesses.size() == 0) return;
    host_busy = 1'b1;
    fd = $fopen({out, "/host_seen.txt"}, "w");
    foreach (host_accesses[k]) begin
      mem_burst burst;
      if (host_accesses[k].when >= limit) break;
      if (case_cycle_now() >= host_accesses[k].when)
        fail($sformatf("host burst for cycle %0d starts late", host_accesses[k].when));
      else wait_case_cycle(host_accesses[k].when - 1);
      burst = new(host_accesses[k].addr, host_accesses[k].beats);
      if (host_accesses[k].write) begin
        foreach (host_accesses[k].data[j]) burst.data[j] = host_accesses[k].data[j];
        mem_write(burst);
        if (traffic_kill) break;
        $fwrite(fd, "W %0d %08h %0d\n", host_accesses[k].when, burst.addr, burst.resp[0]);
      end else begin
        mem_read(burst);
        if (traffic_kill) break;
        foreach (burst.resp[j])
          $fwrite(fd, "R %0d %08h %0d %0d %032h\n", host_accesses[k].when, burst.addr, j,
                  burst.resp[j], burst.data[j]);
      end
      $fwrite(fd, "T %0d %0d -1 %0d\n", host_accesses[k].when, host_accesses[k].write,
              burst.address_cycle);
      foreach (burst.beat_cycle[j])
        $fwrite(fd, "T %0d %0d %0d %0d\n", host_accesses[k].when, host_accesses[k].write, j,
                burst.beat_cycle[j]);
    end
    $fclose(fd);
    host_busy = 1'b0;
  endtask

  // read-back after the program, one line a beat in back_seen.txt: pass, address,
  // beat, response and data. Every lane is first put back on the bank it was
  // loaded with, and the second pass follows an abort.
  task automatic read_back(string out, logic [31:0] bank_sel);
    integer fd;
    logic [31:0] status;
    if (readback_regions.size() == 0) return;
    reg_write(REG_BANK_SEL, bank_sel);
    do reg_read(REG_BANK_STATUS, status); while (status[15:8] != '0);
    fd = $fopen({out, "/back_seen.txt"}, "w");
    for (int pass = 1; pass <= 2; pass++) begin
      if (pass == 2) begin
        reg_write(REG_CTRL, CTRL_ABORT);
        wait_cycles(4);
      end
      foreach (readback_regions[k]) begin
        mem_burst burst = new(readback_regions[k].addr, readback_regions[k].beats);
        mem_read(burst);
        foreach (burst.resp[j])
          $fwrite(fd, "B %0d %08h %0d %0d %032h\n", pass, burst.addr, j, burst.resp[j],
                  burst.data[j]);
      end
    end
    $fclose(fd);
  endtask

  function automatic bit abort_listed(longint cut_cycle);
    foreach (case_writes[k])
      if (case_writes[k].when == cut_cycle && case_writes[k].addr == REG_CTRL
          && (case_writes[k].data & CTRL_ABORT) != 0)
        return 1'b1;
    return 1'b0;
  endfunction

  task automatic run_segment(string stim, string out, longint cycles, int cut_kind,
                             longint cut_cycle, int index, int previous_cut);
    mem_burst bursts[$];
    mem_burst late_bursts[$];
    longint limit;
    logic [31:0] bank_sel = '0;
    load_case(stim, bursts);
    load_marks(stim);
    load_host(stim);
    limit = cut_kind == CUT_NONE ? cycles : cut_cycle;
    $display("segment %0d: %0d bursts, %0d register writes, %0d cycles, cut %0d at %0d", index,
             bursts.size(), case_writes.size(), cycles, cut_kind, cut_cycle);
    max_cycles = cycle + 40 * bursts.size() + 8 * case_writes.size() + 2 * cycles + 10000;
    if (result_fd != 0) $fclose(result_fd);
    dac_fd = $fopen({out, "/dac_seen.txt"}, "w");
    irq_fd = $fopen({out, "/irq_trace.txt"}, "w");
    result_fd = $fopen({out, "/results_seen.txt"}, "w");
    dac_words = 0;

    // an abort keeps the registers and fault bits, so the shares are cleared
    // before the new ones, which the sum check would otherwise refuse, and
    // the interrupt enables as the next program expects them after reset
    if (index == 0) reset_block();
    if (previous_cut == CUT_ABORT) begin
      for (int t = 0; t < N_THR; t++) reg_write(reg_thread_share(t), '0);
      reg_write(REG_LANE_FAULT, '1);
      reg_write(REG_RO_FAULT, '1);
      reg_write(REG_THREAD_FAULT, '1);
      reg_write(REG_MISC_FAULT, '1);
      reg_write(REG_IRQ_EN, '0);
      // the predistorter's sets and CLIP survive the abort too, so every lane
      // gets the identity back, committed, as the next program expects
      if ($test$plusargs("pd")) begin
        for (int lane = 0; lane < N_OUT; lane++)
          for (int offset = 0; offset < PD_LANE_STRIDE; offset += 4)
            if (offset != PD_GAP_1 && offset != PD_GAP_2)
              reg_write(16'(REG_PD_TAP + PD_LANE_STRIDE * lane + offset),
                        offset == PD_MAIN_TAP ? PD_UNITY : '0);
        reg_write(REG_PD_COMMIT, (32'd1 << N_OUT) - 1);
        reg_write(REG_PD_CLIP, '1);
      end
    end
    dac_zero_check = 1'b1;

    load_idle_banks(bursts, late_bursts);
    foreach (case_writes[k])
      if (case_writes[k].when < 0) begin
        reg_write(case_writes[k].addr, case_writes[k].data);
        if (case_writes[k].addr == REG_BANK_SEL) bank_sel = case_writes[k].data;
      end

    load_active_banks(late_bursts);

    // the model knows the lanes after an abort, so capture goes on to the end
    restart_timebase(cut_kind == CUT_RESET ? cut_cycle : cycles);

    fork
      drive_triggers(limit - 16);
      drive_syncs(limit - 16);
      // the bursts of an aborted program go on across the abort
      drive_host(out, cut_kind == CUT_ABORT ? cycles : limit - 16);
      drive_reads(out, limit - 16);
    join_none
    // the runner gives an aborted program's writes as they are to be driven,
    // the abort and any writes around it included
    foreach (case_writes[k])
      if (case_writes[k].when >= 0 && (cut_kind == CUT_ABORT || case_writes[k].when < limit - 16))
        timed_write_post(case_writes[k].addr, case_writes[k].data, case_writes[k].when,
                         case_writes[k].resp);
    if (cut_kind == CUT_ABORT && !abort_listed(cut_cycle))
      timed_write_post(REG_CTRL, CTRL_ABORT, cut_cycle);

    case (cut_kind)
      CUT_ABORT: begin
        wait_case_cycle(cut_cycle + 1);
        cut_abort_now = 1'b1;
        @(posedge clk);
        cut_abort_now = 1'b0;
        dac_zero_check = 1'b1;
        timed_writes_done();
        while (dac_capture) @(posedge clk);
      end
      CUT_RESET: begin
        timed_writes_done();
        wait_case_cycle(cut_cycle);
        cut_reset_now = 1'b1;
        @(posedge clk);
        cut_reset_now = 1'b0;
        reset_block(4 + int'(cut_cycle % 13));
        // the reset loads the identity set, h4 = 1.0 in lane 0's third tap register
        if ($test$plusargs("pd")) begin
          logic [31:0] taps;
          reg_read(REG_PD_TAP_H4, taps);
          expect_value("PD_TAP of lane 0 in the first read after reset", taps, 32'h0000_4000);
        end
        wait_cycles(15);
        dac_zero_check = 1'b1;
      end
      default: begin
        timed_writes_done();
        while (dac_capture) @(posedge clk);
      end
    endcase
    drain_stream();
    if (host_busy) fail("host bursts still open at the end of the segment");
    write_status(out);
    if (cut_kind != CUT_RESET) read_back(out, bank_sel);
    $fclose(dac_fd);
    dac_fd = 0;
    $fclose(irq_fd);
    irq_fd = 0;
    $display("segment %0d done: %0d DAC words a lane, %0d records so far, %0d errors", index,
             dac_words, stream_records, errors);
    $display("marks seen so far: %s", mark_list(marks_hit));
  endtask

  function automatic string mark_list(bit [MARK_KINDS-1:0] hit);
    string text = "";
    for (int k = 0; k < MARK_KINDS; k++) begin
      mark_kind_t kind = mark_kind_t'(k);
      if (hit[k]) text = {text, text == "" ? "" : " ", kind.name()};
    end
    return text == "" ? "none" : text;
  endfunction

  task automatic run_plan(string plan);
    integer fd;
    string stims[$];
    string outs[$];
    longint lengths[$];
    int kinds[$];
    longint cuts[$];
    string stim;
    string out;
    longint cycles;
    int kind;
    longint cut;
    fd = $fopen(plan, "r");
    if (fd == 0) $fatal(1, "cannot open %s", plan);
    while ($fscanf(fd, "%s %s %d %d %d\n", stim, out, cycles, kind, cut) == 5) begin
      stims.push_back(stim);
      outs.push_back(out);
      lengths.push_back(cycles);
      kinds.push_back(kind);
      cuts.push_back(cut);
    end
    $fclose(fd);
    if (stims.size() == 0) $fatal(1, "empty plan %s", plan);
    plan_mode = 1'b1;
    foreach (stims[k])
      run_segment(stims[k], outs[k], lengths[k], kinds[k], cuts[k], k,
                  k == 0 ? CUT_NONE : kinds[k-1]);
    if (result_fd != 0) $fclose(result_fd);
    result_fd = 0;
    plan_mode = 1'b0;
  endtask

  // TREADY pattern of a case, one bit per case cycle from stim/tready.txt;
  // cycles past the file are ready
  logic ready_memory[ADC_DEPTH];
  bit ready_pattern_on = 1'b0;

  // TREADY for the next cycle: the case's pattern once its cycles count,
  // else ready three cycles in four
  function automatic logic next_ready();
    longint value = case_cycle_now() + 1;
    if (!ready_pattern_on || case_origin < 0) return stream_lfsr[1:0] != 2'b00;
    if (value >= longint'(ADC_DEPTH)) return 1'b1;
    return ready_memory[int'(value)];
  endfunction

  reg_write_t case_reads[$];

  task automatic load_stream_stimulus(string stim);
    integer fd;
    string name = {stim, "/tready.txt"};
    reg_write_t read;
    case_reads.delete();
    fd = $fopen({stim, "/reads.txt"}, "r");
    if (fd != 0) begin
      while ($fscanf(fd, "%h %d\n", read.addr, read.when) == 2) case_reads.push_back(read);
      $fclose(fd);
    end

    ready_pattern_on = 1'b0;
    fd = $fopen(name, "r");
    if (fd == 0) return;
    $fclose(fd);
    for (int k = 0; k < ADC_DEPTH; k++) ready_memory[k] = 1'b1;
    $readmemb(name, ready_memory);
    for (int k = 0; k < ADC_DEPTH; k++) if ($isunknown(ready_memory[k])) ready_memory[k] = 1'b1;
    ready_pattern_on = 1'b1;
  endtask

  // register reads whose address handshake falls in a given case cycle; the
  // read channel is apart from the writes, so this runs beside them
  task automatic drive_reads(string out, longint limit = -1);
    integer fd;
    lite_access reads[$];
    if (case_reads.size() == 0) return;
    foreach (case_reads[k]) begin
      if (limit >= 0 && case_reads[k].when >= limit) break;
      reads.push_back(lite_post(1'b0, case_reads[k].addr, '0, '1,
                                case_origin + case_reads[k].when));
    end
    fd = $fopen({out, "/reads_seen.txt"}, "w");
    foreach (reads[k]) begin
      lite_wait(reads[k]);
      if (reads[k].killed) break;
      $fwrite(fd, "%03h %08h %0d %0d\n", reads[k].addr, reads[k].data, reads[k].resp,
              reads[k].handshake - case_origin);
    end
    $fclose(fd);
  endtask

  task automatic write_irq(string out);
    integer fd = $fopen({out, "/irq_seen.txt"}, "w");
    $fwrite(fd, "irq %0d\n", irq_o);
    $fclose(fd);
  endtask

  `include "tb_directed.svh"
  `include "tb_targets.svh"

  initial begin
    string test;
    string plan;
    int seed;
    // a falling rst_n before the first edge resets the asynchronous flops
    #0.1 rst_n = 1'b0;
    idle_ports();
    trig_i = '0;
    sync_i = 1'b0;
    m_axis_tready = 1'b0;
    if ($value$plusargs("stream_seed=%d", seed)) stream_lfsr = 32'(seed) | 32'h1;
    if (!$value$plusargs("test=%s", test)) test = "case";
    if ($value$plusargs("plan=%s", plan)) begin
      run_plan(plan);
      $display("testbench checks: %0d errors", errors);
    end else if (test == "case") begin
      run_case();
      $display("testbench checks: %0d errors", errors);
    end else begin
      run_directed(test);
      if (errors == 0) $display("PASS");
      else $display("FAIL: %0d errors", errors);
    end
    $finish;
  end

endmodule
