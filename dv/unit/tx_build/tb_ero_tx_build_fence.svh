// FENCE CHECKS
function automatic int unsigned region_conn(longint unsigned address);
  return int'(address / REGION_BYTES);
endfunction

function automatic void track(ero_tx_expected_request entry);
  tracked_request item;
  item = new();
  item.entry = entry;
  item.epoch = epoch[entry.request.conn];
  if (by_cookie.exists(entry.request.cookie))
    fail($sformatf("cookie %h used twice", entry.request.cookie));
  by_cookie[entry.request.cookie] = item;
  tracked.push_back(item);
endfunction

// A request sent whole gets CAP_WR_DONE when it asked for one, and every other request of a
// dropped connection gets exactly one CAP_FLUSHED.
function automatic void check_answers(int unsigned conn, int unsigned which, bit dropped,
                                      bit report);
  int unsigned whole;
  int unsigned flushed;
  whole   = 0;
  flushed = 0;
  foreach (tracked[i]) begin
    tracked_request item;
    item = tracked[i];
    if (item.entry.request.conn != conn || item.epoch != which) continue;
    if (item.expect_retry) begin
      if (item.retry_count != 1 || item.flushed_count != 0 || item.done_count != 0)
        fail($sformatf(
             "conn %0d cookie %h over its cap with %0d CAP_RETRY, %0d CAP_FLUSHED, %0d CAP_WR_DONE",
             conn,
             item.entry.request.cookie,
             item.retry_count,
             item.flushed_count,
             item.done_count
             ));
      continue;
    end
    if (item.retry_count != 0)
      fail($sformatf(
           "conn %0d cookie %h accepted and returned as CAP_RETRY", conn, item.entry.request.cookie
           ));
    if (item.entry.sent) whole++;
    else flushed++;
    if (item.entry.sent) begin
      if (item.flushed_count != 0)
        fail($sformatf("conn %0d cookie %h sent whole and flushed", conn, item.entry.request.cookie
             ));
      if (item.done_count != (item.entry.request.notify ? 1 : 0))
        fail($sformatf(
             "conn %0d cookie %h sent whole with %0d CAP_WR_DONE",
             conn,
             item.entry.request.cookie,
             item.done_count
             ));
    end else if (dropped) begin
      if (item.flushed_count != 1 || item.done_count != 0)
        fail($sformatf(
             "conn %0d cookie %h dropped with %0d CAP_FLUSHED and %0d CAP_WR_DONE",
             conn,
             item.entry.request.cookie,
             item.flushed_count,
             item.done_count
             ));
    end else begin
      fail($sformatf("conn %0d cookie %h never sent", conn, item.entry.request.cookie));
    end
  end
  if (report)
    $display(
        "tb_ero_tx_build: conn %0d dropped: %0d requests sent whole, %0d flushed%s",
        conn,
        whole,
        flushed,
        blocked_at_mark[conn] ? ", blocked at the mark" : ""
    );
endfunction

// The model forgets what the drop took: PDUs not sent whole, and notices of requests not sent.
function automatic void forget_dropped(int unsigned conn);
  ero_tx_connection_model state;
  ero_tx_expected_request kept  [$];
  state = model.connection(conn);
  state.slots.delete();
  state.pdus.delete();
  state.requests.delete();
  foreach (state.notices[i]) if (state.notices[i].sent) kept.push_back(state.notices[i]);
  state.notices = kept;
  state.queued_bytes = state.sent_bytes;
  state.head_started = 1'b0;
  streams[conn].delete();
endfunction

// FENCES
// The testbench stands in for the fence sequencer: mark, quiesce, then drop, each step on the
// bus for one cycle. Intake's and the scheduler's acknowledges are waited for within a bound;
// the builder's acknowledge is checked.
task automatic fence_step(fence_step_e step, int unsigned conn);
  @(posedge clk);
  fence.valid <= 1'b1;
  fence.step  <= step;
  fence.conn  <= CONN_ID_W'(conn);
  @(posedge clk);
  fence.valid <= 1'b0;
