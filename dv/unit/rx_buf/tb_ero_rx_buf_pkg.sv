// Reference model of the receive buffer: two byte streams per connection and the credit rules.
package tb_ero_rx_buf_pkg;
  import ero_pkg::*;

  localparam longint CELL = longint'(CELL_BYTES);

  typedef struct {
    int unsigned  conn;
    list_e        list;
    int unsigned  len;
    byte unsigned bytes[$];
  } expected_read_t;

  // STREAMS AND CREDIT
  // Reservations follow the specification: granted minus freed and retired. Record bytes are
  // counted as freed when the request that reads them is accepted. The design frees a cell when
  // the read pointer leaves it, and the bytes of a list read up to its end once the write side
  // finds no later byte, so it may hold up to 63 read bytes of each list longer. The model's
  // reservation is therefore never above the design's, and at quiescence at most slack() below.
  // With every list drained and closed the two are equal.
  class rxb_model;
    int unsigned conns;
    longint total;
    int errors;

    // per list, index 2 * conn + list
    byte unsigned stream[][$];
    longint written[];
    longint requested[];
    longint origin[];

    // per connection, current incarnation
    bit enabled[];
    bit closed[];
    bit fenced[];
    longint guar[];
    longint cap[];
    longint base[];  // reservation carried into this incarnation
    longint granted[];
    longint arrived[];
    longint freed[];
    longint retired[];
    longint read_at_enable[];
    longint hold_cycle[];  // cycle at which the close or fence was accepted
    longint kept[];  // grant offered on rxcr when the close or fence was accepted
    longint late_grants;

    // control records: list positions of record boundaries and the start of the newest record
    longint ctl_bounds[][$];
    longint ctl_start[];
    // Control bytes stay offered once offered, and bytes inside a record are offered only while
    // every granted byte has arrived. raw_mark is the control position at the last time that
    // could hold, and offer_seen the furthest offered position a status has shown.
    longint raw_mark[];
    longint offer_seen[];

    // ALL-ARRIVED MARKS
    // A byte is sure to be written once its data segment or control record has ended, so done
    // holds each list's position after its last such chunk. A mark is taken whenever the
    // connection has sent all it was granted, and the steps keep the granted total after each
    // grant with its cycle.
    longint done[];
    longint mark_granted[][$];
    longint mark_done[][$];  // index 2 * mark + list
    longint step_cycle[][$];
    longint step_granted[][$];
    longint mark_horizon = 200;  // cycles a status may look back, set by the testbench

    function new(int unsigned conns_in, longint total_in);
      errors = 0;
      conns = conns_in;
      total = total_in;
      stream = new[2 * conns];
      written = new[2 * conns];
      requested = new[2 * conns];
      origin = new[2 * conns];
      enabled = new[conns];
      closed = new[conns];
      fenced = new[conns];
      guar = new[conns];
      cap = new[conns];
      base = new[conns];
      granted = new[conns];
      arrived = new[conns];
      freed = new[conns];
      retired = new[conns];
      read_at_enable = new[conns];
      hold_cycle = new[conns];
      kept = new[conns];
      ctl_bounds = new[conns];
      ctl_start = new[conns];
      raw_mark = new[conns];
      offer_seen = new[conns];
      done = new[2 * conns];
      mark_granted = new[conns];
      mark_done = new[conns];
      step_cycle = new[conns];
      step_granted = new[conns];
      clear();
    endfunction

    function void clear();
      for (int index = 0; index < 2 * conns; index++) begin
        stream[index].delete();
        written[index]   = 0;
        requested[index] = 0;
        origin[index]    = 0;
        done[index]      = 0;
      end
      for (int conn = 0; conn < conns; conn++) begin
        enabled[conn] = 0;
        closed[conn] = 0;
        fenced[conn] = 0;
        guar[conn] = 0;
        cap[conn] = 0;
        base[conn] = 0;
        granted[conn] = 0;
        arrived[conn] = 0;
        freed[conn] = 0;
        retired[conn] = 0;
        read_at_enable[conn] = 0;
        hold_cycle[conn] = 0;
        kept[conn] = 0;
        ctl_bounds[conn].delete();
        ctl_bounds[conn].push_back(0);
        ctl_start[conn]  = 0;
        raw_mark[conn]   = 0;
        offer_seen[conn] = 0;
        mark_granted[conn].delete();
        mark_done[conn].delete();
        step_cycle[conn].delete();
        step_granted[conn].delete();
      end
      late_grants = 0;
    endfunction

    function void error(string text);
      errors++;
      if (errors <= 20) $display("ERROR %s", text);
    endfunction

    function longint bytes_read(int unsigned conn);
      longint sum = 0;
      for (int list = 0; list < 2; list++) begin
        sum += requested[2*conn+list] - origin[2*conn+list];
      end
      return sum;
    endfunction

    // After the close only whole cells ahead of the tail cells stay reserved, because the bytes
    // of the tail cells are released at once. Where the cells of a list start depends on when it
    // was read to its end, so the lowest case is taken: every unread byte but 63 of each list.
    function longint held(int unsigned conn);
      longint sum = 0;
      for (int list = 0; list < 2; list++) begin
        longint unread_bytes = written[2*conn+list] - requested[2*conn+list];
        if (unread_bytes > CELL - 1) sum += unread_bytes - (CELL - 1);
      end
      return sum;
    endfunction

    function longint reserved(int unsigned conn);
      if (closed[conn]) return held(conn);
      return base[conn] + granted[conn] - freed[conn] - retired[conn] -
          (bytes_read(conn) - read_at_enable[conn]);
    endfunction

    function longint slack(int unsigned conn);
      longint sum = 0;
      for (int list = 0; list < 2; list++) begin
        longint read_bytes = requested[2*conn+list] - origin[2*conn+list];
        longint unread_bytes = written[2*conn+list] - requested[2*conn+list];
        if (closed[conn]) begin
          if (unread_bytes > 0) sum += 2 * (CELL - 1);
        end else if (read_bytes > 0) begin
          sum += (read_bytes < CELL - 1) ? read_bytes : CELL - 1;
        end
      end
      return sum;
    endfunction

    // The pool as the design may hold it at most bytes less
    function longint pool_low();
      longint sum = 0;
      for (int conn = 0; conn < conns; conn++) begin
        longint alloc = reserved(conn) + slack(conn);
        if (enabled[conn] && alloc < guar[conn]) alloc = guar[conn];
        sum += alloc;
      end
      return total - sum;
    endfunction

    function longint window(int unsigned conn);
      return granted[conn] - arrived[conn];
    endfunction

    function bit active(int unsigned conn);
      return enabled[conn] && !closed[conn] && !fenced[conn];
    endfunction

    // Enabling restarts both lists at a cell boundary and keeps what the connection still holds.
    function void enable(int unsigned conn, longint guar_in, longint cap_in);
      base[conn] = reserved(conn);
      for (int list = 0; list < 2; list++) origin[2*conn+list] = written[2*conn+list];
      ctl_bounds[conn].push_back(written[2*conn+LIST_CTL]);
      ctl_start[conn] = written[2*conn+LIST_CTL];
      raw_mark[conn] = written[2*conn+LIST_CTL];
      enabled[conn] = 1;
      closed[conn] = 0;
      fenced[conn] = 0;
      guar[conn] = guar_in;
      cap[conn] = cap_in;
      granted[conn] = 0;
      arrived[conn] = 0;
      freed[conn] = 0;
      retired[conn] = 0;
      read_at_enable[conn] = bytes_read(conn);
      kept[conn] = 0;
      mark_granted[conn].delete();
      mark_done[conn].delete();
      step_cycle[conn].delete();
      step_granted[conn].delete();
      add_mark(conn);
    endfunction

    function void add_mark(int unsigned conn);
      mark_granted[conn].push_back(granted[conn]);
      mark_done[conn].push_back(done[2*conn+LIST_DATA]);
      mark_done[conn].push_back(done[2*conn+LIST_CTL]);
    endfunction

    // Marks and grant steps that no status issued after the given cycle can need are dropped.
    function void trim_marks(int unsigned conn, longint oldest);
      while (step_cycle[conn].size() > 1 && step_cycle[conn][1] < oldest) begin
        void'(step_cycle[conn].pop_front());
        void'(step_granted[conn].pop_front());
      end
      if (step_cycle[conn].size() == 0 || step_cycle[conn][0] >= oldest) return;
      while (mark_granted[conn].size() > 0 && mark_granted[conn][0] < step_granted[conn][0]) begin
        void'(mark_granted[conn].pop_front());
        void'(mark_done[conn].pop_front());
        void'(mark_done[conn].pop_front());
      end
    endfunction

    // The granted total as it stood at the end of the given cycle
    function longint granted_at(int unsigned conn, longint at);
      longint total = 0;
      for (int slot = 0; slot < step_cycle[conn].size(); slot++) begin
        if (step_cycle[conn][slot] <= at) total = step_granted[conn][slot];
      end
      return total;
    endfunction

    // The first mark taken once the granted total had reached the given one, or -1
    function int first_mark(int unsigned conn, longint total);
      for (int slot = 0; slot < mark_granted[conn].size(); slot++) begin
        if (mark_granted[conn][slot] >= total) return slot;
      end
      return -1;
    endfunction

    // An offered grant can't be withdrawn, so the one on rxcr when a close or fence is accepted
    // may leave at any later time. It must be the connection's next grant.
    function void hold_offer(int unsigned conn, longint bytes);
      kept[conn] = bytes;
    endfunction

    function void disable_conn(int unsigned conn);
      base[conn] = reserved(conn);
      granted[conn] = 0;
      arrived[conn] = 0;
      freed[conn] = 0;
      retired[conn] = 0;
      read_at_enable[conn] = bytes_read(conn);
      closed[conn] = 0;
      enabled[conn] = 0;
      mark_granted[conn].delete();
      mark_done[conn].delete();
      step_cycle[conn].delete();
      step_granted[conn].delete();
    endfunction

    function longint pool();
      longint sum = 0;
      for (int conn = 0; conn < conns; conn++) begin
        longint alloc = reserved(conn);
        if (enabled[conn] && alloc < guar[conn]) alloc = guar[conn];
        sum += alloc;
      end
      return total - sum;
    endfunction

    function void grant(int unsigned conn, longint bytes, longint cycle, longint latency);
      longint released;
      longint now_reserved;
      if (conn >= conns) begin
        error($sformatf("grant for connection %0d out of range", conn));
        return;
      end
      if (bytes == 0) error($sformatf("empty grant for connection %0d", conn));
      if (!enabled[conn]) error($sformatf("grant of %0d to disabled connection %0d", bytes, conn));
      if (closed[conn] || fenced[conn]) begin
        bit excused = kept[conn] != 0 && bytes == kept[conn];
        if (kept[conn] != 0 && !excused) begin
          error($sformatf(
                "grant of %0d to connection %0d, where %0d were offered at its close or fence",
                bytes,
                conn,
                kept[conn]
                ));
        end
        kept[conn] = 0;
        if (!excused && cycle > hold_cycle[conn] + latency) begin
          late_grants++;
          error($sformatf(
                "grant of %0d to connection %0d %0d cycles after close or fence",
                bytes,
                conn,
                cycle - hold_cycle[conn]
                ));
        end
        if (closed[conn]) return;
      end
      granted[conn] += bytes;
      step_cycle[conn].push_back(cycle);
      step_granted[conn].push_back(granted[conn]);
      trim_marks(conn, cycle - mark_horizon);

      // The pool tops a connection up only after it has freed bytes. Frees are counted here no
      // later than in the design, so the check never fires early.
      released = freed[conn] + retired[conn] + (bytes_read(conn) - read_at_enable[conn]);
      now_reserved = reserved(conn);
      if (now_reserved > guar[conn] && released == 0) begin
        error($sformatf(
              "connection %0d reserves %0d over G %0d before it freed anything",
              conn,
              now_reserved,
              guar[conn]
              ));
      end
      if (total_reserved() > total) begin
        error($sformatf("grant to connection %0d reserves %0d of %0d", conn, total_reserved(), total
              ));
      end
      if (reserved(conn) > guar[conn] + cap[conn]) begin
        error($sformatf(
              "connection %0d reserves %0d over G %0d + K %0d",
              conn,
              reserved(
                  conn
              ),
              guar[conn],
              cap[conn]
              ));
      end
    endfunction

    function void chunk(rxb_chunk_t value, longint cycle);
      int unsigned conn = int'(value.conn);
      int unsigned index = 2 * conn + value.list;
      longint sum = longint'(value.nbytes) + longint'(value.credit_free) +
          longint'(value.credit_retire);
      if (conn >= conns) begin
        error($sformatf("chunk for connection %0d out of range", conn));
        return;
      end
      if (sum > window(conn)) begin
        error($sformatf(
              "source overran connection %0d: %0d bytes, window %0d", conn, sum, window(conn)));
      end
      for (int lane = 0; lane < value.nbytes; lane++) begin
        stream[index].push_back(value.data[8*lane+:8]);
      end
      written[index] += longint'(value.nbytes);
      if (value.list == LIST_CTL && value.rec_end) begin
        ctl_bounds[conn].push_back(written[index]);
        ctl_start[conn] = written[index];
        while (ctl_bounds[conn].size() > 2 && ctl_bounds[conn][1] + 65536 < requested[index]) begin
          void'(ctl_bounds[conn].pop_front());
        end
      end
      arrived[conn] += sum;
      if (value.nbytes != 0 && (value.list == LIST_DATA ? value.seg_end : value.rec_end)) begin
        done[index] = written[index];
      end
      if (window(conn) == 0 || value.close || value.fence)
        raw_mark[conn] = written[2*conn+LIST_CTL];
      if (window(conn) == 0 && enabled[conn]) begin
        add_mark(conn);
        trim_marks(conn, cycle - mark_horizon);
      end
      freed[conn] += longint'(value.credit_free);
      retired[conn] += longint'(value.credit_retire);
      if (value.fence && !fenced[conn]) begin
        fenced[conn] = 1;
        hold_cycle[conn] = cycle;
      end
      if (value.close) begin
        closed[conn] = 1;
        if (!fenced[conn]) hold_cycle[conn] = cycle;
      end
    endfunction

    function void request(rxb_rd_req_t value, ref expected_read_t reads[$]);
      expected_read_t item;
      int unsigned index = 2 * int'(value.conn) + int'(value.list);
      item.conn = int'(value.conn);
      item.list = value.list;
      item.len  = int'(value.len);
      if (value.len == 0 || int'(value.len) > stream[index].size()) begin
        error($sformatf(
              "request of %0d bytes on connection %0d list %0d holding %0d",
              value.len,
              value.conn,
              value.list,
              stream[index].size()
              ));
      end
      for (int count = 0; count < value.len && stream[index].size() > 0; count++) begin
        item.bytes.push_back(stream[index].pop_front());
      end
      requested[index] += longint'(value.len);
      reads.push_back(item);
    endfunction

    // A control read without a status takes what the list offers, up to its length.
    function void request_trimmed(rxb_rd_req_t value, int unsigned taken,
                                  ref expected_read_t reads[$]);
      expected_read_t item;
      int unsigned index = 2 * int'(value.conn) + int'(value.list);
      item.conn = int'(value.conn);
      item.list = value.list;
      item.len  = int'(taken);
      if (int'(taken) > stream[index].size() || taken > int'(value.len)) begin
        error($sformatf(
              "read of %0d of %0d bytes on connection %0d list %0d holding %0d",
              taken,
              value.len,
              value.conn,
              value.list,
              stream[index].size()
              ));
      end
      for (int count = 0; count < taken && stream[index].size() > 0; count++) begin
        item.bytes.push_back(stream[index].pop_front());
      end
      requested[index] += longint'(taken);
      reads.push_back(item);
    endfunction

    // A flush of a fenced connection drops every byte of both lists. The cells it leaves are freed,
    // and the bytes of the tail cells stay reserved until the close.
    function void flush(int unsigned conn);
      for (int list = 0; list < 2; list++) begin
        stream[2*conn+list].delete();
        requested[2*conn+list] = written[2*conn+list];
      end
    endfunction

    function longint unread(int unsigned conn, list_e list);
      return longint'(stream[2*conn+list].size());
    endfunction

    // WHOLE CONTROL BYTES
    // The control list offers whole records, and of a record longer than one cap beat the bytes
    // up to its newest beat end (record start + 4 + 64k). With every granted byte arrived it
    // offers all it holds.
    function longint beat_end(longint start, longint limit);
      longint span = limit - start;
      if (span < (longint'(REC_HDR_BYTES) + longint'(BEAT_BYTES))) return start;
      return start + longint'(REC_HDR_BYTES) +
          ((span - longint'(REC_HDR_BYTES)) / longint'(BEAT_BYTES)) * longint'(BEAT_BYTES);
    endfunction

    function longint ctl_offered(int unsigned conn, bit all_arrived);
      int unsigned index = 2 * conn + LIST_CTL;
      longint last = all_arrived ? written[index] : beat_end(ctl_start[conn], written[index]);
      return (last > requested[index]) ? last - requested[index] : 0;
    endfunction

    // A position where offered bytes may end: a record boundary, or a beat end of the record
    // that holds it.
    function bit ctl_bound(int unsigned conn, longint position);
      foreach (ctl_bounds[conn][slot]) begin
        if (ctl_bounds[conn][slot] == position) return 1;
      end
      return 0;
    endfunction

    function bit ctl_stop(int unsigned conn, longint position);
      longint start = -1;
      foreach (ctl_bounds[conn][slot]) begin
        if (ctl_bounds[conn][slot] == position) return 1;
        if (ctl_bounds[conn][slot] < position) start = ctl_bounds[conn][slot];
      end
      if (start < 0) return 0;
      return position - start >= (longint'(REC_HDR_BYTES) + longint'(BEAT_BYTES)) &&
          (position - start - longint'(REC_HDR_BYTES)) % longint'(BEAT_BYTES) == 0;
    endfunction

    function longint total_reserved();
      longint sum = 0;
      for (int conn = 0; conn < conns; conn++) sum += reserved(conn);
      return sum;
    endfunction
  endclass

endpackage
