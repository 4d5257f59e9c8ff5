// CAPSULES ACROSS ENABLES
// Long command capsules cut into segments of 1 to 200 bytes on a target
// connection, and responses and R2Ts on an initiator connection, with cap ready
// in about half of the cycles, while firmware enables a further connection
// every 100 to 700 cycles. Nothing is sent on the enabled ones. Every record
// must reach cap whole.
class ero_test_cap_enable extends ero_test;
  int unsigned enables;
  local bit stop;
  local bit enabling;

  function new(ero_env env);
    super.new(env);
    watchdog = 400_000;
  endfunction

  local function ero_conn_mode random_mode(role_e role, int unsigned guar, int unsigned cap);
    ero_conn_mode mode = env.new_mode(role, guar, cap);
    mode.hdgst = env.rng.chance(50);
    mode.ddgst = env.rng.chance(50);
    return mode;
  endfunction

  // G 128 and K 0 on every connection above the two that carry traffic
  local task enable_others(int unsigned first);
    int unsigned conn = first;
    enabling = 1'b1;
    while (!stop && conn < env.conns) begin
      env.wait_cycles(env.rng.range(100, 700));
      if (stop) break;
      env.enable(conn, random_mode(env.rng.chance(50) ? ROLE_TARGET : ROLE_INITIATOR, 128, 0));
      conn++;
      enables++;
    end
    enabling = 1'b0;
  endtask

  local function bit arrived(int unsigned first, int unsigned first_bytes, int unsigned second,
                             int unsigned second_bytes);
    return env.arrived_bytes(first) >= 64'(first_bytes) &&
        env.arrived_bytes(second) >= 64'(second_bytes);
  endfunction

  task body();
    int unsigned target = 0;
    int unsigned initiator = 1;
    int unsigned capsules = reduced() ? 40 : 500;
    int unsigned guar;
    int unsigned pdus;
    ero_conn_mode mode;
    byte unsigned commands[$];
    byte unsigned responses[$];
    longint unsigned waited = 0;

    void'($value$plusargs("cap_capsules=%d", capsules));
    env.backpressure(0);
    env.cap_sink.ready_percent = 50;
    env.tcp.size_mode = SEGMENT_RANDOM;
    env.tcp.segment_min = 1;
    env.tcp.segment_max = 200;

    if (reduced())
      mode = random_mode(ROLE_TARGET, 64 * env.rng.range(8, 12), 64 * env.rng.range(0, 4));
    else mode = random_mode(ROLE_TARGET, 64 * env.rng.range(16, 64), 64 * env.rng.range(0, 64));
    mode.icd_size = 4096;
    env.enable(target, mode);
    guar = reduced() ? 256 : 64 * env.rng.range(8, 32);
    env.enable(initiator, random_mode(ROLE_INITIATOR, guar, 0));

    // Responses name no open context, so each is a record in arrival order
    repeat (capsules) begin
      env.capsule_cmd(target, 16'(env.rng.next32()), env.rng.range(300, 2500), 1'b0, commands);
      pdus = env.rng.range(1, 3);
      repeat (pdus) begin
        if (env.rng.chance(70)) env.capsule_resp(initiator, 16'(env.rng.next32()), responses);
        else
          env.r2t_pdu(initiator, 16'(env.rng.next32()), 16'(env.rng.next32()), env.rng.next32(),
                      env.rng.range(1, 65536), responses);
      end
    end
    env.stream(target, commands);
    env.stream(initiator, responses);

    fork
      enable_others(2);
    join_none
    do begin
      env.wait_cycles(100);
      waited += 100;
    end while (!arrived(
        target, commands.size(), initiator, responses.size()
    ) && waited < 300_000);
    stop = 1'b1;
    while (enabling) env.wait_cycles(1);
    check(arrived(target, commands.size(), initiator, responses.size()),
          "the capsule streams did not all arrive");
    check(enables >= ((env.conns < 6) ? env.conns - 2 : 4), $sformatf(
          "only %0d enables during the traffic", enables));
    env.wait_settled(50_000);
    $display("cap_enable: %0d capsules of %0d bytes and %0d bytes of responses and R2Ts, %0d %s",
             capsules, commands.size(), responses.size(), enables, "enables during the traffic");
  endtask
endclass

// CAPSULE DESCRIPTOR
// Command capsules of a target connection with both digests, each in a segment
// of its own and with cap always ready: 100 bytes of in-capsule data with a
// good and with a bad data digest, then longer ones that need several
// fragments. The cap stream's checks compare first, last and the status on
// every beat of a fragment with its first beat.
class ero_test_cap_descriptor extends ero_test;
  function new(ero_env env);
    super.new(env);
  endfunction

  local task capsule(int unsigned conn, int unsigned data_bytes, bit corrupt);
    byte unsigned bytes[$];
    env.capsule_cmd(conn, 16'(env.rng.next32()), data_bytes, corrupt, bytes);
    env.rx_cuts.push_back(bytes.size());
    env.stream(conn, bytes);
    env.wait_settled(20_000);
  endtask

  task body();
    int unsigned  conn = 0;
    ero_conn_mode mode;

    // Capsule latency is measured by tests of its own
    env.backpressure(0);
    env.board.latency_limit = 100_000;
    mode = env.new_mode(ROLE_TARGET, reduced() ? 1024 : 4096, 0);
    mode.icd_size = 4096;
    env.enable(conn, mode);

    capsule(conn, 100, 1'b0);
    capsule(conn, 100, 1'b1);
    capsule(conn, 1000, 1'b0);
    capsule(conn, 1000, 1'b1);
    capsule(conn, 4096, 1'b1);
    $display("cap_descriptor: %0d cap beats, %0d fragments with a changing descriptor",
             env.cap_assembler.beats, env.cap_assembler.descriptor_errors);
  endtask
endclass

// RAW LAYOUTS
// Raw types get only the layout check of the common header. An ICResp with
// HLEN 92 and PLEN 92, and on a second connection a PDU of type 8 whose header
// digest is wrong, each followed by a response, reach the exception queue with
// no error and no fence.
class ero_test_raw_layout extends ero_test;
  ero_fence_firmware steps;

  function new(ero_env env);
    super.new(env);
    steps = new(env);
  endfunction

  local function void ic_resp(ref byte unsigned bytes[$]);
    bytes.push_back(PDU_IC_RESP);
    bytes.push_back(8'h00);
    bytes.push_back(8'd92);
    bytes.push_back(8'd0);
    put_le32(bytes, 32'd92);
    put_le16(bytes, 16'd0);
    bytes.push_back(8'd0);
    bytes.push_back(8'h03);
    put_le32(bytes, env.rng.next32());
    while (bytes.size() < 92) bytes.push_back(env.rng.next_byte());
  endfunction

  local function void unknown_type(ref byte unsigned bytes[$]);
    byte unsigned header[$];
    header.push_back(8'd8);
    header.push_back(HDGSTF_MASK);
    header.push_back(8'd32);
    header.push_back(8'd0);
    put_le32(header, 32'd76);
    while (header.size() < 32) header.push_back(env.rng.next_byte());
    ero_crc32c::append_digest(header, ero_crc32c::compute(header, 0, 32) ^ 32'h0000_0100);
    repeat (40) header.push_back(env.rng.next_byte());
    foreach (header[i]) bytes.push_back(header[i]);
  endfunction

  local task expect_live(int unsigned conn, string what);
    steps.expect_status(conn, 32'h1 << CONN_ENABLED, 32'h1F, what);
    steps.expect_digest_errors(conn, what);
  endtask

  task body();
    byte unsigned bytes[$];
    longint unsigned raws;

    // Capsule latency is measured by tests of its own
    env.backpressure(0);
    env.board.latency_limit = 100_000;
    env.enable(0, env.new_mode(ROLE_INITIATOR, 512, 0));
    env.enable(1, env.new_mode(ROLE_INITIATOR, 512, 0));

    ic_resp(bytes);
    env.capsule_resp(0, 16'(env.rng.next32()), bytes);
    env.stream(0, bytes);
    env.wait_settled(20_000);
    expect_live(0, "after an ICResp with HLEN 92");

    bytes.delete();
    unknown_type(bytes);
    env.capsule_resp(1, 16'(env.rng.next32()), bytes);
    env.stream(1, bytes);
    env.wait_settled(20_000);
    expect_live(1, "after a type 8 PDU with a wrong header digest");

    raws = env.raw_records_read;
    check(raws == 2, $sformatf("%0d exception queue records read, expected 2", raws));
    check(env.model.faults.size() == 0 && env.model.errors.size() == 0,
          "the model expects an error, so the stimulus is not what the test means");
  endtask
endclass

function automatic ero_test create_capsule_test(string name, ero_env env);
  ero_test_cap_enable cap_enable;
  ero_test_cap_descriptor cap_descriptor;
  ero_test_raw_layout raw_layout;
  case (name)
    "cap_enable": begin
      cap_enable = new(env);
      return cap_enable;
    end
    "cap_descriptor": begin
      cap_descriptor = new(env);
      return cap_descriptor;
    end
    "raw_layout": begin
      raw_layout = new(env);
      return raw_layout;
    end
    default: return null;
  endcase
endfunction