endtask

function automatic bit reads_outstanding(int unsigned conn);
  foreach (reads[i]) if (reads[i].conn == conn) return 1'b1;
  return 1'b0;
endfunction

// A stalled read is released after the drop step (hold) or before it (early), when its job
// becomes ready while the connection is fenced.
typedef enum {
  STALL_NONE,
  STALL_HOLD_DROP,
  STALL_EARLY
} stall_e;

task automatic mark_fence(int unsigned conn);
  phase[conn] = CONN_FENCED;
  bytes_after_mark[conn] = 0;
  blocked_at_mark[conn] = blocked[conn];
  mark_cycle[conn] = cycle;
  mark_beats[conn] = sent_beats;
  fence_step(FS_MARK, conn);
endtask

task automatic run_fence(int unsigned conn, stall_e stall, bit hold_tx);
  int unsigned acks;
  int unsigned waited;

  mark_fence(conn);

  // A request being taken on wr is finished first, as the wr port would.
  while (current != null && current.conn == conn) @(posedge clk);
  acks = intake_acks;
  fence_step(FS_QUIESCE, conn);
  waited = 0;
  while (intake_acks == acks && waited < 500) begin
    @(posedge clk);
    waited++;
  end
  if (intake_acks == acks) fail($sformatf("conn %0d: no intake acknowledge", conn));
  finish_fence(conn, stall, hold_tx);
endtask

// The flush and the sweep pass, then the drop step, and the connection is disabled and enabled.
task automatic finish_fence(int unsigned conn, stall_e stall, bit hold_tx);
  int unsigned acks;
  int unsigned sched_start;
  int unsigned waited;

  repeat (SEQUENCE_GAP / 3) @(posedge clk);
  if (stall == STALL_EARLY) read_stall[conn] = 0;
  repeat (SEQUENCE_GAP - SEQUENCE_GAP / 3) @(posedge clk);

  acks = build_acks;
  sched_start = sched_acks;
  drops_sent++;
  fence_step(FS_TXDROP, conn);
  if (stall == STALL_HOLD_DROP) begin
    if (!reads_outstanding(conn)) fail($sformatf("conn %0d: no stalled read at the drop", conn));
    repeat (STALL_HOLD) begin
      @(posedge clk);
      if (build_acks != acks)
        fail($sformatf("conn %0d: drop acknowledged over a stalled read", conn));
    end
    read_stall[conn] = 0;
  end
  if (hold_tx) begin
    if (!(in_segment && segment_conn == conn))
      fail($sformatf("conn %0d: no segment open on tx at the drop", conn));
    repeat (STALL_HOLD) begin
      @(posedge clk);
      if (build_acks != acks)
        fail($sformatf("conn %0d: drop acknowledged with its segment held on tx", conn));
    end
    // tx then runs slowly, so the segment's beats are still queued when its jobs have left.
    tx_slow = 1;
    tx_hold = 0;
  end
  waited = 0;
  while (build_acks == acks && waited < FENCE_WAIT) begin
    @(posedge clk);
    waited++;
  end
  tx_slow = 0;
  if (build_acks == acks) begin
    fail($sformatf("conn %0d: no builder acknowledge %0d cycles after the drop", conn, waited));
    return;
  end
  if (in_segment && segment_conn == conn)
    fail($sformatf("conn %0d: drop acknowledged inside a segment", conn));
  if (reads_outstanding(conn))
    fail($sformatf("conn %0d: drop acknowledged with a read outstanding", conn));
  phase[conn] = CONN_DROPPED;
  forget_dropped(conn);
  repeat (1) @(posedge clk);
  if (build_acks != acks + 1)
    fail($sformatf("conn %0d: %0d builder acknowledges", conn, build_acks - acks));

  // Notices still in the merge reach the port, then the answers are checked and the
  // connection is enabled again with a fresh window.
  repeat (300) @(posedge clk);
  if (sched_acks != sched_start + 1)
    fail($sformatf("conn %0d: %0d scheduler acknowledges", conn, sched_acks - sched_start));
  check_answers(conn, epoch[conn], 1'b1, 1'b1);
  modes[conn].enable = 0;
  configure(conn, modes[conn]);
  repeat (8) @(posedge clk);
  modes[conn].enable = 1;
  configure(conn, modes[conn]);
  window[conn] = 0;
  epoch[conn]++;
  phase[conn] = CONN_LIVE;
