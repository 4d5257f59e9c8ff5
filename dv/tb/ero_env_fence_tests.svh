// FENCE SEQUENCE
// Firmware's side of a fence: the fault FIFO entry and what holds at
// fence-complete, the close, the disable and a fresh enable.
class ero_fence_firmware;
  localparam int unsigned REASON_FENCE = 6;
  localparam int unsigned REASON_FENCED_MODE = 8;
  localparam bit [31:0] ST_ENABLED = 32'h1 << CONN_ENABLED;
  localparam bit [31:0] ST_FENCING = 32'h1 << CONN_FENCING;
  localparam bit [31:0] ST_FENCED = 32'h1 << CONN_FENCED;
  localparam bit [31:0] ST_CLOSED = 32'h1 << CONN_CLOSED;
  localparam bit [31:0] ST_REPORTED = 32'h1 << CONN_REPORTED;
  localparam bit [31:0] ST_ALL = ST_ENABLED | ST_FENCING | ST_FENCED | ST_CLOSED | ST_REPORTED;

  ero_env env;
  ero_env_tx tx;  // transmit checks, where the test has them
  int unsigned entry_limit = 60_000;  // cycles to wait for a fault FIFO entry
  int unsigned close_limit = 40_000;  // cycles to wait for CLOSED
  bit keep_granted = 1'b1;  // the TCP engine sends its granted bytes before it closes
  bit [31:0] codes[int unsigned];  // codes the fence-complete entry of a connection may carry
  bit fault_used[int unsigned];  // model faults already matched to an entry
  bit entry_taken[int unsigned];  // connections whose entry was taken since their enable
  int unsigned entries;
  ero_work_request dropped[int unsigned][$];  // requests not wholly sent at fence-complete
  int unsigned records_cut;  // long records left open on cap at fence-complete
  longint unsigned done_cycle[int unsigned];  // fence-complete seen

  function new(ero_env env);
    this.env = env;
  endfunction

  local function void check(bit condition, string text);
    if (!condition) env.fail(text);
  endfunction

  // REGISTERS
  task status(int unsigned conn, output bit [31:0] value);
    env.firmware.write(REG_MODE_CONN, 32'(conn));
    env.firmware.read(REG_CONN_STATUS, value);
  endtask

  task expect_status(int unsigned conn, bit [31:0] expected, bit [31:0] mask, string what);
    bit [31:0] value;
    status(conn, value);
    check((value & mask) == expected, $sformatf(
          "connection %0d %s: CONN_STATUS %h, expected %h in bits %h",
          conn,
          what,
          value,
          expected,
          mask
          ));
  endtask

  task fault_count(output int unsigned count);
    bit [31:0] value;
    env.firmware.read(REG_FAULT_STATUS, value);
    count = 32'(value[10:0]);
  endtask

  // Header and data digest error counts against the model
  task expect_digest_errors(int unsigned conn, string what);
    ero_rx_connection_model state = env.model.connection(conn);
    longint unsigned header = (state.header_digest_errors > 65535) ? 65535 :
        state.header_digest_errors;
    longint unsigned data = (state.data_digest_errors > 65535) ? 65535 : state.data_digest_errors;
    bit [31:0] value;
    env.firmware.write(REG_MODE_CONN, 32'(conn));
    env.firmware.read(REG_DIGEST_ERRS, value);
    check(64'(value[15:0]) == header && 64'(value[31:16]) == data, $sformatf(
          "connection %0d %s: DIGEST_ERRS %h, expected %0d header and %0d data digest errors",
          conn,
          what,
          value,
          header,
          data
          ));
  endtask

  task expect_guar_free(string what);
    bit [31:0] value;
    env.firmware.read(REG_GUAR_FREE, value);
    check(value == 32'(env.guar_pool() - env.guar_given), $sformatf(
          "GUAR_FREE %0d %s, expected %0d", value, what, env.guar_pool() - env.guar_given));
  endtask

  task enable_irq();
    env.firmware.write(REG_IRQ_ENABLE, 32'h1 << IRQ_FAULT);
  endtask

  // FENCE WRITE
  // Bytes accepted on rx up to the write's response may still be taken
  task fence(int unsigned conn);
    bit ignored = env.model.connection(conn).faulted || !env.model.mode(conn).enable;
    if (!ignored) env.intake.fence(conn);
    env.firmware.write(REG_FENCE, 32'(conn));
    if (ignored) return;
    env.model.fence_written(conn, env.arrived_bytes(conn), env.cycle);
    env.credit.fence(conn, env.cycle);
    codes[conn] = 32'h1 << ERR_FENCE_CMD;
    if (env.trace) $display("env: cycle %0d FENCE of connection %0d answered", env.cycle, conn);
  endtask

  // Codes that the entry of a connection may carry: a FENCE write's, or those of the model's
  // first fault of the connection not yet matched
  local function bit [31:0] allowed_codes(int unsigned conn);
    if (codes.exists(conn)) return codes[conn];
    foreach (env.model.faults[i])
    if (env.model.faults[i].conn == conn && !fault_used.exists(i)) begin
      fault_used[i] = 1'b1;
      codes[conn]   = env.model.faults[i].codes;
      return codes[conn];
    end
    return '0;
  endfunction

  // Head of the fault FIFO, waiting for one; VALID clear when none came
  task wait_entry(output bit [31:0] head);
    longint unsigned start = env.cycle;
    forever begin
      env.firmware.read(REG_FAULT_HEAD, head);
      if (head[31] || env.cycle - start >= 64'(entry_limit)) break;
      env.wait_cycles(16);
    end
    check(head[31], $sformatf(
          "no fault FIFO entry within %0d cycles (%0d taken so far)", entry_limit, entries));
  endtask

  // FENCE-COMPLETE
  // What holds once the entry is there; returns the connection
  task complete(bit [31:0] head, output int conn);
    err_code_e code = err_code_e'(head[20:16]);
    bit [31:0] allowed;
    bit [31:0] value;
    int unsigned count;

    conn = int'(head[9:0]);
    allowed = allowed_codes(conn);
    entries++;
    if (env.trace)
      $display("env: cycle %0d fault FIFO entry conn %0d %s", env.cycle, conn, code.name());
    check(!entry_taken.exists(conn), $sformatf("second fault FIFO entry of connection %0d", conn));
    entry_taken[conn] = 1'b1;
    check(allowed != 0, $sformatf(
          "fault FIFO entry of connection %0d with %s, which was never fenced", conn, code.name()));
    check(allowed == 0 || allowed[code], $sformatf(
          "fault FIFO entry of connection %0d carries %s, expected one of %b",
          conn,
          code.name(),
          allowed
          ));
    check(env.model.connection(conn).faulted, $sformatf(
          "fence-complete of connection %0d, which the model did not fence", conn));

    env.firmware.read(REG_IRQ_STATUS, value);
    check(value[IRQ_FAULT], $sformatf("IRQ_STATUS %h without FAULT while an entry is queued", value
          ));
    fault_count(count);
    check(count >= 1, $sformatf("FAULT_STATUS shows %0d entries while the head is valid", count));
    expect_status(conn, ST_ENABLED | ST_FENCED | ST_REPORTED,
                  ST_ENABLED | ST_FENCING | ST_FENCED | ST_REPORTED, "at fence-complete");
    expect_digest_errors(conn, "at fence-complete");

    // Nothing of the connection is left in flight
    check(
        env.board.writes_open(conn) == 0, $sformatf(
        "connection %0d has %0d writes open after fence-complete", conn, env.board.writes_open(conn)
        ));
    foreach (env.model.commands[i]) begin
      ero_command command = env.model.commands[i];
      if (command.conn == conn && command.list_bytes != 0 && env.memory_port.read_open(
              command.list_addr, command.list_bytes
          ))
        env.fail($sformatf(
                 "extent fetch of tag %h (conn %0d) open after fence-complete", command.tag, conn));
    end
    env.model.fence_complete(conn, env.cycle);
    env.credit.fence(conn, env.cycle);
    env.intake.fence(conn);
    done_cycle[conn] = env.cycle;

    // A long record cut by the fence stays without its last fragment; a later one would be
    // taken as a record without its first
    if (env.cap_assembler.open.exists(conn)) begin
      records_cut++;
      $display("env: cycle %0d connection %0d: a %0d-byte CAP_SQE was cut by its fence", env.cycle,
               conn, env.cap_assembler.open[conn].bytes.size());
      env.cap_assembler.open.delete(conn);
    end
    // Every notice of the connection leaves cap before its fence completes. Without send window
    // nothing was sent, so each stored request came back as CAP_FLUSHED.
    if (tx == null && env.intake.held.exists(conn) && env.intake.held[conn].size() != 0)
      env.fail($sformatf(
               "connection %0d: %0d stored requests not returned as CAP_FLUSHED at fence-complete",
               conn,
               env.intake.held[conn].size()
               ));
    if (tx != null) transmit_complete(conn);
    else if (env.intake.stored.exists(conn)) begin
      // Without send window nothing was sent, so every stored request is dropped
      env.intake.pool_used -= (env.intake.pool_used > env.intake.stored[conn]) ?
          env.intake.stored[conn] : env.intake.pool_used;
      env.intake.stored[conn] = 0;
    end
  endtask

  // Transmit side: no payload read open, the unsent requests dropped, and the stream cut where
  // the last segment ended
  local function void transmit_complete(int unsigned conn);
    ero_work_request requests[$];
    foreach (tx.reads_open[id])
    foreach (tx.payloads[i])
    if (tx.payloads[i].item.request.conn == conn && tx.reads_open[id].address >= tx.payloads[i].low
        && tx.reads_open[id].address < tx.payloads[i].high)
      env.fail($sformatf(
               "payload read at %h of connection %0d open after fence-complete",
               tx.reads_open[id].address,
               conn
               ));
    tx.model.fence_complete(conn, requests);
    dropped[conn] = requests;
    if (tx.streams.exists(conn)) tx.streams[conn].bytes.delete();
    foreach (requests[i]) begin
      if (env.intake.stored.exists(conn) && env.intake.stored[conn] != 0) env.intake.stored[conn]--;
      if (env.intake.pool_used != 0) env.intake.pool_used--;
    end
  endfunction

  // CLOSE AND DISABLE
  // The TCP engine sends what it holds credit for, or nothing, and closes
  function void close(int unsigned conn);
    ero_rx_connection source = env.tcp.connection(conn);
    if (source.close_requested) return;
    if (keep_granted) begin
      while (longint'(source.pending.size()) > source.credit) void'(source.pending.pop_back());
    end else source.pending.delete();
    env.tcp.request_close(conn);
  endfunction

  task wait_closed(int unsigned conn);
    longint unsigned start = env.cycle;
    bit [31:0] value;
    close(conn);
    forever begin
      status(conn, value);
      if ((value & ST_CLOSED) != 0 || env.cycle - start >= 64'(close_limit)) break;
      env.wait_cycles(16);
    end
    check((value & ST_CLOSED) != 0, $sformatf(
          "connection %0d: CONN_STATUS %h without CLOSED %0d cycles after the close was queued",
          conn,
          value,
          close_limit
          ));
  endtask

  task disable_commit(int unsigned conn, output bit refused, output int unsigned reason,
                      input bit enable = 1'b0, input bit retry = 1'b0);
    ero_conn_mode  mode = env.modes[conn].copy();
    ero_mode_words words = new();
    mode.enable = enable;
    words.from_mode(mode);
    if (retry) env.firmware.commit_disable(conn, words, refused, reason);
    else env.firmware.commit(conn, words, refused, reason);
  endtask

  task expect_refused(int unsigned conn, string what);
    bit refused;
    int unsigned reason;
    disable_commit(conn, refused, reason);
    check(refused && reason == REASON_FENCE, $sformatf(
          "connection %0d: disable %s answered REFUSED %0d REASON %0d, expected reason 6",
          conn,
          what,
          refused,
          reason
          ));
  endtask

  // Modes stay as they are between the fence and the disable
  task expect_mode_frozen(int unsigned conn, string what);
    bit refused;
    int unsigned reason;
    disable_commit(conn, refused, reason, 1'b1);
    check(refused && reason == REASON_FENCED_MODE, $sformatf(
          "connection %0d: a commit keeping ENABLE %s answered REFUSED %0d REASON %0d, %s",
          conn,
          what,
          refused,
          reason,
          "expected reason 8"
          ));
  endtask

  // Enabled connections other than skip whose fence opened and whose entry was not taken
  local function void fences_open(int unsigned skip, ref int unsigned open[$]);
    open.delete();
    foreach (env.modes[other]) begin
      if (other == skip || !env.modes[other].enable || entry_taken.exists(other)) continue;
      if (env.model.connection(other).faulted || codes.exists(other)) open.push_back(other);
    end
  endfunction

  // FAULT_STATUS with REPORTED of each open fence at the same moment. Only retire pops, so an
  // unchanged count around the status reads means that no entry was pushed between them.
  task fault_snapshot(const ref int unsigned open[$], output int unsigned count,
                      output bit reported[int unsigned]);
    int unsigned again;
    for (int unsigned attempt = 0; attempt < 8; attempt++) begin
      fault_count(count);
      foreach (open[i]) begin
        bit [31:0] value;
        status(open[i], value);
        reported[open[i]] = value[CONN_REPORTED];
      end
      fault_count(again);
      if (again == count) return;
    end
    env.fail($sformatf("FAULT_STATUS changed in each of 8 snapshots of %0d open fences", open.size()
             ));
  endtask

  // After fence-complete: close, a refused disable while the entry is queued, the pop and the
  // disable, which returns G
  task retire(int unsigned conn);
    bit refused;
    int unsigned reason;
    int unsigned queued;
    int unsigned left;
    int unsigned pushed = 0;
    int unsigned open[$];
    bit earlier[int unsigned];
    bit later[int unsigned];
    bit [31:0] value;
    bit [31:0] head;

    wait_closed(conn);
    expect_status(conn, ST_ENABLED | ST_FENCED | ST_CLOSED | ST_REPORTED, ST_ALL, "closed");
    expect_refused(conn, "with its entry queued");

    // Pop; entries of fences that completed meanwhile count as pushed
    fences_open(conn, open);
    fault_snapshot(open, queued, earlier);
    env.firmware.read(REG_FAULT_HEAD, head);
    check(head[31] && 32'(head[9:0]) == conn, $sformatf(
          "fault FIFO head %h before the pop, expected connection %0d", head, conn));
    env.firmware.write(REG_FAULT_POP, 32'd1);
    fault_snapshot(open, left, later);
    foreach (open[i]) if (later[open[i]] && !earlier[open[i]]) pushed++;
    check(left + 1 == queued + pushed, $sformatf(
          "FAULT_STATUS went from %0d to %0d on a pop, with %0d entries of other fences pushed",
          queued,
          left,
          pushed
          ));
    // A fence that completes before the second count read may set FAULT again
    if (left == 0) begin
      env.firmware.read(REG_IRQ_STATUS, value);
      fault_count(left);
      check(left != 0 || !value[IRQ_FAULT], $sformatf(
            "IRQ_STATUS %h keeps FAULT with the fault FIFO empty", value));
    end
    expect_status(conn, ST_ENABLED | ST_FENCED | ST_CLOSED, ST_ALL, "popped");

    if (tx != null) tx.close_window(conn);
    disable_commit(conn, refused, reason, 1'b0, 1'b1);
    check(!refused, $sformatf(
          "connection %0d: disable after fence, close and pop refused, reason %0d", conn, reason));
    if (refused) return;
    env.credit.disable_connection(conn, env.firmware.disable_response);
    env.guar_given -= env.modes[conn].guar;
    env.model.disable_connection(conn);
    env.intake.enabled[conn] = 1'b0;
    expect_status(conn, '0, ST_ENABLED, "disabled");
    expect_guar_free($sformatf("after connection %0d was disabled", conn));
  endtask

  // Takes count entries in the order the FIFO gives them and retires each connection;
  // returns the connections
  task take(int unsigned count, ref int unsigned done[$]);
    repeat (count) begin
      bit [31:0] head;
      int conn;
      wait_entry(head);
      if (!head[31]) return;
      complete(head, conn);
      retire(conn);
      done.push_back(conn);
    end
  endtask

  // FRESH ENABLE
  // The TCP engine's stream starts again from offset 0 with new credit
  task reopen(int unsigned conn, ero_conn_mode mode, bit check_status = 1'b1);
    int unsigned waited = 0;
    while (env.in_flight.exists(
        conn
    ) && env.in_flight[conn].size() != 0 && waited < 20_000) begin
      env.wait_cycles(1);
      waited++;
    end
    env.tcp.connections.delete(conn);
    foreach (env.tcp.active[i])
      if (env.tcp.active[i] == conn) begin
        env.tcp.active.delete(i);
        break;
      end
    env.arrived[conn] = 0;
    env.ahead[conn]   = 0;
    env.dues.delete(conn);
    env.in_flight.delete(conn);
    codes.delete(conn);
    entry_taken.delete(conn);
    env.board.restart(conn);
    env.intake.held.delete(conn);
    // The send window starts from zero, and grants offered before the enable would be dropped
    if (tx != null) begin
      ero_tx_window window = tx.window(conn);
      window.open = 1'b0;
      waited = 0;
      while (window.queued != 0 && waited < 20_000) begin
        env.wait_cycles(1);
        waited++;
      end
      window.granted = 0;
      window.sent = 0;
      tx.model.restart(conn);
      tx.segment_bytes[conn] = 0;
      tx.released[conn] = 0;
      if (tx.streams.exists(conn)) tx.streams[conn].bytes.delete();
      tx.broken.delete(conn);
    end
    env.enable(conn, mode);
    if (tx != null) tx.open_window(conn);
    if (!check_status) return;
    expect_status(conn, ST_ENABLED, ST_ALL, "after a new enable");
    expect_digest_errors(conn, "after a new enable");
  endtask
endclass

// Moves the first count PDUs of a byte stream to a queue of their own
function automatic void take_pdus(ref byte unsigned bytes[$], ref byte unsigned taken[$],
                                  input int unsigned count);
  taken.delete();
  repeat (count) begin
    int unsigned plen;
    if (bytes.size() < 8) return;
    plen = get_le32(bytes, 4);
    repeat (plen) taken.push_back(bytes.pop_front());
  end
endfunction

// FENCE TESTS
class ero_fence_test extends ero_test;
  ero_fence_firmware steps;

  function new(ero_env env);
    super.new(env);
    steps = new(env);
    watchdog = 1_000_000;
  endfunction

  // Every test keeps the sum of G + K within the pool, so each new enable is granted G at once.
  // Capsule latency has tests of its own, so its bound is lifted here, while cap stays ready in
  // some tests for the bound on records after a FENCE write.
  task start_checks();
    env.credit.buffer_bytes = env.rxbuf_bytes;
    env.board.latency_limit = 100_000;
    steps.enable_irq();
  endtask

  // A read of the initiator or an R2T of the target, with its data
  function ero_env_request traffic(int unsigned conn, int unsigned length);
    if (env.modes[conn].role == ROLE_INITIATOR)
      return env.read_command(
          conn,
          length,
          env.rng.chance(
              50
          ) ? 4096 : 1448,
          env.rng.range(
              1, 4
          ),
          env.rng.range(
              0, 2
          ),
          env.rng.chance(
              50
          ),
          1'b0
      );
    return env.r2t_command(
        conn,
        16'(env.rng.next32()),
        env.rng.range(
            0, 4096
        ),
        length,
        env.rng.chance(
            50
        ) ? 4096 : 2048,
        env.rng.range(
            1, 4
        ),
        env.rng.range(
            0, 2
        ),
        1'b0
    );
  endfunction

  task wait_accepted(ero_env_request item);
    int unsigned waited = 0;
    while (!item.accepted && waited < 20_000) begin
      env.wait_cycles(1);
      waited++;
    end
    check(item.accepted, "a work request was not accepted within 20,000 cycles");
  endtask

  task wait_fault(int unsigned conn);
    int unsigned waited = 0;
    while (env.live(
        conn
    ) && waited < 40_000) begin
      env.wait_cycles(1);
      waited++;
    end
    check(!env.live(conn), $sformatf("connection %0d was not faulted by the model", conn));
  endtask

  task expect_no_entries(string what);
    int unsigned count;
    steps.fault_count(count);
    check(count == 0, $sformatf("%0d fault FIFO entries %s", count, what));
  endtask
endclass

// IDLE CONNECTION
// FENCE on an idle connection, the refused disables, the pop, and a fresh
// enable that carries traffic again.
class ero_test_fence_idle extends ero_fence_test;
  function new(ero_env env);
    super.new(env);
  endfunction

  task body();
    int unsigned share = env.fair_share(2 * 3);
    ero_conn_mode mode;
    int unsigned done[$];
    int unsigned count;
    longint unsigned opened;
    int unsigned bound;
    bit [31:0] head;

    env.backpressure(1);
    env.cap_sink.ready_percent = 100;
    mode = env.new_mode(ROLE_INITIATOR, share, share);
    env.enable(0, mode);
    env.enable(1, env.new_mode(ROLE_TARGET, share, share));
    start_checks();
    void'(traffic(0, 6000));
    void'(traffic(1, 6000));
    env.wait_settled(100_000);
    steps.expect_status(0, steps.ST_ENABLED, steps.ST_ALL, "before the fence");

    // Fence, then a second FENCE, one of a disabled connection and one above CONNS, all
    // ignored. With nothing in flight the entry comes within about 1,100 + (G + K) / 64 +
    // 2 x POOL_CAP cycles; the bound adds 200 for the polling.
    steps.fence(0);
    opened = env.cycle;
    begin
      bit [31:0] value;
      steps.status(0, value);
      check((value & (steps.ST_FENCING | steps.ST_FENCED)) != 0, $sformatf(
            "CONN_STATUS %h after the FENCE write's response, neither FENCING nor FENCED", value));
      check((value & (steps.ST_FENCING | steps.ST_FENCED)) != (steps.ST_FENCING | steps.ST_FENCED),
            $sformatf("CONN_STATUS %h shows FENCING and FENCED together", value));
      check(
          (value & (steps.ST_ENABLED | steps.ST_CLOSED)) == steps.ST_ENABLED, $sformatf(
          "CONN_STATUS %h after the FENCE write's response, expected ENABLED without CLOSED", value
          ));
    end
    steps.wait_entry(head);
    bound = 1_300 + (mode.guar + mode.cap) / 64 + 2 * POOL_CAP_RESET;
    check(head[31] && env.cycle - opened <= 64'(bound), $sformatf(
          "fence-complete entry of an idle connection seen %0d cycles after its FENCE, bound %0d",
          env.cycle - opened,
          bound
          ));
    steps.expect_refused(0, "while fenced and not closed");
    steps.expect_mode_frozen(0, "while FENCED");
    steps.fence(0);
    steps.fence(env.conns - 1);
    if (env.conns < 1024) steps.fence(env.conns);
    void'(traffic(1, 8000));

    steps.take(1, done);
    expect_no_entries("after the only entry was popped");
    steps.expect_status(env.conns - 1, '0, steps.ST_ALL, "never enabled, after its FENCE");

    // Fresh state and traffic on both
    steps.reopen(0, mode);
    void'(traffic(0, 9000));
    void'(traffic(0, 3000));
    void'(traffic(1, 5000));
    env.wait_settled(200_000);
    steps.fault_count(count);
    check(count == 0, $sformatf("%0d fault FIFO entries at the end", count));
    check(done.size() == 1 && done[0] == 0, "the fence of connection 0 did not complete");
  endtask
endclass

// FENCE DURING A BURST
// Connection 0 is fenced while a long read is placed and its write responses
// are slow; the others keep running, and no byte of theirs lands in its
// buffers.
class ero_test_fence_burst extends ero_fence_test;
  function new(ero_env env);
    super.new(env);
  endfunction

  task body();
    int unsigned count = reduced() ? env.conns : 8;
    int unsigned share = env.fair_share(2 * count);
    ero_conn_mode mode;
    ero_env_request victim;
    int unsigned done[$];
    int unsigned waited = 0;

    env.backpressure(1);
    env.cap_sink.ready_percent = 100;
    env.memory_port.latency_min = 150;
    env.memory_port.latency_max = 400;
    mode = env.new_mode(ROLE_INITIATOR, share, share);
    env.enable(0, mode);
    for (int unsigned conn = 1; conn < count; conn++)
      env.enable(conn, env.new_mode((conn % 2 == 0) ? ROLE_INITIATOR : ROLE_TARGET, share, share));
    start_checks();

    victim = env.read_command(0, 131072, 131072, 4, 2, 1'b1, 1'b0);
    for (int unsigned conn = 1; conn < count; conn++) begin
      void'(traffic(conn, 20000));
      void'(traffic(conn, 4096));
    end

    // Fence with writes of connection 0 in flight
    while ((env.board.writes_open(
        0
    ) == 0 || env.model.commands.size() == 0 || env.model.commands[0].written_bytes < 8192) &&
        waited < 100_000) begin
      env.wait_cycles(1);
      waited++;
    end
    check(env.board.writes_open(0) != 0, "connection 0 never had a write open");
    steps.fence(0);
    for (int unsigned conn = 1; conn < count; conn++) void'(traffic(conn, 12000));
    steps.take(1, done);
    check(done.size() == 1 && done[0] == 0, "the fence of connection 0 did not complete");
    env.wait_settled(400_000);
    env.release_tags();

    // The others were untouched, and connection 0 starts over
    steps.reopen(0, mode);
    void'(traffic(0, 16384));
    for (int unsigned conn = 1; conn < count; conn++) void'(traffic(conn, 3000));
    env.wait_settled(300_000);
    expect_no_entries("at the end");
  endtask
endclass

// FENCE DURING RECORDS
// A target connection is fenced while a long command capsule drains to cap in
// fragments, and an initiator connection while its response is held for
// writes that are not answered until after the fence.
class ero_test_fence_record extends ero_fence_test;
  function new(ero_env env);
    super.new(env);
  endfunction

  task body();
    int unsigned share = env.fair_share(2 * 4);
    ero_conn_mode modes[2];
    ero_env_request held;
    ero_extent extents[$];
    int unsigned done[$];
    int unsigned waited = 0;

    env.backpressure(1);
    env.cap_sink.ready_percent = 100;
    modes[0] = env.new_mode(ROLE_TARGET, 128, 128);
    modes[1] = env.new_mode(ROLE_INITIATOR, share, share);
    env.enable(0, modes[0]);
    env.enable(1, modes[1]);
    env.enable(2, env.new_mode(ROLE_TARGET, share, share));
    env.enable(3, env.new_mode(ROLE_INITIATOR, share, share));
    start_checks();

    // One held completion per connection, so a place the fence failed to free shows at once
    env.firmware.write(REG_HOLD_CAP, 32'd1);

    // Connection 0: capsules with 8 KiB of data that leave cap in fragments
    begin
      byte unsigned bytes[$];
      for (int n = 0; n < 3; n++) env.capsule_cmd(0, 16'(env.rng.next32()), 8000, 1'b0, bytes);
      env.stream(0, bytes);
    end

    // Connection 1: a read whose response waits for writes that are held. The read is short, so
    // its data leaves the buffer within the write cap and the response can arrive.
    held = env.read_command(1, 200, 200, 1, 0, 1'b0, 1'b0);
    held.request.extents(extents);
    foreach (extents[i]) env.memory_port.stall_region(extents[i].address, 64'(extents[i].length));
    void'(traffic(2, 12000));
    void'(traffic(3, 12000));

    // Fence 0 inside a record, 1 with its response held
    while (!env.cap_assembler.open.exists(
        0
    ) && waited < 100_000) begin
      env.wait_cycles(1);
      waited++;
    end
    check(env.cap_assembler.open.exists(0), "no fragmented CAP_SQE of connection 0 seen");
    steps.fence(0);
    waited = 0;
    while (env.model.connection(
        1
    ).completions.size() == 0 && waited < 100_000) begin
      env.wait_cycles(1);
      waited++;
    end
    env.wait_cycles(300);
    check(env.model.connection(1).completions.size() != 0,
          "the response of connection 1 was not held for its writes");
    steps.fence(1);

    // While the writes are held the fence stays open: a second FENCE is ignored and a disable
    // is refused
    steps.fence(1);
    steps.expect_status(1, steps.ST_ENABLED | steps.ST_FENCING,
                        steps.ST_ENABLED | steps.ST_FENCING | steps.ST_FENCED | steps.ST_REPORTED,
                        "with its writes held");
    steps.expect_refused(1, "while its fence is open");
    fork
      begin
        env.wait_cycles(1500);
        foreach (extents[i]) env.memory_port.release_region(extents[i].address);
      end
    join_none
    void'(traffic(2, 6000));
    steps.take(2, done);
    check(done.size() == 2, $sformatf("%0d of 2 fences completed", done.size()));
    env.wait_settled(300_000);
    $display("env: %0d long records were cut by a fence", steps.records_cut);

    // Both start over
    env.release_tags();
    for (int unsigned conn = 0; conn < 2; conn++) steps.reopen(conn, modes[conn]);
    begin
      byte unsigned bytes[$];
      env.capsule_cmd(0, 16'(env.rng.next32()), 3000, 1'b0, bytes);
      env.stream(0, bytes);
    end
    void'(traffic(0, 5000));
    held = env.read_command(1, 200, 200, 1, 0, 1'b0, 1'b0);
    held.request.extents(extents);
    foreach (extents[i]) env.memory_port.stall_region(extents[i].address, 64'(extents[i].length));
    void'(traffic(1, 5000));
    env.wait_cycles(1500);
    foreach (extents[i]) env.memory_port.release_region(extents[i].address);
    env.wait_settled(300_000);
    expect_no_entries("at the end");
  endtask
endclass

// FENCE DURING A RAW RECORD
// Connection 0 is fenced while a long PDU of an unknown type is on its way to
// the exception queue. The queue must keep all 16 places for the others.
class ero_test_fence_raw extends ero_fence_test;
  function new(ero_env env);
    super.new(env);
  endfunction

  task body();
    int unsigned share = env.fair_share(2 * 3);
    ero_conn_mode mode;
    byte unsigned bytes[$];
    int unsigned done[$];
    int unsigned waited = 0;
    longint unsigned half;
    bit [31:0] status;

    env.backpressure(1);
    mode = env.new_mode(ROLE_INITIATOR, 128, 128);
    env.enable(0, mode);
    env.enable(1, env.new_mode(ROLE_INITIATOR, share, share));
    env.enable(2, env.new_mode(ROLE_TARGET, share, share));
    start_checks();

    // Raw PDUs on connection 0, fenced halfway
    for (int n = 0; n < 6; n++) env.raw_pdu(0, 8'h0C + 8'(n % 3), bytes);
    env.stream(0, bytes);
    void'(traffic(1, 6000));
    void'(traffic(2, 6000));
    half = 64'(bytes.size() / 2);
    while (env.arrived_bytes(
        0
    ) < half && waited < 100_000) begin
      env.wait_cycles(1);
      waited++;
    end
    check(env.arrived_bytes(0) >= half, "connection 0 did not send half of its raw PDUs");
    steps.fence(0);
    steps.take(1, done);
    check(done.size() == 1 && done[0] == 0, "the fence of connection 0 did not complete");
    env.wait_settled(200_000);

    // With firmware away, 16 raw records of connection 1 fill every place of the queue
    env.polling = 1'b0;
    while (env.poll_busy) env.wait_cycles(1);
    bytes.delete();
    repeat (16) env.raw_pdu(1, PDU_IC_RESP, bytes);
    env.stream(1, bytes);
    waited = 0;
    do begin
      env.wait_cycles(64);
      waited += 64;
      env.firmware.read(REG_EXQ_STATUS, status);
    end while (status[30:26] < 16 && waited < 40_000);
    check(status[30:26] == 16, $sformatf(
          "EXQ_STATUS %h: %0d raw records in the queue after 16 were sent, expected 16",
          status,
          status[30:26]
          ));
    env.polling = 1'b1;
    env.wait_settled(200_000);

    steps.reopen(0, mode);
    bytes.delete();
    env.raw_pdu(0, PDU_IC_RESP, bytes);
    env.stream(0, bytes);
    void'(traffic(0, 3000));
    env.wait_settled(200_000);
    expect_no_entries("at the end");
  endtask
endclass

// FENCE WITH OPEN CONTEXTS
// Contexts of both roles are open at the fence. After a fresh enable, data
// naming the old tags places nothing and faults the connection.
class ero_test_fence_ctx extends ero_fence_test;
  function new(ero_env env);
    super.new(env);
  endfunction

  task body();
    int unsigned share = env.fair_share(2 * 3);
    ero_conn_mode modes[2];
    byte unsigned stale[2][$];
    int unsigned tags[$];
    int unsigned done[$];

    env.backpressure(1);
    modes[0] = env.new_mode(ROLE_INITIATOR, share, share);
    modes[1] = env.new_mode(ROLE_TARGET, share, share);
    env.enable(0, modes[0]);
    env.enable(1, modes[1]);
    env.enable(2, env.new_mode(ROLE_INITIATOR, share, share));
    start_checks();

    // Three requests per connection in the pool, so entries the fence failed to free show
    env.set_pool_cap(3);

    // Two contexts each, one with its first PDU placed and one untouched
    for (int unsigned conn = 0; conn < 2; conn++) begin
      ero_env_request first;
      ero_env_request second;
      byte unsigned head[$];
      first = (conn == 0) ? env.read_command(0, 8192, 4096, 2, 0, 1'b1, 1'b0) :
          env.r2t_command(1, 16'(env.rng.next32()), 0, 8192, 4096, 2, 0, 1'b0);
      second = (conn == 0) ? env.read_command(0, 4096, 4096, 1, 1, 1'b1, 1'b0) :
          env.r2t_command(1, 16'(env.rng.next32()), 512, 4096, 4096, 1, 1, 1'b0);
      take_pdus(first.follow, head, 1);
      stale[conn]  = {first.follow, second.follow};
      first.follow = head;
      second.follow.delete();
      tags.push_back(32'((conn == 0) ? first.request.cccid : first.request.ttag));
      wait_accepted(first);
      wait_accepted(second);
    end
    void'(traffic(2, 8000));
    env.wait_settled(100_000);
    check(env.model.contexts.size() >= 4, "the contexts were not set up");

    steps.fence(0);
    steps.fence(1);
    steps.take(2, done);
    check(done.size() == 2, $sformatf("%0d of 2 fences completed", done.size()));
    env.wait_settled(100_000);

    // Old tags after a fresh enable
    for (int unsigned conn = 0; conn < 2; conn++) begin
      steps.reopen(conn, modes[conn]);
      env.stream(conn, stale[conn]);
    end
    void'(traffic(2, 8000));
    for (int unsigned conn = 0; conn < 2; conn++) wait_fault(conn);
    done.delete();
    steps.take(2, done);
    check(done.size() == 2, $sformatf("%0d of 2 fences after stale data completed", done.size()));
    env.wait_settled(100_000);

    // Fresh tags work, the old index included
    env.release_tags();
    env.index_busy[32'(tags[0][11:0])] = 1'b1;
    for (int unsigned conn = 0; conn < 2; conn++) steps.reopen(conn, modes[conn]);
    void'(env.read_command(
        0, 3000, 1448, 1, 0, 1'b1, 1'b0, int'({4'(tags[0][15:12] + 4'd1), 12'(tags[0][11:0])})
    ));
    for (int unsigned conn = 0; conn < 2; conn++) void'(traffic(conn, 10000));
    env.wait_settled(200_000);
    expect_no_entries("at the end");
  endtask
endclass

// WINDOW THROUGH A FENCE
// Connection 0 is fenced while the TCP engine holds granted window and keeps
// sending against it; the close retires the rest. Repeated, so credit lost
// or counted twice shows in the next enables and in the buffer bound.
class ero_test_fence_window extends ero_fence_test;
  function new(ero_env env);
    super.new(env);
  endfunction

  task body();
    int unsigned count = reduced() ? env.conns : 8;
    int unsigned share = env.fair_share(2 * count);
    int unsigned rounds = 4;
    ero_conn_mode mode;
    int unsigned done[$];

    env.backpressure(1);
    mode = env.new_mode(ROLE_INITIATOR, share, share);
    env.enable(0, mode);
    for (int unsigned conn = 1; conn < count - 1; conn++)
      env.enable(conn, env.new_mode(ROLE_TARGET, share, share));
    start_checks();

    for (int unsigned round = 0; round < rounds; round++) begin
      ero_rx_connection source;
      byte unsigned bytes[$];
      void'(traffic(0, 12000));
      for (int unsigned conn = 1; conn < count - 1; conn++) void'(traffic(conn, 6000));
      env.wait_settled(200_000);
      env.release_tags();
      source = env.tcp.connection(0);
      check(source.credit > 0, $sformatf("round %0d: connection 0 holds no window", round));

      // The window goes on after the fence: a PDU longer than it, then the close
      steps.fence(0);
      env.data_pdus(0, PDU_C2H_DATA, 16'(env.rng.next32()), 16'h0, 0, 32'(source.credit) + 4096,
                    4096, 1'b1, 1'b0, bytes);
      env.stream(0, bytes);
      for (int unsigned conn = 1; conn < count - 1; conn++) void'(traffic(conn, 4000));
      done.delete();
      steps.take(1, done);
      check(done.size() == 1, $sformatf("round %0d: the fence did not complete", round));
      check(env.tcp.connection(0).pending.size() == 0, $sformatf(
            "round %0d: the TCP engine could not send its granted bytes", round));
      env.wait_settled(200_000);
      env.release_tags();
      steps.reopen(0, mode);
    end

    // The pool still holds G for a late enable, and every connection runs at G + K
    env.enable(count - 1, env.new_mode(ROLE_INITIATOR, share, share));
    for (int unsigned conn = 0; conn < count; conn++) begin
      void'(traffic(conn, 20000));
      void'(traffic(conn, 5000));
    end
    env.wait_settled(400_000);
    expect_no_entries("at the end");
  endtask
endclass

// FAULTS
// A header check, a header digest error or a foreign tag faults connections
// of both roles in mid-traffic; each runs the whole sequence and starts over.
class ero_test_fault extends ero_fence_test;
  string kind;

  function new(ero_env env, string kind);
    super.new(env);
    this.kind = kind;
  endfunction

  // The faulting PDU, after the connection's earlier traffic
  function void bad_pdu(int unsigned conn, ref byte unsigned bytes[$]);
    bit initiator = env.modes[conn].role == ROLE_INITIATOR;
    ero_pdu pdu;
    case (kind)
      "hdr": begin
        case (conn % 4)
          0: pdu = env.new_pdu(conn, initiator ? PDU_CAPSULE_CMD : PDU_CAPSULE_RESP);
          1: begin
            pdu = env.new_pdu(conn, initiator ? PDU_R2T : PDU_CAPSULE_CMD);
            pdu.hlen_override = initiator ? 28 : 76;
          end
          2: begin
            pdu = env.new_pdu(conn, initiator ? PDU_C2H_DATA : PDU_H2C_DATA);
            pdu.success = 1'b1;
            pdu.last_pdu = initiator ? 1'b0 : 1'b1;
            env.rng.fill(pdu.data, 100);
          end
          default: begin
            pdu = env.new_pdu(conn, initiator ? PDU_CAPSULE_RESP : PDU_CAPSULE_CMD);
            pdu.header_digest = !pdu.header_digest;
          end
        endcase
        if (pdu.pdu_type == PDU_CAPSULE_CMD) foreach (pdu.sqe[i]) pdu.sqe[i] = env.rng.next_byte();
        if (pdu.pdu_type == PDU_CAPSULE_RESP) foreach (pdu.cqe[i]) pdu.cqe[i] = env.rng.next_byte();
        pdu.encode(bytes);
      end
      "hdgst": begin
        pdu = env.new_pdu(conn, initiator ? PDU_CAPSULE_RESP : PDU_CAPSULE_CMD);
        if (initiator) foreach (pdu.cqe[i]) pdu.cqe[i] = env.rng.next_byte();
        else foreach (pdu.sqe[i]) pdu.sqe[i] = env.rng.next_byte();
        pdu.header_digest = 1'b1;
        pdu.corrupt_header_digest = 1'b1;
        pdu.encode(bytes);
      end
      default: ;
    endcase
  endfunction

  task body();
    int unsigned count = reduced() ? env.conns : 8;
    int unsigned share = env.fair_share(2 * count);
    int unsigned faulty = count / 2;
    ero_conn_mode modes[int unsigned];
    ero_env_request owners[int unsigned];
    int unsigned done[$];

    env.backpressure(1);
    for (int unsigned conn = 0; conn < count; conn++) begin
      modes[conn] = env.new_mode((conn % 2 == 0) ? ROLE_INITIATOR : ROLE_TARGET, share, share);
      if (kind == "hdgst") modes[conn].hdgst = 1'b1;
      env.enable(conn, modes[conn]);
    end
    start_checks();

    // Traffic everywhere; the faulting PDU follows the faulty connections' data
    for (int unsigned conn = 0; conn < count; conn++) begin
      ero_env_request item = traffic(conn, 9000);
      owners[conn] = item;
      if (conn < faulty && kind != "foreign") begin
        byte unsigned bytes[$];
        bad_pdu(conn, bytes);
        item.follow = {item.follow, bytes};
      end
    end

    // Foreign: each faulty connection names a context of a healthy one of its own role
    if (kind == "foreign") begin
      env.wait_settled(200_000);
      for (int unsigned conn = 0; conn < faulty; conn++) begin
        int unsigned owner = conn + faulty;
        ero_env_request item = traffic(owner, 4096);
        byte unsigned bytes[$];
        // The owner's data stays away, so its context is open when the foreign data comes
        item.follow.delete();
        owners[owner] = item;
        wait_accepted(item);
        if (env.modes[conn].role == ROLE_INITIATOR)
          env.data_pdus(conn, PDU_C2H_DATA, item.request.cccid, 16'h0, 0, 4096, 4096, 1'b1, 1'b0,
                        bytes);
        else
          env.data_pdus(conn, PDU_H2C_DATA, item.request.cccid, item.request.ttag,
                        item.request.data_off, 4096, 4096, 1'b0, 1'b0, bytes);
        env.stream(conn, bytes);
      end
    end

    for (int unsigned conn = 0; conn < faulty; conn++) wait_fault(conn);
    for (int unsigned conn = faulty; conn < count; conn++) void'(traffic(conn, 5000));
    steps.take(faulty, done);
    check(done.size() == faulty, $sformatf("%0d of %0d fences completed", done.size(), faulty));
    env.wait_settled(300_000);

    // Counters of the others, then fresh starts
    for (int unsigned conn = faulty; conn < count; conn++)
      steps.expect_digest_errors(conn, "at the end");
    foreach (done[i]) begin
      steps.reopen(done[i], modes[done[i]]);
      void'(traffic(done[i], 7000));
    end
    env.wait_settled(300_000);
    expect_no_entries("at the end");
  endtask
endclass

// ERRORS THAT FAIL A COMMAND OR FAULT A READ
class ero_test_error extends ero_fence_test;
  string kind;

  function new(ero_env env, string kind);
    super.new(env);
    this.kind = kind;
  endfunction

  // Data digest error on the last PDU of a command whose earlier PDUs are placed
  task digest();
    for (int unsigned conn = 0; conn < 4; conn++) begin
      if (conn % 2 == 0) begin
        void'(env.read_command(conn, 12288, 4096, 2, 2, 1'b1, 1'b1));
        void'(env.read_command(conn, 10000, 3000, 1, 0, 1'b0, 1'b1));
        void'(env.read_command(conn, 4096, 4096, 0, 1, 1'b1, 1'b0));
      end else begin
        byte unsigned bytes[$];
        bit [15:0] cid = 16'(env.rng.next32());
        env.capsule_cmd(conn, 16'(env.rng.next32()), 2000, 1'b1, bytes);
        env.capsule_cmd(conn, 16'(env.rng.next32()), 300, 1'b0, bytes);
        env.stream(conn, bytes);
        void'(env.r2t_command(conn, cid, 0, 9000, 4096, 3, 0, 1'b1));
        void'(env.r2t_command(conn, cid, 9000, 5000, 8192, 0, 2, 1'b0));
      end
    end
  endtask

  // Data beyond the context's end, and data running past it
  task range();
    for (int unsigned conn = 0; conn < 4; conn++) begin
      bit initiator = env.modes[conn].role == ROLE_INITIATOR;
      ero_env_request item = initiator ? env.read_command(
          conn, 8192, 4096, 2, 0, 1'b1, 1'b0
      ) : env.r2t_command(
          conn, 16'(env.rng.next32()), 1024, 8192, 4096, 2, 0, 1'b0
      );
      int unsigned base = initiator ? 0 : 1024;
      bit [15:0] cccid = item.request.cccid;
      bit [15:0] ttag = item.request.ttag;
      byte unsigned head[$];
      take_pdus(item.follow, head, 1);
      item.follow = head;
      if (conn < 2)
        env.data_pdus(conn, initiator ? PDU_C2H_DATA : PDU_H2C_DATA, cccid, ttag, base + 8192 + 256,
                      1000, 1000, 1'b0, 1'b0, item.follow);
      else
        env.data_pdus(conn, initiator ? PDU_C2H_DATA : PDU_H2C_DATA, cccid, ttag, base + 4096, 8192,
                      8192, 1'b0, 1'b0, item.follow);
      if (initiator) env.capsule_resp(conn, cccid, item.follow);
    end
  endtask

  // Writes of one command in each role answered with an error
  task write_error();
    for (int unsigned conn = 0; conn < 4; conn++) begin
      ero_env_request item = traffic(conn, 9000);
      ero_extent all[$];
      item.request.extents(all);
      env.memory_port.fail_region(all[0].address, 64'(all[0].length));
    end
  endtask

  // The extent list of a read fails
  task read_error();
    ero_env_request item = env.read_command(0, 8192, 4096, 0, 3, 1'b1, 1'b0);
    longint unsigned list_addr = item.request.list_addr;
    int unsigned waited = 0;
    int unsigned done[$];
    env.memory_port.fail_region(list_addr, 64);
    void'(traffic(1, 6000));
    while (!env.memory_port.read_open(
        list_addr, 64
    ) && waited < 40_000) begin
      env.wait_cycles(1);
      waited++;
    end
    check(waited < 40_000, "the failing extent list was never read");
    env.model.fault_event(0, ERR_AXI_READ, item.request.cccid);
    env.intake.fence(0);
    steps.take(1, done);
    check(done.size() == 1 && done[0] == 0, "the read error did not fence connection 0");
    env.wait_settled(200_000);
    env.release_tags();
    steps.reopen(0, env.modes[0]);
  endtask

  task body();
    int unsigned share = env.fair_share(2 * 4);

    env.backpressure(1);
    env.cap_sink.ready_percent = 100;
    for (int unsigned conn = 0; conn < 4; conn++)
      env.enable(conn, env.new_mode((conn % 2 == 0) ? ROLE_INITIATOR : ROLE_TARGET, share, share));
    start_checks();

    case (kind)
      "ddgst": digest();
      "range": range();
      "axi_write": write_error();
      default: read_error();
    endcase
    env.wait_settled(300_000);

    // The connections go on
    for (int unsigned conn = 0; conn < 4; conn++) begin
      check(env.live(conn), $sformatf("connection %0d was faulted", conn));
      steps.expect_digest_errors(conn, "after the errors");
      void'(traffic(conn, 6000));
    end
    env.wait_settled(200_000);
    expect_no_entries("at the end");
    foreach (env.model.commands[i])
      if (env.model.commands[i].failed && !env.model.commands[i].fenced)
        check(env.model.commands[i].completion_seen, $sformatf(
              "failed command of tag %h (conn %0d) saw no completion",
              env.model.commands[i].tag,
              env.model.commands[i].conn
              ));
  endtask
endclass

// MANY FENCES AT ONCE
// Header faults and FENCE writes on half the connections within a few cycles,
// while the other half runs traffic.
class ero_test_fence_many extends ero_fence_test;
  function new(ero_env env);
    super.new(env);
  endfunction

  task body();
    int unsigned count = reduced() ? env.conns : 32;
    int unsigned share = env.fair_share(2 * count);
    int unsigned faulty = count / 2;
    int unsigned written = (faulty > 2) ? faulty / 4 : 1;
    ero_conn_mode modes[int unsigned];
    int unsigned done[$];

    env.backpressure(1);
    env.cap_sink.ready_percent = 100;
    for (int unsigned conn = 0; conn < count; conn++) begin
      modes[conn] = env.new_mode((conn % 2 == 0) ? ROLE_INITIATOR : ROLE_TARGET, share, share);
      env.enable(conn, modes[conn]);
    end
    start_checks();
    for (int unsigned conn = 0; conn < count; conn++) void'(traffic(conn, 6000));
    env.wait_settled(300_000);

    // The faults land together: each connection's bad PDU is its only queued byte
    for (int unsigned conn = 0; conn < count; conn++) void'(traffic(conn, 8000));
    env.wait_cycles(200);
    for (int unsigned conn = written; conn < faulty; conn++) begin
      byte unsigned bytes[$];
      ero_pdu pdu = env.new_pdu(
          conn, (modes[conn].role == ROLE_INITIATOR) ? PDU_CAPSULE_CMD : PDU_CAPSULE_RESP
      );
      pdu.encode(bytes);
      env.stream(conn, bytes);
    end
    for (int unsigned conn = 0; conn < written; conn++) steps.fence(conn);
    for (int unsigned conn = written; conn < faulty; conn++) wait_fault(conn);

    steps.take(faulty, done);
    check(done.size() == faulty, $sformatf("%0d of %0d fences completed", done.size(), faulty));
    for (int unsigned conn = faulty; conn < count; conn++) void'(traffic(conn, 3000));
    env.wait_settled(400_000);

    env.release_tags();
    foreach (done[i]) steps.reopen(done[i], modes[done[i]]);
    for (int unsigned conn = 0; conn < count; conn++) void'(traffic(conn, 4000));
    env.wait_settled(400_000);
    expect_no_entries("at the end");
  endtask
endclass

// FENCE ON TRANSMIT
// Connection 0 is fenced with requests queued behind payload reads that are
// held: each request it stored is answered once, and nothing of it leaves tx
// after fence-complete.
class ero_test_fence_tx extends ero_tx_test;
  localparam int unsigned FENCE_TX_BEATS = 227;  // fence stop bound on tx
  ero_fence_firmware steps;
  longint unsigned   fenced_at;  // FENCE answered, 0 while the victim runs

  function new(ero_env env);
    super.new(env);
    steps = new(env);
    watchdog = 1_000_000;
  endfunction

  // No segment of connection 0 starts after the first 227 beats on tx since its fence
  task watch();
    bit in_segment = 1'b0;
    int unsigned beats = 0;
    forever begin
      rx_user_t user;
      @(posedge env.tx_vif.clk);
      if (!(env.tx_vif.tvalid && env.tx_vif.tready)) continue;
      if (fenced_at == 0) beats = 0;
      else beats++;
      user = rx_user_t'(env.tx_vif.tuser);
      if (user.conn != 0) continue;
      if (!in_segment && fenced_at != 0 && beats > FENCE_TX_BEATS)
        env.fail($sformatf(
                 "segment of connection 0 starts on tx at cycle %0d, beat %0d on tx after %s",
                 env.cycle,
                 beats,
                 "its FENCE was answered"
                 ));
      in_segment = !env.tx_vif.tlast;
    end
  endtask

  local function bit held(ero_work_request request);
    if (!env.intake.held.exists(request.conn)) return 1'b0;
    foreach (env.intake.held[request.conn][i])
    if (env.intake.held[request.conn][i] == request) return 1'b1;
    return 1'b0;
  endfunction

  task body();
    int unsigned share = env.fair_share(2 * 3);
    ero_tx_item victims[$];
    ero_tx_item stalled[$];
    int unsigned done[$];
    int unsigned waited = 0;
    ero_conn_mode mode;

    attach();
    steps.tx = tx;
    env.backpressure(1);
    enable_tx(0, ROLE_TARGET, share);
    enable_tx(1, ROLE_INITIATOR, share);
    enable_tx(2, ROLE_TARGET, share);
    mode = env.modes[0].copy();
    env.credit.buffer_bytes = env.rxbuf_bytes;
    steps.enable_irq();
    fork
      watch();
    join_none

    // Data and responses, the later payloads held in memory
    for (int unsigned n = 0; n < 12; n++) begin
      ero_tx_item item;
      if (n % 3 == 1) item = capsule_resp(0);
      else
        item = data(
            WR_C2H_DATA,
            0,
            (n % 3 == 0) ? env.rng.range(
                2000, 12000
            ) : 4096,
            16'(env.rng.next32()),
            16'h0,
            0,
            1'b1,
            env.rng.chance(
                50)
        );
      item.item.request.notify = env.rng.chance(60);
      if (n >= 3 && item.payload) begin
        env.memory_port.stall_region(item.low, item.high - item.low);
        stalled.push_back(item);
      end
      victims.push_back(item);
    end
    for (int unsigned n = 0; n < 6; n++) begin
      void'(data(
          WR_H2C_DATA,
          1,
          env.rng.range(
              100, 9000
          ),
          16'(env.rng.next32()),
          16'(env.rng.next32()),
          0,
          1'b1,
          1'b0
      ));
      void'(data(
          WR_C2H_DATA, 2, env.rng.range(100, 9000), 16'(env.rng.next32()), 16'h0, 0, 1'b1, 1'b1
      ));
    end

    // Fence once a held read is open
    while (waited < 100_000) begin
      bit open = 1'b0;
      foreach (stalled[i])
      if (env.memory_port.read_open(stalled[i].low, stalled[i].high - stalled[i].low)) open = 1'b1;
      if (open) break;
      env.wait_cycles(1);
      waited++;
    end
    check(waited < 100_000, "no held payload read of connection 0 was issued");
    steps.fence(0);
    fenced_at = env.cycle;
    for (int unsigned n = 0; n < 4; n++)
      void'(data(
          WR_H2C_DATA,
          1,
          env.rng.range(
              100, 6000
          ),
          16'(env.rng.next32()),
          16'(env.rng.next32()),
          0,
          1'b1,
          1'b0
      ));
    fork
      begin
        env.wait_cycles(3000);
        foreach (stalled[i]) env.memory_port.release_region(stalled[i].low);
      end
    join_none
    steps.take(1, done);
    check(done.size() == 1 && done[0] == 0, "the fence of connection 0 did not complete");
    tx.wait_sent(200_000);
    env.wait_settled(200_000);

    check_answers(victims, "with a held read");

    // A fresh enable sends again
    fenced_at = 0;
    steps.reopen(0, mode);
    for (int unsigned n = 0; n < 4; n++) begin
      void'(data(
          WR_C2H_DATA, 0, env.rng.range(100, 9000), 16'(env.rng.next32()), 16'h0, 0, 1'b1, 1'b1
      ));
      void'(capsule_resp(0));
    end
    tx.wait_sent(200_000);
    env.wait_settled(200_000);

    // Second round: the window runs dry, so the later requests all wait in the queue
    tx.close_window(0);
    env.wait_cycles(2000);
    victims.delete();
    for (int unsigned n = 0; n < 8; n++) begin
      ero_tx_item item = (n % 2 == 0) ? capsule_resp(
          0
      ) : data(
          WR_C2H_DATA, 0, env.rng.range(4000, 9000), 16'(env.rng.next32()), 16'h0, 0, 1'b1, 1'b0
      );
      victims.push_back(item);
    end
    waited = 0;
    while (!victims[victims.size()-1].item.accepted && waited < 20_000) begin
      env.wait_cycles(1);
      waited++;
    end
    env.wait_cycles(500);
    steps.fence(0);
    fenced_at = env.cycle;
    done.delete();
    steps.take(1, done);
    check(done.size() == 1 && done[0] == 0, "the second fence of connection 0 did not complete");
    tx.wait_sent(200_000);
    env.wait_settled(200_000);
    check_answers(victims, "without window");

    fenced_at = 0;
    steps.reopen(0, mode);
    for (int unsigned n = 0; n < 3; n++) begin
      void'(capsule_resp(0));
      void'(data(
          WR_C2H_DATA, 0, env.rng.range(100, 5000), 16'(env.rng.next32()), 16'h0, 0, 1'b1, 1'b1
      ));
    end
    tx.wait_sent(200_000);
    env.wait_settled(200_000);
  endtask

  // One answer for each stored request: CAP_FLUSHED for those dropped, none for those sent
  // without NOTIFY, and CAP_WR_DONE for those sent with it, which the transmit model checks
  task check_answers(ero_tx_item victims[$], string round);
    int unsigned sent_whole = 0;
    int unsigned dropped = steps.dropped.exists(0) ? steps.dropped[0].size() : 0;
    foreach (victims[i]) begin
      ero_work_request request = victims[i].item.request;
      bit was_dropped = 1'b0;
      if (!victims[i].item.stored) continue;
      foreach (steps.dropped[0][k]) if (steps.dropped[0][k] == request) was_dropped = 1'b1;
      if (!was_dropped) sent_whole++;
      if (was_dropped && held(request))
        env.fail($sformatf("no CAP_FLUSHED for dropped request %s", request.describe()));
      if (!was_dropped && !held(request))
        env.fail($sformatf("CAP_FLUSHED for request %s, which was sent whole", request.describe()));
    end
    check(dropped != 0, $sformatf("the fence %s found no request of connection 0 queued", round));
    $display("env: fence %s: connection 0 had %0d requests sent whole and %0d dropped", round,
             sent_whole, dropped);
  endtask
