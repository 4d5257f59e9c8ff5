// Cell walker of the drain, which reads the cells of one request and frees those it leaves.
module ero_rx_buf_walker
  import ero_pkg::*;
#(
    parameter int CONNS = 1024,
    parameter int RXBUF_BYTES = 262144,
    localparam int CONN_A_W = $clog2(CONNS),
    localparam int CELLS = RXBUF_BYTES / CELL_BYTES,
    localparam int CELL_W = $clog2(CELLS),
    localparam int CELLS_W = 14,
    localparam int REQ_LEN_W = 13,
    localparam int POS_W = CREDIT_W + 1,
    localparam int OFF_W = $clog2(CELL_BYTES),
    localparam int WORD_W = 2 * (CELL_W + OFF_W)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Cell reads
    output logic              o_read_valid,
    output logic [CELL_W-1:0] o_read_cell,
    input  logic              i_read_grant,
    input  logic              i_cells_credit,     // the cell queue has room for one more read
    input  logic [CELL_W-1:0] i_next_read_value,
    output logic              o_issue,
    output logic [CELL_W-1:0] o_cur_cell,

    input logic [3:0]             i_issue_valid,
    input logic [3:0][CELL_W-1:0] i_issue_cell,

    // Load of the next request
    input logic                        i_load,
    input rxb_rd_req_t                 i_next_req,
    input logic                        i_next_reach,
    input logic        [    POS_W-1:0] i_next_position,
    input logic        [   WORD_W-1:0] i_start_word,
    input logic        [   CELL_W-1:0] i_start_cell,
    input logic        [    OFF_W-1:0] i_start_offset,
    input logic                        i_start_pend,
    input logic        [    OFF_W-1:0] i_end_offset,
    input logic                        i_last_at_start,
    input logic                        i_last_after_carry,
    input logic                        i_carried,
    input logic        [REQ_LEN_W-1:0] i_carry_take,
    input logic                        i_carry_leave,
    input logic                        i_carry_only,
    input logic                        i_zero_load,
    input logic                        i_idle_carry_leave,

    // Walker state seen by the load, the head writes and the ends
    output logic                 o_active,
    output logic                 o_seen,
    output logic  [CONN_A_W-1:0] o_conn,
    output list_e                o_list,
    output logic  [   OFF_W-1:0] o_end_offset,
    output logic                 o_end_leave,
    output logic                 o_reach,
    output logic  [   POS_W-1:0] o_position,
    output logic  [  WORD_W-1:0] o_word,
    output logic                 o_complete,
    output logic  [  WORD_W-1:0] o_finish_word,
    output logic                 o_finish_pend,

    // Cell held by the alignment
    output logic                 o_carry_next_valid,
    output logic                 o_carry_valid,
    output logic                 o_carry_written,
    output logic  [CONN_A_W-1:0] o_carry_conn,
    output list_e                o_carry_list,
    output logic  [  CELL_W-1:0] o_carry_cell,

    // Head writes of rewinds and list resets, and the flush
    input logic                 i_rewind_write,
    input logic  [CONN_A_W-1:0] i_answer_conn,
    input list_e                i_answer_list,
    input logic  [  WORD_W-1:0] i_rewound_word,
    input logic                 i_reset_take,
    input logic  [CONN_A_W-1:0] i_reset_conn,
    input logic  [  WORD_W-1:0] i_reset_word,
    input logic                 i_flush_claim,
    input logic                 i_flush_step,

    // Frees and credit events
    output logic                o_free_valid,
    output logic [  CELL_W-1:0] o_free_cell,
    output logic                o_event_valid,
    output logic [CONN_A_W-1:0] o_event_conn,
    output logic [ CELLS_W-1:0] o_event_cells,
    input  logic                i_event_room
);

  typedef struct packed {
    logic [CELL_W-1:0] cell_id;  // cell under the read pointer
    logic [OFF_W-1:0]  offset;   // next unread byte in that cell
  } head_t;

  typedef struct packed {
    head_t ctl;
    head_t data;
  } word_t;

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

  // WALKER STATE
  logic w_active_r;
  logic [CONN_A_W-1:0] w_conn_r;
  list_e w_list_r;
  word_t w_word_r;
  logic w_pend_r;  // one head of w_word_r is the next pointer read in the last cycle
  list_e w_pend_list_r;
  logic [CELL_W-1:0] w_cell_r;
  logic w_from_next_r;  // the current cell is the next pointer read in the last cycle
  logic [OFF_W-1:0] w_offset_r;
  logic [REQ_LEN_W-1:0] w_rem_r;
  logic [CELLS_W-1:0] w_freed_r;
  logic w_last_r;  // the current cell is the last one of the request
  logic [OFF_W-1:0] w_end_offset_r;  // where the request ends in its last cell
  logic w_end_leave_r;  // the request ends at the end of a cell
  logic w_reach_r;  // the request takes every readable byte of its list
  logic [POS_W-1:0] w_position_r;
  logic walker_seen_r;

  logic carry_valid_r;
  logic [CONN_A_W-1:0] carry_conn_r;
  list_e carry_list_r;
  logic [CELL_W-1:0] carry_cell_r;

  word_t w_word;
  logic [CELL_W-1:0] cur_cell;
  logic [OFF_W:0] room_in_cell;
  logic [REQ_LEN_W-1:0] take;
  logic leave;
  logic last;
  logic issue;
  logic complete;

  // Heads whose cell is the next pointer read in the last cycle are resolved here.
  always_comb begin
    w_word = w_word_r;
    if (w_pend_r) begin
      w_word = with_head(w_word_r, w_pend_list_r, '{cell_id: i_next_read_value, offset: '0});
    end
  end

  // The end of a request is fixed when it is loaded, so whether a cell is the last one and how
  // it is left come from registers. Every cell before the last is read to its end.
  assign cur_cell = w_from_next_r ? i_next_read_value : w_cell_r;
  assign room_in_cell = (OFF_W + 1)'(CELL_BYTES) - (OFF_W + 1)'(w_offset_r);
  assign take = w_last_r ? w_rem_r : REQ_LEN_W'(room_in_cell);
  assign last = w_last_r;
  assign leave = !w_last_r || w_end_leave_r;

  assign o_read_valid = w_active_r && i_cells_credit && (!last || i_event_room) && !i_flush_claim;
  assign o_read_cell = cur_cell;
  // A bank claimed for a control cell write is not read in this cycle, and the walker holds.
  assign issue = o_read_valid && i_read_grant;
  assign complete = issue && last;

  word_t finish_word;  // walker word after a completion in this cycle
  logic  finish_pend;

  always_comb begin
    finish_word = w_word;
    finish_pend = 1'b0;
    if (complete) begin
      if (w_end_leave_r) begin
        finish_pend = 1'b1;
        finish_word = with_head(w_word, w_list_r, '{cell_id: cur_cell, offset: '0});
      end else begin
        finish_word = with_head(w_word, w_list_r, '{cell_id: cur_cell, offset: w_end_offset_r});
      end
    end
  end

  assign o_issue = issue;
  assign o_cur_cell = cur_cell;
  assign o_active = w_active_r;
  assign o_seen = walker_seen_r;
  assign o_conn = w_conn_r;
  assign o_list = w_list_r;
  assign o_end_offset = w_end_offset_r;
  assign o_end_leave = w_end_leave_r;
  assign o_reach = w_reach_r;
  assign o_position = w_position_r;
  assign o_word = w_word;
  assign o_complete = complete;
  assign o_finish_word = finish_word;
  assign o_finish_pend = finish_pend;

  // CARRIED CELL
  // The carry is the last cell of the previous request, still held by the alignment. Any write
  // to that cell since it was read makes it stale. The writes are seen one cycle late, which is
  // safe: a byte is requested only several cycles after the write that made it readable.
  logic [3:0] issue_valid_r;
  logic [3:0][CELL_W-1:0] issue_cell_r;
  logic carry_written;
  logic carry_next_valid;
  logic [CELL_W-1:0] carry_cell;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      issue_valid_r <= '0;
    end else begin
      issue_valid_r <= i_issue_valid;
    end
    issue_cell_r <= i_issue_cell;
  end

  always_comb begin
    carry_written = 1'b0;
    for (int bank = 0; bank < 4; bank++) begin
      if (issue_valid_r[bank] && issue_cell_r[bank] == carry_cell_r) begin
        carry_written = 1'b1;
      end
    end
  end

  assign carry_next_valid = complete ? !leave : (carry_valid_r && !carry_written);
  assign carry_cell = complete ? cur_cell : carry_cell_r;

  assign o_carry_next_valid = carry_next_valid;
  assign o_carry_valid = carry_valid_r;
  assign o_carry_written = carry_written;
  assign o_carry_conn = carry_conn_r;
  assign o_carry_list = carry_list_r;
  assign o_carry_cell = carry_cell_r;

  // WALKER UPDATE
  word_t start_word;
  word_t rewound_word;
  word_t reset_word;

  assign start_word   = i_start_word;
  assign rewound_word = i_rewound_word;
  assign reset_word   = i_reset_word;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      w_active_r <= 1'b0;
      w_pend_r <= 1'b0;
      w_from_next_r <= 1'b0;
      carry_valid_r <= 1'b0;
      w_conn_r <= '0;
      walker_seen_r <= 1'b0;
    end else begin
      w_word_r <= w_word;
      w_pend_r <= 1'b0;
      // A flush step reads the next pointer RAM, whose held output a later carried start would
      // use, so the step ends the carry.
      carry_valid_r <= carry_next_valid && !i_flush_step &&
          !(i_rewind_write && carry_conn_r == i_answer_conn && carry_list_r == i_answer_list);
      if (complete) begin
        w_word_r <= finish_word;
        w_pend_r <= finish_pend;
        w_pend_list_r <= w_list_r;
        carry_conn_r <= w_conn_r;
        carry_list_r <= w_list_r;
        carry_cell_r <= cur_cell;
      end

      if (w_active_r) begin
        if (issue) begin
          w_cell_r <= cur_cell;
          w_from_next_r <= leave;
          w_offset_r <= '0;
          w_rem_r <= w_rem_r - take;
          w_last_r <= w_rem_r - take <= REQ_LEN_W'(CELL_BYTES);
          w_freed_r <= w_freed_r + CELLS_W'(leave);
          if (last) begin
            w_active_r <= 1'b0;
            w_from_next_r <= 1'b0;
          end
        end else begin
          w_cell_r <= cur_cell;
          w_from_next_r <= 1'b0;
        end
      end

      if (i_rewind_write && walker_seen_r && w_conn_r == i_answer_conn) begin
        w_word_r <= rewound_word;
        w_pend_r <= 1'b0;
      end

      if (i_reset_take) begin
        if (walker_seen_r && w_conn_r == i_reset_conn) begin
          w_word_r <= reset_word;
          w_pend_r <= 1'b0;
        end
        if (carry_conn_r == i_reset_conn) begin
          carry_valid_r <= 1'b0;
        end
      end

      if (i_load) begin
        walker_seen_r <= 1'b1;
        w_reach_r <= i_next_reach;
        w_position_r <= i_next_position;
        w_end_offset_r <= i_end_offset;
        w_end_leave_r <= i_end_offset == '0;
        w_conn_r <= i_next_req.conn[CONN_A_W-1:0];
        w_list_r <= i_next_req.list;
        w_word_r <= start_word;
        w_pend_r <= walker_seen_r && i_next_req.conn[CONN_A_W-1:0] == w_conn_r && finish_pend;
        w_pend_list_r <= w_list_r;
        if (i_carried) begin
          w_active_r <= !i_carry_only;
          w_cell_r <= carry_cell;
          w_from_next_r <= i_carry_leave;
          w_offset_r <= '0;
          w_rem_r <= i_next_req.len - i_carry_take;
          w_last_r <= i_last_after_carry;
          w_freed_r <= CELLS_W'(i_carry_leave);
          carry_valid_r <= i_carry_only && !i_carry_leave;
          if (i_carry_only) begin
            w_word_r <= with_head(
                start_word,
                i_next_req.list,
                i_carry_leave ?
                '{cell_id: '0, offset: '0} :
                '{cell_id: i_start_cell, offset: i_end_offset}
            );
            w_pend_r <= i_carry_leave;
            w_pend_list_r <= i_next_req.list;
          end
        end else begin
          w_active_r <= 1'b1;
          w_cell_r <= i_start_cell;
          w_from_next_r <= i_start_pend;
          w_offset_r <= i_start_offset;
          w_rem_r <= i_next_req.len;
          w_last_r <= i_last_at_start;
          w_freed_r <= '0;
          carry_valid_r <= 1'b0;
        end
      end
    end
  end

  // FREES AND CREDIT EVENTS
  // A freed cell goes to the free queue one cycle later, which keeps the bank grant out of the
  // free queue's count.
  logic free_push_r;
  logic [CELL_W-1:0] free_cell_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      free_push_r <= 1'b0;
    end else begin
      free_push_r <= (issue && leave) || (i_zero_load && i_idle_carry_leave) ||
          (i_load && i_carried && !i_carry_only);
    end
    free_cell_r <= (issue && leave) ? cur_cell : carry_cell;
  end

  assign o_free_valid = free_push_r;
  assign o_free_cell  = free_cell_r;

  // The credit event leaves one cycle after the completion, so the bank grant does not reach
  // the credit queue. Its room counts two events for this reason.
  logic [CELLS_W-1:0] finish_cells;
  logic event_valid_r;
  logic [CONN_A_W-1:0] event_conn_r;
  logic [CELLS_W-1:0] event_cells_r;

  assign finish_cells = complete ? w_freed_r + CELLS_W'(leave) :
      CELLS_W'(i_zero_load && i_idle_carry_leave);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      event_valid_r <= 1'b0;
    end else begin
      event_valid_r <= finish_cells != '0;
    end
    event_conn_r  <= complete ? w_conn_r : i_next_req.conn[CONN_A_W-1:0];
    event_cells_r <= finish_cells;
  end

  assign o_event_valid = event_valid_r;
  assign o_event_conn  = event_conn_r;
  assign o_event_cells = event_cells_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_event_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) finish_cells != '0 |-> i_event_room);

  a_one_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {issue && leave, (i_zero_load && i_carry_leave) || (i_load && i_carried && !i_carry_only)}
  ));

  // A load takes an idle walker, or one that completes in the same cycle.
  a_load_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_load |-> !w_active_r || complete);

  a_zero_load_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_zero_load |-> !w_active_r);
`endif

endmodule
