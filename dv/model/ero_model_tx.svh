// TRANSMIT REFERENCE MODEL
// Wire bytes of one PDU as one mode builds it
class ero_tx_wire;
  ero_pdu pdu;
  byte unsigned bytes[$];
endclass

// One accepted request and its PDUs
class ero_tx_expected_request;
  ero_work_request request;
  ero_pdu pdus[$];  // as the mode at acceptance builds them
  int unsigned pdus_left;
  longint unsigned last_byte_cycle;  // cycle its last byte was accepted on tx
  bit sent;
endclass

// One expected PDU. It gains a form for each mode write that may or may not
// apply to it.
class ero_tx_slot;
  ero_tx_expected_request owner;
  ero_tx_wire forms[$];
  bit last;  // of its request
endclass

class ero_tx_connection_model;
  ero_pdu pdus[$];  // first form of each slot, in step with slots
  ero_tx_slot slots[$];  // expected, not yet decoded from the stream
  ero_tx_expected_request requests[$];  // not yet wholly sent, in order
  ero_tx_expected_request notices[$];  // with NOTIFY, notice not yet seen
  ero_conn_mode pending_mode;  // a mode write in progress
  longint unsigned queued_bytes;  // of the first forms
  longint unsigned sent_bytes;
  bit head_started;  // bytes of the first slot have left
  longint unsigned pdus_checked;
  longint unsigned requests_sent;
  bit fence_done;  // nothing may leave after fence-complete
endclass

