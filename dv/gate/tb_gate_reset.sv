// Reset of the synthesized netlist from unknown values
//
// Every register of the netlist starts unknown. We hold all resets for a
// while with the inputs idle, release them and then check in every core
// cycle that each control output at the top is known and idle.
module tb_gate_reset;
  import elt_pkg::*;

  localparam elt_cfg_t Cfg = BuildCfg;
  localparam int unsigned NumPorts = Cfg.NumPorts;
  localparam realtime CorePeriod = 2.7778ns;
  localparam realtime PortPeriod = 2.56ns;
  localparam int unsigned ResetCycles = 32;
  localparam int unsigned CheckCycles = 2000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [NumPorts-1:0] port_clk = '0;
  logic [NumPorts-1:0] port_rst_n = '0;

  elt_apb_req_t apb_req;
  elt_apb_rsp_t apb_rsp;
  logic irq;
  elt_axi_req_t axi_req;
  elt_axi_rsp_t axi_rsp;
  logic ref_in;
  logic pps_out;
  elt_axis_tx_t [NumPorts-1:0] tx_client;
  logic [NumPorts-1:0] tx_client_ready;
  elt_axis_tx_t [NumPorts-1:0] tx_mac;
  logic [NumPorts-1:0] tx_mac_ready;
  elt_decision_t [NumPorts-1:0] decision;
  elt_axis_rx_t [NumPorts-1:0] rx_mac;
  elt_axis_rx_client_t [NumPorts-1:0] rx_client;

  // Clocks, the ports a little apart in phase
  always #(CorePeriod / 2) clk = ~clk;

  for (genvar p = 0; p < NumPorts; p++) begin : g_port_clock
    initial begin
      #(p * 0.37ns);
      forever #(PortPeriod / 2) port_clk[p] = ~port_clk[p];
    end
  end

  // Idle inputs
  initial begin
    apb_req = '0;
    axi_rsp = '0;
    ref_in = 1'b0;
    tx_client = '0;
    tx_mac_ready = '1;
    decision = '0;
    rx_mac = '0;
  end

  elt_tsu #(
      .Cfg(Cfg)
  ) u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .apb_req        (apb_req),
      .apb_rsp        (apb_rsp),
      .irq            (irq),
      .axi_req        (axi_req),
      .axi_rsp        (axi_rsp),
      .ref_in         (ref_in),
      .pps_out        (pps_out),
      .port_clk       (port_clk),
      .port_rst_n     (port_rst_n),
      .tx_client      (tx_client),
      .tx_client_ready(tx_client_ready),
      .tx_mac         (tx_mac),
      .tx_mac_ready   (tx_mac_ready),
      .decision       (decision),
      .rx_mac         (rx_mac),
      .rx_client      (rx_client)
  );

  int unsigned checks_passed;
  int unsigned checks_failed;

  function automatic void check(bit ok, string what);
    if (ok) begin
      checks_passed++;
    end else begin
      checks_failed++;
      if (checks_failed <= 20) begin
        $error("%s", what);
      end
    end
  endfunction

  // Known and at its idle value
  function automatic void check_output(logic value, logic idle, string name, int unsigned cycle);
    check(!$isunknown(value), $sformatf("%s unknown %0d cycles after reset", name, cycle));
    check(value === idle, $sformatf(
          "%s is %b, not %b, %0d cycles after reset", name, value, idle, cycle));
  endfunction

  // Known only, where the idle value is the design's choice
  function automatic void check_known(logic value, string name, int unsigned cycle);
    check(!$isunknown(value), $sformatf("%s unknown %0d cycles after reset", name, cycle));
  endfunction

  initial begin
    repeat (ResetCycles) @(posedge clk);
    rst_n <= 1'b1;
    port_rst_n <= '1;

    for (int unsigned cycle = 0; cycle < CheckCycles; cycle++) begin
      @(negedge clk);
      check_known(apb_rsp.pready, "PREADY", cycle);
      check_known(apb_rsp.pslverr, "PSLVERR", cycle);
      check_output(irq, 1'b0, "irq", cycle);
      check_output(axi_req.aw_valid, 1'b0, "AWVALID", cycle);
      check_output(axi_req.w_valid, 1'b0, "WVALID", cycle);
      check_known(axi_req.b_ready, "BREADY", cycle);
      check_output(pps_out, 1'b0, "pps_out", cycle);
      for (int p = 0; p < NumPorts; p++) begin
        check_output(tx_mac[p].tvalid, 1'b0, $sformatf("port %0d TX tvalid", p), cycle);
        check_known(tx_client_ready[p], $sformatf("port %0d TX client tready", p), cycle);
        check_output(rx_client[p].tvalid, 1'b0, $sformatf("port %0d RX client tvalid", p), cycle);
      end
    end

    // A register read after reset is answered, without error and with known data
    @(posedge clk);
    apb_req.paddr  <= '0;
    apb_req.psel   <= 1'b1;
    apb_req.pwrite <= 1'b0;
    @(posedge clk);
    apb_req.penable <= 1'b1;
    do @(posedge clk); while (apb_rsp.pready !== 1'b1);
    check(apb_rsp.pslverr === 1'b0, "register read at 0 answered with PSLVERR");
    check(!$isunknown(apb_rsp.prdata), "register read at 0 returned unknown data");
    apb_req <= '0;

    $display("%0d passed, %0d failed", checks_passed, checks_failed);
    $finish;
  end

  initial begin
    #(100us);
    $fatal(1, "time-out");
  end
endmodule
