// CONNECTION MODES
class ero_conn_mode;
  bit enable;
  role_e role = ROLE_INITIATOR;
  bit hdgst;
  bit ddgst;
  bit [4:0] rx_pda;
  bit [4:0] tx_pda;
  int unsigned maxh2c = 131072;
  int unsigned icd_size = 8192;
  int unsigned mss = 1448;
  int unsigned weight = 1;
  int unsigned guar = 8192;  // G
  int unsigned cap = 0;  // K

  function int unsigned rx_alignment();
    return (32'(rx_pda) + 1) * 4;
  endfunction

  function int unsigned tx_alignment();
    return (32'(tx_pda) + 1) * 4;
  endfunction

  function mode_t pack();
    mode_t value = '0;
    value.enable = enable;
    value.role = role;
    value.hdgst = hdgst;
    value.ddgst = ddgst;
    value.rx_pda = rx_pda;
    value.tx_pda = tx_pda;
    value.maxh2c = 24'(maxh2c);
    value.icd_size = 16'(icd_size);
    value.mss = 16'(mss);
    value.weight = 4'(weight);
    value.guar = CREDIT_W'(guar);
    value.cap = CREDIT_W'(cap);
    return value;
  endfunction

  function ero_conn_mode copy();
    ero_conn_mode other = new();
    other.enable = enable;
    other.role = role;
    other.hdgst = hdgst;
    other.ddgst = ddgst;
    other.rx_pda = rx_pda;
    other.tx_pda = tx_pda;
    other.maxh2c = maxh2c;
    other.icd_size = icd_size;
    other.mss = mss;
    other.weight = weight;
    other.guar = guar;
    other.cap = cap;
    return other;
  endfunction
endclass

// CONTEXTS AND COMMANDS
class ero_context;
  bit valid;
  int unsigned conn;
  bit [GEN_W-1:0] gen;
  bit [TAG_W-1:0] tag;
  bit [TAG_W-1:0] cccid;
  bit target;  // set up by an R2T
  longint unsigned base_off;
  longint unsigned length;
  ero_extent extents[$];
  longint unsigned expected_offset;
  longint unsigned placed;
  bit placed_any;
  bit failed;
  bit closed_by_response;  // a CapsuleResp closed it, and may still be on its way to cap
  bit swept;  // invalidated by its owner's fence
  int command = -1;

  // Host address of a data offset and the bytes left in its extent
  function bit locate(longint unsigned offset, output longint unsigned address,
                      output longint unsigned room);
    longint unsigned position = offset - base_off;
    address = 0;
    room = 0;
    foreach (extents[i]) begin
      if (position < 64'(extents[i].length)) begin
        address = extents[i].address + position;
        room = 64'(extents[i].length) - position;
        return 1'b1;
      end
      position -= 64'(extents[i].length);
    end
    return 1'b0;
  endfunction
endclass

// What the engine owes for one command with a context
class ero_command;
  int unsigned id;
  int unsigned conn;
  bit [TAG_W-1:0] tag;
  bit target;
  longint unsigned mandatory_bytes;  // placed bytes that must reach memory
  longint unsigned written_bytes;  // of those, seen on AXI
  bit failed;
  bit completion_expected;
  bit completion_seen;
  int unsigned open_writes;
  longint unsigned last_write_response;  // cycle
  longint unsigned completion_cycle;  // first beat of the completion on cap
  longint unsigned list_addr;  // extent list in host memory
  longint unsigned list_bytes;
  bit fenced;  // its connection was fenced while the command was open
  longint unsigned fence_limit;  // stream offset of the first byte the fence discards
  longint unsigned fence_done_cycle;  // fence-complete seen, 0 before
endclass

// FAULTS AND ERRORS
class ero_fault;
  int unsigned conn;
  bit [31:0] codes;  // one bit per err_code_e value that the checks allow
  bit [TAG_W-1:0] tag;
  longint unsigned stream_offset;  // of the PDU that faulted
  bit reported;

  function bit allows(err_code_e code);
    return codes[code];
  endfunction

  function string describe();
    string text = "";
    for (int i = 0; i < 32; i++)
    if (codes[i]) begin
      err_code_e code = err_code_e'(i);
      text = {text, " ", code.name()};
    end
    return $sformatf("conn=%0d codes:%s", conn, text);
  endfunction
endclass

class ero_error_entry;
  int unsigned conn;
  err_code_e code;
  bit [TAG_W-1:0] tag;
  bit reported;
endclass

// RECEIVE REFERENCE MODEL
class ero_rx_connection_model;
  byte unsigned pending[$];  // bytes not yet parsed
  longint unsigned consumed;  // stream offset of pending[0]
  bit faulted;  // fenced by a fault or by firmware
  bit closed;
  ero_cap_record records[$];  // in order
  ero_cap_record completions[$];  // matched by command
  ero_cap_record raw_records[$];  // exception queue, in order
  longint unsigned header_digest_errors;
  longint unsigned data_digest_errors;
  longint unsigned pdus;
  longint unsigned discarded;  // bytes after a fault
  bit fence_written;  // the fence came from a FENCE write
  longint unsigned fence_cycle;  // cycle of the FENCE write's response
  longint unsigned fence_done_cycle;  // fence-complete seen, 0 before

  // Every byte taken, by what became of it
  longint unsigned overhead_bytes;  // headers, digests and pad, dropped
  longint unsigned record_bytes;  // in a record on cap or in the exception queue
  longint unsigned placed_bytes;  // data placed through a context
  longint unsigned dropped_bytes;  // data of a PDU that places nothing
endclass

// Takes each connection's bytes as rx accepts them, with the modes and contexts
// in force, so a context set up after a PDU began is not seen by that PDU.
class ero_rx_model;
  ero_conn_mode modes[int unsigned];
  ero_rx_connection_model connections[int unsigned];
  ero_context contexts[int unsigned];
  ero_command commands[$];
  ero_fault faults[$];
  ero_error_entry errors[$];

  // Placement expected in host memory
  byte unsigned expect_value[longint unsigned];
  bit expect_optional[longint unsigned];
  int unsigned expect_command[longint unsigned];
  bit burst_end_allowed[longint unsigned];  // PDU data and extent ends
  longint unsigned expect_stream[longint unsigned];  // stream offset of the placed byte
  bit expect_fenced[longint unsigned];  // mandatory until its connection was fenced

  bit strict_offset = 1'b1;  // DATAO must equal the next expected offset
  longint unsigned now;  // cycle of the bytes being taken

  function ero_conn_mode mode(int unsigned conn);
    if (!modes.exists(conn)) modes[conn] = new();
    return modes[conn];
  endfunction

  function ero_rx_connection_model connection(int unsigned conn);
    if (!connections.exists(conn)) connections[conn] = new();
    return connections[conn];
  endfunction

  // Enable with fresh state, as firmware does after fence and close
  function void enable(int unsigned conn, ero_conn_mode new_mode);
    ero_rx_connection_model state = new();
    modes[conn] = new_mode.copy();
    modes[conn].enable = 1'b1;
    connections[conn] = state;
  endfunction

  // CONTEXT SETUP
  function void setup_context(ero_work_request request);
    ero_context ctx = new();
    ero_command command = new();
    bit [TAG_W-1:0] tag = (request.op == WR_R2T) ? request.ttag : request.cccid;

    ctx.valid = 1'b1;
    ctx.conn = request.conn;
    ctx.tag = tag;
    ctx.gen = tag[TAG_W-1:CTX_ID_W];
    ctx.cccid = request.cccid;
    ctx.target = request.op == WR_R2T;
    ctx.base_off = ctx.target ? 64'(request.data_off) : 64'd0;
    ctx.length = 64'(request.data_len);
    ctx.expected_offset = ctx.base_off;
    request.extents(ctx.extents);

    command.id = commands.size();
    command.conn = request.conn;
    command.tag = tag;
    command.target = ctx.target;
    command.list_addr = request.list_addr;
    command.list_bytes = 64'(request.list_extents.size() * EXTENT_BYTES);
    commands.push_back(command);
    ctx.command = command.id;
    contexts[32'(tag[CTX_ID_W-1:0])] = ctx;
  endfunction

  // FAULTS
  local function void fault(int unsigned conn, bit [31:0] codes, bit [TAG_W-1:0] tag,
                            longint unsigned pdu_bytes = 0);
    ero_rx_connection_model state = connection(conn);
    ero_fault entry = new();
    entry.conn = conn;
    entry.codes = codes;
    entry.tag = tag;
    entry.stream_offset = state.consumed;
    faults.push_back(entry);
    fence(conn, state.consumed + pdu_bytes);
  endfunction

  // A fatal event seen outside the byte stream, such as a failed read
  function void fault_event(int unsigned conn, err_code_e code, bit [TAG_W-1:0] tag = '0);
    ero_rx_connection_model state = connection(conn);
    bit [31:0] codes = '0;
    codes[code] = 1'b1;
    if (state.faulted) begin
      log_error(conn, code, tag);
      return;
    end
    fault(conn, codes, tag, 64'(state.pending.size()));
  endfunction

  // FENCE written by firmware: bytes from limit on are discarded
  function void fence_written(int unsigned conn, longint unsigned limit, longint unsigned cycle);
    ero_rx_connection_model state = connection(conn);
    if (state.faulted || !mode(conn).enable) return;
    fence(conn, limit);
    state.fence_written = 1'b1;
    state.fence_cycle   = cycle;
  endfunction

  // Fence-complete seen in the fault FIFO
  function void fence_complete(int unsigned conn, longint unsigned cycle);
    ero_rx_connection_model state = connection(conn);
    state.fence_done_cycle = cycle;
    foreach (commands[i])
    if (commands[i].conn == conn && commands[i].fenced && commands[i].fence_done_cycle == 0)
      commands[i].fence_done_cycle = cycle;
  endfunction

  function void disable_connection(int unsigned conn);
    ero_conn_mode value = mode(conn);
    value.enable = 1'b0;
  endfunction

  // A fence drops the connection's later bytes and may drop any record or
  // placement not yet made, so those become optional.
  function void fence(int unsigned conn, longint unsigned limit = '1);
    ero_rx_connection_model state = connection(conn);
    if (state.faulted) return;
    state.faulted = 1'b1;
    state.discarded += 64'(state.pending.size());
    state.pending.delete();
    foreach (commands[i])
    if (commands[i].conn == conn && !commands[i].fenced && commands[i].fence_done_cycle == 0) begin
      commands[i].fenced = 1'b1;
      commands[i].fence_limit = limit;
    end
    foreach (expect_command[address])
    if (commands[expect_command[address]].conn == conn && !expect_optional[address]) begin
      expect_optional[address] = 1'b1;
      expect_fenced[address]   = 1'b1;
    end
    foreach (contexts[index])
    if (contexts[index].valid && contexts[index].conn == conn) begin
      contexts[index].valid = 1'b0;
      contexts[index].swept = 1'b1;
    end
  endfunction

  // A write error fails the command: its completion, if still to come, says so
  function void write_failed(ero_command command);
    ero_rx_connection_model state = connection(command.conn);
    if (!command.failed) log_error(command.conn, ERR_AXI_WRITE, command.tag);
    command.failed = 1'b1;
    command.mandatory_bytes = command.written_bytes;
    foreach (contexts[index])
    if (contexts[index].command == int'(command.id)) contexts[index].failed = 1'b1;
    foreach (state.completions[i])
    if (state.completions[i].command == int'(command.id))
      state.completions[i].status[CS_FAILED] = 1'b1;
    foreach (expect_command[address])
    if (expect_command[address] == command.id) expect_optional[address] = 1'b1;
  endfunction

  local function void log_error(int unsigned conn, err_code_e code, bit [TAG_W-1:0] tag);
    ero_error_entry entry = new();
    entry.conn = conn;
    entry.code = code;
    entry.tag  = tag;
    errors.push_back(entry);
  endfunction

  // BYTES IN
  // Bytes as accepted on rx; cycle stamps the records they complete
  function void receive(int unsigned conn, const ref byte unsigned bytes[$],
                        input longint unsigned cycle = 0);
    ero_rx_connection_model state = connection(conn);
    now = cycle;
    if (state.faulted || !mode(conn).enable) begin
      state.discarded += 64'(bytes.size());
      return;
    end
    foreach (bytes[i]) state.pending.push_back(bytes[i]);
    while (!state.faulted && take_pdu(
        conn, state
    )) begin
    end
  endfunction

  function void close(int unsigned conn);
    ero_rx_connection_model state = connection(conn);
    state.closed = 1'b1;
  endfunction

  // One whole PDU off the front of the stream; 0 when it is not all in
  local function bit take_pdu(int unsigned conn, ero_rx_connection_model state);
    ero_conn_mode modes_now = mode(conn);
    byte unsigned pdu_type;
    byte unsigned flags;
    int unsigned hlen;
    int unsigned pdo;
    longint unsigned plen;
    int unsigned header_digest;
    int unsigned data_digest;
    bit [31:0] codes = '0;
    bit [TAG_W-1:0] tag = '0;
    byte unsigned pdu[$];

    if (state.pending.size() < COMMON_HEADER_BYTES) return 1'b0;
    pdu_type = state.pending[0];
    flags = state.pending[1];
    hlen = 32'(state.pending[2]);
    pdo = 32'(state.pending[3]);
    plen = 64'(get_le32(state.pending, 4));
    header_digest = ((flags & HDGSTF_MASK) != 0) ? DIGEST_BYTES : 0;
    data_digest = ((flags & DDGSTF_MASK) != 0) ? DIGEST_BYTES : 0;

    // Layout checks of ingress, made on the common header alone
    if (hlen < HLEN_CH || hlen > HDR_MAX || plen < 64'(hlen + header_digest)
        || (pdo != 0 && (pdo < hlen + header_digest || 64'(pdo) > plen - 64'(data_digest)))
        || (data_digest != 0 && pdo == 0)) begin
      codes[ERR_FRAMING] = 1'b1;
      fault(conn, codes, tag);
      return 1'b0;
    end
    if (64'(state.pending.size()) < plen) return 1'b0;

    for (longint unsigned i = 0; i < plen; i++) pdu.push_back(state.pending.pop_front());
    take_whole(conn, state, modes_now, pdu);
    state.consumed += plen;
    state.pdus++;
    return 1'b1;
  endfunction

  local function bit raw_type(byte unsigned pdu_type);
    return pdu_type inside {PDU_IC_REQ, PDU_IC_RESP, PDU_H2C_TERM_REQ, PDU_C2H_TERM_REQ}
        || !pdu_known(pdu_type);
  endfunction

  local function void take_whole(int unsigned conn, ero_rx_connection_model state,
                                 ero_conn_mode modes_now, const ref byte unsigned pdu[$]);
    byte unsigned pdu_type = pdu[0];
    byte unsigned flags = pdu[1];
    int unsigned hlen = 32'(pdu[2]);
    int unsigned pdo = 32'(pdu[3]);
    int unsigned plen = pdu.size();
    int unsigned header_digest = ((flags & HDGSTF_MASK) != 0) ? DIGEST_BYTES : 0;
    int unsigned data_digest = ((flags & DDGSTF_MASK) != 0) ? DIGEST_BYTES : 0;
    int unsigned data_start = (pdo != 0) ? pdo : plen;
    int unsigned data_end = (pdo != 0) ? plen - data_digest : plen;
    bit has_data = pdo != 0;
    bit allowed;
    bit data_pdu;
    bit [31:0] codes = '0;
    bit [TAG_W-1:0] tag = '0;
    bit data_digest_bad;

    // Raw types go to the exception queue whole, up to the capture limit
    if (raw_type(pdu_type)) begin
      ero_cap_record record = new();
      record.conn = conn;
      record.due  = now;
      record.bytes.push_back(REC_RAW);
      record.bytes.push_back(pdu_type);
      record.bytes.push_back(flags);
      record.bytes.push_back(8'(hlen));
      for (int unsigned i = 4; i < plen && i < RAW_MAX; i++) record.bytes.push_back(pdu[i]);
      state.raw_records.push_back(record);
      state.record_bytes += 64'(record.bytes.size()) - 64'd4;
      state.overhead_bytes += 64'(plen) - (64'(record.bytes.size()) - 64'd4);
      return;
    end

    // Header checks
    allowed = (modes_now.role == ROLE_INITIATOR)
        ? pdu_type inside {PDU_CAPSULE_RESP, PDU_C2H_DATA, PDU_R2T}
        : pdu_type inside {PDU_CAPSULE_CMD, PDU_H2C_DATA};
    if (!allowed) begin
      codes[ERR_HDR_TYPE] = 1'b1;
      account(state, plen, 0, 0, 0);
      fault(conn, codes, tag, 64'(plen));
      return;
    end
    data_pdu = pdu_type inside {PDU_H2C_DATA, PDU_C2H_DATA};
    if (data_pdu)
      tag = (pdu_type == PDU_C2H_DATA) ? get_le16(pdu, PSH_CCCID) : get_le16(pdu, PSH_TTAG);
    if (pdu_type == PDU_CAPSULE_RESP) tag = {pdu[HLEN_CH+13], pdu[HLEN_CH+12]};
    if (pdu_type == PDU_CAPSULE_CMD) tag = {pdu[HLEN_CH+3], pdu[HLEN_CH+2]};

    if (hlen != pdu_header_length(pdu_type)) codes[ERR_HDR_HLEN] = 1'b1;
    if ((header_digest != 0) != modes_now.hdgst) codes[ERR_HDR_FLAGS] = 1'b1;
    if (has_data && (data_digest != 0) != modes_now.ddgst) codes[ERR_HDR_FLAGS] = 1'b1;
    if ((flags & SUCCESS_MASK) != 0 && !(pdu_type == PDU_C2H_DATA && (flags & LAST_PDU_MASK) != 0))
      codes[ERR_HDR_FLAGS] = 1'b1;
    if ((flags & LAST_PDU_MASK) != 0 && !data_pdu) codes[ERR_HDR_FLAGS] = 1'b1;
    if (header_digest != 0 && hlen <= plen - DIGEST_BYTES && ero_crc32c::compute(
            pdu, 0, hlen
        ) != get_le32(
            pdu, hlen
        )) begin
      codes[ERR_HDGST] = 1'b1;
      state.header_digest_errors++;
    end
    if (pdu_type inside {PDU_CAPSULE_RESP, PDU_R2T} && pdo != 0) codes[ERR_HDR_PDO] = 1'b1;
    if ((data_pdu || has_data) && pdo != round_up(hlen + header_digest, modes_now.rx_alignment()))
      codes[ERR_HDR_PDO] = 1'b1;
    if (!has_data && plen != hlen + header_digest) codes[ERR_HDR_PLEN] = 1'b1;
    if (data_pdu && 64'(plen) != 64'(pdo) + 64'(get_le32(pdu, PSH_DATAL)) + 64'(data_digest))
      codes[ERR_HDR_PLEN] = 1'b1;
    if (pdu_type == PDU_H2C_DATA && get_le32(pdu, PSH_DATAL) > modes_now.maxh2c)
      codes[ERR_HDR_DATAL] = 1'b1;
    if (pdu_type == PDU_CAPSULE_CMD && data_end - data_start > modes_now.icd_size)
      codes[ERR_HDR_ICD] = 1'b1;
    if (codes != 0) begin
      account(state, plen, 0, 0, 0);
      fault(conn, codes, tag, 64'(plen));
      return;
    end

    data_digest_bad = data_digest != 0 &&
        ero_crc32c::compute(pdu, data_start, data_end - data_start) != get_le32(pdu, data_end);
    if (data_digest_bad) state.data_digest_errors++;

    case (pdu_type)
      PDU_CAPSULE_CMD: begin
        ero_cap_record record = new_record(conn, CAP_SQE);
        for (int unsigned i = HLEN_CH; i < HLEN_CH + SQE_BYTES; i++) record.bytes.push_back(pdu[i]);
        for (int unsigned i = data_start; i < data_end; i++) record.bytes.push_back(pdu[i]);
        account(state, plen, record.bytes.size(), 0, 0);
        if (data_digest_bad) begin
          record.status[CS_DIGEST_ERR] = 1'b1;
          log_error(conn, ERR_DDGST, tag);
        end
        state.records.push_back(record);
      end
      PDU_R2T: begin
        ero_cap_record record = new_record(conn, CAP_R2T);
        for (int unsigned i = PSH_CCCID; i < HLEN_R2T; i++) record.bytes.push_back(pdu[i]);
        account(state, plen, record.bytes.size(), 0, 0);
        state.records.push_back(record);
      end
      PDU_CAPSULE_RESP: begin
        account(state, plen, CQE_BYTES, 0, 0);
        take_response(conn, state, pdu, tag);
      end
      default: take_data(conn, state, pdu, tag, data_start, data_end, data_digest_bad);
    endcase
  endfunction

  local function void account(ero_rx_connection_model state, int unsigned plen, int unsigned record,
                              longint unsigned placed, longint unsigned dropped);
    state.record_bytes += 64'(record);
    state.placed_bytes += placed;
    state.dropped_bytes += dropped;
    state.overhead_bytes += 64'(plen) - 64'(record) - placed - dropped;
  endfunction

  local function ero_cap_record new_record(int unsigned conn, cap_type_e rtype);
    ero_cap_record record = new();
    record.conn  = conn;
    record.rtype = rtype;
    record.due   = now;
    return record;
  endfunction

  // Context named by a tag, if it belongs to this connection at this generation
  local function ero_context owned_context(int unsigned conn, bit [TAG_W-1:0] tag,
                                           output err_code_e code);
    int unsigned index = 32'(tag[CTX_ID_W-1:0]);
    code = ERR_NONE;
    if (!contexts.exists(index) || !contexts[index].valid) begin
      code = ERR_TAG_INVALID;
      return null;
    end
    if (contexts[index].conn != conn || contexts[index].gen != tag[TAG_W-1:CTX_ID_W]) begin
      code = ERR_TAG_FOREIGN;
      return null;
    end
    return contexts[index];
  endfunction

  local function void take_response(int unsigned conn, ero_rx_connection_model state,
                                    const ref byte unsigned pdu[$], input bit [TAG_W-1:0] tag);
    ero_cap_record record = new_record(conn, CAP_CQE);
    ero_context ctx;
    err_code_e code;

    for (int unsigned i = HLEN_CH; i < HLEN_CH + CQE_BYTES; i++) record.bytes.push_back(pdu[i]);
    ctx = owned_context(conn, tag, code);
    if (ctx != null && ctx.placed_any) begin
      record.completion = 1'b1;
      record.key = tag;
      record.command = ctx.command;
      record.status[CS_FAILED] = ctx.failed;
      commands[ctx.command].completion_expected = 1'b1;
      ctx.valid = 1'b0;
      ctx.closed_by_response = 1'b1;
      state.completions.push_back(record);
    end else begin
      if (ctx != null) begin
        record.status[CS_FAILED] = ctx.failed;
        ctx.valid = 1'b0;
        ctx.closed_by_response = 1'b1;
      end
      state.records.push_back(record);
    end
  endfunction

  local function void take_data(int unsigned conn, ero_rx_connection_model state,
                                const ref byte unsigned pdu[$], input bit [TAG_W-1:0] tag,
                                input int unsigned data_start, input int unsigned data_end,
                                input bit data_digest_bad);
    bit initiator_data = pdu[0] == PDU_C2H_DATA;
    longint unsigned offset = 64'(get_le32(pdu, PSH_DATAO));
    longint unsigned length = 64'(data_end - data_start);
    ero_context ctx;
    ero_command command;
    err_code_e code;
    bit optional;
    bit out_of_range = 1'b0;

    ctx = owned_context(conn, tag, code);
    if (ctx == null) begin
      bit [31:0] codes = '0;
      ero_context closed = contexts.exists(
          32'(tag[CTX_ID_W-1:0])
      ) ? contexts[32'(tag[CTX_ID_W-1:0])] : null;
      // Data naming a context that its response closed may still be placed by the bursts that
      // are issued before the response leaves cap; the scoreboard checks that bound
      if (closed != null && closed.closed_by_response && closed.conn == conn
          && closed.gen == tag[TAG_W-1:CTX_ID_W] && offset >= closed.base_off
          && offset + length <= closed.base_off + closed.length)
        place(closed, commands[closed.command], pdu, data_start, state.consumed + 64'(data_start),
              offset, length, 1'b1);
      account(state, pdu.size(), 0, 0, length);
      codes[code] = 1'b1;
      // A fence's sweep may not have reached the context yet, or may keep its owner
      if (closed != null && closed.swept) begin
        codes[ERR_TAG_INVALID] = 1'b1;
        codes[ERR_TAG_FOREIGN] = 1'b1;
      end
      fault(conn, codes, tag, 64'(pdu.size()));
      return;
    end
    command = commands[ctx.command];

    // Offset and length against the ctx
    if (offset < ctx.base_off || offset + length > ctx.base_off + ctx.length
        || (strict_offset && offset != ctx.expected_offset)) begin
      ctx.failed = 1'b1;
      command.failed = 1'b1;
      out_of_range = 1'b1;
      log_error(conn, ERR_DATA_RANGE, tag);
      account(state, pdu.size(), 0, 0, length);
    end else begin
      optional = data_digest_bad || ctx.failed;
      place(ctx, command, pdu, data_start, state.consumed + 64'(data_start), offset, length,
            optional);
      ctx.expected_offset = offset + length;
      ctx.placed += length;
      ctx.placed_any = 1'b1;
      account(state, pdu.size(), 0, length, 0);
    end
    if (data_digest_bad) begin
      ctx.failed = 1'b1;
      command.failed = 1'b1;
      log_error(conn, ERR_DDGST, tag);
    end

    // Completions
    if (initiator_data && (pdu[1] & SUCCESS_MASK) != 0) begin
      ero_cap_record record = new_record(conn, CAP_C2H_DONE);
      put_le16(record.bytes, tag);
      record.completion = 1'b1;
      record.key = tag;
      record.command = ctx.command;
      record.status[CS_FAILED] = ctx.failed;
      command.completion_expected = 1'b1;
      ctx.valid = 1'b0;
      state.completions.push_back(record);
    end
    // In the target role data outside the context ends the transfer at once
    if (!initiator_data && (ctx.placed == ctx.length || out_of_range)) begin
      ero_cap_record record = new_record(conn, CAP_H2C_DONE);
      put_le16(record.bytes, ctx.tag);
      put_le16(record.bytes, ctx.cccid);
      put_le32(record.bytes, 32'(ctx.placed));
      record.completion = 1'b1;
      record.key = tag;
      record.command = ctx.command;
      record.status[CS_FAILED] = ctx.failed;
      command.completion_expected = 1'b1;
      ctx.valid = 1'b0;
      state.completions.push_back(record);
    end
  endfunction

  // Expected bytes in host memory, and where a burst may end short of 64 bytes
  local function void place(ero_context ctx, ero_command command, const ref byte unsigned pdu[$],
                            input int unsigned data_start, input longint unsigned stream_start,
                            input longint unsigned offset, input longint unsigned length,
                            input bit optional);
    longint unsigned done = 0;
    while (done < length) begin
      longint unsigned address;
      longint unsigned room;
      longint unsigned run;
      if (!ctx.locate(offset + done, address, room)) begin
        $error("rx model: offset %0d of tag %h has no extent", offset + done, ctx.tag);
        return;
      end
      run = (room < length - done) ? room : length - done;
      for (int unsigned i = 0; i < 32'(run); i++) begin
        longint unsigned at = address + 64'(i);
        int unsigned index = data_start + 32'(done) + i;
        expect_value[at] = pdu[index];
        expect_optional[at] = optional;
        expect_command[at] = command.id;
        expect_stream[at] = stream_start + done + 64'(i);
      end
      if (!optional) command.mandatory_bytes += run;
      burst_end_allowed[address+run] = 1'b1;
      done += run;
    end
  endfunction
endclass
