// Drain state, cursor and need after a planned burst.
module ero_place_advance
  import ero_pkg::*;
  import ero_place_pkg::*;
(
    input logic [CONN_ID_W-1:0] i_conn,
    input dstate_t i_state,
    input cursor_t i_cursor,  // with the current extent loaded
    input logic i_tag_error,
    input logic i_drop,
    input logic i_fetch_wait,  // no extent is loaded and the list has more
    input logic i_write,
    input logic i_read,
    input logic [READ_LEN_W-1:0] i_len,  // data bytes of the burst
    input logic i_trailer_in,
    input logic [READ_LEN_W-1:0] i_wait_need,  // need when nothing is read
    input logic i_checked_now,  // the context was checked with this pick
    input logic [READ_LEN_W-1:0] i_burst_min,

    output dstate_t                  o_state,
    output cursor_t                  o_cursor,
    output logic    [READ_LEN_W-1:0] o_need,
    output logic                     o_fetch,
    output logic    [           2:0] o_fetch_count,
    output logic    [READ_LEN_W-1:0] o_read_len,
    output logic    [   BEATS_W-1:0] o_read_beats,
    output wplan_t                   o_plan
);

  localparam logic [READ_LEN_W-1:0] BURST_MAX_LEN = READ_LEN_W'(BURST_MAX);

  function automatic logic [READ_LEN_W-1:0] clamp_len(input logic [LEN_W-1:0] value);
    return (value > BURST_MAX) ? BURST_MAX_LEN : READ_LEN_W'(value);
  endfunction

  function automatic logic [READ_LEN_W-1:0] min2(input logic [READ_LEN_W-1:0] a,
                                                 input logic [READ_LEN_W-1:0] b);
    return (a < b) ? a : b;
  endfunction

  // RECORD AND COMMAND
  logic [LEN_W-1:0] remain_after;
  logic [LEN_W-1:0] room_after;
  logic [OFFSET_W-1:0] expect_after;
  logic [ADDR_W-1:0] addr_after;
  logic record_end;
  logic cmd_done;
  cmpl_e cmpl;

  assign remain_after = i_state.remain - LEN_W'(i_len);
  assign room_after = i_write ? i_cursor.room - LEN_W'(i_len) : i_cursor.room;
  assign expect_after = i_write ? i_cursor.expect_off + OFFSET_W'(i_len) : i_cursor.expect_off;
  assign addr_after = i_cursor.addr + ADDR_W'(i_len);
  assign record_end = i_read && remain_after == '0 && (!i_state.trailer || i_trailer_in);
  assign cmd_done = !i_drop && expect_after == i_cursor.end_off;

  // An H2C completion counts the bytes placed in order from the context's base offset, so data
  // dropped for a range error is not counted.
  logic [LEN_W-1:0] placed;

  assign placed = LEN_W'(expect_after - (i_cursor.end_off - OFFSET_W'(i_cursor.length)));

  // A C2HData with SUCCESS completes its command. An H2CData completes the R2T on its last PDU,
  // once the R2T's bytes are all placed, or when its data is dropped for a range error, which
  // ends the transfer.
  always_comb begin
    cmpl = CMPL_NONE;
    if (remain_after == '0 && i_read) begin
      if (i_state.c2h) begin
        cmpl = i_state.success ? CMPL_C2H : CMPL_NONE;
      end else if (i_state.last_pdu || cmd_done || i_drop) begin
        cmpl = CMPL_H2C;
      end
    end
  end

  // EXTENT FETCH
  // The list is fetched as soon as the last loaded extent is used up, so the next data of the
  // connection rarely waits for it. Entries are fetched up to the end of their 64-byte line.
  logic [15:0] list_left;

  assign list_left = i_cursor.list_remain;
  assign o_fetch = !i_tag_error && (i_fetch_wait || (i_write && room_after == '0 &&
      i_cursor.next_slot == i_cursor.slots && list_left != '0));

  always_comb begin
    o_fetch_count = 3'd4 - {1'b0, i_cursor.list_addr[5:4]};
    if (list_left < 16'(o_fetch_count)) begin
      o_fetch_count = list_left[2:0];
    end
  end

  // CURSOR AND STATE
  always_comb begin
    o_cursor = i_cursor;
    o_cursor.expect_off = expect_after;
    o_cursor.room = room_after;
    o_cursor.ended = i_cursor.ended || (i_drop && !i_state.c2h);
    if (i_write) begin
      o_cursor.addr = addr_after;
    end
    if (o_fetch) begin
      o_cursor.list_addr = i_cursor.list_addr + ADDR_W'({o_fetch_count, 4'd0});
      o_cursor.list_remain = list_left - 16'(o_fetch_count);
      o_cursor.slots = o_fetch_count;
      o_cursor.next_slot = '0;
    end
  end

  always_comb begin
    o_state = i_state;
    o_state.checked = 1'b1;
    o_state.tag_ok = i_checked_now ? !i_tag_error : i_state.tag_ok;
    o_state.drop = i_drop;
    if (i_checked_now) begin
      o_state.cccid = i_cursor.cccid;
    end
    o_state.length = placed;
    o_state.remain = remain_after;
    o_state.cmpl   = cmpl;
    o_state.done   = cmd_done;
    if (remain_after == '0 && i_read) begin
      o_state.phase = record_end ? PHASE_DESC : PHASE_TRAILER;
    end
    o_state.drained   = i_state.drained + COUNT_W'(record_end);
    o_state.write_seq = i_state.write_seq + SEQ_W'(i_write);
  end

  // NEED FOR THE NEXT PICK
  logic [READ_LEN_W-1:0] remain_need;
  logic [READ_LEN_W-1:0] room_need;
  logic [READ_LEN_W-1:0] dist_after;

  assign remain_need = clamp_len(remain_after);
  assign room_need   = (room_after == '0) ? BURST_MAX_LEN : clamp_len(room_after);
  assign dist_after  = 13'd4096 - {1'b0, addr_after[11:0]};

  always_comb begin
    if (!i_read) begin
      o_need = i_wait_need;
    end else if (remain_after == '0) begin
      o_need = record_end ? READ_LEN_W'(REC_DATA_BYTES) : READ_LEN_W'(TRAILER_BYTES);
    end else if (i_drop) begin
      o_need = min2(remain_need, i_burst_min);
    end else begin
      o_need = min2(min2(remain_need, room_need), min2(dist_after, i_burst_min));
    end
  end

  // WRITE PLAN
  assign o_read_len   = i_len + (i_trailer_in ? READ_LEN_W'(TRAILER_BYTES) : '0);
  assign o_read_beats = beats_of(o_read_len);

  always_comb begin
    o_plan = '0;
    o_plan.kind = i_write ? WP_WRITE : WP_DROP;
    o_plan.conn = i_conn;
    o_plan.lane = i_cursor.addr[LANE_W-1:0];
    o_plan.bytes = i_len;
    o_plan.trailer_in = i_trailer_in;
    o_plan.record_end = record_end;
    o_plan.tag_ok = o_state.tag_ok;
    o_plan.tag = i_state.tag;
    o_plan.done = cmd_done && o_state.tag_ok;
    o_plan.cmpl = o_state.tag_ok ? cmpl : CMPL_NONE;
    o_plan.cccid = o_state.cccid;
    o_plan.ttag = i_state.ttag;
    o_plan.length = o_state.length;
    o_plan.drained = o_state.drained;
    o_plan.write_seq = i_state.write_seq;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  always_comb begin
    if (i_read) begin
      a_burst_in_record : assert (LEN_W'(i_len) <= i_state.remain);
    end
    if (i_write) begin
      a_burst_in_extent : assert (LEN_W'(i_len) <= i_cursor.room);
    end
  end
`endif

endmodule
