// PORT WIDTHS AND INTERFACE TYPES
localparam int RX_USER_BITS = $bits(rx_user_t);
localparam int CAP_USER_BITS = $bits(cap_user_t);
localparam int CREDIT_BITS = $bits(credit_t);
localparam int WR_USER_BITS = 1;

typedef virtual ero_stream_if #(.USER_WIDTH(RX_USER_BITS)) ero_rx_vif;
typedef virtual ero_stream_if #(.USER_WIDTH(CAP_USER_BITS)) ero_cap_vif;
typedef virtual ero_stream_if #(.USER_WIDTH(WR_USER_BITS)) ero_wr_vif;
typedef virtual ero_flow_if #(.WIDTH(CREDIT_BITS)) ero_credit_vif;

localparam int unsigned ALIGN_CODES[6] = '{0, 1, 3, 7, 15, 31};
localparam longint unsigned HOST_DATA_BASE = 64'h0000_0010_0000_0000;
localparam longint unsigned HOST_LIST_BASE = 64'h0000_0020_0000_0000;
localparam byte unsigned NVME_OPC_READ = 8'h02;
localparam byte unsigned NVME_OPC_WRITE = 8'h01;

// A work request on its way to wr, with the bytes it lets the TCP engine send
class ero_env_request;
  ero_work_request request;
  int unsigned follow_conn;
  byte unsigned follow[$];
  bit accepted;
  bit stored;
endclass

// A record made on lookahead and the stream offset its PDU ends at
class ero_env_due;
  ero_cap_record   record;
  longint unsigned offset;
endclass

// ENVIRONMENT
typedef class ero_env_tx;

