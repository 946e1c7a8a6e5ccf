// Control outputs through reset from unknown state

module tb_reset_x;
  import gfr_pkg::*;

  parameter int unsigned BUILD = BUILD_SMALL;

  localparam gfr_cfg_t CFG = build_cfg(BUILD);
  localparam int unsigned DATA_BITS = CFG.data_bytes * 8;
  localparam int unsigned DATA_BYTES = CFG.data_bytes;
  localparam int unsigned FUNCS = CFG.funcs;

  // The specification sets no minimum reset length, so the reset is held well past the two
  // edges of the reset synchronizer
  localparam int unsigned RESET_CYCLES = 16;
  localparam int unsigned INIT_LIMIT = 20000;
  localparam int unsigned IDLE_CYCLES = 64;

  // Clock, and a reset that is unknown until the bench drives it, as at power-up
  logic clk;
  logic rst_n;
  int cycle = 0;
  int errors = 0;
  string name = "gls_reset_x";
  bit reported[string];
  int ports_checked = 0;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  // Inputs held idle
  logic                            s_desc_tvalid = 1'b0;
  logic                            s_desc_tready;
  gfr_desc_t                       s_desc_tdata = '0;
  logic                            desc_ret_valid;
  logic         [     TDEST_W-1:0] desc_ret_stream;
  logic                            rd_req_valid;
  logic                            rd_req_ready = 1'b0;
  gfr_rd_req_t                     rd_req;
  logic         [ NP_CREDIT_W-1:0] np_credit_limit = '0;
  logic                            cpl_valid = 1'b0;
  logic                            cpl_ready;
  gfr_cpl_hdr_t                    cpl_hdr = '0;
  logic         [   DATA_BITS-1:0] cpl_data = '0;
  logic                            cpl_last = 1'b0;
  logic                            m_axis_tvalid;
  logic                            m_axis_tready = 1'b0;
  logic         [   DATA_BITS-1:0] m_axis_tdata;
  logic         [  DATA_BYTES-1:0] m_axis_tkeep;
  logic                            m_axis_tlast;
  logic         [     TDEST_W-1:0] m_axis_tdest;
  gfr_eg_user_t                    m_axis_tuser;
  logic                            credit_valid = 1'b0;
  logic         [     TDEST_W-1:0] credit_stream = '0;
  logic         [CREDIT_RET_W-1:0] credit_count = '0;
  logic                            s_axil_awvalid = 1'b0;
  logic                            s_axil_awready;
  logic         [            15:0] s_axil_awaddr = '0;
  logic                            s_axil_wvalid = 1'b0;
  logic                            s_axil_wready;
  logic         [            31:0] s_axil_wdata = '0;
  logic         [             3:0] s_axil_wstrb = '0;
  logic                            s_axil_bvalid;
  logic                            s_axil_bready = 1'b0;
  logic         [             1:0] s_axil_bresp;
  logic                            s_axil_arvalid = 1'b0;
  logic                            s_axil_arready;
  logic         [            15:0] s_axil_araddr = '0;
  logic                            s_axil_rvalid;
  logic                            s_axil_rready = 1'b0;
  logic         [            31:0] s_axil_rdata;
  logic         [             1:0] s_axil_rresp;
  logic         [       FUNCS-1:0] irq_func;
  logic                            irq_global;

  // Design, the synthesized netlist or the RTL of the same build
  gfr_top u_top (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_desc_tvalid  (s_desc_tvalid),
      .s_desc_tready  (s_desc_tready),
      .s_desc_tdata   (s_desc_tdata),
      .desc_ret_valid (desc_ret_valid),
      .desc_ret_stream(desc_ret_stream),
      .rd_req_valid   (rd_req_valid),
      .rd_req_ready   (rd_req_ready),
      .rd_req         (rd_req),
      .np_credit_limit(np_credit_limit),
      .cpl_valid      (cpl_valid),
      .cpl_ready      (cpl_ready),
      .cpl_hdr        (cpl_hdr),
      .cpl_data       (cpl_data),
      .cpl_last       (cpl_last),
      .m_axis_tvalid  (m_axis_tvalid),
      .m_axis_tready  (m_axis_tready),
      .m_axis_tdata   (m_axis_tdata),
      .m_axis_tkeep   (m_axis_tkeep),
      .m_axis_tlast   (m_axis_tlast),
      .m_axis_tdest   (m_axis_tdest),
      .m_axis_tuser   (m_axis_tuser),
      .credit_valid   (credit_valid),
      .credit_stream  (credit_stream),
      .credit_count   (credit_count),
      .s_axil_awvalid (s_axil_awvalid),
      .s_axil_awready (s_axil_awready),
      .s_axil_awaddr  (s_axil_awaddr),
      .s_axil_wvalid  (s_axil_wvalid),
      .s_axil_wready  (s_axil_wready),
      .s_axil_wdata   (s_axil_wdata),
      .s_axil_wstrb   (s_axil_wstrb),
      .s_axil_bvalid  (s_axil_bvalid),
      .s_axil_bready  (s_axil_bready),
      .s_axil_bresp   (s_axil_bresp),
      .s_axil_arvalid (s_axil_arvalid),
      .s_axil_arready (s_axil_arready),
      .s_axil_araddr  (s_axil_araddr),
      .s_axil_rvalid  (s_axil_rvalid),
      .s_axil_rready  (s_axil_rready),
      .s_axil_rdata   (s_axil_rdata),
      .s_axil_rresp   (s_axil_rresp),
      .irq_func       (irq_func),
      .irq_global     (irq_global)
  );

  // Set the build of the RTL from outside the instance, because the netlist has no parameters
