// FENCE BEHIND A QUEUED ENABLE
// rxcr is held low while 24 connections stream reads, so grants back up, the
// receive buffer's credit engine stops, and list resets and configuration
// writes wait in their queues. Connection 1 is fenced, and its flush waits for
// rxcr, so a later fence queues behind it. A disable and seven enables then
// fill the list reset queue and the configuration queue, the enable of the
// target connection last. Right after that enable's response the target is
// fenced, or in the close variant the TCP engine closes it on an empty beat.
// One more commit must wait for rxcr, which shows that the queue was full
// when the target's enable went in. rxcr is then released, both fences must
// complete, and the target must be disabled and enabled again. With +alone no
// other fence is open, so the target's flush can run as soon as its marker
// arrives.
class ero_test_commit_fence extends ero_fence_test;
  localparam int unsigned AHEAD = 1;  // fenced first, so its flush waits for rxcr
  localparam int unsigned GUAR_SMALL = 128;
  localparam int unsigned FRESH = 6;  // connections enabled for the first time while rxcr is held
  localparam int unsigned BACKUP = 3_000;  // traffic with rxcr held before the commits
  localparam int unsigned HELD_GRACE = 20_000;  // grants decided before a fence wait on rxcr

  bit close_variant;
  int unsigned hold_after = 2_000;  // rxcr held after the last commit starts (+hold_after)
  bit ahead = 1'b1;  // another fence is in its sequence when the target is fenced
  int unsigned streams;  // connections 0 .. streams-1 carry reads
  int unsigned guar_stream;  // +stream_guar; at 128 and 512 the queue was not seen to fill
  int unsigned target;
  int unsigned spare;

  // TIMING
  longint unsigned hold_cycle;
  longint unsigned release_cycle;
  longint unsigned ahead_fenced;
  longint unsigned commit_written[$];
  longint unsigned commit_response[$];
  string commit_name[$];
  longint unsigned target_enabled;  // response to the enable of the target
  longint unsigned target_action;  // FENCE answered or close queued
  longint unsigned closed_seen;  // first CONN_STATUS read of the target with CLOSED
  longint unsigned entry_cycle[int unsigned];

  // Grants of the target, taken on rxcr
  longint unsigned grant_cycle[$];
  longint unsigned grant_offer[$];
  int unsigned grant_bytes[$];

  function new(ero_env env, bit close_variant);
    super.new(env);
    this.close_variant = close_variant;
    watchdog = 300_000;
    streams = 24;
    guar_stream = 2048;
    void'($value$plusargs("stream_guar=%d", guar_stream));
    ahead = !$test$plusargs("alone");
    void'($value$plusargs("hold_after=%d", hold_after));
    target = streams;
    spare  = streams + 1;
  endfunction

  local function void note(string what);
    $display("commit_fence: cycle %0d %s", env.cycle, what);
  endfunction

  // Grants of the target with the edge at which each was first offered
  local task watch_grants();
    longint unsigned offer = 0;
    forever begin
      @(posedge env.credit_vif.clk);
      if (!env.credit_vif.rst_n) begin
        offer = 0;
        continue;
      end
      if (env.credit_vif.valid && offer == 0) offer = env.cycle;
      if (env.credit_vif.valid && env.credit_vif.ready) begin
        credit_t word = credit_t'(env.credit_vif.payload);
        if (32'(word.conn) == target) begin
          grant_cycle.push_back(env.cycle);
          grant_offer.push_back(offer);
          grant_bytes.push_back(32'(word.bytes));
        end
        offer = 0;
      end
    end
  endtask

  // Commit that keeps ENABLE set and changes only the weight
  local task reweigh(int unsigned conn, string name);
    ero_mode_words words = new();
    bit refused;
    int unsigned reason;
    env.modes[conn].weight = (env.modes[conn].weight % 15) + 1;
    words.from_mode(env.modes[conn]);
    env.firmware.commit(conn, words, refused, reason);
    check(!refused, $sformatf("%s refused, reason %0d", name, reason));
    record(name);
  endtask

  local function void record(string name);
    commit_name.push_back(name);
    commit_written.push_back(env.firmware.command_written);
    commit_response.push_back(env.firmware.command_response);
    note($sformatf(
         "%s written at %0d, answered at %0d",
         name,
         env.firmware.command_written,
         env.firmware.command_response
         ));
  endfunction

  // Fence-complete, CLOSED and the pop, leaving the connection ready to be disabled
  local task park(int unsigned conn);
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
    env.firmware.write(REG_FAULT_POP, 32'd1);
    steps.expect_status(conn, steps.ST_ENABLED | steps.ST_FENCED | steps.ST_CLOSED, steps.ST_ALL,
                        "parked");
  endtask

  local task disable_parked(int unsigned conn, string name);
    bit refused;
    int unsigned reason;
    steps.disable_commit(conn, refused, reason, 1'b0, 1'b1);
    check(!refused, $sformatf("%s refused, reason %0d", name, reason));
    record(name);
    if (refused) return;
    env.credit.disable_connection(conn, env.firmware.disable_response);
    env.guar_given -= env.modes[conn].guar;
    env.model.disable_connection(conn);
    env.intake.enabled[conn] = 1'b0;
    env.modes[conn].enable   = 1'b0;
  endtask

  // The enable of a connection whose fence was taken; the 48-cycle bound on its grant is not
  // checked, because the commit's write may wait in the buffer's queue for as long as rxcr is
  // held (design review R8-04)
  local task enable_held(int unsigned conn, ero_conn_mode mode, string name);
    steps.reopen(conn, mode, 1'b0);
    env.awaiting_guar.delete(conn);
    record(name);
  endtask

  // CLOSED of the target, polled from the release until it is seen
  local task watch_closed();
    bit [31:0] value;
    while (closed_seen == 0 && env.cycle < release_cycle + 40_000) begin
      steps.status(target, value);
      if (value[CONN_CLOSED]) closed_seen = env.cycle;
    end
  endtask

  // Every fence takes its entry; returns false when one never came
  local task take_entries(int unsigned count, output bit done);
    repeat (count) begin
      bit [31:0] head;
      int conn;
      steps.wait_entry(head);
      done = head[31];
      if (!done) return;
      steps.complete(head, conn);
      entry_cycle[conn] = env.cycle;
      note($sformatf("fence-complete entry of connection %0d", conn));
      steps.retire(conn);
    end
  endtask

  local function void timing();
    string text = "";
    $display("commit_fence: timing, seed %0d, %s variant", env.seed,
             close_variant ? "close" : "fence");
    $display("  %8d rxcr held low", hold_cycle);
    if (ahead) $display("  %8d FENCE of connection %0d answered", ahead_fenced, AHEAD);
    foreach (commit_name[i])
    $display(
        "  %8d %s written, answered at %0d (%0d cycles)",
        commit_written[i],
        commit_name[i],
        commit_response[i],
        commit_response[i] - commit_written[i]
    );
    $display("  %8d %s of connection %0d", target_action,
             close_variant ? "close queued" : "FENCE answered", target);
    $display("  %8d rxcr released", release_cycle);
    if (closed_seen != 0) $display("  %8d CLOSED of connection %0d read", closed_seen, target);
    foreach (entry_cycle[conn])
    $display("  %8d fence-complete entry of connection %0d read", entry_cycle[conn], conn);
    $display("  connection %0d in this life: %0d bytes granted, %0d taken on rx", target,
             env.credit.connection(target).granted, env.credit.connection(target).received);
    foreach (grant_cycle[i])
    $display(
        "  %8d grant of %0d bytes to connection %0d, offered from %0d",
        grant_cycle[i],
        grant_bytes[i],
        target,
        grant_offer[i]
    );
  endfunction

  // Grants of the target's held life: the enable's G at most, and in the close variant nothing
  // offered after CLOSED was read
  local function void check_held_life(longint unsigned first, longint unsigned last);
    longint unsigned total = 0;
    foreach (grant_cycle[i]) begin
      if (grant_cycle[i] < first || grant_cycle[i] > last) continue;
      total += 64'(grant_bytes[i]);
      if (close_variant && closed_seen != 0 && grant_offer[i] > closed_seen)
        env.fail($sformatf(
                 "grant of %0d bytes to connection %0d offered at %0d, after CLOSED was read at %0d",
                 grant_bytes[i],
                 target,
                 grant_offer[i],
                 closed_seen
                 ));
    end
    check(total <= 64'(GUAR_SMALL), $sformatf(
          "connection %0d was granted %0d bytes in the life %s, more than its G of %0d",
          target,
          total,
          close_variant ? "closed at once" : "fenced at once",
          GUAR_SMALL
          ));
  endfunction

  task body();
    ero_conn_mode mode;
    longint unsigned held_first;
    longint unsigned held_last;
    longint unsigned filled;
    bit done;
    bit [31:0] free;
    int unsigned taken[$];

    // The reduced build has too few connections to fill the list reset queue
    if (env.conns < spare + 1 + FRESH) begin
      env.fail($sformatf("%0d connections, the test needs %0d", env.conns, spare + 1 + FRESH));
      return;
    end
    env.backpressure(0);
    start_checks();
    fork
      watch_grants();
    join_none

    // Earlier lives of the target and the spare
    mode = env.new_mode(ROLE_INITIATOR, GUAR_SMALL, 0);
    env.enable(target, mode);
    env.enable(spare, env.new_mode(ROLE_INITIATOR, GUAR_SMALL, 0));
    for (int unsigned conn = 0; conn < streams; conn++)
      env.enable(conn, env.new_mode(ROLE_INITIATOR, guar_stream, 0));
    env.wait_cycles(200);
    steps.fence(target);
    steps.take(1, taken);
    park(spare);
    if (env.total_errors() != 0) return;

    // Traffic, then rxcr held low until the credit engine backs up
    for (int unsigned round = 0; round < 4; round++)
      for (int unsigned conn = 0; conn < streams; conn++) void'(traffic(conn, 6000));
    env.wait_cycles(1_500);
    env.credit_sink.ready_percent = 0;
    env.credit.close_grace = HELD_GRACE;
    env.wait_cycles(2);
    hold_cycle = env.cycle;
    note("rxcr held low");
    env.wait_cycles(BACKUP);

    if (ahead) begin
      steps.fence(AHEAD);
      ahead_fenced = env.cycle;
      note($sformatf("FENCE of connection %0d answered", AHEAD));
    end

    // Commits that fill the reset queue and the configuration queue, the enable of the target
    // last
    disable_parked(spare, $sformatf("disable of connection %0d", spare));
    enable_held(spare, env.new_mode(ROLE_INITIATOR, GUAR_SMALL, 0), $sformatf(
                "enable of connection %0d", spare));
    for (int unsigned conn = spare + 1; conn < spare + 1 + FRESH; conn++)
      enable_held(conn, env.new_mode(ROLE_INITIATOR, GUAR_SMALL, 0), $sformatf(
                  "enable of connection %0d", conn));
    mode = env.new_mode(ROLE_INITIATOR, GUAR_SMALL, 0);
    enable_held(target, mode, $sformatf("enable of connection %0d", target));
    target_enabled = env.firmware.command_response;
    held_first = target_enabled;

    // The end of the new life, as soon as the firmware or the TCP engine can
    if (close_variant) steps.close(target);
    else steps.fence(target);
    target_action = env.cycle;
    note($sformatf("%s of connection %0d", close_variant ? "close queued" : "FENCE answered", target
         ));
    // Bytes the TCP engine sends against the enable's grant, all discarded. A request would come
    // back as CAP_FLUSHED and take its data with it, so responses go on rx alone.
    if (!close_variant) begin
      byte unsigned bytes[$];
      for (int unsigned index = 0; index < 64; index++)
      env.capsule_resp(target, 16'(env.rng.next32()), bytes);
      env.stream(target, bytes);
    end

    // One more commit waits for room, and rxcr rises while it waits
    fork
      begin
        env.wait_cycles(hold_after);
        env.credit_sink.ready_percent = 100;
        env.wait_cycles(2);
        release_cycle = env.cycle;
        note("rxcr released");
      end
      reweigh(0, "mode change of connection 0");
    join
    filled = commit_response[$];
    check(commit_written[$] < release_cycle && filled > release_cycle, $sformatf(
          "%s written at %0d and answered at %0d, not around the release of rxcr at %0d, so the %s",
          commit_name[$],
          commit_written[$],
          filled,
          release_cycle,
          "configuration queue was never full and the case was not reached"
          ));
    for (int i = 0; i < commit_response.size() - 1; i++)
      check(commit_response[i] < release_cycle, $sformatf(
            "%s answered at %0d, after rxcr was released at %0d, so it did not enter the queue %s",
            commit_name[i],
            commit_response[i],
            release_cycle,
            "ahead of the last"
            ));

    // Close variant: CLOSED, then the fence that firmware opens on it
    if (close_variant) begin
      watch_closed();
      check(closed_seen != 0, $sformatf(
            "CLOSED of connection %0d not read within 40,000 cycles of the release", target));
      if (closed_seen == 0) begin
        timing();
        return;
      end
      env.wait_cycles(500);
      steps.fence(target);
    end

    // Both fences complete, then the target is disabled
    take_entries(ahead ? 2 : 1, done);
    held_last = env.cycle;
    env.credit.close_grace = 64;
    timing();
    check_held_life(held_first, held_last);
    if (!done || env.total_errors() != 0) return;

    // Every byte of the closed lives is back, so the rest of GUAR_FREE must be granted within
    // the bound of the enable
    if (ahead) steps.reopen(AHEAD, env.new_mode(ROLE_TARGET, GUAR_SMALL, 0));
    env.firmware.read(REG_GUAR_FREE, free);
    check(free == 32'(env.guar_pool() - env.guar_given), $sformatf(
          "GUAR_FREE %0d, expected %0d", free, env.guar_pool() - env.guar_given));
    mode = env.new_mode(ROLE_INITIATOR, free & ~32'd63, 0);
    steps.reopen(target, mode);
    note($sformatf("connection %0d enabled again with G %0d", target, mode.guar));
    env.wait_cycles(100);

    void'(traffic(0, 4000));
    void'(traffic(AHEAD, 2000));
    void'(traffic(target, 8000));
    void'(traffic(spare, 2000));
    env.wait_settled(200_000);
    expect_no_entries("at the end");
  endtask
endclass

function automatic ero_test create_commit_fence_test(string name, ero_env env);
  ero_test_commit_fence test;
  case (name)
    "commit_fence": begin
      test = new(env, 1'b0);
      return test;
    end
    "commit_close": begin
      test = new(env, 1'b1);
      return test;
    end
    default: return null;
  endcase
endfunction
