// Receive parse: header checks, records for the receive buffer and credit of every wire byte.
module ero_rx_parse
  import ero_pkg::*;
  import ero_rx_parse_pkg::*;
#(
    parameter int unsigned CONNS    = 1024,
    parameter int unsigned CONTEXTS = 4096,
    parameter int unsigned IN_DEPTH = 8
) (
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  logic                          i_slice_valid,
    input  slice_t                        i_slice,
    input  logic       [SLICE_CHECKS-1:0] i_check_ok,
    output logic                          o_slice_credit,
    input  logic                          i_cfg_valid,
    input  cfg_wr_t                       i_cfg,
    output logic                          o_chunk_valid,
    input  logic                          i_chunk_ready,
    output rxb_chunk_t                    o_chunk,
    output logic                          o_err_valid,
    output err_t                          o_err,
    output logic                          o_init_done
);

  localparam int unsigned CONN_ADDR_W = $clog2(CONNS);
  localparam logic [CONN_ADDR_W-1:0] LAST_CONN = CONN_ADDR_W'(CONNS - 1);

  // INIT SWEEP
  logic [CONN_ADDR_W-1:0] sweep_addr_r;
  logic init_done_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sweep_addr_r <= '0;
      init_done_r  <= 1'b0;
    end else if (!init_done_r) begin
      sweep_addr_r <= sweep_addr_r + 1'b1;
      init_done_r  <= sweep_addr_r == LAST_CONN;
    end
  end

  // Slices are taken once both sweeps have ended.
  logic hold_init_done;
  logic running;

  assign running = init_done_r && hold_init_done;
  assign o_init_done = running;

  // INPUT FIFO
  logic s1_ready;
  logic take;  // a slice enters stage one
  logic [CONN_ADDR_W-1:0] take_addr;
  logic [SLICE_HDRS-1:0][TAG_W-1:0] take_cid;
  slice_t s1_slice;
  logic [SLICE_CHECKS-1:0] s1_check_ok;

  ero_rx_parse_in #(
      .CONNS   (CONNS),
      .IN_DEPTH(IN_DEPTH)
  ) u_in (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_slice_valid (i_slice_valid),
      .i_slice       (i_slice),
      .i_check_ok    (i_check_ok),
      .o_slice_credit(o_slice_credit),
      .i_running     (running),
      .i_ready       (s1_ready),
      .o_take        (take),
      .o_take_addr   (take_addr),
      .o_take_cid    (take_cid),
      .o_slice       (s1_slice),
      .o_check_ok    (s1_check_ok)
  );

  // MODE COPY
  rxp_cfg_t cfg_wdata;
  rxp_cfg_t cfg_rdata;

  assign cfg_wdata.role = i_cfg.mode.role;
  assign cfg_wdata.hdgst = i_cfg.mode.hdgst;
  assign cfg_wdata.ddgst = i_cfg.mode.ddgst;
  assign cfg_wdata.rx_pda = i_cfg.mode.rx_pda;
  assign cfg_wdata.maxh2c = i_cfg.mode.maxh2c;
  assign cfg_wdata.icd_size = i_cfg.mode.icd_size;

  ero_ram_1r1w #(
      .DEPTH(CONNS),
      .WIDTH($bits(rxp_cfg_t))
  ) u_cfg_ram (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_re   (take),
      .i_raddr(take_addr),
      .o_rdata(cfg_rdata),
      .i_we   (i_cfg_valid && i_rst_n),
      .i_waddr(i_cfg.conn[CONN_ADDR_W-1:0]),
      .i_wdata(cfg_wdata)
  );

  // STAGE ONE: STATE, HEADER CHECKS, PIECE WALK
  logic s1_valid_r;
  logic s1_go;  // the units after stage one take the slice
  logic s1_advance;
  logic [CONN_ADDR_W-1:0] s1_addr;
  piece_t [SLICE_PIECES-1:0] s1_piece;

  assign s1_ready = !s1_valid_r || s1_go;
  assign s1_advance = s1_valid_r && s1_go;
  assign s1_addr = s1_slice.conn[CONN_ADDR_W-1:0];
  assign s1_piece = s1_slice.side.piece;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
    end else if (s1_ready) begin
      s1_valid_r <= take;
    end
  end

  // Per-connection state, written as each slice leaves stage one. The last write is kept for a
  // slice whose read was issued in the cycle of that write.
  typedef struct packed {
    logic [RXP_COUNT_W-1:0] records;  // data records ended since the connection was enabled
    rxp_state_t             pdu;
  } conn_state_t;

  logic state_we;
  logic [CONN_ADDR_W-1:0] state_waddr;
  conn_state_t state_wdata;
  conn_state_t state_rdata;
  logic last_write_valid_r;
  logic [CONN_ADDR_W-1:0] last_write_addr_r;
  conn_state_t last_write_r;
  conn_state_t stored;
  rxp_state_t state_in;
  rxp_state_t state_out;
  logic [RXP_COUNT_W-1:0] records_in;
  logic [RXP_COUNT_W-1:0] records_out;
  logic faulted_in;
  logic faulted_out;
  logic fresh_in;
  logic [CONNS-1:0] faulted_r;
  logic [CONNS-1:0] enabled_r;
  logic [CONNS-1:0] fresh_r;

  assign state_we = !init_done_r || s1_advance;
  assign state_waddr = init_done_r ? s1_addr : sweep_addr_r;
  assign state_wdata = init_done_r ? {records_out, state_out} : '0;

  ero_ram_1r1w #(
      .DEPTH(CONNS),
      .WIDTH($bits(conn_state_t))
  ) u_state_ram (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_re   (take),
      .i_raddr(take_addr),
      .o_rdata(state_rdata),
      .i_we   (state_we),
      .i_waddr(state_waddr),
      .i_wdata(state_wdata)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_write_valid_r <= 1'b0;
    end else if (s1_advance) begin
      last_write_valid_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s1_advance) begin
      last_write_addr_r <= s1_addr;
      last_write_r <= {records_out, state_out};
    end
  end

  assign stored = last_write_valid_r && last_write_addr_r == s1_addr ? last_write_r : state_rdata;
  assign state_in = stored.pdu;
  assign records_in = fresh_in ? '0 : stored.records;
  assign faulted_in = faulted_r[s1_addr];
  assign fresh_in = fresh_r[s1_addr];

  // Enabling a connection clears its fault and restarts its data record count, to match the
  // drain. These are flops so that a mode write needs no port of the state RAM. A mode write that
  // keeps the connection enabled changes neither, because it can arrive before the fence that
  // follows a fault. An update by a slice in the same cycle loses to the enable.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      faulted_r <= '0;
      enabled_r <= '0;
      fresh_r   <= '0;
    end else begin
      if (s1_advance) begin
        faulted_r[s1_addr] <= faulted_out;
        fresh_r[s1_addr]   <= 1'b0;
      end
      if (i_cfg_valid) begin
        enabled_r[i_cfg.conn[CONN_ADDR_W-1:0]] <= i_cfg.mode.enable;
        if (i_cfg.mode.enable && !enabled_r[i_cfg.conn[CONN_ADDR_W-1:0]]) begin
          faulted_r[i_cfg.conn[CONN_ADDR_W-1:0]] <= 1'b0;
          fresh_r[i_cfg.conn[CONN_ADDR_W-1:0]]   <= 1'b1;
        end
      end
    end
  end

  // Header checks
  // Check indices are two bits wide for three checks, and index 3 reads as a failed check.
  rxp_hdr_res_t [SLICE_HDRS-1:0] hdr_res;
  logic [SLICE_HDRS-1:0][8*RXP_REC_A_BYTES-1:0] hdr_rec;
  logic [3:0] check_ok;
  logic [3:0][8*DIGEST_BYTES-1:0] check_digest;

  assign check_ok = {1'b0, s1_check_ok};

  always_comb begin
    check_digest = '0;
    for (int unsigned c = 0; c < SLICE_CHECKS; c++) begin
      check_digest[c] = s1_slice.check[c].digest;
    end
  end

  for (genvar h = 0; h < SLICE_HDRS; h++) begin : g_hdr
    hdr_t header;
    assign header = s1_slice.side.hdr[h];

    ero_rx_parse_hdr u_hdr (
        .i_bytes    (header.bytes),
        .i_has_hdgst(header.has_hdgst),
        .i_digest_ok(check_ok[header.hdg_chk]),
        .i_digest   (check_digest[header.hdg_chk]),
        .i_cfg      (cfg_rdata),
        .o_res      (hdr_res[h]),
        .o_rec      (hdr_rec[h])
    );
  end

  // Completed headers in byte order
  logic [SLICE_HDRS-1:0] slot_hdr;
  logic [SLICE_PIECES-1:0] piece_slot;
  rxp_hdr_res_t [SLICE_HDRS-1:0] slot_res;
  logic [8*RXP_REC_A_BYTES-1:0] slot_rec_a;
  logic [8*RXP_REC_B_BYTES-1:0] slot_rec_b;
  logic [SLICE_PIECES-1:0] ddg_ok;
  logic any_fault;
  logic any_piece;
  logic [$clog2(SLICE_PIECES)-1:0] last_index;

  always_comb begin
    logic slot;
    slot = 1'b0;
    slot_hdr = '0;
    slot_hdr[1] = 1'b1;
    piece_slot = '0;
    any_fault = 1'b0;
    any_piece = 1'b0;
    last_index = '0;
    for (int unsigned p = 0; p < SLICE_PIECES; p++) begin
      ddg_ok[p] = check_ok[s1_piece[p].ddg_chk];
      if (s1_piece[p].valid) begin
        any_piece  = 1'b1;
        last_index = ($clog2(SLICE_PIECES))'(p);
        if (s1_piece[p].hdr_done) begin
          slot_hdr[slot] = s1_piece[p].hdr_idx;
          piece_slot[p] = slot;
          slot = 1'b1;
        end
      end
    end
    for (int unsigned s = 0; s < SLICE_HDRS; s++) begin
      slot_res[s] = hdr_res[slot_hdr[s]];
    end
    slot_rec_a = hdr_rec[slot_hdr[0]];
    slot_rec_b = hdr_rec[slot_hdr[1]][8*RXP_REC_B_BYTES-1:0];
    for (int unsigned p = 0; p < SLICE_PIECES; p++) begin
      if (s1_piece[p].valid && s1_piece[p].hdr_done && slot_res[piece_slot[p]].fault) begin
        any_fault = 1'b1;
      end
    end
  end

  // State after the slice. Only the last piece can leave a PDU open, so this needs no walk over
  // the pieces. The walk below does, and the assertions compare the two.
  logic last_discard;
  logic last_end;
  logic last_hdr_done;
  logic last_first;
  logic [2:0] last_ddgst;
  logic [RXP_HELD_W-1:0] last_held;
  rxp_kind_e last_kind;
  logic [TAG_W-1:0] last_tag;

  assign last_discard = s1_piece[last_index].discard;
  assign last_end = s1_piece[last_index].last;
  assign last_hdr_done = s1_piece[last_index].hdr_done;
  assign last_first = s1_piece[last_index].first;
  assign last_ddgst = s1_piece[last_index].n_ddgst;
  assign last_held = rxp_piece_held(
      s1_piece[last_index].pdu_type,
      s1_piece[last_index].pdu_pos,
      s1_piece[last_index].n_hdr,
      s1_piece[last_index].n_hdgst
  );
  assign last_kind = slot_res[piece_slot[last_index]].kind;
  assign last_tag = slot_res[piece_slot[last_index]].tag;

  always_comb begin
    faulted_out = faulted_in || any_fault || s1_slice.side.fence;
    state_out   = state_in;
    if (faulted_out || s1_slice.side.close || s1_slice.side.fence) begin
      state_out = '0;
    end else if (any_piece) begin
      if (last_discard || last_end) begin
        state_out = '0;
      end else if (last_hdr_done) begin
        state_out.kind = last_kind;
        state_out.tag  = last_tag;
        state_out.held = '0;
        if (last_kind == RXP_DATA || last_kind == RXP_SQE) begin
          state_out.held = RXP_HELD_W'(last_ddgst);
        end
      end else if (last_first) begin
        state_out = '0;
        state_out.kind = RXP_HDR;
        state_out.held = last_held;
      end else if (state_in.kind == RXP_HDR) begin
        state_out.held = state_in.held + last_held;
      end else if (state_in.kind == RXP_DATA || state_in.kind == RXP_SQE) begin
        state_out.held = state_in.held + RXP_HELD_W'(last_ddgst);
      end
    end
  end

  // Data records that end in the slice, for the count. A fault stops the count, and the
  // connection's count restarts when it is enabled again.
  logic [1:0] data_ends;

  always_comb begin
    data_ends = '0;
    for (int unsigned p = 0; p < SLICE_PIECES; p++) begin
      if (s1_piece[p].valid && !s1_piece[p].discard && s1_piece[p].last) begin
        if (s1_piece[p].hdr_done) begin
          if (!slot_res[piece_slot[p]].fault && slot_res[piece_slot[p]].kind == RXP_DATA) begin
            data_ends = data_ends + 1'b1;
          end
        end else if (!s1_piece[p].first && state_in.kind == RXP_DATA) begin
          data_ends = data_ends + 1'b1;
        end
      end
    end
  end

  assign records_out = faulted_out ? records_in : records_in + RXP_COUNT_W'(data_ends);

  // PIECE WALK
  logic pack_ready;
  logic err_room;
  logic hold_busy;

  assign s1_go = pack_ready && err_room && !hold_busy;

  rxp_plan_t [SLICE_PIECES-1:0] plan;
  logic [NBYTES_W-1:0] free;
  logic [RXP_RETIRE_W-1:0] retire;
  logic fatal;
  err_code_e fatal_code;
  logic [TAG_W-1:0] fatal_tag;
  logic [SLICE_PIECES-1:0] ddg_err;
  logic [SLICE_PIECES-1:0][TAG_W-1:0] ddg_tag;
  logic [SLICE_HDRS-1:0][1:0] ends;
  logic [SLICE_HDRS-1:0] taken;
  logic walk_faulted;
  rxp_state_t walk_state;
  logic [RXP_COUNT_W-1:0] walk_records;

  ero_rx_parse_acct u_acct (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_valid     (s1_valid_r),
      .i_piece     (s1_piece),
      .i_ddg_ok    (ddg_ok),
      .i_hdr_res   (slot_res),
      .i_faulted   (faulted_in),
      .i_state     (state_in),
      .i_records   (records_in),
      .i_flush     (s1_slice.side.close || s1_slice.side.fence),
      .i_fence     (s1_slice.side.fence),
      .o_plan      (plan),
      .o_free      (free),
      .o_retire    (retire),
      .o_fatal     (fatal),
      .o_fatal_code(fatal_code),
      .o_fatal_tag (fatal_tag),
      .o_ddg_err   (ddg_err),
      .o_ddg_tag   (ddg_tag),
      .o_ends      (ends),
      .o_taken     (taken),
      .o_faulted   (walk_faulted),
      .o_state     (walk_state),
      .o_records   (walk_records)
  );

  // HOLD STAMPS
  // A response capsule whose context was last named by a data record of its own connection and
  // generation carries that record's number in bytes 2..3 and RF_HOLD. Others carry neither.
  logic [SLICE_HDRS-1:0] hdr_c2h;
  logic [SLICE_HDRS-1:0] hdr_resp;
  logic [SLICE_HDRS-1:0][TAG_W-1:0] hdr_tag;
  logic [SLICE_HDRS-1:0] hold;
  logic first_ends;
  logic [SLICE_HDRS-1:0][RXP_COUNT_W-1:0] hold_stamp;

  always_comb begin
    for (int unsigned h = 0; h < SLICE_HDRS; h++) begin
      hdr_resp[h] = slot_res[h].stamp;
      hdr_tag[h]  = slot_res[h].tag;
    end
    hdr_c2h[0] = slot_res[0].kind == RXP_DATA && slot_rec_a[8+RF_C2H];
    // Only the first piece can end a data record ahead of the first completed header.
    first_ends = s1_piece[0].valid && !s1_piece[0].first && !s1_piece[0].discard &&
        s1_piece[0].last && state_in.kind == RXP_DATA;
    hdr_c2h[1] = slot_res[1].kind == RXP_DATA && slot_rec_b[8+RF_C2H];
  end

  ero_rx_parse_hold #(
      .CONTEXTS(CONTEXTS)
  ) u_hold (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_look_valid(take),
      .i_look_tag  (take_cid),
      .i_valid     (s1_valid_r && !faulted_in),
      .i_advance   (s1_advance),
      .i_conn      (s1_slice.conn),
      .i_records   (records_in),
      .i_taken     (taken),
      .i_c2h       (hdr_c2h),
      .i_resp      (hdr_resp),
      .i_tag       (hdr_tag),
      .i_ends      (ends),
      .i_first_ends(first_ends),
      .o_busy      (hold_busy),
      .o_hold      (hold),
      .o_stamp     (hold_stamp),
      .o_init_done (hold_init_done)
  );

  logic [8*RXP_REC_A_BYTES-1:0] rec_a;
  logic [8*RXP_REC_B_BYTES-1:0] rec_b;

  always_comb begin
    rec_a = slot_rec_a;
    rec_b = slot_rec_b;
    if (slot_res[0].stamp) begin
      rec_a[16+:RXP_COUNT_W] = hold_stamp[0];
      rec_a[8+RF_HOLD] = hold[0];
    end
    if (slot_res[1].stamp) begin
      rec_b[16+:RXP_COUNT_W] = hold_stamp[1];
      rec_b[8+RF_HOLD] = hold[1];
    end
  end

  // ERROR REPORTS
  ero_rx_parse_err u_err (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_advance   (s1_advance),
      .i_conn      (s1_slice.conn),
      .i_ddg_err   (ddg_err),
      .i_ddg_tag   (ddg_tag),
      .i_fatal     (fatal),
      .i_fatal_code(fatal_code),
      .i_fatal_tag (fatal_tag),
      .o_room      (err_room),
      .o_err_valid (o_err_valid),
      .o_err       (o_err)
  );

  // PACKER
  logic pack_idle;

  ero_rx_parse_pack u_pack (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_valid      (s1_valid_r && err_room && !hold_busy),
      .o_ready      (pack_ready),
      .i_conn       (s1_slice.conn),
      .i_data       (s1_slice.data),
      .i_rec_a      (rec_a),
      .i_rec_b      (rec_b),
      .i_plan       (plan),
      .i_free       (free),
      .i_retire     (retire),
      .i_seg_end    (s1_slice.side.seg_end),
      .i_close      (s1_slice.side.close),
      .i_fence      (s1_slice.side.fence),
      .o_chunk_valid(o_chunk_valid),
      .i_chunk_ready(i_chunk_ready),
      .o_chunk      (o_chunk),
      .o_idle       (pack_idle)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  localparam int unsigned TOTAL_CTL_W = RXP_POS_W + 1;

  // Shadow of the state RAM, to check the forwarding
  conn_state_t shadow_state[CONNS];

  always_ff @(posedge i_clk) begin
    if (state_we) begin
      shadow_state[state_waddr] <= state_wdata;
    end
  end

  a_cfg_conn_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_cfg_valid |-> 32'(i_cfg.conn) < CONNS);

  a_init_done_holds :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) init_done_r |=> init_done_r);

  a_state_forwarded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s1_valid_r |->
      stored == shadow_state[s1_addr]);

  a_stage_one_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s1_valid_r && !s1_go |=>
      s1_valid_r && $stable(
      s1_slice
  ));

  a_walk_matches_records :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s1_valid_r && !faulted_out |->
      walk_records == records_out);

  a_walk_matches_state :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s1_valid_r |->
      walk_state == state_out && walk_faulted == faulted_out);

  a_held_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s1_valid_r |->
      state_out.held < RXP_HELD_W'(HDR_MAX + DIGEST_BYTES));

  a_fault_reported_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s1_valid_r && fatal |-> !faulted_in);

  // Parse's row of the capsule latency budget. A slice that leaves stage one in the cycle after
  // its arrival, finds the packer idle and ends a control record within one chunk must have that
  // chunk valid on the output at most RECORD_LATENCY cycles after its arrival, unless the output
  // stalls meanwhile.
  // Control chunks that end a record are counted per connection, as planned and as sent, to tell
  // the slice's own chunk from older ones.
  localparam int unsigned RECORD_LATENCY = 3;

  int unsigned cycle_r;
  int unsigned arrivals[$];
  int unsigned s1_arrival_r;
  int unsigned ends_planned_r[CONNS];
  int unsigned ends_sent_r[CONNS];
  logic [TOTAL_CTL_W-1:0] ctl_bytes;
  logic [3:0] ctl_end_chunks;  // control chunks of the slice that end a record
  logic end_pending_r;
  int unsigned end_deadline_r;
  int unsigned end_number_r;
  logic [CONN_ID_W-1:0] end_conn_r;
  logic end_out;
  logic end_seen;

  always_comb begin
    logic [TOTAL_CTL_W-1:0] piece_bytes;
    ctl_bytes = '0;
    ctl_end_chunks = '0;
    for (int unsigned p = 0; p < SLICE_PIECES; p++) begin
      piece_bytes = TOTAL_CTL_W'(plan[p].rec_len) + TOTAL_CTL_W'(plan[p].run_len) +
          (plan[p].trailer ? TOTAL_CTL_W'(TRAILER_BYTES) : '0);
      if (plan[p].list == LIST_CTL) begin
        ctl_bytes = ctl_bytes + piece_bytes;
        if (plan[p].rec_end && piece_bytes != '0) begin
          ctl_end_chunks[2'((ctl_bytes-1'b1)>>LANE_W)] = 1'b1;
        end
      end
    end
  end

  assign end_out = o_chunk_valid && o_chunk.list == LIST_CTL && o_chunk.rec_end;
  assign end_seen = end_out && o_chunk.conn == end_conn_r &&
      ends_sent_r[o_chunk.conn[CONN_ADDR_W-1:0]] == end_number_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cycle_r <= 0;
      arrivals.delete();
      end_pending_r <= 1'b0;
      for (int unsigned c = 0; c < CONNS; c++) begin
        ends_planned_r[c] <= 0;
        ends_sent_r[c] <= 0;
      end
    end else begin
      cycle_r <= cycle_r + 1;
      if (i_slice_valid) begin
        arrivals.push_back(cycle_r);
      end
      if (take) begin
        s1_arrival_r <= arrivals.pop_front();
      end
      if (s1_advance) begin
        ends_planned_r[s1_addr] <= ends_planned_r[s1_addr] + $countones(ctl_end_chunks);
      end
      if (end_out && i_chunk_ready) begin
        ends_sent_r[o_chunk.conn[CONN_ADDR_W-1:0]] <= ends_sent_r[o_chunk.conn[CONN_ADDR_W-1:0]] + 1;
      end
      if (end_pending_r && (end_seen || (o_chunk_valid && !i_chunk_ready))) begin
        end_pending_r <= 1'b0;
      end else if (s1_advance && pack_idle && ctl_end_chunks == 'b1 && 32'(ctl_bytes) <= BEAT_BYTES &&
                   s1_arrival_r + 1 == cycle_r) begin
        end_pending_r  <= 1'b1;
        end_deadline_r <= s1_arrival_r + RECORD_LATENCY;
        end_number_r   <= ends_planned_r[s1_addr];
        end_conn_r     <= s1_slice.conn;
      end
    end
  end

  a_record_end_in_budget :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) end_pending_r |->
      cycle_r < end_deadline_r || end_seen || (o_chunk_valid && !i_chunk_ready));

  a_record_ends_sent_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) end_out |->
      ends_sent_r[o_chunk.conn[CONN_ADDR_W-1:0]] < ends_planned_r[o_chunk.conn[CONN_ADDR_W-1:0]]);

  a_chunk_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_chunk_valid && !i_chunk_ready |=>
      o_chunk_valid && $stable(
      o_chunk
  ));

  a_chunk_conn_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_chunk_valid |->
      32'(o_chunk.conn) < CONNS);
`endif

endmodule
