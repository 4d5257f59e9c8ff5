// SHORT RECORDS AT THE SMALLEST SHARE
// G of 128 and 192 bytes with K 0, both digests on, and short PDUs that leave
// partly filled tail cells ahead of a long header: every PDU must pass. The
// TCP engine sends every granted byte in segments of 1 to 1,448 bytes.
class ero_test_credit_tail extends ero_test;
  function new(ero_env env);
    super.new(env);
    watchdog = 300_000;
  endfunction

  // A 58-byte read on the first round, then an R2T and an ICResp without digests
  function void initiator_round(int unsigned conn, int unsigned round);
    int unsigned length = (round == 0) ? 58 : env.rng.range(1, 120);
    ero_env_request item = env.read_command(conn, length, length, 1, 0, 1'b1, 1'b0);
    int unsigned r2t_length;
    if (item == null) return;
    r2t_length = env.rng.range(1, 65536);
    env.r2t_pdu(conn, 16'(env.rng.next32()), 16'(env.rng.next32()), env.rng.next32(), r2t_length,
                item.follow);
    env.raw_pdu(conn, PDU_IC_RESP, item.follow);
  endfunction

  // An R2T of 1 to 63 bytes with its H2CData, then two capsules
  function void target_round(int unsigned conn);
    repeat (2) begin
      int unsigned length = env.rng.range(1, 63);
      ero_env_request item = env.r2t_command(
          conn, 16'(env.rng.next32()), 0, length, length, 1, 0, 1'b0
      );
      if (item == null) return;
      env.capsule_cmd(conn, 16'(env.rng.next32()), env.rng.range(1, 60), 1'b0, item.follow);
      env.capsule_cmd(conn, 16'(env.rng.next32()), 0, 1'b0, item.follow);
    end
  endfunction

  task body();
    int unsigned rounds = 6;

    env.backpressure(0);
    env.board.latency_limit = 100_000;  // capsule latency has tests of its own
    env.tcp.size_mode = SEGMENT_RANDOM;
    env.tcp.segment_min = 1;
    env.tcp.segment_max = 1448;
    for (int unsigned conn = 0; conn < 4; conn++) begin
      ero_conn_mode mode = env.new_mode(
          (conn % 2 == 0) ? ROLE_INITIATOR : ROLE_TARGET, (conn < 2) ? 128 : 192, 0
      );
      mode.rx_pda = 5'd0;
      env.enable(conn, mode);
    end

    for (int unsigned round = 0; round < rounds; round++) begin
      for (int unsigned conn = 0; conn < 4; conn++)
      if (conn % 2 == 0) initiator_round(conn, round);
      else target_round(conn);
      env.wait_settled(30_000);
      if (!env.settled()) return;
      env.release_tags();
    end
  endtask
endclass

