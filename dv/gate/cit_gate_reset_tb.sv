// Reset of cit_top from an all-X start, with one unit at gate level.
`timescale 1ns / 1ps
module cit_gate_reset_tb;

  localparam int unsigned RESET_CYCLES = 16;
  localparam int unsigned CHECK_CYCLES = 64;
  localparam int unsigned SETTLE_CYCLES = 4;  // asynchronous assertion reaches every unit

  logic clk;
  logic rst_n;

  // AXI4-LITE SUBORDINATE
  logic s_axil_awvalid;
  logic s_axil_awready;
  logic [11:0] s_axil_awaddr;
  logic [2:0] s_axil_awprot;
  logic s_axil_wvalid;
  logic s_axil_wready;
  logic [31:0] s_axil_wdata;
  logic [3:0] s_axil_wstrb;
  logic s_axil_bvalid;
  logic s_axil_bready;
  logic [1:0] s_axil_bresp;
  logic s_axil_arvalid;
  logic s_axil_arready;
  logic [11:0] s_axil_araddr;
  logic [2:0] s_axil_arprot;
  logic s_axil_rvalid;
  logic s_axil_rready;
  logic [31:0] s_axil_rdata;
  logic [1:0] s_axil_rresp;

  // AXI4 MANAGER
  logic m_axi_awvalid;
  logic m_axi_awready;
  logic [5:0] m_axi_awid;
  logic [39:0] m_axi_awaddr;
  logic [7:0] m_axi_awlen;
  logic [2:0] m_axi_awsize;
  logic [1:0] m_axi_awburst;
  logic [3:0] m_axi_awcache;
  logic [2:0] m_axi_awprot;
  logic m_axi_wvalid;
  logic m_axi_wready;
  logic [255:0] m_axi_wdata;
  logic [31:0] m_axi_wstrb;
  logic m_axi_wlast;
  logic m_axi_bvalid;
  logic m_axi_bready;
  logic [5:0] m_axi_bid;
  logic [1:0] m_axi_bresp;
  logic m_axi_arvalid;
  logic m_axi_arready;
  logic [5:0] m_axi_arid;
  logic [39:0] m_axi_araddr;
  logic [7:0] m_axi_arlen;
  logic [2:0] m_axi_arsize;
  logic [1:0] m_axi_arburst;
  logic [3:0] m_axi_arcache;
  logic [2:0] m_axi_arprot;
  logic m_axi_rvalid;
  logic m_axi_rready;
  logic [5:0] m_axi_rid;
  logic [255:0] m_axi_rdata;
  logic [1:0] m_axi_rresp;
  logic m_axi_rlast;

  logic irq;

  cit_top u_top (.*);

  // CONTROL OUTPUTS
  // Address, ID, length and response fields are only defined while their valid is high, so
  // they are checked in that case alone.
  localparam int unsigned NUM_CONTROLS = 12;

  logic [NUM_CONTROLS-1:0] controls;
  string control_names[NUM_CONTROLS] = '{
      "s_axil_awready",
      "s_axil_wready",
      "s_axil_bvalid",
      "s_axil_arready",
      "s_axil_rvalid",
      "m_axi_awvalid",
      "m_axi_wvalid",
      "m_axi_bready",
      "m_axi_arvalid",
      "m_axi_rready",
      "m_axi_wlast",
      "irq"
  };

  assign controls = {
    irq,
    m_axi_wlast,
    m_axi_rready,
    m_axi_arvalid,
    m_axi_bready,
    m_axi_wvalid,
    m_axi_awvalid,
    s_axil_rvalid,
    s_axil_arready,
    s_axil_bvalid,
    s_axil_wready,
    s_axil_awready
  };

  int unsigned failures;

  task automatic check_outputs(input string phase, input int unsigned cycle);
    for (int index = 0; index < NUM_CONTROLS; index++) begin
      if ($isunknown(controls[index])) begin
        $display("X %s at %s cycle %0d", control_names[index], phase, cycle);
        failures++;
      end
    end
    if (m_axi_awvalid === 1'b1 && $isunknown({m_axi_awid, m_axi_awaddr, m_axi_awlen, m_axi_awsize})) begin
      $display("X write address fields with m_axi_awvalid at %s cycle %0d", phase, cycle);
      failures++;
    end
    if (m_axi_arvalid === 1'b1 && $isunknown({m_axi_arid, m_axi_araddr, m_axi_arlen, m_axi_arsize})) begin
      $display("X read address fields with m_axi_arvalid at %s cycle %0d", phase, cycle);
      failures++;
    end
    if (s_axil_bvalid === 1'b1 && $isunknown(s_axil_bresp)) begin
      $display("X s_axil_bresp with s_axil_bvalid at %s cycle %0d", phase, cycle);
      failures++;
    end
    if (s_axil_rvalid === 1'b1 && $isunknown(s_axil_rresp)) begin
      $display("X s_axil_rresp with s_axil_rvalid at %s cycle %0d", phase, cycle);
      failures++;
    end
  endtask

  // STIMULUS
  // Every flop, RAM and input starts at X. Inputs go idle when reset is asserted.
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    failures = 0;
    #23;
    rst_n = 1'b0;
    {s_axil_awvalid, s_axil_awaddr, s_axil_awprot, s_axil_wvalid, s_axil_wdata, s_axil_wstrb} = '0;
    {s_axil_bready, s_axil_arvalid, s_axil_araddr, s_axil_arprot, s_axil_rready} = '0;
    {m_axi_awready, m_axi_wready, m_axi_bvalid, m_axi_bid, m_axi_bresp, m_axi_arready} = '0;
    {m_axi_rvalid, m_axi_rid, m_axi_rdata, m_axi_rresp, m_axi_rlast} = '0;

    for (int unsigned cycle = 0; cycle < RESET_CYCLES; cycle++) begin
      @(negedge clk);
      if (cycle >= SETTLE_CYCLES) check_outputs("reset", cycle);
    end

    rst_n = 1'b1;
    for (int unsigned cycle = 0; cycle < CHECK_CYCLES; cycle++) begin
      @(negedge clk);
      check_outputs("release", cycle);
    end

    if (failures == 0) begin
      $display("PASS every control output known through reset and %0d cycles after it", CHECK_CYCLES);
    end else begin
      $display("FAIL %0d unknown control output samples", failures);
    end
    $finish;
  end

endmodule
