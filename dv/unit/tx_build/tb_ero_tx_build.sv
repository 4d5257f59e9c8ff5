// Testbench of the transmit path: intake, scheduler and segment builder against the model.
module tb_ero_tx_build;
  import ero_pkg::*;
  import ero_model_pkg::*;

  parameter int CONNS = 4;
  parameter int TXLAND_BYTES = 65536;

  localparam longint WATCHDOG_CYCLES = 400_000;
  localparam int INIT_CYCLES_MAX = 4160;
  localparam int RATE_WARM = 2_000;
  localparam int RATE_CYCLES = 2_000;
  localparam real RATE_DATA_TARGET = 1.0;  // tx beats a cycle, 4 KiB data PDUs with both digests
  localparam real RATE_RESP_TARGET = 0.5;  // CapsuleResp PDUs a cycle with header digest
  localparam int CELLS = TXLAND_BYTES / CELL_BYTES;
  localparam int FENCE_WAIT = 20_000;  // cycles from the drop step to the acknowledge
  localparam int STALL_HOLD = 1_500;  // cycles a stalled read holds the drop back
  localparam int SEQUENCE_GAP = 1_100;  // the buffer flush and the context sweep before the drop
  // A segment cut before the mark may still start on tx within this many tx beats of the mark,
  // while the output FIFO and the chunk pipeline drain.
  localparam int MARK_SLACK_BEATS = 128;
  localparam longint REGION_BYTES = 64'h10_0000;  // payload of connection c lies at c MiB

  // CLOCK AND RESET
  logic   clk;
  logic   rst_n;
  longint cycle;

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  // SIGNALS
  logic cfg_valid;
  cfg_wr_t cfg;
  glb_cfg_t glb;
  logic wr_tvalid;
  logic wr_tready;
  logic [BEAT_W-1:0] wr_tdata;
  logic wr_tlast;
  logic ctx_valid;
  logic ctx_ready;
  ctx_setup_t ctx;
  logic ctx_done;
  logic intake_ntc_valid;
  logic intake_ntc_ready;
  notice_t intake_ntc;
  logic ready_valid;
  logic [CONN_ID_W-1:0] ready_conn;
  logic [TXB_ENTRY_W-1:0] ready_entry;
  logic ready_room;
  logic desc_re;
  logic [TXB_ENTRY_W-1:0] desc_entry;
  tx_desc_t desc;
  logic pool_hold;
  logic pool_re;
  logic [TXB_ENTRY_W-1:0] pool_entry;
  logic [1:0] pool_beat;
  logic [BEAT_W-1:0] pool_rdata;
  logic retire_valid;
  logic retire_ready;
  logic [CONN_ID_W-1:0] retire_conn;
  logic [TXB_ENTRY_W-1:0] retire_entry;
  logic intake_init_done;
  logic txcr_valid;
  logic txcr_ready;
  credit_t txcr;
  logic work_valid;
  logic [CONN_ID_W-1:0] work_conn;
  logic idle_valid;
  logic [CONN_ID_W-1:0] idle_conn;
  logic block_valid;
  logic [CONN_ID_W-1:0] block_conn;
  logic block;
  logic job_valid;
  logic job_ready;
  logic [CONN_ID_W-1:0] job_conn;
  logic [15:0] job_bytes;
  logic done_valid;
  logic [CONN_ID_W-1:0] done_conn;
  logic [15:0] done_max;
  logic [15:0] done_used;
  logic sched_init_done;
  logic arvalid;
  logic arready;
  logic [AXI_ID_W-1:0] arid;
  logic [ADDR_W-1:0] araddr;
  logic [7:0] arlen;
  logic rvalid;
  logic rready;
  logic [AXI_ID_W-1:0] rid;
  logic [BEAT_W-1:0] rdata;
  logic [1:0] rresp;
  logic rlast;
  logic tx_tvalid;
  logic tx_tready;
  logic [BEAT_W-1:0] tx_tdata;
  logic [BEAT_BYTES-1:0] tx_tkeep;
  logic tx_tlast;
  rx_user_t tx_tuser;
  logic build_ntc_valid;
  logic build_ntc_ready;
  notice_t build_ntc;
  logic ntc_valid;
  logic ntc_ready;
  notice_t ntc;
  logic err_valid;
  err_t err;
  logic build_init_done;
  logic init_done;
  fence_cmd_t fence;
  logic intake_fence_ack;
  logic sched_fence_ack;
  logic build_fence_ack;

  assign init_done = intake_init_done && sched_init_done && build_init_done;

  // DESIGN
  ero_tx_intake #(
      .CONNS(CONNS)
  ) u_intake (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_wr_tvalid   (wr_tvalid && init_done),
      .o_wr_tready   (wr_tready),
      .i_wr_tdata    (wr_tdata),
      .i_wr_tkeep    ('1),
      .i_wr_tlast    (wr_tlast),
      .i_cfg_valid   (cfg_valid),
      .i_cfg         (cfg),
      .i_glb         (glb),
      .o_ctx_valid   (ctx_valid),
      .i_ctx_ready   (ctx_ready),
      .o_ctx         (ctx),
      .i_ctx_done    (ctx_done),
      .o_ntc_valid   (intake_ntc_valid),
      .i_ntc_ready   (intake_ntc_ready),
      .o_ntc         (intake_ntc),
      .o_ready_valid (ready_valid),
      .o_ready_conn  (ready_conn),
      .o_ready_entry (ready_entry),
      .i_ready_room  (ready_room),
      .i_desc_re     (desc_re),
      .i_desc_entry  (desc_entry),
      .o_desc        (desc),
      .i_pool_hold   (pool_hold),
      .i_pool_re     (pool_re),
      .i_pool_entry  (pool_entry),
      .i_pool_beat   (pool_beat),
      .o_pool_rdata  (pool_rdata),
      .i_retire_valid(retire_valid),
      .o_retire_ready(retire_ready),
      .i_retire_conn (retire_conn),
      .i_retire_entry(retire_entry),
      .i_fence       (fence),
      .o_fence_ack   (intake_fence_ack),
      .o_init_done   (intake_init_done)
  );

  ero_tx_sched #(
      .CONNS(CONNS)
  ) u_sched (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_cfg_valid  (cfg_valid),
      .i_cfg        (cfg),
      .i_glb        (glb),
      .i_txcr_valid (txcr_valid && init_done),
      .o_txcr_ready (txcr_ready),
      .i_txcr       (txcr),
      .i_work_valid (work_valid),
      .i_work_conn  (work_conn),
      .i_idle_valid (idle_valid),
      .i_idle_conn  (idle_conn),
      .i_block_valid(block_valid),
      .i_block_conn (block_conn),
      .i_block      (block),
      .o_job_valid  (job_valid),
      .i_job_ready  (job_ready),
      .o_job_conn   (job_conn),
      .o_job_bytes  (job_bytes),
      .i_done_valid (done_valid),
      .i_done_conn  (done_conn),
      .i_done_max   (done_max),
      .i_done_used  (done_used),
      .i_fence      (fence),
      .o_fence_ack  (sched_fence_ack),
      .o_init_done  (sched_init_done)
  );

  ero_tx_build #(
      .CONNS       (CONNS),
      .TXLAND_BYTES(TXLAND_BYTES)
  ) u_build (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_cfg_valid   (cfg_valid),
      .i_cfg         (cfg),
      .i_job_valid   (job_valid),
      .o_job_ready   (job_ready),
      .i_job_conn    (job_conn),
      .i_job_bytes   (job_bytes),
      .o_work_valid  (work_valid),
      .o_work_conn   (work_conn),
      .o_idle_valid  (idle_valid),
      .o_idle_conn   (idle_conn),
      .o_block_valid (block_valid),
      .o_block_conn  (block_conn),
      .o_block       (block),
      .o_done_valid  (done_valid),
      .o_done_conn   (done_conn),
      .o_done_max    (done_max),
      .o_done_used   (done_used),
      .i_ready_valid (ready_valid),
      .i_ready_conn  (ready_conn),
      .i_ready_entry (ready_entry),
      .o_ready_room  (ready_room),
      .o_desc_re     (desc_re),
      .o_desc_entry  (desc_entry),
      .i_desc        (desc),
      .o_pool_hold   (pool_hold),
      .o_pool_re     (pool_re),
      .o_pool_entry  (pool_entry),
      .o_pool_beat   (pool_beat),
      .i_pool_rdata  (pool_rdata),
      .o_retire_valid(retire_valid),
      .i_retire_ready(retire_ready),
      .o_retire_conn (retire_conn),
      .o_retire_entry(retire_entry),
      .o_axi_arvalid (arvalid),
      .i_axi_arready (arready),
      .o_axi_arid    (arid),
      .o_axi_araddr  (araddr),
      .o_axi_arlen   (arlen),
      .i_axi_rvalid  (rvalid),
      .o_axi_rready  (rready),
      .i_axi_rid     (rid),
      .i_axi_rdata   (rdata),
      .i_axi_rresp   (rresp),
      .i_axi_rlast   (rlast),
      .o_tx_tvalid   (tx_tvalid),
      .i_tx_tready   (tx_tready),
      .o_tx_tdata    (tx_tdata),
      .o_tx_tkeep    (tx_tkeep),
      .o_tx_tlast    (tx_tlast),
      .o_tx_tuser    (tx_tuser),
      .o_ntc_valid   (build_ntc_valid),
      .i_ntc_ready   (build_ntc_ready),
      .o_ntc         (build_ntc),
      .o_err_valid   (err_valid),
      .o_err         (err),
      .i_fence       (fence),
      .o_fence_ack   (build_fence_ack),
      .o_init_done   (build_init_done)
  );

  ero_ntc_merge u_merge (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_intake_valid(intake_ntc_valid),
      .o_intake_ready(intake_ntc_ready),
      .i_intake      (intake_ntc),
      .i_build_valid (build_ntc_valid),
      .o_build_ready (build_ntc_ready),
      .i_build       (build_ntc),
      .o_ntc_valid   (ntc_valid),
      .i_ntc_ready   (ntc_ready),
      .o_ntc         (ntc)
  );

  // MODELS
  ero_host_memory memory;
  ero_tx_model model;
  ero_random rng;
  ero_conn_mode modes[CONNS];
  string test_name;
  int unsigned errors;
  int unsigned seed;
  int unsigned ready_percent;  // tx and R ready probability
  int unsigned read_latency;
  int unsigned wr_percent;  // cycles before a read's first beat may return
  longint window[CONNS];  // credit given minus bytes sent
  longint sent_bytes;
  longint sent_beats;
  longint notices_seen;
  longint pdus_sent;
  longint requests_done;

  function automatic int unsigned below(int unsigned limit);
    return (limit == 0) ? 0 : rng.range(0, limit - 1);
  endfunction

  function automatic void fail(string text);
    errors++;
    if (errors <= 20) $error("tb_ero_tx_build: %s", text);
  endfunction

  // FENCE STATE
  // Each accepted request is tracked with the answers it got. A connection is live, fenced from
  // its mark, or dropped from the acknowledge of its drop step until it is enabled again.
  typedef enum {
    CONN_LIVE,
    CONN_FENCED,
    CONN_DROPPED
  } conn_phase_e;

  class tracked_request;
    ero_tx_expected_request entry;
    int unsigned epoch;
    int unsigned done_count;
    int unsigned flushed_count;
    int unsigned retry_count;
    bit expect_retry;
    longint answer_cycle;  // of its CAP_FLUSHED or CAP_RETRY
  endclass

  tracked_request tracked[$];
  tracked_request by_cookie[bit [63:0]];
  conn_phase_e phase[CONNS];
  int unsigned epoch[CONNS];
  bit credit_stop[CONNS];
  bit read_stall[CONNS];
  bit read_error_next[CONNS];
  int unsigned errors_expected[CONNS];
  longint bytes_after_mark[CONNS];
  longint mark_cycle[CONNS];
  longint mark_beats[CONNS];  // tx beats of every connection before the mark
  int unsigned intake_acks;
  longint intake_ack_cycle;
  int unsigned sched_acks;
  int unsigned build_acks;
  int unsigned drops_sent;
  bit blocked[CONNS];  // by the last block or unblock event
  bit blocked_at_mark[CONNS];
  bit fences_done;
  bit tx_hold;  // tx takes nothing
  bit tx_slow;  // tx takes a beat in ten cycles

  // WORK REQUESTS
  // A request is submitted to the model once its last beat has been taken.
  ero_work_request pending[$];
  ero_beat beats[$];
  ero_work_request current;
  int unsigned beat_index;
  longint unsigned owed_limit;
  longint window_level;  // credit is granted while the unused window is below this
  int unsigned credit_max;
  bit go;
  bit credit_go;  // rate runs fill the pool before any window is given
  bit wr_hold;  // the beat wr_hold_beat of the request on wr waits
  int unsigned wr_hold_beat;
  bit intake_marked[CONNS];  // from the cycle of the mark
  longint intake_mark_cycle[CONNS];

  always @(posedge clk) begin
    if (!rst_n) begin
      wr_tvalid <= 1'b0;
      beat_index = 0;
      current = null;
    end else begin
      if (fence.valid && fence.step == FS_MARK && int'(fence.conn) < CONNS) begin
        intake_marked[int'(fence.conn)] = 1'b1;
        intake_mark_cycle[int'(fence.conn)] = cycle;
      end
      if (wr_tvalid && wr_tready) begin
        if (test_name == "fence_intake" && beat_index == 0) intake_header(current);
        beat_index++;
        if (wr_tlast) begin
          if (test_name == "fence_intake") intake_last(current);
          else track(model.submit(current, modes[current.conn]));
          current = null;
          beat_index = 0;
        end
      end
      // The first queued request of a connection below its limit, so one slow connection does not
      // hold up the feed of the others
      if (current == null && go && pending.size() != 0) begin
        bit seen[CONNS];
        seen = '{default: 1'b0};
        for (int index = 0; index < pending.size() && index < 16; index++) begin
          int unsigned conn;
          conn = pending[index].conn;
          if (!seen[conn]) begin
            seen[conn] = 1'b1;
            if (current == null && (phase[conn] == CONN_LIVE || test_name == "fence_intake") &&
                model.owed_bytes(
                    conn
                ) < owed_limit) begin
              current = pending[index];
              pending.delete(index);
              beats.delete();
              current.to_beats(beats);
            end
          end
        end
      end
      if (current != null && !(wr_hold && beat_index == wr_hold_beat) && (beat_index != 0 || below(
              100
          ) < wr_percent)) begin
        wr_tvalid <= 1'b1;
        wr_tdata  <= beats[beat_index].data;
        wr_tlast  <= beat_index == beats.size() - 1;
      end else begin
        wr_tvalid <= 1'b0;
      end
    end
  end

  // Fence runs keep every connection busy until the last fence is done.
  always @(posedge clk) begin
    if (rst_n && go && test_name == "fence" && !fences_done && pending.size() < 60) begin
      pending.push_back(make_request(below(CONNS), below(6)));
    end
  end

  // CONTEXT SETUP
  // Place is stood in for: the setup is taken at once and acknowledged a few cycles later.
  int unsigned ctx_delay;

  assign ctx_ready = 1'b1;

  always @(posedge clk) begin
    if (!rst_n) begin
      ctx_done <= 1'b0;
      ctx_delay = 0;
    end else begin
      ctx_done <= 1'b0;
      if (ctx_valid && ctx_ready) begin
        ctx_delay = 3 + below(6);
      end else if (ctx_delay != 0) begin
        ctx_delay--;
        if (ctx_delay == 0) ctx_done <= 1'b1;
      end
    end
  end

  // SEND WINDOW
  always @(posedge clk) begin
    if (!rst_n) begin
      txcr_valid <= 1'b0;
    end else begin
      if (txcr_valid && txcr_ready) begin
        window[int'(txcr.conn)] += longint'(txcr.bytes);
      end
      if (!(txcr_valid && !txcr_ready)) begin
        int unsigned conn;
        conn = below(CONNS);
        txcr_valid <= credit_go && window[conn] < window_level && below(
            100
        ) < 30 && phase[conn] == CONN_LIVE && !credit_stop[conn];
        txcr.conn <= CONN_ID_W'(conn);
        txcr.bytes <= CREDIT_W'(1 + below(credit_max));
      end
    end
  end

  // PDU DECODE
  // The stream of each connection is decoded independently of the design, digests included.
  byte unsigned streams[CONNS][$];
  bit decode_failed[CONNS];

  function automatic void decode_beat(int unsigned conn, const ref byte unsigned bytes[$]);
    ero_pdu pdus[$];
    ero_pdu_status_e status;
    if (decode_failed[conn]) return;
    foreach (bytes[i]) streams[conn].push_back(bytes[i]);
    status = ero_pdu_decoder::decode_stream(streams[conn], pdus);
    foreach (pdus[i]) model.transmitted(conn, pdus[i]);
    if (status != DECODE_INCOMPLETE) begin
      fail($sformatf(
           "conn %0d stream does not decode: %s (%0d bytes left, first %p)",
           conn,
           status.name(),
           streams[conn].size(),
           streams[conn][0:7]
           ));
      decode_failed[conn] = 1;
    end
  endfunction

  // TX SINK
  byte unsigned beat_bytes[$];
  int unsigned segment_bytes;
  int unsigned segment_conn;
  bit in_segment;

  always @(posedge clk) begin
    if (!rst_n) begin
      tx_tready <= 1'b0;
      in_segment = 0;
      segment_bytes = 0;
    end else begin
      if (tx_tvalid && tx_tready) begin
        sent_beats++;
        if (in_segment && tx_tuser.conn != CONN_ID_W'(segment_conn))
          fail($sformatf("segment of conn %0d continues as conn %0d", segment_conn, tx_tuser.conn));
        if (tx_tuser.close) fail("close flag set on tx");
        if (!tx_tlast && tx_tkeep != '1) fail("partial beat inside a segment");
        beat_bytes.delete();
        for (int lane = 0; lane < BEAT_BYTES; lane++) begin
          if (tx_tkeep[lane]) begin
            if (lane != 0 && !tx_tkeep[lane-1]) fail("tkeep not contiguous from lane 0");
            beat_bytes.push_back(tx_tdata[8*lane+:8]);
            segment_bytes++;
          end else if (tx_tdata[8*lane+:8] != 8'd0) begin
            fail($sformatf("tx lane %0d outside tkeep holds %h, not zero", lane, tx_tdata[8*lane+:8]
                 ));
          end
        end
        if (phase[int'(tx_tuser.conn)] == CONN_DROPPED)
          fail($sformatf("conn %0d sends on tx after its drop was acknowledged", tx_tuser.conn));
        if (phase[int'(tx_tuser.conn)] == CONN_FENCED && !in_segment &&
            sent_beats > mark_beats[int'(tx_tuser.conn)] + longint'(MARK_SLACK_BEATS))
          fail($sformatf(
               "conn %0d starts a segment %0d tx beats after its mark",
               tx_tuser.conn,
               sent_beats - mark_beats[int'(tx_tuser.conn)]
               ));
        if (phase[int'(tx_tuser.conn)] == CONN_FENCED && cycle > mark_cycle[int'(tx_tuser.conn)])
          bytes_after_mark[int'(tx_tuser.conn)] += longint'(beat_bytes.size());
        model.accepted(32'(tx_tuser.conn), beat_bytes, cycle);
        decode_beat(32'(tx_tuser.conn), beat_bytes);
        in_segment   = 1;
        segment_conn = 32'(tx_tuser.conn);
        if (tx_tlast) begin
          if (segment_bytes == 0) fail("empty segment");
          if (segment_bytes > modes[segment_conn].mss)
            fail($sformatf(
                 "conn %0d segment of %0d bytes over MSS %0d",
                 segment_conn,
                 segment_bytes,
                 modes[segment_conn].mss
                 ));
          window[segment_conn] -= longint'(segment_bytes);
          if (window[segment_conn] < 0)
            fail($sformatf("conn %0d sent beyond its window", segment_conn));
          sent_bytes += longint'(segment_bytes);
          segment_bytes = 0;
          in_segment = 0;
        end
      end
      tx_tready <= !tx_hold && below(100) < (tx_slow ? 10 : ready_percent);
    end
  end

  `include "tb_ero_tx_build_host.svh"

  // FENCE ACKNOWLEDGES
  always @(posedge clk) begin
    if (rst_n && block_valid && int'(block_conn) < CONNS) blocked[int'(block_conn)] = block;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      intake_acks = 0;
      sched_acks  = 0;
      build_acks  = 0;
    end else begin
      if (intake_fence_ack) begin
        intake_acks++;
        intake_ack_cycle = cycle;
      end
      if (sched_fence_ack) sched_acks++;
      if (build_fence_ack) build_acks++;
    end
  end

  `include "tb_ero_tx_build_trace.svh"

  `include "tb_ero_tx_build_stimulus.svh"

  `include "tb_ero_tx_build_fence.svh"

  `include "tb_ero_tx_build_intake.svh"

  // MAIN
  longint rate_start_cycle;
  longint rate_start_beats;
  longint rate_start_requests;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    trace = $test$plusargs("trace");
    rng = new(64'(seed));
    memory = new();
    model = new(null, memory);
    foreach (modes[conn]) begin
      modes[conn] = new();
      modes[conn].enable = 1;
    end
    foreach (phase[conn]) phase[conn] = CONN_LIVE;
    ready_percent = (test_name inside {"random", "window_tiny", "fence"}) ? 70 : 100;
    window_level = (test_name == "window_tiny") ? 8 : 16384;
    credit_max = (test_name == "window_tiny") ? 8 :
        (test_name inside {"random", "fence"}) ? 3000 : 16384;
    read_latency = (test_name inside {"random", "fence"}) ? 40 : 20;
    owed_limit = (test_name inside {"random", "fence"}) ? 40000 :
        (test_name == "rate_resp") ? 2500 : 200000;
    glb = '0;
    glb.quantum = (test_name inside {"random", "fence"}) ? 16'd512 : 16'd16384;
    glb.pool_cap = (test_name inside {"random", "fence"}) ? 10'd64 : 10'd128;
    fence = '0;
    fences_done = !(test_name inside {"fence", "fence_intake"});
    wr_hold = 0;
    if (test_name == "fence_intake") glb.pool_cap = 10'(POOL_CAP_PROBE);
    cfg_valid = 1'b0;
    cfg = '0;
    errors = 0;
    cycle = 0;
    go = 0;
    credit_go = 0;
    wr_percent = (test_name inside {"random", "fence"}) ? 80 : 100;

    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;

    // Init bound of the interface specification
    repeat (INIT_CYCLES_MAX) begin
      @(posedge clk);
      if (init_done) break;
    end
    if (!init_done) begin
      $display("FAIL tb_ero_tx_build: %s, init sweep not done after %0d cycles", test_name,
               INIT_CYCLES_MAX);
      $finish;
    end
    @(posedge clk);

    if (test_name == "random") run_random(300);
    else if (test_name == "fence") run_random(400);
    else if (test_name == "fence_intake") run_random(0);
    else if (test_name == "window_tiny") run_random(20);
    else run_rate(test_name == "rate_data");
    for (int conn = 0; conn < CONNS; conn++) configure(conn, modes[conn]);
    go = 1;
    credit_go = test_name inside {"random", "window_tiny", "fence", "fence_intake"};
    if (test_name == "fence") begin
      fork
        run_fences();
      join_none
    end
    if (test_name == "fence_intake") begin
      fork
        run_fence_intake();
      join_none
    end

    if (!(test_name inside {"random", "window_tiny", "fence", "fence_intake"})) begin
      repeat (RATE_WARM) @(posedge clk);
      credit_go = 1;
      repeat (test_name == "rate_data" ? 500 : 50) @(posedge clk);
      rate_start_cycle = cycle;
      rate_start_beats = sent_beats;
      rate_start_requests = 0;
      for (int conn = 0; conn < CONNS; conn++)
      rate_start_requests += model.connection(conn).requests_sent;
      repeat (test_name == "rate_data" ? RATE_CYCLES : RATE_CYCLES / 5) @(posedge clk);
      begin
        longint requests_now;
        real beat_rate;
        real pdu_rate;
        requests_now = 0;
        for (int conn = 0; conn < CONNS; conn++)
        requests_now += model.connection(conn).requests_sent;
        beat_rate = real'(sent_beats - rate_start_beats) / real'(cycle - rate_start_cycle);
        pdu_rate  = real'(requests_now - rate_start_requests) / real'(cycle - rate_start_cycle);
        $display(
            "tb_ero_tx_build: %s: %0d tx beats and %0d PDUs in %0d cycles (%.3f beats, %.3f PDUs a cycle)",
            test_name, sent_beats - rate_start_beats, requests_now - rate_start_requests,
            cycle - rate_start_cycle, beat_rate, pdu_rate);
        if (test_name == "rate_data" && beat_rate < RATE_DATA_TARGET)
          fail($sformatf("data rate %.3f beats a cycle, target %.2f", beat_rate, RATE_DATA_TARGET));
        if (test_name == "rate_resp" && pdu_rate < RATE_RESP_TARGET)
          fail($sformatf("CapsuleResp rate %.3f a cycle, target %.2f", pdu_rate, RATE_RESP_TARGET));
      end
    end

    while (!(pending.size() == 0 && current == null && model.idle() && fences_done) &&
           cycle < WATCHDOG_CYCLES) begin
      @(posedge clk);
    end
    if (cycle >= WATCHDOG_CYCLES) fail($sformatf("watchdog:%s", model.pending_summary()));
    repeat (50) @(posedge clk);
    model.final_check();
    errors += model.errors;
    if (test_name inside {"fence", "fence_intake"}) begin
      for (int conn = 0; conn < CONNS; conn++) begin
        for (int which = 0; which <= int'(epoch[conn]); which++) begin
          check_answers(conn, which, which < int'(epoch[conn]), 1'b0);
        end
      end
      if (build_acks != drops_sent)
        fail($sformatf("%0d builder acknowledges for %0d drops", build_acks, drops_sent));
      // Every landing cell, read tag and job slot is back once the traffic has drained.
      if (u_build.u_read.busy_r != '0) fail("read tags still busy at the end");
      if (int'(u_build.u_read.u_free.count_r) != CELLS)
        fail($sformatf(
             "%0d of %0d landing cells free at the end", u_build.u_read.u_free.count_r, CELLS));
      if (u_build.u_jobs.valid_r != '0) fail("job slots still taken at the end");
    end
    if (errors == 0) begin
      $display("PASS tb_ero_tx_build: %s, %0d bytes in %0d beats, %0d notices", test_name,
               sent_bytes, sent_beats, notices_seen);
    end else begin
      $display("FAIL tb_ero_tx_build: %s, %0d errors", test_name, errors);
    end
    $finish;
  end

endmodule
