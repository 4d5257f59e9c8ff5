// Work-request intake: request pool, per-connection lists, context setup and retry notices.
module ero_tx_intake
  import ero_pkg::*;
#(
    parameter int CONNS = 1024,
    parameter int POOL = 512,
    localparam int CONN_W = $clog2(CONNS),
    localparam int ENTRY_W = $clog2(POOL)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Work requests
    input  logic                  i_wr_tvalid,
    output logic                  o_wr_tready,
    input  logic [    BEAT_W-1:0] i_wr_tdata,
    input  logic [BEAT_BYTES-1:0] i_wr_tkeep,
    input  logic                  i_wr_tlast,

    input logic     i_cfg_valid,
    input cfg_wr_t  i_cfg,
    input glb_cfg_t i_glb,

    // Context setup through place
    output logic       o_ctx_valid,
    input  logic       i_ctx_ready,
    output ctx_setup_t o_ctx,
    input  logic       i_ctx_done,

    // Notices to the capsule stream
    output logic    o_ntc_valid,
    input  logic    i_ntc_ready,
    output notice_t o_ntc,

    // Ready requests to the builder
    output logic                   o_ready_valid,
    output logic [  CONN_ID_W-1:0] o_ready_conn,
    output logic [TXB_ENTRY_W-1:0] o_ready_entry,
    input  logic                   i_ready_room,   // room for three more ready events

    // Request reads and retires by the builder
    input  logic                       i_desc_re,
    input  logic     [TXB_ENTRY_W-1:0] i_desc_entry,
    output tx_desc_t                   o_desc,
    input  logic                       i_pool_hold,     // a pool read follows in the next cycle
    input  logic                       i_pool_re,
    input  logic     [TXB_ENTRY_W-1:0] i_pool_entry,
    input  logic     [            1:0] i_pool_beat,
    output logic     [     BEAT_W-1:0] o_pool_rdata,
    input  logic                       i_retire_valid,
    output logic                       o_retire_ready,
    input  logic     [  CONN_ID_W-1:0] i_retire_conn,
    input  logic     [TXB_ENTRY_W-1:0] i_retire_entry,

    // Fence bus
    input  fence_cmd_t i_fence,
    output logic       o_fence_ack,

    output logic o_init_done
);

  localparam int BEATS_PER_ENTRY = 3;
  localparam int POOL_ADDR_W = $clog2(POOL * BEATS_PER_ENTRY);
  localparam int COUNT_W = ENTRY_W + 1;
  localparam int NOTICE_DEPTH = 4;
  localparam int SWEEP_W = $clog2((CONNS > POOL ? CONNS : POOL) + 1);
  localparam int RETIRE_DEPTH = 8;
  localparam int RETIRE_WAIT = 8;
  // The last RESERVE free entries go only to connections holding fewer than RESERVE_FEW, so a few
  // connections without window cannot fill the pool for all.
  localparam int RESERVE = POOL / 4;
  localparam int RESERVE_FEW = 4;

  typedef struct packed {
    logic               retrying;  // later requests return until one carries RESTART
    logic [COUNT_W-1:0] count;     // requests of the connection in the pool
    logic [ENTRY_W-1:0] head;
    logic [ENTRY_W-1:0] tail;
  } conn_state_t;

  typedef enum logic [1:0] {
    VERDICT_ACCEPT,
    VERDICT_RETRY,
    VERDICT_FLUSH
  } verdict_e;

  // INIT SWEEP
  // Clears the connection table and fills the free list with every pool entry.
  logic init_r;
  logic [SWEEP_W-1:0] sweep_r;
  logic sweep_conn_active;
  logic sweep_free_active;
  logic free_push_ready;

  assign sweep_conn_active = init_r && sweep_r < SWEEP_W'(CONNS);
  assign sweep_free_active = init_r && sweep_r < SWEEP_W'(POOL);

  // ENABLED AND FENCED CONNECTIONS
  // A request whose header is taken in the cycle of its connection's mark or later is flushed.
  // Only an enable of a disabled connection ends the fence, because a mode write may keep ENABLE
  // set while the fence runs.
  logic [CONNS-1:0] enabled_r;
  logic [CONNS-1:0] fenced_r;
  logic mark;
  logic enable_now;

  assign mark = i_fence.valid && i_fence.step == FS_MARK;
  assign enable_now = i_cfg_valid && i_cfg.mode.enable && !enabled_r[i_cfg.conn[CONN_W-1:0]];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      enabled_r <= '0;
      fenced_r  <= '0;
    end else begin
      if (i_cfg_valid) begin
        enabled_r[i_cfg.conn[CONN_W-1:0]] <= i_cfg.mode.enable;
      end
      if (enable_now) begin
        fenced_r[i_cfg.conn[CONN_W-1:0]] <= 1'b0;
      end
      if (mark) begin
        fenced_r[i_fence.conn[CONN_W-1:0]] <= 1'b1;
      end
    end
  end

  typedef struct packed {
    logic [CONN_ID_W-1:0]   conn;
    logic [TXB_ENTRY_W-1:0] entry;
  } retire_t;

  retire_t retire_head;

  // BEAT INTAKE
  // Beat 0 of a request reads its connection's state. The verdict is made one cycle later, when
  // the state arrives, and every beat is written to the pool one cycle after it is taken.
  logic beat_take;
  logic first_beat_r;  // the next beat taken starts a request
  logic [1:0] beat_index_r;
  logic notice_room;
  logic ctx_wait_r;
  logic ctx_hold_r;  // the last beat of a request with a context setup was taken last cycle
  logic stream_open;

  // Retires queue up while request headers keep the state RAM busy, so wr pauses once they pile
  // up. A pool read of the builder also pauses wr for one cycle.
  logic retire_pending;
  logic retire_crowded;
  logic retire_pop;

  logic release_valid_r;  // the entry of a request flushed at its last beat waits to be freed

  assign stream_open = !init_r && !ctx_wait_r && !o_ctx_valid && !ctx_hold_r && !release_valid_r;
  assign o_wr_tready = stream_open && notice_room && i_ready_room && !i_pool_hold &&
      !retire_crowded;
  assign beat_take = i_wr_tvalid && o_wr_tready;
  assign retire_pop = retire_pending && !(beat_take && first_beat_r);

  // STAGE B: VERDICT
  logic b_valid_r;  // a header taken last cycle waits for its verdict
  logic b_retire_r;  // a retire read the state last cycle
  logic [CONN_W-1:0] b_retire_conn_r;
  wr_hdr_t b_hdr_r;
  logic b_single_r;  // the request was one beat long
  conn_state_t state_read;
  conn_state_t state_in;
  conn_state_t state_out;
  logic last_write_valid_r;
  logic [CONN_W-1:0] last_write_conn_r;
  conn_state_t last_write_state_r;
  logic [CONN_W-1:0] b_conn;
  verdict_e verdict;
  logic free_valid;
  logic [ENTRY_W-1:0] free_entry;
  logic [ENTRY_W:0] free_count;
  logic free_take;

  assign b_conn = b_retire_r ? b_retire_conn_r : b_hdr_r.conn[CONN_W-1:0];

  // A one-read one-write RAM returns the old word when read and written in one cycle, so the
  // state written by the previous verdict is forwarded. A connection enabled since its last
  // state write starts without a retry.
  logic [CONNS-1:0] fresh_r;

  always_comb begin
    state_in = (last_write_valid_r && last_write_conn_r == b_conn) ? last_write_state_r :
        state_read;
    if (fresh_r[b_conn]) begin
      state_in.retrying = 1'b0;
    end
  end

  always_comb begin
    if (!enabled_r[b_conn] || fenced_r[b_conn]) begin
      verdict = VERDICT_FLUSH;
    end else if (state_in.retrying && !b_hdr_r.flags[WRF_RESTART]) begin
      verdict = VERDICT_RETRY;
    end else if (int'(state_in.count) >= int'(i_glb.pool_cap) || !free_valid ||
                 (int'(free_count) <= RESERVE && int'(state_in.count) >= RESERVE_FEW)) begin
      verdict = VERDICT_RETRY;
    end else begin
      verdict = VERDICT_ACCEPT;
    end
  end

  assign free_take = b_valid_r && !b_retire_r && verdict == VERDICT_ACCEPT;

  always_comb begin
    state_out = state_in;
    if (b_retire_r) begin
      state_out.count = state_in.count - 1'b1;
    end else begin
      case (verdict)
        VERDICT_ACCEPT: begin
          state_out.retrying = 1'b0;
          state_out.count = state_in.count + 1'b1;
          state_out.tail = free_entry;
          if (state_in.count == '0) begin
            state_out.head = free_entry;
          end
        end
        VERDICT_RETRY: state_out.retrying = 1'b1;
        default: ;
      endcase
    end
  end

  // CONNECTION TABLE
  logic state_we;
  logic [CONN_W-1:0] state_waddr;
  conn_state_t state_wdata;
  logic [CONN_W-1:0] sweep_conn;

  assign sweep_conn = CONN_W'(sweep_r);
  assign state_we = sweep_conn_active || b_retire_r || b_valid_r && verdict != VERDICT_FLUSH;
  assign state_waddr = init_r ? sweep_conn : b_conn;
  assign state_wdata = init_r ? '0 : state_out;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fresh_r <= '0;
    end else begin
      if (state_we && !init_r) begin
        fresh_r[b_conn] <= 1'b0;
      end
      if (enable_now) begin
        fresh_r[i_cfg.conn[CONN_W-1:0]] <= 1'b1;
      end
    end
  end

  ero_ram_1r1w #(
      .DEPTH(CONNS),
      .WIDTH($bits(conn_state_t))
  ) u_conn_state (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_re   (beat_take && first_beat_r || retire_pop),
      .i_raddr(retire_pop ? retire_head.conn[CONN_W-1:0] : CONN_W'(i_wr_tdata[32+:16])),
      .o_rdata(state_read),
      .i_we   (state_we),
      .i_waddr(state_waddr),
      .i_wdata(state_wdata)
  );

  // LINKS BETWEEN ENTRIES OF ONE CONNECTION
  logic [ENTRY_W-1:0] next_rdata_unused;

  ero_ram_1r1w #(
      .DEPTH(POOL),
      .WIDTH(ENTRY_W)
  ) u_next (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_re   (1'b0),
      .i_raddr('0),
      .o_rdata(next_rdata_unused),
      .i_we   (free_take && state_in.count != '0),
      .i_waddr(state_in.tail),
      .i_wdata(free_entry)
  );

  // RETIRED ENTRIES
  // A request flushed at its last beat frees its entry the way a retire does, in a cycle
  // without a retire from the builder.
  logic release_push;
  retire_t release_retire;
  logic [$clog2(RETIRE_DEPTH+1)-1:0] retire_count;
  logic retire_in_ready;

  assign release_push = release_valid_r && !i_retire_valid && retire_in_ready;

  ero_fifo #(
      .WIDTH($bits(retire_t)),
      .DEPTH(RETIRE_DEPTH)
  ) u_retire (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_retire_valid || release_push),
      .o_ready(retire_in_ready),
      .i_data (i_retire_valid ? {i_retire_conn, i_retire_entry} : release_retire),
      .o_valid(retire_pending),
      .i_ready(retire_pop),
      .o_data (retire_head),
      .o_count(retire_count),
      .o_empty(),
      .o_full ()
  );

  assign o_retire_ready = retire_in_ready;
  // A retire that has waited RETIRE_WAIT cycles pauses wr too, so back-to-back request headers
  // never starve it.
  logic [$clog2(RETIRE_WAIT+1)-1:0] retire_wait_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      retire_wait_r <= '0;
    end else if (!retire_pending || retire_pop) begin
      retire_wait_r <= '0;
    end else if (int'(retire_wait_r) < RETIRE_WAIT) begin
      retire_wait_r <= retire_wait_r + 1'b1;
    end
  end

  assign retire_crowded = int'(retire_count) >= RETIRE_DEPTH / 2 ||
      int'(retire_wait_r) >= RETIRE_WAIT;

  logic free_push;
  logic [ENTRY_W-1:0] free_push_entry;
  logic [ENTRY_W-1:0] b_retire_entry_r;

  assign free_push = sweep_free_active || b_retire_r;
  assign free_push_entry = b_retire_r ? b_retire_entry_r : ENTRY_W'(sweep_r);

  // FREE ENTRIES
  ero_fifo_ram #(
      .WIDTH(ENTRY_W),
      .DEPTH(POOL)
  ) u_free (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(free_push),
      .o_ready(free_push_ready),
      .i_data (free_push_entry),
      .o_valid(free_valid),
      .i_ready(free_take),
      .o_data (free_entry),
      .o_count(free_count),
      .o_empty(),
      .o_full ()
  );

  // ENTRIES READY FOR THE BUILDER
  // An entry becomes ready once its last beat is stored and its context, if any, is written.
  logic [POOL-1:0] entry_ready_r;

  // REQUEST TRACKING
  logic keep_r;  // the request in flight was accepted
  logic [ENTRY_W-1:0] entry_r;
  logic [ENTRY_W-1:0] cur_entry;
  logic cur_keep;

  assign cur_entry = b_valid_r ? free_entry : entry_r;
  assign cur_keep  = b_valid_r ? verdict == VERDICT_ACCEPT : keep_r;

  // POOL WRITES
  logic write_valid_r;
  logic [1:0] write_index_r;
  logic [BEAT_W-1:0] write_data_r;
  logic write_last_r;
  logic [POOL_ADDR_W-1:0] write_addr;
  logic pool_we;

  assign write_addr = POOL_ADDR_W'(cur_entry) * POOL_ADDR_W'(BEATS_PER_ENTRY) +
      POOL_ADDR_W'(write_index_r);
  assign pool_we = write_valid_r && cur_keep && write_index_r < 2'(BEATS_PER_ENTRY);

  logic [POOL_ADDR_W-1:0] read_addr;

  assign read_addr = POOL_ADDR_W'(i_pool_entry) * POOL_ADDR_W'(BEATS_PER_ENTRY) +
      POOL_ADDR_W'(i_pool_beat);

  ero_ram_sp #(
      .DEPTH(POOL * BEATS_PER_ENTRY),
      .WIDTH(BEAT_W)
  ) u_pool (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (pool_we || i_pool_re),
      .i_we   (pool_we),
      .i_addr (pool_we ? write_addr : read_addr),
      .i_wdata(write_data_r),
      .o_rdata(o_pool_rdata)
  );



  // CONTEXT SETUP
  // Requests that set up a receive context: CapsuleCmd with CTX, and R2T. Their last beat holds the
  // inline extents.
  logic needs_ctx;
  wr_hdr_t hdr_r;  // header of the request in flight
  wr_hdr_t cur_hdr;
  ctx_setup_t ctx_r;
  logic ctx_valid_r;
  logic [TAG_W-1:0] ctx_tag;
  extent_t [3:0] extents;

  assign cur_hdr = b_valid_r ? b_hdr_r : hdr_r;
  assign needs_ctx = cur_hdr.op == WR_R2T ||
      (cur_hdr.op == WR_CAPSULE_CMD && cur_hdr.flags[WRF_CTX]);
  assign ctx_tag = (cur_hdr.op == WR_R2T) ? cur_hdr.ttag : cur_hdr.cccid;

  // LAST BEAT
  // A request is decided again at its last beat: one whose connection was marked since its
  // header is flushed there, sets up no context and frees its entry.
  logic kept;
  logic late_flush;

  assign late_flush = write_valid_r && write_last_r && cur_keep &&
      fenced_r[cur_hdr.conn[CONN_W-1:0]];
  assign kept = write_valid_r && write_last_r && cur_keep && !late_flush;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      release_valid_r <= 1'b0;
    end else if (late_flush) begin
      release_valid_r <= 1'b1;
    end else if (release_push) begin
      release_valid_r <= 1'b0;
    end
    if (late_flush) begin
      release_retire.conn  <= cur_hdr.conn[CONN_ID_W-1:0];
      release_retire.entry <= cur_entry;
    end
  end

  always_comb begin
    for (int slot = 0; slot < 4; slot++) begin
      extents[slot].addr = write_data_r[128*slot+:64];
      extents[slot].len  = write_data_r[128*slot+64+:32];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ctx_valid_r <= 1'b0;
      ctx_wait_r <= 1'b0;
      ctx_r <= '0;
    end else begin
      if (kept && needs_ctx) begin
        ctx_valid_r <= 1'b1;
        ctx_wait_r <= 1'b1;
        ctx_r.index <= ctx_tag[CTX_ID_W-1:0];
        ctx_r.gen <= ctx_tag[TAG_W-1:CTX_ID_W];
        ctx_r.conn <= cur_hdr.conn[CONN_ID_W-1:0];
        ctx_r.cccid <= cur_hdr.cccid;
        ctx_r.base_off <= (cur_hdr.op == WR_R2T) ? cur_hdr.data_off : '0;
        ctx_r.length <= cur_hdr.data_len;
        ctx_r.ext <= extents;
        ctx_r.inline_cnt <= (cur_hdr.inline_cnt > 8'd4) ? 3'd4 : cur_hdr.inline_cnt[2:0];
        ctx_r.list_addr <= cur_hdr.list_addr;
        ctx_r.list_cnt <= cur_hdr.list_cnt;
      end else if (ctx_valid_r && i_ctx_ready) begin
        ctx_valid_r <= 1'b0;
      end
      if (ctx_wait_r && i_ctx_done) begin
        ctx_wait_r <= 1'b0;
      end
    end
  end

  // A request that follows a context setup must not become ready before it, so wr pauses from the
  // setup's last beat until the setup is raised.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ctx_hold_r <= 1'b0;
    end else begin
      ctx_hold_r <= beat_take && i_wr_tlast && cur_keep && needs_ctx;
    end
  end

  // REQUEST DESCRIPTORS
  // Written with the request's last beat. Bytes 0..15 of beat 1 are taken when beat 1 is last,
  // which covers the CQE of a CapsuleResp.
  tx_desc_t desc_wdata;

  always_comb begin
    desc_wdata = '0;
    desc_wdata.op = cur_hdr.op;
    desc_wdata.flags = cur_hdr.flags;
    desc_wdata.raw_len = cur_hdr.raw_len;
    desc_wdata.cookie = cur_hdr.cookie;
    desc_wdata.pay_addr = cur_hdr.pay_addr;
    desc_wdata.cccid = cur_hdr.cccid;
    desc_wdata.ttag = cur_hdr.ttag;
    desc_wdata.data_off = cur_hdr.data_off;
    desc_wdata.data_len = cur_hdr.data_len;
    if (write_index_r == 2'd1) begin
      desc_wdata.word = write_data_r[127:0];
    end
  end

  ero_ram_1r1w #(
      .DEPTH(POOL),
      .WIDTH($bits(tx_desc_t))
  ) u_desc (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_re   (i_desc_re),
      .i_raddr(i_desc_entry),
      .o_rdata(o_desc),
      .i_we   (kept),
      .i_waddr(cur_entry),
      .i_wdata(desc_wdata)
  );

  assign o_ctx_valid = ctx_valid_r;
  assign o_ctx = ctx_r;

  // Entry ready marks, one per pool entry
  logic ctx_entry_valid_r;
  logic [ENTRY_W-1:0] ctx_entry_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      entry_ready_r <= '0;
      ctx_entry_valid_r <= 1'b0;
      ctx_entry_r <= '0;
    end else begin
      if (free_take) begin
        entry_ready_r[free_entry] <= 1'b0;
      end
      if (kept) begin
        if (needs_ctx) begin
          ctx_entry_valid_r <= 1'b1;
          ctx_entry_r <= cur_entry;
        end else begin
          entry_ready_r[cur_entry] <= 1'b1;
        end
      end
      if (ctx_wait_r && i_ctx_done) begin
        entry_ready_r[ctx_entry_r] <= 1'b1;
        ctx_entry_valid_r <= 1'b0;
      end
    end
  end

  // READY EVENTS
  logic ready_valid_r;
  logic [CONN_ID_W-1:0] ready_conn_r;
  logic [TXB_ENTRY_W-1:0] ready_entry_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ready_valid_r <= 1'b0;
    end else begin
      ready_valid_r <= (kept && !needs_ctx) || (ctx_wait_r && i_ctx_done);
    end
    if (ctx_wait_r && i_ctx_done) begin
      ready_conn_r  <= ctx_r.conn;
      ready_entry_r <= ctx_entry_r;
    end else begin
      ready_conn_r  <= cur_hdr.conn[CONN_ID_W-1:0];
      ready_entry_r <= cur_entry;
    end
  end

  assign o_ready_valid = ready_valid_r;
  assign o_ready_conn  = ready_conn_r;
  assign o_ready_entry = ready_entry_r;

  // PIPELINE REGISTERS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      init_r <= 1'b1;
      sweep_r <= '0;
      first_beat_r <= 1'b1;
      beat_index_r <= '0;
      b_valid_r <= 1'b0;
      b_retire_r <= 1'b0;
      b_retire_conn_r <= '0;
      b_retire_entry_r <= '0;
      b_hdr_r <= '0;
      b_single_r <= 1'b0;
      hdr_r <= '0;
      keep_r <= 1'b0;
      entry_r <= '0;
      write_valid_r <= 1'b0;
      write_index_r <= '0;
      write_data_r <= '0;
      write_last_r <= 1'b0;
      last_write_valid_r <= 1'b0;
      last_write_conn_r <= '0;
      last_write_state_r <= '0;
    end else begin
      // The free list is not ready in the first cycle after reset, so the sweep waits for it.
      if (init_r && (free_push_ready || !sweep_free_active)) begin
        sweep_r <= sweep_r + 1'b1;
        if (!sweep_conn_active && !sweep_free_active) begin
          init_r <= 1'b0;
        end
      end

      b_valid_r  <= beat_take && first_beat_r;
      b_retire_r <= retire_pop;
      if (retire_pop) begin
        b_retire_conn_r  <= retire_head.conn[CONN_W-1:0];
        b_retire_entry_r <= retire_head.entry;
      end
      if (beat_take && first_beat_r) begin
        b_hdr_r <= wr_hdr_t'(i_wr_tdata);
        b_single_r <= i_wr_tlast;
      end

      if (beat_take) begin
        first_beat_r <= i_wr_tlast;
        beat_index_r <= i_wr_tlast ? 2'd0 : (beat_index_r == 2'd3 ? 2'd3 : beat_index_r + 1'b1);
      end

      write_valid_r <= beat_take;
      if (beat_take) begin
        write_index_r <= beat_index_r;
        write_data_r  <= i_wr_tdata;
        write_last_r  <= i_wr_tlast;
      end

      if (b_valid_r) begin
        hdr_r   <= b_hdr_r;
        keep_r  <= verdict == VERDICT_ACCEPT;
        entry_r <= free_entry;
      end

      last_write_valid_r <= b_retire_r || b_valid_r && verdict != VERDICT_FLUSH;
      if (b_valid_r || b_retire_r) begin
        last_write_conn_r  <= b_conn;
        last_write_state_r <= state_out;
      end
    end
  end

  // NOTICES
  // Room for a notice is checked before a request's first beat is taken, so a verdict never waits.
  logic [$clog2(NOTICE_DEPTH+1)-1:0] notice_count;
  logic notice_push;
  notice_t notice;

  assign notice_room = notice_count <= ($clog2(NOTICE_DEPTH + 1))'(NOTICE_DEPTH - 2);
  assign notice_push = b_valid_r && verdict != VERDICT_ACCEPT || late_flush;

  always_comb begin
    notice = '0;
    notice.conn = cur_hdr.conn[CONN_ID_W-1:0];
    notice.rtype = (late_flush || verdict == VERDICT_FLUSH) ? CAP_FLUSHED : CAP_RETRY;
    notice.data[63:0] = cur_hdr.cookie;
    notice.data[79:64] = cur_hdr.conn;
    notice.data[87:80] = cur_hdr.op;
  end

  ero_fifo #(
      .WIDTH($bits(notice_t)),
      .DEPTH(NOTICE_DEPTH)
  ) u_notice (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(notice_push),
      .o_ready(),
      .i_data (notice),
      .o_valid(o_ntc_valid),
      .i_ready(i_ntc_ready),
      .o_data (o_ntc),
      .o_count(notice_count),
      .o_empty(),
      .o_full ()
  );

  assign o_init_done = !init_r;

  logic unused_intake;
  assign unused_intake = ^{next_rdata_unused, entry_ready_r, i_wr_tkeep, b_single_r, i_retire_conn,
                          cur_hdr.rsvd, cur_hdr.rsvd1, cur_hdr.rsvd2, cur_hdr.rsvd3};

  // QUIESCE
  // The connection is quiet once no accepted request of it is between its header and its ready
  // event, and no context setup of it waits for place. Requests taken after the mark are
  // flushed, so it stays quiet.
  logic quiesce_pending_r;
  logic [CONN_W-1:0] quiesce_conn_r;
  logic quiesce_busy;
  logic fence_ack_r;

  assign quiesce_busy = (cur_keep && cur_hdr.conn[CONN_W-1:0] == quiesce_conn_r &&
      (b_valid_r || !first_beat_r || write_valid_r)) ||
      (ctx_wait_r && ctx_r.conn[CONN_W-1:0] == quiesce_conn_r) ||
      (release_valid_r && release_retire.conn[CONN_W-1:0] == quiesce_conn_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      quiesce_pending_r <= 1'b0;
      fence_ack_r <= 1'b0;
    end else begin
      fence_ack_r <= quiesce_pending_r && !quiesce_busy;
      if (i_fence.valid && i_fence.step == FS_QUIESCE) begin
        quiesce_pending_r <= 1'b1;
      end else if (!quiesce_busy) begin
        quiesce_pending_r <= 1'b0;
      end
    end
    if (i_fence.valid && i_fence.step == FS_QUIESCE) begin
      quiesce_conn_r <= i_fence.conn[CONN_W-1:0];
    end
  end

  assign o_fence_ack = fence_ack_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_notice_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) notice_push |-> notice_count < ($clog2(
      NOTICE_DEPTH + 1
  ))'(NOTICE_DEPTH));

  a_accept_has_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) free_take |-> free_valid);

  a_count_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      b_valid_r |-> int'(state_in.count) <= POOL);

  a_ctx_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_ctx_valid && !i_ctx_ready |=> o_ctx_valid && $stable(
      o_ctx
  ));

  a_request_length :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      beat_take |-> beat_index_r < 2'(BEATS_PER_ENTRY));

  a_ctx_entry_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ctx_wait_r |-> ctx_entry_valid_r);

  a_retire_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) b_retire_r |-> !b_valid_r);

  a_retire_has_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) b_retire_r |-> state_in.count != '0);

  a_retire_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_retire_valid |-> o_retire_ready);

  a_pool_read_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pool_re |-> !pool_we);

  a_free_push_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) b_retire_r |-> free_push_ready);

  a_no_entry_when_fenced :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      free_take |-> !fenced_r[b_conn] && enabled_r[b_conn]);

  a_quiet_at_ack :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_fence_ack |-> !(ctx_wait_r && ctx_r.conn[CONN_W-1:0] == quiesce_conn_r) &&
      !(o_ctx_valid && o_ctx.conn[CONN_W-1:0] == quiesce_conn_r));

  a_fence_conn_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_fence.valid |-> int'(i_fence.conn) < CONNS);

  a_one_notice :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      late_flush |-> !(b_valid_r && verdict != VERDICT_ACCEPT) && !release_valid_r);

  a_no_beat_during_ctx :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ctx_wait_r |-> !beat_take);
`endif

endmodule
