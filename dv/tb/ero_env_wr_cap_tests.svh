// WRITE CAP WATCH
// One WR_CAP write, and what the AXI ports showed from its response to the next one's
class ero_wr_cap_step;
  int unsigned cap;
  bit lowered;
  int unsigned allowance;  // AWs after the response that may find the connection at the cap
  longint unsigned response_edge;  // 0 until the response
  int unsigned issued[];  // AWs after the response, by connection
  int unsigned over[];  // of those, AWs that found the connection at or above the cap
  int unsigned answered[];  // Bs after the response
  int unsigned open_at_response[];
  int unsigned peak[];  // most writes outstanding
  int unsigned total_peak;

  function new(int unsigned conns);
    issued = new[conns];
    over = new[conns];
    answered = new[conns];
    open_at_response = new[conns];
    peak = new[conns];
  endfunction

  function string describe();
    string text = $sformatf(
        "WR_CAP %0d%s from edge %0d", cap, lowered ? " (lowered)" : "", response_edge
    );
    if (lowered) text = {text, $sformatf(", allowance %0d", allowance)};
    foreach (issued[conn])
    text = {
      text,
      $sformatf(
          "; conn %0d: %0d open at the response, %0d AWs, %0d at or above the cap, peak %0d",
          conn,
          open_at_response[conn],
          issued[conn],
          over[conn],
          peak[conn]
      )
    };
    return {text, $sformatf("; total peak %0d", total_peak)};
  endfunction
endclass

