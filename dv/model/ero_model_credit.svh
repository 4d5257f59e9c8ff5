// RECEIVE CREDIT
class ero_credit_connection;
  longint unsigned guar;  // G
  longint unsigned cap;  // K
  bit enabled;
  bit closed;
  longint unsigned close_cycle;
  bit fenced;
  longint unsigned fence_cycle;
  longint unsigned granted;
  longint unsigned received;
  longint unsigned grants;
  longint unsigned late_grants;  // after the close, past the grace period
  longint unsigned kept_bytes;  // grant offered at the close that left after it, retired
  longint unsigned first_grant;  // edge of the first grant of this life
  longint unsigned last_grant;  // edge of the latest grant of this life
  longint unsigned enable_commit;  // MODE_CMD write of the enable, 0 until known
  bit drained_at[longint unsigned];  // stream offsets at which all granted credit had arrived
  longint unsigned grants_in_flight;  // grants taken while granted bytes were still to arrive

  function longint window();
    return longint'(granted) - longint'(received);
  endfunction
endclass

class ero_credit_checker;
  ero_credit_connection connections[int unsigned];
  int unsigned errors;
  int unsigned close_grace = 64;  // cycles a grant may trail the close flag or a fence
  int unsigned buffer_bytes;  // bound on the windows of all open connections, 0 for none
  bit report_errors = 1'b1;  // off for tests that expect a violation

  local function void fail(string text);
    errors++;
    if (report_errors) $error("credit: %s", text);
  endfunction

  // A burst may end inside a 64-byte block at the connection's last granted byte, once all of
  // its granted credit has arrived
  function bit drained(int unsigned conn, longint unsigned offset);
    return connections.exists(conn) && connections[conn].drained_at.exists(offset);
  endfunction

  function ero_credit_connection connection(int unsigned conn);
    if (!connections.exists(conn)) connections[conn] = new();
    return connections[conn];
  endfunction

  // Enabling starts a fresh account
  function void enable(int unsigned conn, int unsigned guar, int unsigned cap);
    ero_credit_connection state = new();
    state.guar = 64'(guar);
    state.cap = 64'(cap);
    state.enabled = 1'b1;
    connections[conn] = state;
  endfunction

  // A fenced connection gets no grant; its window stays reserved until used or closed
  function void fence(int unsigned conn, longint unsigned cycle);
    ero_credit_connection state = connection(conn);
    if (state.fenced) return;
    state.fenced = 1'b1;
    state.fence_cycle = cycle;
  endfunction

  // Every grant of the life leaves before the response to the disable; response is the first
  // edge at which it was valid, 0 where the test does not know it
  function void disable_connection(int unsigned conn, longint unsigned response = 0);
    ero_credit_connection state = connection(conn);
    state.enabled = 1'b0;
    if (response != 0 && state.grants != 0 && state.last_grant >= response)
      fail($sformatf(
           "grant to connection %0d at cycle %0d, not before the response to its disable at %0d",
           conn,
           state.last_grant,
           response
           ));
  endfunction

  // No grant of the new life leaves before the write to MODE_CMD that commits the enable
  function void enable_committed(int unsigned conn, longint unsigned written);
    ero_credit_connection state = connection(conn);
    state.enable_commit = written;
    if (state.grants != 0 && state.first_grant < written)
      fail($sformatf(
           "grant to connection %0d at cycle %0d, before the commit of its enable at cycle %0d",
           conn,
           state.first_grant,
           written
           ));
  endfunction

  // Every byte of window has room in the buffer behind it
  function longint unsigned open_windows();
    longint unsigned total = 0;
    foreach (connections[conn])
    if (connections[conn].enabled && !connections[conn].closed && connections[conn].window() > 0)
      total += 64'(connections[conn].window());
    return total;
  endfunction

  // A grant offered before the close or the fence took hold may still leave after it, and
  // belongs to the life that the close ends. offer is the edge at which rxcr valid rose for it.
  function void grant(int unsigned conn, int unsigned bytes, longint unsigned cycle,
                      longint unsigned offer = 0);
    ero_credit_connection state = connection(conn);
    if (offer == 0) offer = cycle;
    if (state.grants == 0) state.first_grant = cycle;
    if (state.window() > 0) state.grants_in_flight++;
    state.last_grant = cycle;
    state.granted += 64'(bytes);
    state.grants++;
    if (!state.enabled)
      fail($sformatf(
           "grant of %0d bytes to disabled connection %0d at cycle %0d", bytes, conn, cycle));
    else if (state.enable_commit != 0 && cycle < state.enable_commit)
      fail($sformatf(
           "grant of %0d bytes to connection %0d at cycle %0d, before its enable at cycle %0d",
           bytes,
           conn,
           cycle,
           state.enable_commit
           ));
    if (state.fenced && cycle > state.fence_cycle + 64'(close_grace) &&
        offer > state.fence_cycle + 64'(close_grace))
      fail($sformatf(
           "grant of %0d bytes to connection %0d, %0d cycles after its fence opened",
           bytes,
           conn,
           cycle - state.fence_cycle
           ));
    if (buffer_bytes != 0 && open_windows() > 64'(buffer_bytes))
      fail($sformatf(
           "grant of %0d bytes to connection %0d leaves %0d bytes of window open, over the %0d-byte buffer",
           bytes,
           conn,
           open_windows(),
           buffer_bytes
           ));
    if (state.closed && cycle > state.close_cycle + 64'(close_grace)) begin
      if (offer > state.close_cycle + 64'(close_grace)) begin
        state.late_grants++;
        fail($sformatf(
             "grant of %0d bytes to connection %0d, %0d cycles after its close, offered %0d after it",
             bytes,
             conn,
             cycle - state.close_cycle,
             offer - state.close_cycle
             ));
      end else state.kept_bytes += 64'(bytes);
    end
    if (state.received == 0 && state.granted > state.guar)
      fail($sformatf(
           "connection %0d granted %0d bytes before any arrived, more than G = %0d",
           conn,
           state.granted,
           state.guar
           ));
    if (state.window() > longint'(state.guar + state.cap))
      fail($sformatf(
           "connection %0d holds a window of %0d bytes, over G + K = %0d",
           conn,
           state.window(),
           state.guar + state.cap
           ));
  endfunction

  function void received(int unsigned conn, int unsigned bytes, bit close, longint unsigned cycle);
    ero_credit_connection state = connection(conn);
    state.received += 64'(bytes);
    if (state.window() < 0)
      fail($sformatf("connection %0d sent %0d bytes beyond its credit", conn, -state.window()));
    if (state.window() == 0) state.drained_at[state.received] = 1'b1;
    if (close) begin
      state.closed = 1'b1;
      state.close_cycle = cycle;
    end
  endfunction

  // Once every record is drained an open connection holds G, plus pool credit up to K, less the
  // bytes of its partly filled tail cells (under 64 in each of its two lists)
  function void check_quiet(int unsigned conn);
    ero_credit_connection state = connection(conn);
    if (!state.enabled || state.closed) return;
    if (state.window() < longint'(state.guar) - 126 ||
        state.window() > longint'(state.guar + state.cap))
      fail($sformatf(
           "connection %0d holds %0d bytes of credit when idle, expected %0d..%0d",
           conn,
           state.window(),
           longint'(state.guar) - 126,
           state.guar + state.cap
           ));
  endfunction
endclass
