// FENCE CASES
localparam longint FENCE_WINDOW = 64;  // cycles a fenced connection's records may still leave
localparam longint SWEEP_CYCLES = longint'(CONTEXTS) / 4;
localparam longint SWEEP_SLACK = 10;  // cycles around the sweep for the waits to be seen
localparam longint QUIESCE_LIMIT = 1000;  // cycles from the last transfer of the connection
localparam longint STEP_LIMIT = 20000;

int fence_step = -1;  // step waiting for its acknowledge, -1 for none
int fence_slot;
longint fence_step_cycle;
longint fenced_busy_cycle;  // last read beat or W beat of the fenced slot
bit exq_offered;  // the exception queue beat on the port was offered before this cycle

function automatic int slot_of(logic [CONN_ID_W-1:0] conn);
  return slot_of_conn.exists(int'(conn)) ? slot_of_conn[int'(conn)] : -1;
endfunction

function automatic void check_fenced_record(int slot);
  check(
      fence_at[slot] == 0 || cycle <= fence_at[slot] + FENCE_WINDOW, $sformatf(
      "record of connection %0d %0d cycles after its mark", slot_conn[slot], cycle - fence_at[slot]
      ));
endfunction

function automatic int held_of(int slot);
  int count = 0;
  for (int i = 0; i < HOLD_SLOTS; i++) begin
    if (dut.u_cap.o_hold_valid[i] && int'(dut.u_cap.o_hold_conn[i]) == slot_conn[slot]) count++;
  end
  return count;
endfunction

// Checks made in the cycle an acknowledge is seen, after the models have taken that cycle's
// transfers
function automatic void check_ack();
  int s = fence_slot;
  check(fence_step >= 0, "fence acknowledge with no step waiting");
  if (fence_step == int'(FS_QUIESCE)) begin
    longint from = (fenced_busy_cycle > fence_step_cycle) ? fenced_busy_cycle : fence_step_cycle;
    foreach (read_slot[i]) begin
      check(read_slot[i] != s, $sformatf(
            "quiesce of connection %0d acknowledged with a read unanswered", slot_conn[s]));
    end
    foreach (aw_q[i]) begin
      check(aw_q[i].slot != s, $sformatf(
            "quiesce of connection %0d acknowledged with W beats unsent", slot_conn[s]));
    end
    check(issued_bursts[s] == planned_bursts[s], $sformatf(
          "quiesce of connection %0d acknowledged with %0d bursts planned and %0d issued",
          slot_conn[s],
          planned_bursts[s],
          issued_bursts[s]
          ));
    if (int'(cycle - from) > quiesce_wait_max) quiesce_wait_max = int'(cycle - from);
    check(cycle - from <= QUIESCE_LIMIT, $sformatf(
          "quiesce acknowledged %0d cycles after the connection's last transfer", cycle - from));
  end
  if (fence_step == int'(FS_SWEEP)) begin
    longint from = (fenced_io_cycle > fence_step_cycle) ? fenced_io_cycle : fence_step_cycle;
    check(conn_out[s] == 0, $sformatf(
          "sweep acknowledged with %0d writes of connection %0d out", conn_out[s], slot_conn[s]));
    foreach (ar_ctx[i]) begin
      check(ar_ctx[i] == null || ar_ctx[i].slot != s, $sformatf(
            "sweep acknowledged with an extent fetch of connection %0d out", slot_conn[s]));
    end
    check(cycle - from >= SWEEP_CYCLES && cycle - from <= SWEEP_CYCLES + SWEEP_SLACK, $sformatf(
          "sweep acknowledged %0d cycles after its start (one row of the banks a cycle is %0d)",
          cycle - from,
          SWEEP_CYCLES
          ));
    check(held_of(s) == 0, "completion of a fenced connection still held after the sweep");
  end
  fence_step = -1;
endfunction

task automatic fence_cycle();
  int s;
  // A record counts as passed to cap when it enters the output FIFO, which cap's backpressure
  // cannot hold back, and to the exception queue when it is first offered.
  if (dut.u_cap.out_push) begin
    cap_rec_t pushed[2];
    pushed[0] = dut.u_cap.out_beat.user.rec0;
    pushed[1] = dut.u_cap.out_beat.user.rec1;
    foreach (pushed[h]) begin
      s = slot_of(pushed[h].conn);
      if (pushed[h].valid && s >= 0) check_fenced_record(s);
    end
  end
  if (exq_valid && !exq_offered) begin
    s = slot_of(exq_conn);
    if (s >= 0) check_fenced_record(s);
  end
  exq_offered = exq_valid && !exq_ready;

  // Bursts are counted where the planner commits them, and none of a marked connection
  // may follow its mark.
  if (dut.u_plan.o_aw_valid) begin
    s = slot_of(CONN_ID_W'(dut.u_plan.d3_conn_r));
    if (s >= 0) begin
      planned_bursts[s]++;
      check(fence_at[s] == 0 || cycle <= fence_at[s] + 1, $sformatf(
            "burst of connection %0d started %0d cycles after its mark",
            slot_conn[s],
            cycle - fence_at[s]
            ));
    end
  end
  // The round-robin pickers register their choice, so a status request may follow the mark by
  // one more cycle. Its pick is dropped in the check stage.
  if (stat_req_valid) begin
    s = slot_of(stat_req_conn);
    check(s < 0 || fence_at[s] == 0 || cycle <= fence_at[s] + 2, $sformatf(
          "connection %0d picked after its mark", stat_req_conn));
  end
  if (rd_valid && rd_ready && rd_req.list == LIST_CTL) begin
    s = slot_of(rd_req.conn);
    check(s < 0 || fence_at[s] == 0 || cycle <= fence_at[s] + 2, $sformatf(
          "control read of connection %0d after its mark", rd_req.conn));
  end
  if (fence_step >= 0 && ((wvalid && wready && aw_q.size() != 0 && aw_q[0].slot == fence_slot) ||
                            (beat_valid && beat_ready && read_cur >= 0 && read_slot[read_cur] == fence_slot))) begin
    fenced_busy_cycle = cycle;
  end
  if (fence_ack) begin
    fence_acks++;
    fence_ack_cycle = cycle;
    check_ack();
  end
  if (dut.u_fence.read_en || dut.u_fence.c_valid_r || dut.u_fence.w_valid_r) begin
    if (dut.u_ctx.setup_fire) sweep_setups++;
    if (|dut.u_ctx.i_close_valid) sweep_closes++;
  end
endtask

// A fence command for one cycle, answered within STEP_LIMIT cycles for the steps that place
// acknowledges
task automatic send_fence(fence_step_e step, int slot);
  fence_cmd <= '{valid: 1'b1, step: step, conn: CONN_ID_W'(slot_conn[slot])};
  if (step == FS_MARK) begin
    fence_at[slot] = cycle;
  end else begin
    fence_step = int'(step);
    fence_slot = slot;
    fence_step_cycle = cycle;
    fenced_busy_cycle = 0;
  end
  @(posedge clk);
  fence_cmd <= '0;
endtask

task automatic wait_ack(string what);
  longint start = cycle;
  while (fence_step >= 0 && cycle - start < STEP_LIMIT) @(posedge clk);
  check(fence_step < 0, $sformatf("%s not acknowledged in %0d cycles", what, STEP_LIMIT));
  fence_step = -1;
endtask

// The receive buffer model frees both lists of a slot, as the flush step does.
function automatic void flush_slot(int s);
  script[s].delete();
  dlist[s].delete();
  clist[s].delete();
  d_avail[s] = 0;
  d_req[s] = 0;
  d_need[s] = 1;
  c_avail[s] = 0;
  c_req[s] = 0;
  c_need[s] = 1;
  d_shown[s] = 0;
  c_shown[s] = 0;
  arrived[s] = 0;
  arrived_ever[s] = 0;
  cvis_off[s].delete();
  cvis_at[s].delete();
  c_bound[s].delete();
  c_vis[s] = 0;
  sqe_acc[s].delete();
  sqe_first_seen[s] = 0;
  exq_acc[s].delete();
  data_records[s] = 0;
  desc_end[s].delete();
  desc_need[s].delete();
  need_events[s] = 0;
endfunction

// Expectations of a fenced slot end with its fence.
function automatic void forget_slot(int s);
  plain_exp[s].delete();
  exq_exp[s].delete();
  for (int i = cmpl_exp.size() - 1; i >= 0; i--) begin
    if (cmpl_exp[i].slot == s) cmpl_exp.delete(i);
  end
  for (int i = err_exp.size() - 1; i >= 0; i--) begin
    if (err_exp[i].conn == slot_conn[s]) err_exp.delete(i);
  end
  foreach (mem_exp[a]) begin
    if (mem_slot[a] == s && !mem_done.exists(a)) mem_exp.delete(a);
  end
  for (int i = live_ctx.size() - 1; i >= 0; i--) begin
    if (live_ctx[i].slot == s) begin
      live_ctx.delete(i);
      swept_contexts++;
    end
  end
endfunction

// A command of one PDU that fills one page-aligned 4 KiB extent
function automatic tb_ctx page_ctx(int slot);
  tb_ctx ctx = new();
  ctx.slot = slot;
  ctx.conn = slot_conn[slot];
  ctx.target = slot_target[slot];
  ctx.length = 4096;
  ctx.base_off = 0;
  ctx.expect_off = 0;
  ctx.ext_len.push_back(4096);
  ctx.ext_addr.push_back(next_region);
  next_region += 64'h1_0000;
  ctx.inline_cnt = 1;
  ctx.list_addr = next_region;
  ctx.single_pdu = 1'b1;
  burst_end_ok[ctx.ext_addr[0]+64'd4096] = 1'b1;
  return ctx;
endfunction

// A command whose only extent is in its list, so its data waits for a fetch
function automatic tb_ctx list_ctx(int slot);
  tb_ctx  ctx = new();
  bytes_t entry;
  ctx.slot = slot;
  ctx.conn = slot_conn[slot];
  ctx.target = slot_target[slot];
  ctx.length = int'(rng.range(200, 3000));
  ctx.base_off = 0;
  ctx.expect_off = 0;
  ctx.ext_len.push_back(ctx.length);
  ctx.ext_addr.push_back(next_region + 64'(rng.range(0, 4095)));
  next_region += 64'h1_0000;
  ctx.inline_cnt = 0;
  ctx.list_addr  = next_region;
  next_region += 64'h1_0000;
  put64(entry, ctx.ext_addr[0]);
  put32(entry, ctx.length);
  put32(entry, 32'hDEAD_BEEF);
  foreach (entry[k]) mem[ctx.list_addr+64'(k)] = entry[k];
  burst_end_ok[ctx.ext_addr[0]+64'(ctx.length)] = 1'b1;
  return ctx;
endfunction

function automatic tb_item setup_item(tb_ctx ctx);
  tb_item item = new();
  item.kind = ITEM_SETUP;
  item.ctx  = ctx;
  return item;
endfunction

// Data of a command and, in the initiator role, the response capsule that completes it
function automatic void command_items(tb_ctx ctx, ref tb_item items[$]);
  data_items(ctx, items, 1'b0, 0);
  if (!ctx.target) begin
    tb_item cqe = new();
    cqe.kind = ITEM_CQE;
    cqe.ctx = ctx;
    cqe.completion = 1'b1;
    cqe.payload = random_bytes(16);
    items.push_back(cqe);
  end
endfunction

// One fence of slot 0 while the other slots carry traffic. Its first command writes a 4 KiB
// page whose write responses are held back, and the mark is sent during that burst while the
// command's response capsule is held. With fetch set, the slot's second command waits for an
// extent fetch that is held back too, and the mark follows that fetch. Quiesce, sweep and a
// new enable follow. Afterwards data naming a swept context must find none, while a context of
// a live slot that was set up before the sweep still takes its data, as does one set up
// while the sweep runs.
task automatic run_fence(bit fetch);
  tb_ctx first;
  tb_ctx second;
  tb_ctx kept;
  tb_ctx meet;
  tb_ctx swept[$];
  tb_item items[$];
  longint start;
  bit found;
  int acks;
  int setups;

  choose_slots(1'b1);
  slot_target[0] = 1'b0;
  set_glb(4, 4096, 4);
  start_phase(fetch ? "fence_fetch" : "fence");
  stall_slot  = 0;
  stall_until = 64'h7FFF_FFFF_FFFF_FFFF;

  // Slot 0: two contexts that stay open, then the commands above
  for (int i = 0; i < 2; i++) begin
    tb_ctx open_ctx = new_ctx(0, 1'b0, int'(rng.range(100, 3000)));
    swept.push_back(open_ctx);
    items.push_back(setup_item(open_ctx));
  end
  first  = page_ctx(0);
  second = fetch ? list_ctx(0) : page_ctx(0);
  swept.push_back(first);
  swept.push_back(second);
  items.push_back(setup_item(first));
  items.push_back(setup_item(second));
  command_items(first, items);
  // Capsules, fragmented SQEs and raw records are on their way when the mark comes.
  for (int i = 0; i < 40; i++) begin
    tb_item rec = new();
    int pick = int'(rng.range(0, 2));
    rec.kind = (pick == 0) ? ITEM_R2T : (pick == 1) ? ITEM_RAW : ITEM_CQE;
    rec.payload = random_bytes(16);
    if (rec.kind == ITEM_CQE) begin
      rec.plain_cid   = (TB_PLAIN_GEN << 12) | int'(rng.range(0, 4095));
      rec.payload[12] = rec.plain_cid[7:0];
      rec.payload[13] = rec.plain_cid[15:8];
    end
    if (rec.kind == ITEM_RAW) begin
      int unsigned plen = int'(rng.range(70, 250));
      rec.payload = random_bytes(plen);
      rec.payload[0] = TB_REC_RAW;
      rec.payload[1] = 8'h00;
      rec.payload[4] = plen[7:0];
      rec.payload[5] = plen[15:8];
      rec.payload[6] = 0;
      rec.payload[7] = 0;
    end
    items.push_back(rec);
  end
  for (int i = 0; i < 3; i++) begin
    tb_item sqe = new();
    sqe.kind = ITEM_SQE;
    sqe.payload = random_bytes(64 + int'(rng.range(300, 700)));
    items.insert(items.size() - 10 * i, sqe);
  end
  command_items(second, items);
  foreach (items[k]) script[0].push_back(items[k]);
  if (fetch) begin
    fetch_hold_ctx   = second;
    fetch_hold_until = 64'h7FFF_FFFF_FFFF_FFFF;
  end

  // Slot 1 sets up a context now and sends its data after the sweep.
  kept = new_ctx(1, slot_target[1], int'(rng.range(100, 3000)));
  script[1].push_back(setup_item(kept));
  // Raw records of the fenced slot alone fill the exception queue, which is held off until
  // after the mark.
  for (int s = 1; s < SLOTS; s++) begin
    gen_slot(s, 10, 0, 1'b0);
    for (int i = script[s].size() - 1; i >= 0; i--) begin
      if (script[s][i].kind == ITEM_RAW) script[s].delete(i);
    end
  end
  exq_block_until = 64'h7FFF_FFFF_FFFF_FFFF;

  // Mark
  start = cycle;
  found = 1'b0;
  while (!found && cycle - start < STEP_LIMIT) begin
    @(posedge clk);
    if (fetch) begin
      foreach (ar_ctx[i]) found |= ar_ctx[i] == second;
      found &= conn_out[0] != 0;
    end else begin
      foreach (aw_q[i]) begin
        found |= aw_q[i].ctx == first && aw_q[i].beats == 64 && aw_q[i].seen > 0 &&
              aw_q[i].seen < aw_q[i].beats;
      end
      found &= held_of(0) != 0;
    end
  end
  check(found,
        fetch ? "the extent fetch of the fenced slot was never issued" :
                  "no 4 KiB burst of the fenced slot with its completion held");
  // Cap and the exception queue stall over the fence's first cycles, so records that were not
  // dropped would be seen passing late.
  cap_stall_until = cycle + FENCE_WINDOW + 40;
  exq_block_until = cap_stall_until;
  send_fence(FS_MARK, 0);
  slot_faulted[0] = 1'b1;
  script[0].delete();
  fences_run++;
  // Quiesce follows at once, while the burst's last W beats wait in a W channel that is rarely
  // ready, and the held completion must be gone once the fence has been open for its window.
  repeat (int'(rng.range(0, 3))) @(posedge clk);
  acks = fence_acks;
  w_slow_until = cycle + 300;
  send_fence(FS_QUIESCE, 0);
  while (cycle < fence_at[0] + FENCE_WINDOW) @(posedge clk);
  check(held_of(0) == 0, "held completion of the fenced slot not dropped");
  wait_ack("quiesce");

  // The buffer's flush step
  flush_slot(0);

  // Sweep. The held responses and fetch return later, and the sweep waits for them.
  repeat (int'(rng.range(2, 10))) @(posedge clk);
  send_fence(FS_SWEEP, 0);
  repeat (int'(rng.range(100, 400))) @(posedge clk);
  check(fence_step >= 0, "sweep acknowledged while writes or a fetch of the connection were out");
  stall_until = cycle + 20;
  for (int id = 0; id < 64; id++) begin
    foreach (b_q[id][k]) begin
      if (b_q[id][k].slot == 0 && b_q[id][k].ready > stall_until) b_q[id][k].ready = stall_until;
    end
  end
  if (fetch) begin
    fetch_hold_until = stall_until + longint'(rng.range(1, 200));
    foreach (ar_ctx[i]) begin
      if (ar_ctx[i] == second) ar_at[i] = fetch_hold_until;
    end
  end

  // A setup of a live slot meets the sweep
  setups = sweep_setups;
  start  = cycle;
  while (fence_step >= 0 && !dut.u_fence.read_en && cycle - start < STEP_LIMIT) @(posedge clk);
  if (SLOTS > 2) begin
    tb_item more[$];
    meet = new_ctx(2, slot_target[2], int'(rng.range(100, 3000)));
    script[2].push_front(setup_item(meet));
    command_items(meet, more);
    foreach (more[k]) script[2].push_back(more[k]);
  end
  wait_ack("sweep");
  acks = fence_acks - acks;
  check(acks == 2, $sformatf("%0d acknowledges for two steps", acks));
  // At the small size the sweep is over before a setup can reach it.
  check(SWEEP_CYCLES < 256 || sweep_setups > setups, "no context setup met the sweep");

  // A new enable of the slot starts it afresh.
  forget_slot(0);
  flush_slot(0);
  stall_slot = -1;
  fetch_hold_ctx = null;
  begin
    cfg_wr_t off;
    cfg_wr_t on;
    off = '0;
    off.conn = CONN_ID_W'(slot_conn[0]);
    on = off;
    on.mode.enable = 1'b1;
    on.mode.role = ROLE_INITIATOR;
    cfg_q.push_back(off);
    cfg_q.push_back(on);
    while (cfg_q.size() != 0) @(posedge clk);
    repeat (2) @(posedge clk);
  end
  fence_at[0] = 0;
  slot_faulted[0] = 1'b0;
  gen_slot(0, 4, 0, 1'b0);
  begin
    tb_item stale = new();
    int which = int'(rng.range(0, 1));
    stale.kind = ITEM_DATA;
    stale.ctx = swept[which];
    stale.datao = stale.ctx.base_off;
    stale.payload = random_bytes(int'(rng.range(1, 64)));
    stale.last_pdu = 1'b1;
    stale.tag_case = TAG_SWEPT;
    script[0].push_back(stale);
  end

  // The context of slot 1 set up before the sweep still takes its data.
  items.delete();
  command_items(kept, items);
  foreach (items[k]) script[1].push_back(items[k]);
  finish_phase();
  check(slot_faulted[0], "data naming a swept context found one");
  check(kept.cmpl_seen, "context set up before the sweep lost its completion");
  check(SLOTS <= 2 || meet.cmpl_seen, "context set up during the sweep lost its completion");
endtask
