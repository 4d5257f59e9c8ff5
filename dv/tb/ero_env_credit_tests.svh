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

// CREDIT RUNNING OUT INSIDE A CAPSULE
// Target connections with G of 128, 256 and 512 and K 0 receive an H2CData and
// a CapsuleCmd. The data list never offers the 512 bytes place needs, so it
// drains only on the all-arrived flag, and the data length puts the byte at
// which the credit runs out inside the capsule's SQE or in-capsule data, or
// inside an H2CTermReq for the exception queue in place of the capsule. A
// fourth connection is closed with its capsule cut inside a cell behind a
// complete H2CData, which must still be placed, and then enabled again.
class ero_capsule_credit_case;
  int unsigned conn;
  int unsigned data_bytes;
  int unsigned icd_bytes;
  bit in_sqe;
  bit raw;  // an H2CTermReq in place of the capsule
  int unsigned boundary;  // capsule byte at which the credit of the round runs out
  longint unsigned capsule_start;  // stream offset
  int unsigned capsule_bytes;  // sent, less than PLEN when the close cuts it
  ero_env_request item;
endclass

class ero_test_capsule_credit extends ero_fence_test;
  localparam int unsigned DATA_HEAD = 28;  // H2CData header and digest, no pad
  localparam int unsigned SQE_START = 8;
  localparam int unsigned SQE_END = 72;
  localparam int unsigned ICD_START = 76;
  localparam int unsigned CLOSE_CONN = 3;
  localparam int unsigned TERM_DATA = 152;  // longest H2CTermReq data
  localparam int unsigned TERM_PLEN = 24 + TERM_DATA;

  // A round starts with G of credit and empty lists. The enable's G, the 12 header bytes that
  // parse frees and each G freed by a full read of the data list end the credit at 12 + j x G,
  // which is 1,036 for every G used here. A data length of 1,008 - q therefore leaves q bytes of
  // the capsule inside the credit, and from q = 76 on, the 8 header bytes freed at its parse.
  localparam int unsigned CREDIT_END = 1036;

  int unsigned guars[3] = '{128, 256, 512};
  int unsigned checked_cases;

  function new(ero_env env);
    super.new(env);
    watchdog = 400_000;
  endfunction

  local function ero_conn_mode target_mode(int unsigned guar);
    ero_conn_mode mode = env.new_mode(ROLE_TARGET, guar, 0);
    mode.ddgst  = 1'b0;
    mode.rx_pda = 5'd0;
    return mode;
  endfunction

  local function void segments(bit whole);
    env.tcp.size_mode = whole ? SEGMENT_FIXED : SEGMENT_RANDOM;
    env.tcp.segment_bytes = 1448;
    env.tcp.segment_min = 1;
    env.tcp.segment_max = 1448;
  endfunction

  // An R2T whose one extent starts 16 bytes into a 64-byte block. Its block ends then meet the
  // cell ends of the data list, which holds the 16-byte descriptor first, so every read that the
  // all-arrived flag allows ends at a cell end and the credit runs out at the planned byte.
  local function ero_env_request r2t(int unsigned conn, int unsigned length);
    ero_work_request request = env.new_request(WR_R2T, conn);
    ero_env_request item;
    int tag = env.take_tag();
    if (tag < 0) begin
      env.fail("no free context for an R2T");
      return null;
    end
    request.cccid = 16'(env.rng.next32());
    request.ttag = 16'(tag);
    request.data_off = env.rng.range(0, 4096);
    request.data_len = length;
    request.add_inline_extent((env.host_alloc(length + 64) & ~64'd63) + 64'd16, length);
    item = env.send(request, conn);
    env.data_pdus(conn, PDU_H2C_DATA, request.cccid, 16'(tag), request.data_off, length, length,
                  1'b0, 1'b0, item.follow);
    return item;
  endfunction

  // The R2T with one H2CData and the capsule behind it; cut bytes of the capsule are sent,
  // or all of it for cut 0
  local function ero_capsule_credit_case send_case(int unsigned conn, int unsigned icd_bytes,
                                                   bit in_sqe, int unsigned boundary,
                                                   int unsigned cut = 0, bit raw = 1'b0);
    ero_capsule_credit_case item = new();
    byte unsigned capsule[$];
    int unsigned data_plen;

    item.conn = conn;
    item.icd_bytes = icd_bytes;
    item.in_sqe = in_sqe;
    item.raw = raw;
    item.boundary = boundary;
    item.data_bytes = CREDIT_END - DATA_HEAD - boundary;
    item.item = r2t(conn, item.data_bytes);
    if (item.item == null) return null;
    data_plen = item.item.follow.size();
    check(data_plen == DATA_HEAD + item.data_bytes, $sformatf(
          "connection %0d: H2CData of %0d bytes is %0d bytes long, expected %0d",
          conn,
          item.data_bytes,
          data_plen,
          DATA_HEAD + item.data_bytes
          ));
    item.capsule_start = env.queued(conn) + 64'(data_plen);
    if (raw) begin
      ero_pdu pdu = new(PDU_H2C_TERM_REQ);
      pdu.fes = 16'(env.rng.range(1, 6));
      pdu.fei = env.rng.next32();
      env.rng.fill(pdu.data, TERM_DATA);
      pdu.encode(capsule);
      check(capsule.size() == TERM_PLEN, $sformatf(
            "connection %0d: H2CTermReq with %0d data bytes has PLEN %0d, expected %0d",
            conn,
            TERM_DATA,
            capsule.size(),
            TERM_PLEN
            ));
    end else env.capsule_cmd(conn, 16'(env.rng.next32()), icd_bytes, 1'b0, capsule);
    if (!raw)
      check(capsule.size() == ICD_START + icd_bytes && capsule[3] == 8'(ICD_START), $sformatf(
            "connection %0d: CapsuleCmd with %0d bytes of data has PLEN %0d and PDO %0d",
            conn,
            icd_bytes,
            capsule.size(),
            capsule[3]
            ));
    item.capsule_bytes = (cut == 0) ? capsule.size() : cut;
    for (int unsigned i = 0; i < item.capsule_bytes; i++) item.item.follow.push_back(capsule[i]);
    $display("capsule_credit: cycle %0d connection %0d G %0d H2CData %0d bytes at %0d, %s",
             env.cycle, conn, env.modes[conn].guar, item.data_bytes,
             item.capsule_start - 64'(data_plen),
             $sformatf("%s of %0d bytes at %0d, %0d sent, credit ends at byte %0d",
                       raw ? "H2CTermReq" : "CapsuleCmd", capsule.size(), item.capsule_start,
                       item.capsule_bytes, boundary));
    return item;
  endfunction

  // Credit boundary drawn inside the SQE or, before the header frees, inside the data. A raw
  // record keeps every byte of its PDU, so none is freed.
  local function int unsigned draw_boundary(int unsigned guar, bit in_sqe, bit raw = 1'b0);
    int unsigned high = (guar > 480) ? 480 : guar - 1;
    if (raw) return env.rng.range(5, (guar > TERM_PLEN) ? TERM_PLEN - 1 : guar - 1);
    if (in_sqe) return env.rng.range(SQE_START + 1, SQE_END - 1);
    return env.rng.range(ICD_START, high);
  endfunction

  local function ero_command find_command(int unsigned conn, bit [15:0] tag);
    foreach (env.model.commands[i])
    if (env.model.commands[i].conn == conn && env.model.commands[i].tag == tag)
      return env.model.commands[i];
    return null;
  endfunction

  // Every data byte of the case reached its extents, and the R2T completed
  local function void expect_placed(ero_capsule_credit_case item, string what);
    ero_extent extents[$];
    ero_command command = find_command(item.conn, item.item.request.ttag);
    longint unsigned written = 0;
    item.item.request.extents(extents);
    foreach (extents[i]) begin
      longint unsigned first = extents[i].address;
      for (longint unsigned address = first; address < first + 64'(extents[i].length); address++)
      if (env.memory.written(address)) written++;
    end
    check(written == 64'(item.data_bytes), $sformatf(
          "connection %0d %s: %0d of the %0d H2CData bytes were placed",
          item.conn,
          what,
          written,
          item.data_bytes
          ));
    check(command != null && command.completion_seen, $sformatf(
          "connection %0d %s: no CAP_H2C_DONE for tag %h", item.conn, what, item.item.request.ttag
          ));
  endfunction

  // Capsule bytes at which every granted byte had arrived, as text; counts those in low..high
  local function string boundaries(ero_capsule_credit_case item, int unsigned low,
                                   int unsigned high, output int unsigned hits);
    ero_credit_connection account = env.credit.connection(item.conn);
    longint unsigned end_offset = item.capsule_start + 64'(item.capsule_bytes);
    string text = "";
    hits = 0;
    foreach (account.drained_at[offset]) begin
      if (offset <= item.capsule_start || offset > end_offset) continue;
      if (offset > item.capsule_start + 64'(low) && offset < item.capsule_start + 64'(high)) hits++;
      text = {text, $sformatf(" %0d", offset - item.capsule_start)};
    end
    return text;
  endfunction

  // The credit ran out where it was meant to, the record reached cap, and G is back
  local task check_case(ero_capsule_credit_case item);
    ero_credit_connection account = env.credit.connection(item.conn);
    int unsigned guar = env.modes[item.conn].guar;
    int unsigned waited = 0;
    int unsigned hits;
    string text;

    if (item.raw) text = boundaries(item, 4, TERM_PLEN, hits);
    else if (item.in_sqe) text = boundaries(item, SQE_START, SQE_END, hits);
    else text = boundaries(item, ICD_START, ICD_START + item.icd_bytes, hits);
    $display("capsule_credit: connection %0d all granted bytes arrived at %s bytes%s", item.conn,
             item.raw ? "H2CTermReq" : "CapsuleCmd", text);
    check(hits != 0, $sformatf(
          "connection %0d: the credit never ran out inside the %s (at PDU bytes%s)",
          item.conn,
          item.raw ? "H2CTermReq" : item.in_sqe ? "capsule's SQE" : "capsule's data",
          text
          ));
    expect_placed(item, "after its capsule");
    check(env.model.connection(item.conn).records.size() == 0, $sformatf(
          "connection %0d: the CapsuleCmd did not reach cap", item.conn));
    check(env.model.connection(item.conn).raw_records.size() == 0, $sformatf(
          "connection %0d: the H2CTermReq did not reach the exception queue", item.conn));
    while (account.window() != longint'(guar) && waited < 2000) begin
      env.wait_cycles(1);
      waited++;
    end
    check(account.window() == longint'(guar), $sformatf(
          "connection %0d holds %0d bytes of credit when idle, expected G = %0d",
          item.conn,
          account.window(),
          guar
          ));
    checked_cases++;
  endtask

  // One case on each of connections 0 to 2, one after another or all at once
  local task round(int unsigned icd_bytes, bit in_sqe, bit alone, bit first = 1'b0, bit raw = 1'b0);
    ero_capsule_credit_case items[$];
    segments(alone);
    for (int unsigned conn = 0; conn < 3; conn++) begin
      int unsigned boundary = draw_boundary(guars[conn], in_sqe, raw);
      ero_capsule_credit_case item;
      if (first && guars[conn] == 512) boundary = 96;
      item = send_case(conn, icd_bytes, in_sqe, boundary, 0, raw);
      if (item == null) return;
      items.push_back(item);
      if (alone) begin
        env.wait_settled(60_000);
        check_case(item);
      end
    end
    if (!alone) begin
      env.wait_settled(60_000);
      foreach (items[i]) check_case(items[i]);
    end
    env.release_tags();
  endtask

  // The TCP engine closes after the capsule's first cut bytes. The H2CData before it arrived
  // whole and must be placed, with its CAP_H2C_DONE, before any fence.
  local task closed_life(int unsigned guar, bit in_sqe, bit fresh);
    ero_conn_mode mode = target_mode(guar);
    ero_capsule_credit_case item;
    ero_rx_connection source;
    ero_rx_connection_model state;
    ero_command command;
    int unsigned boundary = env.rng.range(
        in_sqe ? ICD_START : ICD_START + 20, (guar > 480) ? 480 : guar - 1
    );
    int unsigned cut;
    int unsigned done[$];
    int unsigned waited = 0;
    longint unsent = 0;  // granted bytes the TCP engine still held at the close
    bit early = 1'b0;  // the H2CData was all placed before the close
    bit seen = 1'b0;

    // Cut inside a control cell: the record holds 4 + (cut - 8) bytes in the SQE, cut - 8 in the
    // data
    do
      cut = in_sqe ? env.rng.range(SQE_START + 1, SQE_END - 1) :
          env.rng.range(ICD_START + 1, boundary);
    while ((in_sqe ? cut - 4 : cut - 8) % 64 == 0);
    segments(1'b1);
    if (fresh) env.enable(CLOSE_CONN, mode);
    else steps.reopen(CLOSE_CONN, mode);
    item = send_case(CLOSE_CONN, 4096, in_sqe, boundary, cut);
    if (item == null) return;
    wait_accepted(item.item);
    source = env.tcp.connection(CLOSE_CONN);
    state  = env.model.connection(CLOSE_CONN);
    env.tcp.request_close(CLOSE_CONN);

    // Closed with the data placed, before the fence
    while (waited < 40_000) begin
      command = find_command(CLOSE_CONN, item.item.request.ttag);
      if (source.closed && !seen) begin
        seen   = 1'b1;
        unsent = source.credit;
        early  = command != null && command.completion_seen;
      end
      if (source.closed && env.rx_source.idle() && env.memory_port.idle() && command != null &&
          command.completion_seen && state.records.size() == 0)
        break;
      env.wait_cycles(1);
      waited++;
    end
    $display("capsule_credit: connection %0d closed after capsule byte %0d with %0d bytes of %s",
             CLOSE_CONN, cut, unsent, "credit unused");
    check(source.closed, $sformatf("connection %0d: the close was never sent", CLOSE_CONN));
    check(unsent > 0, $sformatf(
          "connection %0d: the close came with all granted bytes sent, not inside the credit",
          CLOSE_CONN
          ));
    check(!early, $sformatf(
          "connection %0d: the H2CData was all placed before the close, which then had no data to wait for",
          CLOSE_CONN
          ));
    expect_placed(item, "closed inside its capsule");
    steps.wait_closed(CLOSE_CONN);
    if (env.total_errors() != 0) return;

    // Fence, pop and disable
    steps.fence(CLOSE_CONN);
    steps.take(1, done);
    check(done.size() == 1, $sformatf("the fence of connection %0d did not complete", CLOSE_CONN));
    env.release_tags();
  endtask

  task body();
    ero_capsule_credit_case item;
    ero_conn_mode mode;

    env.backpressure(0);
    start_checks();
    foreach (guars[conn]) env.enable(conn, target_mode(guars[conn]));

    // On G 512 the first round sends 912 data bytes and a 4 KiB capsule, so the credit runs out
    // 28 bytes into the capsule's data
    round(4096, 1'b0, 1'b1, 1'b1);
    for (int unsigned index = 1; index < 8; index++) begin
      if (env.total_errors() != 0) return;
      round((index % 4 < 2) ? 4096 : 1024, index >= 4, index % 2 == 0);
    end

    // A raw record in place of the capsule, alone and beside the others
    for (int unsigned index = 0; index < 2; index++) begin
      if (env.total_errors() != 0) return;
      round(0, 1'b0, index == 0, 1'b0, 1'b1);
    end
    check(checked_cases == 30, $sformatf("%0d of 30 cases checked", checked_cases));
    if (env.total_errors() != 0) return;

    // Closes inside the capsule's data and inside its SQE, then traffic on a new enable
    closed_life(512, 1'b0, 1'b1);
    if (env.total_errors() != 0) return;
    closed_life(256, 1'b1, 1'b0);
    if (env.total_errors() != 0) return;
    mode = target_mode(512);
    steps.reopen(CLOSE_CONN, mode);
    segments(1'b0);
    item = send_case(CLOSE_CONN, 1024, 1'b0, draw_boundary(512, 1'b0));
    void'(traffic(CLOSE_CONN, 6000));
    env.wait_settled(60_000);
    if (item != null) check_case(item);
    expect_no_entries("at the end");
  endtask
endclass

function automatic ero_test create_credit_test(string name, ero_env env);
  ero_test_credit_tail credit_tail;
  ero_test_h2c_range h2c_range;
  ero_test_r2t_wrap r2t_wrap;
  ero_test_grant_reenable grant_reenable;
  ero_test_kept_grant kept_grant;
  ero_test_capsule_credit capsule_credit;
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
    "capsule_credit": begin
      capsule_credit = new(env);
      return capsule_credit;
    end
    default: return null;
  endcase
endfunction