// DATA OUTSIDE AN R2T
// An R2T for 1,000 bytes from offset 4,096 takes 400 bytes, then a PDU below,
// above or past the end of the context: the data is dropped, the transfer ends
// with a failed CAP_H2C_DONE for 400 bytes once the earlier writes have their
// responses, and later data naming the tag finds no valid context.
class ero_test_h2c_range extends ero_fence_test;
  localparam int unsigned R2T_OFFSET = 4096;
  localparam int unsigned R2T_LENGTH = 1000;
  localparam int unsigned FIRST_BYTES = 400;

  ero_env_request items[int unsigned];

  function new(ero_env env);
    super.new(env);
    watchdog = 300_000;
  endfunction

  function void h2c(int unsigned conn, ero_env_request item, int unsigned offset,
                    int unsigned length, bit last, ref byte unsigned bytes[$]);
    ero_pdu pdu = env.new_pdu(conn, PDU_H2C_DATA);
    pdu.cccid = item.request.cccid;
    pdu.ttag = item.request.ttag;
    pdu.offset = offset;
    pdu.last_pdu = last;
    env.rng.fill(pdu.data, length);
    pdu.encode(bytes);
  endfunction

  // The R2T and its first 400 bytes
  function ero_env_request setup(int unsigned conn);
    ero_work_request request = env.new_request(WR_R2T, conn);
    ero_env_request item;
    int tag = env.take_tag();
    request.cccid = 16'(env.rng.next32());
    request.ttag = 16'(tag);
    request.data_off = R2T_OFFSET;
    request.data_len = R2T_LENGTH;
    env.add_extents(request, R2T_LENGTH, (conn == 2) ? 1 : 2, (conn == 2) ? 1 : 0);
    item = env.send(request, conn);
    h2c(conn, item, R2T_OFFSET, FIRST_BYTES, 1'b0, item.follow);
    items[conn] = item;
    return item;
  endfunction

  // Below the next expected offset, above it, and past the end with LAST_PDU
  function void bad_pdu(int unsigned conn, ref byte unsigned bytes[$]);
    case (conn)
      0, 3: h2c(conn, items[conn], R2T_OFFSET + FIRST_BYTES - 1, 100, 1'b0, bytes);
      1: h2c(conn, items[conn], R2T_OFFSET + FIRST_BYTES + 100, 100, 1'b0, bytes);
      default: h2c(conn, items[conn], R2T_OFFSET + FIRST_BYTES, 700, 1'b1, bytes);
    endcase
  endfunction

  task body();
    int unsigned share = env.fair_share(8);
    ero_extent extents[$];
    int unsigned done[$];
    int unsigned entries;
    int unsigned waited;

    env.backpressure(0);
    for (int unsigned conn = 0; conn < 4; conn++)
      env.enable(conn, env.new_mode(ROLE_TARGET, share, share));
    start_checks();

    // Connections 0 to 2: the first PDU is placed and acknowledged first
    for (int unsigned conn = 0; conn < 3; conn++) void'(setup(conn));
    env.wait_settled(20_000);
    for (int unsigned conn = 0; conn < 3; conn++) begin
      byte unsigned bytes[$];
      bad_pdu(conn, bytes);
      env.stream(conn, bytes);
    end

    // Connection 3: the bad PDU arrives while the writes of the first are unanswered
    void'(setup(3));
    bad_pdu(3, items[3].follow);
    items[3].request.extents(extents);
    foreach (extents[i]) env.memory_port.stall_region(extents[i].address, 64'(extents[i].length));
    env.wait_cycles(3000);
    foreach (extents[i]) env.memory_port.release_region(extents[i].address);
    env.wait_settled(20_000);
    foreach (env.model.commands[i]) begin
      ero_command command = env.model.commands[i];
      check(command.failed && command.completion_seen, $sformatf(
            "connection %0d: no failed CAP_H2C_DONE for tag %h after data outside its context",
            command.conn,
            command.tag
            ));
    end
    if (env.total_errors() != 0) return;

    // The context is closed: data naming it faults the connection
    for (int unsigned conn = 0; conn < 4; conn++) begin
      byte unsigned bytes[$];
      h2c(conn, items[conn], R2T_OFFSET + FIRST_BYTES, 100, 1'b0, bytes);
      env.stream(conn, bytes);
    end
    for (int unsigned conn = 0; conn < 4; conn++) wait_fault(conn);
    foreach (env.model.faults[i])
      check(env.model.faults[i].codes == (32'h1 << ERR_TAG_INVALID), $sformatf(
            "model: fault %s, expected ERR_TAG_INVALID alone", env.model.faults[i].describe()));
    // Every fence completes before the first pop, so FAULT_STATUS moves only with the pops
    waited = 0;
    do begin
      env.wait_cycles(16);
      waited += 16;
      steps.fault_count(entries);
    end while (entries < 4 && waited < 60_000);
    check(entries == 4, $sformatf("%0d of 4 fences completed", entries));
    steps.take(4, done);
    check(done.size() == 4, $sformatf("%0d of 4 fences retired", done.size()));
    env.wait_settled(40_000);
  endtask
endclass

// R2T ENDING AT 2^32
// Contexts whose range ends exactly at offset 2^32 take all of their data; data
// running past that end is still outside the context.
class ero_test_r2t_wrap extends ero_test;
  function new(ero_env env);
    super.new(env);
    watchdog = 200_000;
  endfunction

  task body();
    int unsigned share = env.fair_share(8);
    bit expect_failed[int unsigned];

    env.backpressure(0);
    env.board.latency_limit = 100_000;  // capsule latency has tests of its own
    for (int unsigned conn = 0; conn < 4; conn++)
      env.enable(conn, env.new_mode(ROLE_TARGET, share, share));

    void'(env.r2t_command(0, 16'(env.rng.next32()), 32'hFFFF_FF00, 256, 128, 2, 0, 1'b0));
    void'(env.r2t_command(0, 16'(env.rng.next32()), 32'hFFFF_F000, 4096, 1000, 2, 1, 1'b0));
    void'(env.r2t_command(1, 16'(env.rng.next32()), 32'hFFFF_FE00, 256, 128, 1, 0, 1'b0));
    void'(env.r2t_command(1, 16'(env.rng.next32()), 32'hFFFF_FF00, 255, 128, 1, 0, 1'b0));
    void'(env.r2t_command(3, 16'(env.rng.next32()), 32'hFFFF_FFFF, 1, 1, 1, 0, 1'b0));
    void'(env.r2t_command(3, 16'(env.rng.next32()), 32'hFFFF_FF00, 256, 256, 1, 0, 1'b0));

    // Connection 2: the second PDU runs 72 bytes past 2^32
    begin
      ero_env_request item = env.r2t_command(
          2, 16'(env.rng.next32()), 32'hFFFF_FF00, 256, 128, 2, 0, 1'b0
      );
      byte unsigned first[$];
      ero_pdu pdu = env.new_pdu(2, PDU_H2C_DATA);
      take_pdus(item.follow, first, 1);
      item.follow = first;
      pdu.cccid = item.request.cccid;
      pdu.ttag = item.request.ttag;
      pdu.offset = 32'hFFFF_FF80;
      pdu.last_pdu = 1'b1;
      env.rng.fill(pdu.data, 200);
      pdu.encode(item.follow);
      expect_failed[2] = 1'b1;
    end
    env.wait_settled(40_000);

    // Independent of the model: only connection 2's command fails
    foreach (env.model.commands[i]) begin
      ero_command command = env.model.commands[i];
      bit failed = expect_failed.exists(command.conn);
      check(command.failed == failed, $sformatf(
            "model: command of tag %h (conn %0d) failed %0d, expected %0d",
            command.tag,
            command.conn,
            command.failed,
            failed
            ));
      check(command.completion_seen, $sformatf(
            "no CAP_H2C_DONE for tag %h (conn %0d)", command.tag, command.conn));
    end
  endtask
