// FENCE DRAIN
// Fences of a connection that still has beats queued for tx or W beats
// pending, while that port is held not ready for long stretches. With only
// FAULT enabled, o_irq rises two edges after the fence-complete entry is
// pushed at the earliest, so a beat of the fenced connection on the edge
// before the rise or later came after its fence-complete.

// Ports seen by edge number, which is the memory port's cycle count
class ero_fence_drain_watch;
  ero_env env;
  int conn = -1;  // connection on watch, -1 for none
  longint unsigned armed_edge;  // FENCE written, 0 while not armed
  longint unsigned irq_edge;  // first edge with o_irq high since then
  longint unsigned last_tx_edge;  // last tx beat of the connection
  longint unsigned tx_beats;
  longint unsigned tx_drained;  // tx beats of the connection after armed_edge
  longint unsigned aw_count;
  longint unsigned w_ends;  // W beats with WLAST
  bit in_segment;  // a tx segment of the connection has started and not ended
  int unsigned late_reported;

  function new(ero_env env);
    this.env = env;
  endfunction

  function void fail(string text);
    if (late_reported < 10) env.fail(text);
    late_reported++;
  endfunction

  // Fence about to be written on conn; the fault FIFO must be empty
  function void arm(int unsigned fenced);
    conn = int'(fenced);
    armed_edge = env.memory_port.cycle;
    irq_edge = 0;
    tx_drained = 0;
    if ($root.tb_top.irq) fail("o_irq is high before the fence, so fence-complete can't be timed");
  endfunction

  task run();
    forever begin
      bit irq;
      bit beat;
      bit last;
      rx_user_t user;
      longint unsigned edge_number;

      @(posedge env.tx_vif.clk);
      irq = $root.tb_top.irq;
      user = rx_user_t'(env.tx_vif.tuser);
      beat = env.tx_vif.rst_n && env.tx_vif.tvalid && env.tx_vif.tready && conn >= 0
          && int'(user.conn) == conn;
      last = env.tx_vif.tlast;
      if (env.axi_vif.awvalid && env.axi_vif.awready) aw_count++;
      if (env.axi_vif.wvalid && env.axi_vif.wready && env.axi_vif.wlast) w_ends++;
      @(negedge env.tx_vif.clk);
      edge_number = env.memory_port.cycle;

      // Fence-complete, and a beat on the edge before it
      if (armed_edge != 0 && irq_edge == 0 && irq) begin
        irq_edge = edge_number;
        if (tx_drained != 0 && last_tx_edge + 1 >= irq_edge)
          fail($sformatf(
               "tx beat of connection %0d on edge %0d, one edge before o_irq rose on edge %0d",
               conn,
               last_tx_edge,
               irq_edge
               ));
      end

      if (!beat) continue;
      tx_beats++;
      last_tx_edge = edge_number;
      in_segment   = !last;
      if (armed_edge != 0) tx_drained++;
      if (irq_edge != 0)
        fail($sformatf(
             "tx beat of connection %0d on edge %0d, after its fence-complete (o_irq from edge %0d)",
             conn,
             edge_number,
             irq_edge
             ));
    end
  endtask

  // Every write of the connection issued, sent and answered before its fence-complete;
  // returns the bursts whose last W beat came after the fence was written
  function int unsigned check_writes();
    int unsigned drained = 0;
    longint unsigned last_w = 0;
    longint unsigned last_b = 0;
    if (irq_edge == 0) return 0;
    foreach (env.memory_port.records[i]) begin
      ero_axi_write_record record = env.memory_port.records[i];
      if (record.conn != conn) continue;
      if (record.cycle > armed_edge) drained++;
      if (record.cycle > last_w) last_w = record.cycle;
      if (record.responded && record.response_cycle > last_b) last_b = record.response_cycle;
      if (record.issued + 1 >= irq_edge || record.cycle + 1 >= irq_edge)
        fail($sformatf(
             "%s of connection %0d: AW from edge %0d, last W beat on edge %0d, %s %0d",
             record.describe(),
             conn,
             record.issued,
             record.cycle,
             "not before its fence-complete, o_irq from edge",
             irq_edge
             ));
      else if (!record.responded || record.response_cycle + 1 >= irq_edge)
        fail($sformatf(
             "%s of connection %0d: B on edge %0d (responded %0d), %s %0d",
             record.describe(),
             conn,
             record.response_cycle,
             record.responded,
             "not before its fence-complete, o_irq from edge",
             irq_edge
             ));
    end
    $display("fence drain: last W beat and last B of connection %0d %0d and %0d edges %s", conn,
             irq_edge - last_w, irq_edge - last_b, "before o_irq rose");
    return drained;
  endfunction
