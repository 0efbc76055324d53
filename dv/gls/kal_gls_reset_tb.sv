// Gate-level check that the netlist leaves reset from X with known control outputs and register data.
`timescale 1ns / 1ps
module kal_gls_reset_tb;

  localparam int unsigned CLOCK_NS = 10;
  localparam int unsigned RESET_CYCLES = 8;
  localparam int unsigned IDLE_CYCLES = 64;
  localparam int unsigned READ_TIMEOUT = 32;
  localparam int unsigned REG_WORDS = 64;  // 0x000 to 0x0FC, the whole register map
  localparam logic [11:0] STATUS_OFFSET = 12'h00C;
  localparam int unsigned CONTROL_OUTPUTS = 13;

  logic        clk;
  logic        rst_n;

  logic [11:0] s_axil_awaddr;
  logic [ 2:0] s_axil_awprot;
  logic        s_axil_awvalid;
  logic        s_axil_awready;
  logic [31:0] s_axil_wdata;
  logic [ 3:0] s_axil_wstrb;
  logic        s_axil_wvalid;
  logic        s_axil_wready;
  logic [ 1:0] s_axil_bresp;
  logic        s_axil_bvalid;
  logic        s_axil_bready;
  logic [11:0] s_axil_araddr;
  logic [ 2:0] s_axil_arprot;
  logic        s_axil_arvalid;
  logic        s_axil_arready;
  logic [31:0] s_axil_rdata;
  logic [ 1:0] s_axil_rresp;
  logic        s_axil_rvalid;
  logic        s_axil_rready;

  logic [ 3:0] m_axi_awid;
  logic [39:0] m_axi_awaddr;
  logic [ 7:0] m_axi_awlen;
  logic [ 2:0] m_axi_awsize;
  logic [ 1:0] m_axi_awburst;
  logic        m_axi_awlock;
  logic [ 3:0] m_axi_awcache;
  logic [ 2:0] m_axi_awprot;
  logic [ 3:0] m_axi_awqos;
  logic        m_axi_awvalid;
  logic        m_axi_awready;
  logic [63:0] m_axi_wdata;
  logic [ 7:0] m_axi_wstrb;
  logic        m_axi_wlast;
  logic        m_axi_wvalid;
  logic        m_axi_wready;
  logic [ 3:0] m_axi_bid;
  logic [ 1:0] m_axi_bresp;
  logic        m_axi_bvalid;
  logic        m_axi_bready;
  logic [ 3:0] m_axi_arid;
  logic [39:0] m_axi_araddr;
  logic [ 7:0] m_axi_arlen;
  logic [ 2:0] m_axi_arsize;
  logic [ 1:0] m_axi_arburst;
  logic        m_axi_arlock;
  logic [ 3:0] m_axi_arcache;
  logic [ 2:0] m_axi_arprot;
  logic [ 3:0] m_axi_arqos;
  logic        m_axi_arvalid;
  logic        m_axi_arready;
  logic [ 3:0] m_axi_rid;
  logic [63:0] m_axi_rdata;
  logic [ 1:0] m_axi_rresp;
  logic        m_axi_rlast;
  logic        m_axi_rvalid;
  logic        m_axi_rready;

  logic [63:0] s_axis_llr_tdata;
  logic [ 7:0] s_axis_llr_tkeep;
  logic [15:0] s_axis_llr_tuser;
  logic        s_axis_llr_tlast;
  logic        s_axis_llr_tvalid;
  logic        s_axis_llr_tready;

  logic [31:0] m_axis_uci_tdata;
  logic [ 3:0] m_axis_uci_tkeep;
  logic        m_axis_uci_tlast;
  logic        m_axis_uci_tvalid;
  logic        m_axis_uci_tready;

  logic        i_slot_tick;
  logic        o_irq;

  // NETLIST
  kal_top u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .s_axil_awaddr    (s_axil_awaddr),
      .s_axil_awprot    (s_axil_awprot),
      .s_axil_awvalid   (s_axil_awvalid),
      .s_axil_awready   (s_axil_awready),
      .s_axil_wdata     (s_axil_wdata),
      .s_axil_wstrb     (s_axil_wstrb),
      .s_axil_wvalid    (s_axil_wvalid),
      .s_axil_wready    (s_axil_wready),
      .s_axil_bresp     (s_axil_bresp),
      .s_axil_bvalid    (s_axil_bvalid),
      .s_axil_bready    (s_axil_bready),
      .s_axil_araddr    (s_axil_araddr),
      .s_axil_arprot    (s_axil_arprot),
      .s_axil_arvalid   (s_axil_arvalid),
      .s_axil_arready   (s_axil_arready),
      .s_axil_rdata     (s_axil_rdata),
      .s_axil_rresp     (s_axil_rresp),
      .s_axil_rvalid    (s_axil_rvalid),
      .s_axil_rready    (s_axil_rready),
      .m_axi_awid       (m_axi_awid),
      .m_axi_awaddr     (m_axi_awaddr),
      .m_axi_awlen      (m_axi_awlen),
      .m_axi_awsize     (m_axi_awsize),
      .m_axi_awburst    (m_axi_awburst),
      .m_axi_awlock     (m_axi_awlock),
      .m_axi_awcache    (m_axi_awcache),
      .m_axi_awprot     (m_axi_awprot),
      .m_axi_awqos      (m_axi_awqos),
      .m_axi_awvalid    (m_axi_awvalid),
      .m_axi_awready    (m_axi_awready),
      .m_axi_wdata      (m_axi_wdata),
      .m_axi_wstrb      (m_axi_wstrb),
      .m_axi_wlast      (m_axi_wlast),
      .m_axi_wvalid     (m_axi_wvalid),
      .m_axi_wready     (m_axi_wready),
      .m_axi_bid        (m_axi_bid),
      .m_axi_bresp      (m_axi_bresp),
      .m_axi_bvalid     (m_axi_bvalid),
      .m_axi_bready     (m_axi_bready),
      .m_axi_arid       (m_axi_arid),
      .m_axi_araddr     (m_axi_araddr),
      .m_axi_arlen      (m_axi_arlen),
      .m_axi_arsize     (m_axi_arsize),
      .m_axi_arburst    (m_axi_arburst),
      .m_axi_arlock     (m_axi_arlock),
      .m_axi_arcache    (m_axi_arcache),
      .m_axi_arprot     (m_axi_arprot),
      .m_axi_arqos      (m_axi_arqos),
      .m_axi_arvalid    (m_axi_arvalid),
      .m_axi_arready    (m_axi_arready),
      .m_axi_rid        (m_axi_rid),
      .m_axi_rdata      (m_axi_rdata),
      .m_axi_rresp      (m_axi_rresp),
      .m_axi_rlast      (m_axi_rlast),
      .m_axi_rvalid     (m_axi_rvalid),
      .m_axi_rready     (m_axi_rready),
      .s_axis_llr_tdata (s_axis_llr_tdata),
      .s_axis_llr_tkeep (s_axis_llr_tkeep),
      .s_axis_llr_tuser (s_axis_llr_tuser),
      .s_axis_llr_tlast (s_axis_llr_tlast),
      .s_axis_llr_tvalid(s_axis_llr_tvalid),
      .s_axis_llr_tready(s_axis_llr_tready),
      .m_axis_uci_tdata (m_axis_uci_tdata),
      .m_axis_uci_tkeep (m_axis_uci_tkeep),
      .m_axis_uci_tlast (m_axis_uci_tlast),
      .m_axis_uci_tvalid(m_axis_uci_tvalid),
      .m_axis_uci_tready(m_axis_uci_tready),
      .i_slot_tick      (i_slot_tick),
      .o_irq            (o_irq)
  );

  // CLOCK
  initial begin
    clk = 1'b0;
    forever #(CLOCK_NS / 2) clk = ~clk;
  end

  // CONTROL OUTPUT MONITOR
  // Outputs are sampled at the falling edge, half a cycle from the input changes, so no race decides a check.
  int unsigned failures = 0;
  int unsigned reset_checks = 0;
  int unsigned run_checks = 0;
  int unsigned edges_in_reset = 0;
  logic monitor_on = 1'b0;
  logic [CONTROL_OUTPUTS-1:0] controls;

  assign controls = {
    s_axil_awready,
    s_axil_wready,
    s_axil_bvalid,
    s_axil_arready,
    s_axil_rvalid,
    m_axi_awvalid,
    m_axi_wvalid,
    m_axi_bready,
    m_axi_arvalid,
    m_axi_rready,
    s_axis_llr_tready,
    m_axis_uci_tvalid,
    o_irq
  };

  function automatic string control_name(int unsigned index);
    string names[CONTROL_OUTPUTS] = '{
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
        "s_axis_llr_tready",
        "m_axis_uci_tvalid",
        "o_irq"
    };
    return names[index];
  endfunction

  task automatic fail(string message);
    failures++;
    if (failures <= 40) $display("FAIL at %0t: %s", $time, message);
  endtask

  always @(posedge clk) if (!rst_n) edges_in_reset++;

  // The reset is synchronous, so the outputs are checked from the first edge with rst_n low.
  // Each bit is copied out first, because Icarus applies $isunknown to the whole vector of a variable bit-select.
  always @(negedge clk) begin
    logic control;

    if (monitor_on && !rst_n && edges_in_reset > 0) begin
      reset_checks++;
      for (int i = 0; i < CONTROL_OUTPUTS; i++) begin
        control = controls[CONTROL_OUTPUTS-1-i];
        if (control !== 1'b0) fail($sformatf("%s is %b in reset", control_name(i), control));
      end
    end else if (monitor_on && rst_n) begin
      run_checks++;
      for (int i = 0; i < CONTROL_OUTPUTS; i++) begin
        control = controls[CONTROL_OUTPUTS-1-i];
        if (control !== 1'b0 && control !== 1'b1) fail($sformatf("%s is %b after reset", control_name(i), control));
      end
    end
  end

  // REGISTER READ
  int unsigned reads_done = 0;

  task automatic read_register(input logic [11:0] offset);
    int unsigned waited;

    s_axil_araddr = offset;
    s_axil_arprot = 3'b000;
    s_axil_arvalid = 1'b1;
    waited = 0;
    @(negedge clk);
    while (s_axil_arready !== 1'b1 && waited < READ_TIMEOUT) begin
      waited++;
      @(negedge clk);
    end
    @(posedge clk);
    #1;
    s_axil_arvalid = 1'b0;
    s_axil_araddr  = 'x;
    s_axil_arprot  = 'x;
    if (waited == READ_TIMEOUT) begin
      fail($sformatf("read of 0x%03h: no arready in %0d cycles", offset, READ_TIMEOUT));
      return;
    end

    waited = 0;
    @(negedge clk);
    while (s_axil_rvalid !== 1'b1 && waited < READ_TIMEOUT) begin
      waited++;
      @(negedge clk);
    end
    if (waited == READ_TIMEOUT) begin
      fail($sformatf("read of 0x%03h: no rvalid in %0d cycles", offset, READ_TIMEOUT));
      return;
    end
    if ($isunknown(s_axil_rdata)) fail($sformatf("read of 0x%03h: rdata is %h", offset, s_axil_rdata));
    if ($isunknown(s_axil_rresp)) fail($sformatf("read of 0x%03h: rresp is %b", offset, s_axil_rresp));
    reads_done++;
    @(posedge clk);
    #1;
  endtask

  // STIMULUS
  // Valids that AXI requires low in reset are driven low, and every other input is X until reset ends.
  initial begin
    $timeformat(-9, 0, " ns", 0);
    rst_n             = 1'b0;
    s_axil_awaddr     = 'x;
    s_axil_awprot     = 'x;
    s_axil_awvalid    = 1'b0;
    s_axil_wdata      = 'x;
    s_axil_wstrb      = 'x;
    s_axil_wvalid     = 1'b0;
    s_axil_bready     = 1'bx;
    s_axil_araddr     = 'x;
    s_axil_arprot     = 'x;
    s_axil_arvalid    = 1'b0;
    s_axil_rready     = 1'bx;
    m_axi_awready     = 1'bx;
    m_axi_wready      = 1'bx;
    m_axi_bid         = 'x;
    m_axi_bresp       = 'x;
    m_axi_bvalid      = 1'b0;
    m_axi_arready     = 1'bx;
    m_axi_rid         = 'x;
    m_axi_rdata       = 'x;
    m_axi_rresp       = 'x;
    m_axi_rlast       = 1'bx;
    m_axi_rvalid      = 1'b0;
    s_axis_llr_tdata  = 'x;
    s_axis_llr_tkeep  = 'x;
    s_axis_llr_tuser  = 'x;
    s_axis_llr_tlast  = 1'bx;
    s_axis_llr_tvalid = 1'b0;
    m_axis_uci_tready = 1'bx;
    i_slot_tick       = 1'bx;
    monitor_on        = 1'b1;

    repeat (RESET_CYCLES) @(posedge clk);
    #1;

    // Handshake inputs become known with the reset release, and data inputs stay X while their valid is low.
    rst_n             = 1'b1;
    s_axil_bready     = 1'b1;
    s_axil_rready     = 1'b1;
    m_axi_awready     = 1'b0;
    m_axi_wready      = 1'b0;
    m_axi_arready     = 1'b0;
    m_axis_uci_tready = 1'b0;
    i_slot_tick       = 1'b0;

    // The first read is presented in the first cycle after reset.
    read_register(STATUS_OFFSET);
    for (int unsigned word = 0; word < REG_WORDS; word++) read_register(12'(4 * word));
    repeat (IDLE_CYCLES) @(posedge clk);
    #1;
    monitor_on = 1'b0;

    if (reset_checks != RESET_CYCLES - 1) fail($sformatf("%0d reset cycles checked", reset_checks));
    if (run_checks < IDLE_CYCLES) fail($sformatf("%0d cycles after reset checked", run_checks));
    if (reads_done != REG_WORDS + 1) fail($sformatf("%0d of %0d reads completed", reads_done, REG_WORDS + 1));
    if (failures == 0) begin
      $display("kal_gls_reset_tb PASS: %0d reset cycles, %0d cycles after reset and %0d reads checked", reset_checks,
               run_checks, reads_done);
      $finish(0);
    end
    $display("kal_gls_reset_tb FAIL: %0d failures", failures);
    $fatal(1);
  end

  initial begin
    #(CLOCK_NS * (RESET_CYCLES + IDLE_CYCLES + (REG_WORDS + 1) * 2 * READ_TIMEOUT + 100));
    $display("kal_gls_reset_tb FAIL: time-out");
    $fatal(1);
  end

endmodule