class ero_tx_model;
  ero_rx_model rx;  // modes, where a submission gives none
  ero_host_memory memory;
  ero_tx_connection_model connections[int unsigned];
  int unsigned errors;
  int unsigned error_limit = 20;  // messages; errors are still counted past it
  bit kinds_seen[string];

  function new(ero_rx_model rx, ero_host_memory memory);
    this.rx = rx;
    this.memory = memory;
  endfunction

  // Past the limit, only the first message of each kind is printed
  local function string kind(string text);
    string shape = "";
    foreach (text[i])
    if (!(text[i] inside {["0" : "9"], ["a" : "f"]})) shape = {shape, text.substr(i, i)};
    return shape;
  endfunction

  local function void fail(string text);
    string shape = kind(text);
    errors++;
    if (error_limit == 0) return;
    if (errors <= error_limit || !kinds_seen.exists(shape)) $error("tx model: %s", text);
    kinds_seen[shape] = 1'b1;
  endfunction

  function ero_tx_connection_model connection(int unsigned conn);
    if (!connections.exists(conn)) connections[conn] = new();
    return connections[conn];
  endfunction

  local function ero_pdu new_pdu(byte unsigned pdu_type, ero_conn_mode mode);
    ero_pdu pdu = new(pdu_type);
    pdu.header_digest = mode.hdgst;
    pdu.data_digest = mode.ddgst;
    pdu.alignment = mode.tx_alignment();
    return pdu;
  endfunction

  // PDUS OF ONE REQUEST
  // Payload is read from host memory as it is at submission, because the queue
  // logic keeps it unchanged until the request's notice.
  function void build(ero_work_request request, ero_conn_mode mode, ref ero_pdu pdus[$]);
    ero_pdu pdu;
    pdus.delete();
    case (request.op)
      WR_CAPSULE_CMD: begin
        pdu = new_pdu(PDU_CAPSULE_CMD, mode);
        pdu.sqe = request.sqe;
        if (!request.context_setup && request.data_len != 0)
          memory.read(request.pay_addr, request.data_len, pdu.data);
        pdus.push_back(pdu);
      end
      WR_CAPSULE_RESP: begin
        pdu = new_pdu(PDU_CAPSULE_RESP, mode);
        pdu.cqe = request.cqe;
        pdus.push_back(pdu);
      end
      WR_R2T: begin
        pdu = new_pdu(PDU_R2T, mode);
        pdu.cccid = request.cccid;
        pdu.ttag = request.ttag;
        pdu.offset = request.data_off;
        pdu.length = request.data_len;
        pdus.push_back(pdu);
      end
      WR_H2C_DATA, WR_C2H_DATA: begin
        bit host_to_controller = request.op == WR_H2C_DATA;
        int unsigned limit = host_to_controller ? mode.maxh2c : request.data_len;
        int unsigned done = 0;
        if (limit == 0) limit = request.data_len;
        while (done < request.data_len) begin
          int unsigned size = (request.data_len - done > limit) ? limit : request.data_len - done;
          pdu = new_pdu(host_to_controller ? PDU_H2C_DATA : PDU_C2H_DATA, mode);
          pdu.cccid = request.cccid;
          pdu.ttag = host_to_controller ? request.ttag : 16'h0000;
          pdu.offset = request.data_off + done;
          memory.read(request.pay_addr + 64'(done), size, pdu.data);
          done += size;
          pdu.last_pdu = done == request.data_len && request.last;
          pdu.success  = done == request.data_len && request.success && !host_to_controller;
          pdus.push_back(pdu);
        end
      end
      WR_RAW: begin
        byte unsigned bytes[$];
        int unsigned consumed;
        ero_pdu_status_e status;
        bytes  = request.raw_header;
        status = ero_pdu_decoder::decode(bytes, 0, pdu, consumed);
        if (!(status inside {DECODE_OK, DECODE_UNKNOWN_TYPE}) || consumed != bytes.size())
          fail($sformatf(
               "raw request of %0d bytes is not one whole PDU (%s)", bytes.size(), status.name()));
        else pdus.push_back(pdu);
      end
      default: fail($sformatf("%s has no transmit model", request.describe()));
    endcase
  endfunction

  // Wire bytes of one request; a raw request goes out as given
  function void wire_bytes(ero_work_request request, ref ero_pdu pdus[$],
                           ref byte unsigned bytes[$]);
    bytes.delete();
    if (request.op == WR_RAW) begin
      bytes = request.raw_header;
      return;
    end
    foreach (pdus[i]) pdus[i].encode(bytes);
  endfunction

  // Wire forms of a request's PDUs; a raw request goes out as given
  function void forms(ero_work_request request, ero_conn_mode mode, ref ero_tx_wire wires[$]);
    ero_pdu pdus[$];
    wires.delete();
    build(request, mode, pdus);
    foreach (pdus[i]) begin
      ero_tx_wire encoded = new();
      encoded.pdu = pdus[i];
      if (request.op == WR_RAW) encoded.bytes = request.raw_header;
      else pdus[i].encode(encoded.bytes);
      wires.push_back(encoded);
    end
  endfunction

  // SUBMISSION
  // Called when the request was accepted on wr and stored; mode is the
  // connection's mode at acceptance.
  function ero_tx_expected_request submit(ero_work_request request, ero_conn_mode mode = null);
    ero_tx_connection_model state = connection(request.conn);
    ero_tx_expected_request entry = new();
    ero_tx_wire wires[$];
    ero_tx_wire others[$];

    if (mode == null) mode = rx.mode(request.conn);
    entry.request = request;
    forms(request, mode, wires);
    if (state.pending_mode != null) forms(request, state.pending_mode, others);
    foreach (wires[i]) begin
      ero_tx_slot slot = new();
      slot.owner = entry;
      slot.forms.push_back(wires[i]);
      if (i < others.size()) slot.forms.push_back(others[i]);
      slot.last = i == wires.size() - 1;
      entry.pdus.push_back(wires[i].pdu);
      state.slots.push_back(slot);
      state.pdus.push_back(wires[i].pdu);
      state.queued_bytes += 64'(wires[i].bytes.size());
    end
    entry.pdus_left = wires.size();
    state.requests.push_back(entry);
    if (request.notify) state.notices.push_back(entry);
    return entry;
  endfunction

  // MODE WRITES
  // From the start of a mode write to its response, a PDU not yet begun may be
  // built with either mode, or with a mode an earlier write left open. The
  // maximum H2C data size must not change here, because that would change how
  // many PDUs a request makes.
  function void mode_pending(int unsigned conn, ero_conn_mode new_mode);
    ero_tx_connection_model state = connection(conn);
    state.pending_mode = new_mode.copy();
    foreach (state.slots[i]) begin
      ero_tx_slot slot = state.slots[i];
      ero_tx_wire wires[$];
      int unsigned index = 0;
      if (i == 0 && state.head_started) continue;
      forms(slot.owner.request, new_mode, wires);
      foreach (slot.owner.pdus[k]) if (slot.owner.pdus[k] == slot.forms[0].pdu) index = k;
      if (wires.size() != slot.owner.pdus.size())
        fail($sformatf("conn %0d: a mode write changes the PDU count of a request", conn));
      else begin
        bit known = 1'b0;
        foreach (slot.forms[k]) if (slot.forms[k].bytes == wires[index].bytes) known = 1'b1;
        if (!known) slot.forms.push_back(wires[index]);
      end
    end
  endfunction

  function void mode_done(int unsigned conn);
    ero_tx_connection_model state = connection(conn);
    state.pending_mode = null;
  endfunction

  // STREAM BYTES
  function void accepted(int unsigned conn, const ref byte unsigned bytes[$],
                         input longint unsigned cycle);
    ero_tx_connection_model state = connection(conn);
    state.sent_bytes += 64'(bytes.size());
    if (bytes.size() != 0) state.head_started = 1'b1;
    if (state.fence_done && bytes.size() != 0)
      fail($sformatf("conn %0d: %0d bytes on tx after fence-complete", conn, bytes.size()));
  endfunction

  // FENCES
  // A fresh enable starts the connection's stream again
  function void restart(int unsigned conn);
    connections[conn] = new();
  endfunction

  // At fence-complete every request not wholly sent is dropped and owes no CAP_WR_DONE; those
  // are returned
  function void fence_complete(int unsigned conn, ref ero_work_request dropped[$]);
    ero_tx_connection_model state = connection(conn);
    dropped.delete();
    foreach (state.requests[i]) dropped.push_back(state.requests[i].request);
    state.requests.delete();
    state.slots.delete();
    state.pdus.delete();
    for (int i = state.notices.size() - 1; i >= 0; i--)
    if (!state.notices[i].sent) state.notices.delete(i);
    state.fence_done = 1'b1;
  endfunction

  local function int first_difference(const ref byte unsigned one[$],
                                      const ref byte unsigned other[$]);
    foreach (one[i]) if (i >= other.size() || one[i] != other[i]) return i;
    if (other.size() > one.size()) return one.size();
    return -1;
  endfunction

  // One PDU decoded from the transmit stream, with its encoded bytes, in order
  function void transmitted_wire(int unsigned conn, ero_pdu actual,
                                 const ref byte unsigned encoded[$], input longint unsigned cycle);
    ero_tx_connection_model state = connection(conn);
    ero_tx_slot slot;
    ero_tx_expected_request owner;
    bit matched = 1'b0;
    int position;

    state.head_started = 1'b0;
    if (state.slots.size() == 0) begin
      fail($sformatf("conn %0d sent %s that no request asked for", conn, actual.describe()));
      return;
    end
    slot = state.slots.pop_front();
    void'(state.pdus.pop_front());
    foreach (slot.forms[i]) if (slot.forms[i].bytes == encoded) matched = 1'b1;
    if (!matched) begin
      ero_pdu expected = slot.forms[0].pdu;
      expected.compute_layout();
      position = first_difference(slot.forms[0].bytes, encoded);
      fail($sformatf(
           "conn %0d PDU %0d (%s): byte %0d of %0d differs%s%s",
           conn,
           state.pdus_checked,
           expected.describe(),
           position,
           slot.forms[0].bytes.size(),
           (slot.forms.size() > 1) ? " (either mode)" : "",
           expected.diff(
               actual
           )
           ));
    end
    state.pdus_checked++;

    owner = slot.owner;
    if (!slot.last) return;
    owner.sent = 1'b1;
    owner.last_byte_cycle = cycle;
    state.requests_sent++;
    if (state.requests.size() != 0 && state.requests[0] == owner) void'(state.requests.pop_front());
    else fail($sformatf("conn %0d: %s finished out of order", conn, owner.request.describe()));
  endfunction

  // The same without encoded bytes, comparing fields only
  function void transmitted(int unsigned conn, ero_pdu actual);
    ero_tx_connection_model state = connection(conn);
    ero_tx_slot slot;
    ero_pdu expected;
    string difference;
    if (state.slots.size() == 0) begin
      fail($sformatf("conn %0d sent %s that no request asked for", conn, actual.describe()));
      return;
    end
    slot = state.slots.pop_front();
    void'(state.pdus.pop_front());
    expected = slot.forms[0].pdu;
    expected.compute_layout();
    difference = expected.diff(actual);
    if (difference != "")
      fail($sformatf(
           "conn %0d PDU %0d (%s):%s", conn, state.pdus_checked, expected.describe(), difference));
    state.pdus_checked++;
    if (slot.last) begin
      slot.owner.sent = 1'b1;
      state.requests_sent++;
      if (state.requests.size() != 0) void'(state.requests.pop_front());
    end
  endfunction

  // Expected encoded bytes of every PDU not yet decoded, first forms
  function void expected_bytes(int unsigned conn, ref byte unsigned bytes[$]);
    ero_tx_connection_model state = connection(conn);
    bytes.delete();
    foreach (state.slots[i])
    foreach (state.slots[i].forms[0].bytes[k]) bytes.push_back(state.slots[i].forms[0].bytes[k]);
  endfunction

  // NOTICES
  // CAP_WR_DONE in request order, only for NOTIFY, after the last byte was accepted
  function void notice(ero_cap_record actual);
    ero_tx_connection_model state = connection(actual.conn);
    ero_tx_expected_request entry;
    byte unsigned bytes[$];
    bit [63:0] cookie;

    for (int i = 0; i < 8 && i < actual.bytes.size(); i++) cookie[8*i+:8] = actual.bytes[i];
    if (state.notices.size() == 0) begin
      fail($sformatf("CAP_WR_DONE of conn %0d cookie %h not expected", actual.conn, cookie));
      return;
    end
    entry = state.notices.pop_front();
    entry.request.notice_bytes(bytes);
    if (bytes != actual.bytes || actual.status != 0)
      fail($sformatf(
           "CAP_WR_DONE of conn %0d cookie %h status %h, expected cookie %h status 0",
           actual.conn,
           cookie,
           actual.status,
           entry.request.cookie
           ));
    if (!entry.sent)
      fail($sformatf(
           "CAP_WR_DONE of cookie %h at cycle %0d before its last byte was sent",
           entry.request.cookie,
           actual.first_cycle
           ));
    else if (actual.first_cycle <= entry.last_byte_cycle)
      fail($sformatf(
           "CAP_WR_DONE of cookie %h at cycle %0d, its last byte left at cycle %0d",
           entry.request.cookie,
           actual.first_cycle,
           entry.last_byte_cycle
           ));
  endfunction

  // QUERIES
  function longint unsigned owed_bytes(int unsigned conn);
    ero_tx_connection_model state = connection(conn);
    if (state.slots.size() == 0) return 0;
    return (state.queued_bytes > state.sent_bytes) ? state.queued_bytes - state.sent_bytes : 1;
  endfunction

  function bit idle();
    foreach (connections[conn])
    if (connections[conn].slots.size() != 0 || connections[conn].notices.size() != 0) return 1'b0;
    return 1'b1;
  endfunction

  function string pending_summary();
    string text = "";
    foreach (connections[conn]) begin
      ero_tx_connection_model state = connections[conn];
      if (state.slots.size() != 0)
        text = {
          text,
          $sformatf(
              " tx conn %0d owes %0d PDUs (%0d bytes);", conn, state.slots.size(), owed_bytes(conn)
          )
        };
      if (state.notices.size() != 0)
        text = {text, $sformatf(" tx conn %0d owes %0d CAP_WR_DONE;", conn, state.notices.size())};
    end
    return text;
  endfunction

  function void final_check();
    foreach (connections[conn]) begin
      ero_tx_connection_model state = connections[conn];
      if (state.slots.size() != 0)
        fail($sformatf(
             "conn %0d: %0d PDUs never sent whole, first %s",
             conn,
             state.slots.size(),
             state.slots[0].forms[0].pdu.describe()
             ));
      if (state.notices.size() != 0)
        fail($sformatf(
             "conn %0d: %0d CAP_WR_DONE notices missing, first cookie %h",
             conn,
             state.notices.size(),
             state.notices[0].request.cookie
             ));
    end
  endfunction
endclass

// WEIGHTED SHARES
// Bytes each backlogged connection should send in a window under deficit
// round-robin: its weight over the sum of the weights, times all bytes sent.
class ero_tx_shares;
  static function void expected(const ref int unsigned weights[$],
                                input longint unsigned total_bytes, ref real shares[$]);
    longint unsigned weight_sum = 0;
    shares.delete();
    foreach (weights[i]) weight_sum += 64'(weights[i]);
    foreach (weights[i]) shares.push_back(real'(total_bytes) * weights[i] / real'(weight_sum));
  endfunction

  // Largest relative error of the measured bytes against their shares
  static function real worst_error(const ref longint unsigned measured[$], const ref real shares[$],
                                   output int worst);
    real largest = 0.0;
    worst = -1;
    foreach (measured[i]) begin
      real error = (real'(measured[i]) - shares[i]) / shares[i];
      if (error < 0.0) error = -error;
      if (error > largest || worst < 0) begin
        largest = error;
        worst   = i;
      end
    end
    return largest;
  endfunction
endclass