endclass

function automatic ero_test create_fence_test(string name, ero_env env);
  ero_test_fence_idle idle;
  ero_test_fence_burst burst;
  ero_test_fence_ctx ctx;
  ero_test_fence_window window;
  ero_test_fault fault;
  ero_test_error error;
  ero_test_fence_many many;
  ero_test_fence_tx transmit;
  ero_test_fence_record record;
  ero_test_fence_raw raw;
  case (name)
    "fence_idle": begin
      idle = new(env);
      return idle;
    end
    "fence_burst": begin
      burst = new(env);
      return burst;
    end
    "fence_raw": begin
      raw = new(env);
      return raw;
    end
    "fence_record": begin
      record = new(env);
      return record;
    end
    "fence_ctx": begin
      ctx = new(env);
      return ctx;
    end
    "fence_window": begin
      window = new(env);
      return window;
    end
    "fault_hdr", "fault_hdgst", "fault_foreign": begin
      fault = new(env, name.substr(6, name.len() - 1));
      return fault;
    end
    "err_ddgst", "err_range", "err_axi_write", "err_axi_read": begin
      error = new(env, name.substr(4, name.len() - 1));
      return error;
    end
    "fence_tx": begin
      transmit = new(env);
      return transmit;
    end
    "fence_many": begin
      many = new(env);
      return many;
    end
    default: return null;
  endcase
endfunction
