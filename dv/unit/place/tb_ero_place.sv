// Unit testbench of the placement unit.
module tb_ero_place;
  import ero_pkg::*;
  import ero_model_pkg::*;
  import tb_ero_place_pkg::*;

  parameter int CONNS = 1024;
  parameter int CONTEXTS = 4096;
  parameter int RANDOM_PHASES = 12;
  localparam int SLOTS = (CONNS < 16) ? CONNS : 16;
  localparam int HOLD_SLOTS = (CONNS < 16) ? 8 : 32;  // a small store is filled at small size
  localparam longint PHASE_LIMIT = 60000;  // cycles a phase may take
  localparam longint WATCHDOG_CYCLES = 2_000_000;
  localparam int THROUGHPUT_CQES = 96;  // response capsules queued per connection
  // Place's share of the capsule latency, from the ready bit of the control list to the first
  // beat on cap, and from the write response that releases a held completion. The buffer model
  // answers a read after BUFFER_READ_CYCLES in the phases that measure it, as the buffer does.
  localparam int PLACE_LATENCY = 11;
  localparam int BUFFER_READ_CYCLES = 6;

  // CLOCK, RESET AND WATCHDOG
  logic   clk;
  logic   rst_n;
  longint cycle = 0;

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle >= WATCHDOG_CYCLES) begin
      $display("FAIL tb_ero_place: watchdog at cycle %0d", cycle);
      $fatal(1, "watchdog");
    end
  end

  // DUT
  logic [CONNS-1:0] rdy_data;
  logic [CONNS-1:0] rdy_ctl;
  logic stat_req_valid;
  logic [CONN_ID_W-1:0] stat_req_conn;
  logic stat_valid;
  rxb_stat_t stat;
  logic rd_valid;
  logic rd_ready;
  rxb_rd_req_t rd_req;
  logic beat_valid;
  logic beat_ready;
  rxb_rd_beat_t beat;
  logic need_valid;
  rxb_need_t need;
  logic awvalid;
  logic awready;
  logic [AXI_ID_W-1:0] awid;
  logic [ADDR_W-1:0] awaddr;
  logic [7:0] awlen;
  logic [2:0] awsize;
  logic [1:0] awburst;
  logic wvalid;
  logic wready;
  logic [BEAT_W-1:0] wdata;
  logic [BEAT_BYTES-1:0] wstrb;
  logic wlast;
  logic bvalid;
  logic bready;
  logic [AXI_ID_W-1:0] bid;
  logic [1:0] bresp;
  logic arvalid;
  logic arready;
  logic [AXI_ID_W-1:0] arid;
  logic [ADDR_W-1:0] araddr;
  logic [7:0] arlen;
  logic [2:0] arsize;
  logic [1:0] arburst;
  logic rvalid;
  logic rready;
  logic [AXI_ID_W-1:0] rid;
  logic [BEAT_W-1:0] rdata;
  logic [1:0] rresp;
  logic rlast;
  logic ctx_valid;
  logic ctx_ready;
  ctx_setup_t ctx_setup;
  logic ctx_done;
  logic cap_tvalid;
  logic cap_tready;
  logic [BEAT_W-1:0] cap_tdata;
  logic [BEAT_BYTES-1:0] cap_tkeep;
  logic cap_tlast;
  cap_user_t cap_tuser;
  logic exq_valid;
  logic exq_ready;
  logic [CONN_ID_W-1:0] exq_conn;
  logic [BEAT_W-1:0] exq_data;
  logic [NBYTES_W-1:0] exq_nbytes;
  logic exq_first;
  logic exq_last;
  logic cfg_valid;
  cfg_wr_t cfg;
  glb_cfg_t glb;
  logic err_valid;
  err_t err;
  fence_cmd_t fence_cmd;
  logic fence_ack;
  logic init_done;

  ero_place #(
      .CONNS     (CONNS),
      .CONTEXTS  (CONTEXTS),
      .HOLD_SLOTS(HOLD_SLOTS)
  ) dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_rdy_data   (rdy_data),
      .i_rdy_ctl    (rdy_ctl),
      .o_stat_valid (stat_req_valid),
      .o_stat_conn  (stat_req_conn),
      .i_stat_valid (stat_valid),
      .i_stat       (stat),
      .o_rd_valid   (rd_valid),
      .i_rd_ready   (rd_ready),
      .o_rd         (rd_req),
      .i_rd_valid   (beat_valid),
      .o_rd_ready   (beat_ready),
      .i_rd         (beat),
      .o_need_valid (need_valid),
      .o_need       (need),
      .o_axi_awvalid(awvalid),
      .i_axi_awready(awready),
      .o_axi_awid   (awid),
      .o_axi_awaddr (awaddr),
      .o_axi_awlen  (awlen),
      .o_axi_awsize (awsize),
      .o_axi_awburst(awburst),
      .o_axi_wvalid (wvalid),
      .i_axi_wready (wready),
      .o_axi_wdata  (wdata),
      .o_axi_wstrb  (wstrb),
      .o_axi_wlast  (wlast),
      .i_axi_bvalid (bvalid),
      .o_axi_bready (bready),
      .i_axi_bid    (bid),
      .i_axi_bresp  (bresp),
      .o_axi_arvalid(arvalid),
      .i_axi_arready(arready),
      .o_axi_arid   (arid),
      .o_axi_araddr (araddr),
      .o_axi_arlen  (arlen),
      .o_axi_arsize (arsize),
      .o_axi_arburst(arburst),
      .i_axi_rvalid (rvalid),
      .o_axi_rready (rready),
      .i_axi_rid    (rid),
      .i_axi_rdata  (rdata),
      .i_axi_rresp  (rresp),
      .i_axi_rlast  (rlast),
      .i_ctx_valid  (ctx_valid),
      .o_ctx_ready  (ctx_ready),
      .i_ctx        (ctx_setup),
      .o_ctx_done   (ctx_done),
      .o_cap_tvalid (cap_tvalid),
      .i_cap_tready (cap_tready),
      .o_cap_tdata  (cap_tdata),
      .o_cap_tkeep  (cap_tkeep),
      .o_cap_tlast  (cap_tlast),
      .o_cap_tuser  (cap_tuser),
      .o_exq_valid  (exq_valid),
      .i_exq_ready  (exq_ready),
      .o_exq_conn   (exq_conn),
      .o_exq_data   (exq_data),
      .o_exq_nbytes (exq_nbytes),
      .o_exq_first  (exq_first),
      .o_exq_last   (exq_last),
      .i_cfg_valid  (cfg_valid),
      .i_cfg        (cfg),
      .i_glb        (glb),
      .o_err_valid  (err_valid),
      .o_err        (err),
      .i_fence      (fence_cmd),
      .o_fence_ack  (fence_ack),
      .o_init_done  (init_done)
  );

  // TESTBENCH STATE
  ero_random rng;
  int errors;
  int checks;
  string phase_name;
  bit running;  // the models serve the DUT
  bit probe_setup;  // offer a setup from the first cycle after reset
  cfg_wr_t cfg_q[$];
  bit throughput_mode;
  bit measure_latency;  // plain capsule latency is taken in the latency phase only
  bit measure_release;  // release latency is taken in the latency phase only
  bit buffer_exact;  // the buffer model answers at the buffer's own pace, without stalls
  tb_ctx stall_ctx;  // write responses of this context wait until stall_until
  int stall_slot;  // and those of every context of this slot
  longint stall_until;
  tb_ctx fetch_hold_ctx;  // the extent fetch of this context returns at fetch_hold_until
  longint fetch_hold_until;
  int ready_percent;  // backpressure on the DUT's outputs
  int write_error_percent;
  longint w_slow_until;  // W ready is rare until this cycle
  bit random_arrived;
  int b_latency_max;

  // Per connection slot
  int slot_conn[SLOTS];
  bit slot_target[SLOTS];
  bit slot_faulted[SLOTS];
  tb_item script[SLOTS][$];
  longint feed_at[SLOTS];
  int data_records[SLOTS];
  bytes_t dlist[SLOTS];
  bytes_t clist[SLOTS];
  int d_avail[SLOTS];
  int d_req[SLOTS];
  int d_need[SLOTS];
  int c_avail[SLOTS];
  int c_req[SLOTS];
  int c_need[SLOTS];
  int d_shown[SLOTS];
  int c_shown[SLOTS];
  longint fence_at[SLOTS];  // cycle the slot's mark was sent, 0 while it has none
  bit arrived[SLOTS];
  bit arrived_ever[SLOTS];
  int cvis_off[SLOTS][$];
  int c_vis[SLOTS];  // control bytes readable if credit allowed
  int window_data[SLOTS];  // credit window of each list, zero for none
  int window_ctl[SLOTS];
  longint cvis_at[SLOTS][$];
  tb_cap plain_exp[SLOTS][$];
  tb_cap exq_exp[SLOTS][$];
  bytes_t sqe_acc[SLOTS];
  bit sqe_first_seen[SLOTS];
  bit frag_open;  // a fragment has started on cap and not ended
  cap_rec_t frag_desc;  // the descriptor of its first beat
  bytes_t exq_acc[SLOTS];
  int slot_of_conn[int];

  // Contexts and completions
  tb_ctx live_ctx[$];
  tb_cap cmpl_exp[$];
  int free_index[$];
  int index_gen[int];
  tb_ctx setup_q[$];
  bit setup_busy;
  tb_ctx setup_cur;

  // Host memory
  byte unsigned mem[longint unsigned];
  byte unsigned mem_exp[longint unsigned];
  bit mem_done[longint unsigned];
  int mem_slot[longint unsigned];
  bit burst_end_ok[longint unsigned];
  longint unsigned next_region;

  // Errors
  tb_err err_exp[$];

  // Fences
  int fence_acks;
  longint fence_ack_cycle;
  int planned_bursts[SLOTS];
  int issued_bursts[SLOTS];
  longint fenced_io_cycle;  // last write response or extent fetch return of a fenced slot
  int sweep_setups;  // setups and closes taken while the sweep runs
  int sweep_closes;
  int fences_run;
  int swept_contexts;
  int quiesce_wait_max;

  // Figures
  int placed_bytes;
  int bursts;
  int max_burst;
  int cap_records;
  int pair_beats;
  int completions;
  int plain_latency_max;
  longint plain_latency_sum;
  int plain_latency_count;
  int release_latency_max;  // cycles from a command's last write and record to its completion
  int exq_records;
  int errors_seen;
  real throughput;
  int phases_run;
  int resets;
  int fetches;
  int read_errors;
  int write_errors;
  int digest_errors;
  int range_errors;
  int tag_faults;
  int mid_record_reads;
  int arrived_cuts;
  int fragments;
  longint exq_block_until;
  int c_bound[SLOTS][int];

  // Data needs
  int desc_end[SLOTS][$];  // list offset after each data descriptor
  int desc_need[SLOTS][$];  // need the descriptor sets once place has finished it
  int need_events[SLOTS];  // status requests and data reads since the last data need
  int desc_needs_checked;
  int need_pulses;
  int desc_held_cycles;  // a finished descriptor waits in place's last stage
  bit cap_stall;  // hold the capsule port in windows, so finished records back up
  longint cap_stall_until;

  function automatic void fail(string message);
    errors++;
    if (errors <= 20) begin
      $display("ERROR [%0d] %s: %s", cycle, phase_name, message);
    end
  endfunction

  function automatic void check(bit condition, string message);
    checks++;
    if (!condition) fail(message);
  endfunction

  // CONTEXT POOL
  function automatic void reset_contexts();
    free_index.delete();
    index_gen.delete();
    for (int i = 0; i < CONTEXTS && i < 4096; i++) begin
      free_index.push_back(i);
      index_gen[i] = int'(rng.range(0, 14));
    end
    for (int i = free_index.size() - 1; i > 0; i--) begin
      int j = int'(rng.range(0, i));
      int t = free_index[i];
      free_index[i] = free_index[j];
      free_index[j] = t;
    end
  endfunction

  // EXTENTS
  function automatic void make_extents(tb_ctx ctx);
    int pieces;
    int unsigned left;
    int unsigned size;
    longint unsigned list_base;
    int list_entries;
    pieces = int'(rng.range(1, (ctx.length < 6) ? ctx.length : 6));
    left   = ctx.length;
    for (int i = 0; i < pieces; i++) begin
      size = (i == pieces - 1) ? left : int'(rng.range(1, left - (pieces - 1 - i)));
      left -= size;
      ctx.ext_len.push_back(size);
      ctx.ext_addr.push_back(next_region + 64'(rng.range(0, 8191)));
      next_region += 64'h1_0000;
    end
    if (rng.chance(20)) begin
      int at = int'(rng.range(0, ctx.ext_len.size() - 1));
      ctx.ext_len.insert(at, 0);
      ctx.ext_addr.insert(at, next_region);
      next_region += 64'h1_0000;
    end
    ctx.inline_cnt = (ctx.ext_len.size() <= 4 && rng.chance(60)) ? ctx.ext_len.size() :
        int'(rng.range(0, (ctx.ext_len.size() < 4) ? ctx.ext_len.size() : 4));
    // Extents beyond the command's length are fetched ahead and never used.
    if (rng.chance(15)) begin
      int extra = int'(rng.range(1, 3));
      for (int i = 0; i < extra; i++) begin
        ctx.ext_len.push_back(int'(rng.range(1, 4096)));
        ctx.ext_addr.push_back(next_region + 64'(rng.range(0, 8191)));
        next_region += 64'h1_0000;
      end
    end
    list_entries = ctx.ext_len.size() - ctx.inline_cnt;
    list_base = next_region + 16 * rng.range(0, 3);
    next_region += 64'h1_0000;
    ctx.list_addr = list_base;
    for (int i = 0; i < list_entries; i++) begin
      bytes_t entry;
      put64(entry, ctx.ext_addr[ctx.inline_cnt+i]);
      put32(entry, ctx.ext_len[ctx.inline_cnt+i]);
      put32(entry, 32'hDEAD_BEEF);
      foreach (entry[k]) mem[list_base+64'(16*i+k)] = entry[k];
    end
    foreach (ctx.ext_len[i]) begin
      if (ctx.ext_len[i] != 0) burst_end_ok[ctx.ext_addr[i]+64'(ctx.ext_len[i])] = 1'b1;
    end
  endfunction

  // SCRIPT GENERATION
  function automatic tb_ctx new_ctx(int slot, bit target, int unsigned length);
    tb_ctx ctx = new();
    bit whole_page = rng.chance(10);
    ctx.slot = slot;
    ctx.conn = slot_conn[slot];
    ctx.target = target;
    ctx.length = length;
    ctx.base_off = target ? int'(rng.range(0, 3)) * 4096 + int'(rng.range(0, 1)) * 512 : 0;
    ctx.expect_off = ctx.base_off;
    if (whole_page) begin
      // One PDU of a page or just under it, into one page-aligned extent
      ctx.length = 4096 - int'(rng.range(0, 3));
      ctx.ext_len.push_back(ctx.length);
      ctx.ext_addr.push_back(next_region);
      next_region += 64'h1_0000;
      ctx.inline_cnt = 1;
      ctx.list_addr = next_region;
      burst_end_ok[ctx.ext_addr[0]+64'(ctx.length)] = 1'b1;
      ctx.single_pdu = 1'b1;
    end else begin
      make_extents(ctx);
    end
    return ctx;
  endfunction

  function automatic int unsigned command_length();
    return rng.chance(15) ? int'(rng.range(4000, 20000)) : int'(rng.range(1, 3000));
  endfunction

  function automatic bytes_t random_bytes(int count);
    bytes_t b;
    rng.fill(b, count);
    return b;
  endfunction

  // Data PDUs of one command, with the model's outcome for each
  function automatic void data_items(tb_ctx ctx, ref tb_item items[$], input bit success,
                                     input int errs);
    int pdus;
    int unsigned off;
    int unsigned left;
    pdus = ctx.single_pdu ? 1 : int'(rng.range(1, (ctx.length < 4) ? ctx.length : 4));
    off  = ctx.base_off;
    left = ctx.length;
    for (int i = 0; i < pdus; i++) begin
      tb_item item = new();
      int unsigned size = (i == pdus - 1) ? left : int'(rng.range(1, left - (pdus - 1 - i)));
      item.kind = ITEM_DATA;
      item.ctx = ctx;
      item.datao = off;
      item.payload = random_bytes(size);
      item.last_pdu = i == pdus - 1 && !(ctx.target && rng.chance(20));
      item.success = success && item.last_pdu;
      item.tag_case = TAG_GOOD;
      if (errs > 0 && rng.chance(8)) item.digest_err = 1'b1;
      if (errs > 0 && rng.chance(6)) item.datao = off + int'(rng.range(1, 64));
      if (errs > 0 && item.last_pdu && rng.chance(8)) begin
        bytes_t extra = random_bytes(int'(rng.range(1, 64)));
        foreach (extra[k]) item.payload.push_back(extra[k]);
      end
      off += size;
      left -= size;
      items.push_back(item);
      // Data outside a target context ends the transfer, so nothing of it follows.
      if (ctx.target && item.datao != off - size) break;
    end
  endfunction

  // Apply the placement rules to the data items of one context, in arrival order
  function automatic void model_data(tb_item item);
    tb_ctx ctx = item.ctx;
    int unsigned size = item.payload.size();
    if (item.tag_case != TAG_GOOD) return;
    if (item.datao == ctx.expect_off && longint'(item.datao) + longint'(size) <=
        longint'(ctx.base_off) + longint'(ctx.length)) begin
      item.placed = 1'b1;
      for (int i = 0; i < size; i++) begin
        mem_exp[ctx.host_addr(item.datao+i)]  = item.payload[i];
        mem_slot[ctx.host_addr(item.datao+i)] = ctx.slot;
      end
      burst_end_ok[ctx.host_addr(item.datao+size-1)+64'd1] = 1'b1;
      ctx.expect_off += size;
      placed_bytes += size;
    end else begin
      tb_err e = new();
      item.range_error = 1'b1;
      range_errors++;
      ctx.failed = 1'b1;
      e.conn = ctx.conn;
      e.code = int'(ERR_DATA_RANGE);
      e.alt_code = -1;
      e.fatal = 1'b0;
      e.tag = ctx.tag();
      err_exp.push_back(e);
    end
    if (item.digest_err) begin
      ctx.failed = 1'b1;
      digest_errors++;
    end
  endfunction

  function automatic tb_cap expect_plain(int slot, int rtype, bytes_t data, bit digest_err);
    tb_cap c = new();
    c.rtype = rtype;
    c.slot = slot;
    c.data = data;
    c.digest_err = digest_err;
    return c;
  endfunction

  function automatic void gen_slot(int slot, int commands, int errs, bit final_fault);
    tb_item open_cmds[$][$];
    tb_item all[$];
    int tries;
    for (int cmd = 0; cmd < commands; cmd++) begin
      tb_item items[$];
      int choice = int'(rng.range(0, 99));
      if (!slot_target[slot]) begin
        if (choice < 55) begin
          tb_ctx ctx = new_ctx(slot, 1'b0, command_length());
          tb_item setup = new();
          bit success = rng.chance(30);
          setup.kind = ITEM_SETUP;
          setup.ctx  = ctx;
          items.push_back(setup);
          if (errs > 1 && cmd == commands - 1 && final_fault && ctx.inline_cnt < ctx.ext_len.size())
            ctx.read_error = 1'b1;
          data_items(ctx, items, success, errs);
          if (!success) begin
            tb_item cqe = new();
            cqe.kind = ITEM_CQE;
            cqe.ctx = ctx;
            cqe.completion = 1'b1;
            cqe.payload = random_bytes(16);
            items.push_back(cqe);
          end
        end else if (choice < 80) begin
          tb_item cqe = new();
          cqe.kind = ITEM_CQE;
          cqe.payload = random_bytes(16);
          cqe.plain_cid = (TB_PLAIN_GEN << 12) | int'(rng.range(0, 4095));
          cqe.payload[12] = cqe.plain_cid[7:0];
          cqe.payload[13] = cqe.plain_cid[15:8];
          items.push_back(cqe);
        end else if (choice < 93) begin
          tb_item r2t = new();
          r2t.kind = ITEM_R2T;
          r2t.payload = random_bytes(16);
          items.push_back(r2t);
        end else begin
          tb_item raw = new();
          raw.kind = ITEM_RAW;
          items.push_back(raw);
        end
      end else begin
        if (choice < 55) begin
          tb_ctx  ctx = new_ctx(slot, 1'b1, command_length());
          tb_item setup = new();
          ctx.cccid  = int'(rng.range(0, 65535));
          setup.kind = ITEM_SETUP;
          setup.ctx  = ctx;
          items.push_back(setup);
          if (errs > 1 && cmd == commands - 1 && final_fault && ctx.inline_cnt < ctx.ext_len.size())
            ctx.read_error = 1'b1;
          data_items(ctx, items, 1'b0, errs);
        end else if (choice < 93) begin
          tb_item sqe = new();
          int icd = rng.chance(30) ? 0 : int'(rng.range(1, 700));
          sqe.kind = ITEM_SQE;
          sqe.payload = random_bytes(64 + icd);
          sqe.digest_err = icd > 0 && errs > 0 && rng.chance(10);
          items.push_back(sqe);
        end else begin
          tb_item raw = new();
          raw.kind = ITEM_RAW;
          items.push_back(raw);
        end
      end
      foreach (items[i]) begin
        if (items[i].kind == ITEM_RAW) begin
          int unsigned plen = int'(rng.range(8, 400));
          int n = (plen > 256) ? 256 : plen;
          items[i].payload = random_bytes(n);
          items[i].payload[0] = TB_REC_RAW;
          items[i].payload[1] = rng.chance(50) ? 8'h00 : 8'h02;
          items[i].payload[4] = plen[7:0];
          items[i].payload[5] = plen[15:8];
          items[i].payload[6] = 0;
          items[i].payload[7] = 0;
        end
      end
      open_cmds.push_back(items);
    end

    // Commands overlap: the next item comes from one of the two oldest open commands, and a
    // command's own items stay in order.
    while (open_cmds.size() != 0) begin
      int pick = (open_cmds.size() > 1 && rng.chance(40)) ? 1 : 0;
      all.push_back(open_cmds[pick].pop_front());
      if (open_cmds[pick].size() == 0) open_cmds.delete(pick);
    end

    if (final_fault) begin
      tb_item bad = new();
      tb_ctx  ctx = new_ctx(slot, slot_target[slot], 64);
      bad.kind = ITEM_DATA;
      bad.ctx = ctx;
      bad.datao = ctx.base_off;
      bad.payload = random_bytes(int'(rng.range(1, 64)));
      bad.last_pdu = 1'b1;
      bad.tag_case = rng.chance(50) ? TAG_STALE : TAG_NONE;
      all.push_back(bad);
    end

    foreach (all[i]) script[slot].push_back(all[i]);
  endfunction

  // Expectations that depend on arrival order are made when an item is appended.
  function automatic void expect_item(int slot, tb_item item);
    case (item.kind)
      ITEM_DATA: begin
        if (item.tag_case == TAG_GOOD && item.ctx.ended) begin
          // The transfer has ended, so its context is no longer valid.
          tb_err e = new();
          e.conn = slot_conn[slot];
          e.code = int'(ERR_TAG_INVALID);
          e.alt_code = -1;
          e.fatal = 1'b1;
          e.tag = item.ctx.tag();
          err_exp.push_back(e);
          tag_faults++;
        end else if (item.tag_case == TAG_GOOD) begin
          model_data(item);
          if (item.ctx.target && item.range_error) item.ctx.ended = 1'b1;
          if (item.ctx.target ? (item.last_pdu || item.range_error ||
                                 (item.placed && item.ctx.expect_off ==
                                  item.ctx.base_off + item.ctx.length)) :
              item.success) begin
            tb_cap c = new();
            c.rtype = item.ctx.target ? TB_CAP_H2C_DONE : TB_CAP_C2H_DONE;
            c.slot  = slot;
            c.ctx   = item.ctx;
            if (item.ctx.target) begin
              put16(c.data, item.ctx.tag());
              put16(c.data, item.ctx.cccid);
              put32(c.data, item.ctx.expect_off - item.ctx.base_off);
            end else begin
              put16(c.data, item.ctx.tag());
            end
            cmpl_exp.push_back(c);
          end
        end else begin
          tb_err e = new();
          e.conn = slot_conn[slot];
          e.code = int'(ERR_TAG_INVALID);
          e.alt_code = (item.tag_case == TAG_SWEPT) ? -1 : int'(ERR_TAG_FOREIGN);
          e.fatal = 1'b1;
          e.tag = item.bad_tag;
          err_exp.push_back(e);
          tag_faults++;
        end
      end
      ITEM_CQE: begin
        if (item.completion) begin
          tb_cap c = new();
          c.rtype = TB_CAP_CQE;
          c.slot  = slot;
          c.ctx   = item.ctx;
          c.data  = item.payload;
          cmpl_exp.push_back(c);
        end else begin
          plain_exp[slot].push_back(expect_plain(slot, TB_CAP_CQE, item.payload, 1'b0));
        end
      end
      ITEM_R2T: plain_exp[slot].push_back(expect_plain(slot, TB_CAP_R2T, item.payload, 1'b0));
      ITEM_SQE:
      plain_exp[slot].push_back(expect_plain(slot, TB_CAP_SQE, item.payload, item.digest_err));
      ITEM_RAW: exq_exp[slot].push_back(expect_plain(slot, 0, item.payload, 1'b0));
      default: ;
    endcase
  endfunction

  // FEEDER
  // Items are appended to the lists in script order. Control records become readable whole,
  // now and then in two steps, and data bytes become readable in segment-sized steps.
  function automatic void feed(int slot);
    tb_item item;
    bytes_t rec;
    bit after_end;  // data of a transfer that has ended
    if (script[slot].size() == 0 || cycle < feed_at[slot] || slot_faulted[slot]) return;
    item = script[slot][0];
    if (item.kind == ITEM_SETUP) begin
      if (item.ctx.index < 0) begin
        if (free_index.size() == 0) return;
        item.ctx.index = free_index.pop_front();
        item.ctx.gen = (index_gen[item.ctx.index] + 1) % TB_PLAIN_GEN;
        index_gen[item.ctx.index] = item.ctx.gen;
        if (!item.ctx.target) item.ctx.cccid = item.ctx.tag();
        live_ctx.push_back(item.ctx);
        setup_q.push_back(item.ctx);
        return;
      end
      if (setup_busy || setup_q.size() != 0) return;
      void'(script[slot].pop_front());
      return;
    end
    if (item.kind == ITEM_DATA && item.tag_case != TAG_GOOD) begin
      // A stale tag names a closed context index with an old generation or an unused index.
      int index = int'(rng.range(0, CONTEXTS - 1));
      int gen = (index_gen.exists(index) ? index_gen[index] : 0);
      if (item.tag_case == TAG_STALE) gen = (gen + 7) % TB_PLAIN_GEN;
      else gen = TB_PLAIN_GEN;
      item.bad_tag = (gen << 12) | index;
      if (item.tag_case == TAG_SWEPT) item.bad_tag = item.ctx.tag();
    end
    void'(script[slot].pop_front());
    if (item.kind == ITEM_CQE && item.completion) begin
      item.payload[12] = 8'(item.ctx.tag());
      item.payload[13] = 8'(item.ctx.tag() >> 8);
    end
    // A response capsule carries the count at its own command's last data record, and one
    // whose command has none carries an unrelated stamp that must not hold it.
    if (item.kind == ITEM_CQE && item.completion && item.ctx.rec_count != 0) begin
      rec = item.record(item.ctx.rec_count % 65536, 1'b1);
    end else begin
      rec = item.record(int'(rng.range(0, 65535)), 1'b0);
    end
    after_end = item.kind == ITEM_DATA && item.ctx.ended;
    expect_item(slot, item);
    if (item.kind == ITEM_DATA) begin
      foreach (rec[i]) dlist[slot].push_back(rec[i]);
      item.rec_end = dlist[slot].size();
      desc_end[slot].push_back(item.rec_end - rec.size() + REC_DATA_BYTES);
      if (item.payload.size() == 0) desc_need[slot].push_back(REC_DATA_BYTES);
      else if (item.payload.size() < int'(glb.burst_min))
        desc_need[slot].push_back(item.payload.size());
      else desc_need[slot].push_back(int'(glb.burst_min));
      if (!after_end) item.ctx.data_end = item.rec_end;
      data_records[slot]++;
      if (item.tag_case == TAG_GOOD) item.ctx.rec_count = data_records[slot];
    end else begin
      longint delay = longint'(rng.range(0, 2));
      int split;
      bit trailer_split = 1'b0;
      split = (rec.size() > 8 && !buffer_exact && rng.chance(10)) ?
          int'(rng.range(1, rec.size() - 1)) : 0;
      // A read that ends in an SQE's trailer keeps its last payload byte back.
      if (item.kind == ITEM_SQE && rec.size() > 68 && !buffer_exact && rng.chance(30)) begin
        split = rec.size() - int'(rng.range(1, 4));
        trailer_split = 1'b1;
      end
      foreach (rec[i]) clist[slot].push_back(rec[i]);
      c_bound[slot][clist[slot].size()] = 1;
      if (item.kind == ITEM_CQE && item.completion) begin
        item.ctx.cqe_end = clist[slot].size();
        item.ctx.cqe_ready_cycle = cycle + delay;
      end
      if (split != 0) begin
        cvis_off[slot].push_back(clist[slot].size() - rec.size() + split);
        cvis_at[slot].push_back(cycle + delay);
        delay += trailer_split ? longint'(rng.range(10, 40)) : longint'(rng.range(1, 3));
      end
      cvis_off[slot].push_back(clist[slot].size());
      cvis_at[slot].push_back(cycle + delay);
      if (item.kind != ITEM_RAW && plain_exp[slot].size() != 0 && !item.completion) begin
        plain_exp[slot][plain_exp[slot].size()-1].ready_cycle = cycle + delay;
      end
    end
    feed_at[slot] = throughput_mode ? cycle : cycle + longint'(rng.range(0, 12));
  endfunction

  // RECEIVE BUFFER MODEL
  longint stat_q_at[$];
  int stat_q_slot[$];
  int stat_q_data[$];
  int stat_q_ctl[$];
  bit stat_q_arrived[$];
  bytes_t read_bytes[$];
  longint read_at[$];
  int read_slot[$];
  list_e read_list[$];
  int read_cur = -1;  // read whose beats are on the port, -1 while none has started
  int beat_pos;
  longint overtakes;  // control reads answered before older data reads
  longint ctl_beats_routed;

  task automatic buffer_cycle();
    // Readability
    // With a credit window, bytes past the window stay unreadable until the DUT reads, and a full
    // window raises all-arrived, as an exhausted grant does.
    for (int s = 0; s < SLOTS; s++) begin
      int limit;
      bit full;
      while (cvis_at[s].size() != 0 && cvis_at[s][0] <= cycle) begin
        c_vis[s] = cvis_off[s].pop_front();
        void'(cvis_at[s].pop_front());
      end
      c_avail[s] = c_vis[s];
      if (window_ctl[s] != 0 && c_avail[s] > c_req[s] + window_ctl[s]) begin
        c_avail[s] = c_req[s] + window_ctl[s];
      end
      limit = dlist[s].size();
      if (window_data[s] != 0 && limit > d_req[s] + window_data[s]) begin
        limit = d_req[s] + window_data[s];
      end
      if (d_avail[s] < limit && rng.chance(throughput_mode ? 100 : 50)) begin
        d_avail[s] += int'(rng.range(1, 400));
      end
      if (d_avail[s] > limit) d_avail[s] = limit;
      full = (window_data[s] != 0 && d_avail[s] - d_req[s] >= window_data[s]) ||
          (window_ctl[s] != 0 && c_avail[s] - c_req[s] >= window_ctl[s]);
      arrived[s] = full || (d_avail[s] == dlist[s].size() && c_avail[s] == clist[s].size() &&
          (script[s].size() == 0 || (random_arrived && rng.chance(30))));
    end

    // Status two cycles after the request
    stat_valid <= 1'b0;
    if (stat_q_at.size() != 0 && stat_q_at[0] == cycle) begin
      int s = stat_q_slot.pop_front();
      void'(stat_q_at.pop_front());
      stat_valid <= 1'b1;
      stat.data_bytes <= CREDIT_W'(stat_q_data[0]);
      stat.ctl_bytes <= CREDIT_W'(stat_q_ctl[0]);
      stat.all_arrived <= stat_q_arrived[0];
      if (s >= 0) begin
        d_shown[s] = stat_q_data[0];
        c_shown[s] = stat_q_ctl[0];
        if (stat_q_arrived[0]) arrived_ever[s] = 1'b1;
      end
      void'(stat_q_data.pop_front());
      void'(stat_q_ctl.pop_front());
      void'(stat_q_arrived.pop_front());
    end
    if (stat_req_valid) begin
      int s = slot_of_conn.exists(int'(stat_req_conn)) ? slot_of_conn[int'(stat_req_conn)] : -1;
      stat_q_at.push_back(cycle + 1);
      stat_q_slot.push_back(s);
      stat_q_data.push_back((s >= 0) ? d_avail[s] - d_req[s] : 0);
      stat_q_ctl.push_back((s >= 0) ? c_avail[s] - c_req[s] : 0);
      stat_q_arrived.push_back((s >= 0) ? arrived[s] : 1'b0);
      if (s >= 0) need_events[s]++;
      check(s >= 0, $sformatf("status request for unused connection %0d", stat_req_conn));
    end

    // Read requests
    if (rd_valid && rd_ready) begin
      int s = slot_of_conn.exists(int'(rd_req.conn)) ? slot_of_conn[int'(rd_req.conn)] : -1;
      bytes_t bytes;
      check(s >= 0, $sformatf("read of unused connection %0d", rd_req.conn));
      check(rd_req.len >= 1 && rd_req.len <= 4096, $sformatf("read length %0d", rd_req.len));
      if (s >= 0) begin
        if (rd_req.list == LIST_DATA) begin
          check(int'(rd_req.len) <= d_shown[s], $sformatf(
                "data read of %0d bytes on connection %0d, status showed %0d",
                rd_req.len,
                rd_req.conn,
                d_shown[s]
                ));
          check(d_req[s] + int'(rd_req.len) <= d_avail[s], "data read beyond readable bytes");
          for (int i = 0; i < rd_req.len; i++) bytes.push_back(dlist[s][d_req[s]+i]);
          d_req[s] += int'(rd_req.len);
          need_events[s]++;
          foreach (live_ctx[k]) begin
            if (live_ctx[k].slot == s && live_ctx[k].data_end != 0 &&
                live_ctx[k].data_end <= d_req[s] && live_ctx[k].data_read_cycle == 0) begin
              live_ctx[k].data_read_cycle = cycle;
            end
          end
          d_shown[s] -= int'(rd_req.len);
        end else begin
          check(int'(rd_req.len) <= c_shown[s], $sformatf(
                "control read of %0d bytes on connection %0d, status showed %0d",
                rd_req.len,
                rd_req.conn,
                c_shown[s]
                ));
          check(c_req[s] + int'(rd_req.len) <= c_avail[s], "control read beyond readable bytes");
          for (int i = 0; i < rd_req.len; i++) bytes.push_back(clist[s][c_req[s]+i]);
          c_req[s] += int'(rd_req.len);
          foreach (live_ctx[k]) begin
            if (live_ctx[k].slot == s && live_ctx[k].cqe_end != 0 &&
                live_ctx[k].cqe_end <= c_req[s] && live_ctx[k].cqe_read_cycle == 0) begin
              live_ctx[k].cqe_read_cycle = cycle;
            end
          end
          if (!c_bound[s].exists(c_req[s])) mid_record_reads++;
          c_shown[s] -= int'(rd_req.len);
        end
        read_bytes.push_back(bytes);
        read_at.push_back(
            cycle + (buffer_exact ? longint'(BUFFER_READ_CYCLES) - 64'd1 : longint'(rng.range(1, 3
            ))));
        read_slot.push_back(s);
        read_list.push_back(rd_req.list);
      end
    end
    rd_ready <= throughput_mode || buffer_exact || rng.chance(85);

    // Read beats
    // A control read that is due passes the data reads that have not started, as the buffer lets
    // it. The beats of one read stay together, and each beat names its list.
    if (beat_valid && beat_ready) begin
      check(
          dut.u_issue.o_ctl_beat_valid == (read_list[read_cur] == LIST_CTL) &&
                dut.u_issue.o_data_beat_valid == (read_list[read_cur] == LIST_DATA),
          $sformatf("beat of a list %0d read routed to the other path", read_list[read_cur]));
      if (read_list[read_cur] == LIST_CTL) ctl_beats_routed++;
      beat_pos += 64;
      if (beat_pos >= read_bytes[read_cur].size()) begin
        read_bytes.delete(read_cur);
        read_at.delete(read_cur);
        read_slot.delete(read_cur);
        read_list.delete(read_cur);
        read_cur = -1;
        beat_pos = 0;
      end
    end
    if (read_cur < 0 && read_bytes.size() != 0) begin
      int next = -1;
      foreach (read_list[index]) begin
        if (next < 0 && read_list[index] == LIST_CTL) next = index;
      end
      if (next >= 0 && read_at[next] > cycle) next = -1;
      if (next < 0 && read_at[0] <= cycle) next = 0;
      if (next >= 0) begin
        read_cur = next;
        if (next > 0) overtakes++;
      end
    end
    beat_valid <= 1'b0;
    if (read_cur >= 0 && (throughput_mode || buffer_exact || rng.chance(
            90
        )) && !(beat_valid && !beat_ready)) begin
      int n = read_bytes[read_cur].size() - beat_pos;
      if (n > 64) n = 64;
      beat_valid <= 1'b1;
      beat.data  <= '0;
      for (int i = 0; i < n; i++) beat.data[8*i+:8] <= read_bytes[read_cur][beat_pos+i];
      beat.nbytes <= NBYTES_W'(n);
      beat.last   <= beat_pos + n >= read_bytes[read_cur].size();
      beat.list   <= read_list[read_cur];
    end else if (beat_valid && !beat_ready) begin
      beat_valid <= 1'b1;
    end

    // Need
    // A data need follows a pick of its connection, a status request or a data read, so a need
    // repeated with no pick in between is an error. A need given while the connection has read
    // exactly up to the end of a descriptor is the one that descriptor sets.
    if (dut.u_wr.finish_valid && dut.u_wr.finish.desc && !dut.u_wr.finish_go) desc_held_cycles++;
    if (need_valid) begin
      int s = slot_of_conn.exists(int'(need.conn)) ? slot_of_conn[int'(need.conn)] : -1;
      check(s >= 0, $sformatf("need for unused connection %0d", need.conn));
      if (s >= 0 && need.list == LIST_DATA && !slot_faulted[s]) begin
        need_pulses++;
        check(need_events[s] > 0, $sformatf(
              "data need of %0d bytes on connection %0d with no pick since the last one",
              need.bytes,
              need.conn
              ));
        need_events[s] = 0;
        while (desc_end[s].size() != 0 && desc_end[s][0] < d_req[s]) begin
          void'(desc_end[s].pop_front());
          void'(desc_need[s].pop_front());
        end
        if (desc_end[s].size() != 0 && desc_end[s][0] == d_req[s]) begin
          desc_needs_checked++;
          check(int'(need.bytes) == desc_need[s][0], $sformatf(
                "need of %0d bytes after the descriptor ending at %0d on connection %0d, expected %0d",
                need.bytes,
                d_req[s],
                need.conn,
                desc_need[s][0]
                ));
          void'(desc_end[s].pop_front());
          void'(desc_need[s].pop_front());
        end
      end
      if (s >= 0) begin
        if (need.list == LIST_DATA) d_need[s] = int'(need.bytes);
        else c_need[s] = int'(need.bytes);
      end
    end

    // Ready vectors
    for (int s = 0; s < SLOTS; s++) begin
      int dl = d_avail[s] - d_req[s];
      int cl = c_avail[s] - c_req[s];
      rdy_data[slot_conn[s]] <= dl >= d_need[s] || (arrived[s] && dl > 0);
      rdy_ctl[slot_conn[s]]  <= cl >= c_need[s] || (arrived[s] && cl > 0);
    end
  endtask

  // AXI MEMORY MODEL
  tb_write aw_q[$];
  tb_write b_q[64][$];
  int id_out[64];
  int id_conn[64];
  int conn_out[SLOTS];
  int total_out;
  longint ar_at[$];
  int ar_id[$];
  longint unsigned ar_addr[$];
  bit ar_err[$];
  tb_ctx ar_ctx[$];
  int ar_cur = -1;  // fetch whose data is on the R channel

  function automatic tb_ctx ctx_of(longint unsigned addr);
    foreach (live_ctx[i]) begin
      if (live_ctx[i].owns(addr)) return live_ctx[i];
    end
    return null;
  endfunction

  function automatic tb_ctx ctx_of_list(longint unsigned addr);
    foreach (live_ctx[i]) begin
      if (addr >= (live_ctx[i].list_addr & ~64'h3F) && addr < live_ctx[i].list_addr + 64'h1000)
        return live_ctx[i];
    end
    return null;
  endfunction

  task automatic memory_cycle();
    // Write address
    if (awvalid && awready) begin
      tb_write w = new();
      longint unsigned line = awaddr & ~64'h3F;
      w.id = int'(awid);
      w.addr = awaddr;
      w.beats = int'(awlen) + 1;
      w.ctx = ctx_of(awaddr);
      w.first_byte = 0;
      w.end_byte = 0;
      check(awsize == 3'd6 && awburst == 2'b01, "AW size or burst type");
      check((line >> 12) == ((line + 64 * w.beats - 1) >> 12), $sformatf(
            "burst at %h of %0d beats crosses 4 KiB", awaddr, w.beats));
      check(w.ctx != null, $sformatf("write to %h outside every context", awaddr));
      if (w.ctx != null) begin
        w.slot = w.ctx.slot;
        if (id_out[w.id] != 0) begin
          check(id_conn[w.id] == w.slot, $sformatf(
                "ID %0d shared by connections %0d and %0d",
                w.id,
                slot_conn[id_conn[w.id]],
                slot_conn[w.slot]
                ));
        end
        id_conn[w.id] = w.slot;
        issued_bursts[w.slot]++;
        id_out[w.id]++;
        conn_out[w.slot]++;
        total_out++;
        w.ctx.outstanding++;
        check(conn_out[w.slot] <= ((glb.wr_cap == 0) ? 32 : int'(glb.wr_cap)), $sformatf(
              "connection %0d has %0d writes out over its cap %0d",
              slot_conn[w.slot],
              conn_out[w.slot],
              glb.wr_cap
              ));
        check(total_out <= 32, "more than 32 writes out");
      end
      aw_q.push_back(w);
      bursts++;
    end
    awready <= throughput_mode || rng.chance(ready_percent);

    // Write data
    if (wvalid && wready) begin
      check(aw_q.size() != 0, "W beat without its address");
      if (aw_q.size() != 0) begin
        tb_write w = aw_q[0];
        longint unsigned base = (w.addr & ~64'h3F) + 64 * w.seen;
        for (int lane = 0; lane < 64; lane++) begin
          if (wstrb[lane]) begin
            longint unsigned a = base + 64'(lane);
            check(a >= w.addr, "strobe below the burst address");
            if (w.first_byte == 0) w.first_byte = a;
            check(a == w.first_byte || a == w.end_byte, $sformatf(
                  "strobes of burst at %h not contiguous at %h", w.addr, a));
            w.end_byte = a + 1;
            check(mem_exp.exists(a), $sformatf("byte written at %h is not expected", a));
            check(!mem_done.exists(a), $sformatf("byte at %h written twice", a));
            if (mem_exp.exists(a)) begin
              check(mem_exp[a] == wdata[8*lane+:8], $sformatf(
                    "byte at %h is %02h, expected %02h", a, wdata[8*lane+:8], mem_exp[a]));
            end
            mem_done[a] = 1'b1;
            mem[a] = wdata[8*lane+:8];
          end
        end
        w.seen++;
        check(wlast == (w.seen == w.beats), "WLAST at the wrong beat");
        if (w.seen == w.beats) begin
          int length = int'(w.end_byte - w.first_byte);
          void'(aw_q.pop_front());
          check(length > 0 && length <= 4096, $sformatf("burst of %0d bytes", length));
          if (length > max_burst) max_burst = length;
          // A burst ends at a 64-byte host boundary, an extent end or the record's end. Only when
          // all granted credit has arrived may a burst that stays inside one 64-byte block end
          // elsewhere.
          check(w.end_byte[5:0] == 0 || burst_end_ok.exists(w.end_byte
                ) || (w.ctx != null && arrived_ever[w.slot] &&
                      (w.first_byte >> 6) == ((w.end_byte - 1) >> 6)),
                $sformatf("burst %h..%h cut inside a 64-byte line", w.first_byte, w.end_byte));
          if (w.end_byte[5:0] != 0 && !burst_end_ok.exists(w.end_byte)) arrived_cuts++;
          w.ready = cycle + longint'(rng.range(2, b_latency_max));
          if (w.ctx != null && (w.ctx == stall_ctx || w.slot == stall_slot) && w.ready < stall_until)
            w.ready = stall_until;
          w.error = write_error_percent != 0 && rng.chance(write_error_percent);
          if (w.error && w.ctx != null) begin
            tb_err e = new();
            write_errors++;
            w.ctx.failed = 1'b1;
            e.conn = w.ctx.conn;
            e.code = int'(ERR_AXI_WRITE);
            e.alt_code = -1;
            e.fatal = 1'b0;
            e.tag = w.ctx.tag();
            err_exp.push_back(e);
          end
          b_q[w.id].push_back(w);
        end
      end
    end
    wready <= throughput_mode || rng.chance((cycle < w_slow_until) ? 25 : ready_percent);

    // Write responses: in order within an ID, any order across IDs
    if (bvalid && bready) begin
      tb_write w = b_q[int'(bid)].pop_front();
      if (w.ctx != null && fence_at[w.slot] != 0) fenced_io_cycle = cycle;
      if (w.ctx != null) begin
        w.ctx.last_b_cycle = cycle;
        id_out[w.id]--;
        conn_out[w.slot]--;
        total_out--;
        w.ctx.outstanding--;
      end
    end
    if (!(bvalid && !bready)) begin
      int candidates[$];
      bvalid <= 1'b0;
      for (int id = 0; id < 64; id++) begin
        if (b_q[id].size() != 0 && b_q[id][0].ready <= cycle) begin
          candidates.push_back(id);
        end
      end
      if (candidates.size() != 0) begin
        int id;
        id = int'(rng.range(0, candidates.size() - 1));
        id = candidates[id];
        bvalid <= 1'b1;
        bid <= AXI_ID_W'(id);
        bresp <= b_q[id][0].error ? 2'b10 : 2'b00;
      end
    end

    // Extent list reads
    if (arvalid && arready) begin
      tb_ctx ctx = ctx_of_list(araddr);
      check(arlen == 0 && arsize == 3'd6 && araddr[5:0] == 0, "extent read shape");
      check(int'(arid) < 4, $sformatf("extent read ID %0d", arid));
      fetches++;
      ar_at.push_back(
          (ctx != null && ctx == fetch_hold_ctx) ? fetch_hold_until : cycle + longint'(rng.range(
          3, 40)));
      ar_id.push_back(int'(arid));
      ar_addr.push_back(araddr);
      ar_ctx.push_back(ctx);
      ar_err.push_back(ctx != null && ctx.read_error);
      if (ctx != null && ctx.read_error) begin
        tb_err e = new();
        e.conn = ctx.conn;
        e.code = int'(ERR_AXI_READ);
        e.alt_code = -1;
        e.fatal = 1'b1;
        e.tag = ctx.tag();
        err_exp.push_back(e);
        ctx.read_error = 1'b0;
        read_errors++;
      end
    end
    arready <= rng.chance(ready_percent);
    // Fetches return in order, but for a held-back fetch, which later ones pass because each
    // fetch has its own ID.
    if (rvalid && rready) begin
      if (ar_ctx[ar_cur] != null) begin
        ar_ctx[ar_cur].fetch_done_cycle = cycle;
        if (fence_at[ar_ctx[ar_cur].slot] != 0) fenced_io_cycle = cycle;
      end
      ar_at.delete(ar_cur);
      ar_id.delete(ar_cur);
      ar_addr.delete(ar_cur);
      ar_err.delete(ar_cur);
      ar_ctx.delete(ar_cur);
    end
    if (!(rvalid && !rready)) begin
      rvalid <= 1'b0;
      ar_cur = -1;
      foreach (ar_at[k]) begin
        if (ar_cur == -1) begin
          if (ar_at[k] <= cycle) ar_cur = k;
          else if (ar_ctx[k] == null || ar_ctx[k] != fetch_hold_ctx) ar_cur = -2;
        end
      end
      if (ar_cur < 0) ar_cur = -1;
      if (ar_cur >= 0) begin
        rvalid <= 1'b1;
        rid <= AXI_ID_W'(ar_id[ar_cur]);
        rresp <= ar_err[ar_cur] ? 2'b10 : 2'b00;
        rlast <= 1'b1;
        for (int i = 0; i < 64; i++) begin
          rdata[8*i+:8] <= mem.exists(ar_addr[ar_cur] + 64'(i)) ? mem[ar_addr[ar_cur]+64'(i)] :
              8'hEE;
        end
      end
    end
  endtask

  // CONTEXT SETUP DRIVER
  task automatic setup_cycle();
    if (ctx_valid && ctx_ready) begin
      ctx_valid <= 1'b0;
    end
    if (ctx_done) begin
      check(setup_busy, "setup acknowledged twice");
      setup_busy = 1'b0;
    end
    if (!setup_busy && setup_q.size() != 0 && init_done) begin
      tb_ctx c = setup_q.pop_front();
      ctx_setup_t s;
      s = '0;
      s.index = CTX_ID_W'(c.index);
      s.gen = GEN_W'(c.gen);
      s.conn = CONN_ID_W'(c.conn);
      s.cccid = TAG_W'(c.cccid);
      s.base_off = c.base_off;
      s.length = c.length;
      for (int i = 0; i < c.inline_cnt; i++) begin
        s.ext[i].addr = c.ext_addr[i];
        s.ext[i].len  = c.ext_len[i];
      end
      s.inline_cnt = 3'(c.inline_cnt);
      s.list_addr  = c.list_addr;
      s.list_cnt   = 16'(c.ext_len.size() - c.inline_cnt);
      ctx_setup <= s;
      ctx_valid <= 1'b1;
      setup_busy = 1'b1;
      setup_cur  = c;
    end
  endtask

  // CAPSULE MONITOR
  function automatic void match_short(int slot, int rtype, bytes_t data, logic [3:0] status);
    if (rtype == TB_CAP_CQE || rtype == TB_CAP_C2H_DONE || rtype == TB_CAP_H2C_DONE) begin
      int unsigned tag;
      tag = (rtype == TB_CAP_CQE) ? 32'({data[13], data[12]}) : 32'({data[1], data[0]});
      foreach (cmpl_exp[i]) begin
        if (cmpl_exp[i].slot == slot && cmpl_exp[i].rtype == rtype &&
            cmpl_exp[i].ctx.tag() == tag) begin
          tb_cap c = cmpl_exp[i];
          tb_ctx ctx = c.ctx;
          cmpl_exp.delete(i);
          completions++;
          for (int k = 0; k < c.data.size(); k++) begin
            check(data[k] == c.data[k], $sformatf(
                  "completion type %0d byte %0d is %02h not %02h", rtype, k, data[k], c.data[k]));
          end
          check(status[CS_FAILED] == ctx.failed, $sformatf(
                "completion of tag %h on connection %0d has failed=%0b, expected %0b",
                tag,
                slot_conn[slot],
                status[CS_FAILED],
                ctx.failed
                ));
          // Counted from the latest of the last write response, the read of the command's last
          // data record, the return of an extent fetch of its context and, for a response
          // capsule, the cycle its ready bit reached the unit.
          if (measure_release) begin
            longint from = ctx.last_b_cycle;
            int wait_cycles;
            if (ctx.data_read_cycle > from) from = ctx.data_read_cycle;
            if (rtype == TB_CAP_CQE && ctx.cqe_ready_cycle + 1 > from)
              from = ctx.cqe_ready_cycle + 1;
            if (ctx.fetch_done_cycle > from) from = ctx.fetch_done_cycle;
            wait_cycles = int'(cycle - from);
            if (wait_cycles > release_latency_max) release_latency_max = wait_cycles;
            check(wait_cycles <= PLACE_LATENCY, $sformatf(
                  "completion of tag %h left %0d cycles after its last write, record or ready bit",
                  tag,
                  wait_cycles
                  ));
          end
          foreach (ar_ctx[k]) begin
            check(ar_ctx[k] != ctx, $sformatf(
                  "completion of tag %h left while an extent fetch of its context was out", tag));
          end
          check(
              ctx.outstanding == 0, $sformatf(
              "completion of tag %h left before its %0d writes were answered", tag, ctx.outstanding
              ));
          check(d_req[slot] >= ctx.data_end, $sformatf(
                "completion of tag %h left before its data records were read", tag));
          ctx.cmpl_seen = 1'b1;
          ctx.closed = 1'b1;
          free_index.push_back(ctx.index);
          foreach (live_ctx[k]) begin
            if (live_ctx[k] == ctx) begin
              live_ctx.delete(k);
              break;
            end
          end
          return;
        end
      end
      if (rtype != TB_CAP_CQE) begin
        fail($sformatf(
             "unexpected completion type %0d tag %h on connection %0d", rtype, tag, slot_conn[slot]
             ));
        return;
      end
    end
    if (plain_exp[slot].size() == 0) begin
      fail($sformatf("unexpected record type %0d on connection %0d", rtype, slot_conn[slot]));
      return;
    end
    begin
      tb_cap c = plain_exp[slot].pop_front();
      int latency = int'(cycle - c.ready_cycle);
      check(c.rtype == rtype, $sformatf(
            "record type %0d on connection %0d, expected %0d", rtype, slot_conn[slot], c.rtype));
      check(status == 0, "status on a plain record");
      for (int k = 0; k < c.data.size() && k < data.size(); k++) begin
        check(data[k] == c.data[k], $sformatf(
              "record byte %0d is %02h not %02h", k, data[k], c.data[k]));
      end
      // The ready bit reaches the unit one cycle after the bytes become readable.
      if (measure_latency) begin
        if (latency - 1 > plain_latency_max) plain_latency_max = latency - 1;
        plain_latency_sum += longint'(latency) - 64'd1;
        plain_latency_count++;
        check(latency - 1 <= PLACE_LATENCY, $sformatf(
              "record type %0d on connection %0d left %0d cycles after its ready bit",
              rtype,
              slot_conn[slot],
              latency - 1
              ));
      end
    end
  endfunction

  task automatic cap_cycle();
    if (cap_tvalid && cap_tready) begin
      cap_rec_t recs[2];
      recs[0] = cap_tuser.rec0;
      recs[1] = cap_tuser.rec1;
      if (recs[0].valid && recs[0].rtype == CAP_SQE) begin
        int s = slot_of_conn.exists(int'(recs[0].conn)) ? slot_of_conn[int'(recs[0].conn)] : -1;
        check(s >= 0, "fragment of unused connection");
        check(!recs[1].valid, "second record beside a fragment");
        if (s >= 0) begin
          int n = 0;
          while (n < 64 && cap_tkeep[n]) n++;
          for (int i = n; i < 64; i++) check(!cap_tkeep[i], "fragment keep not contiguous");
          if (!frag_open) begin
            frag_desc = recs[0];
          end else begin
            check(recs[0].conn == frag_desc.conn, "fragment beats of two connections");
            check(
                recs[0].first == frag_desc.first && recs[0].last == frag_desc.last &&
                      recs[0].status == frag_desc.status,
                $sformatf(
                "fragment descriptor first %0b last %0b status %h, %0b %0b %h on its first beat",
                recs[0].first,
                recs[0].last,
                recs[0].status,
                frag_desc.first,
                frag_desc.last,
                frag_desc.status
                ));
          end
          frag_open = !cap_tlast;
          if (sqe_acc[s].size() == 0 && !sqe_first_seen[s]) begin
            check(recs[0].first, "first fragment without first");
            sqe_first_seen[s] = 1'b1;
          end
          for (int i = 0; i < n; i++) sqe_acc[s].push_back(cap_tdata[8*i+:8]);
          if (cap_tlast) fragments++;
          if (cap_tlast && recs[0].last) begin
            tb_cap c;
            check(plain_exp[s].size() != 0 && plain_exp[s][0].rtype == TB_CAP_SQE, $sformatf(
                  "SQE on connection %0d not expected", recs[0].conn));
            if (plain_exp[s].size() != 0 && plain_exp[s][0].rtype == TB_CAP_SQE) begin
              c = plain_exp[s].pop_front();
              check(c.data.size() == sqe_acc[s].size(), $sformatf(
                    "SQE of %0d bytes, expected %0d", sqe_acc[s].size(), c.data.size()));
              foreach (c.data[i]) begin
                if (i < sqe_acc[s].size() && sqe_acc[s][i] != c.data[i]) begin
                  fail($sformatf("SQE byte %0d is %02h not %02h", i, sqe_acc[s][i], c.data[i]));
                  break;
                end
              end
              check(recs[0].status[CS_DIGEST_ERR] == c.digest_err, "SQE digest status");
            end
            sqe_acc[s].delete();
            sqe_first_seen[s] = 1'b0;
            cap_records++;
          end
        end
      end else begin
        check(cap_tlast, "short record beat without tlast");
        check(recs[0].valid, "short beat without record 0");
        if (recs[0].valid && recs[1].valid) pair_beats++;
        for (int h = 0; h < 2; h++) begin
          if (recs[h].valid) begin
            int s = slot_of_conn.exists(int'(recs[h].conn)) ? slot_of_conn[int'(recs[h].conn)] : -1;
            bytes_t data;
            for (int i = 0; i < 32; i++) data.push_back(cap_tdata[8*(32*h+i)+:8]);
            check(recs[h].first && recs[h].last, "short record without first and last");
            check(s >= 0, "record of unused connection");
            if (s >= 0) match_short(s, int'(recs[h].rtype), data, recs[h].status);
            cap_records++;
          end
        end
      end
    end
    if (cap_stall && cycle >= cap_stall_until + 64'd40 && rng.chance(3)) begin
      cap_stall_until = cycle + longint'(rng.range(20, 200));
    end
    cap_tready <= throughput_mode || (cycle >= cap_stall_until && rng.chance(ready_percent));

    if (exq_valid && exq_ready) begin
      int s = slot_of_conn.exists(int'(exq_conn)) ? slot_of_conn[int'(exq_conn)] : -1;
      check(s >= 0, "exception record of unused connection");
      if (s >= 0) begin
        check(exq_first == (exq_acc[s].size() == 0), "exception queue first flag");
        check(exq_last || exq_nbytes == 7'd64, "part beat in the middle of a raw record");
        for (int i = 0; i < exq_nbytes; i++) exq_acc[s].push_back(exq_data[8*i+:8]);
        if (exq_last) begin
          check(exq_exp[s].size() != 0, "unexpected raw record");
          if (exq_exp[s].size() != 0) begin
            tb_cap c = exq_exp[s].pop_front();
            check(c.data.size() == exq_acc[s].size(), $sformatf(
                  "raw record of %0d bytes, expected %0d", exq_acc[s].size(), c.data.size()));
            foreach (c.data[i]) begin
              if (i < exq_acc[s].size() && exq_acc[s][i] != c.data[i]) begin
                fail($sformatf("raw byte %0d is %02h not %02h", i, exq_acc[s][i], c.data[i]));
                break;
              end
            end
          end
          exq_acc[s].delete();
          exq_records++;
        end
      end
    end
    exq_ready <= cycle >= exq_block_until && rng.chance(ready_percent - 20);

    if (err_valid) begin
      bit found = 1'b0;
      foreach (err_exp[i]) begin
        if (int'(err.conn) == err_exp[i].conn && (int'(err.code) == err_exp[i].code ||
            int'(err.code) == err_exp[i].alt_code) && err.fatal == err_exp[i].fatal &&
            int'(err.tag) == err_exp[i].tag) begin
          err_exp.delete(i);
          found = 1'b1;
          break;
        end
      end
      check(found, $sformatf(
            "unexpected error code %0d on connection %0d tag %h", err.code, err.conn, err.tag));
      errors_seen++;
      if (err.fatal) begin
        int s = slot_of_conn.exists(int'(err.conn)) ? slot_of_conn[int'(err.conn)] : -1;
        if (s >= 0) slot_faulted[s] = 1'b1;
      end
    end
  endtask

  // A setup that nothing refers to, offered while the init sweep runs
  function automatic ctx_setup_t probe_ctx();
    ctx_setup_t p;
    p = '0;
    p.index = CTX_ID_W'(CONTEXTS - 1);
    p.gen = GEN_W'(14);
    return p;
  endfunction

  // PER-CYCLE MODELS
  always @(posedge clk) begin
    if (running && rst_n) begin
      for (int s = 0; s < SLOTS; s++) feed(s);
      fence_cycle();
      buffer_cycle();
      memory_cycle();
      setup_cycle();
      cap_cycle();
    end else begin
      drive_idle();
      ctx_valid <= probe_setup;
      ctx_setup <= probe_ctx();
    end
    cfg_valid <= 1'b0;
    if (cfg_q.size() != 0 && init_done && rst_n) begin
      cfg_valid <= 1'b1;
      cfg <= cfg_q.pop_front();
    end
  end

  // PHASES
  task automatic clear_models();
    for (int s = 0; s < SLOTS; s++) begin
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
      window_data[s] = random_arrived ? int'(rng.range(128, 1500)) : 0;
      window_ctl[s] = random_arrived ? int'(rng.range(24, 400)) : 0;
      plain_exp[s].delete();
      exq_exp[s].delete();
      sqe_acc[s].delete();
      sqe_first_seen[s] = 0;
      exq_acc[s].delete();
      frag_open = 1'b0;
      feed_at[s] = 0;
      data_records[s] = 0;
      slot_faulted[s] = 0;
      conn_out[s] = 0;
      desc_end[s].delete();
      desc_need[s].delete();
      need_events[s] = 0;
      fence_at[s] = 0;
      planned_bursts[s] = 0;
      issued_bursts[s] = 0;
    end
    ar_cur = -1;
    for (int id = 0; id < 64; id++) begin
      b_q[id].delete();
      id_out[id] = 0;
    end
    aw_q.delete();
    ar_at.delete();
    ar_id.delete();
    ar_addr.delete();
    ar_err.delete();
    ar_ctx.delete();
    total_out = 0;
    stat_q_at.delete();
    stat_q_slot.delete();
    stat_q_data.delete();
    stat_q_ctl.delete();
    stat_q_arrived.delete();
    read_bytes.delete();
    read_at.delete();
    read_slot.delete();
    read_list.delete();
    read_cur = -1;
    beat_pos = 0;
    live_ctx.delete();
    cmpl_exp.delete();
    setup_q.delete();
    setup_busy = 0;
    mem.delete();
    mem_exp.delete();
    mem_done.delete();
    mem_slot.delete();
    burst_end_ok.delete();
    err_exp.delete();
    slot_of_conn.delete();
    reset_contexts();
  endtask

  task automatic drive_idle();
    rdy_data <= '0;
    rdy_ctl <= '0;
    stat_valid <= 1'b0;
    stat <= '0;
    rd_ready <= 1'b0;
    beat_valid <= 1'b0;
    beat <= '0;
    awready <= 1'b0;
    wready <= 1'b0;
    bvalid <= 1'b0;
    bid <= '0;
    bresp <= '0;
    arready <= 1'b0;
    rvalid <= 1'b0;
    rid <= '0;
    rdata <= '0;
    rresp <= '0;
    rlast <= 1'b0;
    cap_tready <= 1'b0;
    exq_ready <= 1'b0;
  endtask

  // Reset, with a setup offered in the first cycle after it, then the init sweep and enables
  task automatic start_phase(string name);
    phase_name = name;
    running = 1'b0;
    rst_n <= 1'b0;
    // Two cycles at least, because the simulator checks disable iff after a one-cycle pulse has
    // already ended.
    repeat (int'(rng.range(2, 4))) @(posedge clk);
    clear_models();
    probe_setup = 1'b1;
    rst_n <= 1'b1;
    @(posedge clk);
    while (!init_done) begin
      check(!ctx_ready, "setup taken during the init sweep");
      @(posedge clk);
    end
    probe_setup = 1'b0;
    @(posedge clk);
    for (int s = 0; s < SLOTS; s++) begin
      cfg_wr_t c;
      c = '0;
      c.conn = CONN_ID_W'(slot_conn[s]);
      c.mode.enable = 1'b1;
      c.mode.role = slot_target[s] ? ROLE_TARGET : ROLE_INITIATOR;
      cfg_q.push_back(c);
      slot_of_conn[slot_conn[s]] = s;
    end
    while (cfg_q.size() != 0) @(posedge clk);
    @(posedge clk);
    running = 1'b1;
    phases_run++;
  endtask

  function automatic bit phase_done();
    if (setup_busy || setup_q.size() != 0) return 0;
    for (int s = 0; s < SLOTS; s++) begin
      if (slot_faulted[s]) continue;
      if (script[s].size() != 0 || plain_exp[s].size() != 0 || exq_exp[s].size() != 0) return 0;
      if (d_req[s] != int'(dlist[s].size()) || c_req[s] != int'(clist[s].size())) return 0;
    end
    foreach (cmpl_exp[i]) begin
      if (!slot_faulted[cmpl_exp[i].slot]) return 0;
    end
    if (total_out != 0 || aw_q.size() != 0 || ar_at.size() != 0) return 0;
    foreach (err_exp[i]) begin
      if (!slot_faulted[slot_of_conn[err_exp[i].conn]]) return 0;
    end
    return 1;
  endfunction

  task automatic finish_phase();
    longint start = cycle;
    while (!phase_done() && cycle - start < PHASE_LIMIT) @(posedge clk);
    if (!phase_done()) begin
      fail($sformatf("phase did not finish in %0d cycles", PHASE_LIMIT));
      for (int s = 0; s < SLOTS; s++) begin
        $display("  slot %0d conn %0d: script %0d plain %0d exq %0d data %0d/%0d/%0d %s %0b", s,
                 slot_conn[s], script[s].size(), plain_exp[s].size(), exq_exp[s].size(), d_req[s],
                 d_avail[s], dlist[s].size(), c_req[s], c_avail[s], clist[s].size(),
                 slot_faulted[s]);
      end
      $display("  completions %0d writes out %0d errors expected %0d", cmpl_exp.size(), total_out,
               err_exp.size());
    end
    repeat (20) @(posedge clk);
    check(!err_valid, "error after the phase ended");
    // Idle check: a completion of a faulted connection is dropped, never left held.
    check(dut.u_cap.o_hold_valid == '0, "completions still held after the phase ended");
    // Every byte of a connection without a fault is in place
    foreach (mem_exp[a]) begin
      if (!mem_done.exists(a) && !slot_faulted[mem_slot[a]]) begin
        fail($sformatf("byte at %h never written", a));
        break;
      end
    end
    running = 1'b0;
  endtask

  task automatic choose_slots(bit mixed_roles);
    int used[int];
    for (int s = 0; s < SLOTS; s++) begin
      int c;
      if (s == 0) c = 0;
      else if (s == 1) c = CONNS - 1;
      else begin
        do c = int'(rng.range(0, CONNS - 1)); while (used.exists(c));
      end
      used[c] = 1;
      slot_conn[s] = c;
      slot_target[s] = mixed_roles ? rng.chance(50) : 1'b0;
    end
  endtask

  task automatic set_glb(int wr_cap, int burst_min, int hold_cap);
    glb_cfg_t g;
    g = '0;
    g.wr_cap = 6'(wr_cap);
    g.burst_min = 13'(burst_min);
    g.hold_cap = 7'(hold_cap);
    glb = g;
  endtask

  task automatic run_traffic(string name, int commands, int errs, bit faults, int interrupt_at);
    choose_slots(1'b1);
    start_phase(name);
    for (int s = 0; s < SLOTS; s++) begin
      gen_slot(s, commands, errs, faults && (s % 2 == 1));
    end
    if (interrupt_at > 0) begin
      repeat (interrupt_at) @(posedge clk);
      resets++;
      running = 1'b0;
      return;
    end
    finish_phase();
  endtask

  // Single response capsules and R2Ts, then single read commands, far apart, on an idle unit
  task automatic run_latency();
    choose_slots(1'b0);
    start_phase("latency");
    measure_latency = 1'b1;
    measure_release = 1'b1;
    buffer_exact = 1'b1;
    for (int i = 0; i < 12; i++) begin
      for (int s = 0; s < SLOTS; s++) begin
        tb_item item = new();
        item.kind = rng.chance(50) ? ITEM_CQE : ITEM_R2T;
        item.payload = random_bytes(16);
        item.plain_cid = (TB_PLAIN_GEN << 12) | int'(rng.range(0, 4095));
        if (item.kind == ITEM_CQE) begin
          item.payload[12] = item.plain_cid[7:0];
          item.payload[13] = item.plain_cid[15:8];
        end
        script[s].push_back(item);
        repeat (30) @(posedge clk);
      end
    end
    for (int i = 0; i < 3; i++) begin
      for (int s = 0; s < SLOTS; s++) begin
        tb_item items[$];
        tb_item setup = new();
        tb_item cqe = new();
        setup.kind = ITEM_SETUP;
        setup.ctx  = new_ctx(s, 1'b0, int'(rng.range(1, 1500)));
        items.push_back(setup);
        data_items(setup.ctx, items, 1'b0, 0);
        cqe.kind = ITEM_CQE;
        cqe.ctx = setup.ctx;
        cqe.completion = 1'b1;
        cqe.payload = random_bytes(16);
        items.push_back(cqe);
        foreach (items[k]) script[s].push_back(items[k]);
        repeat (200) @(posedge clk);
      end
    end
    finish_phase();
    measure_latency = 1'b0;
    measure_release = 1'b0;
    buffer_exact = 1'b0;
  endtask

  // A command's writes wait at the write cap while response capsules of other commands of the
  // same connection arrive: one without a context, one whose context got no data, and one whose
  // data is already placed. Each must leave within the unit's latency, and the stalled command's
  // own capsule within the latency of the response that releases it.
  task automatic run_own_hold();
    tb_item items[$];
    tb_item cqe;
    tb_ctx placed;
    tb_ctx empty;
    tb_ctx stalled;
    longint start;
    choose_slots(1'b0);
    start_phase("own_hold");
    measure_latency = 1'b1;
    measure_release = 1'b1;
    buffer_exact = 1'b1;
    stall_until = 64'h7FFF_FFFF_FFFF_FFFF;

    placed = new_ctx(0, 1'b0, 600);
    empty = new_ctx(0, 1'b0, 800);
    stalled = new_ctx(0, 1'b0, 12000);
    stall_ctx = stalled;
    begin
      tb_item setup_placed = new();
      tb_item setup_empty = new();
      tb_item setup_stalled = new();
      setup_placed.kind = ITEM_SETUP;
      setup_placed.ctx = placed;
      setup_empty.kind = ITEM_SETUP;
      setup_empty.ctx = empty;
      setup_stalled.kind = ITEM_SETUP;
      setup_stalled.ctx = stalled;
      items.push_back(setup_placed);
      items.push_back(setup_empty);
      items.push_back(setup_stalled);
    end
    data_items(placed, items, 1'b0, 0);
    data_items(stalled, items, 1'b0, 0);
    foreach (items[k]) script[0].push_back(items[k]);

    // Wait until the stalled command holds the connection at its write cap.
    start = cycle;
    while (conn_out[0] < int'(glb.wr_cap) && cycle - start < 20000) @(posedge clk);
    check(conn_out[0] >= int'(glb.wr_cap), "the stalled command never reached the write cap");
    repeat (50) @(posedge clk);

    cqe = new();
    cqe.kind = ITEM_CQE;
    cqe.payload = random_bytes(16);
    cqe.plain_cid = (TB_PLAIN_GEN << 12) | int'(rng.range(0, 4095));
    cqe.payload[12] = cqe.plain_cid[7:0];
    cqe.payload[13] = cqe.plain_cid[15:8];
    script[0].push_back(cqe);
    begin
      tb_item cqe_empty = new();
      tb_item cqe_placed = new();
      cqe_empty.kind = ITEM_CQE;
      cqe_empty.ctx = empty;
      cqe_empty.completion = 1'b1;
      cqe_empty.payload = random_bytes(16);
      cqe_placed.kind = ITEM_CQE;
      cqe_placed.ctx = placed;
      cqe_placed.completion = 1'b1;
      cqe_placed.payload = random_bytes(16);
      script[0].push_back(cqe_empty);
      script[0].push_back(cqe_placed);
    end
    start = cycle;
    while (!(empty.cmpl_seen && placed.cmpl_seen && plain_exp[0].size() == 0) &&
           cycle - start < 2000) begin
      @(posedge clk);
    end
    check(empty.cmpl_seen && placed.cmpl_seen && plain_exp[0].size() == 0,
          "response capsules waited for another command's writes");
    check(stalled.outstanding != 0, "the stalled command's writes were answered too early");

    // Release the stalled writes, then its own response capsule follows its data.
    begin
      tb_item cqe_stalled = new();
      cqe_stalled.kind = ITEM_CQE;
      cqe_stalled.ctx = stalled;
      cqe_stalled.completion = 1'b1;
      cqe_stalled.payload = random_bytes(16);
      script[0].push_back(cqe_stalled);
    end
    repeat (100) @(posedge clk);
    check(!stalled.cmpl_seen, "a response capsule left before its command's writes were answered");
    stall_until = cycle + 20;
    for (int id = 0; id < 64; id++) begin
      foreach (b_q[id][k]) begin
        if (b_q[id][k].ctx == stalled && b_q[id][k].ready > stall_until) begin
          b_q[id][k].ready = stall_until;
        end
      end
    end
    finish_phase();
    stall_ctx = null;
    measure_latency = 1'b0;
    measure_release = 1'b0;
    buffer_exact = 1'b0;
  endtask

  // Raw records fill the exception queue on one connection. The others must drain their control
  // lists while it stays blocked.
  task automatic run_exq_blocked();
    longint block_end;
    choose_slots(1'b0);
    start_phase("exq_blocked");
    for (int i = 0; i < 40; i++) begin
      tb_item raw = new();
      int unsigned plen = int'(rng.range(100, 300));
      int n = (plen > 256) ? 256 : plen;
      raw.kind = ITEM_RAW;
      raw.payload = random_bytes(n);
      raw.payload[0] = TB_REC_RAW;
      raw.payload[1] = 8'h00;
      raw.payload[4] = plen[7:0];
      raw.payload[5] = plen[15:8];
      raw.payload[6] = 0;
      raw.payload[7] = 0;
      script[0].push_back(raw);
    end
    // The other connections have no raw record, which would rightly wait for the queue.
    for (int s = 1; s < SLOTS; s++) begin
      gen_slot(s, 8, 0, 1'b0);
      for (int i = script[s].size() - 1; i >= 0; i--) begin
        if (script[s][i].kind == ITEM_RAW) script[s].delete(i);
      end
    end
    block_end = cycle + 8000;
    exq_block_until = block_end;
    while (cycle < block_end) @(posedge clk);
    for (int s = 1; s < SLOTS; s++) begin
      check(script[s].size() == 0 && plain_exp[s].size() == 0, $sformatf(
            "connection %0d stalled behind the blocked exception queue", slot_conn[s]));
    end
    check(exq_exp[0].size() != 0, "the exception queue was not blocked");
    finish_phase();
  endtask

  // Short data records on every connection while the capsule port stalls in long windows, so
  // finished records wait in place's last stage
  task automatic run_finish_hold();
    int checked = desc_needs_checked;
    int held = desc_held_cycles;
    cap_stall = 1'b1;
    cap_stall_until = 0;
    set_glb(4, 2048, 4);
    run_traffic("finish_hold", 8, 0, 1'b0, 0);
    cap_stall = 1'b0;
    cap_stall_until = 0;
    check(desc_needs_checked - checked >= 2 * SLOTS, $sformatf(
          "%0d descriptor needs checked in the finish hold phase", desc_needs_checked - checked));
    check(desc_held_cycles > held, "no descriptor held in the last stage in the finish hold phase");
  endtask

  // Back-to-back response capsules on every connection, all readable at once
  task automatic run_throughput();
    longint first;
    longint last;
    int start_records;
    choose_slots(1'b0);
    throughput_mode = 1'b1;
    start_phase("throughput");
    for (int s = 0; s < SLOTS; s++) begin
      for (int i = 0; i < THROUGHPUT_CQES; i++) begin
        tb_item cqe = new();
        cqe.kind = ITEM_CQE;
        cqe.payload = random_bytes(16);
        cqe.plain_cid = (TB_PLAIN_GEN << 12) | int'(rng.range(0, 4095));
        cqe.payload[12] = cqe.plain_cid[7:0];
        cqe.payload[13] = cqe.plain_cid[15:8];
        script[s].push_back(cqe);
      end
    end
    @(posedge clk);
    start_records = cap_records;
    first = 0;
    last = 0;
    while (cap_records < start_records + SLOTS * THROUGHPUT_CQES && cycle < WATCHDOG_CYCLES) begin
      @(posedge clk);
      if (first == 0 && cap_records > start_records) first = cycle;
      last = cycle;
    end
    throughput = real'(SLOTS * THROUGHPUT_CQES) / real'(last - first + 1);
    check(throughput >= 1.0, $sformatf("response capsules at %0.2f a cycle", throughput));
    check(pair_beats > 0, "no beat carried two records");
    finish_phase();
    throughput_mode = 1'b0;
  endtask

  // TARGET RANGES
  function automatic tb_ctx range_ctx(int slot, int unsigned base_off, int unsigned length);
    tb_ctx ctx = new();
    ctx.slot = slot;
    ctx.conn = slot_conn[slot];
    ctx.target = 1'b1;
    ctx.length = length;
    ctx.base_off = base_off;
    ctx.expect_off = base_off;
    ctx.cccid = int'(rng.range(0, 65535));
    make_extents(ctx);
    return ctx;
  endfunction

  function automatic void range_data(tb_ctx ctx, int unsigned datao, int size, bit last_pdu);
    tb_item item = new();
    item.kind = ITEM_DATA;
    item.ctx = ctx;
    item.datao = datao;
    item.payload = random_bytes(size);
    item.last_pdu = last_pdu;
    item.tag_case = TAG_GOOD;
    script[ctx.slot].push_back(item);
  endfunction

  function automatic tb_ctx range_setup(int slot, int unsigned base_off, int unsigned length);
    tb_item setup = new();
    setup.kind = ITEM_SETUP;
    setup.ctx  = range_ctx(slot, base_off, length);
    script[slot].push_back(setup);
    return setup.ctx;
  endfunction

  // An R2T for 1,000 bytes from offset 4,096 gets 400 bytes, then data below, above and past the
  // end of what it expects next. Each ends the transfer with a failed completion of the 400
  // bytes. R2Ts whose range ends at 2^32 take all of their data, and data that runs past 2^32 is
  // outside its R2T. With late set, further data of an ended transfer follows at once and finds
  // no valid context.
  task automatic run_target_range(bit late);
    tb_ctx ctx;
    choose_slots(1'b0);
    for (int s = 0; s < SLOTS; s++) slot_target[s] = 1'b1;
    start_phase(late ? "target_range_late" : "target_range");
    for (int s = 0; s < SLOTS; s++) begin
      case (s % 4)
        0: begin
          ctx = range_setup(s, 4096, 1000);
          range_data(ctx, 4096, 400, 1'b0);
          range_data(ctx, 4495, 100, 1'b0);
          if (late) range_data(ctx, 4496, 100, 1'b0);
        end
        1: begin
          ctx = range_setup(s, 4096, 1000);
          range_data(ctx, 4096, 400, 1'b0);
          range_data(ctx, 4596, 100, 1'b0);
        end
        2: begin
          ctx = range_setup(s, 4096, 1000);
          range_data(ctx, 4096, 400, 1'b0);
          range_data(ctx, 4496, 700, 1'b1);
        end
        default: begin
          ctx = range_setup(s, 32'hFFFF_FF00, 256);
          range_data(ctx, 32'hFFFF_FF00, 128, 1'b0);
          range_data(ctx, 32'hFFFF_FF80, 128, 1'b1);
          ctx = range_setup(s, 32'hFFFF_FF00, 256);
          range_data(ctx, 32'hFFFF_FF00, 128, 1'b0);
          range_data(ctx, 32'hFFFF_FF80, 128, 1'b0);
          ctx = range_setup(s, 32'hFFFF_FE00, 512);
          range_data(ctx, 32'hFFFF_FE00, 300, 1'b0);
          range_data(ctx, 32'hFFFF_FF2C, 300, 1'b1);
        end
      endcase
    end
    finish_phase();
    for (int s = 0; s < SLOTS; s++) begin
      check(slot_faulted[s] == (late && s % 4 == 0), $sformatf(
            "connection %0d faulted %0b in the target range phase", slot_conn[s], slot_faulted[s]));
    end
  endtask

  // ENABLES DURING CAPSULE TRAFFIC
  // Long SQE records and response capsules stream on two connections with cap throttled, so
  // the control list is read in many short reads, while the other connections are disabled and
  // enabled again. Each enable takes the control state port from the unpacker for a cycle.
  task automatic run_enable_churn();
    longint stop;
    choose_slots(1'b0);
    slot_target[0] = 1'b1;
    start_phase("enable_churn");
    for (int s = 0; s < 2; s++) begin
      for (int i = 0; i < 40; i++) begin
        tb_item item = new();
        if (rng.chance(50)) begin
          int icd = int'(rng.range(300, 2500));
          item.kind = ITEM_SQE;
          item.payload = random_bytes(64 + icd);
          item.no_trailer = rng.chance(25);
          item.digest_err = !item.no_trailer && rng.chance(20);
        end else begin
          item.kind = rng.chance(70) ? ITEM_CQE : ITEM_R2T;
          item.payload = random_bytes(16);
          item.plain_cid = (TB_PLAIN_GEN << 12) | int'(rng.range(0, 4095));
          if (item.kind == ITEM_CQE) begin
            item.payload[12] = item.plain_cid[7:0];
            item.payload[13] = item.plain_cid[15:8];
          end
        end
        script[s].push_back(item);
      end
    end
    stop = cycle + 40000;
    while ((script[0].size() != 0 || script[1].size() != 0 || plain_exp[0].size() != 0 ||
            plain_exp[1].size() != 0) && cycle < stop) begin
      int s = int'(rng.range(2, SLOTS - 1));
      cfg_wr_t c;
      c = '0;
      c.conn = CONN_ID_W'(slot_conn[s]);
      c.mode.role = ROLE_INITIATOR;
      cfg_q.push_back(c);
      c.mode.enable = 1'b1;
      cfg_q.push_back(c);
      repeat (int'(rng.range(2, 12))) @(posedge clk);
    end
    while (cfg_q.size() != 0) @(posedge clk);
    finish_phase();
  endtask

  `include "tb_ero_place_fence.svh"

  // MAIN SEQUENCE
  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rng = new(64'(seed));
    errors = 0;
    checks = 0;
    next_region = 64'h0000_0012_3400_0000;
    throughput_mode = 1'b0;
    random_arrived = 1'b0;
    ready_percent = 80;
    write_error_percent = 0;
    b_latency_max = 40;
    plain_latency_max = 0;
    exq_block_until = 0;
    measure_latency = 1'b0;
    measure_release = 1'b0;
    buffer_exact = 1'b0;
    stall_ctx = null;
    stall_slot = -1;
    stall_until = 0;
    fetch_hold_ctx = null;
    fetch_hold_until = 0;
    w_slow_until = 0;
    fence_cmd = '0;
    fence_acks = 0;
    fences_run = 0;
    swept_contexts = 0;
    sweep_setups = 0;
    sweep_closes = 0;
    quiesce_wait_max = 0;
    cap_stall = 1'b0;
    cap_stall_until = 0;
    desc_needs_checked = 0;
    need_pulses = 0;
    desc_held_cycles = 0;
    running = 1'b0;
    probe_setup = 1'b0;
    rst_n = 1'b0;
    set_glb(4, 512, 4);
    repeat (3) @(posedge clk);

    // Directed: no errors, full readiness, short latencies
    ready_percent = 100;
    b_latency_max = 8;
    run_traffic("directed", 6, 0, 1'b0, 0);
    run_latency();
    run_own_hold();

    // Exception queue held off while other connections' capsules must keep flowing
    ready_percent = 90;
    b_latency_max = 20;
    run_exq_blocked();

    // Throughput of back-to-back response capsules
    run_throughput();

    // Data needs while finished records are held
    ready_percent = 85;
    b_latency_max = 40;
    run_finish_hold();

    // Fences during a 4 KiB burst and during an extent fetch, with write responses held back
    ready_percent = 85;
    b_latency_max = 40;
    run_fence(1'b0);
    run_fence(1'b1);

    // Random traffic with backpressure, errors and faults
    for (int p = 0; p < RANDOM_PHASES; p++) begin
      ready_percent = int'(rng.range(50, 95));
      b_latency_max = int'(rng.range(10, 300));
      write_error_percent = (p % 2 == 1) ? 3 : 0;
      random_arrived = p % 3 == 2;
      set_glb(int'(rng.range(1, 6)), 64 * int'(rng.range(1, 16)), int'(rng.range(0, 6)));
      run_traffic($sformatf("random%0d", p), int'(rng.range(4, 12)), 1 + p % 3, p % 2 == 1, 0);
    end

    // Reset in mid-traffic, then clean traffic again
    write_error_percent = 0;
    random_arrived = 1'b0;
    run_traffic("interrupted", 10, 1, 1'b0, int'(rng.range(200, 3000)));
    set_glb(4, 512, 4);
    run_traffic("after_reset", 6, 1, 1'b0, 0);

    // Enables of idle connections while capsules stream with cap ready half of the time
    ready_percent = 50;
    run_enable_churn();

    // Target transfers ended by data outside them, and ranges that end at 2^32
    ready_percent = 85;
    run_target_range(1'b0);
    run_target_range(1'b1);

    check(overtakes > 0, "no control read passed a data read in the buffer model");
    if (errors == 0) begin
      string figures;
      figures = $sformatf(
          "CONNS %0d CONTEXTS %0d, %0d phases, %0d resets, %0d checks, ",
          CONNS,
          CONTEXTS,
          phases_run,
          resets,
          checks
      );
      figures = {
        figures,
        $sformatf("%0d bytes placed in %0d bursts (largest %0d), ", placed_bytes, bursts, max_burst)
      };
      figures = {
        figures,
        $sformatf(
            "%0d records, %0d completions, %0d raw, %0d errors reported, ",
            cap_records,
            completions,
            exq_records,
            errors_seen
        )
      };
      figures = {
        figures, $sformatf("%0.2f capsules a cycle, %0d paired beats, ", throughput, pair_beats)
      };
      figures = {
        figures,
        $sformatf(
            "plain capsule latency max %0d mean %0.1f cycles, ",
            plain_latency_max,
            (plain_latency_count == 0) ? 0.0 : real'(plain_latency_sum) / plain_latency_count
        )
      };
      figures = {
        figures,
        $sformatf("release after last write and record max %0d cycles, ", release_latency_max)
      };
      figures = {
        figures,
        $sformatf(
            "%0d extent fetches, %0d read errors, %0d write errors, ",
            fetches,
            read_errors,
            write_errors
        )
      };
      figures = {
        figures,
        $sformatf(
            "%0d digest errors, %0d range errors, %0d tag faults, ",
            digest_errors,
            range_errors,
            tag_faults
        )
      };
      figures = {
        figures, $sformatf("%0d control reads ending inside a record, ", mid_record_reads)
      };
      figures = {
        figures, $sformatf("%0d cuts on all-arrived, %0d SQE fragments, ", arrived_cuts, fragments)
      };
      figures = {
        figures,
        $sformatf(
            "%0d control reads passed data reads, %0d control beats, ", overtakes, ctl_beats_routed
        )
      };
      figures = {
        figures,
        $sformatf("%0d data needs (%0d after a descriptor), ", need_pulses, desc_needs_checked)
      };
      figures = {figures, $sformatf("%0d cycles with a descriptor held, ", desc_held_cycles)};
      figures = {
        figures,
        $sformatf(
            "%0d fences, %0d contexts swept, %0d setups and %0d closes during sweeps, ",
            fences_run,
            swept_contexts,
            sweep_setups,
            sweep_closes
        )
      };
      figures = {figures, $sformatf("quiesce wait max %0d cycles, ", quiesce_wait_max)};
      figures = {figures, $sformatf("%0d cycles, seed %0d", cycle, seed)};
      $display("PASS tb_ero_place: %s", figures);
    end else begin
      $display("FAIL tb_ero_place: %0d errors in %0d checks, seed %0d", errors, checks, seed);
      $fatal(1, "failed");
    end
    $finish;
  end

endmodule
