`define ERO_STRING(x) `"x`"

module tb_top #(
    parameter int CONNS = 1024,
    parameter int CONTEXTS = 4096,
    parameter int RXBUF_BYTES = 262144
);
  import ero_pkg::*;
  import ero_model_pkg::*;
  import ero_bfm_pkg::*;
  import ero_env_pkg::*;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  // INTERFACES
  ero_stream_if #(
      .USER_WIDTH(RX_USER_BITS)
  ) rx (
      .clk  (clk),
      .rst_n(rst_n)
  );
  ero_stream_if #(
      .USER_WIDTH(RX_USER_BITS)
  ) tx (
      .clk  (clk),
      .rst_n(rst_n)
  );
  ero_stream_if #(
      .USER_WIDTH(CAP_USER_BITS)
  ) cap (
      .clk  (clk),
      .rst_n(rst_n)
  );
  ero_stream_if #(
      .USER_WIDTH(WR_USER_BITS)
  ) wr (
      .clk  (clk),
      .rst_n(rst_n)
  );
  ero_flow_if #(
      .WIDTH(CREDIT_BITS)
  ) rxcr (
      .clk  (clk),
      .rst_n(rst_n)
  );
  ero_flow_if #(
      .WIDTH(CREDIT_BITS)
  ) txcr (
      .clk  (clk),
      .rst_n(rst_n)
  );
  ero_axi_if axi (
      .clk  (clk),
      .rst_n(rst_n)
  );
  ero_axil_if axil (
      .clk  (clk),
      .rst_n(rst_n)
  );

  logic irq;

  // DESIGN
  // A netlist has the parameters of its synthesis built in and takes none, so the testbench must be
  // given the same ones.
`ifdef ERO_NETLIST
  `define ERO_DUT ero_top
`else
  `define ERO_DUT ero_top #(.CONNS(CONNS), .CONTEXTS(CONTEXTS), .RXBUF_BYTES(RXBUF_BYTES))
`endif
  `ERO_DUT dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_rx_tvalid   (rx.tvalid),
      .o_rx_tready   (rx.tready),
      .i_rx_tdata    (rx.tdata),
      .i_rx_tkeep    (rx.tkeep),
      .i_rx_tlast    (rx.tlast),
      .i_rx_tuser    (rx.tuser),
      .o_rxcr_valid  (rxcr.valid),
      .i_rxcr_ready  (rxcr.ready),
      .o_rxcr_data   (rxcr.payload),
      .o_tx_tvalid   (tx.tvalid),
      .i_tx_tready   (tx.tready),
      .o_tx_tdata    (tx.tdata),
      .o_tx_tkeep    (tx.tkeep),
      .o_tx_tlast    (tx.tlast),
      .o_tx_tuser    (tx.tuser),
      .i_txcr_valid  (txcr.valid),
      .o_txcr_ready  (txcr.ready),
      .i_txcr_data   (txcr.payload),
      .o_cap_tvalid  (cap.tvalid),
      .i_cap_tready  (cap.tready),
      .o_cap_tdata   (cap.tdata),
      .o_cap_tkeep   (cap.tkeep),
      .o_cap_tlast   (cap.tlast),
      .o_cap_tuser   (cap.tuser),
      .i_wr_tvalid   (wr.tvalid),
      .o_wr_tready   (wr.tready),
      .i_wr_tdata    (wr.tdata),
      .i_wr_tkeep    (wr.tkeep),
      .i_wr_tlast    (wr.tlast),
      .o_axi_awvalid (axi.awvalid),
      .i_axi_awready (axi.awready),
      .o_axi_awid    (axi.awid),
      .o_axi_awaddr  (axi.awaddr),
      .o_axi_awlen   (axi.awlen),
      .o_axi_awsize  (axi.awsize),
      .o_axi_awburst (axi.awburst),
      .o_axi_wvalid  (axi.wvalid),
      .i_axi_wready  (axi.wready),
      .o_axi_wdata   (axi.wdata),
      .o_axi_wstrb   (axi.wstrb),
      .o_axi_wlast   (axi.wlast),
      .i_axi_bvalid  (axi.bvalid),
      .o_axi_bready  (axi.bready),
      .i_axi_bid     (axi.bid),
      .i_axi_bresp   (axi.bresp),
      .o_axi_arvalid (axi.arvalid),
      .i_axi_arready (axi.arready),
      .o_axi_arid    (axi.arid),
      .o_axi_araddr  (axi.araddr),
      .o_axi_arlen   (axi.arlen),
      .o_axi_arsize  (axi.arsize),
      .o_axi_arburst (axi.arburst),
      .i_axi_rvalid  (axi.rvalid),
      .o_axi_rready  (axi.rready),
      .i_axi_rid     (axi.rid),
      .i_axi_rdata   (axi.rdata),
      .i_axi_rresp   (axi.rresp),
      .i_axi_rlast   (axi.rlast),
      .i_axil_awvalid(axil.awvalid),
      .o_axil_awready(axil.awready),
      .i_axil_awaddr (axil.awaddr),
      .i_axil_wvalid (axil.wvalid),
      .o_axil_wready (axil.wready),
      .i_axil_wdata  (axil.wdata),
      .i_axil_wstrb  (axil.wstrb),
      .o_axil_bvalid (axil.bvalid),
      .i_axil_bready (axil.bready),
      .o_axil_bresp  (axil.bresp),
      .i_axil_arvalid(axil.arvalid),
      .o_axil_arready(axil.arready),
      .i_axil_araddr (axil.araddr),
      .o_axil_rvalid (axil.rvalid),
      .i_axil_rready (axil.rready),
      .o_axil_rdata  (axil.rdata),
      .o_axil_rresp  (axil.rresp),
      .o_irq         (irq)
  );

  // Work requests carry no tuser
  assign wr.tuser = '0;

  // AXI SIGNAL RULES
  assert property (@(posedge clk) disable iff (!rst_n)
      axi.awvalid |-> axi.awsize == 3'd6 && axi.awburst == 2'b01)
  else $error("tb_top: AW size %0d burst %0d", axi.awsize, axi.awburst);

  assert property (@(posedge clk) disable iff (!rst_n)
      axi.arvalid |-> axi.arsize == 3'd6 && axi.arburst == 2'b01)
  else $error("tb_top: AR size %0d burst %0d", axi.arsize, axi.arburst);

  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({irq, txcr.ready}))
  else $error("tb_top: unknown interrupt or txcr ready");

  // RESET FROM X
  // Every control output must be known at the first two edges after a reset ends, even when the
  // design starts with every register at X.
  localparam int CONTROLS = 17;
  localparam string CONTROL_NAMES[CONTROLS] = '{
      "o_rx_tready",
      "o_rxcr_valid",
      "o_tx_tvalid",
      "o_txcr_ready",
      "o_cap_tvalid",
      "o_wr_tready",
      "o_axi_awvalid",
      "o_axi_wvalid",
      "o_axi_bready",
      "o_axi_arvalid",
      "o_axi_rready",
      "o_axil_awready",
      "o_axil_wready",
      "o_axil_bvalid",
      "o_axil_arready",
      "o_axil_rvalid",
      "o_irq"
  };
  logic [CONTROLS-1:0] controls;

  assign controls = {
    rx.tready,
    rxcr.valid,
    tx.tvalid,
    txcr.ready,
    cap.tvalid,
    wr.tready,
    axi.awvalid,
    axi.wvalid,
    axi.bready,
    axi.arvalid,
    axi.rready,
    axil.awready,
    axil.wready,
    axil.bvalid,
    axil.arready,
    axil.rvalid,
    irq
  };

  function automatic string unknown_controls(logic [CONTROLS-1:0] values);
    string names = "";
    for (int i = 0; i < CONTROLS; i++) begin
      if ($isunknown(values[CONTROLS-1-i])) names = {names, " ", CONTROL_NAMES[i]};
    end
    return names;
  endfunction

  assert property (@(posedge clk) $rose(rst_n) |-> !$isunknown(controls))
  else $error("tb_top: unknown as reset ends:%s", unknown_controls($sampled(controls)));

  assert property (@(posedge clk) $past(rst_n) && !$past(rst_n, 2) |-> !$isunknown(controls))
  else $error("tb_top: unknown a cycle after reset:%s", unknown_controls($sampled(controls)));

  // ENVIRONMENT
  ero_env env;
  ero_test test;
  string test_name;
  int unsigned seed;
  longint unsigned watchdog;

  always @(posedge clk) rst_n <= (env != null) && !env.reset_hold;

  initial begin
