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
      .i_fence       ('0),
      .o_fence_ack   (),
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
      .i_fence       ('0),
      .o_fence_ack   (),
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
      .i_fence       ('0),
      .o_fence_ack   (),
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

  always @(posedge clk) begin
    if (!rst_n) begin
      wr_tvalid <= 1'b0;
      beat_index = 0;
      current = null;
    end else begin
      if (wr_tvalid && wr_tready) begin
        beat_index++;
        if (wr_tlast) begin
          void'(model.submit(current, modes[current.conn]));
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
            if (current == null && model.owed_bytes(conn) < owed_limit) begin
              current = pending[index];
              pending.delete(index);
              beats.delete();
              current.to_beats(beats);
            end
          end
        end
      end
      if (current != null && (beat_index != 0 || below(100) < wr_percent)) begin
        wr_tvalid <= 1'b1;
        wr_tdata  <= beats[beat_index].data;
        wr_tlast  <= beat_index == beats.size() - 1;
      end else begin
        wr_tvalid <= 1'b0;
      end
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
        txcr_valid <= credit_go && window[conn] < window_level && below(100) < 30;
        txcr.conn  <= CONN_ID_W'(conn);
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
      tx_tready <= below(100) < ready_percent;
    end
  end

  // HOST MEMORY READS
  typedef struct {
    int unsigned id;
    longint unsigned addr;
    int unsigned beats;
    int unsigned sent;
    longint due;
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
        foreach (reads[i]) if (reads[i].due <= cycle) candidates.push_back(i);
        if (candidates.size() != 0 && below(100) < ready_percent) begin
          longint unsigned base;
          r_pick = candidates[below(candidates.size())];
          base   = reads[r_pick].addr + 64 * reads[r_pick].sent;
          for (int lane = 0; lane < BEAT_BYTES; lane++) begin
            rdata[8*lane+:8] <= memory.read_byte(base + 64'(lane));
          end
          rid <= AXI_ID_W'(reads[r_pick].id);
          rlast <= reads[r_pick].sent + 1 == reads[r_pick].beats;
          rresp <= 2'b00;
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
        if (ntc.rtype == CAP_WR_DONE) begin
          model.notice(record);
          notices_seen++;
        end else begin
          fail($sformatf("unexpected %s", record.describe()));
        end
      end
      ntc_ready <= below(100) < ready_percent;
    end
  end

  always @(posedge clk) begin
    if (rst_n && err_valid) fail($sformatf("error report code %0d conn %0d", err.code, err.conn));
  end

  // TRACE
  bit trace;

  always @(posedge clk) begin
    if (trace && rst_n) begin
      if (ready_valid) $display("%0d ready conn %0d entry %0d", cycle, ready_conn, ready_entry);
      if (work_valid) $display("%0d work %0d", cycle, work_conn);
      if (idle_valid) $display("%0d idle %0d", cycle, idle_conn);
      if (block_valid) $display("%0d block %0d %0d", cycle, block_conn, block);
      if (job_valid && job_ready) $display("%0d job %0d %0d", cycle, job_conn, job_bytes);
      if (done_valid)
        $display("%0d done %0d max %0d used %0d", cycle, done_conn, done_max, done_used);
      if (u_build.u_plan.o_piece_we)
        $display(
            "%0d piece conn %0d slot %0d op %0d entry %0d kind %0d bytes %0d from %0d to %0d",
            cycle,
            u_build.u_plan.p_conn_r,
            u_build.u_plan.p_slot_r,
            u_build.u_plan.piece.op,
            u_build.u_plan.piece.entry,
            u_build.u_plan.piece.kind,
            u_build.u_plan.bytes,
            u_build.u_plan.piece.from,
            u_build.u_plan.piece.to
        );
      if (rvalid)
        $display(
            "%0d r id %0d last %0d ready %0d busy %0d",
            cycle,
            rid,
            rlast,
            rready,
            u_build.u_read.busy_r[rid-4]
        );
      if (u_build.u_plan.load)
        $display(
            "%0d load conn %0d event %0d pos %0d active %0d bypass %0d fresh %0d hit %0d",
            cycle,
            u_build.u_plan.f_conn_r,
            u_build.u_plan.f_event_r,
            u_build.u_plan.load_state.pos,
            u_build.u_plan.load_state.active,
            u_build.u_plan.p_done && u_build.u_plan.p_conn_r == u_build.u_plan.f_conn_r,
            u_build.u_plan.f_fresh_r,
            u_build.u_plan.wb_hit_r
        );
      if (u_build.u_plan.wb_valid)
        $display(
            "%0d wb conn %0d pos %0d active %0d",
            cycle,
            u_build.u_plan.wb_conn,
            u_build.u_plan.wb_state.pos,
            u_build.u_plan.wb_state.active
        );
      if (u_build.u_plan.f_take) $display("%0d ftake conn %0d", cycle, u_build.u_plan.f_in_conn);
      if (arvalid && arready) $display("%0d ar id %0d addr %h len %0d", cycle, arid, araddr, arlen);
      if (u_build.u_emit.o_pick_take) $display("%0d pick %0d", cycle, u_build.u_emit.i_pick_slot);
      if (tx_tvalid && tx_tready)
        $display(
            "%0d tx conn %0d keep %h last %0d data %h",
            cycle,
            tx_tuser.conn,
            tx_tkeep,
            tx_tlast,
            tx_tdata
        );
      if (u_build.chunk_valid)
        $display(
            "%0d chunk conn %0d lo %0d n %0d lane %0d end %0d region %0d %0d-%0d s%0d c%0d",
            cycle,
            u_build.chunk_conn,
            u_build.chunk.lo,
            u_build.chunk.n,
            u_build.chunk.lane,
            u_build.chunk.seg_end,
            u_build.chunk_region.valid,
            u_build.chunk_region.lo,
            u_build.chunk_region.hi,
            u_build.chunk_region.seed,
            u_build.chunk_region.close
        );
    end
  end

  // PROBE
  always @(posedge clk) begin
    if ($test$plusargs("probe") && cycle > 4500 && cycle < 4600) begin
      $display(
          "%0d txv %0d issue %0d pv %0d room %0d pick %0d rd %0d pfifo %0d jobs %b rv %0d ar %0d",
          cycle, tx_tvalid, u_build.u_emit.issue, u_build.u_emit.piece_valid, u_build.u_emit.i_room,
          u_build.u_emit.i_pick_valid, u_build.u_emit.reader_active_r, u_build.u_emit.piece_count,
          u_build.u_jobs.valid_r & u_build.u_jobs.planned_r, rvalid && rready, arvalid);
    end
  end

  // STIMULUS
  function automatic ero_work_request make_request(int unsigned conn, int unsigned kind);
    ero_work_request request;
    wr_op_e ops[6] = '{WR_CAPSULE_RESP, WR_R2T, WR_H2C_DATA, WR_C2H_DATA, WR_CAPSULE_CMD, WR_RAW};
    request = new(ops[kind]);
    request.conn = conn;
    request.notify = below(100) < 60;
    request.cookie = {32'(rng.next32()), 32'(rng.next32())};
    request.cccid = 16'(rng.next32());
    request.ttag = 16'(rng.next32());
    request.data_off = 32'(below(100000));
    request.pay_addr = 64'(below(1 << 20));
    foreach (request.cqe[i]) request.cqe[i] = 8'(rng.next32());
    foreach (request.sqe[i]) request.sqe[i] = 8'(rng.next32());
    case (request.op)
      WR_H2C_DATA, WR_C2H_DATA: begin
        request.data_len = 32'(1 + below(below(100) < 30 ? 200 : 9000));
        request.last = below(100) < 50;
        request.success = request.op == WR_C2H_DATA && request.last && below(100) < 50;
      end
      WR_R2T: begin
        request.data_len = 32'(1 + below(50000));
        request.add_inline_extent(64'h1000, 4096);
      end
      WR_CAPSULE_CMD: begin
        request.context_setup = below(100) < 30;
        if (request.context_setup) begin
          request.data_len = 32'(4096);
          request.add_inline_extent(64'h2000, 4096);
        end else begin
          request.data_len = 32'(below(100) < 50 ? 0 : 1 + below(3000));
        end
      end
      WR_RAW: begin
        ero_pdu pdu;
        byte unsigned bytes[$];
        pdu = new(below(2) == 0 ? PDU_IC_RESP : PDU_C2H_TERM_REQ);
        pdu.fei = 32'(rng.next32());
        pdu.max_value = 32'(rng.next32());
        pdu.encode(bytes);
        request.raw_header = bytes;
      end
      default: ;
    endcase
    return request;
  endfunction

  task automatic configure(int unsigned conn, ero_conn_mode mode);
    @(posedge clk);
    cfg_valid <= 1'b1;
    cfg.conn  <= CONN_ID_W'(conn);
    cfg.mode  <= mode.pack();
    @(posedge clk);
    cfg_valid <= 1'b0;
  endtask

  task automatic run_random(int unsigned count);
    int unsigned codes[6] = '{0, 1, 3, 7, 15, 31};
    for (int conn = 0; conn < CONNS; conn++) begin
      modes[conn].hdgst = below(2) == 1;
      modes[conn].ddgst = below(2) == 1;
      modes[conn].tx_pda = 5'(codes[below(6)]);
      modes[conn].maxh2c = 64 + below(8000);
      modes[conn].mss = 128 + below(3000);
      modes[conn].weight = 1 + below(4);
    end
    for (int i = 0; i < count; i++) begin
      pending.push_back(make_request(below(CONNS), below(6)));
    end
  endtask

  // One connection of 4 KiB C2HData with both digests, or back-to-back CapsuleResp
  task automatic run_rate(bit data);
    for (int conn = 0; conn < CONNS; conn++) begin
      modes[conn].hdgst = 1;
      modes[conn].ddgst = 1;
      modes[conn].tx_pda = 0;
      modes[conn].mss = data ? 8960 : 1448;
      modes[conn].weight = 1;
    end
    for (int i = 0; i < (data ? 600 : 4000); i++) begin
      ero_work_request request;
      request = make_request(i % CONNS, data ? 3 : 0);
      request.notify = 0;
      if (data) begin
        request.data_len = 4096;
        request.pay_addr = 64'(i % 64) << 12;
      end
      pending.push_back(request);
    end
  endtask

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
    ready_percent = (test_name == "random" || test_name == "window_tiny") ? 70 : 100;
    window_level = (test_name == "window_tiny") ? 8 : 16384;
    credit_max = (test_name == "window_tiny") ? 8 : (test_name == "random") ? 3000 : 16384;
    read_latency = (test_name == "random") ? 40 : 20;
    owed_limit = (test_name == "random") ? 40000 : (test_name == "rate_resp") ? 2500 : 200000;
    glb = '0;
    glb.quantum = (test_name == "random") ? 16'd512 : 16'd16384;
    glb.pool_cap = (test_name == "random") ? 10'd64 : 10'd128;
    cfg_valid = 1'b0;
    cfg = '0;
    errors = 0;
    cycle = 0;
    go = 0;
    credit_go = 0;
    wr_percent = (test_name == "random") ? 80 : 100;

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
    else if (test_name == "window_tiny") run_random(20);
    else run_rate(test_name == "rate_data");
    for (int conn = 0; conn < CONNS; conn++) configure(conn, modes[conn]);
    go = 1;
    credit_go = test_name == "random" || test_name == "window_tiny";

    if (test_name != "random" && test_name != "window_tiny") begin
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

    while (!(pending.size() == 0 && current == null && model.idle()) &&
           cycle < WATCHDOG_CYCLES) begin
      @(posedge clk);
    end
    if (cycle >= WATCHDOG_CYCLES) fail($sformatf("watchdog:%s", model.pending_summary()));
    repeat (50) @(posedge clk);
    model.final_check();
    errors += model.errors;
    if (errors == 0) begin
      $display("PASS tb_ero_tx_build: %s, %0d bytes in %0d beats, %0d notices", test_name,
               sent_bytes, sent_beats, notices_seen);
    end else begin
      $display("FAIL tb_ero_tx_build: %s, %0d errors", test_name, errors);
    end
    $finish;
  end

endmodule
