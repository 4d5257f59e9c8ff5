// Capsule stage: context lookup, completion hold and release, packing onto cap.
module ero_place_cap
  import ero_pkg::*;
  import ero_place_pkg::*;
#(
    parameter int CONNS = 1024,
    parameter int CONTEXTS = 4096,
    parameter int HOLD_SLOTS = 32,
    parameter int HOLD_RESERVE = 4,  // slots kept for completions of the data list
    parameter int PENDING = 8,  // extent fetches listed by the fetch unit
    localparam int CONN_W = $clog2(CONNS),
    localparam int INDEX_W = $clog2(CONTEXTS),
    localparam int SLOT_W = $clog2(HOLD_SLOTS)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Records from the unpacker
    input  logic        i_in_valid,
    output logic        o_in_ready,
    input  unpack_out_t i_in,

    // Response capsule lookups, read in every cycle the lookup stage can take a record
    output logic                  o_look_re,
    input  ctx_id_t  [       1:0] i_look_id,
    input  logic     [       1:0] i_look_failed,
    input  logic     [       1:0] i_look_done,
    input  ctx_seq_t [       1:0] i_look_seq,
    output logic     [CONN_W-1:0] o_look_conn,
    input  logic                  i_look_has,
    input  logic     [ SEQ_W-1:0] i_look_done_seq,
    input  logic     [ SEQ_W-1:0] i_look_issue_seq,

    // Completions of the data list
    input  logic  i_cmpl_valid,
    output logic  o_cmpl_ready,
    input  cmpl_t i_cmpl,

    // Events that can release a held completion, and flushes of a connection
    input logic [        2:0]              i_event_valid,
    input logic [        2:0][ CONN_W-1:0] i_event_conn,
    input logic [        3:0]              i_flush_valid,
    input logic [        3:0][ CONN_W-1:0] i_flush_conn,
    input logic [  CONNS-1:0]              i_inactive,
    input logic [  CONNS-1:0]              i_fenced,
    input logic [        3:0]              i_sweep_banks,  // banks the fence sweep writes
    input logic [PENDING-1:0]              i_pend_valid,
    input logic [PENDING-1:0][INDEX_W-1:0] i_pend_index,

    // Writes issued by the planner, and the context of its burst about to issue
    input  logic               i_wr_issue_valid,
    input  logic [INDEX_W-1:0] i_wr_issue_index,
    input  logic               i_busy_index_valid,
    input  logic [INDEX_W-1:0] i_busy_index,
    output logic               o_freeze_valid,
    output logic [INDEX_W-1:0] o_freeze_index,

    // Completion check
    output logic                                o_eval_valid,
    output logic     [INDEX_W-1:0]              o_eval_index,
    input  ctx_id_t                             i_eval_id,
    input  logic                                i_eval_failed,
    input  logic                                i_eval_done,
    input  ctx_seq_t                            i_eval_seq,
    output logic     [ CONN_W-1:0]              o_eval_conn,
    input  logic                                i_eval_has,
    input  logic     [  SEQ_W-1:0]              i_eval_done_seq,
    input  logic     [  SEQ_W-1:0]              i_eval_issue_seq,
    output logic     [        2:0]              o_close_valid,
    output logic     [        2:0][INDEX_W-1:0] o_close_index,

    // Data records drained per connection
    input  logic               i_drained_clear_valid,
    input  logic [ CONN_W-1:0] i_drained_clear_conn,
    input  logic               i_drained_valid,
    output logic               o_drained_ready,
    input  logic [ CONN_W-1:0] i_drained_conn,
    input  logic [COUNT_W-1:0] i_drained,

    // Hold occupancy
    output logic [HOLD_SLOTS-1:0]             o_hold_valid,
    output logic [HOLD_SLOTS-1:0][CONN_W-1:0] o_hold_conn,

    // Capsule stream
    output logic                       o_cap_tvalid,
    input  logic                       i_cap_tready,
    output logic      [    BEAT_W-1:0] o_cap_tdata,
    output logic      [BEAT_BYTES-1:0] o_cap_tkeep,
    output logic                       o_cap_tlast,
    output cap_user_t                  o_cap_tuser
);

  localparam int HALF_BYTES = CAP_SHORT_BYTES;

  typedef struct packed {
    logic [BEAT_W-1:0]     data;
    logic [BEAT_BYTES-1:0] keep;
    logic                  last;
    cap_user_t             user;
  } cap_beat_t;

  localparam int CID_LSB = 8 * 12;  // CID in bytes 12..13 of a CQE

  // FIFO STATUS
  logic [$clog2(2+1)-1:0] out_count;
  logic out_empty;
  logic out_full;

  function automatic logic [CONN_ID_W-1:0] wide_conn(input logic [CONN_W-1:0] narrow);
    logic [CONN_ID_W-1:0] wide;
    wide = '0;
    wide[CONN_W-1:0] = narrow;
    return wide;
  endfunction


  function automatic logic fetch_pending(input logic [PENDING-1:0] valid,
                                         input logic [PENDING-1:0][INDEX_W-1:0] index,
                                         input logic [INDEX_W-1:0] own);
    logic found;
    found = 1'b0;
    for (int entry = 0; entry < PENDING; entry++) begin
      found |= valid[entry] && index[entry] == own;
    end
    return found;
  endfunction

  // Writes of the context are out while its last sequence number lies between the oldest
  // unanswered write and the next one of its connection.
  function automatic logic writes_out(input ctx_seq_t seq, input logic has,
                                      input logic [SEQ_W-1:0] done_seq,
                                      input logic [SEQ_W-1:0] issue_seq);
    return seq.written && has && (seq.seq - done_seq) < (issue_seq - done_seq);
  endfunction

  // LOOKUP STAGE
  // The context words, the connection's drained count and its write sequence numbers are read as
  // a record enters, in one cycle, so they agree with each other. A response capsule whose
  // context has nothing left to wait for leaves from here and closes the context.
  logic c0_valid_r;
  unpack_out_t c0_r;
  logic c0_take;
  logic [1:0] c0_cqe;
  logic [1:0] c0_cmpl;
  logic [1:0] c0_ready;
  logic [1:0] c0_fast;
  logic [1:0] c0_hold;
  logic [1:0] c0_plain;
  logic [1:0] c0_index_ok;
  logic c0_has_r;
  logic [SEQ_W-1:0] c0_done_seq_r;
  logic [SEQ_W-1:0] c0_issue_seq_r;
  logic [COUNT_W-1:0] c0_drained;
  logic c0_fenced;
  logic c0_cut;
  logic long_cut;
  logic in_packet_r;

  assign o_in_ready  = !c0_valid_r || c0_take;

  assign o_look_re   = o_in_ready;

  assign o_look_conn = i_in.conn[CONN_W-1:0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      c0_valid_r <= 1'b0;
    end else if (o_in_ready) begin
      c0_valid_r <= i_in_valid;
    end
    if (o_in_ready) begin
      c0_r <= i_in;
      c0_has_r <= i_look_has;
      c0_done_seq_r <= i_look_done_seq;
      c0_issue_seq_r <= i_look_issue_seq;
    end
  end

  // A write issued after the lookup was read is not in it, so a capsule whose context got one
  // since then waits in the hold store, which reads again.
  logic wr_issue_valid_r;
  logic [INDEX_W-1:0] wr_issue_index_r;
  logic [1:0] c0_written_r;
  logic [1:0] c0_written;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_issue_valid_r <= 1'b0;
    end else begin
      wr_issue_valid_r <= i_wr_issue_valid;
    end
    wr_issue_index_r <= i_wr_issue_index;
  end

  always_comb begin
    for (int rec = 0; rec < 2; rec++) begin
      c0_written[rec] = c0_written_r[rec] ||
          (wr_issue_valid_r && wr_issue_index_r == c0_r.rec[rec].data[CID_LSB+:INDEX_W]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (o_in_ready) begin
      c0_written_r <= '0;
    end else begin
      c0_written_r <= c0_written;
    end
  end

  // Records of a fenced connection are dropped here, but for the rest of a fragment that has
  // started on cap, which keeps its packet whole.
  assign c0_fenced = i_fenced[c0_r.conn[CONN_W-1:0]];
  assign c0_cut = c0_valid_r && !c0_r.long_beat && c0_fenced;
  assign long_cut = c0_valid_r && c0_r.long_beat && c0_fenced && !in_packet_r;

  // Closes go to the context table in separate banks: the pair of one beat is in two banks, and
  // the release check waits when its bank is taken.
  logic [1:0] fast_close;

  always_comb begin
    for (int rec = 0; rec < 2; rec++) begin
      logic [COUNT_W-1:0] gap;
      c0_cqe[rec] = c0_valid_r && !c0_r.long_beat && !c0_cut && c0_r.rec[rec].valid &&
          c0_r.rec[rec].cqe;
      c0_index_ok[rec] = 32'(c0_r.rec[rec].data[CID_LSB+:CTX_ID_W]) < CONTEXTS;
      c0_cmpl[rec] = c0_cqe[rec] && c0_index_ok[rec] && i_look_id[rec].valid &&
          i_look_id[rec].owner == c0_r.conn &&
          i_look_id[rec].gen == c0_r.rec[rec].data[CID_LSB+CTX_ID_W+:GEN_W];
      gap = c0_drained - c0_r.rec[rec].stamp;
      c0_ready[rec] = (!c0_r.rec[rec].hold || !gap[COUNT_W-1] || i_look_done[rec]) &&
          !writes_out(i_look_seq[rec], c0_has_r, c0_done_seq_r, c0_issue_seq_r) &&
          !fetch_pending(i_pend_valid, i_pend_index, c0_r.rec[rec].data[CID_LSB+:INDEX_W]) &&
          !i_inactive[c0_r.conn[CONN_W-1:0]];
      c0_fast[rec] = c0_cmpl[rec] && c0_ready[rec] && !c0_written[rec] &&
          !i_sweep_banks[c0_r.rec[rec].data[CID_LSB+:2]] &&
          !(i_busy_index_valid && i_busy_index == c0_r.rec[rec].data[CID_LSB+:INDEX_W]);
      c0_hold[rec] = c0_cmpl[rec] && !c0_fast[rec];
      c0_plain[rec] = c0_valid_r && !c0_r.long_beat && !c0_cut && c0_r.rec[rec].valid &&
          !c0_hold[rec];
    end
  end

  assign fast_close = {c0_take && c0_fast[1], c0_take && c0_fast[0]};

  // HOLD STORE
  logic [SLOT_W:0] free_count;
  logic [1:0] c0_cmpl_count;
  logic c0_holds_ok;
  logic [1:0] cqe_valid;
  cmpl_t [1:0] cqe_entry_of;
  logic [3:0] closed_banks;
  logic release_valid;
  release_t release_head;
  logic release_pop;
  logic e1_close_valid;
  logic [INDEX_W-1:0] e1_close_index;

  assign c0_cmpl_count = 2'(c0_hold[0]) + 2'(c0_hold[1]);
  assign c0_holds_ok = c0_cmpl_count == '0 ||
      free_count >= (SLOT_W + 1)'(c0_cmpl_count) + (SLOT_W + 1)'(HOLD_RESERVE);

  function automatic cmpl_t cqe_entry(input logic [CONN_ID_W-1:0] conn, input logic hold,
                                      input logic [COUNT_W-1:0] stamp,
                                      input logic [8*SHORT_DATA_BYTES-1:0] cqe);
    cmpl_t entry;
    entry.conn = conn;
    entry.kind = CMPL_CQE;
    entry.tag = cqe[CID_LSB+:TAG_W];
    entry.use_stamp = hold;
    entry.stamp = stamp;
    entry.data = cqe;
    return entry;
  endfunction

  always_comb begin
    closed_banks = '0;
    for (int rec = 0; rec < 2; rec++) begin
      cqe_valid[rec] = c0_take && c0_hold[rec];
      cqe_entry_of[rec] =
          cqe_entry(c0_r.conn, c0_r.rec[rec].hold, c0_r.rec[rec].stamp, c0_r.rec[rec].data);
      if (fast_close[rec]) begin
        closed_banks[c0_r.rec[rec].data[CID_LSB+:2]] = 1'b1;
      end
    end
  end

  ero_place_hold #(
      .CONNS     (CONNS),
      .CONTEXTS  (CONTEXTS),
      .HOLD_SLOTS(HOLD_SLOTS),
      .PENDING   (PENDING)
  ) u_hold (
      .i_clk                (i_clk),
      .i_rst_n              (i_rst_n),
      .i_cqe_valid          (cqe_valid),
      .i_cqe                (cqe_entry_of),
      .o_free_count         (free_count),
      .i_cmpl_valid         (i_cmpl_valid),
      .o_cmpl_ready         (o_cmpl_ready),
      .i_cmpl               (i_cmpl),
      .i_event_valid        (i_event_valid),
      .i_event_conn         (i_event_conn),
      .i_flush_valid        (i_flush_valid),
      .i_flush_conn         (i_flush_conn),
      .i_inactive           (i_inactive),
      .o_eval_valid         (o_eval_valid),
      .o_eval_index         (o_eval_index),
      .i_eval_id            (i_eval_id),
      .i_eval_failed        (i_eval_failed),
      .i_eval_done          (i_eval_done),
      .i_eval_seq           (i_eval_seq),
      .o_eval_conn          (o_eval_conn),
      .i_eval_has           (i_eval_has),
      .i_eval_done_seq      (i_eval_done_seq),
      .i_eval_issue_seq     (i_eval_issue_seq),
      .i_pend_valid         (i_pend_valid),
      .i_pend_index         (i_pend_index),
      .i_closed_banks       (closed_banks | i_sweep_banks),
      .i_wr_issue_valid     (wr_issue_valid_r),
      .i_wr_issue_index     (wr_issue_index_r),
      .i_busy_index_valid   (i_busy_index_valid),
      .i_busy_index         (i_busy_index),
      .o_close_valid        (e1_close_valid),
      .o_close_index        (e1_close_index),
      .o_freeze_valid       (o_freeze_valid),
      .o_freeze_index       (o_freeze_index),
      .i_drained_clear_valid(i_drained_clear_valid),
      .i_drained_clear_conn (i_drained_clear_conn),
      .i_drained_valid      (i_drained_valid),
      .i_drained_conn       (i_drained_conn),
      .i_drained            (i_drained),
      .o_release_valid      (release_valid),
      .i_release_pop        (release_pop),
      .o_release            (release_head),
      .o_hold_valid         (o_hold_valid),
      .o_hold_conn          (o_hold_conn)
  );

  assign o_close_valid = {e1_close_valid, fast_close};
  assign o_close_index = {
    e1_close_index, c0_r.rec[1].data[CID_LSB+:INDEX_W], c0_r.rec[0].data[CID_LSB+:INDEX_W]
  };

  // Drained counts of the lookup stage, a copy of the hold store's
  assign o_drained_ready = !i_drained_clear_valid;

  ero_ram_1r1w #(
      .DEPTH(CONNS),
      .WIDTH(COUNT_W)
  ) u_drained_look (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_re   (o_in_ready),
      .i_raddr(i_in.conn[CONN_W-1:0]),
      .o_rdata(c0_drained),
      .i_we   (i_drained_clear_valid || i_drained_valid),
      .i_waddr(i_drained_clear_valid ? i_drained_clear_conn : i_drained_conn),
      .i_wdata(i_drained_clear_valid ? '0 : i_drained)
  );

  // PACKING
  // A short beat carries up to two records: the plain records of the lookup stage in order,
  // then a released completion in a free half. An SQE fragment keeps the port to its end.
  logic out_ready;
  logic out_push;
  cap_beat_t out_beat;
  logic release_wait_r;
  logic [1:0] plain_count;
  logic c0_wants_port;
  logic merge;
  logic take_release;
  logic release_first;
  logic release_live;
  logic release_cut;

  // A released completion of a fenced connection is popped without a beat.
  assign release_cut = release_valid && i_fenced[release_head.conn[CONN_W-1:0]];
  assign release_live = release_valid && !release_cut;
  assign plain_count = 2'(c0_plain[0]) + 2'(c0_plain[1]);
  assign c0_wants_port = c0_valid_r && ((c0_r.long_beat && !long_cut) || plain_count != '0);
  assign merge = c0_valid_r && !c0_r.long_beat && plain_count == 2'd1 && release_live;
  assign release_first = release_wait_r || !c0_wants_port;

  // A released completion never waits for the lookup stage to find hold slots, because the
  // slots are freed only by releases.
  always_comb begin
    c0_take = 1'b0;
    take_release = 1'b0;
    if (in_packet_r) begin
      c0_take = c0_valid_r && c0_r.long_beat && out_ready;
    end else if (c0_valid_r && !c0_wants_port) begin
      c0_take = c0_holds_ok;
      take_release = release_live && out_ready;
    end else if (merge && c0_holds_ok) begin
      c0_take = out_ready;
      take_release = out_ready;
    end else if (release_live && (release_first || !c0_holds_ok)) begin
      take_release = out_ready;
    end else if (c0_wants_port) begin
      c0_take = out_ready && c0_holds_ok;
    end
  end

  assign release_pop = take_release || release_cut;
  assign out_push = (c0_take && c0_wants_port) || take_release;

  function automatic cap_rec_t short_user(input logic [CONN_ID_W-1:0] conn, input cap_type_e rtype,
                                          input logic [3:0] status);
    cap_rec_t rec;
    rec.valid  = 1'b1;
    rec.conn   = conn;
    rec.rtype  = rtype;
    rec.status = status;
    rec.first  = 1'b1;
    rec.last   = 1'b1;
    return rec;
  endfunction

  cap_type_e [1:0] plain_type;

  assign plain_type[0] = c0_r.rec[0].cqe ? CAP_CQE : CAP_R2T;
  assign plain_type[1] = c0_r.rec[1].cqe ? CAP_CQE : CAP_R2T;

  logic [1:0][3:0] plain_status;

  always_comb begin
    plain_status = '0;
    for (int rec = 0; rec < 2; rec++) begin
      plain_status[rec][CS_FAILED] = c0_fast[rec] && i_look_failed[rec];
    end
  end

  always_comb begin
    logic [1:0] half;
    out_beat = '0;
    half = '0;
    if (c0_take && c0_r.long_beat && !long_cut) begin
      out_beat.data = c0_r.data;
      out_beat.keep = low_mask(c0_r.nbytes);
      out_beat.last = c0_r.frag_end;
      out_beat.user.rec0.valid = 1'b1;
      out_beat.user.rec0.conn = c0_r.conn;
      out_beat.user.rec0.rtype = CAP_SQE;
      out_beat.user.rec0.first = c0_r.first;
      out_beat.user.rec0.last = c0_r.last;
      out_beat.user.rec0.status[CS_DIGEST_ERR] = c0_r.digest_err;
    end else begin
      out_beat.last = 1'b1;
      for (int rec = 0; rec < 2; rec++) begin
        if (c0_take && c0_plain[rec]) begin
          out_beat.data[8*HALF_BYTES*half+:8*SHORT_DATA_BYTES] = c0_r.rec[rec].data;
          out_beat.keep[HALF_BYTES*half+:HALF_BYTES] =
              HALF_BYTES'(low_mask(NBYTES_W'(short_keep_bytes(plain_type[rec]))));
          if (half == '0) begin
            out_beat.user.rec0 = short_user(c0_r.conn, plain_type[rec], plain_status[rec]);
          end else begin
            out_beat.user.rec1 = short_user(c0_r.conn, plain_type[rec], plain_status[rec]);
          end
          half += 2'd1;
        end
      end
      if (take_release) begin
        out_beat.data[8*HALF_BYTES*half+:8*SHORT_DATA_BYTES] = release_head.data;
        out_beat.keep[HALF_BYTES*half+:HALF_BYTES] =
            HALF_BYTES'(low_mask(NBYTES_W'(short_keep_bytes(release_head.rtype))));
        if (half == '0) begin
          out_beat.user.rec0 =
              short_user(release_head.conn, release_head.rtype, release_head.status);
        end else begin
          out_beat.user.rec1 =
              short_user(release_head.conn, release_head.rtype, release_head.status);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_packet_r <= 1'b0;
      release_wait_r <= 1'b0;
    end else begin
      if (c0_take && c0_r.long_beat && !long_cut) begin
        in_packet_r <= !c0_r.frag_end;
      end
      if (take_release || release_cut) begin
        release_wait_r <= 1'b0;
      end else if (release_valid) begin
        release_wait_r <= 1'b1;
      end
    end
  end

  cap_beat_t cap_out;

  ero_fifo #(
      .WIDTH($bits(cap_beat_t)),
      .DEPTH(2)
  ) u_out (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(out_push),
      .o_ready(out_ready),
      .i_data (out_beat),
      .o_valid(o_cap_tvalid),
      .i_ready(i_cap_tready),
      .o_data (cap_out),
      .o_count(out_count),
      .o_empty(out_empty),
      .o_full (out_full)
  );

  assign o_cap_tdata = cap_out.data;
  assign o_cap_tkeep = cap_out.keep;
  assign o_cap_tlast = cap_out.last;
  assign o_cap_tuser = cap_out.user;

  // UNUSED FIFO STATUS
  logic unused_fifo_status;

  assign unused_fifo_status = ^{out_count, out_empty, out_full};

  // ASSERTIONS
`ifndef SYNTHESIS
  a_packet_not_split :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) in_packet_r |-> !take_release);

  a_cap_holds :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_cap_tvalid && !i_cap_tready |=> o_cap_tvalid && $stable(
      cap_out
  ));
`endif

endmodule