endclass

// GRANT WAITING ACROSS A RE-ENABLE
// A grant is left waiting on rxcr while the connection is fenced and closed.
// Its disable is refused until the grant has left, and the new association
// holds at most G + K until it receives bytes.
class ero_test_grant_reenable extends ero_fence_test;
  localparam int unsigned GUAR = 320;

  function new(ero_env env);
    super.new(env);
    watchdog = 300_000;
  endfunction

  task body();
    ero_conn_mode mode = env.new_mode(ROLE_INITIATOR, GUAR, 0);
    ero_credit_connection account;
    ero_credit_connection bystander;
    int unsigned done[$];
    int unsigned waited = 0;
    int unsigned refusals;
    bit retired = 1'b0;

    env.backpressure(0);
    mode.rx_pda = 5'd0;
    env.enable(0, mode);
    env.enable(1, env.new_mode(ROLE_TARGET, 1024, 0));
    start_checks();
    account   = env.credit.connection(0);
    bystander = env.credit.connection(1);
    while ((account.granted < 64'(GUAR) || bystander.granted < 1024) && waited < 1000) begin
      env.wait_cycles(1);
      waited++;
    end
    check(
        account.granted == 64'(GUAR), $sformatf(
        "connection 0 was granted %0d bytes at its enable, expected G = %0d", account.granted, GUAR
        ));

    // 316 bytes of C2HData arrive and are placed while rxcr is not ready
    env.credit_sink.ready_percent = 0;
    env.wait_cycles(2);
    void'(env.read_command(0, 280, 280, 1, 0, 1'b1, 1'b0));
    void'(env.r2t_command(1, 16'(env.rng.next32()), 0, 600, 600, 1, 0, 1'b0));
    env.wait_settled(20_000);
    waited = 0;
    while (!env.credit_vif.valid && waited < 2000) begin
      env.wait_cycles(1);
      waited++;
    end
    check(env.credit_vif.valid, "no grant offered on rxcr after the C2HData left the buffer");

    // Fence, close beat, fence-complete, CLOSED, pop, disable. rxcr turns ready once the disable
    // has been refused for the waiting grant.
    refusals = env.firmware.grant_waits;
    fork
      begin
        steps.fence(0);
        steps.close(0);
        steps.take(1, done);
        retired = 1'b1;
      end
      begin
        while (env.firmware.grant_waits == refusals && !retired) env.wait_cycles(1);
        env.credit_sink.ready_percent = 100;
      end
    join
    check(done.size() == 1, "the fence of connection 0 did not complete");
    check(env.firmware.grant_waits > refusals,
          "the disable of connection 0 was accepted while its grant waited on rxcr");
    check(account.kept_bytes != 0, $sformatf(
          "no grant of connection 0 left rxcr after its close, %0d bytes granted in all",
          account.granted
          ));
    env.release_tags();
    if (env.total_errors() != 0) return;

    steps.reopen(0, mode);
    env.wait_cycles(500);
    account = env.credit.connection(0);
    check(account.received == 0 && account.granted == 64'(GUAR), $sformatf(
          "connection 0 was granted %0d bytes after its new enable, %0d received, expected %0d",
          account.granted,
          account.received,
          GUAR
          ));

    // The new association carries traffic
    void'(env.read_command(0, 4000, 1448, 2, 0, 1'b1, 1'b0));
    void'(env.r2t_command(1, 16'(env.rng.next32()), 0, 2000, 1448, 1, 0, 1'b0));
    env.wait_settled(40_000);
    expect_no_entries("at the end");
  endtask