`ifdef ERO_TEST
    test_name = `ERO_STRING(`ERO_TEST);
`else
    test_name = "regs";
`endif
    void'($value$plusargs("test=%s", test_name));
    if (!$value$plusargs("seed=%d", seed)) seed = 1;

    env = new(seed, CONNS, CONTEXTS, RXBUF_BYTES, rx, tx, rxcr, txcr, cap, wr, axi, axil);
    env.test_name = test_name;
    env.trace = $test$plusargs("trace");
    test = create_test(test_name, env);
    if (test == null) test = create_tx_test(test_name, env);
    if (test == null) test = create_fence_test(test_name, env);
    if (test == null) test = create_ctl_test(test_name, env);
    if (test == null) test = create_target_test(test_name, env);
    if (test == null) test = create_credit_test(test_name, env);
    if (test == null) test = create_capsule_test(test_name, env);
    if (test == null) test = create_fence_drain_test(test_name, env);
    if (test == null) test = create_wr_cap_test(test_name, env);
    if (test == null) test = create_commit_fence_test(test_name, env);
    if (test == null) begin
      $display("FAIL tb_top: no test named %s", test_name);
      $fatal(1, "tb_top: no test named %s", test_name);
    end
    watchdog = test.watchdog;
    void'($value$plusargs("watchdog=%d", watchdog));
    $display("tb_top: test %s, seed %0d, CONNS %0d, CONTEXTS %0d, RXBUF_BYTES %0d", test_name,
             seed, CONNS, CONTEXTS, RXBUF_BYTES);

    env.start();
    env.reset_dut(16);
    env.wait_init();
    test.body();
    env.final_checks();

    if (env.total_errors() == 0) $display("PASS tb_top %s: %s", test_name, env.figures());
    else begin
      $display("FAIL tb_top %s: %0d errors, %s", test_name, env.total_errors(), env.figures());
      $fatal(1, "tb_top: %0d errors", env.total_errors());
    end
    $finish;
  end

  // WATCHDOG
  initial begin
    do @(posedge clk); while (env == null || watchdog == 0 || env.cycle < watchdog);
    $display("FAIL tb_top %s: watchdog at %0d cycles:%s", test_name, env.cycle,
             env.pending_summary());
    $fatal(1, "tb_top: watchdog");
  end
endmodule