endclass

// TRANSMIT DRAIN
// Connection 0 queues one short PDU while tx is held not ready, so all of its
// beats can wait in the output. tx then takes a beat or two, which starts the
// segment, and is held again far longer than the other fence steps take while
// connection 0 is fenced. The rest of the segment must leave after the release
// and before fence-complete.
class ero_test_fence_drain_tx extends ero_tx_test;
  localparam int unsigned FILL = 3_000;  // cycles for the PDU to reach the output
  localparam int unsigned HOLD = 20_000;  // tx not ready from the FENCE, cycles
  ero_fence_firmware steps;
  ero_fence_drain_watch watch;

  function new(ero_env env);
    super.new(env);
    steps = new(env);
    watch = new(env);
    watchdog = 600_000;
  endfunction

  task body();
    int unsigned share = env.fair_share(2 * 3);
    ero_conn_mode mode;
    int unsigned done[$];
    int unsigned waited = 0;
    longint unsigned beats;
    longint unsigned release_edge;

    attach();
    steps.tx = tx;
    env.backpressure(1);
    env.cap_sink.ready_percent = 100;
    enable_tx(0, ROLE_TARGET, share);
    enable_tx(1, ROLE_INITIATOR, share);
    mode = env.modes[0].copy();
    env.credit.buffer_bytes = env.rxbuf_bytes;
    steps.enable_irq();
    watch.conn = 0;
    fork
      watch.run();
    join_none

    // Connection 0 sends freely first
    for (int unsigned n = 0; n < 4; n++)
      void'(data(
          WR_C2H_DATA,
          0,
          env.rng.range(
              1000, 5000
          ),
          16'(env.rng.next32()),
          16'h0,
          0,
          1'b1,
          env.rng.chance(
              80)
      ));
    tx.wait_sent(100_000);
    check(watch.tx_beats >= 8, "connection 0 sent fewer than 8 beats");

    // One PDU queued behind a held tx, then one or two of its beats taken
    env.tx_sink.hold_cycles = 64'(FILL + HOLD);
    void'(data(
        WR_C2H_DATA, 0, env.rng.range(800, 1300), 16'(env.rng.next32()), 16'h0, 0, 1'b1, 1'b1
    ));
    env.wait_cycles(FILL);
    beats = watch.tx_beats;
    env.tx_sink.hold_cycles = 0;
    while (watch.tx_beats == beats && waited < 1_000) begin
      env.wait_cycles(1);
      waited++;
    end
    env.tx_sink.hold_cycles = 64'(HOLD);
    release_edge = env.memory_port.cycle + 64'(HOLD);
    check(watch.in_segment, "no segment of connection 0 in progress behind the held tx");

    // Fence while tx is held
    watch.arm(0);
    steps.fence(0);
    for (int unsigned n = 0; n < 3; n++)
      void'(data(
          WR_H2C_DATA,
          1,
          env.rng.range(
              100, 4000
          ),
          16'(env.rng.next32()),
          16'(env.rng.next32()),
          0,
          1'b1,
          1'b0
      ));
    steps.take(1, done);
    check(done.size() == 1 && done[0] == 0, "the fence of connection 0 did not complete");
    tx.wait_sent(200_000);
    env.wait_settled(200_000);

    // The segment's rest left after the release and before fence-complete
    check(watch.irq_edge != 0, "o_irq never rose after the fence of connection 0");
    check(watch.irq_edge == 0 || watch.irq_edge > release_edge, $sformatf(
          "%s %0d, before tx was ready again on edge %0d with a segment of connection 0 unfinished",
          "the fence of connection 0 completed (o_irq) on edge",
          watch.irq_edge,
          release_edge
          ));
    check(watch.last_tx_edge >= release_edge, $sformatf(
          "no beat of connection 0 left tx after the release on edge %0d", release_edge));
    $display("fence_drain_tx: %0d beats of connection 0 left tx in the %0d edges %s, %s %0d",
             watch.tx_drained, watch.irq_edge - watch.armed_edge,
             "from the FENCE write to fence-complete", "the last on edge",
             longint'(watch.irq_edge) - longint'(watch.last_tx_edge));

    // Connection 0 sends again after a fresh enable
    watch.conn = -1;
    steps.reopen(0, mode);
    for (int unsigned n = 0; n < 3; n++)
      void'(data(
          WR_C2H_DATA, 0, env.rng.range(100, 5000), 16'(env.rng.next32()), 16'h0, 0, 1'b1, 1'b1
      ));
    tx.wait_sent(200_000);
    env.wait_settled(200_000);
  endtask