endclass

// GRANT KEPT BY A CLOSED CONNECTION
// The grant of an enable waits on rxcr while its connection is fenced, closed
// and disabled. The disable is refused until the grant has left, the grant
// belongs to the closed life, and the next enable starts from its own G.
class ero_test_kept_grant extends ero_fence_test;
  localparam int unsigned GUAR_SMALL = 128;  // G of the enable after the disable
  localparam int unsigned RAISE_DELAY = 300;  // rxcr ready rises this long after the disable

  bit raised;  // rxcr ready has risen for the latest disable

  function new(ero_env env);
    super.new(env);
    watchdog = 600_000;
  endfunction

  // rxcr ready follows the ready_percent of the sink from the next falling edge
  task hold_grants(bit hold);
    env.credit_sink.ready_percent = hold ? 0 : 100;
    env.wait_cycles(2);
  endtask

  // The grant of conn offered on rxcr, waiting for it up to 200 cycles; returns its bytes
  task expect_offered(int unsigned conn, int unsigned guar, string what, output int unsigned bytes);
    credit_t word;
    int unsigned waited = 0;
    while (!env.credit_vif.valid && waited < 200) begin
      env.wait_cycles(1);
      waited++;
    end
    word  = credit_t'(env.credit_vif.payload);
    bytes = env.credit_vif.valid ? 32'(word.bytes) : 0;
    check(env.credit_vif.valid && 32'(word.conn) == conn && bytes != 0 && bytes <= guar, $sformatf(
          "%s: rxcr offers valid %0d connection %0d bytes %0d, expected a grant of connection %0d",
          what,
          env.credit_vif.valid,
          word.conn,
          word.bytes,
          conn
          ));
  endtask

  // Fence-complete entry, CLOSED and the pop, with the grant still waiting
  task fence_and_close(int unsigned conn);
    bit [31:0] head;
    int entry_conn;

    steps.fence(conn);
    steps.close(conn);
    steps.wait_entry(head);
    if (!head[31]) return;
    steps.complete(head, entry_conn);
    check(entry_conn == int'(conn), $sformatf(
          "fault FIFO entry of connection %0d, expected %0d", entry_conn, conn));
    steps.wait_closed(conn);
    steps.expect_status(conn,
                        steps.ST_ENABLED | steps.ST_FENCED | steps.ST_CLOSED | steps.ST_REPORTED,
                        steps.ST_ALL, "fenced and closed");
    steps.expect_refused(conn, "with its entry queued");
    env.firmware.write(REG_FAULT_POP, 32'd1);
    steps.expect_status(conn, steps.ST_ENABLED | steps.ST_FENCED | steps.ST_CLOSED, steps.ST_ALL,
                        "popped");
  endtask

  // rxcr ready rises delay cycles after the first write to MODE_CMD that follows previous
  task raise_after(longint unsigned previous, int unsigned delay);
    longint unsigned written;
    while (!env.lite.write_cycle.exists(
        REG_MODE_CMD
    ) || env.lite.write_cycle[REG_MODE_CMD] == previous)
      env.wait_cycles(1);
    written = env.lite.write_cycle[REG_MODE_CMD];
    while (env.cycle < written + 64'(delay)) env.wait_cycles(1);
    env.credit_sink.ready_percent = 100;
    raised = 1'b1;
    if (env.trace)
      $display("kept_grant: cycle %0d rxcr ready, disable written at %0d", env.cycle, written);
  endtask

  // The disable, retried while the grant waits. The TCP engine raises rxcr ready on its own
  // time, so an enable that follows a disable taken too early finds the grant still waiting.
  task disable_kept(int unsigned conn, int unsigned delay, output bit accepted);
    longint unsigned previous = env.lite.write_cycle.exists(
        REG_MODE_CMD
    ) ? env.lite.write_cycle[REG_MODE_CMD] : 0;
    bit refused;
    int unsigned reason;

    raised = 1'b0;
    fork
      raise_after(previous, delay);
    join_none
    steps.disable_commit(conn, refused, reason, 1'b0, 1'b1);
    accepted = !refused;
    check(!refused, $sformatf(
          "connection %0d: disable after the grant left refused, reason %0d", conn, reason));
    if (refused) return;
    env.credit.disable_connection(conn, env.firmware.disable_response);
    env.guar_given -= env.modes[conn].guar;
    env.model.disable_connection(conn);
    env.intake.enabled[conn] = 1'b0;
    env.modes[conn].enable   = 1'b0;
    steps.expect_status(conn, '0, steps.ST_ENABLED, "disabled");
    steps.expect_guar_free($sformatf("after connection %0d was disabled", conn));
  endtask

  // One life with a large G whose grant is kept past the close, then a life with G 128
  task kept_life(int unsigned conn, int unsigned guar, int unsigned delay);
    ero_conn_mode mode = env.new_mode(ROLE_INITIATOR, guar, 0);
    ero_credit_connection closed;
    ero_credit_connection opened;
    int unsigned refusals;
    int unsigned waited = 0;
    int unsigned offered;
    int unsigned kept;
    bit accepted;

    announce($sformatf(
             "connection %0d, G %0d, rxcr ready %0d cycles after the disable", conn, guar, delay));
    hold_grants(1'b1);
    env.enable(conn, mode);
    steps.expect_guar_free($sformatf("after the enable of connection %0d", conn));
    expect_offered(conn, guar, "after the enable", offered);
    closed = env.credit.connection(conn);

    fence_and_close(conn);
    check(closed.granted == 0, $sformatf(
          "connection %0d was granted %0d bytes with rxcr held not ready", conn, closed.granted));
    expect_offered(conn, guar, "after the close", kept);
    check(kept == offered, $sformatf(
          "connection %0d: rxcr offers %0d bytes after the close, %0d before", conn, kept, offered
          ));
    if (env.total_errors() != 0) return;

    refusals = env.firmware.grant_waits;
    disable_kept(conn, delay, accepted);
    if (!accepted) return;
    if (delay >= RAISE_DELAY)
      check(env.firmware.grant_waits > refusals, $sformatf(
            "connection %0d: disable accepted while its grant waited on rxcr", conn));
    check(
        closed.granted == 64'(kept) && closed.grants == 1 &&
              closed.last_grant < env.firmware.disable_response,
        $sformatf(
        "connection %0d: the closed life was granted %0d bytes in %0d grants, the last at %s",
        conn,
        closed.granted,
        closed.grants,
        $sformatf(
            "cycle %0d, the disable answered at %0d; expected its %0d-byte grant before that",
            closed.last_grant,
            env.firmware.disable_response,
            kept
        )
        ));

    $display("kept_grant: connection %0d disable first written at %0d, grant left at %0d, %s",
             conn, env.firmware.disable_written, closed.last_grant,
             $sformatf("accepted with its response at %0d after %0d refusals with reason 9",
                       env.firmware.disable_response, env.firmware.grant_waits - refusals));

    // The next life starts from G 128 alone
    mode = env.new_mode(ROLE_INITIATOR, GUAR_SMALL, 0);
    mode.rx_pda = 5'd0;
    steps.reopen(conn, mode);
    steps.expect_guar_free($sformatf("after the new enable of connection %0d", conn));
    opened = env.credit.connection(conn);
    check(opened != closed, "the new enable did not start a new credit account");
    while (opened.granted < 64'(GUAR_SMALL) && waited < 200) begin
      env.wait_cycles(1);
      waited++;
    end
    while (!raised) env.wait_cycles(1);
    env.wait_cycles(300);
    check(opened.granted == 64'(GUAR_SMALL) && opened.received == 0, $sformatf(
          "connection %0d was granted %0d bytes after its new enable, expected G = %0d",
          conn,
          opened.granted,
          GUAR_SMALL
          ));
  endtask

  local function void announce(string what);
    $display("kept_grant: cycle %0d %s", env.cycle, what);
  endfunction

  task body();
    int unsigned guar = (env.guar_pool() >= 3 * 4096) ? 4096 : 1024;
    int unsigned delays[3];
    int unsigned other = 3;
    ero_conn_mode mode;
    ero_credit_connection account;
    bit [31:0] free;
    longint unsigned written;

    // A fixed late rise, then rises close to the commit check of the disable
    delays = '{RAISE_DELAY, 32'(env.rng.range(0, 20)), 32'(env.rng.range(0, 3))};
    env.backpressure(0);
    start_checks();
    foreach (delays[conn]) begin
      kept_life(conn, guar, delays[conn]);
      if (env.total_errors() != 0) return;
    end

    // Every byte of the closed lives is back: the rest of GUAR_FREE is granted at once
    announce($sformatf("connection %0d takes the rest of GUAR_FREE", other));
    env.firmware.read(REG_GUAR_FREE, free);
    check(free == 32'(env.guar_pool() - 3 * GUAR_SMALL), $sformatf(
          "GUAR_FREE %0d with three connections of G %0d, expected %0d",
          free,
          GUAR_SMALL,
          env.guar_pool() - 3 * GUAR_SMALL
          ));
    mode = env.new_mode(ROLE_TARGET, free & ~32'd63, 0);
    env.enable(other, mode);
    written = env.firmware.command_written;
    steps.expect_guar_free($sformatf("after the enable of connection %0d", other));
    account = env.credit.connection(other);
    while (account.granted < 64'(mode.guar) && env.cycle < written + 200) env.wait_cycles(1);
    check(account.granted == 64'(mode.guar) && account.last_grant <= written + 48, $sformatf(
          "connection %0d was granted %0d of G = %0d, the last grant %0d cycles after its enable",
          other,
          account.granted,
          mode.guar,
          account.last_grant - written
          ));

    // Traffic on the lives of G 128 and on the new connection
    announce("traffic");
    void'(traffic(0, 3000));
    void'(traffic(1, 1500));
    void'(traffic(2, 1000));
    void'(traffic(other, 6000));
    env.wait_settled(300_000);
    expect_no_entries("at the end");
  endtask
endclass

function automatic ero_test create_credit_test(string name, ero_env env);
  ero_test_credit_tail credit_tail;
  ero_test_h2c_range h2c_range;
  ero_test_r2t_wrap r2t_wrap;
  ero_test_grant_reenable grant_reenable;
  ero_test_kept_grant kept_grant;
  case (name)
    "credit_tail": begin
      credit_tail = new(env);
      return credit_tail;
    end
    "h2c_range": begin
      h2c_range = new(env);
      return h2c_range;
    end
    "r2t_wrap": begin
      r2t_wrap = new(env);
      return r2t_wrap;
    end
    "grant_reenable": begin
      grant_reenable = new(env);
      return grant_reenable;
    end
    "kept_grant": begin
      kept_grant = new(env);
      return kept_grant;
    end
    default: return null;
  endcase
endfunction
