// RECEIVE SCOREBOARD
class ero_scoreboard;
  ero_rx_model model;
  ero_host_memory memory;  // when set, the final check reads placement back from it
  ero_credit_checker credit;  // grants and arrivals, for burst ends at the last granted byte
  int unsigned errors;
  longint unsigned checked_records;
  longint unsigned checked_bytes;
  int unsigned max_latency;
  int unsigned max_latency_after_data;  // of completions held for their own writes
  longint unsigned latency_samples;
  bit check_latency;  // only where cap is always ready
  int unsigned latency_limit = 24;
  longint unsigned latency_checked;  // samples taken while check_latency was set
  longint unsigned latency_misses;
  int unsigned worst_miss;
  string worst_miss_text;
  bit strict_burst_ends = 1'b1;

  bit report_errors = 1'b1;  // off for tests that expect a mismatch

  local int unsigned written_by[longint unsigned];  // command whose bytes reached the address
  local int unsigned id_conn[int unsigned];  // connection that owns an AXI ID
  local int unsigned id_open[int unsigned];  // its writes without a response
  local int unsigned conn_open[int unsigned];  // writes without a response, by connection
  local longint unsigned placed_seen[int unsigned];  // bytes written once, by connection
  local longint unsigned record_seen[int unsigned];  // wire bytes in matched records
  int last_completion = -1;  // command of the last completion taken
  int unsigned write_cap = 4;  // WR_CAP
  int unsigned fence_record_limit = 64;  // cycles a record may trail a fence's mark

  function new(ero_rx_model model);
    this.model = model;
  endfunction

  local function void fail(string text);
    errors++;
    if (report_errors) $error("scoreboard: %s", text);
  endfunction

  // CAP RECORDS
  function void cap_record(ero_cap_record actual);
    ero_rx_connection_model state = model.connection(actual.conn);
    ero_cap_record expected;
    string difference;

    checked_records++;
    last_completion = -1;
    fence_record(state, actual);

    // Completions are matched by command, everything else by order
    foreach (state.completions[i])
    if (state.completions[i].rtype == actual.rtype && (actual.rtype != CAP_CQE || cqe_tag(
            actual
        ) == state.completions[i].key) && (actual.rtype == CAP_CQE || get_tag(
            actual
        ) == state.completions[i].key)) begin
      expected = state.completions[i];
      state.completions.delete(i);
      break;
    end
    if (expected != null) begin
      ero_command command = model.commands[expected.command];
      bit cut = state.faulted && command.written_bytes < command.mandatory_bytes;
      // After a fault a completion may still leave, but only as failed if its data was cut
      if (cut) expected.status[CS_FAILED] = 1'b1;
      difference = expected.diff(actual);
      if (difference != "") fail($sformatf("conn %0d completion: %s", actual.conn, difference));
      if (command.written_bytes != command.mandatory_bytes && !cut)
        fail($sformatf(
             "conn %0d %s for tag %h with %0d of %0d bytes written",
             actual.conn,
             actual.rtype.name(),
             expected.key,
             command.written_bytes,
             command.mandatory_bytes
             ));
      if (command.open_writes != 0)
        fail($sformatf(
             "conn %0d %s for tag %h before %0d write responses",
             actual.conn,
             actual.rtype.name(),
             expected.key,
             command.open_writes
             ));
      command.completion_seen = 1'b1;
      command.completion_cycle = actual.first_cycle;
      last_completion = int'(command.id);
      if (actual.rtype == CAP_CQE) count_record(actual.conn, CQE_BYTES);
      latency(actual, expected.due, command.last_write_response);
      return;
    end

    if (state.records.size() == 0) begin
      fail($sformatf("unexpected %s", actual.describe()));
      return;
    end
    expected   = state.records.pop_front();
    difference = expected.diff(actual);
    if (difference != "") fail($sformatf("conn %0d record: %s", actual.conn, difference));
    count_record(actual.conn, actual.bytes.size());
    latency(actual, expected.due, 0);
  endfunction

  // A fenced connection passes records to cap only in the first cycles of its fence, and none
  // after fence-complete. The opening is known only for a FENCE write, at its response.
  local function void fence_record(ero_rx_connection_model state, ero_cap_record actual);
    if (!state.faulted) return;
    if (state.fence_done_cycle != 0 && actual.first_cycle > state.fence_done_cycle)
      fail($sformatf(
           "%s at cycle %0d, after fence-complete was seen at cycle %0d",
           actual.describe(),
           actual.first_cycle,
           state.fence_done_cycle
           ));
    else if (check_latency && state.fence_written
        && actual.first_cycle > state.fence_cycle + 64'(fence_record_limit))
      fail($sformatf(
           "%s at cycle %0d, %0d cycles after the FENCE write's response",
           actual.describe(),
           actual.first_cycle,
           actual.first_cycle - state.fence_cycle
           ));
  endfunction

  // A fresh enable starts the connection's byte accounting again
  function void restart(int unsigned conn);
    placed_seen.delete(conn);
    record_seen.delete(conn);
  endfunction

  // Writes of a connection without a response
  function int unsigned writes_open(int unsigned conn);
    return conn_open.exists(conn) ? conn_open[conn] : 0;
  endfunction

  local function void count_record(int unsigned conn, int unsigned bytes);
    record_seen[conn] = record_seen.exists(conn) ? record_seen[conn] + 64'(bytes) : 64'(bytes);
  endfunction

  local function bit [15:0] cqe_tag(ero_cap_record record);
    return (record.bytes.size() >= 14) ? {record.bytes[13], record.bytes[12]} : 16'h0;
  endfunction

  local function bit [15:0] get_tag(ero_cap_record record);
    return (record.bytes.size() >= 2) ? {record.bytes[1], record.bytes[0]} : 16'h0;
  endfunction

  // Counted from the later of the last byte on rx and the response of the command's last write
  local function void latency(ero_cap_record actual, longint unsigned due,
                              longint unsigned write_response);
    int unsigned cycles;
    longint unsigned ready = (write_response > due) ? write_response : due;
    if (!(actual.rtype inside {CAP_SQE, CAP_CQE, CAP_R2T})) return;
    cycles = (actual.first_cycle > ready) ? 32'(actual.first_cycle - ready) : 0;
    latency_samples++;
    if (cycles > max_latency) max_latency = cycles;
    if (write_response != 0 && cycles > max_latency_after_data) max_latency_after_data = cycles;
    if (!check_latency) return;
    latency_checked++;
    if (cycles <= latency_limit) return;
    latency_misses++;
    if (cycles <= worst_miss) return;
    worst_miss = cycles;
    worst_miss_text = $sformatf(
        "%s at cycle %0d, after its last byte at %0d and its last write response at %0d",
        actual.describe(),
        actual.first_cycle,
        due,
        write_response
    );
  endfunction

  // Late capsules count as one error, reported after every functional check of the test
  function void latency_verdict();
    if (latency_misses == 0) return;
    fail($sformatf(
         "capsule latency max %0d cycles, limit %0d, in %0d of %0d capsules measured, worst %s",
         worst_miss,
         latency_limit,
         latency_misses,
         latency_checked,
         worst_miss_text
         ));
  endfunction

  // The figures of a scoreboard replaced at a reset
  function void carry_latency(ero_scoreboard previous);
    max_latency = previous.max_latency;
    max_latency_after_data = previous.max_latency_after_data;
    latency_samples = previous.latency_samples;
    latency_limit = previous.latency_limit;
    latency_checked = previous.latency_checked;
    latency_misses = previous.latency_misses;
    worst_miss = previous.worst_miss;
    worst_miss_text = previous.worst_miss_text;
  endfunction

  function string latency_summary();
    return $sformatf(
        "capsule latency max %0d cycles, %0d after own data, over %0d capsules, limit %0d %s",
        max_latency,
        max_latency_after_data,
        latency_samples,
        latency_limit,
        check_latency ? "(checked)" : "(not checked, cap backpressured)"
    );
  endfunction

  // HOST WRITES
  function void axi_write(ero_axi_write_record record);
    int conn = -1;
    longint unsigned last_address;
    bit late = 1'b0;
    bit fenced = 1'b0;

    foreach (record.byte_address[i]) begin
      longint unsigned address = record.byte_address[i];
      ero_command command;
      checked_bytes++;
      if (!model.expect_value.exists(address)) begin
        fail($sformatf("%s: byte %h is not placement of any command", record.describe(), address));
        return;
      end
      command = model.commands[model.expect_command[address]];
      if (conn < 0) conn = command.conn;
      else if (conn != command.conn)
        fail($sformatf("%s mixes connections %0d and %0d", record.describe(), conn, command.conn));
      if (record.byte_value[i] != model.expect_value[address])
        fail($sformatf(
             "%s: byte %h is %02h, expected %02h",
             record.describe(),
             address,
             record.byte_value[i],
             model.expect_value[address]
             ));
      if (written_by.exists(address) && written_by[address] == command.id)
        fail($sformatf("%s: byte %h written twice", record.describe(), address));
      else
        placed_seen[command.conn] = placed_seen.exists(
            command.conn
        ) ? placed_seen[command.conn] + 1 : 1;
      written_by[address] = command.id;
      // Bytes taken after the fence opened are discarded, and no write starts after it completed
      if (!fenced && command.fenced && model.expect_stream[address] >= command.fence_limit) begin
        fenced = 1'b1;
        fail($sformatf(
             "%s places byte %h from stream offset %0d of conn %0d, fenced from offset %0d on",
             record.describe(),
             address,
             model.expect_stream[address],
             command.conn,
             command.fence_limit
             ));
      end
      if (!fenced && command.fence_done_cycle != 0 && record.issued > command.fence_done_cycle)
      begin
        fenced = 1'b1;
        fail($sformatf(
             "%s of conn %0d issued at cycle %0d, after fence-complete was seen at cycle %0d",
             record.describe(),
             command.conn,
             record.issued,
             command.fence_done_cycle
             ));
      end
      // Nothing is written through a context once its completion has left
      if (!late && command.completion_seen && record.issued > command.completion_cycle) begin
        late = 1'b1;
        fail($sformatf(
             "%s issued at cycle %0d, after the completion of tag %h left cap at cycle %0d",
             record.describe(),
             record.issued,
             command.tag,
             command.completion_cycle
             ));
      end
      if (!model.expect_optional[address] || model.expect_fenced.exists(address))
        command.written_bytes++;
      if (i == 0) command.open_writes++;
      record.command = command.id;
    end
    if (conn < 0) return;

    // Burst ends, IDs and write caps
    last_address = record.byte_address[record.byte_address.size()-1];
    if (strict_burst_ends && !burst_end_allowed(conn, last_address))
      fail($sformatf(
           {
             "%s of conn %0d ends at %h (stream offset %0d), inside a 64-byte block, not at a data or extent ",
             "end, and not at a last granted byte with all granted credit arrived"
           },
           record.describe(),
           conn,
           last_address + 1,
           model.expect_stream[last_address] + 1
           ));
    if (id_open.exists(record.id) && id_open[record.id] != 0 && id_conn[record.id] != conn)
      fail($sformatf(
           "AXI ID %0d used by connection %0d while connection %0d has writes open",
           record.id,
           conn,
           id_conn[record.id]
           ));
    id_conn[record.id] = conn;
    id_open[record.id] = id_open.exists(record.id) ? id_open[record.id] + 1 : 1;
    conn_open[conn] = conn_open.exists(conn) ? conn_open[conn] + 1 : 1;
    record.conn = conn;
    if (conn_open[conn] > write_cap)
      fail($sformatf(
           "connection %0d has %0d writes open, over WR_CAP %0d", conn, conn_open[conn], write_cap
           ));
    foreach (id_conn[id])
    if (id != record.id && id_open[id] != 0 && id_conn[id] == conn)
      fail($sformatf("connection %0d writes on IDs %0d and %0d at once", conn, id, record.id));
  endfunction

  // A 64-byte boundary, a data or extent end, or the connection's last granted byte at a moment
  // when all of its granted credit had arrived
  local function bit burst_end_allowed(int unsigned conn, longint unsigned last_address);
    if ((last_address + 1) % 64 == 0 || model.burst_end_allowed.exists(last_address + 1))
      return 1'b1;
    return credit != null && credit.drained(conn, model.expect_stream[last_address] + 1);
  endfunction

  // A write error fails its command, so its completion reports it
  function void axi_response(ero_axi_write_record record);
    ero_command command;
    if (record.conn < 0) return;
    id_open[record.id]--;
    conn_open[record.conn]--;
    if (record.command < 0) return;
    command = model.commands[record.command];
    command.open_writes--;
    command.last_write_response = record.response_cycle;
    if (record.resp != 2'b00) model.write_failed(command);
  endfunction

  // ERROR LOG AND EXCEPTION QUEUE
  // Faults are matched by connection and the codes their checks allow, other
  // errors by connection, code and tag.
  function void error_entry(ero_error_entry actual, bit fatal);
    if (fatal) begin
      foreach (model.faults[i])
      if (model.faults[i].conn == actual.conn && !model.faults[i].reported) begin
        if (!model.faults[i].allows(actual.code))
          fail($sformatf(
               "fault of conn %0d reported as %s, expected %s",
               actual.conn,
               actual.code.name(),
               model.faults[i].describe()
               ));
        model.faults[i].reported = 1'b1;
        return;
      end
      fail($sformatf("unexpected fault of conn %0d: %s", actual.conn, actual.code.name()));
      return;
    end
    foreach (model.errors[i])
    if (model.errors[i].conn == actual.conn && model.errors[i].code == actual.code
          && model.errors[i].tag == actual.tag && !model.errors[i].reported) begin
      model.errors[i].reported = 1'b1;
      return;
    end
    fail($sformatf(
         "unexpected error of conn %0d: %s tag %h", actual.conn, actual.code.name(), actual.tag));
  endfunction

  function void raw_record(ero_cap_record actual);
    ero_rx_connection_model state = model.connection(actual.conn);
    ero_cap_record expected;
    string difference;
    if (state.raw_records.size() == 0) begin
      fail($sformatf(
           "unexpected raw record of conn %0d, %0d bytes", actual.conn, actual.bytes.size()));
      return;
    end
    expected = state.raw_records.pop_front();
    expected.rtype = actual.rtype;
    difference = expected.diff(actual);
    if (difference != "") fail($sformatf("conn %0d raw record: %s", actual.conn, difference));
    if (actual.bytes.size() >= 4) count_record(actual.conn, actual.bytes.size() - 4);
  endfunction

  // Every byte accepted on rx of a connection that never faulted is a header, digest or pad
  // byte, a record byte or a placed byte, exactly once, and the design delivered the records
  // and placed bytes the model counts
  function void final_accounting();
    foreach (model.connections[conn]) begin
      ero_rx_connection_model state = model.connections[conn];
      longint unsigned received;
      longint unsigned taken;
      longint unsigned records = record_seen.exists(conn) ? record_seen[conn] : 0;
      longint unsigned placed = placed_seen.exists(conn) ? placed_seen[conn] : 0;
      if (state.faulted || credit == null || !credit.connections.exists(conn)) continue;
      received = credit.connections[conn].received;
      taken = state.overhead_bytes + state.record_bytes + state.placed_bytes + state.dropped_bytes;
      if (taken != state.consumed || received != state.consumed + 64'(state.pending.size())
          + state.discarded)
        fail($sformatf(
             {
               "conn %0d: %0d bytes received, %0d taken as PDUs (%0d header, digest and pad, ",
               "%0d record, %0d placed, %0d dropped), %0d in a partial PDU, %0d discarded"
             },
             conn,
             received,
             state.consumed,
             state.overhead_bytes,
             state.record_bytes,
             state.placed_bytes,
             state.dropped_bytes,
             state.pending.size(),
             state.discarded
             ));
      if (records != state.record_bytes)
        fail($sformatf(
             "conn %0d: records on cap and in the exception queue carry %0d wire bytes, expected %0d",
             conn,
             records,
             state.record_bytes
             ));
      if (placed > state.placed_bytes)
        fail($sformatf(
             "conn %0d: %0d bytes placed, more than the %0d data bytes it received",
             conn,
             placed,
             state.placed_bytes
             ));
    end
  endfunction

  // Every error and fault the model predicts has been reported
  function void final_errors();
    foreach (model.faults[i])
    if (!model.faults[i].reported)
      fail($sformatf("fault not reported: %s", model.faults[i].describe()));
    foreach (model.errors[i])
    if (!model.errors[i].reported)
      fail($sformatf(
           "error not reported: conn %0d %s tag %h",
           model.errors[i].conn,
           model.errors[i].code.name(),
           model.errors[i].tag
           ));
    foreach (model.connections[conn])
    if (model.connections[conn].raw_records.size() != 0)
      fail($sformatf(
           "conn %0d: %0d raw records not in the exception queue",
           conn,
           model.connections[conn].raw_records.size()
           ));
  endfunction

  // END OF TEST
  // Everything expected has arrived, except what a fence may drop
  function void final_check();
    foreach (model.connections[conn]) begin
      ero_rx_connection_model state = model.connections[conn];
      if (state.faulted) continue;
      if (state.records.size() != 0)
        fail($sformatf(
             "conn %0d: %0d records missing, first %s",
             conn,
             state.records.size(),
             state.records[0].describe()
             ));
      if (state.completions.size() != 0)
        fail($sformatf(
             "conn %0d: %0d completions missing, first %s",
             conn,
             state.completions.size(),
             state.completions[0].describe()
             ));
      if (state.pending.size() != 0 && state.closed)
        fail($sformatf("conn %0d closed with %0d bytes of a partial PDU", conn, state.pending.size()
             ));
    end
    foreach (model.commands[i]) begin
      ero_command command = model.commands[i];
      if (command.fenced || model.connection(command.conn).faulted) continue;
      if (command.written_bytes != command.mandatory_bytes)
        fail($sformatf(
             "command %0d (conn %0d tag %h): %0d of %0d bytes written",
             i,
             command.conn,
             command.tag,
             command.written_bytes,
             command.mandatory_bytes
             ));
    end

    // Placement read back from memory
    if (memory == null) return;
    foreach (model.expect_value[address]) begin
      if (model.expect_optional[address]) continue;
      if (!memory.written(
              address
          ) || memory.read_byte(
              address
          ) != model.expect_value[address]) begin
        fail($sformatf(
             "host memory at %h holds %02h, expected %02h",
             address,
             memory.read_byte(
                 address
             ),
             model.expect_value[address]
             ));
        break;
      end
    end
  endfunction
endclass