endclass

// WRITE DRAIN
// Connection 0 is fenced while its bursts wait for WREADY, which then stays
// low for HOLD cycles. Connection 1 keeps receiving meanwhile, so buffer cells
// that a flush frees are written again before W moves. Every burst of
// connection 0 gets all its W beats and its B before fence-complete, and each
// of its bytes is the one its command expects.
class ero_test_fence_drain_write extends ero_fence_test;
  localparam int unsigned STRETCH = 500;  // WREADY low, cycles
  localparam int unsigned HOLD = 6_000;  // WREADY low from the FENCE, cycles
  ero_fence_drain_watch watch;
  bit throttle;

  function new(ero_env env);
    super.new(env);
    watch = new(env);
    watchdog = 800_000;
  endfunction

  // Four ready cycles in every STRETCH + 4, leaving WREADY alone once stopped
  task hold_w();
    while (throttle) begin
      env.memory_port.w_ready_percent = 0;
      env.wait_cycles(STRETCH);
      if (!throttle) break;
      env.memory_port.w_ready_percent = 100;
      env.wait_cycles(4);
    end
  endtask

  task body();
    int unsigned share = env.fair_share(4);
    ero_conn_mode mode;
    int unsigned done[$];
    int unsigned waited = 0;
    int unsigned drained;

    env.backpressure(1);
    env.cap_sink.ready_percent = 100;
    env.memory_port.w_ready_percent = 100;
    mode = env.new_mode(ROLE_INITIATOR, share, share);
    env.enable(0, mode);
    // Connection 1 may take every free cell, so cells that the flush frees are refilled at once
    env.enable(1, env.new_mode(ROLE_INITIATOR, share, env.rxbuf_bytes));
    start_checks();
    fork
      watch.run();
    join_none

    // Connection 0 alone writes, so the bursts waiting for W are its own
    throttle = 1'b1;
    fork
      hold_w();
    join_none
    void'(env.read_command(0, 24000, 1448, 4, 2, 1'b1, 1'b0));
    while (!(watch.w_ends != 0 && watch.aw_count > watch.w_ends) && waited < 100_000) begin
      env.wait_cycles(1);
      waited++;
    end
    check(watch.aw_count > watch.w_ends, "no burst of connection 0 waited for its W beats");
    throttle = 1'b0;
    env.memory_port.w_ready_percent = 0;
    watch.arm(0);
    fork
      begin
        env.wait_cycles(HOLD);
        env.memory_port.w_ready_percent = 100;
      end
    join_none
    steps.fence(0);
    void'(traffic(1, 12000));
    void'(traffic(1, 6000));
    steps.entry_limit = 150_000;
    steps.take(1, done);
    check(done.size() == 1 && done[0] == 0, "the fence of connection 0 did not complete");
    env.wait_settled(300_000);
    env.release_tags();

    // Its last W beats and Bs came between the fence and fence-complete
    check(watch.irq_edge != 0, "o_irq never rose after the fence of connection 0");
    drained = watch.check_writes();
    check(drained != 0, "no burst of connection 0 finished its W beats after its FENCE");
    $display("fence_drain_write: %0d bursts of connection 0 ended in the %0d edges %s", drained,
             watch.irq_edge - watch.armed_edge, "from the FENCE write to fence-complete");

    // Both connections place again
    watch.conn = -1;
    steps.reopen(0, mode);
    void'(traffic(0, 8000));
    void'(traffic(1, 4000));
    env.wait_settled(300_000);
    expect_no_entries("at the end");
  endtask
endclass

function automatic ero_test create_fence_drain_test(string name, ero_env env);
  ero_test_fence_drain_tx transmit;
  ero_test_fence_drain_write write;
  case (name)
    "fence_drain_tx": begin
      transmit = new(env);
      return transmit;
    end
    "fence_drain_write": begin
      write = new(env);
      return write;
    end
    default: return null;
  endcase
endfunction