// Writes outstanding by connection, taken from AW and B alone. A write belongs to the connection
// whose address region it falls in, and a B closes the oldest open write of its ID.
//
// The testbench can't see which writes were planned when the response left, so it reads the rule
// from the ports. After a lowering's response, each AW that finds its connection at or above the
// new cap counts against the allowance (planned writes plus one) of that connection and lowering.
// The planned writes and the one more are the connection's first AWs after the response, so from
// its AW number allowance + 1 on, an AW must find it below the cap.
class ero_wr_cap_watch;
  localparam int unsigned REGION_SHIFT = 28;
  localparam int unsigned TOTAL_LIMIT = 32;

  ero_env env;
  int unsigned conns;
  int unsigned open[];
  int unsigned total;
  int unsigned total_peak;
  ero_wr_cap_step steps[$];
  local int unsigned id_writes[int unsigned][$];  // connection of each open write, by ID
  local int unsigned reported;

  function new(ero_env env, int unsigned conns);
    ero_wr_cap_step first = new(conns);
    this.env = env;
    this.conns = conns;
    open = new[conns];
    first.cap = WR_CAP_RESET;
    first.response_edge = 1;
    steps.push_back(first);
  endfunction

  function longint unsigned region_base(int unsigned conn);
    return HOST_DATA_BASE + (64'(conn) << REGION_SHIFT);
  endfunction

  function longint unsigned region_bytes();
    return 64'd1 << REGION_SHIFT;
  endfunction

  local function void fail(string text);
    if (reported < 20) env.fail(text);
    reported++;
  endfunction

  // Latest step whose response came before this edge
  local function ero_wr_cap_step step_at(longint unsigned edge_number);
    for (int i = steps.size() - 1; i >= 0; i--)
    if (steps[i].response_edge != 0 && steps[i].response_edge < edge_number) return steps[i];
    return null;
  endfunction

  task run();
    forever begin
      bit address_taken;
      bit response_taken;
      longint unsigned address;
      int unsigned address_id;
      int unsigned response_id;

      @(posedge env.axi_vif.clk);
      address_taken = env.axi_vif.rst_n && env.axi_vif.awvalid && env.axi_vif.awready;
      response_taken = env.axi_vif.rst_n && env.axi_vif.bvalid && env.axi_vif.bready;
      address = env.axi_vif.awaddr;
      address_id = 32'(env.axi_vif.awid);
      response_id = 32'(env.axi_vif.bid);
      @(negedge env.axi_vif.clk);
      if (response_taken) take_response(response_id, env.memory_port.cycle);
      if (address_taken) take_address(address, address_id, env.memory_port.cycle);
    end
  endtask

  local function void take_response(int unsigned id, longint unsigned edge_number);
    ero_wr_cap_step step = step_at(edge_number);
    int unsigned conn;
    if (!id_writes.exists(id) || id_writes[id].size() == 0) begin
      fail($sformatf("B of ID %0d on edge %0d with no write open on that ID", id, edge_number));
      return;
    end
    conn = id_writes[id].pop_front();
    open[conn]--;
    total--;
    if (step != null) step.answered[conn]++;
  endfunction

  local function void take_address(longint unsigned address, int unsigned id,
                                   longint unsigned edge_number);
    ero_wr_cap_step step = step_at(edge_number);
    int unsigned conn;
    int unsigned prior;
    int unsigned number;

    if (address < HOST_DATA_BASE || ((address - HOST_DATA_BASE) >> REGION_SHIFT) >= 64'(conns))
    begin
      fail($sformatf("AW at %h on edge %0d is in no connection's buffers", address, edge_number));
      return;
    end
    conn  = 32'((address - HOST_DATA_BASE) >> REGION_SHIFT);
    prior = open[conn];
    id_writes[id].push_back(conn);
    open[conn] = prior + 1;
    total++;
    if (total > total_peak) total_peak = total;
    if (total > TOTAL_LIMIT)
      fail($sformatf(
           "AW of connection %0d on edge %0d leaves %0d writes outstanding, limit %0d",
           conn,
           edge_number,
           total,
           TOTAL_LIMIT
           ));
    if (step == null) return;

    // Cap in force
    step.issued[conn]++;
    number = step.issued[conn];
    if (open[conn] > step.peak[conn]) step.peak[conn] = open[conn];
    if (total > step.total_peak) step.total_peak = total;
    if (prior < step.cap) return;
    step.over[conn]++;
    if (!step.lowered)
      fail($sformatf(
           "AW of connection %0d on edge %0d found %0d writes outstanding, at WR_CAP %0d",
           conn,
           edge_number,
           prior,
           step.cap
           ));
    else if (number > step.allowance)
      fail($sformatf(
           {
             "AW of connection %0d on edge %0d, its write %0d after the response to WR_CAP %0d ",
             "on edge %0d, found %0d writes outstanding; only its first %0d may find it at the cap ",
             "(%0d so far)"
           },
           conn,
           edge_number,
           number,
           step.cap,
           step.response_edge,
           prior,
           step.allowance,
           step.over[conn]
           ));
  endfunction
endclass

// WRITE CAP CHANGES
// Four initiator connections keep writes outstanding under a high WR_CAP, which
// is then lowered to 1 while their writes are in flight, raised, and lowered to
// 3, once with AWREADY always high and once with AWREADY held low for
// stretches. Every byte is still checked by the scoreboard.
class ero_test_wr_cap extends ero_test;
  localparam int unsigned CONNECTIONS = 4;
  localparam int unsigned HIGH_CAP = 16;
  localparam int unsigned RAISED_CAP = 8;
  localparam int unsigned FIRST_CAP = 1;
  localparam int unsigned SECOND_CAP = 3;
  localparam int unsigned PLANNED_AW_READY = 1;  // writes waiting for AW while AWREADY stays high
  localparam int unsigned PLANNED_AW_HELD = 9;
  localparam int unsigned STRETCH = 300;  // AWREADY low, cycles
  localparam int unsigned BURST_MIN = 64;  // short bursts, so more of them wait for AW
  localparam int unsigned EXTRA_WRITES = 3;  // AWs checked beyond the allowance
  localparam int unsigned WAIT_LIMIT = 40_000;
  ero_wr_cap_watch watch;
  longint unsigned next_address[int unsigned];
  int unsigned cap = WR_CAP_RESET;
  bit aw_held;  // this pass holds AWREADY low for stretches
  bit throttle;
  longint unsigned held_since;  // edge at which AWREADY went low, 0 while high

  function new(ero_env env);
    super.new(env);
    watch = new(env, CONNECTIONS);
  endfunction

  // Each connection's buffers sit in its own region, which tells the watch whose write an AW is
  function void load(int unsigned conn, int unsigned length);
    int unsigned pdu_bytes = env.rng.chance(50) ? 4096 : 1448;
    int unsigned inline_count = env.rng.range(1, 4);
    int unsigned list_count = env.rng.range(0, 2);
    bit success = env.rng.chance(50);
    if (!next_address.exists(conn)) next_address[conn] = watch.region_base(conn);
    env.host_next = next_address[conn];
    void'(env.read_command(conn, length, pdu_bytes, inline_count, list_count, success, 1'b0));
    next_address[conn] = env.host_next;
  endfunction

  function void hold_responses();
    for (int unsigned conn = 0; conn < CONNECTIONS; conn++)
    env.memory_port.stall_region(watch.region_base(conn), watch.region_bytes());
  endfunction

  function void release_responses();
    for (int unsigned conn = 0; conn < CONNECTIONS; conn++)
    env.memory_port.release_region(watch.region_base(conn));
  endfunction

  // High long enough for the connections to build up writes, then low for STRETCH cycles
  task hold_aw();
    while (throttle) begin
      env.memory_port.aw_ready_percent = 100;
      held_since = 0;
      env.wait_cycles(env.rng.range(100, 300));
      if (!throttle) break;
      env.memory_port.aw_ready_percent = 0;
      held_since = env.memory_port.cycle;
      env.wait_cycles(STRETCH);
    end
    env.memory_port.aw_ready_percent = 100;
    held_since = 0;
  endtask

  task stop_hold_aw();
    throttle = 1'b0;
    while (held_since != 0) env.wait_cycles(1);
  endtask

  task write_cap(int unsigned value, output ero_wr_cap_step step);
    step = new(CONNECTIONS);
    step.cap = value;
    step.lowered = value < cap;
    step.allowance = (aw_held ? PLANNED_AW_HELD : PLANNED_AW_READY) + 1;
    watch.steps.push_back(step);
    env.firmware.write(REG_WR_CAP, 32'(value));
    step.response_edge = env.lite.response_cycle;
    for (int unsigned conn = 0; conn < CONNECTIONS; conn++)
      step.open_at_response[conn] = watch.open[conn];
    cap = value;
  endtask

  function int unsigned most_open();
    int unsigned most = 0;
    foreach (watch.open[conn]) if (watch.open[conn] > most) most = watch.open[conn];
    return most;
  endfunction

  // With AWREADY held, the write goes out inside a low stretch once a write waits for AW and a
  // connection is at the new cap. Responses are held from then until the planned writes have had
  // AW, so those find the connection's writes still open.
  task lower(int unsigned value, output ero_wr_cap_step step);
    int unsigned highest = 0;
    if (aw_held) begin
      int unsigned waited = 0;
      bit chosen = 1'b0;
      while (!chosen && waited < 20 * STRETCH) begin
        env.wait_cycles(1);
        waited++;
        chosen = held_since != 0 && env.memory_port.cycle >= held_since + 20
            && env.memory_port.cycle + 100 < held_since + 64'(STRETCH) && env.axi_vif.awvalid
            && most_open() >= value;
      end
      hold_responses();
    end
    write_cap(value, step);
    for (int unsigned conn = 0; conn < CONNECTIONS; conn++)
      if (step.open_at_response[conn] > highest) highest = step.open_at_response[conn];
    check(highest >= value, $sformatf(
          "no connection had %0d writes outstanding when WR_CAP was lowered to %0d", value, value));
    if (!aw_held) return;
    check(held_since != 0 && env.axi_vif.awvalid, $sformatf(
          "WR_CAP was lowered to %0d with %s",
          value,
          (held_since == 0) ? "AWREADY high" : "no write waiting for AW"
          ));
    while (held_since != 0) env.wait_cycles(1);
    env.wait_cycles(50);
    release_responses();
  endtask

  // Every connection issues enough writes after the response to pass its allowance
  task wait_issued(ero_wr_cap_step step, int unsigned count);
    int unsigned waited = 0;
    bit done = 1'b0;
    while (!done && waited < WAIT_LIMIT) begin
      env.wait_cycles(1);
      waited++;
      done = 1'b1;
      for (int unsigned conn = 0; conn < CONNECTIONS; conn++)
      if (step.issued[conn] < count) done = 1'b0;
    end
    check(done, $sformatf(
          "not every connection issued %0d writes after WR_CAP %0d in %0d cycles: %s",
          count,
          step.cap,
          WAIT_LIMIT,
          step.describe()
          ));
  endtask

  // Every connection reaches the raised cap once it has had a write answered under it, so none
  // waits at the old cap for a response that is held
  task check_raised(ero_wr_cap_step step);
    int unsigned waited = 0;
    bit done = 1'b0;
    while (!done && waited < WAIT_LIMIT) begin
      env.wait_cycles(1);
      waited++;
      done = 1'b1;
      for (int unsigned conn = 0; conn < CONNECTIONS; conn++)
      if (step.answered[conn] == 0) done = 1'b0;
    end
    hold_responses();
    done   = 1'b0;
    waited = 0;
    while (!done && waited < WAIT_LIMIT) begin
      env.wait_cycles(1);
      waited++;
      done = 1'b1;
      for (int unsigned conn = 0; conn < CONNECTIONS; conn++)
      if (watch.open[conn] < step.cap) done = 1'b0;
    end
    check(done, $sformatf(
          "with responses held, not every connection reached the raised WR_CAP %0d: %s",
          step.cap,
          step.describe()
          ));
    release_responses();
  endtask

  task run_pass(bit held);
    ero_wr_cap_step step;
    int unsigned waited = 0;
    int unsigned allowance = (held ? PLANNED_AW_HELD : PLANNED_AW_READY) + 1;
    int unsigned first = watch.steps.size();
    string name = held ? "AWREADY held low for stretches" : "AWREADY always high";

    aw_held = held;
    env.memory_port.latency_min = held ? 250 : 150;
    env.memory_port.latency_max = held ? 400 : 350;
    if (cap != HIGH_CAP) write_cap(HIGH_CAP, step);
    for (int unsigned n = 0; n < 2; n++)
      for (int unsigned conn = 0; conn < CONNECTIONS; conn++) load(conn, 20_000);

    // With responses held, the high cap lets the connections fill every write the port allows
    hold_responses();
    while (watch.total < ero_wr_cap_watch::TOTAL_LIMIT && waited < WAIT_LIMIT) begin
      env.wait_cycles(1);
      waited++;
    end
    check(watch.total == ero_wr_cap_watch::TOTAL_LIMIT, $sformatf(
          "with responses held at WR_CAP %0d, %0d writes were outstanding, expected %0d",
          HIGH_CAP,
          watch.total,
          ero_wr_cap_watch::TOTAL_LIMIT
          ));
    env.wait_cycles(200);
    release_responses();

    // Lowered, raised and lowered again with writes in flight
    if (held) begin
      throttle = 1'b1;
      fork
        hold_aw();
      join_none
    end
    env.wait_cycles(env.rng.range(200, 600));
    lower(FIRST_CAP, step);
    wait_issued(step, allowance + EXTRA_WRITES);
    write_cap(RAISED_CAP, step);
    check_raised(step);
    env.wait_cycles(env.rng.range(200, 600));
    lower(SECOND_CAP, step);
    wait_issued(step, allowance + EXTRA_WRITES);
    if (held) stop_hold_aw();
    write_cap(HIGH_CAP, step);
    env.wait_settled(200_000);
    env.release_tags();

    for (int unsigned i = first; i < watch.steps.size(); i++)
      $display("wr_cap: %s, %s", name, watch.steps[i].describe());
  endtask

  task body();
    env.backpressure(0);
    env.firmware.write(REG_BURST_MIN, 32'(BURST_MIN));
    env.board.latency_limit = 100_000;  // capsule latency has tests of its own
    // The watch checks each cap exactly, so the scoreboard keeps only the port's limit
    env.board.write_cap = ero_wr_cap_watch::TOTAL_LIMIT;
    enable_all(CONNECTIONS, ROLE_INITIATOR);
    fork
      watch.run();
    join_none

    run_pass(1'b0);
    run_pass(1'b1);
    $display("wr_cap: at most %0d writes outstanding in all", watch.total_peak);
  endtask
endclass

function automatic ero_test create_wr_cap_test(string name, ero_env env);
  ero_test_wr_cap wr_cap;
  if (name != "wr_cap") return null;
  wr_cap = new(env);
  return wr_cap;
endfunction
