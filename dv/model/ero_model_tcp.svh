// STREAM BEATS AND SEGMENTS
localparam int unsigned USER_BITS_MAX = 256;

class ero_beat;
  bit [BEAT_BYTES*8-1:0] data;
  bit [BEAT_BYTES-1:0] keep;
  bit last;
  bit [USER_BITS_MAX-1:0] user;

  function int unsigned byte_count();
    int unsigned count = 0;
    foreach (keep[i]) count += keep[i];
    return count;
  endfunction

  // Ones from lane 0 upward and nothing above them
  function bit keep_contiguous();
    bit [BEAT_BYTES:0] widened = {1'b0, keep} + 1'b1;
    return (widened & {1'b0, keep}) == 0;
  endfunction

  function ero_beat copy();
    ero_beat other = new();
    other.data = data;
    other.keep = keep;
    other.last = last;
    other.user = user;
    return other;
  endfunction
endclass

// Where the connection ID and the close flag sit in tuser
class ero_segment_user;
  int unsigned conn_lsb  = 0;
  int unsigned conn_bits = 10;
  int unsigned close_bit = 10;

  function bit [USER_BITS_MAX-1:0] pack(int unsigned conn, bit close);
    bit [USER_BITS_MAX-1:0] user = '0;
    for (int unsigned i = 0; i < conn_bits; i++) user[conn_lsb+i] = conn[i];
    user[close_bit] = close;
    return user;
  endfunction

  function int unsigned conn(bit [USER_BITS_MAX-1:0] user);
    int unsigned value = 0;
    for (int unsigned i = 0; i < conn_bits; i++) value[i] = user[conn_lsb+i];
    return value;
  endfunction

  function bit close(bit [USER_BITS_MAX-1:0] user);
    return user[close_bit];
  endfunction
endclass

class ero_segment;
  int unsigned conn;
  byte unsigned bytes[$];
  bit close;  // on the last beat, or alone on an empty beat
  longint unsigned stream_offset;  // of its first byte in the connection's stream

  function void to_beats(ero_segment_user layout, ref ero_beat beats[$]);
    int unsigned count = (bytes.size() + BEAT_BYTES - 1) / BEAT_BYTES;
    if (count == 0) count = 1;
    for (int unsigned b = 0; b < count; b++) begin
      ero_beat beat = new();
      for (int unsigned lane = 0; lane < BEAT_BYTES; lane++) begin
        int unsigned index = b * BEAT_BYTES + lane;
        if (index < bytes.size()) begin
          beat.data[8*lane+:8] = bytes[index];
          beat.keep[lane] = 1'b1;
        end
      end
      beat.last = (b == count - 1);
      beat.user = layout.pack(conn, close && beat.last);
      beats.push_back(beat);
    end
  endfunction
endclass

// Collects beats into segments and checks the framing rules of a segment
// stream (contiguous tkeep, only the last beat partial, one connection, close
// only on the last beat).
class ero_segment_assembler;
  ero_segment_user layout;
  ero_segment current;
  int unsigned beats_in_segment;
  int unsigned errors;
  string last_error;

  function new(ero_segment_user layout);
    this.layout = layout;
  endfunction

  function void reset();
    current = null;
    beats_in_segment = 0;
  endfunction

  local function void fail(string text);
    errors++;
    last_error = text;
    $error("segment framing: %s", text);
  endfunction

  // Returns the segment that this beat ends, or null
  function ero_segment add(ero_beat beat);
    ero_segment  done;
    int unsigned count = beat.byte_count();
    int unsigned conn = layout.conn(beat.user);

    if (!beat.keep_contiguous()) fail($sformatf("tkeep %h not contiguous from lane 0", beat.keep));
    if (!beat.last && count != BEAT_BYTES)
      fail($sformatf("partial beat (%0d bytes) before tlast", count));
    if (!beat.last && layout.close(beat.user)) fail("close flag on a beat without tlast");
    if (count == 0 && !(beat.last && beats_in_segment == 0 && layout.close(beat.user)))
      fail("empty beat that is not a lone close");

    if (current == null) begin
      current = new();
      current.conn = conn;
    end else if (conn != current.conn) begin
      fail($sformatf("connection changed from %0d to %0d inside a segment", current.conn, conn));
    end
    for (int unsigned lane = 0; lane < count; lane++) current.bytes.push_back(beat.data[8*lane+:8]);
    beats_in_segment++;

    if (!beat.last) return null;
    current.close = layout.close(beat.user);
    done = current;
    current = null;
    beats_in_segment = 0;
    return done;
  endfunction
endclass

// TCP ENGINE RECEIVE MODEL
// Per-connection byte streams cut into segments under receive credit.
typedef enum int {
  SEGMENT_FIXED,
  SEGMENT_RANDOM,
  SEGMENT_MIXED
} ero_segment_size_e;

class ero_rx_connection;
  byte unsigned pending[$];
  longint credit;  // bytes the engine has granted and we have not yet sent
  longint granted;
  longint sent;
  bit close_requested;
  bit closed;
endclass

class ero_tcp_rx_source;
  ero_random rng;
  ero_rx_connection connections[int unsigned];
  int unsigned active[$];  // connections with bytes or a close to deliver

  ero_segment_size_e size_mode = SEGMENT_FIXED;
  int unsigned segment_bytes = 1448;
  int unsigned segment_min = 1;
  int unsigned segment_max = 1448;
  int unsigned small_percent = 20;  // SEGMENT_MIXED: share of 1..63-byte segments
  int unsigned stay_percent = 0;  // chance of staying on the previous connection
  int unsigned return_percent = 0;  // chance of going back to the one before it
  int unsigned separate_close_percent = 50;  // close on its own empty beat
  bit weighted;  // pick connections in proportion to their pending bytes
  bit whole_segments;  // prefer connections whose credit covers a whole segment
  int unsigned cuts[int unsigned][$];  // planned segment sizes, ahead of the size mode
  longint unsigned short_segments;  // cut short by credit

  local int last_conn = -1;
  local int prior_conn = -1;  // last connection before last_conn

  function new(ero_random rng);
    this.rng = rng;
  endfunction

  function ero_rx_connection connection(int unsigned conn);
    if (!connections.exists(conn)) connections[conn] = new();
    return connections[conn];
  endfunction

  local function void activate(int unsigned conn);
    foreach (active[i]) if (active[i] == conn) return;
    active.push_back(conn);
  endfunction

  function void add_bytes(int unsigned conn, const ref byte unsigned bytes[$]);
    ero_rx_connection state = connection(conn);
    if (state.closed || state.close_requested)
      $error("bytes added to connection %0d after its close", conn);
    foreach (bytes[i]) state.pending.push_back(bytes[i]);
    activate(conn);
  endfunction

  function void grant(int unsigned conn, int unsigned bytes);
    ero_rx_connection state = connection(conn);
    state.credit += longint'(bytes);
    state.granted += longint'(bytes);
  endfunction

  function void request_close(int unsigned conn);
    ero_rx_connection state = connection(conn);
    state.close_requested = 1'b1;
    activate(conn);
  endfunction

  function longint unsigned pending_bytes();
    longint unsigned total = 0;
    foreach (connections[conn]) total += 64'(connections[conn].pending.size());
    return total;
  endfunction

  function bit idle();
    return active.size() == 0;
  endfunction

  local function bit eligible(int unsigned conn);
    ero_rx_connection state = connections[conn];
    if (state.pending.size() != 0) return state.credit > 0;
    return state.close_requested && !state.closed;
  endfunction

  local function int unsigned draw_size();
    case (size_mode)
      SEGMENT_FIXED:  return segment_bytes;
      SEGMENT_RANDOM: return 32'(rng.range(segment_min, segment_max));
      default: begin
        if (rng.chance(small_percent)) return 32'(rng.range(1, BEAT_BYTES - 1));
        return 32'(rng.range(segment_min, segment_max));
      end
    endcase
  endfunction

  local function bit planned(int unsigned conn);
    return cuts.exists(conn) && cuts[conn].size() != 0;
  endfunction

  // Bytes the next segment of a connection would carry with enough credit
  local function int unsigned wanted(int unsigned conn);
    int unsigned size = planned(conn) ? cuts[conn][0] : segment_bytes;
    return (size > connections[conn].pending.size()) ? connections[conn].pending.size() : size;
  endfunction

  local function int unsigned pick_weighted(const ref int unsigned candidates[$]);
    longint unsigned total = 0;
    longint unsigned point;
    foreach (candidates[i]) total += 64'(connections[candidates[i]].pending.size()) + 64'd1;
    point = rng.range64(0, total - 1);
    foreach (candidates[i]) begin
      longint unsigned weight = 64'(connections[candidates[i]].pending.size()) + 64'd1;
      if (point < weight) return candidates[i];
      point -= weight;
    end
    return candidates[candidates.size()-1];
  endfunction

  // Next segment on any eligible connection; null when none can send
  function ero_segment next_segment();
    int unsigned candidates[$];
    int unsigned conn;
    ero_rx_connection state;
    ero_segment segment;
    int unsigned count;
    int unsigned size;

    foreach (active[i]) if (eligible(active[i])) candidates.push_back(active[i]);
    if (candidates.size() == 0) return null;
    if (whole_segments) begin
      int unsigned covered[$];
      foreach (candidates[i])
      if (connections[candidates[i]].credit >= longint'(wanted(candidates[i])))
        covered.push_back(candidates[i]);
      if (covered.size() != 0) candidates = covered;
    end

    if (weighted) conn = pick_weighted(candidates);
    else conn = candidates[rng.range(0, candidates.size()-1)];
    if (last_conn >= 0 && rng.chance(stay_percent))
      foreach (candidates[i]) if (candidates[i] == last_conn) conn = last_conn;
    if (return_percent != 0 && conn != last_conn && prior_conn >= 0 && rng.chance(return_percent))
      foreach (candidates[i]) if (candidates[i] == prior_conn) conn = prior_conn;
    if (conn != last_conn) prior_conn = last_conn;
    last_conn = conn;
    state = connections[conn];

    segment = new();
    segment.conn = conn;
    segment.stream_offset = state.sent;
    size = planned(conn) ? cuts[conn][0] : draw_size();
    count = size;
    if (count > state.pending.size()) count = state.pending.size();
    if (longint'(count) > state.credit) begin
      count = 32'(state.credit);
      short_segments++;
    end
    if (planned(conn)) begin
      if (count >= cuts[conn][0]) void'(cuts[conn].pop_front());
      else cuts[conn][0] -= count;
    end
    for (int unsigned i = 0; i < count; i++) segment.bytes.push_back(state.pending.pop_front());
    state.credit -= longint'(count);
    state.sent += longint'(count);

    // Close rides on the last data beat or goes alone on an empty beat
    if (state.pending.size() == 0 && state.close_requested) begin
      if (count == 0 || !rng.chance(separate_close_percent)) begin
        segment.close = 1'b1;
        state.closed  = 1'b1;
      end
    end
    if (state.pending.size() == 0 && (!state.close_requested || state.closed))
      foreach (active[i])
      if (active[i] == conn) begin
        active.delete(i);
        break;
      end
    return segment;
  endfunction
endclass

// TCP ENGINE TRANSMIT MODEL
// Send-window credit and the reassembled transmit streams.
class ero_tx_connection;
  byte unsigned stream[$];  // received bytes not yet decoded
  longint window;  // granted and not yet used
  longint granted;
  longint received;
  int unsigned mss = 1448;
  int unsigned segments;
  ero_pdu pdus[$];  // decoded, waiting for the scoreboard
  ero_pdu_status_e status = DECODE_INCOMPLETE;
endclass

class ero_window_grant;
  int unsigned conn;
  int unsigned bytes;
  longint unsigned due;
endclass

class ero_tcp_tx_sink;
  ero_random rng;
  ero_tx_connection connections[int unsigned];
  ero_window_grant scheduled[$];
  int unsigned errors;

  // Window policy: the bytes of each segment are granted again after a delay,
  // as a peer's acknowledgement would open the window, unless reopen is off.
  bit reopen = 1'b1;
  int unsigned reopen_delay_min = 20;
  int unsigned reopen_delay_max = 200;
  int unsigned grant_max = 4096;  // a larger grant is split

  function new(ero_random rng);
    this.rng = rng;
  endfunction

  function ero_tx_connection connection(int unsigned conn);
    if (!connections.exists(conn)) connections[conn] = new();
    return connections[conn];
  endfunction

  // Queues a grant that next_grant() hands out no earlier than due
  function void schedule_grant(int unsigned conn, longint unsigned bytes, longint unsigned due);
    while (bytes != 0) begin
      ero_window_grant grant = new();
      grant.conn  = conn;
      grant.bytes = (bytes > 64'(grant_max)) ? grant_max : 32'(bytes);
      grant.due   = due;
      bytes -= 64'(grant.bytes);
      scheduled.push_back(grant);
    end
  endfunction

  // Grant due at this cycle, to be put on the credit port; null if none
  function ero_window_grant next_grant(longint unsigned now);
    foreach (scheduled[i])
    if (scheduled[i].due <= now) begin
      ero_window_grant grant = scheduled[i];
      scheduled.delete(i);
      return grant;
    end
    return null;
  endfunction

  // Called when the engine has taken the grant off the port
  function void granted(ero_window_grant grant);
    ero_tx_connection state = connection(grant.conn);
    state.window += longint'(grant.bytes);
    state.granted += longint'(grant.bytes);
  endfunction

  local function void fail(string text);
    errors++;
    $error("transmit stream: %s", text);
  endfunction

  function void accept(ero_segment segment, longint unsigned now);
    ero_tx_connection state = connection(segment.conn);
    int unsigned count = segment.bytes.size();

    if (longint'(count) > state.window)
      fail($sformatf(
           "connection %0d sent %0d bytes with a window of %0d", segment.conn, count, state.window
           ));
    if (count > state.mss)
      fail($sformatf(
           "connection %0d sent a %0d-byte segment over its MSS of %0d",
           segment.conn,
           count,
           state.mss
           ));
    if (count == 0 && !segment.close)
      fail($sformatf("connection %0d sent an empty segment", segment.conn));
    state.window -= longint'(count);
    state.received += longint'(count);
    state.segments++;
    foreach (segment.bytes[i]) state.stream.push_back(segment.bytes[i]);
    if (reopen && count != 0)
      schedule_grant(segment.conn, 64'(count), now + 64'(rng.range(
                     reopen_delay_min, reopen_delay_max)));

    state.status = ero_pdu_decoder::decode_stream(state.stream, state.pdus);
    if (state.status != DECODE_INCOMPLETE)
      fail($sformatf("connection %0d malformed PDU: %s", segment.conn, state.status.name()));
  endfunction
endclass
