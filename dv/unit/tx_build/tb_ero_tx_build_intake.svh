// INTAKE VERDICTS
// Intake's answer to each request is predicted from the work request rules, with each
// connection's pool count kept from accepted headers and retires.
localparam int POOL_CAP_PROBE = 12;  // per-connection pool cap of the intake fence test
localparam int QUIESCE_HOLD = 300;  // cycles the last beat is held back after FS_QUIESCE
localparam int QUIESCE_WAIT = 500;  // cycles from the last beat to intake's acknowledge
localparam int RETURN_BOUND = 64;  // cycles from a returned request's last beat to its notice

typedef enum {
  VERDICT_ACCEPT,
  VERDICT_RETRY,
  VERDICT_FLUSH
} verdict_e;

typedef struct {
  bit [15:0] tag;
  longint unsigned base;
  longint unsigned length;
} setup_t;

verdict_e header_verdict;  // of the request on wr
bit retry_state[CONNS];
int pool_count[CONNS];
int unsigned ready_expected[CONNS];
int unsigned ready_seen[CONNS];
setup_t setups_expected[CONNS][$];
tracked_request returned[$];  // flushed or retried, for the notice bound

// A returned request is tracked from its verdict, because its notice can leave before its last
// beat is taken.
function automatic void track_returned(ero_work_request request, bit retry);
  tracked_request item;
  item = new();
  item.entry = new();
  item.entry.request = request;
  item.epoch = epoch[request.conn];
  item.expect_retry = retry;
  if (by_cookie.exists(request.cookie)) fail($sformatf("cookie %h used twice", request.cookie));
  by_cookie[request.cookie] = item;
  tracked.push_back(item);
  returned.push_back(item);
endfunction