`ifdef GFR_RTL
  defparam u_top.BUILD = BUILD;
`endif

  // Report a port once per phase, so a stuck port does not flood the log
  function automatic void fail(string port, logic value, string phase, string expected);
    errors++;
    if (!reported.exists({phase, port})) begin
      reported[{phase, port}] = 1'b1;
      $error("%s: %s is %b at cycle %0d, expected %s", phase, port, value, cycle, expected);
    end
  endfunction

  // Check one control output for a known value
  function automatic void check_known(string port, logic value, string phase);
    if ($isunknown(value)) fail(port, value, phase, "0 or 1");
  endfunction

  // Check one ready or valid for low
  function automatic void check_low(string port, logic value, string phase);
    if (value !== 1'b0) fail(port, value, phase, "0");
  endfunction

  // Every valid, ready, interrupt and TLAST of the ports
  function automatic void check_controls_known(string phase);
    check_known("s_desc_tready", s_desc_tready, phase);
    check_known("desc_ret_valid", desc_ret_valid, phase);
    check_known("rd_req_valid", rd_req_valid, phase);
    check_known("cpl_ready", cpl_ready, phase);
    check_known("m_axis_tvalid", m_axis_tvalid, phase);
    check_known("m_axis_tlast", m_axis_tlast, phase);
    check_known("s_axil_awready", s_axil_awready, phase);
    check_known("s_axil_wready", s_axil_wready, phase);
    check_known("s_axil_bvalid", s_axil_bvalid, phase);
    check_known("s_axil_arready", s_axil_arready, phase);
    check_known("s_axil_rvalid", s_axil_rvalid, phase);
    for (int f = 0; f < FUNCS; f++) begin
      check_known($sformatf("irq_func[%0d]", f), irq_func[f], phase);
    end
    check_known("irq_global", irq_global, phase);
  endfunction

  // No port accepts a transfer while the engine is in reset or initializing
  function automatic void check_ports_closed(string phase);
    check_low("s_desc_tready", s_desc_tready, phase);
    check_low("s_axil_awready", s_axil_awready, phase);
    check_low("s_axil_wready", s_axil_wready, phase);
    check_low("s_axil_arready", s_axil_arready, phase);
    check_low("rd_req_valid", rd_req_valid, phase);
    check_low("m_axis_tvalid", m_axis_tvalid, phase);
  endfunction

  // Valids that have nothing to answer while reset is asserted
  function automatic void check_quiet_in_reset(string phase);
    check_ports_closed(phase);
    check_low("cpl_ready", cpl_ready, phase);
    check_low("desc_ret_valid", desc_ret_valid, phase);
    check_low("s_axil_bvalid", s_axil_bvalid, phase);
    check_low("s_axil_rvalid", s_axil_rvalid, phase);
  endfunction

  // Check one port of the design against the width of its type
  function automatic void check_width(string port, int design_bits, int expected_bits);
    ports_checked++;
    if (design_bits != expected_bits) begin
      errors++;
      $error("port %s has %0d bits, expected %0d", port, design_bits, expected_bits);
    end
  endfunction

  // Every port of the design, so that a netlist that renamed or resized one is refused
  function automatic void check_port_widths();
    check_width("clk", $bits(u_top.clk), $bits(clk));
    check_width("rst_n", $bits(u_top.rst_n), $bits(rst_n));
    check_width("s_desc_tvalid", $bits(u_top.s_desc_tvalid), $bits(s_desc_tvalid));
    check_width("s_desc_tready", $bits(u_top.s_desc_tready), $bits(s_desc_tready));
    check_width("s_desc_tdata", $bits(u_top.s_desc_tdata), $bits(s_desc_tdata));
    check_width("desc_ret_valid", $bits(u_top.desc_ret_valid), $bits(desc_ret_valid));
    check_width("desc_ret_stream", $bits(u_top.desc_ret_stream), $bits(desc_ret_stream));
    check_width("rd_req_valid", $bits(u_top.rd_req_valid), $bits(rd_req_valid));
    check_width("rd_req_ready", $bits(u_top.rd_req_ready), $bits(rd_req_ready));
    check_width("rd_req", $bits(u_top.rd_req), $bits(rd_req));
    check_width("np_credit_limit", $bits(u_top.np_credit_limit), $bits(np_credit_limit));
    check_width("cpl_valid", $bits(u_top.cpl_valid), $bits(cpl_valid));
    check_width("cpl_ready", $bits(u_top.cpl_ready), $bits(cpl_ready));
    check_width("cpl_hdr", $bits(u_top.cpl_hdr), $bits(cpl_hdr));
    check_width("cpl_data", $bits(u_top.cpl_data), $bits(cpl_data));
    check_width("cpl_last", $bits(u_top.cpl_last), $bits(cpl_last));
    check_width("m_axis_tvalid", $bits(u_top.m_axis_tvalid), $bits(m_axis_tvalid));
    check_width("m_axis_tready", $bits(u_top.m_axis_tready), $bits(m_axis_tready));
    check_width("m_axis_tdata", $bits(u_top.m_axis_tdata), $bits(m_axis_tdata));
    check_width("m_axis_tkeep", $bits(u_top.m_axis_tkeep), $bits(m_axis_tkeep));
    check_width("m_axis_tlast", $bits(u_top.m_axis_tlast), $bits(m_axis_tlast));
    check_width("m_axis_tdest", $bits(u_top.m_axis_tdest), $bits(m_axis_tdest));
    check_width("m_axis_tuser", $bits(u_top.m_axis_tuser), $bits(m_axis_tuser));
    check_width("credit_valid", $bits(u_top.credit_valid), $bits(credit_valid));
    check_width("credit_stream", $bits(u_top.credit_stream), $bits(credit_stream));
    check_width("credit_count", $bits(u_top.credit_count), $bits(credit_count));
    check_width("s_axil_awvalid", $bits(u_top.s_axil_awvalid), $bits(s_axil_awvalid));
    check_width("s_axil_awready", $bits(u_top.s_axil_awready), $bits(s_axil_awready));
    check_width("s_axil_awaddr", $bits(u_top.s_axil_awaddr), $bits(s_axil_awaddr));
    check_width("s_axil_wvalid", $bits(u_top.s_axil_wvalid), $bits(s_axil_wvalid));
    check_width("s_axil_wready", $bits(u_top.s_axil_wready), $bits(s_axil_wready));
    check_width("s_axil_wdata", $bits(u_top.s_axil_wdata), $bits(s_axil_wdata));
    check_width("s_axil_wstrb", $bits(u_top.s_axil_wstrb), $bits(s_axil_wstrb));
    check_width("s_axil_bvalid", $bits(u_top.s_axil_bvalid), $bits(s_axil_bvalid));
    check_width("s_axil_bready", $bits(u_top.s_axil_bready), $bits(s_axil_bready));
    check_width("s_axil_bresp", $bits(u_top.s_axil_bresp), $bits(s_axil_bresp));
    check_width("s_axil_arvalid", $bits(u_top.s_axil_arvalid), $bits(s_axil_arvalid));
    check_width("s_axil_arready", $bits(u_top.s_axil_arready), $bits(s_axil_arready));
    check_width("s_axil_araddr", $bits(u_top.s_axil_araddr), $bits(s_axil_araddr));
    check_width("s_axil_rvalid", $bits(u_top.s_axil_rvalid), $bits(s_axil_rvalid));
    check_width("s_axil_rready", $bits(u_top.s_axil_rready), $bits(s_axil_rready));
    check_width("s_axil_rdata", $bits(u_top.s_axil_rdata), $bits(s_axil_rdata));
    check_width("s_axil_rresp", $bits(u_top.s_axil_rresp), $bits(s_axil_rresp));
    check_width("irq_func", $bits(u_top.irq_func), $bits(irq_func));
    check_width("irq_global", $bits(u_top.irq_global), $bits(irq_global));
  endfunction

  initial begin
    int unsigned init_cycles;
    void'($value$plusargs("name=%s", name));
    $display("[%s] build %0d, reset held %0d cycles from unknown state", name, BUILD, RESET_CYCLES);

    // Compare every port width with its type
    check_port_widths();
    $display("[%s] %0d port widths checked", name, ports_checked);

    // Assert reset at power-up and check the ports at the middle of each cycle
    rst_n = 1'b0;
    repeat (RESET_CYCLES) begin
      @(negedge clk);
      check_quiet_in_reset("in reset");
    end
    $display("[%s] cycle %0d: reset checked, releasing it", name, cycle);

    // Release reset between edges and check the first cycle after it
    rst_n = 1'b1;
    @(negedge clk);
    check_controls_known("first cycle after reset");
    check_ports_closed("first cycle after reset");

    // Follow initialization to its end, every control output known throughout
    init_cycles = 1;
    while (cpl_ready !== 1'b1 && init_cycles < INIT_LIMIT) begin
      @(negedge clk);
      init_cycles++;
      check_controls_known("initialization");
      if (cpl_ready !== 1'b1) check_ports_closed("initialization");
    end
    if (cpl_ready !== 1'b1) begin
      $error("initialization did not end within %0d cycles", init_cycles);
      errors++;
    end else begin
      $display("[%s] cycle %0d: completion ready rose %0d cycles after reset", name, cycle,
               init_cycles);
    end

    // Stay idle a while with every control output known
    repeat (IDLE_CYCLES) begin
      @(negedge clk);
      check_controls_known("idle after initialization");
    end

    if (errors == 0) begin
      $display("[%s] every control output known through reset and initialization", name);
      $display("PASS %s", name);
    end else begin
      $display("FAIL %s (%0d errors)", name, errors);
    end
    $finish;
  end

endmodule
