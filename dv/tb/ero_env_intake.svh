// WORK REQUEST INTAKE MODEL
// Requests are stored until transmit sends them. Without send window nothing
// leaves the pool, and the transmit checks take off what is sent.
class ero_env_intake;
  int unsigned pool_cap = POOL_CAP_RESET;
  int unsigned pool_size = 512;  // requests of all connections
  int unsigned pool_reserve = 128;  // last free entries, kept for connections holding few
  int unsigned reserve_holding = 4;  // a connection holding this many is kept out of them
  int unsigned pool_used;
  int unsigned errors;
  longint unsigned accepted;
  longint unsigned retries;
  longint unsigned flushes;
  longint unsigned notices_seen;

  bit enabled[int unsigned];
  bit fenced[int unsigned];
  bit retrying[int unsigned];
  int unsigned stored[int unsigned];
  ero_cap_record due[int unsigned][$];  // notices owed, in order
  ero_work_request held[int unsigned][$];  // stored, may come back flushed after a fence

  local function void fail(string text);
    errors++;
    $error("intake: %s", text);
  endfunction

  function void enable(int unsigned conn);
    enabled[conn]  = 1'b1;
    fenced[conn]   = 1'b0;
    retrying[conn] = 1'b0;
    if (!stored.exists(conn)) stored[conn] = 0;
  endfunction

  function void fence(int unsigned conn);
    fenced[conn] = 1'b1;
  endfunction

  local function void owe(ero_work_request request, cap_type_e rtype);
    ero_cap_record notice = new();
    notice.conn  = request.conn;
    notice.rtype = rtype;
    request.notice_bytes(notice.bytes);
    due[request.conn].push_back(notice);
  endfunction

  // Request accepted on wr; 1 when it is stored (and sets up its context)
  function bit accept(ero_work_request request);
    int unsigned conn = request.conn;
    accepted++;
    if (!enabled.exists(conn) || !enabled[conn] || fenced[conn]) begin
      owe(request, CAP_FLUSHED);
      flushes++;
      return 1'b0;
    end
    if (!stored.exists(conn)) stored[conn] = 0;
    if ((retrying[conn] && !request.restart) || stored[conn] >= pool_cap
        || pool_used >= pool_size
        || (stored[conn] >= reserve_holding && pool_size - pool_used <= pool_reserve)) begin
      retrying[conn] = 1'b1;
      owe(request, CAP_RETRY);
      retries++;
      return 1'b0;
    end
    retrying[conn] = 1'b0;
    stored[conn]++;
    pool_used++;
    held[conn].push_back(request);
    return 1'b1;
  endfunction

  // A notice from cap
  function void notice(ero_cap_record actual);
    int unsigned conn = actual.conn;
    ero_cap_record expected;
    string difference;

    notices_seen++;
    if (actual.rtype == CAP_WR_DONE) begin
      fail($sformatf("CAP_WR_DONE on connection %0d, no request asked for one", conn));
      return;
    end

    // After a fence the stored requests may come back flushed
    if (actual.rtype == CAP_FLUSHED && fenced.exists(conn) && fenced[conn]) begin
      byte unsigned bytes[$];
      for (int i = 0; i < held[conn].size(); i++) begin
        held[conn][i].notice_bytes(bytes);
        if (bytes == actual.bytes) begin
          held[conn].delete(i);
          return;
        end
      end
    end

    if (due[conn].size() == 0) begin
      fail($sformatf("unexpected %s", actual.describe()));
      return;
    end
    expected   = due[conn].pop_front();
    difference = expected.diff(actual);
    if (difference != "") fail($sformatf("connection %0d notice: %s", conn, difference));
  endfunction

  function int unsigned owed();
    int unsigned count = 0;
    foreach (due[conn]) count += due[conn].size();
    return count;
  endfunction

  function void final_check();
    foreach (due[conn])
    if (due[conn].size() != 0)
      fail($sformatf(
           "connection %0d: %0d notices missing, first %s",
           conn,
           due[conn].size(),
           due[conn][0].describe()
           ));
  endfunction
endclass
