// RECEIVE FIGURES
// Counters of the rx port and the host write channel at one moment
class ero_rx_snapshot;
  longint unsigned cycle;
  longint unsigned offered;  // cycles with tvalid
  longint unsigned stalled;  // cycles with tvalid and not tready
  longint unsigned beats;
  longint unsigned bytes;
  longint unsigned write_beats;
  longint unsigned cap_records;
endclass

class ero_target_test extends ero_test;
  longint unsigned offered;
  longint unsigned stalled;
  longint unsigned segments;  // taken on rx
  longint unsigned wr_stalled;  // cycles with a request beat held on wr
  int unsigned wr_hold_max;  // longest run of them
  local int unsigned wr_hold;
  local bit watching;

  function new(ero_env env);
    super.new(env);
  endfunction

  // Counts at the rising edge, where the handshakes are taken
  task watch();
    if (watching) return;
    watching = 1'b1;
    fork
      forever begin
        @(posedge env.rx_vif.clk);
        if (!env.rx_vif.rst_n) continue;
        if (env.rx_vif.tvalid) offered++;
        if (env.rx_vif.tvalid && !env.rx_vif.tready) stalled++;
        if (env.rx_vif.tvalid && env.rx_vif.tready && env.rx_vif.tlast) segments++;
        if (env.wr_vif.tvalid && !env.wr_vif.tready) begin
          wr_stalled++;
          wr_hold++;
          if (wr_hold > wr_hold_max) wr_hold_max = wr_hold;
        end else wr_hold = 0;
      end
    join_none
  endtask

  // Taken at the falling edge, so every rising-edge count of the cycle is in
  task snap(output ero_rx_snapshot value);
    @(negedge env.rx_vif.clk);
    value = new();
    value.cycle = env.cycle;
    value.offered = offered;
    value.stalled = stalled;
    value.beats = env.rx_beats;
    value.bytes = env.rx_bytes;
    value.write_beats = env.memory_port.write_beats;
    value.cap_records = env.cap_records;
  endtask

  // Waits until rx has taken mark bytes in all; a wait that runs out is a failure
  task wait_rx_bytes(longint unsigned mark, longint unsigned limit, output ero_rx_snapshot value);
    longint unsigned start = env.cycle;
    while (env.rx_bytes < mark && env.cycle - start < limit) @(negedge env.rx_vif.clk);
    check(env.rx_bytes >= mark, $sformatf(
          "rx took %0d bytes in %0d cycles, %0d awaited", env.rx_bytes, limit, mark));
    snap(value);
  endtask

  task wait_accepted(const ref ero_env_request items[$], input longint unsigned limit);
    longint unsigned start = env.cycle;
    bit done = 1'b0;
    while (!done && env.cycle - start < limit) begin
      env.wait_cycles(1);
      done = 1'b1;
      foreach (items[i]) if (!items[i].accepted) done = 1'b0;
    end
    check(done, $sformatf("work requests not all accepted in %0d cycles", limit));
  endtask

  function void send_held(const ref byte unsigned held[int unsigned][$]);
    foreach (held[conn]) begin
      byte unsigned bytes[$] = held[conn];
      env.stream(conn, bytes);
    end
  endfunction

  // Bytes the TCP engine would send once the request is accepted, taken off to be sent later
  function void take_follow(ero_env_request item, ref byte unsigned bytes[$]);
    bytes = item.follow;
    item.follow.delete();
  endfunction

  // W beats that placing the data can take at least: one per 64-byte host block that each piece
  // of a PDU within one extent touches
  function longint unsigned ideal_write_beats(ero_work_request request, int unsigned length,
                                              int unsigned pdu_bytes);
    ero_extent all[$];
    longint unsigned beats = 0;
    request.extents(all);
    for (longint unsigned start = 0; start < 64'(length); start += 64'(pdu_bytes)) begin
      longint unsigned stop = start + 64'(pdu_bytes);
      longint unsigned base = 0;
      if (stop > 64'(length)) stop = 64'(length);
      foreach (all[i]) begin
        longint unsigned low = (start > base) ? start : base;
        longint unsigned high = (stop < base + 64'(all[i].length)) ? stop : base + 64'(all[i].length);
        if (low < high) begin
          longint unsigned first = all[i].address + (low - base);
          longint unsigned last = all[i].address + (high - base) - 1;
          beats += (last >> 6) - (first >> 6) + 1;
        end
        base += 64'(all[i].length);
      end
    end
    return beats;
  endfunction
endclass

// RECEIVE RATE
// Reads with both digests over 256 connections: 4 KiB data PDUs on most and
// 128 KiB ones on every 128th, in 1,448-byte segments with the host always
// ready. Between the 10% and 90% marks of the bytes, rx must take a beat in
// every cycle. The TCP engine sends whole segments where credit allows, and
// favours connections with more bytes left, so all of them stay interleaved to
// the end.
class ero_test_rx_rate extends ero_target_test;
  function new(ero_env env);
    super.new(env);
    watchdog = 600_000;
  endfunction

  task body();
    int unsigned count = reduced() ? env.conns : 256;
    int unsigned large_every = reduced() ? 2 : 128;
    int unsigned guar = reduced() ? env.fair_share(count) : 448;
    int unsigned cap = reduced() ? 0 : 1024;  // lent beyond G, so a whole segment fits
    ero_env_request items[$];
    byte unsigned held[int unsigned][$];
    longint unsigned total = 0;
    longint unsigned ideal = 0;
    longint unsigned cycles;
    longint unsigned beats;
    ero_rx_snapshot start;
    ero_rx_snapshot first;
    ero_rx_snapshot last;
    ero_rx_snapshot done;
    real rate;
    real write_rate;
    real ideal_rate;
    real floor;

    void'($value$plusargs("rx_conns=%d", count));
    void'($value$plusargs("rx_guar=%d", guar));
    void'($value$plusargs("rx_cap=%d", cap));
    env.backpressure(0);
    env.tcp.weighted = 1'b1;
    env.tcp.whole_segments = 1'b1;
    for (int unsigned conn = 0; conn < count; conn++)
      env.enable(conn, env.new_mode(ROLE_INITIATOR, guar, cap));
    watch();

    // Every context is set up before the first data byte is sent
    for (int unsigned conn = 0; conn < count; conn++) begin
      int unsigned length = (conn % large_every == 0) ? 131072 : 4096;
      ero_env_request item = env.read_command(
          conn, length, length, env.rng.range(1, 4), env.rng.range(0, 2), 1'b1, 1'b0
      );
      byte unsigned bytes[$];
      if (item == null) return;
      take_follow(item, bytes);
      held[conn] = bytes;
      total += 64'(bytes.size());
      ideal += ideal_write_beats(item.request, length, length);
      items.push_back(item);
    end
    wait_accepted(items, 20_000);
    foreach (items[i])
      check(items[i].stored, $sformatf(
            "read of connection %0d returned by intake", items[i].request.conn));

    snap(start);
    send_held(held);
    wait_rx_bytes(start.bytes + total / 10, 200_000, first);
    wait_rx_bytes(start.bytes + total * 9 / 10, 200_000, last);
    env.wait_settled(200_000);
    snap(done);

    cycles = last.cycle - first.cycle;
    beats = last.beats - first.beats;
    rate = real'(beats) / real'(cycles);
    write_rate = real'(last.write_beats - first.write_beats) / real'(beats);
    ideal_rate = real'(ideal) / real'(done.beats - start.beats);
    $display("rx_rate: cycles %0d..%0d (%0d cycles, 10%% to 90%% of %0d bytes on %0d connections)",
             first.cycle, last.cycle, cycles, total, count);
    $display(
        "rx_rate: %0d beats taken, %.4f beats a cycle, tready low under tvalid %0d cycles, nothing offered %0d cycles",
        beats, rate, last.stalled - first.stalled, cycles - (last.offered - first.offered));
    $display(
        "rx_rate: %.3f W beats a rx beat in the window, %.3f ideal over the run; %0d W beats in all, %0d ideal (%.3f)",
        write_rate, ideal_rate, done.write_beats - start.write_beats, ideal,
        real'(done.write_beats - start.write_beats) / real'(ideal));
    $display("rx_rate: G %0d, K %0d, %0d of %0d segments cut short by credit", guar, cap,
             env.tcp.short_segments, segments);
    check(beats == cycles, $sformatf(
          "rx took %0d beats in %0d cycles (%.4f a cycle), target one beat a cycle",
          beats,
          cycles,
          rate
          ));
    // The floor is given to four places, as the rate is printed, so the comparison allows half a
    // unit of the last place.
    if ($value$plusargs("rx_rate_floor=%f", floor)) begin
      check(rate >= floor - 0.00005, $sformatf(
            "rx_rate: %.4f beats a cycle is below %.4f, the rate this setup reached before",
            rate,
            floor
            ));
    end
    check(done.write_beats - start.write_beats >= ideal, $sformatf(
          "%0d W beats, fewer than the %0d the placement needs",
          done.write_beats - start.write_beats,
          ideal
          ));
  endtask
endclass

// RESPONSE RATE
// Back-to-back CapsuleResp PDUs with header digests on 16 connections, in
// 1,448-byte segments with cap always ready. One in six closes a context that
// was set up without data, the others name no context of theirs. Between the
// 10% and 90% marks, rx and cap must each pass one response a cycle or more.
class ero_test_rx_resp_rate extends ero_target_test;
  real limit = 1.0;  // PDUs a cycle

  function new(ero_env env);
    super.new(env);
  endfunction

  local function longint unsigned responses_in(int unsigned count, int unsigned pdu_bytes);
    longint unsigned total = 0;
    for (int unsigned conn = 0; conn < count; conn++)
    total += env.arrived_bytes(conn) / 64'(pdu_bytes);
    return total;
  endfunction

  task body();
    int unsigned count = reduced() ? env.conns : 16;
    int unsigned closing = reduced() ? 2 : 20;
    int unsigned per_conn = reduced() ? 60 : 125;
    int unsigned pdu_bytes = HLEN_RESP + DIGEST_BYTES;
    ero_env_request items[$];
    bit [15:0] tags[int unsigned][$];
    byte unsigned held[int unsigned][$];
    longint unsigned total = 0;
    longint unsigned records = 0;
    longint unsigned start_cycle;
    longint unsigned first_responses;
    longint unsigned last_responses;
    ero_rx_snapshot start;
    ero_rx_snapshot first;
    ero_rx_snapshot last;
    ero_rx_snapshot cap_first;
    ero_rx_snapshot cap_last;
    real rx_rate;
    real cap_rate;

    env.backpressure(0);
    // Responses come faster than cap's two records a beat can take them, so their queueing says
    // nothing of the capsule latency, which the latency tests measure
    env.cap_backpressured = 1'b1;
    for (int unsigned conn = 0; conn < count; conn++)
      env.enable(conn, env.new_mode(ROLE_INITIATOR, env.fair_share(count), 0));
    watch();

    // Contexts for the responses that close one
    for (int unsigned conn = 0; conn < count; conn++)
      for (int unsigned n = 0; n < closing; n++) begin
        byte unsigned unused[$];
        ero_env_request item = env.read_command(conn, 512, 512, 1, 0, 1'b1, 1'b0);
        if (item == null) return;
        take_follow(item, unused);
        tags[conn].push_back(item.request.cccid);
        items.push_back(item);
      end
    wait_accepted(items, 20_000);

    for (int unsigned conn = 0; conn < count; conn++) begin
      byte unsigned bytes[$];
      for (int unsigned n = 0; n < per_conn; n++) begin
        bit [15:0] cid;
        if (tags[conn].size() != 0 && env.rng.range(0, per_conn - n - 1) < tags[conn].size()) begin
          int unsigned pick = env.rng.range(0, tags[conn].size() - 1);
          cid = tags[conn][pick];
          tags[conn].delete(pick);
        end else begin
          // Another generation of a random index is never one of this connection's contexts
          cid = 16'(env.rng.next32());
          foreach (items[i])
          if (items[i].request.conn == conn && items[i].request.cccid == cid) cid[15:12]++;
        end
        env.capsule_resp(conn, cid, bytes);
      end
      held[conn] = bytes;
      total += 64'(bytes.size());
      records += 64'(per_conn);
    end

    snap(start);
    start_cycle = env.cycle;
    send_held(held);
    fork
      begin
        wait_rx_bytes(start.bytes + total / 10, 100_000, first);
        first_responses = responses_in(count, pdu_bytes);
        wait_rx_bytes(start.bytes + total * 9 / 10, 100_000, last);
        last_responses = responses_in(count, pdu_bytes);
      end
      begin
        while (env.cap_records < start.cap_records + records / 10
               && env.cycle - start_cycle < 100_000)
        @(negedge env.rx_vif.clk);
        snap(cap_first);
        while (env.cap_records < start.cap_records + records * 9 / 10
               && env.cycle - start_cycle < 100_000)
        @(negedge env.rx_vif.clk);
        snap(cap_last);
      end
    join
    env.wait_settled(100_000);

    rx_rate = real'(last_responses - first_responses) / real'(last.cycle - first.cycle);
    cap_rate = real'(cap_last.cap_records - cap_first.cap_records)
        / real'(cap_last.cycle - cap_first.cycle);
    $display("rx_resp_rate: %0d responses of %0d bytes on %0d connections, %0d close a context",
             records, pdu_bytes, count, count * closing);
    $display(
        "rx_resp_rate: rx %.3f responses a cycle over cycles %0d..%0d, %.4f beats a cycle, tready low under tvalid %0d cycles",
        rx_rate, first.cycle, last.cycle,
        real'(last.beats - first.beats) / real'(last.cycle - first.cycle),
        last.stalled - first.stalled);
    $display("rx_resp_rate: cap %.3f records a cycle over cycles %0d..%0d", cap_rate,
             cap_first.cycle, cap_last.cycle);
    check(rx_rate >= limit, $sformatf(
          "rx passed %.3f responses a cycle, target %.1f or more", rx_rate, limit));
    check(cap_rate >= limit, $sformatf(
          "cap passed %.3f responses a cycle, target %.1f or more", cap_rate, limit));
  endtask
endclass

// HOST STALL
// The same receive load of 8 KiB reads is sent twice by 32 connections: once
// alone, and once while a 33rd connection has its write responses and its
// payload read withheld. Host memory answers writes in 100 to 360 cycles,
// within the 400 cycles for which the targets hold. The others' receive rate
// between the 10% and 90% marks must not fall by more than 5%.
class ero_test_host_stall extends ero_target_test;
  ero_tx_test kit;
  ero_axi_region withheld[$];

  function new(ero_env env);
    super.new(env);
    kit = new(env);
    watchdog = 600_000;
  endfunction

  local function longint unsigned others_bytes(int unsigned count);
    longint unsigned total = 0;
    for (int unsigned conn = 1; conn <= count; conn++) total += env.arrived_bytes(conn);
    return total;
  endfunction

  local function void withhold(longint unsigned base, longint unsigned bytes);
    ero_axi_region region = new();
    region.base  = base;
    region.bytes = bytes;
    withheld.push_back(region);
    env.memory_port.stall_region(base, bytes);
  endfunction

  // Others' bytes a cycle between the 10% and 90% marks of one wave
  local task wave(int unsigned count, int unsigned length, output real rate,
                  output longint unsigned cycles);
    ero_env_request items[$];
    byte unsigned held[int unsigned][$];
    longint unsigned total = 0;
    longint unsigned base;
    longint unsigned start;
    longint unsigned marks[2];
    longint unsigned mark_bytes[2];

    for (int unsigned conn = 1; conn <= count; conn++) begin
      ero_env_request item = env.read_command(
          conn, length, 4096, env.rng.range(1, 4), env.rng.range(0, 2), 1'b1, 1'b0
      );
      byte unsigned bytes[$];
      if (item == null) return;
      take_follow(item, bytes);
      held[conn] = bytes;
      total += 64'(bytes.size());
      items.push_back(item);
    end
    wait_accepted(items, 20_000);
    base  = others_bytes(count);
    start = env.cycle;
    send_held(held);
    for (int m = 0; m < 2; m++) begin
      longint unsigned mark = base + total * ((m == 0) ? 1 : 9) / 10;
      while (others_bytes(count) < mark && env.cycle - start < 200_000) @(negedge env.rx_vif.clk);
      marks[m] = env.cycle;
      mark_bytes[m] = others_bytes(count);
    end
    check(mark_bytes[1] >= base + total * 9 / 10, $sformatf(
          "wave: %0d of %0d bytes arrived", mark_bytes[1] - base, total));
    cycles = marks[1] - marks[0];
    rate   = real'(mark_bytes[1] - mark_bytes[0]) / real'(cycles);
  endtask

  task body();
    int unsigned count = reduced() ? env.conns - 1 : 32;
    int unsigned length = 8192;
    int unsigned share = env.fair_share(count + 1);
    real alone_rate;
    real stalled_rate;
    longint unsigned alone_cycles;
    longint unsigned stalled_cycles;
    longint unsigned still;
    longint unsigned last_arrived;
    int unsigned latency_max = 0;
    int unsigned answered = 0;
    ero_tx_item read;
    ero_tx_item h2c;
    ero_extent all[$];
    bit read_issued;

    kit.attach();
    env.backpressure(0);
    env.memory_port.latency_min = 100;
    env.memory_port.latency_max = 360;
    env.tcp.weighted = 1'b1;
    kit.enable_tx(0, ROLE_INITIATOR, share);
    for (int unsigned conn = 1; conn <= count; conn++)
      env.enable(conn, env.new_mode(ROLE_INITIATOR, share, share));
    env.wait_cycles(200);

    wave(count, length, alone_rate, alone_cycles);
    env.wait_settled(100_000);

    // Connection 0 reads into buffers whose writes are never answered, and has an H2CData request
    // whose payload read is withheld
    read = kit.read_cmd(0, 65536);
    read.item.follow_conn = 0;
    env.data_pdus(0, PDU_C2H_DATA, read.item.request.cccid, 16'h0, 0, 65536, 4096, 1'b1, 1'b0,
                  read.item.follow);
    read.item.request.extents(all);
    foreach (all[i]) withhold(all[i].address, 64'(all[i].length));
    h2c =
        kit.data(WR_H2C_DATA, 0, 8192, 16'(env.rng.next32()), 16'(env.rng.next32()), 0, 1'b1, 1'b0);
    withhold(h2c.item.request.pay_addr, 8192);

    // Stuck once its bytes stop arriving for a while
    last_arrived = 0;
    still = 0;
    for (int unsigned waited = 0; still < 1000 && waited < 50_000; waited++) begin
      env.wait_cycles(1);
      still = (env.arrived_bytes(0) == last_arrived) ? still + 1 : 0;
      last_arrived = env.arrived_bytes(0);
    end
    read_issued = env.memory_port.read_open(h2c.item.request.pay_addr, 8192);
    check(env.arrived_bytes(0) < 64'(read.item.follow.size()), $sformatf(
          "connection 0 sent all %0d bytes with its writes withheld", env.arrived_bytes(0)));
    $display("host_stall: connection 0 stuck after %0d bytes, its payload read %s", last_arrived,
             read_issued ? "issued and withheld" : "not issued");

    wave(count, length, stalled_rate, stalled_cycles);
    foreach (withheld[i]) env.memory_port.release_region(withheld[i].base);
    kit.tx.wait_sent(100_000);
    env.wait_settled(100_000);

    // Write responses of the buffers not withheld
    foreach (env.memory_port.records[i]) begin
      ero_axi_write_record record = env.memory_port.records[i];
      bit held_back = 1'b0;
      foreach (withheld[j])
      if (withheld[j].overlaps(record.address, 64'(record.burst_length) * 64'(record.size)))
        held_back = 1'b1;
      if (held_back || !record.responded) continue;
      answered++;
      if (record.response_cycle - record.cycle > 64'(latency_max))
        latency_max = 32'(record.response_cycle - record.cycle);
    end

    $display(
        "host_stall: others alone %.2f bytes a cycle over %0d cycles, beside the stall %.2f over %0d (%.1f%%)",
        alone_rate, alone_cycles, stalled_rate, stalled_cycles,
        100.0 * (stalled_rate / alone_rate - 1.0));
    $display("host_stall: write responses within %0d cycles of the last W beat, over %0d writes",
             latency_max, answered);
    check(stalled_rate >= 0.95 * alone_rate, $sformatf(
          "others' receive rate fell from %.2f to %.2f bytes a cycle beside a stalled host (limit 5%%)",
          alone_rate,
          stalled_rate
          ));
    check(
        latency_max <= 400, $sformatf(
        "memory model answered a write after %0d cycles, beyond the 400 of the targets", latency_max
        ));
  endtask
endclass

// WORK REQUEST FLOOD
// A target connection without send window posts C2HData and CapsuleResp
// requests far past the reset pool cap, while a second target connection's
// R2T transfers and a third connection's reads are posted among them. Intake
// returns the flood as CAP_RETRY and must never hold wr for it.
class ero_test_wr_flood extends ero_target_test;
  // The specification gives no figure; a port held for the flood stays held, so a bound far
  // above a pipeline's hiccup catches it
  int unsigned hold_limit = 32;

  function new(ero_env env);
    super.new(env);
  endfunction

  task body();
    int unsigned share = env.fair_share(3);
    int unsigned flood = 240;
    int unsigned r2t_done = 0;
    bit [15:0] cid = 16'(env.rng.next32());
    byte unsigned bytes[$];
    ero_env_request others[$];

    env.backpressure(0);
    // Capsule latency is measured by the latency tests
    env.cap_backpressured = 1'b1;
    env.enable(0, env.new_mode(ROLE_TARGET, share, 0));
    env.enable(1, env.new_mode(ROLE_TARGET, share, 0));
    env.enable(2, env.new_mode(ROLE_INITIATOR, share, 0));
    watch();

    env.capsule_cmd(1, cid, 0, 1'b0, bytes);
    env.stream(1, bytes);
    for (int unsigned n = 0; n < flood; n++) begin
      ero_work_request request;
      if (n % 24 == 5 && r2t_done < 6) begin
        others.push_back(env.r2t_command(1, cid, 3000 * r2t_done, 3000, 1024, 2, 0, 1'b0));
        r2t_done++;
      end
      if (n % 60 == 20) others.push_back(env.read_command(2, 6000, 1448, 1, 1, 1'b1, 1'b0));
      if (n % 2 == 0) begin
        void'(env.plain_request(0, n % 50 == 49));
        continue;
      end
      request = env.new_request(WR_C2H_DATA, 0);
      request.pay_addr = env.host_alloc(4096);
      request.data_off = 4096 * n;
      request.data_len = 4096;
      request.last = 1'b1;
      request.success = 1'b1;
      request.restart = n % 50 == 49;
      void'(env.send(request));
    end
    env.wait_settled(100_000);

    foreach (others[i])
      check(others[i] != null && others[i].stored, $sformatf(
            "request %0d of the other connections returned by intake", i));
    check(env.intake.retries >= 64'(flood - POOL_CAP_RESET), $sformatf(
          "only %0d requests returned as CAP_RETRY, %0d posted over a pool cap of %0d",
          env.intake.retries,
          flood,
          POOL_CAP_RESET
          ));
    $display(
        "wr_flood: %0d requests, %0d returned as CAP_RETRY, wr held %0d cycles, longest hold %0d cycles",
        env.requests_sent, env.intake.retries, wr_stalled, wr_hold_max);
    check(wr_hold_max <= hold_limit, $sformatf(
          "wr held for %0d cycles in a row during the flood, limit %0d", wr_hold_max, hold_limit));
  endtask
endclass

// WINDOWLESS POOL
// Nine target connections without send window flood the pool at the reset
// pool cap, which alone would let them fill it. The last 128 entries stay for
// connections holding fewer than 4, so three other connections still get
// their reads in, and the fifth request of one of them is returned.
class ero_test_pool_windowless extends ero_target_test;
  function new(ero_env env);
    super.new(env);
  endfunction

  task body();
    int unsigned windowless = 9;
    int unsigned flood = 60;  // requests each
    int unsigned share = env.fair_share(windowless + 3);
    ero_env_request reads[$];
    ero_env_request refused;
    int unsigned posted[int unsigned];

    if (env.conns < windowless + 3) begin
      env.fail($sformatf("pool_windowless needs %0d connections", windowless + 3));
      return;
    end
    env.backpressure(0);
    env.cap_backpressured = 1'b1;
    for (int unsigned conn = windowless; conn < windowless + 3; conn++) posted[conn] = 0;
    for (int unsigned conn = 0; conn < windowless + 3; conn++)
      env.enable(conn, env.new_mode((conn < windowless) ? ROLE_TARGET : ROLE_INITIATOR, share, 0));

    for (int unsigned n = 0; n < flood; n++) begin
      for (int unsigned conn = 0; conn < windowless; conn++) void'(env.plain_request(conn));
      if (n % 12 == 6) begin
        int unsigned other = windowless + (n / 12) % 3;
        reads.push_back(env.read_command(other, 4096, 1448, 2, 0, 1'b1, 1'b0));
        posted[other]++;
      end
    end
    for (int unsigned other = windowless; other < windowless + 3; other++)
      for (; posted[other] < 4; posted[other]++)
        reads.push_back(env.read_command(other, 2048, 1448, 1, 0, 1'b1, 1'b0));
    refused = env.read_command(windowless, 2048, 1448, 1, 0, 1'b1, 1'b0);
    env.wait_settled(100_000);

    foreach (reads[i])
      check(reads[i] != null && reads[i].stored, $sformatf(
            "read %0d of connection %0d returned by intake", i, reads[i].request.conn));
    check(refused != null && refused.accepted && !refused.stored,
          "the fifth request of a connection inside the reserve was stored");
    $display(
        "pool_windowless: %0d requests stored of %0d, %0d returned as CAP_RETRY, %0d reads of other connections stored",
        env.intake.pool_used, env.requests_sent, env.intake.retries, reads.size());
    check(env.intake.pool_used <= env.intake.pool_size, "the pool model overflowed");
  endtask
endclass

// BOUNDARIES AND CONNECTION SWITCHES
// Short PDUs of every type in both roles with both digests, cut into
// segments of mostly one beat or less and offered in every cycle. Many headers
// and their digests are cut twice, so they arrive in three segments, the
// segments of a connection often follow each other directly, and connections
// often come back after one segment of another. A census taken from the beats
// on rx counts what the run exercised.
class ero_test_boundaries extends ero_target_test;
  ero_pdu_span spans[int unsigned][$];
  int unsigned next_end[int unsigned];
  int unsigned next_header[int unsigned];
  int unsigned next_start[int unsigned];
  longint unsigned position[int unsigned];
  longint unsigned segment[int unsigned];
  longint unsigned header_first[int unsigned][int unsigned];  // segment of a header's first byte

  // Census
  longint unsigned census_beats;
  longint unsigned three_ends;  // beats in which three PDUs end
  longint unsigned two_slices;  // beats with more ends or completed headers than one slice holds
  longint unsigned two_headers;  // beats in which two headers complete
  longint unsigned returns;  // one-beat segments of A, B, A in a row
  int unsigned split[byte unsigned];  // headers with their digests over three or more segments
  int history[$];  // connection of each recent one-beat segment, -1 for a longer one
  int unsigned segment_beats;

  function new(ero_env env);
    super.new(env);
    watchdog = 600_000;
  endfunction

  local task census();
    forever begin
      @(posedge env.rx_vif.clk);
      if (env.rx_vif.rst_n && env.rx_vif.tvalid && env.rx_vif.tready) take_beat();
    end
  endtask

  local function void take_beat();
    rx_user_t user = rx_user_t'(env.rx_vif.tuser);
    int unsigned conn = 32'(user.conn);
    int unsigned count = 0;
    longint unsigned from;
    longint unsigned upto;
    int unsigned ends = 0;
    int unsigned headers = 0;

    for (int lane = 0; lane < BEAT_BYTES; lane++) count += 32'(env.rx_vif.tkeep[lane]);
    segment_beats++;
    if (!spans.exists(conn)) return;
    from = position[conn];
    upto = from + 64'(count);
    position[conn] = upto;
    census_beats++;

    while (next_start[conn] < spans[conn].size() && spans[conn][next_start[conn]].start < upto)
    begin
      header_first[conn][next_start[conn]] = segment[conn];
      next_start[conn]++;
    end
    while (next_header[conn] < spans[conn].size()
           && spans[conn][next_header[conn]].header_end <= upto) begin
      ero_pdu_span span = spans[conn][next_header[conn]];
      headers++;
      if (segment[conn] >= header_first[conn][next_header[conn]] + 2) begin
        if (!split.exists(span.pdu_type)) split[span.pdu_type] = 0;
        split[span.pdu_type]++;
      end
      next_header[conn]++;
    end
    while (next_end[conn] < spans[conn].size() && spans[conn][next_end[conn]].finish <= upto) begin
      ends++;
      next_end[conn]++;
    end
    if (ends >= 3) three_ends++;
    if (ends > SLICE_REGIONS || headers > SLICE_HDRS) two_slices++;
    if (headers == 2) two_headers++;

    if (!env.rx_vif.tlast) return;
    segment[conn]++;
    history.push_back((segment_beats == 1) ? int'(conn) : -1);
    if (history.size() > 3) void'(history.pop_front());
    if (history.size() == 3 && history[0] >= 0 && history[1] >= 0 && history[0] == history[2]
        && history[0] != history[1])
      returns++;
    segment_beats = 0;
  endfunction

  // A tag whose index is not among the connection's own contexts, or of another generation
  local function bit [15:0] foreign_cid(const ref bit [15:0] own[$]);
    bit [15:0] cid = 16'(env.rng.next32());
    foreach (own[i]) if (own[i][CTX_ID_W-1:0] == cid[CTX_ID_W-1:0]) cid[15:12] = own[i][15:12] + 1;
    return cid;
  endfunction

  local function ero_env_request context_request(int unsigned conn, int unsigned length);
    ero_work_request request;
    int tag = env.take_tag();
    if (tag < 0) begin
      env.fail("no free context");
      return null;
    end
    if (env.modes[conn].role == ROLE_TARGET) begin
      request = env.new_request(WR_R2T, conn);
      request.cccid = 16'(env.rng.next32());
      request.ttag = 16'(tag);
      request.data_off = env.rng.range(0, 100000);
    end else begin
      request = env.new_request(WR_CAPSULE_CMD, conn);
      request.context_setup = 1'b1;
      request.cccid = 16'(tag);
      request.sqe[0] = NVME_OPC_READ;
      {request.sqe[3], request.sqe[2]} = 16'(tag);
    end
    request.data_len = length;
    env.add_extents(request, length, env.rng.range(1, 4), env.rng.range(0, 2));
    return env.send(request);
  endfunction

  // A run of short PDUs between the data PDUs of the connection's transfers
  local function void filler(int unsigned conn, const ref bit [15:0] own[$],
                             ref byte unsigned bytes[$]);
    if (env.modes[conn].role == ROLE_TARGET) begin
      repeat (env.rng.range(
          1, 2
      ))
      env.capsule_cmd(conn, 16'(env.rng.next32()), env.rng.chance(60) ? env.rng.range(1, 100) : 0,
                      1'b0, bytes);
      return;
    end
    repeat (env.rng.range(
        1, 12
    ))
    if (env.rng.chance(60)) env.capsule_resp(conn, foreign_cid(own), bytes);
    else
      env.r2t_pdu(conn, 16'(env.rng.next32()), 16'(env.rng.next32()), env.rng.next32(),
                  env.rng.next32(), bytes);
  endfunction

  local function void transfer(int unsigned conn, ero_work_request request,
                               const ref bit [15:0] own[$], ref byte unsigned bytes[$]);
    bit target = env.modes[conn].role == ROLE_TARGET;
    bit success = env.rng.chance(50);
    int unsigned done = 0;
    while (done < request.data_len) begin
      ero_pdu pdu = env.new_pdu(conn, target ? PDU_H2C_DATA : PDU_C2H_DATA);
      int unsigned size = env.rng.chance(80) ? env.rng.range(1, 48) : env.rng.range(49, 300);
      if (size > request.data_len - done) size = request.data_len - done;
      pdu.cccid  = request.cccid;
      pdu.ttag   = target ? request.ttag : 16'h0;
      pdu.offset = request.data_off + done;
      done += size;
      pdu.last_pdu = done == request.data_len;
      pdu.success  = !target && pdu.last_pdu && success;
      env.rng.fill(pdu.data, size);
      pdu.encode(bytes);
      if (env.rng.chance(40)) filler(conn, own, bytes);
    end
    if (!target && !success) env.capsule_resp(conn, request.cccid, bytes);
  endfunction

  task body();
    int unsigned count = reduced() ? env.conns : 256;
    int unsigned per_conn = reduced() ? 3 : 1;  // transfers
    int unsigned share = env.fair_share(count);
    ero_segment_plan planner = new(env.rng.split());
    ero_work_request requests[int unsigned][$];
    ero_env_request waiting[$];
    byte unsigned held[int unsigned][$];
    longint unsigned start;
    longint unsigned offered_start;
    longint unsigned beats_start;
    longint unsigned follow_start;
    longint unsigned total = 0;
    byte unsigned types[$] = '{
        PDU_CAPSULE_CMD,
        PDU_CAPSULE_RESP,
        PDU_H2C_DATA,
        PDU_C2H_DATA,
        PDU_R2T
    };

    env.backpressure(0);
    // Bursts of short capsules come faster than cap's two records a beat, so their queueing says
    // nothing of the capsule latency, which the latency tests measure
    env.cap_backpressured = 1'b1;
    env.tcp.weighted = 1'b1;
    env.tcp.stay_percent = 25;
    env.tcp.return_percent = 40;
    for (int unsigned conn = 0; conn < count; conn++) begin
      ero_conn_mode mode = env.new_mode((conn % 2 == 1) ? ROLE_TARGET : ROLE_INITIATOR, share, 0);
      if (env.rng.chance(75)) mode.rx_pda = 5'd0;
      // Without header digests, three 24-byte responses fit in a beat more often
      if (mode.role == ROLE_INITIATOR && (conn == 0 || env.rng.chance(25))) mode.hdgst = 1'b0;
      env.enable(conn, mode);
    end
    watch();

    // Contexts first, so no data PDU can overtake its setup
    for (int unsigned conn = 0; conn < count; conn++)
      for (int unsigned n = 0; n < per_conn; n++) begin
        ero_env_request item = context_request(conn, env.rng.range(64, reduced() ? 700 : 400));
        if (item == null) return;
        requests[conn].push_back(item.request);
        waiting.push_back(item);
      end
    wait_accepted(waiting, 20_000);
    foreach (waiting[i])
      check(waiting[i].stored, $sformatf(
            "context request of connection %0d returned by intake", waiting[i].request.conn));

    for (int unsigned conn = 0; conn < count; conn++) begin
      byte unsigned bytes[$];
      bit [15:0] own[$];
      int unsigned cuts[$];
      ero_pdu_span layout[$];
      longint unsigned base;
      ero_work_request mine[$] = requests[conn];
      foreach (mine[i]) own.push_back((mine[i].op == WR_R2T) ? mine[i].ttag : mine[i].cccid);
      foreach (mine[i]) begin
        filler(conn, own, bytes);
        transfer(conn, mine[i], own, bytes);
      end
      if ((reduced() || conn % 32 == 0) && env.rng.chance(50))
        env.raw_pdu(conn, (conn % 2 == 1) ? PDU_H2C_TERM_REQ : PDU_C2H_TERM_REQ, bytes);
      repeat (reduced() ? 16 : 1) filler(conn, own, bytes);
      base = env.arrived_bytes(conn) + 64'(env.tcp.connection(conn).pending.size());
      pdu_spans(bytes, base, layout);
      spans[conn] = layout;
      next_end[conn] = 0;
      next_header[conn] = 0;
      next_start[conn] = 0;
      position[conn] = base;
      segment[conn] = 0;
      planner.plan(layout, 64'(bytes.size()), cuts);
      env.tcp.cuts[conn] = cuts;
      held[conn] = bytes;
      total += 64'(bytes.size());
    end

    fork
      census();
    join_none
    env.wait_cycles(1);
    start = env.cycle;
    offered_start = offered;
    beats_start = env.rx_beats;
    follow_start = env.rx_follow_on;
    send_held(held);
    env.wait_settled(300_000);

    $display(
        "boundaries: %0d bytes on %0d connections in %0d beats, %.3f beats a cycle while offered, %0d cycles offered of %0d",
        total, count, env.rx_beats - beats_start,
        real'(env.rx_beats - beats_start) / real'(offered - offered_start),
        offered - offered_start, env.cycle - start);
    $display(
        "boundaries: beats with three PDU ends %0d, needing a second slice %0d, with two completed headers %0d",
        three_ends, two_slices, two_headers);
    $display(
        "boundaries: one-beat A-B-A segments %0d, segments following their connection's last directly %0d",
        returns, env.rx_follow_on - follow_start);
    foreach (types[i]) begin
      int unsigned seen = split.exists(types[i]) ? split[types[i]] : 0;
      $display("boundaries: %s headers with digest over three or more segments %0d (%0d planned)",
               pdu_type_name(types[i]), seen, planner.header_splits.exists(types[i]
               ) ? planner.header_splits[types[i]] : 0);
      check(seen >= 3, $sformatf(
            "only %0d %s headers arrived over three segments", seen, pdu_type_name(types[i])));
    end
    check(census_beats == env.rx_beats - beats_start, $sformatf(
          "census saw %0d beats, rx took %0d", census_beats, env.rx_beats - beats_start));
    check(three_ends >= 10, $sformatf("only %0d beats with three PDU ends", three_ends));
    check(two_slices >= 10, $sformatf("only %0d beats needing a second slice", two_slices));
    check(two_headers >= 10, $sformatf("only %0d beats with two completed headers", two_headers));
    check(returns >= 10, $sformatf("only %0d one-beat A-B-A segment runs", returns));
    check(env.rx_follow_on - follow_start >= 10, $sformatf(
          "only %0d segments followed their connection's last directly",
          env.rx_follow_on - follow_start
          ));
  endtask
endclass

// BURST ENDS UNDER SMALL GRANTS
// Reads with both digests over 256 connections of G 320 and K 192: an 8 KiB
// context filled by two 4 KiB C2HData PDUs on most, one 128 KiB PDU on every
// 32nd. Segments of up to 1,448 bytes are cut short by credit, so credit comes
// back in small grants, many of which leave rxcr while earlier granted bytes of
// their connection are still on their way. Beside them 64 probe connections
// receive runs of capsules (CapsuleCmds with 1 to 4 KiB of data, CapsuleResps
// and R2Ts), which keep the buffer's control lists busy. The scoreboard checks
// every burst end against the grants and arrivals seen at the ports.
class ero_test_burst_ends extends ero_target_test;
  localparam int unsigned PROBES = 64;
  localparam int unsigned PROBE_RECORDS = 20;

  function new(ero_env env);
    super.new(env);
    watchdog = 600_000;
  endfunction

  task body();
    int unsigned count = reduced() ? env.conns : 256;
    int unsigned probes = reduced() ? 0 : PROBES;
    int unsigned large_every = reduced() ? 2 : 32;
    int unsigned guar = reduced() ? env.fair_share(count) : 320;
    int unsigned cap = reduced() ? 0 : 192;
    ero_env_request items[$];
    byte unsigned held[int unsigned][$];
    longint unsigned total = 0;
    longint unsigned in_flight = 0;
    longint unsigned drains = 0;

    env.backpressure(0);
    env.board.latency_limit = 100_000;  // capsule latency has tests of its own
    env.memory_port.latency_min = 2;
    env.memory_port.latency_max = 8;
    for (int unsigned conn = 0; conn < count + probes; conn++) begin
      ero_conn_mode mode = env.new_mode(
          (conn >= count && conn % 2 == 0) ? ROLE_TARGET : ROLE_INITIATOR, guar, cap
      );
      mode.rx_pda = 5'd0;
      env.enable(conn, mode);
    end

    // Every context is set up before the first data byte is sent
    for (int unsigned conn = 0; conn < count; conn++) begin
      bit long_read = (conn % large_every == 0);
      int unsigned inline_count = env.rng.range(1, 4);
      int unsigned list_count = env.rng.range(0, 2);
      byte unsigned bytes[$];
      ero_env_request item = env.read_command(
          conn,
          long_read ? 131072 : 8192,
          long_read ? 131072 : 4096,
          inline_count,
          list_count,
          1'b1,
          1'b0
      );
      if (item == null) return;
      take_follow(item, bytes);
      held[conn] = bytes;
      total += 64'(bytes.size());
      items.push_back(item);
    end
    wait_accepted(items, 20_000);
    foreach (items[i])
      check(items[i].stored, $sformatf(
            "read of connection %0d returned by intake", items[i].request.conn));

    // Probe capsules
    for (int unsigned conn = count; conn < count + probes; conn++) begin
      byte unsigned bytes[$];
      int tag = env.take_tag();  // never set up, so every response finds no context
      if (tag < 0) return;
      repeat (PROBE_RECORDS)
      if (env.modes[conn].role == ROLE_TARGET)
        env.capsule_cmd(conn, 16'(env.rng.next32()), env.rng.range(1024, 4096), 1'b0, bytes);
      else begin
        env.capsule_resp(conn, 16'(tag), bytes);
        env.r2t_pdu(conn, 16'(env.rng.next32()), 16'(env.rng.next32()), 0, 4096, bytes);
      end
      held[conn] = bytes;
    end

    send_held(held);
    env.wait_settled(500_000);

    // The load must have set up the case
    for (int unsigned conn = 0; conn < count; conn++) begin
      ero_credit_connection account = env.credit.connection(conn);
      in_flight += account.grants_in_flight;
      drains += 64'(account.drained_at.size());
    end
    $display(
        "burst_ends: %0d data bytes on %0d connections, G %0d, K %0d, %0d grants, %0d with granted bytes still to arrive, %0d points with all granted credit arrived",
        total, count, guar, cap, env.grants, in_flight, drains);
    check(in_flight >= 64'(count) && drains >= 64'(count), $sformatf(
          "only %0d grants met granted bytes still to arrive and %0d points had all credit arrived, expected %0d or more of each",
          in_flight,
          drains,
          count
          ));
  endtask
endclass

function automatic ero_test create_target_test(string name, ero_env env);
  ero_test_rx_rate rx_rate;
  ero_test_rx_resp_rate rx_resp_rate;
  ero_test_host_stall host_stall;
  ero_test_wr_flood wr_flood;
  ero_test_pool_windowless pool_windowless;
  ero_test_boundaries boundaries;
  ero_test_burst_ends burst_ends;
  case (name)
    "rx_rate": begin
      rx_rate = new(env);
      return rx_rate;
    end
    "rx_resp_rate": begin
      rx_resp_rate = new(env);
      return rx_resp_rate;
    end
    "host_stall": begin
      host_stall = new(env);
      return host_stall;
    end
    "wr_flood": begin
      wr_flood = new(env);
      return wr_flood;
    end
    "pool_windowless": begin
      pool_windowless = new(env);
      return pool_windowless;
    end
    "boundaries": begin
      boundaries = new(env);
      return boundaries;
    end
    "burst_ends": begin
      burst_ends = new(env);
      return burst_ends;
    end
    default: return null;
  endcase
endfunction