function automatic void intake_header(ero_work_request request);
  int unsigned conn;
  conn = request.conn;
  if (intake_marked[conn]) begin
    header_verdict = VERDICT_FLUSH;
  end else if (retry_state[conn] && !request.restart) begin
    header_verdict = VERDICT_RETRY;
  end else if (pool_count[conn] >= int'(glb.pool_cap)) begin
    header_verdict = VERDICT_RETRY;
    retry_state[conn] = 1'b1;
  end else begin
    header_verdict = VERDICT_ACCEPT;
    retry_state[conn] = 1'b0;
    pool_count[conn]++;
  end
  if (header_verdict != VERDICT_ACCEPT) track_returned(request, header_verdict == VERDICT_RETRY);
endfunction

// A request accepted at its header and marked by its last beat gives its entry back.
function automatic void intake_last(ero_work_request request);
  int unsigned conn;
  conn = request.conn;
  request.accepted = cycle;
  if (header_verdict == VERDICT_ACCEPT && intake_marked[conn]) begin
    pool_count[conn]--;
    header_verdict = VERDICT_FLUSH;
    track_returned(request, 1'b0);
  end

  if (header_verdict == VERDICT_ACCEPT) begin
    track(model.submit(request, modes[conn]));
    ready_expected[conn]++;
    if (request.op == WR_R2T) begin
      setups_expected[conn].push_back('{request.ttag, 64'(request.data_off), 64'(request.data_len)
                                      });
    end else if (request.op == WR_CAPSULE_CMD && request.context_setup) begin
      setups_expected[conn].push_back('{request.cccid, 64'd0, 64'(request.data_len)});
    end
  end
endfunction

// CONTEXT AND READY PORTS
always @(posedge clk) begin
  if (rst_n && test_name == "fence_intake") begin
    if (ctx_valid && ctx_ready) begin
      int unsigned conn;
      conn = int'(ctx.conn);
      if (conn >= CONNS || setups_expected[conn].size() == 0) begin
        fail($sformatf(
             "context setup of conn %0d index %0d with no accepted request", ctx.conn, ctx.index));
      end else begin
        setup_t expected;
        expected = setups_expected[conn].pop_front();
        if (ctx.index != expected.tag[CTX_ID_W-1:0] || ctx.gen != expected.tag[TAG_W-1:CTX_ID_W] ||
            longint'(ctx.base_off) != expected.base || longint'(ctx.length) != expected.length)
          fail($sformatf(
               "conn %0d context setup index %0d gen %0d from %0d for %0d, expected tag %h from %0d for %0d",
               conn,
               ctx.index,
               ctx.gen,
               ctx.base_off,
               ctx.length,
               expected.tag,
               expected.base,
               expected.length
               ));
      end
    end

    if (ready_valid && int'(ready_conn) < CONNS) begin
      ready_seen[int'(ready_conn)]++;
      if (ready_seen[int'(ready_conn)] > ready_expected[int'(ready_conn)])
        fail($sformatf(
             "ready event of conn %0d entry %0d for no accepted request", ready_conn, ready_entry));
    end

    if (retire_valid && retire_ready && int'(retire_conn) < CONNS) begin
      if (pool_count[int'(retire_conn)] == 0)
        fail($sformatf("retire of conn %0d, which holds no entry", retire_conn));
      else pool_count[int'(retire_conn)]--;
    end
  end
end

// STEPS
task automatic wait_wr_idle();
  int unsigned waited;
  waited = 0;
  while ((pending.size() != 0 || current != null) && waited < FENCE_WAIT) begin
    @(posedge clk);
    waited++;
  end
  if (waited >= FENCE_WAIT) fail("wr does not take the queued requests");
endtask

// Every accepted request of the connection has raised its ready event and its setup.
task automatic wait_raised(int unsigned conn);
  int unsigned waited;
  waited = 0;
  while ((ready_seen[conn] != ready_expected[conn] || setups_expected[conn].size() != 0) &&
         waited < 1000) begin
    @(posedge clk);
    waited++;
  end
  if (ready_seen[conn] != ready_expected[conn])
    fail($sformatf(
         "conn %0d: %0d ready events for %0d accepted requests",
         conn,
         ready_seen[conn],
         ready_expected[conn]
         ));
  if (setups_expected[conn].size() != 0)
    fail($sformatf("conn %0d: %0d context setups missing", conn, setups_expected[conn].size()));
endtask

task automatic wait_sent(int unsigned conn);
  int unsigned waited;
  waited = 0;
  while (model.owed_bytes(
      conn
  ) != 0 && waited < FENCE_WAIT) begin
    @(posedge clk);
    waited++;
  end
  if (model.owed_bytes(conn) != 0) fail($sformatf("conn %0d: queued PDUs not sent", conn));
endtask

// Each returned request got its notice soon after its last beat.
task automatic check_returned();
  repeat (RETURN_BOUND + 8) @(posedge clk);
  foreach (returned[i]) begin
    tracked_request item;
    item = returned[i];
    if (item.answer_cycle == 0)
      fail($sformatf(
           "conn %0d cookie %h returned without a notice",
           item.entry.request.conn,
           item.entry.request.cookie
           ));
    else if (item.answer_cycle > item.entry.request.accepted + longint'(RETURN_BOUND))
      fail($sformatf(
           "conn %0d cookie %h returned %0d cycles after its last beat",
           item.entry.request.conn,
           item.entry.request.cookie,
           item.answer_cycle - item.entry.request.accepted
           ));
  end
  returned.delete();
endtask

function automatic ero_work_request one_beat_request(int unsigned conn);
  ero_work_request request;
  request = make_request(conn, 3);
  request.data_len = 32'(1 + below(200));
  return request;
endfunction

// Requests of the other connection, with no context setup
function automatic ero_work_request other_request(int unsigned conn);
  int unsigned kinds[4] = '{0, 2, 3, 5};
  return make_request(conn, kinds[below(4)]);
endfunction

function automatic void verdicts_enable(int unsigned conn);
  intake_marked[conn] = 1'b0;
  retry_state[conn]   = 1'b0;
endfunction

// The request's header is taken, then its beat at hold_beat waits over the mark and FS_QUIESCE.
task automatic fence_straddle(int unsigned conn, int unsigned other, ero_work_request held,
                              int unsigned hold_beat);
  int unsigned acks;
  int unsigned waited;
  int unsigned seen_before;

  // Two requests queued behind a closed window, and the other connection busy
  credit_stop[conn] = 1;
  pending.push_back(make_request(conn, 0));
  pending.push_back(other_request(other));
  pending.push_back(one_beat_request(conn));
  pending.push_back(other_request(other));
  wait_wr_idle();
  wait_raised(conn);
  seen_before = ready_seen[conn];

  wr_hold = 1;
  wr_hold_beat = hold_beat;
  pending.push_back(held);
  waited = 0;
  while (!(current == held && beat_index == hold_beat) && waited < 1000) begin
    @(posedge clk);
    waited++;
  end
  if (waited >= 1000) fail($sformatf("conn %0d: header of the held request not taken", conn));
  repeat (5) @(posedge clk);
  $display("tb_ero_tx_build: fence of conn %0d over a %s held at beat %0d", conn, held.op.name(),
           hold_beat);

  mark_fence(conn);
  acks = intake_acks;
  fence_step(FS_QUIESCE, conn);
  repeat (QUIESCE_HOLD) begin
    @(posedge clk);
    if (intake_acks != acks) begin
      fail($sformatf("conn %0d: FS_QUIESCE acknowledged with beat %0d held back", conn, hold_beat));
      break;
    end
  end

  // Requests of both connections follow the late beat.
  pending.push_back(one_beat_request(conn));
  pending.push_back(other_request(other));
  pending.push_back(one_beat_request(conn));
  pending.push_back(other_request(other));
  pending.push_back(other_request(other));
  wr_hold = 0;
  waited  = 0;
  while (intake_acks == acks && waited < QUIESCE_HOLD + QUIESCE_WAIT) begin
    @(posedge clk);
    waited++;
  end
  if (intake_acks == acks) fail($sformatf("conn %0d: no intake acknowledge", conn));
  else if (held.accepted == 0 || intake_ack_cycle <= longint'(held.accepted))
    fail($sformatf(
         "conn %0d: FS_QUIESCE acknowledged at cycle %0d, last beat taken at %0d",
         conn,
         intake_ack_cycle,
         held.accepted
         ));
  if (intake_acks > acks + 1)
    fail($sformatf("conn %0d: %0d intake acknowledges", conn, intake_acks - acks));

  wait_wr_idle();
  check_returned();
  wait_raised(other);
  if (ready_seen[conn] != seen_before)
    fail($sformatf("conn %0d: %0d ready events after the mark", conn, ready_seen[conn] - seen_before
         ));
  finish_fence(conn, STALL_NONE, 0);
  if (ready_seen[conn] != seen_before) fail($sformatf("conn %0d: ready event at the drop", conn));
  verdicts_enable(conn);
  wait_sent(other);
endtask

// The other connection streams over the mark with requests of the connection between its own.
task automatic fence_stream(int unsigned conn, int unsigned other);
  int unsigned acks;
  int unsigned waited;
  longint start;

  start = cycle;
  // The other connection stays well below its pool cap, so its verdicts do not hang on when a
  // retire reaches intake's count.
  for (int i = 0; i < 8; i++) begin
    pending.push_back(other_request(other));
    if (i % 2 == 1) pending.push_back(one_beat_request(conn));
  end
  repeat (4 + below(12)) @(posedge clk);
  $display("tb_ero_tx_build: fence of conn %0d in a stream of conn %0d", conn, other);
  mark_fence(conn);
  acks = intake_acks;
  fence_step(FS_QUIESCE, conn);
  wait_wr_idle();
  waited = 0;
  while (intake_acks == acks && waited < QUIESCE_WAIT) begin
    @(posedge clk);
    waited++;
  end
  if (intake_acks == acks) fail($sformatf("conn %0d: no intake acknowledge", conn));
  check_returned();
  wait_raised(other);

  // Both connections must have had requests taken on each side of the mark.
  begin
    int unsigned early[2];
    int unsigned late [2];
    early = '{0, 0};
    late  = '{0, 0};
    foreach (tracked[i]) begin
      ero_work_request request;
      int unsigned which;
      request = tracked[i].entry.request;
      if (!(request.conn inside {conn, other}) || tracked[i].epoch != epoch[request.conn]) continue;
      if (request.accepted < start) continue;
      which = (request.conn == conn) ? 0 : 1;
      if (request.accepted >= longint'(intake_mark_cycle[conn])) late[which]++;
      else early[which]++;
    end
    $display(
        "tb_ero_tx_build: conn %0d took %0d requests before its mark and %0d after, conn %0d %0d and %0d",
        conn, early[0], late[0], other, early[1], late[1]);
    if (early[0] == 0 || late[0] == 0 || early[1] == 0 || late[1] == 0)
      fail($sformatf("conn %0d: the stream does not straddle the mark", conn));
  end
  finish_fence(conn, STALL_NONE, 0);
  verdicts_enable(conn);
  wait_sent(other);
endtask

// After the enable the connection fills its pool cap without a window, one of them with a context
// setup, and the next request is returned. With open_window, the window then opens and a request
// with RESTART is taken.
task automatic pool_probe(int unsigned conn, bit open_window);
  ero_work_request request;

  if (retry_state[conn] || pool_count[conn] != 0)
    fail($sformatf("conn %0d: model holds %0d entries after the enable", conn, pool_count[conn]));
  credit_stop[conn] = 1;
  for (int i = 0; i < POOL_CAP_PROBE - 1; i++) pending.push_back(one_beat_request(conn));
  request = make_request(conn, 4);
  request.context_setup = 1;
  request.data_len = 32'(4096);
  request.inline_extents.delete();
  request.add_inline_extent(64'h2000, 4096);
  pending.push_back(request);
  pending.push_back(one_beat_request(conn));
  wait_wr_idle();
  wait_raised(conn);
  check_returned();
  if (!retry_state[conn]) fail($sformatf("conn %0d: pool cap not reached in the probe", conn));
  if (!open_window) return;

  credit_stop[conn] = 0;
  wait_sent(conn);
  request = one_beat_request(conn);
  request.restart = 1;
  pending.push_back(request);
  wait_wr_idle();
  wait_raised(conn);
  wait_sent(conn);
endtask

task automatic run_fence_intake();
  int unsigned conn;
  int unsigned other;
  ero_work_request held;

  conn  = below(CONNS);
  other = (conn + 1) % CONNS;
  repeat (200) @(posedge clk);

  held = make_request(conn, 1);
  fence_straddle(conn, other, held, 1);
  pool_probe(conn, 1);

  held = make_request(conn, 4);
  held.context_setup = 1;
  held.data_len = 32'(4096);
  held.inline_extents.delete();
  held.add_inline_extent(64'h2000, 4096);
  fence_straddle(conn, other, held, 1 + below(2));

  // The connection is at its pool cap and returning requests when the third fence comes.
  pool_probe(conn, 0);
  fence_stream(conn, other);
  pool_probe(conn, 1);

  credit_stop[conn] = 0;
  fences_done = 1;
endtask