endtask

// Five cases while the other connections keep sending: requests queued behind a closed window,
// jobs waiting on stalled reads, a segment in progress at the mark, a read error, and jobs
// whose reads return after the mark.
task automatic run_fences();
  int unsigned first;
  int unsigned conn;
  int unsigned waited;
  int unsigned queued;

  first = below(CONNS);
  repeat (3000) @(posedge clk);

  conn = first;
  credit_stop[conn] = 1;
  repeat (2500) @(posedge clk);
  queued = 0;
  foreach (tracked[i])
    if (tracked[i].entry.request.conn == conn && tracked[i].epoch == epoch[conn] &&
      !tracked[i].entry.sent)
      queued++;
  if (queued == 0) fail($sformatf("conn %0d: no request queued behind the window", conn));
  $display("tb_ero_tx_build: fence of conn %0d with %0d requests queued", conn, queued);
  run_fence(conn, STALL_NONE, 0);
  credit_stop[conn] = 0;
  repeat (500) @(posedge clk);

  conn = (first + 1) % CONNS;
  read_stall[conn] = 1;
  waited = 0;
  while (!reads_outstanding(
      conn
  ) && waited < FENCE_WAIT) begin
    @(posedge clk);
    waited++;
  end
  if (waited >= FENCE_WAIT) fail($sformatf("conn %0d: no read to stall", conn));
  repeat (300) @(posedge clk);
  $display("tb_ero_tx_build: fence of conn %0d with its reads stalled", conn);
  run_fence(conn, STALL_HOLD_DROP, 0);
  repeat (500) @(posedge clk);

  conn   = (first + 2) % CONNS;
  waited = 0;
  // The segment has just begun on tx and its next beat is not its last, so it goes on at or after
  // the mark.
  do begin
    @(negedge clk);
    waited++;
  end while (!(in_segment && segment_conn == conn && segment_bytes <= 128 && tx_tvalid &&
               int'(tx_tuser.conn) == conn && !tx_tlast) && waited < FENCE_WAIT);
  if (waited >= FENCE_WAIT) fail($sformatf("conn %0d: no segment in progress found", conn));
  // tx then stops, so the segment is still open when the drop step comes.
  tx_hold = 1;
  $display("tb_ero_tx_build: fence of conn %0d in a segment", conn);
  run_fence(conn, STALL_NONE, 1);
  if (bytes_after_mark[conn] == 0)
    fail($sformatf("conn %0d: the segment at the mark sent nothing after it", conn));
  repeat (500) @(posedge clk);

  conn = (first + 3) % CONNS;
  read_error_next[conn] = 1;
  waited = 0;
  while ((read_error_next[conn] || errors_expected[conn] != 0) && waited < FENCE_WAIT) begin
    @(posedge clk);
    waited++;
  end
  if (read_error_next[conn] || errors_expected[conn] != 0)
    fail($sformatf("conn %0d: no read error reported", conn));
  $display("tb_ero_tx_build: fence of conn %0d after a read error", conn);
  run_fence(conn, STALL_NONE, 0);
  repeat (500) @(posedge clk);

  conn = first;
  read_stall[conn] = 1;
  waited = 0;
  while (!reads_outstanding(
      conn
  ) && waited < FENCE_WAIT) begin
    @(posedge clk);
    waited++;
  end
  if (waited >= FENCE_WAIT) fail($sformatf("conn %0d: no read to stall", conn));
  repeat (300) @(posedge clk);
  $display("tb_ero_tx_build: fence of conn %0d with its reads returning after the mark", conn);
  run_fence(conn, STALL_EARLY, 0);
  fences_done = 1;
endtask
