// HOST MEMORY READS
typedef struct {
  int unsigned id;
  longint unsigned addr;
  int unsigned beats;
  int unsigned sent;
  longint due;
  int unsigned conn;  // by its payload region
  bit error;  // every beat has an error response and no data
} host_read_t;

host_read_t reads[$];
bit [63:0] id_busy;
int unsigned r_pick;
bit r_active;

always @(posedge clk) begin
  if (!rst_n) begin
    arready <= 1'b0;
    rvalid  <= 1'b0;
    r_active = 0;
    id_busy  = '0;
    reads.delete();
  end else begin
    if (arvalid && arready) begin
      host_read_t entry;
      if (araddr[5:0] != 0) fail("read not 64-byte aligned");
      if (int'(araddr[11:6]) + int'(arlen) >= 64) fail("read crosses 4 KiB");
      if (arid < 4) fail($sformatf("payload read with ID %0d", arid));
      if (id_busy[arid]) fail($sformatf("two reads outstanding on ID %0d", arid));
      id_busy[arid] = 1;
      entry.id = 32'(arid);
      entry.addr = araddr;
      entry.beats = int'(arlen) + 1;
      entry.sent = 0;
      entry.due = cycle + longint'(read_latency) + longint'(below(read_latency + 1));
      entry.conn = region_conn(araddr);
      entry.error = 0;
      if (entry.conn < CONNS && read_error_next[entry.conn]) begin
        read_error_next[entry.conn] = 0;
        errors_expected[entry.conn]++;
        entry.error = 1;
      end
      reads.push_back(entry);
    end
    arready <= below(100) < 70;

    if (rvalid && rready) begin
      reads[r_pick].sent++;
      if (reads[r_pick].sent == reads[r_pick].beats) begin
        id_busy[reads[r_pick].id] = 0;
        reads.delete(r_pick);
      end
      r_active = 0;
    end
    if (!(rvalid && !rready)) begin
      int candidates[$];
      rvalid <= 1'b0;
      candidates.delete();
      foreach (reads[i])
      if (reads[i].due <= cycle && !(reads[i].conn < CONNS && read_stall[reads[i].conn]))
        candidates.push_back(i);
      if (candidates.size() != 0 && below(100) < ready_percent) begin
        longint unsigned base;
        r_pick = candidates[below(candidates.size())];
        base   = reads[r_pick].addr + 64 * reads[r_pick].sent;
        for (int lane = 0; lane < BEAT_BYTES; lane++) begin
          rdata[8*lane+:8] <= reads[r_pick].error ? 8'd0 : memory.read_byte(base + 64'(lane));
        end
        rid <= AXI_ID_W'(reads[r_pick].id);
        rlast <= reads[r_pick].sent + 1 == reads[r_pick].beats;
        rresp <= reads[r_pick].error ? 2'b10 : 2'b00;
        rvalid <= 1'b1;
      end
    end
  end
end

// NOTICES
always @(posedge clk) begin
  if (!rst_n) begin
    ntc_ready <= 1'b0;
  end else begin
    if (ntc_valid && ntc_ready) begin
      ero_cap_record record;
      record = new();
      record.conn = 32'(ntc.conn);
      record.rtype = ntc.rtype;
      record.status = ntc.status;
      for (int i = 0; i < 11; i++) record.bytes.push_back(ntc.data[8*i+:8]);
      record.first_cycle = cycle;
      record.cycle = cycle;
      if (ntc.rtype inside {CAP_WR_DONE, CAP_FLUSHED, CAP_RETRY}) begin
        bit [63:0] cookie;
        tracked_request item;
        cookie = ntc.data[63:0];
        item   = by_cookie.exists(cookie) ? by_cookie[cookie] : null;
        if (item == null || item.entry.request.conn != int'(ntc.conn) ||
            ntc.data[79:64] != 16'(ntc.conn) || ntc.data[87:80] != 8'(item.entry.request.op) ||
            ntc.status != 0) begin
          fail($sformatf("%s names no accepted request", record.describe()));
        end else if (ntc.rtype == CAP_WR_DONE) begin
          item.done_count++;
          model.notice(record);
        end else if (ntc.rtype == CAP_RETRY) begin
          item.retry_count++;
          item.answer_cycle = cycle;
          if (!item.expect_retry)
            fail($sformatf("%s of a request not over its cap", record.describe()));
        end else begin
          item.flushed_count++;
          item.answer_cycle = cycle;
          if (item.expect_retry) fail($sformatf("%s of a request over its cap", record.describe()));
          if (item.epoch == epoch[item.entry.request.conn] &&
              phase[item.entry.request.conn] == CONN_LIVE)
            fail($sformatf("%s of a connection without a fence", record.describe()));
          if (item.entry.sent) fail($sformatf("%s of a request sent whole", record.describe()));
        end
        notices_seen++;
      end else begin
        fail($sformatf("unexpected %s", record.describe()));
      end
    end
    ntc_ready <= below(100) < ready_percent;
  end
end

always @(posedge clk) begin
  if (rst_n && err_valid) begin
    if (err.code == ERR_AXI_READ && err.fatal && int'(err.conn) < CONNS &&
        errors_expected[int'(err.conn)] != 0) begin
      errors_expected[int'(err.conn)]--;
    end else begin
      fail($sformatf("error report code %0d conn %0d fatal %0d", err.code, err.conn, err.fatal));
    end
  end
end