class ero_env;
  string test_name;
  int unsigned seed;
  int unsigned conns;
  int unsigned contexts;
  int unsigned rxbuf_bytes;
  longint unsigned cycle;
  bit reset_hold = 1'b1;  // tb_top holds i_rst_n low while set
  int unsigned errors;
  bit trace;  // print grants and segments
  int unsigned carried_errors;  // of checkers replaced at a reset

  // INTERFACES
  ero_rx_vif rx_vif;
  ero_rx_vif tx_vif;
  ero_credit_vif credit_vif;
  ero_credit_vif window_vif;
  ero_cap_vif cap_vif;
  ero_wr_vif wr_vif;
  virtual ero_axi_if axi_vif;
  virtual ero_axil_if axil_vif;

  // COMPONENTS
  ero_random rng;
  ero_stream_source #(RX_USER_BITS) rx_source;
  ero_flow_sink #(CREDIT_BITS) credit_sink;
  ero_stream_sink #(RX_USER_BITS) tx_sink;
  ero_flow_source #(CREDIT_BITS) window_source;
  ero_stream_sink #(CAP_USER_BITS) cap_sink;
  ero_stream_source #(WR_USER_BITS) wr_source;
  ero_host_memory memory;
  ero_axi_subordinate memory_port;
  ero_axil_manager lite;
  ero_tcp_rx_source tcp;
  ero_segment_user layout;
  ero_cap_assembler cap_assembler;
  ero_rx_model model;
  ero_scoreboard board;
  ero_env_firmware firmware;
  ero_env_intake intake;
  ero_credit_checker credit;
  ero_env_tx tx;  // transmit checks, made by the transmit tests

  // STIMULUS STATE
  ero_conn_mode modes[int unsigned];
  ero_env_request wr_queue[$];  // pushed on wr, last beat not yet accepted
  int unsigned rx_cuts[$];  // explicit segment sizes, used before the tcp model's own
  longint unsigned host_next = HOST_DATA_BASE;
  longint unsigned list_next = HOST_LIST_BASE;
  bit index_busy[int unsigned];
  int unsigned guar_given;  // sum of G of enabled connections
  int unsigned faults_handled;
  longint unsigned arrived[int unsigned];  // bytes accepted on rx
  int unsigned ahead[int unsigned];  // bytes given to the model before they arrived
  ero_env_due dues[int unsigned][$];
  byte unsigned in_flight[int unsigned][$];  // cut into segments, not yet accepted

  // FIRMWARE POLLING
  bit polling = 1'b1;
  bit poll_busy;
  int unsigned poll_period = 128;
  longint unsigned raw_records_read;
  longint unsigned log_entries_read;

  // GUARANTEED SHARE
  longint unsigned awaiting_guar[int unsigned];  // enable cycle, while G is not all granted
  int unsigned grant_delay = 48;  // cycles with rxcr ready in which the grant of G must arrive
  longint unsigned grants;
  longint unsigned credit_stalls[$];  // cycles in which rxcr was not ready
  longint unsigned offer_cycle;  // edge at which the grant now on rxcr was first valid, 0 for none
  longint unsigned grant_offer;  // offer_cycle of the grant taken at the latest edge

  // FIGURES
  longint unsigned rx_beats;
  longint unsigned rx_bytes;
  longint unsigned rx_follow_on;  // segments starting the cycle after their connection's last
  longint unsigned extent_fetches;  // reads of extent lists
  local longint unsigned last_beat_cycle;
  local int last_segment_conn = -1;  // connection of a segment that ended at last_beat_cycle
  longint unsigned requests_sent;
  longint unsigned cap_records;
  longint unsigned start_cycle;
  bit cap_backpressured;  // capsule latency is checked only while cap has always been ready

  function new(int unsigned seed, int unsigned conns, int unsigned contexts,
               int unsigned rxbuf_bytes, ero_rx_vif rx_vif, ero_rx_vif tx_vif,
               ero_credit_vif credit_vif, ero_credit_vif window_vif, ero_cap_vif cap_vif,
               ero_wr_vif wr_vif, virtual ero_axi_if axi_vif, virtual ero_axil_if axil_vif);
    this.seed = seed;
    this.conns = conns;
    this.contexts = contexts;
    this.rxbuf_bytes = rxbuf_bytes;
    this.rx_vif = rx_vif;
    this.tx_vif = tx_vif;
    this.credit_vif = credit_vif;
    this.window_vif = window_vif;
    this.cap_vif = cap_vif;
    this.wr_vif = wr_vif;
    this.axi_vif = axi_vif;
    this.axil_vif = axil_vif;

    rng = new(64'(seed));
    rx_source = new(rx_vif, rng.split());
    credit_sink = new(credit_vif, rng.split());
    tx_sink = new(tx_vif, rng.split());
    window_source = new(window_vif, rng.split());
    cap_sink = new(cap_vif, rng.split());
    wr_source = new(wr_vif, rng.split());
    memory = new();
    memory_port = new(axi_vif, rng.split(), memory);
    memory_port.read_interleave = 1'b1;
    lite = new(axil_vif, rng.split());
    tcp = new(rng.split());
    tcp.size_mode = SEGMENT_FIXED;
    tcp.segment_bytes = 1448;
    layout = new();
    cap_assembler = new();
    model = new();
    board = new(model);
    board.write_cap = WR_CAP_RESET;
    board.memory = memory;
    firmware = new(lite);
    intake = new();
    credit = new();
    board.credit = credit;
  endfunction

  function void fail(string text);
    errors++;
    $error("env: %s", text);
  endfunction

  // BACKPRESSURE
  // Level 0 is a port that is always ready, 3 a heavily loaded one
  function void backpressure(int unsigned level);
    int unsigned ready = 100 - 15 * level;
    cap_sink.ready_percent = ready;
    credit_sink.ready_percent = ready;
    memory_port.aw_ready_percent = ready;
    memory_port.w_ready_percent = ready + (100 - ready) / 2;
    memory_port.ar_ready_percent = ready;
    memory_port.r_gap_percent = 5 * level;
    memory_port.latency_min = 4;
    memory_port.latency_max = 40 + 60 * level;
    rx_source.gap_percent = 5 * level;
    wr_source.gap_percent = 10 * level;
  endfunction

  // START
  task start();
    lite.init();
    fork
      rx_source.run();
      credit_sink.run();
      tx_sink.run();
      window_source.run();
      cap_sink.run();
      wr_source.run();
      memory_port.run();
      monitor();
      service();
      poll();
    join_none
  endtask

  task reset_dut(int unsigned cycles);
    reset_hold = 1'b1;
    repeat (cycles) @(posedge rx_vif.clk);
    reset_hold = 1'b0;
    @(posedge rx_vif.clk);
    while (!rx_vif.rst_n) @(posedge rx_vif.clk);
  endtask

  // RESET IN TRAFFIC
  // Both sides drop everything in flight, and the checkers start again from a
  // design with every connection disabled. Polling stops well ahead, so no
  // register access is cut in half.
  task reset_in_traffic(int unsigned quiet_cycles, int unsigned reset_cycles);
    polling = 1'b0;
    repeat (quiet_cycles) @(posedge rx_vif.clk);
    while (poll_busy) @(posedge rx_vif.clk);
    reset_hold = 1'b1;
    do @(posedge rx_vif.clk); while (rx_vif.rst_n);
    rx_source.flush();
    wr_source.flush();
    window_source.flush();
    cap_sink.received.delete();
    credit_sink.received.delete();
    tx_sink.received.delete();
    memory_port.new_writes.delete();
    memory_port.new_responses.delete();
    begin
      ero_tcp_rx_source fresh = new(rng.split());
      fresh.size_mode = tcp.size_mode;
      fresh.segment_bytes = tcp.segment_bytes;
      fresh.segment_min = tcp.segment_min;
      fresh.segment_max = tcp.segment_max;
      fresh.stay_percent = tcp.stay_percent;
      tcp = fresh;
    end
    carried_errors += board.errors + cap_assembler.errors + intake.errors + credit.errors;
    cap_assembler = new();
    model = new();
    begin
      ero_scoreboard previous = board;
      board = new(model);
      board.carry_latency(previous);
    end
    board.write_cap = WR_CAP_RESET;
    board.memory = memory;
    intake = new();
    credit = new();
    board.credit = credit;
    modes.delete();
    wr_queue.delete();
    rx_cuts.delete();
    index_busy.delete();
    awaiting_guar.delete();
    guar_given = 0;
    faults_handled = 0;
    arrived.delete();
    ahead.delete();
    dues.delete();
    in_flight.delete();
    repeat (reset_cycles) @(posedge rx_vif.clk);
    reset_hold = 1'b0;
    do @(posedge rx_vif.clk); while (!rx_vif.rst_n);
  endtask

  task wait_init();
    bit done;
    firmware.wait_init(contexts + 2000, done);
    if (!done) fail("STATUS.INIT_DONE not set");
    polling = 1'b1;
    if (start_cycle == 0) start_cycle = cycle;
  endtask

  // MONITORS
  // Handshakes are taken at the rising edge, before the design's outputs move
  local task monitor();
    forever begin
      @(posedge rx_vif.clk);
      cycle++;
      if (!rx_vif.rst_n) begin
        offer_cycle = 0;
        continue;
      end
      if (!credit_vif.ready) begin
        credit_stalls.push_back(cycle);
        if (credit_stalls.size() > 100_000) void'(credit_stalls.pop_front());
      end
      if (credit_vif.valid && offer_cycle == 0) offer_cycle = cycle;
      if (credit_vif.valid && credit_vif.ready) begin
        grant_offer = offer_cycle;
        offer_cycle = 0;
      end
      if (wr_vif.tvalid && wr_vif.tready && wr_vif.tlast) take_request();
      if (rx_vif.tvalid && rx_vif.tready) take_rx_beat();
    end
  endtask

  local function void take_request();
    ero_env_request  item;
    ero_work_request request;
    if (wr_queue.size() == 0) begin
      fail("a work request ended on wr with none sent");
      return;
    end
    item = wr_queue.pop_front();
    request = item.request;
    request.accepted = cycle;
    item.accepted = 1'b1;
    item.stored = intake.accept(request);
    if (item.stored && request.carries_extents()) model.setup_context(request);
    // The peer sends nothing for a request that came back
    if (item.stored && item.follow.size() != 0) tcp.add_bytes(item.follow_conn, item.follow);
  endfunction

  local function void take_rx_beat();
    rx_user_t user = rx_user_t'(rx_vif.tuser);
    int unsigned conn = 32'(user.conn);
    byte unsigned bytes[$];
    for (int lane = 0; lane < BEAT_BYTES; lane++)
    if (rx_vif.tkeep[lane]) bytes.push_back(rx_vif.tdata[8*lane+:8]);
    rx_beats++;
    rx_bytes += 64'(bytes.size());
    if (last_segment_conn == int'(conn) && last_beat_cycle + 1 == cycle) rx_follow_on++;
    last_segment_conn = rx_vif.tlast ? int'(conn) : -1;
    last_beat_cycle   = cycle;
    credit.received(conn, bytes.size(), user.close && rx_vif.tlast, cycle);
    model_receive(conn, bytes);
    if (user.close && rx_vif.tlast) model.close(conn);
    while (faults_handled < model.faults.size()) begin
      ero_fault entry = model.faults[faults_handled];
      $display("env: cycle %0d model faults %s", cycle, entry.describe());
      intake.fence(entry.conn);
      faults_handled++;
    end
  endfunction

  // MODEL FEED
  // The engine may place a PDU's data before the PDU has all arrived, while the
  // model decides on whole PDUs. Once a PDU's first byte has arrived, the model
  // is given the rest of it from the TCP engine's queue, and the records it makes
  // are stamped when the PDU's last byte really arrives.
  local function void model_receive(int unsigned conn, ref byte unsigned bytes[$]);
    ero_rx_connection_model state = model.connection(conn);
    ero_rx_connection source = tcp.connection(conn);
    byte unsigned rest[$];
    int unsigned skip;
    longint unsigned need;
    int unsigned records;
    int unsigned completions;
    int unsigned raws;

    if (!ahead.exists(conn)) ahead[conn] = 0;
    if (!arrived.exists(conn)) arrived[conn] = 0;
    arrived[conn] += 64'(bytes.size());
    repeat (bytes.size()) void'(in_flight[conn].pop_front());
    skip = (ahead[conn] > bytes.size()) ? bytes.size() : ahead[conn];
    ahead[conn] -= skip;
    for (int unsigned i = skip; i < bytes.size(); i++) rest.push_back(bytes[i]);
    if (rest.size() != 0) model.receive(conn, rest, cycle);
    stamp(conn);
    if (state.faulted || state.pending.size() == 0) return;

    // Complete the open PDU from bytes the TCP engine has not yet sent, its common
    // header first where that is short
    repeat (2) begin
      if (state.faulted || state.pending.size() == 0) return;
      if (state.pending.size() < COMMON_HEADER_BYTES)
        need = 64'(COMMON_HEADER_BYTES - state.pending.size());
      else need = 64'(get_le32(state.pending, 4)) - 64'(state.pending.size());
      rest.delete();
      for (int unsigned i = ahead[conn]; 64'(rest.size()) < need; i++) begin
        if (i < in_flight[conn].size()) rest.push_back(in_flight[conn][i]);
        else if (i - in_flight[conn].size() < source.pending.size())
          rest.push_back(source.pending[i-in_flight[conn].size()]);
        else break;
      end
      if (rest.size() == 0) return;
      records = state.records.size();
      completions = state.completions.size();
      raws = state.raw_records.size();
      model.receive(conn, rest, cycle);
      ahead[conn] += rest.size();
      for (int unsigned i = records; i < state.records.size(); i++)
      due_later(conn, state.records[i]);
      for (int unsigned i = completions; i < state.completions.size(); i++)
      due_later(conn, state.completions[i]);
      for (int unsigned i = raws; i < state.raw_records.size(); i++)
      due_later(conn, state.raw_records[i]);
    end
  endfunction

  local function void due_later(int unsigned conn, ero_cap_record record);
    ero_env_due entry = new();
    entry.record = record;
    entry.offset = arrived[conn] + 64'(ahead[conn]);
    dues[conn].push_back(entry);
  endfunction

  local function void stamp(int unsigned conn);
    if (!dues.exists(conn)) return;
    while (dues[conn].size() != 0 && dues[conn][0].offset <= arrived[conn]) begin
      dues[conn][0].record.due = cycle;
      void'(dues[conn].pop_front());
    end
  endfunction

  // SERVICE
  // Runs at the falling edge, after every sink has taken its rising-edge beat
  local task service();
    forever begin
      @(negedge rx_vif.clk);
      while (credit_sink.received.size() != 0) begin
        credit_t word = credit_t'(credit_sink.received.pop_front());
        if (trace)
          $display("env: cycle %0d grant conn %0d bytes %0d", cycle, word.conn, word.bytes);
        grants++;
        credit.grant(32'(word.conn), 32'(word.bytes), cycle, grant_offer);
        tcp.grant(32'(word.conn), 32'(word.bytes));
      end
      while (memory_port.new_writes.size() != 0)
      board.axi_write(memory_port.new_writes.pop_front());
      while (memory_port.new_responses.size() != 0)
      board.axi_response(memory_port.new_responses.pop_front());
      while (memory_port.new_reads.size() != 0) take_read(memory_port.new_reads.pop_front());
      while (cap_sink.received.size() != 0) begin
        ero_cap_record done[$];
        cap_assembler.add(cap_sink.received.pop_front(), cycle, done);
        foreach (done[i]) take_record(done[i]);
      end
      feed_rx();
      check_guarantee();
      if (cap_sink.ready_percent < 100 || cap_sink.hold_cycles != 0) cap_backpressured = 1'b1;
      board.check_latency = !cap_backpressured;
    end
  endtask

  local function void take_record(ero_cap_record record);
    cap_records++;
    if (trace && record.bytes.size() >= 14)
      $display(
          "env: cycle %0d cap %s cid %h",
          cycle,
          record.describe(),
          (record.rtype == CAP_CQE) ? {record.bytes[13], record.bytes[12]}
                                         : {record.bytes[1], record.bytes[0]}
      );
    else if (trace) $display("env: cycle %0d cap %s", cycle, record.describe());
    if (record.rtype == CAP_WR_DONE && tx != null) tx.notice(record);
    else if (record.rtype inside {CAP_WR_DONE, CAP_RETRY, CAP_FLUSHED}) intake.notice(record);
    else begin
      board.cap_record(record);
      if (board.last_completion >= 0) check_fetches(model.commands[board.last_completion]);
    end
  endfunction

  // A completion waits for the extent fetches of its context, and none follows it
  local function void check_fetches(ero_command command);
    if (command.list_bytes != 0 && memory_port.read_open(command.list_addr, command.list_bytes))
      fail($sformatf(
           "completion of tag %h (conn %0d) left cap at cycle %0d with an extent fetch open",
           command.tag,
           command.conn,
           command.completion_cycle
           ));
  endfunction

  local function void take_read(ero_axi_burst burst);
    longint unsigned bytes = 64'(burst.beats) * 64'(burst.size);
    foreach (model.commands[i]) begin
      ero_command command = model.commands[i];
      if (command.list_bytes == 0 || burst.address >= command.list_addr + command.list_bytes
          || command.list_addr >= burst.address + bytes)
        continue;
      extent_fetches++;
      if (command.completion_seen)
        fail($sformatf(
             "extent fetch at %h issued at cycle %0d, after the completion of tag %h left cap",
             burst.address,
             burst.issued,
             command.tag
             ));
    end
  endfunction

  local function void feed_rx();
    while (rx_source.pending.size() < 8) begin
      ero_segment segment;
      ero_segment_size_e mode = tcp.size_mode;
      int unsigned size = tcp.segment_bytes;
      if (rx_cuts.size() != 0) begin
        tcp.size_mode = SEGMENT_FIXED;
        tcp.segment_bytes = rx_cuts[0];
      end
      segment = tcp.next_segment();
      tcp.size_mode = mode;
      tcp.segment_bytes = size;
      if (segment == null) break;
      if (rx_cuts.size() != 0 && segment.bytes.size() != 0) begin
        if (segment.bytes.size() >= rx_cuts[0]) void'(rx_cuts.pop_front());
        else rx_cuts[0] -= segment.bytes.size();
      end
      if (trace)
        $display(
            "env: cycle %0d segment conn %0d bytes %0d close %0d",
            cycle,
            segment.conn,
            segment.bytes.size(),
            segment.close
        );
      foreach (segment.bytes[i]) in_flight[segment.conn].push_back(segment.bytes[i]);
      rx_source.push_segment(segment, layout);
    end
  endfunction

  // FIRMWARE POLLING
  local task poll();
    forever begin
      repeat (poll_period) @(posedge rx_vif.clk);
      if (polling && !reset_hold && rx_vif.rst_n) poll_once();
    end
  endtask

  // One poll at a time, so two never pop the same entry
  task poll_once();
    ero_cap_record record;
    ero_error_entry entry;
    bit fatal;
    int unsigned guard = 0;

    while (poll_busy) @(posedge rx_vif.clk);
    poll_busy = 1'b1;

    do begin
      firmware.pop_exception(record);
      if (record != null) begin
        raw_records_read++;
        board.raw_record(record);
      end
      guard++;
    end while (record != null && guard < 64);

    guard = 0;
    do begin
      firmware.pop_error(entry, fatal);
      if (entry != null) begin
        log_entries_read++;
        if (trace)
          $display(
              "env: cycle %0d error log conn %0d %s tag %h fatal %0d",
              cycle,
              entry.conn,
              entry.code.name(),
              entry.tag,
              fatal
          );
        if (!fatal && entry.code == ERR_AXI_WRITE) take_write_error(entry);
        else board.error_entry(entry, fatal);
      end
      guard++;
    end while (entry != null && guard < 64);
    poll_busy = 1'b0;
  endtask

  // The specification lists no log entry for a write error, so an ERR_AXI_WRITE
  // entry is taken, as often as it comes, for a command whose writes failed.
  local function void take_write_error(ero_error_entry entry);
    bit known = 1'b0;
    foreach (model.commands[i])
    if (model.commands[i].conn == entry.conn && model.commands[i].tag == entry.tag
          && model.commands[i].failed)
      known = 1'b1;
    if (!known) begin
      fail($sformatf(
           "error log: ERR_AXI_WRITE on connection %0d tag %h, no write of that command failed",
           entry.conn,
           entry.tag
           ));
      return;
    end
    foreach (model.errors[i])
    if (model.errors[i].conn == entry.conn && model.errors[i].code == ERR_AXI_WRITE
          && model.errors[i].tag == entry.tag)
      model.errors[i].reported = 1'b1;
  endfunction

  // Log entry the model predicts and the design still owes
  function bit log_due(int unsigned index);
    ero_error_entry entry = model.errors[index];
    return !entry.reported && live(entry.conn) && entry.code != ERR_AXI_WRITE;
  endfunction

  // G follows the commit of the enable within the bound, counted in cycles with rxcr ready, when
  // the shared pool holds G
  local function void check_guarantee();
    int unsigned done[$];
    foreach (awaiting_guar[conn]) begin
      ero_credit_connection state = credit.connection(conn);
      longint unsigned waited = cycle - awaiting_guar[conn];
      if (state.granted >= state.guar) begin
        done.push_back(conn);
        continue;
      end
      for (int i = credit_stalls.size() - 1; i >= 0 && credit_stalls[i] > awaiting_guar[conn]; i--)
      waited--;
      if (waited > 64'(grant_delay)) begin
        fail($sformatf(
             "connection %0d was granted %0d bytes in the %0d cycles with rxcr ready after %s",
             conn,
             state.granted,
             grant_delay,
             $sformatf(
                 "the commit of its enable at cycle %0d, G is %0d", awaiting_guar[conn], state.guar
             )
             ));
        done.push_back(conn);
      end
    end
    foreach (done[i]) awaiting_guar.delete(done[i]);
  endfunction

  // Credit beyond G is lent up to K once a connection has freed bytes, and never with the enable
  local function longint unsigned lent_bound(int unsigned skip);
    longint unsigned total = 0;
    foreach (credit.connections[conn]) begin
      ero_credit_connection state = credit.connections[conn];
      if (conn == skip || !state.enabled || state.closed || state.received == 0) continue;
      total += state.cap;
    end
    return total;
  endfunction

  // STIMULUS: CONNECTIONS
  function ero_conn_mode new_mode(role_e role, int unsigned guar, int unsigned cap);
    ero_conn_mode mode = new();
    mode.enable = 1'b1;
    mode.role = role;
    mode.hdgst = 1'b1;
    mode.ddgst = 1'b1;
    mode.rx_pda = 5'(ALIGN_CODES[rng.range(0, 5)]);
    mode.tx_pda = 5'(ALIGN_CODES[rng.range(0, 5)]);
    mode.maxh2c = 131072;
    mode.icd_size = 8192;
    mode.mss = 1448;
    mode.weight = rng.range(1, 15);
    mode.guar = guar;
    mode.cap = cap;
    return mode;
  endfunction

  // Bytes of the buffer that the connections may take as G
  function int unsigned guar_pool();
    return rxbuf_bytes - 128 * conns;
  endfunction

  // Even share of G for count connections, a multiple of 64
  function int unsigned fair_share(int unsigned count, int unsigned limit = 65536);
    int unsigned share = (guar_pool() / count) & ~32'd63;
    return (share > limit) ? limit : share;
  endfunction

  task enable(int unsigned conn, ero_conn_mode mode);
    ero_mode_words words = new();
    bit refused;
    int unsigned reason;

    modes[conn] = mode.copy();
    model.enable(conn, mode);
    intake.enable(conn);
    credit.enable(conn, mode.guar, mode.cap);
    awaiting_guar.delete(conn);
    words.from_mode(mode);
    firmware.commit(conn, words, refused, reason);
    if (refused)
      fail($sformatf(
           "enable of connection %0d refused, reason %0d (G %0d, K %0d, given %0d)",
           conn,
           reason,
           mode.guar,
           mode.cap,
           guar_given
           ));
    else begin
      credit.enable_committed(conn, firmware.command_written);
      guar_given += mode.guar;
      if (lent_bound(conn) <= 64'(guar_pool() - guar_given))
        awaiting_guar[conn] = lite.write_cycle[REG_MODE_CMD];
    end
  endtask

  task set_pool_cap(int unsigned value);
    firmware.write(REG_POOL_CAP, 32'(value));
    intake.pool_cap = value;
  endtask

  // STIMULUS: HOST MEMORY
  // Each command gets a range of its own, so no two commands share an address
  function longint unsigned host_alloc(int unsigned bytes);
    longint unsigned address = host_next + 64'(rng.chance(50) ? 0 : rng.range(1, 63));
    host_next = (address + 64'(bytes) + 64'd4095 + 64'(rng.range(0, 3) * 4096)) & ~64'd4095;
    return address;
  endfunction

  // Random cut of length into count pieces of at least one byte
  function void cut(int unsigned length, int unsigned count, ref int unsigned pieces[$]);
    int unsigned points[$];
    int unsigned previous = 0;
    pieces.delete();
    if (count > length) count = length;
    if (count <= 1) begin
      pieces.push_back(length);
      return;
    end
    while (points.size() < count - 1) begin
      int unsigned point = rng.chance(
          50
      ) ? 32'(rng.range(
          1, length - 1
      )) : 32'(rng.range(
          1, (length - 1) / 64
      ) * 64);
      bit seen = 1'b0;
      if (point == 0 || point >= length) continue;
      foreach (points[i]) if (points[i] == point) seen = 1'b1;
      if (!seen) points.push_back(point);
    end
    points.sort();
    foreach (points[i]) begin
      pieces.push_back(points[i] - previous);
      previous = points[i];
    end
    pieces.push_back(length - previous);
  endfunction

  // Inline extents and a list in host memory for one context
  function void add_extents(ero_work_request request, int unsigned length,
                            int unsigned inline_count, int unsigned list_count);
    int unsigned pieces[$];
    cut(length, inline_count + list_count, pieces);
    foreach (pieces[i]) begin
      longint unsigned address = host_alloc(pieces[i]);
      if (i < inline_count) request.add_inline_extent(address, pieces[i]);
      else request.add_list_extent(address, pieces[i]);
    end
    if (request.list_extents.size() != 0) begin
      request.list_addr = list_next;
      list_next += 64'((request.list_extents.size() * EXTENT_BYTES + 63) / 64 * 64 + 64);
      request.place_list(memory);
    end
  endfunction

  // STIMULUS: TAGS
  // Index below CONTEXTS in the low bits and a random generation above
  function int take_tag();
    int unsigned free  [$];
    int unsigned index;
    for (int unsigned i = 0; i < contexts; i++)
    if (!index_busy.exists(i) || !index_busy[i]) free.push_back(i);
    if (free.size() == 0) return -1;
    index = free[rng.range(0, free.size()-1)];
    index_busy[index] = 1'b1;
    return int'({4'(rng.range(0, 15)), 12'(index)});
  endfunction

  function void release_tags();
    index_busy.delete();
  endfunction

  function int unsigned free_tags();
    int unsigned count = 0;
    for (int unsigned i = 0; i < contexts; i++)
    if (!index_busy.exists(i) || !index_busy[i]) count++;
    return count;
  endfunction

  // STIMULUS: PDUS
  function ero_pdu new_pdu(int unsigned conn, byte unsigned pdu_type);
    ero_pdu pdu = new(pdu_type);
    pdu.header_digest = modes[conn].hdgst;
    pdu.data_digest = modes[conn].ddgst;
    pdu.alignment = modes[conn].rx_alignment();
    return pdu;
  endfunction

  // Data PDUs of one transfer; the digest of the last one is wrong when asked
  function void data_pdus(int unsigned conn, byte unsigned pdu_type, bit [15:0] cccid,
                          bit [15:0] ttag, int unsigned offset, int unsigned length,
                          int unsigned pdu_bytes, bit success, bit corrupt_last,
                          ref byte unsigned bytes[$]);
    int unsigned done = 0;
    while (done < length) begin
      ero_pdu pdu = new_pdu(conn, pdu_type);
      int unsigned count = (length - done > pdu_bytes) ? pdu_bytes : length - done;
      bit last = done + count == length;
      pdu.cccid = cccid;
      pdu.ttag = ttag;
      pdu.offset = offset + done;
      pdu.last_pdu = last;
      pdu.success = last && success;
      pdu.corrupt_data_digest = last && corrupt_last;
      rng.fill(pdu.data, count);
      pdu.encode(bytes);
      done += count;
    end
  endfunction

  function void capsule_resp(int unsigned conn, bit [15:0] cid, ref byte unsigned bytes[$]);
    ero_pdu pdu = new_pdu(conn, PDU_CAPSULE_RESP);
    foreach (pdu.cqe[i]) pdu.cqe[i] = rng.next_byte();
    pdu.set_command_id(cid);
    pdu.encode(bytes);
  endfunction

  function void capsule_cmd(int unsigned conn, bit [15:0] cid, int unsigned data_bytes, bit corrupt,
                            ref byte unsigned bytes[$]);
    ero_pdu pdu = new_pdu(conn, PDU_CAPSULE_CMD);
    foreach (pdu.sqe[i]) pdu.sqe[i] = rng.next_byte();
    pdu.sqe[0] = NVME_OPC_WRITE;
    pdu.set_command_id(cid);
    rng.fill(pdu.data, data_bytes);
    pdu.corrupt_data_digest = corrupt;
    pdu.encode(bytes);
  endfunction

  function void r2t_pdu(int unsigned conn, bit [15:0] cid, bit [15:0] ttag, int unsigned offset,
                        int unsigned length, ref byte unsigned bytes[$]);
    ero_pdu pdu = new_pdu(conn, PDU_R2T);
    pdu.cccid  = cid;
    pdu.ttag   = ttag;
    pdu.offset = offset;
    pdu.length = length;
    pdu.encode(bytes);
  endfunction

  // Connection setup, termination or an unknown type, all for the exception queue
  function void raw_pdu(int unsigned conn, byte unsigned pdu_type, ref byte unsigned bytes[$]);
    ero_pdu pdu = new(pdu_type);
    case (pdu_type)
      PDU_IC_REQ, PDU_IC_RESP: begin
        pdu.pfv = 16'd0;
        pdu.pda = 8'(modes[conn].rx_pda);
        pdu.digest_options = 8'h03;
        pdu.max_value = rng.next32();
      end
      PDU_H2C_TERM_REQ, PDU_C2H_TERM_REQ: begin
        pdu.fes = 16'(rng.range(1, 6));
        pdu.fei = rng.next32();
        rng.fill(pdu.data, 32'(rng.range(0, 152)));
      end
      default: begin
        rng.fill(pdu.raw_header, 32'(rng.range(0, 56)));
        rng.fill(pdu.data, 32'(rng.range(0, 300)));
      end
    endcase
    pdu.encode(bytes);
  endfunction

  // STIMULUS: WORK REQUESTS
  function ero_work_request new_request(wr_op_e op, int unsigned conn);
    ero_work_request request = new(op);
    request.conn = conn;
    request.cookie = {rng.next32(), rng.next32()};
    request.pay_addr = {rng.next32(), rng.next32()};
    foreach (request.sqe[i]) request.sqe[i] = rng.next_byte();
    foreach (request.cqe[i]) request.cqe[i] = rng.next_byte();
    return request;
  endfunction

  function ero_env_request send(ero_work_request request, int unsigned follow_conn = 0);
    ero_env_request item = new();
    ero_beat beats[$];
    item.request = request;
    item.follow_conn = follow_conn;
    request.to_beats(beats);
    foreach (beats[i]) wr_source.push(beats[i]);
    wr_queue.push_back(item);
    requests_sent++;
    return item;
  endfunction

  // A read in the initiator role: the command with its context, then the data
  // and, without SUCCESS, the response, which the TCP engine may send once the
  // request has been accepted.
  function ero_env_request read_command(
      int unsigned conn, int unsigned length, int unsigned pdu_bytes, int unsigned inline_count,
      int unsigned list_count, bit success, bit corrupt_last, int tag = -1);
    ero_work_request request = new_request(WR_CAPSULE_CMD, conn);
    ero_env_request  item;
    if (tag < 0) tag = take_tag();
    if (tag < 0) begin
      fail("no free context for a read");
      return null;
    end
    request.context_setup = 1'b1;
    request.cccid = 16'(tag);
    request.data_len = length;
    request.sqe[0] = NVME_OPC_READ;
    {request.sqe[3], request.sqe[2]} = 16'(tag);
    add_extents(request, length, inline_count, list_count);
    item = send(request, conn);
    data_pdus(conn, PDU_C2H_DATA, 16'(tag), 16'h0, 0, length, pdu_bytes, success, corrupt_last,
              item.follow);
    if (!success) capsule_resp(conn, 16'(tag), item.follow);
    return item;
  endfunction

  // An R2T in the target role: the context, then the host's H2CData
  function ero_env_request r2t_command(int unsigned conn, bit [15:0] cccid, int unsigned offset,
                                       int unsigned length, int unsigned pdu_bytes,
                                       int unsigned inline_count, int unsigned list_count,
                                       bit corrupt_last, int tag = -1);
    ero_work_request request = new_request(WR_R2T, conn);
    ero_env_request  item;
    if (tag < 0) tag = take_tag();
    if (tag < 0) begin
      fail("no free context for an R2T");
      return null;
    end
    request.cccid = cccid;
    request.ttag = 16'(tag);
    request.data_off = offset;
    request.data_len = length;
    add_extents(request, length, inline_count, list_count);
    item = send(request, conn);
    data_pdus(conn, PDU_H2C_DATA, cccid, 16'(tag), offset, length,
              pdu_bytes > modes[conn].maxh2c ? modes[conn].maxh2c : pdu_bytes, 1'b0, corrupt_last,
              item.follow);
    return item;
  endfunction

  // A request that needs no context, for flooding the pool
  function ero_env_request plain_request(int unsigned conn, bit restart = 1'b0);
    ero_work_request request = new_request(WR_CAPSULE_RESP, conn);
    request.restart = restart;
    return send(request);
  endfunction

  function void stream(int unsigned conn, const ref byte unsigned bytes[$]);
    tcp.add_bytes(conn, bytes);
  endfunction

  // Stream offset up to which the connection's bytes are queued
  function longint unsigned queued(int unsigned conn);
    if (!arrived.exists(conn)) arrived[conn] = 0;
    return arrived[conn] + 64'(in_flight[conn].size()) + 64'(tcp.connection(conn).pending.size());
  endfunction

  function longint unsigned arrived_bytes(int unsigned conn);
    return arrived.exists(conn) ? arrived[conn] : 0;
  endfunction

  // WAITING
  function bit live(int unsigned conn);
    return !model.connection(conn).faulted;
  endfunction

  function string pending_summary();
    string text = "";
    if (wr_queue.size() != 0)
      text = {text, $sformatf(" %0d requests not accepted;", wr_queue.size())};
    if (!rx_source.idle()) text = {text, " rx beats queued;"};
    foreach (tcp.connections[conn]) begin
      ero_rx_connection state = tcp.connections[conn];
      if (!live(conn)) continue;
      if (state.pending.size() != 0)
        text = {
          text,
          $sformatf(
              " conn %0d has %0d bytes to send with %0d credit;",
              conn,
              state.pending.size(),
              state.credit
          )
        };
      if (state.close_requested && !state.closed)
        text = {text, $sformatf(" conn %0d close not sent;", conn)};
    end
    foreach (model.connections[conn]) begin
      ero_rx_connection_model state = model.connections[conn];
      if (state.faulted) continue;
      if (state.records.size() != 0)
        text = {
          text,
          $sformatf(
              " conn %0d awaits %0d records (%s);",
              conn,
              state.records.size(),
              state.records[0].describe()
          )
        };
      if (state.completions.size() != 0)
        text = {
          text,
          $sformatf(
              " conn %0d awaits %0d completions (%s key %h);",
              conn,
              state.completions.size(),
              state.completions[0].describe(),
              state.completions[0].key
          )
        };
      if (state.raw_records.size() != 0)
        text = {
          text,
          $sformatf(" conn %0d awaits %0d exception queue entries;", conn, state.raw_records.size())
        };
    end
    foreach (model.errors[i])
    if (log_due(i))
      text = {
        text,
        $sformatf(
            " log entry %s of conn %0d not read;", model.errors[i].code.name(), model.errors[i].conn
        )
      };
    foreach (model.faults[i])
    if (!model.faults[i].reported)
      text = {text, $sformatf(" fault %s not logged;", model.faults[i].describe())};
    if (intake.owed() != 0) text = {text, $sformatf(" %0d notices owed;", intake.owed())};
    if (tx != null) text = {text, tx.pending_summary()};
    if (!memory_port.idle())
      text = {
        text,
        $sformatf(
            " %0d writes and %0d reads open;",
            memory_port.outstanding_writes(),
            memory_port.outstanding_reads()
        )
      };
    if (cap_sink.received.size() != 0 || cap_assembler.open.size() != 0)
      text = {text, " cap record open;"};
    return text;
  endfunction

  function bit settled();
    if (wr_queue.size() != 0 || !rx_source.idle() || !memory_port.idle()) return 1'b0;
    if (cap_sink.received.size() != 0 || cap_assembler.open.size() != 0 || intake.owed() != 0)
      return 1'b0;
    foreach (tcp.connections[conn])
    if (live(
            conn
        ) && (tcp.connections[conn].pending.size() != 0 ||
              (tcp.connections[conn].close_requested && !tcp.connections[conn].closed)))
      return 1'b0;
    foreach (model.connections[conn]) begin
      ero_rx_connection_model state = model.connections[conn];
      if (!state.faulted && (state.records.size() != 0 || state.completions.size() != 0
          || state.raw_records.size() != 0))
        return 1'b0;
    end
    foreach (model.errors[i]) if (log_due(i)) return 1'b0;
    foreach (model.faults[i]) if (!model.faults[i].reported) return 1'b0;
    return 1'b1;
  endfunction

  // Waits until everything expected has arrived and the ports stayed quiet;
  // a wait that runs out is a failure.
  task wait_settled(longint unsigned limit, int unsigned quiet = 300);
    longint unsigned waited = 0;
    int unsigned calm = 0;
    while (calm < quiet) begin
      @(posedge rx_vif.clk);
      calm = settled() ? calm + 1 : 0;
      waited++;
      if (waited == limit) begin
        fail($sformatf("not settled after %0d cycles:%s", limit, pending_summary()));
        return;
      end
    end
  endtask

  task wait_cycles(int unsigned count);
    repeat (count) @(posedge rx_vif.clk);
  endtask

  // END OF TEST
  task final_checks();
    bit [31:0] overflow;
    bit [31:0] status;

    polling = 1'b0;
    poll_once();
    board.final_check();
    intake.final_check();
    if (settled()) begin
      foreach (credit.connections[conn]) if (live(conn)) credit.check_quiet(conn);
      board.final_accounting();
    end else
      fail($sformatf(
           "byte accounting and idle credit not checked, the run did not settle:%s",
           pending_summary()
           ));

    // A fault may drop what its connection had not yet delivered
    foreach (model.errors[i])
      if (log_due(i))
        fail($sformatf(
             "error log never showed %s of connection %0d",
             model.errors[i].code.name(),
             model.errors[i].conn
             ));
    foreach (model.faults[i])
      if (!model.faults[i].reported)
        fail($sformatf("error log never showed fault %s", model.faults[i].describe()));
    foreach (model.connections[conn])
      if (live(conn) && model.connections[conn].raw_records.size() != 0)
        fail($sformatf(
             "connection %0d: %0d exception queue entries never arrived",
             conn,
             model.connections[conn].raw_records.size()
             ));
    firmware.read(REG_ERR_OVERFLOW, overflow);
    if (overflow != 0) fail($sformatf("ERR_OVERFLOW is %0d", overflow));
    firmware.read(REG_EXQ_STATUS, status);
    if (status[31])
      fail($sformatf("exception queue holds an entry at the end (EXQ_STATUS %h)", status));
    if (tx != null) tx.final_check();
    else if (tx_sink.beats_received != 0)
      fail($sformatf("%0d beats on tx, which must stay idle", tx_sink.beats_received));
    board.latency_verdict();
  endtask

  function int unsigned total_errors();
    return errors + carried_errors + board.errors + cap_assembler.errors + memory_port.errors
        + intake.errors + credit.errors + firmware.errors + ((tx != null) ? tx.total_errors() : 0);
  endfunction

  function string figures();
    return $sformatf(
        {
          "%0d cycles, %0d rx bytes, %0d cap records, %0d placed bytes in %0d writes, ",
          "%0d raw entries, %0d log entries, %0d notices, %0d grants, %s, seed %0d, CONNS %0d"
        },
        cycle - start_cycle,
        rx_bytes,
        cap_records,
        board.checked_bytes,
        memory_port.writes_done,
        raw_records_read,
        log_entries_read,
        intake.notices_seen,
        grants,
        board.latency_summary(),
        seed,
        conns
    );
  endfunction
endclass
