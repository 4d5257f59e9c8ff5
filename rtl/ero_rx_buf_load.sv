// Next request of the drain and the decision to load it into the walker.
module ero_rx_buf_load
  import ero_pkg::*;
#(
    parameter int CONNS = 1024,
    parameter int RXBUF_BYTES = 262144,
    localparam int CONN_A_W = $clog2(CONNS),
    localparam int CELLS = RXBUF_BYTES / CELL_BYTES,
    localparam int CELL_W = $clog2(CELLS),
    localparam int REQ_LEN_W = 13,
    localparam int POS_W = CREDIT_W + 1,
    localparam int OFF_W = $clog2(CELL_BYTES),
    localparam int WORD_W = 2 * (CELL_W + OFF_W)
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic i_init_valid,
    input logic i_event_room,

    // Requests from the queues
    output logic                        o_next_free,
    input  logic                        i_pop,
    input  rxb_rd_req_t                 i_pop_req,
    input  logic        [REQ_LEN_W-1:0] i_pop_len,
    input  logic                        i_pop_reach,
    input  logic        [    POS_W-1:0] i_pop_position,

    // Waiting request
    output logic                    o_next_valid,
    output rxb_rd_req_t             o_next_req,
    output logic                    o_next_reach,
    output logic        [POS_W-1:0] o_next_position,

    // Walker
    input logic                 i_walker_active,
    input logic                 i_walker_seen,
    input logic  [CONN_A_W-1:0] i_walker_conn,
    input list_e                i_walker_list,
    input logic  [   OFF_W-1:0] i_walker_end_offset,
    input logic                 i_walker_end_leave,
    input logic  [  WORD_W-1:0] i_walker_word,
    input logic                 i_complete,
    input logic  [  WORD_W-1:0] i_finish_word,
    input logic                 i_finish_pend,

    // Cell held by the alignment
    input logic                 i_carry_next_valid,
    input logic                 i_carry_valid,
    input logic                 i_carry_written,
    input logic  [CONN_A_W-1:0] i_carry_conn,
    input list_e                i_carry_list,
    input logic  [  CELL_W-1:0] i_carry_cell,

    // Heads and holds
    input logic [WORD_W-1:0] i_head_word,
    input logic              i_reset_valid,
    input logic              i_head_hold,
    input logic              i_ends_room,
    input logic              i_flush_head_read,

    // Load into the walker
    output logic                 o_load,
    output logic [   WORD_W-1:0] o_start_word,
    output logic [   CELL_W-1:0] o_start_cell,
    output logic [    OFF_W-1:0] o_start_offset,
    output logic                 o_start_pend,
    output logic [    OFF_W-1:0] o_end_offset,
    output logic                 o_last_at_start,
    output logic                 o_last_after_carry,
    output logic                 o_carried,
    output logic [REQ_LEN_W-1:0] o_carry_take,
    output logic                 o_carry_leave,
    output logic                 o_carry_only,

    // Request that ends inside its carried cell
    output logic              o_zero_load,
    output logic [WORD_W-1:0] o_zero_word,
    output logic [CELL_W-1:0] o_idle_cell,
    output logic [ OFF_W-1:0] o_idle_end_offset,
    output logic              o_idle_carry_leave,

    // Request to the alignment
    output logic                  o_meta_valid,
    output logic  [    OFF_W-1:0] o_meta_offset,
    output logic  [REQ_LEN_W-1:0] o_meta_len,
    output logic                  o_meta_carried,
    output logic                  o_meta_empty,
    output list_e                 o_meta_list,
    input  logic                  i_meta_pop
);

  localparam int META_DEPTH = 4;

  typedef struct packed {
    logic [CELL_W-1:0] cell_id;  // cell under the read pointer
    logic [OFF_W-1:0]  offset;   // next unread byte in that cell
  } head_t;

  typedef struct packed {
    head_t ctl;
    head_t data;
  } word_t;

  typedef struct packed {
    logic [OFF_W-1:0]     offset;
    logic [REQ_LEN_W-1:0] len;
    logic                 carried;  // the first cell is still held by the alignment
    logic                 empty;    // a control read that found nothing offered
    list_e                list;
  } meta_t;

  function automatic head_t head_of(input word_t word, input list_e list);
    return (list == LIST_CTL) ? word.ctl : word.data;
  endfunction

  function automatic word_t with_head(input word_t word, input list_e list, input head_t head);
    word_t result;
    result = word;
    if (list == LIST_CTL) begin
      result.ctl = head;
    end else begin
      result.data = head;
    end
    return result;
  endfunction

  // NEXT REQUEST
  // The head RAM is read every cycle for the request waiting here, so its data is at most one
  // write behind. That write and the walker's own newer state are forwarded. A request of no
  // bytes touches no head and goes to the alignment alone.
  logic next_valid_r;
  rxb_rd_req_t next_req_r;
  logic next_reach_r;  // the waiting request takes every readable byte of its list
  logic [POS_W-1:0] next_position_r;  // and where it ends in the list's stream
  logic load;
  logic empty_load;
  logic zero_cell_load;
  logic next_taken;
  logic meta_room;

  assign next_taken  = load || empty_load;
  assign o_next_free = (!next_valid_r || next_taken) && !i_init_valid && !i_flush_head_read;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      next_valid_r <= 1'b0;
    end else if (i_pop) begin
      next_valid_r <= 1'b1;
    end else if (next_taken) begin
      next_valid_r <= 1'b0;
    end
    if (i_pop) begin
      next_req_r <= i_pop_req;
      next_reach_r <= i_pop_reach;
      next_position_r <= i_pop_position;
      if (i_pop_req.list == LIST_CTL) begin
        next_req_r.len <= i_pop_len;
      end
    end
  end

  assign o_next_valid = next_valid_r;
  assign o_next_req = next_req_r;
  assign o_next_reach = next_reach_r;
  assign o_next_position = next_position_r;

  // START OF THE REQUEST
  word_t start_word;
  head_t start_head;
  logic walker_free;
  logic carried;
  logic [OFF_W:0] carry_room;
  logic [REQ_LEN_W-1:0] carry_take;
  logic carry_leave;
  logic carry_only;

  assign walker_free = !i_walker_active || i_complete;

  // The idle word is the start word of a cycle without a completion. The zero-cell case, which
  // only happens while the walker is idle, is formed from it, so the read issue stays off the
  // head write path.
  word_t base_word;
  word_t idle_word;
  head_t idle_head;

  assign base_word = i_head_word;

  always_comb begin
    if (i_walker_seen && next_req_r.conn[CONN_A_W-1:0] == i_walker_conn) begin
      start_word = i_finish_word;
      idle_word  = i_walker_word;
    end else begin
      start_word = base_word;
      idle_word  = base_word;
    end
    start_head = head_of(start_word, next_req_r.list);
    idle_head  = head_of(idle_word, next_req_r.list);
  end

  assign carried = i_carry_next_valid &&
      (i_complete ? (i_walker_conn == next_req_r.conn[CONN_A_W-1:0] &&
                     i_walker_list == next_req_r.list) :
                    (i_carry_conn == next_req_r.conn[CONN_A_W-1:0] &&
                     i_carry_list == next_req_r.list && i_carry_cell == start_head.cell_id));
  assign carry_room = (OFF_W + 1)'(CELL_BYTES) - (OFF_W + 1)'(start_head.offset);
  assign carry_take = (REQ_LEN_W'(carry_room) < next_req_r.len) ? REQ_LEN_W'(carry_room) : next_req_r.len;
  assign carry_leave = (OFF_W + 1)'(start_head.offset) + (OFF_W + 1)'(carry_take) ==
      (OFF_W + 1)'(CELL_BYTES);
  assign carry_only = carried && carry_take == next_req_r.len;

  logic idle_carry_only;
  logic idle_carry_leave;
  logic [OFF_W-1:0] idle_end_offset;

  assign idle_carry_only = i_carry_valid && !i_carry_written && i_carry_conn ==
      next_req_r.conn[CONN_A_W-1:0] && i_carry_list == next_req_r.list &&
      i_carry_cell == idle_head.cell_id &&
      next_req_r.len <= REQ_LEN_W'((OFF_W + 1)'(CELL_BYTES) - (OFF_W + 1)'(idle_head.offset));
  assign idle_carry_leave = (REQ_LEN_W + 1)'(idle_head.offset) + (REQ_LEN_W + 1)'(next_req_r.len) ==
      (REQ_LEN_W + 1)'(CELL_BYTES);
  assign idle_end_offset = idle_head.offset + OFF_W'(next_req_r.len);

  // LOAD DECISION
  // A request that ends inside its carried cell finishes without a cell read. It waits for a
  // cycle without a completion, so two head writes never meet.
  // In a completing cycle the carried case is known from registers alone, which keeps the head
  // RAM address off the forwarding path.
  logic follows_in_cell;
  logic [OFF_W:0] end_room;

  assign end_room = (OFF_W + 1)'(CELL_BYTES) - (OFF_W + 1)'(i_walker_end_offset);
  assign follows_in_cell = i_walker_conn == next_req_r.conn[CONN_A_W-1:0] &&
      i_walker_list == next_req_r.list && !i_walker_end_leave &&
      next_req_r.len <= REQ_LEN_W'(end_room);
  assign load = next_valid_r && next_req_r.len != '0 && walker_free && meta_room && i_event_room &&
      !i_init_valid && !(i_complete && follows_in_cell) && !i_reset_valid && !i_head_hold &&
      i_ends_room;
  assign empty_load = next_valid_r && next_req_r.len == '0 && meta_room && !i_init_valid;

  // A request that ends inside its carried cell is taken only while the walker is idle.
  assign zero_cell_load = next_valid_r && next_req_r.len != '0 && !i_walker_active && meta_room &&
      i_event_room && !i_init_valid && !i_reset_valid && idle_carry_only && !i_head_hold &&
      i_ends_room;

  logic [OFF_W-1:0] end_offset;
  logic last_at_start;
  logic last_after_carry;

  // The request fits in its first cell, or in the cell after a carried one. Only the low length
  // bits take part in the sums.
  assign end_offset = start_head.offset + OFF_W'(next_req_r.len);
  assign last_at_start = next_req_r.len[REQ_LEN_W-1:OFF_W+1] == '0 &&
      (OFF_W + 2)'(start_head.offset) + (OFF_W + 2)'(next_req_r.len[OFF_W:0]) <=
      (OFF_W + 2)'(CELL_BYTES);
  assign last_after_carry = next_req_r.len[REQ_LEN_W-1:OFF_W+2] == '0 &&
      (OFF_W + 3)'(start_head.offset) + (OFF_W + 3)'(next_req_r.len[OFF_W+1:0]) <=
      (OFF_W + 3)'(2 * CELL_BYTES);

  assign o_load = load;
  assign o_start_word = start_word;
  assign o_start_cell = start_head.cell_id;
  assign o_start_offset = start_head.offset;
  assign o_start_pend = i_walker_seen && next_req_r.conn[CONN_A_W-1:0] == i_walker_conn &&
      i_finish_pend && next_req_r.list == i_walker_list;
  assign o_end_offset = end_offset;
  assign o_last_at_start = last_at_start;
  assign o_last_after_carry = last_after_carry;
  assign o_carried = carried;
  assign o_carry_take = carry_take;
  assign o_carry_leave = carry_leave;
  assign o_carry_only = carry_only;

  assign o_zero_load = zero_cell_load;
  assign o_zero_word = with_head(
      idle_word, next_req_r.list, '{cell_id: idle_head.cell_id, offset: idle_end_offset}
  );
  assign o_idle_cell = idle_head.cell_id;
  assign o_idle_end_offset = idle_end_offset;
  assign o_idle_carry_leave = idle_carry_leave;

  // ALIGNMENT REQUESTS
  meta_t meta_in;
  meta_t meta_out;
  logic [$clog2(META_DEPTH+1)-1:0] meta_count;
  logic meta_empty;
  logic meta_full;

  assign meta_in = '{
          offset: start_head.offset,
          len: next_req_r.len,
          carried: carried && !empty_load,
          empty: empty_load,
          list: next_req_r.list
      };

  ero_fifo #(
      .WIDTH($bits(meta_t)),
      .DEPTH(META_DEPTH)
  ) u_meta_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(next_taken),
      .o_ready(meta_room),
      .i_data (meta_in),
      .o_valid(o_meta_valid),
      .i_ready(i_meta_pop),
      .o_data (meta_out),
      .o_count(meta_count),
      .o_empty(meta_empty),
      .o_full (meta_full)
  );

  assign o_meta_offset  = meta_out.offset;
  assign o_meta_len     = meta_out.len;
  assign o_meta_carried = meta_out.carried;
  assign o_meta_empty   = meta_out.empty;
  assign o_meta_list    = meta_out.list;

  logic unused_meta_status;
  assign unused_meta_status = ^{meta_count, meta_empty, meta_full};

  // ASSERTIONS
`ifndef SYNTHESIS
  a_one_next_take :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(load && empty_load) &&
      !(zero_cell_load && empty_load));

  // Without a completion the idle forms equal the general ones.
  a_idle_forms :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      next_valid_r && !i_walker_active |-> idle_carry_only == carry_only &&
      (!carry_only || (idle_carry_leave == carry_leave && idle_end_offset == end_offset &&
                       idle_word == start_word)));

  a_carry_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      load && carried |-> start_head.offset != '0);
`endif

endmodule
