// Data list planner: context check, burst cutting and write issue.
module ero_place_plan
  import ero_pkg::*;
  import ero_place_pkg::*;
#(
    parameter int CONNS = 1024,
    parameter int CONTEXTS = 4096,
    parameter int DATA_BEATS = 128,  // beat FIFO of the write engine
    localparam int CONN_W = $clog2(CONNS),
    localparam int INDEX_W = $clog2(CONTEXTS)
) (
    input logic     i_clk,
    input logic     i_rst_n,
    input glb_cfg_t i_glb,

    // Picks from the pick stage, and the connections that take no new burst
    input  logic   [CONNS-1:0] i_fenced,
    input  logic               i_dpick_valid,
    input  dpick_t             i_dpick,
    output logic   [      2:0] o_dpick_free,

    // Context table
    output logic                   o_ctx_rd_valid,
    output logic     [INDEX_W-1:0] o_ctx_rd_index,
    input  cursor_t                i_cursor,
    input  extent_t  [        3:0] i_extents,
    input  ctx_id_t                i_id,
    output logic                   o_cursor_wr_valid,
    output logic     [INDEX_W-1:0] o_cursor_wr_index,
    output cursor_t                o_cursor_wr,
    output logic                   o_seq_wr_valid,
    output logic     [INDEX_W-1:0] o_seq_wr_index,
    output ctx_seq_t               o_seq_wr,
    output logic                   o_fail_valid,
    input  logic                   i_fail_ready,
    output logic     [INDEX_W-1:0] o_fail_index,

    // Write IDs
    output logic [    CONN_W-1:0] o_id_conn,
    input  logic                  i_id_has,
    input  logic [WRITE_ID_W-1:0] i_id_index,
    input  logic [WRITE_ID_W-1:0] i_id_free,
    input  logic [  WRITE_ID_W:0] i_id_total,
    output logic                  o_id_use_valid,
    output logic [WRITE_ID_W-1:0] o_id_use_index,
    output logic [    CONN_W-1:0] o_id_use_conn,
    output logic [     SEQ_W-1:0] o_id_use_seq,
    output logic [     TAG_W-1:0] o_id_use_tag,

    // Write engine
    output logic   o_wplan_valid,
    input  logic   i_wplan_ready,
    output wplan_t o_wplan,
    output logic   o_aw_valid,
    input  logic   i_aw_ready,
    output aw_t    o_aw,
    input  logic   i_data_beat_pop,

    // Pick stage
    output logic                   o_drd_valid,
    input  logic                   i_drd_ready,
    output read_t                  o_drd,
    output logic                   o_dstate_wr_valid,
    input  logic                   i_dstate_wr_ready,
    output logic      [CONN_W-1:0] o_dstate_wr_conn,
    output dstate_t                o_dstate_wr,
    output logic                   o_busy_clear_valid,
    output logic      [CONN_W-1:0] o_busy_clear_conn,
    output logic                   o_need_valid,
    output rxb_need_t              o_need,
    output logic                   o_ext_set_valid,
    output logic      [CONN_W-1:0] o_ext_set_conn,
    output logic                   o_fault_valid,
    output logic      [CONN_W-1:0] o_fault_conn,

    // Context closes of the capsule stage, and the context of the burst at stage 3, which is
    // not closed meanwhile
    input  logic [        2:0]              i_close_valid,
    input  logic [        2:0][INDEX_W-1:0] i_close_index,
    output logic                            o_busy_index_valid,
    output logic [INDEX_W-1:0]              o_busy_index,
    input  logic                            i_freeze_valid,
    input  logic [INDEX_W-1:0]              i_freeze_index,

    // Extent fetch
    output logic   o_fetch_valid,
    input  logic   i_fetch_ready,
    output fetch_t o_fetch,

    // Errors
    output logic o_err_valid,
    input  logic i_err_ready,
    output err_t o_err
);

  localparam int BEAT_CREDIT_W = $clog2(DATA_BEATS + 1);
  localparam logic [READ_LEN_W-1:0] BURST_MAX_LEN = READ_LEN_W'(BURST_MAX);

  // FIFO STATUS
  logic queue_empty;
  logic queue_full;
  logic queue_ready;

  function automatic logic [CONN_ID_W-1:0] wide_conn(input logic [CONN_W-1:0] narrow);
    logic [CONN_ID_W-1:0] wide;
    wide = '0;
    wide[CONN_W-1:0] = narrow;
    return wide;
  endfunction


  function automatic logic [READ_LEN_W-1:0] clamp_len(input logic [LEN_W-1:0] value);
    return (value > BURST_MAX) ? BURST_MAX_LEN : READ_LEN_W'(value);
  endfunction

  function automatic logic [READ_LEN_W-1:0] min2(input logic [READ_LEN_W-1:0] a,
                                                 input logic [READ_LEN_W-1:0] b);
    return (a < b) ? a : b;
  endfunction

  // PICK QUEUE
  logic head_valid;
  dpick_t head;
  logic head_pop;
  logic [2:0] queue_count;

  ero_fifo #(
      .WIDTH($bits(dpick_t)),
      .DEPTH(4)
  ) u_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_dpick_valid),
      .o_ready(queue_ready),
      .i_data (i_dpick),
      .o_valid(head_valid),
      .i_ready(head_pop),
      .o_data (head),
      .o_count(queue_count),
      .o_empty(queue_empty),
      .o_full (queue_full)
  );

  assign o_dpick_free = 3'd4 - queue_count;

  // SHARED PORTS
  // One stage at a time drives the read request, write plan, state, need and busy ports.
  logic [BEAT_CREDIT_W-1:0] beats_out_r;
  logic [BEAT_CREDIT_W:0] beats_used;

  logic d1_valid_r;
  logic d2_valid_r;
  logic d3_valid_r;
  logic d3_commit;
  logic idle;

  assign idle = !d1_valid_r && !d2_valid_r && !d3_valid_r;

  // STAGE 0: DESCRIPTOR AND TRAILER PICKS, CONTEXT READ FOR DATA PICKS
  dstate_t s0;
  logic [CONN_W-1:0] s0_conn;
  logic s0_live;
  logic s0_cut;
  logic s0_desc;
  logic s0_trailer;
  logic s0_data;
  logic s0_enough;
  logic s0_ports;
  logic s0_fire;
  logic s0_start;
  logic [READ_LEN_W-1:0] s0_len;
  dstate_t s0_next;
  wplan_t s0_plan;

  assign s0 = head.state;
  assign s0_conn = head.conn[CONN_W-1:0];
  assign s0_live = !i_fenced[s0_conn];
  assign s0_cut = head_valid && idle && !s0_live;
  assign s0_desc = head_valid && idle && s0_live && s0.phase == PHASE_DESC;
  assign s0_trailer = head_valid && idle && s0_live && s0.phase == PHASE_TRAILER;
  assign s0_data = head_valid && idle && s0_live && s0.phase == PHASE_DATA;
  assign s0_len = s0_desc ? READ_LEN_W'(REC_DATA_BYTES) : READ_LEN_W'(TRAILER_BYTES);
  assign s0_enough = head.readable >= CREDIT_W'(s0_len);
  assign s0_ports = i_drd_ready && i_wplan_ready && beats_out_r < BEAT_CREDIT_W'(DATA_BEATS) &&
      (s0_desc || i_dstate_wr_ready);
  assign s0_fire = (s0_desc || s0_trailer) && (!s0_enough || s0_ports);
  assign s0_start = s0_data && head.readable != '0;

  always_comb begin
    s0_next = s0;
    s0_next.phase = PHASE_DESC;
    s0_next.cmpl = CMPL_NONE;
    s0_next.done = 1'b0;
    s0_next.drained = s0.drained + 1'b1;
  end

  always_comb begin
    s0_plan = '0;
    s0_plan.kind = s0_desc ? WP_DESC : WP_TRAILER;
    s0_plan.conn = head.conn;
    s0_plan.trailer_in = s0_trailer;
    s0_plan.record_end = s0_trailer;
    s0_plan.tag_ok = s0.tag_ok;
    s0_plan.tag = s0.tag;
    s0_plan.done = s0.done;
    s0_plan.cmpl = s0.cmpl;
    s0_plan.cccid = s0.cccid;
    s0_plan.ttag = s0.ttag;
    s0_plan.length = s0.length;
    s0_plan.drained = s0_desc ? s0.drained : s0_next.drained;
    s0_plan.write_seq = s0.write_seq;
  end

  assign head_pop = s0_fire || s0_data || s0_cut;
  assign o_ctx_rd_valid = s0_start;
  assign o_ctx_rd_index = s0.tag[INDEX_W-1:0];

  // STAGE 1: CHECK AND EXTENT LOAD
  logic [CONN_W-1:0] d1_conn_r;
  dstate_t d1_r;
  logic [CREDIT_W-1:0] d1_readable_r;
  logic d1_arrived_r;

  logic index_ok;
  logic tag_invalid;
  logic tag_foreign;
  logic range_bad;
  logic need_load;
  logic slot_ok;
  extent_t slot_extent;
  logic [ADDR_W-1:0] d1_addr;
  logic [LEN_W-1:0] d1_room;
  logic [2:0] d1_next_slot;
  logic d1_no_extent;
  logic [OFFSET_W-1:0] record_end_off;

  assign index_ok = 32'(d1_r.tag[CTX_ID_W-1:0]) < CONTEXTS;
  // The context is checked before every burst, so a record whose context closed between two of
  // its bursts writes nothing more. A target transfer ended by data outside it takes no new
  // record.
  assign tag_invalid = !index_ok || !i_id.valid || (i_cursor.ended && !d1_r.checked);
  assign tag_foreign = !tag_invalid && (i_id.owner != wide_conn(
      d1_conn_r
  ) || i_id.gen != d1_r.tag[TAG_W-1:CTX_ID_W]);
  assign record_end_off = OFFSET_W'(d1_r.datao) + OFFSET_W'(d1_r.remain);
  assign range_bad = !d1_r.checked &&
      (OFFSET_W'(d1_r.datao) != i_cursor.expect_off || record_end_off > i_cursor.end_off);

  assign need_load = i_cursor.room == '0;
  assign slot_ok = i_cursor.next_slot < i_cursor.slots;
  assign slot_extent = i_extents[i_cursor.next_slot[1:0]];
  assign d1_addr = need_load ? slot_extent.addr : i_cursor.addr;
  assign d1_room = need_load ? (slot_ok ? slot_extent.len : '0) : i_cursor.room;
  assign d1_next_slot = (need_load && slot_ok) ? i_cursor.next_slot + 3'd1 : i_cursor.next_slot;
  assign d1_no_extent = need_load && !slot_ok;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      d1_valid_r <= 1'b0;
    end else begin
      d1_valid_r <= s0_start;
    end
    if (s0_start) begin
      d1_conn_r <= s0_conn;
      d1_r <= s0;
      d1_readable_r <= head.readable;
      d1_arrived_r <= head.all_arrived;
    end
  end

  // STAGE 2: BURST LENGTH
  logic [CONN_W-1:0] d2_conn_r;
  dstate_t d2_r;
  cursor_t d2_cursor_r;
  logic [CREDIT_W-1:0] d2_readable_r;
  logic d2_arrived_r;
  logic d2_tag_invalid_r;
  logic d2_tag_foreign_r;
  logic d2_range_bad_r;
  logic d2_no_extent_r;
  logic [LEN_W-1:0] d2_min_r;  // remaining record bytes or extent room, whichever is less
  logic [12:0] d2_dist_r;  // bytes to the next 4 KiB boundary

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      d2_valid_r <= 1'b0;
    end else begin
      d2_valid_r <= d1_valid_r;
    end
    if (d1_valid_r) begin
      d2_conn_r <= d1_conn_r;
      d2_r <= d1_r;
      d2_cursor_r <= i_cursor;
      d2_cursor_r.addr <= d1_addr;
      d2_cursor_r.room <= d1_room;
      d2_cursor_r.next_slot <= d1_next_slot;
      d2_readable_r <= d1_readable_r;
      d2_arrived_r <= d1_arrived_r;
      d2_tag_invalid_r <= tag_invalid;
      d2_tag_foreign_r <= tag_foreign && !tag_invalid;
      d2_range_bad_r <= range_bad;
      d2_no_extent_r <= d1_no_extent;
      d2_min_r <= (d1_r.remain < d1_room) ? d1_r.remain : d1_room;
      d2_dist_r <= 13'd4096 - {1'b0, d1_addr[11:0]};
    end
  end

  logic d2_tag_error;
  logic d2_drop;
  logic d2_fetch_wait;
  logic d2_out_of_buffer;
  logic [READ_LEN_W-1:0] lmax;
  logic [READ_LEN_W-1:0] readable_len;
  logic [LANE_W-1:0] lane;
  logic [LANE_W-1:0] cut_tail;
  logic [READ_LEN_W-1:0] cut_len;
  logic full;
  logic partial_ok;
  logic [READ_LEN_W-1:0] write_len;
  logic [READ_LEN_W-1:0] drop_len;
  logic issue_write;
  logic issue_drop;
  logic [READ_LEN_W-1:0] burst_len;
  logic trailer_in;
  logic [READ_LEN_W-1:0] burst_min;
  logic [READ_LEN_W-1:0] wait_need;
  logic [READ_LEN_W-1:0] first_boundary;

  assign d2_tag_error = d2_tag_invalid_r || d2_tag_foreign_r;
  assign d2_fetch_wait = d2_no_extent_r && d2_cursor_r.list_remain != '0;
  assign d2_out_of_buffer = d2_no_extent_r && d2_cursor_r.list_remain == '0 && !d2_r.drop &&
      !d2_range_bad_r;
  assign d2_drop = d2_r.drop || d2_range_bad_r || d2_out_of_buffer;

  assign lmax = min2(clamp_len(d2_min_r), d2_dist_r);
  assign readable_len = (d2_readable_r > CREDIT_W'(BURST_MAX)) ? BURST_MAX_LEN :
      READ_LEN_W'(d2_readable_r);
  assign lane = d2_cursor_r.addr[LANE_W-1:0];
  assign cut_tail = lane + readable_len[LANE_W-1:0];
  assign cut_len = ({1'b0, READ_LEN_W'(lane)} + {1'b0, readable_len} < 14'd64) ? '0 :
      readable_len - READ_LEN_W'(cut_tail);
  assign full = {1'b0, d2_readable_r} >= (CREDIT_W + 1)'(lmax);
  assign burst_min = (i_glb.burst_min == '0) ? 13'd1 : i_glb.burst_min;
  assign partial_ok = d2_readable_r >= CREDIT_W'(burst_min) || d2_arrived_r;
  // A burst that stops short of the record's end is cut at a 64-byte host boundary. Only when all
  // granted credit has arrived and no boundary is readable does it take the readable bytes as they
  // are, because nothing more arrives until they are read.
  assign write_len = full ? lmax : (cut_len != '0) ? cut_len : (d2_arrived_r ? readable_len : '0);
  assign drop_len = min2(clamp_len(d2_r.remain), readable_len);

  assign issue_write = !d2_tag_error && !d2_drop && !d2_fetch_wait && d2_cursor_r.room != '0 &&
      (full || partial_ok) && write_len != '0;
  assign issue_drop = !d2_tag_error && d2_drop && drop_len != '0;
  assign burst_len = d2_drop ? drop_len : write_len;
  assign trailer_in = d2_r.trailer && LEN_W'(burst_len) == d2_r.remain &&
      {1'b0, d2_readable_r} >= (CREDIT_W + 1)'(d2_r.remain) + (CREDIT_W + 1)'(TRAILER_BYTES);

  // Bytes that must be readable before the next burst can go, when this one does not
  assign first_boundary = 13'd64 - 13'(lane);
  assign wait_need = d2_drop ? min2(
      clamp_len(d2_r.remain), burst_min
  ) : min2(
      lmax, (burst_min > first_boundary) ? burst_min : first_boundary
  );

  // STAGE 3: UPDATE AND ISSUE
  logic [CONN_W-1:0] d3_conn_r;
  dstate_t d3_r;
  cursor_t d3_cursor_r;
  logic d3_tag_invalid_r;
  logic d3_tag_foreign_r;
  logic d3_range_error_r;
  logic d3_drop_r;
  logic d3_fetch_wait_r;
  logic d3_write_r;
  logic d3_read_r;
  logic [READ_LEN_W-1:0] d3_len_r;
  logic d3_trailer_in_r;
  logic [READ_LEN_W-1:0] d3_wait_need_r;
  logic d3_checked_now_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      d3_valid_r <= 1'b0;
    end else if (d2_valid_r) begin
      d3_valid_r <= 1'b1;
    end else if (d3_commit) begin
      d3_valid_r <= 1'b0;
    end
    if (d2_valid_r) begin
      d3_conn_r <= d2_conn_r;
      d3_r <= d2_r;
      d3_cursor_r <= d2_cursor_r;
      d3_tag_invalid_r <= d2_tag_invalid_r;
      d3_tag_foreign_r <= d2_tag_foreign_r;
      d3_range_error_r <= !d2_tag_error && (d2_range_bad_r || d2_out_of_buffer);
      d3_drop_r <= d2_drop;
      d3_fetch_wait_r <= d2_fetch_wait && !d2_tag_error && !d2_drop;
      d3_write_r <= issue_write;
      d3_read_r <= issue_write || issue_drop;
      d3_len_r <= (issue_write || issue_drop) ? burst_len : '0;
      d3_trailer_in_r <= (issue_write || issue_drop) && trailer_in;
      d3_wait_need_r <= wait_need;
      d3_checked_now_r <= !d2_r.checked;
    end
  end

  // CLOSES IN FLIGHT
  // The context word is read at stage 0. A close of the same context from then until the burst
  // is issued turns the burst into a tag error, so no write follows the completion that closed
  // it. The capsule stage closes no context that a burst at stage 3 names unless it has frozen
  // that burst, so a close is only registered here and never meets the issue path.
  function automatic logic closed_now(input logic [2:0] valid, input logic [2:0][INDEX_W-1:0] index,
                                      input logic [INDEX_W-1:0] own);
    logic hit;
    hit = 1'b0;
    for (int source = 0; source < 3; source++) begin
      hit |= valid[source] && index[source] == own;
    end
    return hit;
  endfunction

  logic d1_closed_r;
  logic d2_closed_r;
  logic d3_closed_r;
  logic d3_close_hit;

  assign d3_close_hit = d3_valid_r && closed_now(
      i_close_valid, i_close_index, d3_r.tag[INDEX_W-1:0]
  );
  assign o_busy_index_valid = d3_valid_r;
  assign o_busy_index = d3_r.tag[INDEX_W-1:0];

  always_ff @(posedge i_clk) begin
    d1_closed_r <= closed_now(i_close_valid, i_close_index, s0.tag[INDEX_W-1:0]);
    d2_closed_r <= d1_closed_r || closed_now(i_close_valid, i_close_index, d1_r.tag[INDEX_W-1:0]);
    if (d2_valid_r) begin
      d3_closed_r <= d2_closed_r || closed_now(i_close_valid, i_close_index, d2_r.tag[INDEX_W-1:0]);
    end else if (d3_close_hit) begin
      d3_closed_r <= 1'b1;
    end
  end

  logic d3_write;
  logic d3_read;
  logic d3_range_error;
  logic d3_fetch_wait;
  logic d3_tag_invalid;
  logic [READ_LEN_W-1:0] d3_len;
  logic d3_trailer_in;

  assign d3_tag_invalid = d3_tag_invalid_r || d3_closed_r;
  assign d3_write = d3_write_r && !d3_closed_r;
  assign d3_read = d3_read_r && !d3_closed_r;
  assign d3_range_error = d3_range_error_r && !d3_closed_r;
  assign d3_fetch_wait = d3_fetch_wait_r && !d3_closed_r;
  assign d3_len = d3_closed_r ? '0 : d3_len_r;
  assign d3_trailer_in = d3_trailer_in_r && !d3_closed_r;

  // A pick of a fenced connection at stage 3 leaves without a read, write, fetch or state write.
  logic d3_cut;
  logic d3_go;

  assign d3_cut = i_fenced[d3_conn_r];

  logic d3_tag_error;
  logic [WRITE_ID_W-1:0] d3_id;
  logic fetch_now;
  logic [2:0] fetch_count;
  dstate_t next_state;
  cursor_t next_cursor;
  logic [BEATS_W-1:0] read_beats;
  logic [READ_LEN_W-1:0] read_len;
  logic [READ_LEN_W-1:0] next_need;
  logic ports_ok;
  wplan_t d3_plan;

  assign d3_tag_error = d3_tag_invalid || d3_tag_foreign_r;
  assign o_id_conn = d3_conn_r;
  assign d3_id = i_id_has ? i_id_index : i_id_free;

  ero_place_advance u_advance (
      .i_conn       (wide_conn(d3_conn_r)),
      .i_state      (d3_r),
      .i_cursor     (d3_cursor_r),
      .i_tag_error  (d3_tag_error),
      .i_drop       (d3_drop_r),
      .i_fetch_wait (d3_fetch_wait),
      .i_write      (d3_write),
      .i_read       (d3_read),
      .i_len        (d3_len),
      .i_trailer_in (d3_trailer_in),
      .i_wait_need  (d3_wait_need_r),
      .i_checked_now(d3_checked_now_r),
      .i_burst_min  (burst_min),
      .o_state      (next_state),
      .o_cursor     (next_cursor),
      .o_need       (next_need),
      .o_fetch      (fetch_now),
      .o_fetch_count(fetch_count),
      .o_read_len   (read_len),
      .o_read_beats (read_beats),
      .o_plan       (d3_plan)
  );

  assign beats_used = (BEAT_CREDIT_W + 1)'(beats_out_r) + (BEAT_CREDIT_W + 1)'(read_beats);

  assign ports_ok = i_dstate_wr_ready && (!d3_range_error || i_fail_ready) &&
      (!(d3_tag_error || d3_range_error) || i_err_ready) && (!fetch_now || i_fetch_ready) &&
      (!d3_read || (i_drd_ready && i_wplan_ready &&
      beats_used <= (BEAT_CREDIT_W + 1)'(DATA_BEATS))) &&
      (!d3_write || (i_aw_ready && i_id_total < (WRITE_ID_W + 1)'(WRITE_IDS)));
  // A burst frozen by the capsule stage waits for the close of its context.
  assign d3_commit = d3_valid_r && (d3_cut || (ports_ok &&
      !(i_freeze_valid && i_freeze_index == d3_r.tag[INDEX_W-1:0])));
  assign d3_go = d3_commit && !d3_cut;

  // PORT DRIVERS
  always_comb begin
    o_drd_valid = 1'b0;
    o_drd = '0;
    o_wplan_valid = 1'b0;
    o_wplan = s0_plan;
    o_dstate_wr_valid = 1'b0;
    o_dstate_wr_conn = s0_conn;
    o_dstate_wr = s0_next;
    o_busy_clear_valid = 1'b0;
    o_busy_clear_conn = s0_conn;
    o_need_valid = 1'b0;
    o_need = '{conn: head.conn, list: LIST_DATA, bytes: CREDIT_W'(s0_len)};

    if (s0_fire) begin
      if (s0_enough) begin
        o_drd_valid = 1'b1;
        o_drd = '{
            req: '{conn: head.conn, list: LIST_DATA, len: s0_len},
            clear_busy: s0_trailer
        };
        o_wplan_valid = 1'b1;
        if (s0_trailer) begin
          o_dstate_wr_valid = 1'b1;
          o_need_valid = 1'b1;
          o_need.bytes = CREDIT_W'(REC_DATA_BYTES);
        end
      end else begin
        o_busy_clear_valid = 1'b1;
        o_need_valid = 1'b1;
      end
    end else if ((s0_data && head.readable == '0) || s0_cut) begin
      o_busy_clear_valid = 1'b1;
    end else if (d3_commit && d3_cut) begin
      o_busy_clear_valid = 1'b1;
      o_busy_clear_conn  = d3_conn_r;
    end else if (d3_commit) begin
      o_dstate_wr_valid = !d3_tag_error;
      o_dstate_wr_conn = d3_conn_r;
      o_dstate_wr = next_state;
      o_need_valid = !d3_tag_error;
      o_need = '{
          conn: wide_conn(d3_conn_r),
          list: LIST_DATA,
          bytes: (next_need == '0) ? CREDIT_W'(1) : CREDIT_W'(next_need)
      };
      o_busy_clear_valid = !d3_read;
      o_busy_clear_conn = d3_conn_r;
      if (d3_read) begin
        o_drd_valid = 1'b1;
        o_drd = '{
            req: '{conn: wide_conn(d3_conn_r), list: LIST_DATA, len: read_len},
            clear_busy: 1'b1
        };
        o_wplan_valid = 1'b1;
        o_wplan = d3_plan;
      end
    end
  end

  assign o_cursor_wr_valid = d3_go && !d3_tag_error;
  assign o_cursor_wr_index = d3_r.tag[INDEX_W-1:0];
  assign o_cursor_wr = next_cursor;

  assign o_seq_wr_valid = d3_go && d3_write;
  assign o_seq_wr_index = d3_r.tag[INDEX_W-1:0];
  assign o_seq_wr = '{written: 1'b1, seq: d3_r.write_seq};

  assign o_fail_valid = d3_go && d3_range_error;
  assign o_fail_index = d3_r.tag[INDEX_W-1:0];

  assign o_id_use_valid = d3_go && d3_write;
  assign o_id_use_index = d3_id;
  assign o_id_use_conn = d3_conn_r;
  assign o_id_use_seq = d3_r.write_seq;
  assign o_id_use_tag = d3_r.tag;

  assign o_aw_valid = d3_go && d3_write;
  assign o_aw = '{
          addr: d3_cursor_r.addr,
          len: 8'(beats_of(READ_LEN_W'(d3_cursor_r.addr[LANE_W-1:0]) + d3_len) - 1'b1),
          id: d3_id
      };

  assign o_ext_set_valid = d3_go && fetch_now;
  assign o_ext_set_conn = d3_conn_r;
  assign o_fetch_valid = d3_go && fetch_now;
  assign o_fetch = '{
          conn: wide_conn(d3_conn_r),
          tag: d3_r.tag,
          addr: d3_cursor_r.list_addr,
          count: fetch_count
      };

  assign o_fault_valid = d3_go && d3_tag_error;
  assign o_fault_conn = d3_conn_r;

  assign o_err_valid = d3_go && (d3_tag_error || d3_range_error);
  assign o_err = '{
          conn: wide_conn(d3_conn_r),
          code:
          d3_tag_invalid
          ?
          ERR_TAG_INVALID
          :
          d3_tag_foreign_r
          ?
          ERR_TAG_FOREIGN
          :
          ERR_DATA_RANGE,
          fatal: d3_tag_error,
          tag: d3_r.tag
      };

  // BEAT CREDIT
  logic read_pushed;
  logic [BEATS_W-1:0] pushed_beats;

  assign read_pushed  = o_drd_valid && i_drd_ready;
  assign pushed_beats = beats_of(o_drd.req.len);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beats_out_r <= '0;
    end else begin
      beats_out_r <= beats_out_r + (read_pushed ? BEAT_CREDIT_W'(pushed_beats) : '0) -
          BEAT_CREDIT_W'(i_data_beat_pop);
    end
  end

  // UNUSED FIFO STATUS
  logic unused_fifo_status;
  logic unused_glb;

  assign unused_glb = ^{i_glb.wr_cap, i_glb.quantum, i_glb.pool_cap, i_glb.hold_cap};

  assign unused_fifo_status = ^{queue_empty, queue_full, queue_ready};

  // ASSERTIONS
`ifndef SYNTHESIS
  a_no_close_at_issue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) d3_go |-> !d3_close_hit);

  a_queue_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_dpick_valid |-> queue_count != 3'd4);

  a_one_stage_drives :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !((s0_fire || s0_cut) && d3_commit));

  a_no_burst_when_fenced :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_aw_valid |-> !i_fenced[d3_conn_r]);

  a_pushes_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_drd_valid |-> i_drd_ready) and (o_wplan_valid |-> i_wplan_ready));

  a_beat_credit_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(beats_out_r) <= DATA_BEATS);

  a_burst_in_4k :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_aw_valid |-> 13'(o_aw.addr[11:0]) + d3_len <= 13'd4096);

  a_burst_length :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_aw_valid |-> d3_len != '0 && d3_len <= BURST_MAX_LEN);

  a_write_within_extent :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_aw_valid |-> LEN_W'(d3_len) <= d3_cursor_r.room);

  a_aw_with_plan :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_aw_valid |-> i_aw_ready);

  a_one_pick_at_a_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {d1_valid_r, d2_valid_r, d3_valid_r}
  ));
`endif

endmodule
