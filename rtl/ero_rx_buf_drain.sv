// Drain of the receive buffer: list heads, cell walk, cell frees and beats aligned to lane 0.
module ero_rx_buf_drain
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
    localparam int OFF_W = $clog2(CELL_BYTES)
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic                i_init_valid,
    input logic [CONN_A_W-1:0] i_init_index,

    input  logic        i_req_valid,
    input  rxb_rd_req_t i_req,
    output logic        o_req_ready,

    input logic                  i_trim_valid,
    input logic  [REQ_LEN_W-1:0] i_trim_len,
    input logic                  i_reach_valid,
    input list_e                 i_reach_list,
    input logic                  i_reach,
    input logic  [    POS_W-1:0] i_reach_position,

    output logic              o_read_valid,
    output logic [CELL_W-1:0] o_read_cell,
    input  logic              i_read_grant,
    input  logic [BEAT_W-1:0] i_read_data,

    output logic              o_next_read_valid,
    output logic [CELL_W-1:0] o_next_read_cell,
    input  logic [CELL_W-1:0] i_next_read_value,

    output logic              o_free_push_valid,
    output logic [CELL_W-1:0] o_free_push_cell,

    input logic [3:0]             i_issue_valid,
    input logic [3:0][CELL_W-1:0] i_issue_cell,

    input  logic                i_head_reset_valid,
    input  logic [CONN_A_W-1:0] i_head_reset_conn,
    input  logic [  CELL_W-1:0] i_head_reset_data_cell,
    input  logic [  CELL_W-1:0] i_head_reset_ctl_cell,
    output logic                o_head_reset_room,

    output logic                o_event_valid,
    output logic [CONN_A_W-1:0] o_event_conn,
    output logic [ CELLS_W-1:0] o_event_cells,
    output logic                o_event_flush,
    input  logic                i_event_room,

    input  logic                i_flush_valid,
    input  logic [CONN_A_W-1:0] i_flush_conn,
    input  logic [   POS_W-1:0] i_flush_data_len,
    input  logic [   POS_W-1:0] i_flush_ctl_len,
    output logic                o_flush_done,

    output logic         o_rd_valid,
    input  logic         i_rd_ready,
    output rxb_rd_beat_t o_rd,

    // Reads that end inside a cell, and the write side's answers
    output logic                 o_drained_valid,
    output logic  [CONN_A_W-1:0] o_drained_conn,
    output list_e                o_drained_list,
    output logic  [  CELL_W-1:0] o_drained_cell,
    output logic  [   OFF_W-1:0] o_drained_offset,
    output logic  [   POS_W-1:0] o_drained_position,
    input  logic                 i_rewind_valid,
    input  logic  [CONN_A_W-1:0] i_rewind_conn,
    input  list_e                i_rewind_list,
    input  logic  [  CELL_W-1:0] i_rewind_cell,
    input  logic  [   OFF_W-1:0] i_rewind_offset,
    input  logic                 i_rewind_done
);

  localparam int CELL_QUEUE_DEPTH = 4;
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

  // FLUSH SIGNALS
  typedef enum logic [2:0] {
    FLUSH_IDLE,
    FLUSH_HEAD,   // reads the heads of both lists
    FLUSH_START,  // the heads are in the RAM's read data
    FLUSH_WALK,   // frees the cells of the data list, then of the control list
    FLUSH_EVENT   // sends the freed cells to the credit engine
  } flush_state_e;

  localparam int FLUSH_PATIENCE = 8;  // cycles a flush waits before it claims a cycle
  localparam int FLUSH_CELLS_W = CELL_W + 1;

  flush_state_e flush_state_r;
  logic [CONN_A_W-1:0] flush_conn_r;
  logic [POS_W-1:0] flush_data_len_r;
  logic [POS_W-1:0] flush_ctl_len_r;
  list_e flush_list_r;
  logic [CELL_W-1:0] flush_cell_r;
  logic flush_from_next_r;  // the current cell is the next pointer read in the last cycle
  logic [CELL_W-1:0] flush_cell;
  logic [FLUSH_CELLS_W-1:0] flush_left_r;  // cells still to free in the current list
  logic [FLUSH_CELLS_W-1:0] flush_ctl_cells_r;
  logic [CELL_W-1:0] flush_ctl_cell_r;
  logic [CELLS_W-1:0] flush_freed_r;
  logic [$clog2(FLUSH_PATIENCE)-1:0] flush_wait_r;
  logic flush_claim_r;  // the walker and request loads hold for the flush in this cycle
  logic flush_steal_r;  // the head RAM read data belongs to the flush
  logic flush_wants;
  logic flush_slot;
  logic flush_head_read;
  logic flush_hold;
  logic head_hold;  // the head RAM read data of this cycle belongs to a flush or a rewind
  logic flush_step;
  logic flush_free_r;
  logic [CELL_W-1:0] flush_free_cell_r;
  logic flush_event;
  logic flush_done_r;

  // DRAINED ENDS AND REWINDS
  // Every read that ends inside a cell and takes every readable byte of its list is reported to the
  // write side, which answers whether the cell was the list's tail with no later byte. If it was,
  // the write side has rewound the tail to byte 0 of the cell and freed its bytes, and the head
  // follows here before any request of the list can see a new byte. The answer queue never fills,
  // because no more ends are sent than it holds.
  localparam int ENDS_LIMIT = 8;
  localparam int ENDS_W = $clog2(ENDS_LIMIT + 1);

  logic [ENDS_W-1:0] ends_open_r;  // ends sent and not yet answered
  logic [ENDS_LIMIT-1:0] pending_valid_r;  // rewinds answered and not yet applied
  logic [CONN_A_W-1:0] pending_conn_r[ENDS_LIMIT];
  logic [$clog2(ENDS_LIMIT)-1:0] pending_in_r;
  logic [$clog2(ENDS_LIMIT)-1:0] pending_out_r;
  logic rewind_blocks;
  logic ends_room;
  logic answer_valid;
  logic answer_pop;
  logic [CONN_A_W-1:0] answer_conn;
  list_e answer_list;
  logic [CELL_W-1:0] answer_cell;
  logic [OFF_W-1:0] answer_offset;
  logic answer_done;
  logic rewind_read;
  logic rewind_steal_r;  // the head RAM read data belongs to the rewind
  logic rewind_apply;
  logic rewind_write;
  word_t rewound_word;

  // REQUEST QUEUES
  // Control requests wait apart from data requests and leave first, so a control read overtakes
  // the data reads that have not left their queue. The port takes a request only while both
  // queues have room, which keeps the request's list off the ready path.
  logic ctl_fifo_valid;
  logic ctl_fifo_pop;
  rxb_rd_req_t ctl_fifo_req;
  logic ctl_fifo_ready;
  logic [$clog2(4+1)-1:0] ctl_fifo_count;
  logic ctl_fifo_empty;
  logic ctl_fifo_full;
  logic data_fifo_valid;
  logic data_fifo_pop;
  rxb_rd_req_t data_fifo_req;
  logic data_fifo_ready;
  logic [$clog2(4+1)-1:0] data_fifo_count;
  logic data_fifo_empty;
  logic data_fifo_full;
  logic fifo_pop;
  rxb_rd_req_t fifo_req;

  assign o_req_ready = ctl_fifo_ready && data_fifo_ready;

  ero_fifo #(
      .WIDTH($bits(rxb_rd_req_t)),
      .DEPTH(4)
  ) u_ctl_request_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_req_valid && o_req_ready && i_req.list == LIST_CTL),
      .o_ready(ctl_fifo_ready),
      .i_data (i_req),
      .o_valid(ctl_fifo_valid),
      .i_ready(ctl_fifo_pop),
      .o_data (ctl_fifo_req),
      .o_count(ctl_fifo_count),
      .o_empty(ctl_fifo_empty),
      .o_full (ctl_fifo_full)
  );

  ero_fifo #(
      .WIDTH($bits(rxb_rd_req_t)),
      .DEPTH(4)
  ) u_data_request_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_req_valid && o_req_ready && i_req.list == LIST_DATA),
      .o_ready(data_fifo_ready),
      .i_data (i_req),
      .o_valid(data_fifo_valid),
      .i_ready(data_fifo_pop),
      .o_data (data_fifo_req),
      .o_count(data_fifo_count),
      .o_empty(data_fifo_empty),
      .o_full (data_fifo_full)
  );

  // CONTROL LENGTHS
  // The ready logic sends the length each control request takes, in request order, some cycles
  // after the request. A control request leaves the queue with it, straight from the ready logic
  // when no older length waits.
  logic trim_valid;
  logic trim_take;
  logic trim_pop;
  logic trim_direct;
  logic trim_here;
  logic [REQ_LEN_W-1:0] trim_here_len;
  logic trim_here_reach;
  logic [POS_W-1:0] trim_here_position;
  logic [REQ_LEN_W-1:0] trim_len;
  logic trim_reach;
  logic [POS_W-1:0] trim_position;
  logic trim_push_ready;
  logic [$clog2(4+1)-1:0] trim_count;
  logic trim_empty;
  logic trim_full;

  ero_fifo #(
      .WIDTH(REQ_LEN_W + 1 + POS_W),
      .DEPTH(4)
  ) u_trim_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_trim_valid && !trim_direct),
      .o_ready(trim_push_ready),
      .i_data ({i_trim_len, i_reach, i_reach_position}),
      .o_valid(trim_valid),
      .i_ready(trim_pop),
      .o_data ({trim_len, trim_reach, trim_position}),
      .o_count(trim_count),
      .o_empty(trim_empty),
      .o_full (trim_full)
  );

  // NEXT REQUEST
  // The head RAM is read every cycle for the request waiting here, so its data is at most one
  // write behind. That write and the walker's own newer state are forwarded. A request of no
  // bytes touches no head and goes to the alignment alone.
  logic next_valid_r;
  rxb_rd_req_t next_req_r;
  logic load;
  logic empty_load;
  logic next_taken;
  word_t ram_rdata;
  logic [CONN_A_W-1:0] ram_raddr;

  assign next_taken = load || empty_load;
  assign trim_here = trim_valid || i_trim_valid;
  assign trim_here_len = trim_valid ? trim_len : i_trim_len;
  assign trim_here_reach = trim_valid ? trim_reach : i_reach;
  assign trim_here_position = trim_valid ? trim_position : i_reach_position;

  // DATA REACH FLAGS
  // The ready logic tells for every request whether it takes every readable byte of its list,
  // in request order. A control request gets it with its length. A data request does not wait
  // for it, so the end of a data read is paired with its flag after the read, in order. Only a
  // read with the flag can empty its list, so only its end is reported.
  localparam int REACH_DEPTH = 8;  // data requests queued, waiting and in the walker, and slack
  localparam int DATA_END_DEPTH = 4;

  logic reach_valid;
  logic reach_pop;
  logic reach_flag;
  logic [POS_W-1:0] reach_position;
  logic reach_push_ready;
  logic [$clog2(REACH_DEPTH+1)-1:0] reach_count;
  logic reach_empty;
  logic reach_full;

  ero_fifo #(
      .WIDTH(1 + POS_W),
      .DEPTH(REACH_DEPTH)
  ) u_reach_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_reach_valid && i_reach_list == LIST_DATA),
      .o_ready(reach_push_ready),
      .i_data ({i_reach, i_reach_position}),
      .o_valid(reach_valid),
      .i_ready(reach_pop),
      .o_data ({reach_flag, reach_position}),
      .o_count(reach_count),
      .o_empty(reach_empty),
      .o_full (reach_full)
  );
  // A waiting control request holds data back until its length arrives, so data never passes it.
  logic next_free;

  assign next_free = (!next_valid_r || next_taken) && !i_init_valid && !flush_head_read;
  assign ctl_fifo_pop = ctl_fifo_valid && next_free && trim_here;
  assign data_fifo_pop = data_fifo_valid && !ctl_fifo_valid && next_free;
  assign fifo_pop = ctl_fifo_pop || data_fifo_pop;
  assign fifo_req = ctl_fifo_valid ? ctl_fifo_req : data_fifo_req;
  assign trim_take = ctl_fifo_pop;
  assign trim_pop = trim_take && trim_valid;
  assign trim_direct = trim_take && !trim_valid;
  always_comb begin
    ram_raddr = next_req_r.conn[CONN_A_W-1:0];
    if (flush_head_read) begin
      ram_raddr = flush_conn_r;
    end else if (rewind_read) begin
      ram_raddr = answer_conn;
    end else if (fifo_pop) begin
      ram_raddr = fifo_req.conn[CONN_A_W-1:0];
    end
  end

  logic next_reach_r;  // the waiting request takes every readable byte of its list
  logic [POS_W-1:0] next_position_r;  // and where it ends in the list's stream

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      next_valid_r <= 1'b0;
    end else if (fifo_pop) begin
      next_valid_r <= 1'b1;
    end else if (next_taken) begin
      next_valid_r <= 1'b0;
    end
    if (fifo_pop) begin
      next_req_r <= fifo_req;
      next_reach_r <= ctl_fifo_valid && trim_here_reach;
      next_position_r <= trim_here_position;
      if (fifo_req.list == LIST_CTL) begin
        next_req_r.len <= trim_here_len;
      end
    end
  end

  logic hw_valid_r;
  logic [CONN_A_W-1:0] hw_conn_r;
  word_t hw_word_r;
  logic hw_pend_r;
  list_e hw_pend_list_r;
  word_t hw_word;
  logic lw_valid_r;
  logic [CONN_A_W-1:0] lw_conn_r;
  word_t lw_word_r;
  logic ram_we;
  logic [CONN_A_W-1:0] ram_waddr;
  word_t ram_wdata;

  ero_ram_1r1w #(
      .DEPTH(CONNS),
      .WIDTH($bits(word_t))
  ) u_head_ram (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_re   (fifo_pop || next_valid_r || flush_head_read || rewind_read),
      .i_raddr(ram_raddr),
      .o_rdata(ram_rdata),
      .i_we   (ram_we),
      .i_waddr(ram_waddr),
      .i_wdata(ram_wdata)
  );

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
  logic walker_free;
  logic cells_credit;
  logic meta_room;

  // Heads whose cell is the next pointer read in the last cycle are resolved here.
  always_comb begin
    w_word = w_word_r;
    if (w_pend_r) begin
      w_word = with_head(w_word_r, w_pend_list_r, '{cell_id: i_next_read_value, offset: '0});
    end
    hw_word = hw_word_r;
    if (hw_pend_r) begin
      hw_word = with_head(hw_word_r, hw_pend_list_r, '{cell_id: i_next_read_value, offset: '0});
    end
  end

  // The end of a request is fixed when it is loaded, so whether a cell is the last one and how
  // it is left come from registers. Every cell before the last is read to its end.
  assign cur_cell = w_from_next_r ? i_next_read_value : w_cell_r;
  assign room_in_cell = (OFF_W + 1)'(CELL_BYTES) - (OFF_W + 1)'(w_offset_r);
  assign take = w_last_r ? w_rem_r : REQ_LEN_W'(room_in_cell);
  assign last = w_last_r;
  assign leave = !w_last_r || w_end_leave_r;

  assign o_read_valid = w_active_r && cells_credit && (!last || i_event_room) && !flush_claim_r;
  assign o_read_cell = cur_cell;
  // A bank claimed for a control cell write is not read in this cycle, and the walker holds.
  assign issue = o_read_valid && i_read_grant;
  assign o_next_read_valid = issue || flush_step;
  assign o_next_read_cell = flush_step ? flush_cell : cur_cell;
  assign complete = issue && last;
  assign walker_free = !w_active_r || complete;

  // LOAD OF THE NEXT REQUEST
  word_t start_word;
  head_t start_head;
  word_t finish_word;  // walker word after a completion in this cycle
  logic finish_pend;
  logic carry_next_valid;
  logic carried;
  logic [OFF_W:0] carry_room;
  logic [REQ_LEN_W-1:0] carry_take;
  logic carry_leave;
  logic carry_only;
  logic reset_valid;
  logic [CELL_W-1:0] carry_cell;
  logic start_pend;
  logic walker_seen_r;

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

  // The idle word is the start word of a cycle without a completion. The zero-cell case, which
  // only happens while the walker is idle, is formed from it, so the read issue stays off the
  // head write path.
  word_t base_word;
  word_t idle_word;
  head_t idle_head;

  always_comb begin
    if (hw_valid_r && hw_conn_r == next_req_r.conn[CONN_A_W-1:0]) begin
      base_word = hw_word;
    end else if (lw_valid_r && lw_conn_r == next_req_r.conn[CONN_A_W-1:0]) begin
      base_word = lw_word_r;
    end else begin
      base_word = ram_rdata;
    end
    if (walker_seen_r && next_req_r.conn[CONN_A_W-1:0] == w_conn_r) begin
      start_word = finish_word;
      idle_word  = w_word;
    end else begin
      start_word = base_word;
      idle_word  = base_word;
    end
    start_head = head_of(start_word, next_req_r.list);
    idle_head  = head_of(idle_word, next_req_r.list);
  end

  // The carry is the last cell of the previous request, still held by the alignment. Any write
  // to that cell since it was read makes it stale. The writes are seen one cycle late, which is
  // safe: a byte is requested only several cycles after the write that made it readable.
  logic [3:0] issue_valid_r;
  logic [3:0][CELL_W-1:0] issue_cell_r;
  logic carry_written;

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
  assign carried = carry_next_valid &&
      (complete ? (w_conn_r == next_req_r.conn[CONN_A_W-1:0] && w_list_r == next_req_r.list) :
                  (carry_conn_r == next_req_r.conn[CONN_A_W-1:0] &&
                   carry_list_r == next_req_r.list && carry_cell_r == start_head.cell_id));
  assign carry_room = (OFF_W + 1)'(CELL_BYTES) - (OFF_W + 1)'(start_head.offset);
  assign carry_take = (REQ_LEN_W'(carry_room) < next_req_r.len) ? REQ_LEN_W'(carry_room) : next_req_r.len;
  assign carry_leave = (OFF_W + 1)'(start_head.offset) + (OFF_W + 1)'(carry_take) ==
      (OFF_W + 1)'(CELL_BYTES);
  assign carry_only = carried && carry_take == next_req_r.len;

  logic idle_carry_only;
  logic idle_carry_leave;
  logic [OFF_W-1:0] idle_end_offset;

  assign idle_carry_only = carry_valid_r && !carry_written && carry_conn_r ==
      next_req_r.conn[CONN_A_W-1:0] && carry_list_r == next_req_r.list &&
      carry_cell_r == idle_head.cell_id &&
      next_req_r.len <= REQ_LEN_W'((OFF_W + 1)'(CELL_BYTES) - (OFF_W + 1)'(idle_head.offset));
  assign idle_carry_leave = (REQ_LEN_W + 1)'(idle_head.offset) + (REQ_LEN_W + 1)'(next_req_r.len) ==
      (REQ_LEN_W + 1)'(CELL_BYTES);
  assign idle_end_offset = idle_head.offset + OFF_W'(next_req_r.len);

  // A request that ends inside its carried cell finishes without a cell read. It waits for a
  // cycle without a completion, so two head writes never meet.
  // In a completing cycle the carried case is known from registers alone, which keeps the head
  // RAM address off the forwarding path.
  logic follows_in_cell;
  logic [OFF_W:0] end_room;

  assign end_room = (OFF_W + 1)'(CELL_BYTES) - (OFF_W + 1)'(w_end_offset_r);
  assign follows_in_cell = w_conn_r == next_req_r.conn[CONN_A_W-1:0] &&
      w_list_r == next_req_r.list && !w_end_leave_r &&
      next_req_r.len <= REQ_LEN_W'(end_room);
  assign load = next_valid_r && next_req_r.len != '0 && walker_free && meta_room && i_event_room &&
      !i_init_valid && !(complete && follows_in_cell) && !reset_valid && !head_hold && ends_room;
  assign empty_load = next_valid_r && next_req_r.len == '0 && meta_room && !i_init_valid;
  assign carry_cell = complete ? cur_cell : carry_cell_r;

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
  assign start_pend = walker_seen_r && next_req_r.conn[CONN_A_W-1:0] == w_conn_r && finish_pend &&
      next_req_r.list == w_list_r;

  // LIST RESETS
  // A reset writes the head of a newly enabled connection. No request is loaded while one waits,
  // so it takes the head write slot at the latest one cycle after the current request completes.
  logic reset_take;
  logic [CONN_A_W-1:0] reset_conn;
  logic [CELL_W-1:0] reset_data_cell;
  logic [CELL_W-1:0] reset_ctl_cell;
  logic reset_push_ready;
  logic [1:0] reset_count;
  logic reset_empty;
  logic reset_full;
  word_t reset_word;

  ero_fifo #(
      .WIDTH(CONN_A_W + 2 * CELL_W),
      .DEPTH(2)
  ) u_reset_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_head_reset_valid),
      .o_ready(reset_push_ready),
      .i_data ({i_head_reset_conn, i_head_reset_data_cell, i_head_reset_ctl_cell}),
      .o_valid(reset_valid),
      .i_ready(reset_take),
      .o_data ({reset_conn, reset_data_cell, reset_ctl_cell}),
      .o_count(reset_count),
      .o_empty(reset_empty),
      .o_full (reset_full)
  );

  assign o_head_reset_room = reset_push_ready;
  assign reset_take = reset_valid && !complete && !i_init_valid;
  assign reset_word = '{
          ctl: '{cell_id: reset_ctl_cell, offset: '0},
          data: '{cell_id: reset_data_cell, offset: '0}
      };

  // CELL QUEUE CREDITS
  logic read_pending_r;
  logic [2:0] cell_count;

  assign cells_credit = int'(cell_count) + int'(read_pending_r) < CELL_QUEUE_DEPTH;

  // WALKER UPDATE
  logic [CELLS_W-1:0] finish_cells;
  logic zero_cell_load;

  // A request that ends inside its carried cell is taken only while the walker is idle.
  assign zero_cell_load = next_valid_r && next_req_r.len != '0 && !w_active_r && meta_room &&
      i_event_room && !i_init_valid && !reset_valid && idle_carry_only && !head_hold && ends_room;
  assign finish_cells = complete ? w_freed_r + CELLS_W'(leave) :
      CELLS_W'(zero_cell_load && idle_carry_leave);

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
      carry_valid_r <= carry_next_valid && !flush_step &&
          !(rewind_write && carry_conn_r == answer_conn && carry_list_r == answer_list);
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

      if (rewind_write && walker_seen_r && w_conn_r == answer_conn) begin
        w_word_r <= rewound_word;
        w_pend_r <= 1'b0;
      end

      if (reset_take) begin
        if (walker_seen_r && w_conn_r == reset_conn) begin
          w_word_r <= reset_word;
          w_pend_r <= 1'b0;
        end
        if (carry_conn_r == reset_conn) begin
          carry_valid_r <= 1'b0;
        end
      end

      if (load) begin
        walker_seen_r <= 1'b1;
        w_reach_r <= next_reach_r;
        w_position_r <= next_position_r;
        w_end_offset_r <= end_offset;
        w_end_leave_r <= end_offset == '0;
        w_conn_r <= next_req_r.conn[CONN_A_W-1:0];
        w_list_r <= next_req_r.list;
        w_word_r <= start_word;
        w_pend_r <= walker_seen_r && next_req_r.conn[CONN_A_W-1:0] == w_conn_r && finish_pend;
        w_pend_list_r <= w_list_r;
        if (carried) begin
          w_active_r <= !carry_only;
          w_cell_r <= carry_cell;
          w_from_next_r <= carry_leave;
          w_offset_r <= '0;
          w_rem_r <= next_req_r.len - carry_take;
          w_last_r <= last_after_carry;
          w_freed_r <= CELLS_W'(carry_leave);
          carry_valid_r <= carry_only && !carry_leave;
          if (carry_only) begin
            w_word_r <= with_head(
                start_word,
                next_req_r.list,
                carry_leave ?
                '{cell_id: '0, offset: '0} :
                '{cell_id: start_head.cell_id, offset: end_offset}
            );
            w_pend_r <= carry_leave;
            w_pend_list_r <= next_req_r.list;
          end
        end else begin
          w_active_r <= 1'b1;
          w_cell_r <= start_head.cell_id;
          w_from_next_r <= start_pend;
          w_offset_r <= start_head.offset;
          w_rem_r <= next_req_r.len;
          w_last_r <= last_at_start;
          w_freed_r <= '0;
          carry_valid_r <= 1'b0;
        end
      end
    end
  end

  // HEAD RAM WRITES
  // A finished request writes its head one cycle later, when a next pointer it needs has
  // arrived.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hw_valid_r <= 1'b0;
      hw_pend_r  <= 1'b0;
      lw_valid_r <= 1'b0;
    end else begin
      hw_valid_r <= complete || zero_cell_load || reset_take || rewind_write;
      if (reset_take) begin
        hw_conn_r <= reset_conn;
        hw_word_r <= reset_word;
        hw_pend_r <= 1'b0;
      end else if (rewind_write) begin
        hw_conn_r <= answer_conn;
        hw_word_r <= rewound_word;
        hw_pend_r <= 1'b0;
      end else if (complete) begin
        hw_conn_r <= w_conn_r;
        hw_word_r <= finish_word;
        hw_pend_r <= finish_pend;
        hw_pend_list_r <= w_list_r;
      end else if (zero_cell_load) begin
        hw_conn_r <= next_req_r.conn[CONN_A_W-1:0];
        hw_word_r <= with_head(
            idle_word, next_req_r.list, '{cell_id: idle_head.cell_id, offset: idle_end_offset}
        );
        hw_pend_r <= idle_carry_leave;
        hw_pend_list_r <= next_req_r.list;
      end
      if (ram_we) begin
        lw_valid_r <= 1'b1;
        lw_conn_r  <= ram_waddr;
        lw_word_r  <= ram_wdata;
      end
    end
  end

  always_comb begin
    ram_we = hw_valid_r;
    ram_waddr = hw_conn_r;
    ram_wdata = hw_word;
    if (i_init_valid) begin
      ram_we = 1'b1;
      ram_waddr = i_init_index;
      ram_wdata.data = '{cell_id: CELL_W'(2 * int'(i_init_index)), offset: '0};
      ram_wdata.ctl = '{cell_id: CELL_W'(2 * int'(i_init_index) + 1), offset: '0};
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
      free_push_r <= (issue && leave) || (zero_cell_load && idle_carry_leave) ||
          (load && carried && !carry_only);
    end
    free_cell_r <= (issue && leave) ? cur_cell : carry_cell;
  end

  assign o_free_push_valid = free_push_r || flush_free_r;
  assign o_free_push_cell  = flush_free_r ? flush_free_cell_r : free_cell_r;
  // The credit event leaves one cycle after the completion, so the bank grant does not reach
  // the credit queue. Its room counts two events for this reason.
  logic event_valid_r;
  logic [CONN_A_W-1:0] event_conn_r;
  logic [CELLS_W-1:0] event_cells_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      event_valid_r <= 1'b0;
    end else begin
      event_valid_r <= finish_cells != '0;
    end
    event_conn_r  <= complete ? w_conn_r : next_req_r.conn[CONN_A_W-1:0];
    event_cells_r <= finish_cells;
  end

  assign o_event_valid = event_valid_r || flush_event;
  assign o_event_conn  = flush_event ? flush_conn_r : event_conn_r;
  assign o_event_cells = flush_event ? flush_freed_r : event_cells_r;
  assign o_event_flush = flush_event;

  // ENDS SENT
  // A control end is sent when its read finishes. A data end waits for its flag, and yields to a
  // control end in the same cycle.
  typedef struct packed {
    logic                in_cell;   // the read ended inside a cell
    logic [CONN_A_W-1:0] conn;
    logic [CELL_W-1:0]   cell_id;
    logic [OFF_W-1:0]    offset;
    logic [POS_W-1:0]    position;  // control reads only, data reads take theirs from the flag
  } data_end_t;

  logic finish_any;
  data_end_t finish_end;
  list_e finish_list;
  logic ctl_end;
  logic data_end_push;
  logic data_end_valid;
  logic data_end_pop;
  data_end_t data_end;
  logic data_end_push_ready;
  logic [$clog2(DATA_END_DEPTH+1)-1:0] data_end_count;
  logic data_end_empty;
  logic data_end_full;
  logic data_report;
  logic drained_valid;
  logic drained_valid_r;

  assign finish_any = complete || zero_cell_load;
  assign finish_list = complete ? w_list_r : next_req_r.list;
  assign finish_end = complete ?
      '{
          in_cell: !w_end_leave_r,
          conn: w_conn_r,
          cell_id: cur_cell,
          offset: w_end_offset_r,
          position: w_position_r
      } :
      '{
          in_cell: !idle_carry_leave,
          conn: next_req_r.conn[CONN_A_W-1:0],
          cell_id: idle_head.cell_id,
          offset: idle_end_offset,
          position: next_position_r
      };
  assign ctl_end = finish_any && finish_list == LIST_CTL && finish_end.in_cell &&
      (complete ? w_reach_r : next_reach_r);
  assign data_end_push = finish_any && finish_list == LIST_DATA;

  ero_fifo #(
      .WIDTH($bits(data_end_t)),
      .DEPTH(DATA_END_DEPTH)
  ) u_data_end_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(data_end_push),
      .o_ready(data_end_push_ready),
      .i_data (finish_end),
      .o_valid(data_end_valid),
      .i_ready(data_end_pop),
      .o_data (data_end),
      .o_count(data_end_count),
      .o_empty(data_end_empty),
      .o_full (data_end_full)
  );

  assign data_end_pop = data_end_valid && reach_valid && !ctl_end;
  assign reach_pop = data_end_pop;
  assign data_report = data_end_pop && reach_flag && data_end.in_cell;
  assign drained_valid = ctl_end || data_report;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      drained_valid_r <= 1'b0;
    end else begin
      drained_valid_r <= drained_valid;
    end
    if (ctl_end) begin
      o_drained_conn <= finish_end.conn;
      o_drained_list <= LIST_CTL;
      o_drained_cell <= finish_end.cell_id;
      o_drained_offset <= finish_end.offset;
      o_drained_position <= finish_end.position;
    end else begin
      o_drained_conn <= data_end.conn;
      o_drained_list <= LIST_DATA;
      o_drained_cell <= data_end.cell_id;
      o_drained_offset <= data_end.offset;
      o_drained_position <= reach_position;
    end
  end

  assign o_drained_valid = drained_valid_r;

  // A load may be followed by its own end and by that of the request before it. No request is
  // loaded while a flush waits to read the heads, so the ends answered before it are all applied.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ends_open_r <= '0;
    end else begin
      ends_open_r <= ends_open_r + ENDS_W'(drained_valid) - ENDS_W'(answer_pop);
    end
  end

  // A request of a connection waits while a rewind of it is still to be applied, so none can
  // start from the old head of a rewound list.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_valid_r <= '0;
      pending_in_r <= '0;
      pending_out_r <= '0;
    end else begin
      if (answer_pop && answer_done) begin
        pending_valid_r[pending_out_r] <= 1'b0;
        pending_out_r <= pending_out_r + 1'b1;
      end
      if (i_rewind_valid && i_rewind_done) begin
        pending_valid_r[pending_in_r] <= 1'b1;
        pending_in_r <= pending_in_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_rewind_valid && i_rewind_done) begin
      pending_conn_r[pending_in_r] <= i_rewind_conn;
    end
  end

  always_comb begin
    rewind_blocks = 1'b0;
    for (int slot = 0; slot < ENDS_LIMIT; slot++) begin
      if (pending_valid_r[slot] && pending_conn_r[slot] == next_req_r.conn[CONN_A_W-1:0]) begin
        rewind_blocks = 1'b1;
      end
    end
  end

  // Data ends waiting for their flags count as sent.
  assign ends_room = 32'(ends_open_r) + 32'(data_end_count) <= ENDS_LIMIT - 2 &&
      32'(data_end_count) <= DATA_END_DEPTH - 2 && !rewind_blocks && flush_state_r != FLUSH_HEAD;

  // ANSWERS
  logic answer_push_ready;
  logic [ENDS_W-1:0] answer_count;
  logic answer_empty;
  logic answer_full;

  ero_fifo #(
      .WIDTH(CONN_A_W + 1 + CELL_W + OFF_W + 1),
      .DEPTH(ENDS_LIMIT)
  ) u_answer_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_rewind_valid),
      .o_ready(answer_push_ready),
      .i_data ({i_rewind_conn, i_rewind_list, i_rewind_cell, i_rewind_offset, i_rewind_done}),
      .o_valid(answer_valid),
      .i_ready(answer_pop),
      .o_data ({answer_conn, answer_list, answer_cell, answer_offset, answer_done}),
      .o_count(answer_count),
      .o_empty(answer_empty),
      .o_full (answer_full)
  );

  // REWIND OF A HEAD
  // The head word is read like a flush reads it, taking the RAM's read port for one cycle, and
  // written back through the head write register in the next, with the rewound list's offset at
  // zero. The rewind waits while the walker is on the connection or a completion or list reset
  // needs the write register.
  word_t rewind_base;
  head_t rewind_head;
  logic  rewind_match;

  assign rewind_read = answer_valid && answer_done && !rewind_steal_r && !flush_head_read &&
      !i_init_valid && !reset_valid && !(w_active_r && w_conn_r == answer_conn);
  assign rewind_apply = rewind_steal_r && !complete && !reset_valid && !i_init_valid &&
      !(w_active_r && w_conn_r == answer_conn);

  always_comb begin
    if (walker_seen_r && w_conn_r == answer_conn) begin
      rewind_base = w_word;
    end else if (hw_valid_r && hw_conn_r == answer_conn) begin
      rewind_base = hw_word;
    end else if (lw_valid_r && lw_conn_r == answer_conn) begin
      rewind_base = lw_word_r;
    end else begin
      rewind_base = ram_rdata;
    end
    rewind_head  = head_of(rewind_base, answer_list);
    rewind_match = rewind_head.cell_id == answer_cell && rewind_head.offset == answer_offset;
    rewound_word = with_head(rewind_base, answer_list, '{cell_id: answer_cell, offset: '0});
  end

  assign rewind_write = rewind_apply && rewind_match;
  assign answer_pop   = answer_valid && (!answer_done || rewind_apply);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rewind_steal_r <= 1'b0;
    end else begin
      rewind_steal_r <= rewind_read;
    end
  end

  logic unused_answer_status;
  assign unused_answer_status = ^{
    answer_count,
    answer_empty,
    answer_full,
    reach_count,
    reach_empty,
    reach_full,
    data_end_full,
    data_end.position
  };

  // ALIGNMENT INPUTS
  logic [BEAT_W-1:0] cell_queue_data;
  logic cell_queue_valid;
  logic cell_queue_pop;
  logic cell_queue_ready;
  logic cell_queue_empty;
  logic cell_queue_full;
  meta_t meta_in;
  meta_t meta_out;
  logic meta_valid;
  logic meta_pop;
  logic [$clog2(META_DEPTH+1)-1:0] meta_count;
  logic meta_empty;
  logic meta_full;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_pending_r <= 1'b0;
    end else begin
      read_pending_r <= issue;
    end
  end

  ero_fifo #(
      .WIDTH(BEAT_W),
      .DEPTH(CELL_QUEUE_DEPTH)
  ) u_cell_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(read_pending_r),
      .o_ready(cell_queue_ready),
      .i_data (i_read_data),
      .o_valid(cell_queue_valid),
      .i_ready(cell_queue_pop),
      .o_data (cell_queue_data),
      .o_count(cell_count),
      .o_empty(cell_queue_empty),
      .o_full (cell_queue_full)
  );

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
      .o_valid(meta_valid),
      .i_ready(meta_pop),
      .o_data (meta_out),
      .o_count(meta_count),
      .o_empty(meta_empty),
      .o_full (meta_full)
  );

  // ALIGNMENT
  ero_rx_buf_align u_align (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_meta_valid  (meta_valid),
      .i_meta_offset (meta_out.offset),
      .i_meta_len    (meta_out.len),
      .i_meta_carried(meta_out.carried),
      .i_meta_empty  (meta_out.empty),
      .i_meta_list   (meta_out.list),
      .o_meta_pop    (meta_pop),
      .i_cell_valid  (cell_queue_valid),
      .i_cell_data   (cell_queue_data),
      .o_cell_pop    (cell_queue_pop),
      .o_rd_valid    (o_rd_valid),
      .i_rd_ready    (i_rd_ready),
      .o_rd          (o_rd)
  );

  logic unused_queue_status;
  assign unused_queue_status = ^{ctl_fifo_count, ctl_fifo_empty, ctl_fifo_full, data_fifo_count,
                                 data_fifo_empty, data_fifo_full, trim_count, trim_empty,
                                 trim_full, reset_count, reset_empty,
                                 reset_full, cell_queue_empty,
                                 cell_queue_full, meta_count, meta_empty, meta_full};

  // FENCE FLUSH
  // A flush frees every cell of both lists of a fenced connection up to the tail cells, which
  // stay with the lists. It walks the next pointers one cell a cycle without reading the banks,
  // in cycles that neither the walker nor a request load needs: it reads the head RAM only while
  // no request waits, and steps only while the walker is idle. After FLUSH_PATIENCE cycles
  // without such a cycle it claims one, so a busy drain slows by at most one cycle in nine while
  // a flush runs. Place has stopped reading the connection, so nothing else touches its lists.
  assign flush_wants = flush_state_r == FLUSH_HEAD ||
      (flush_state_r == FLUSH_WALK && flush_left_r != '0);
  assign flush_slot = flush_claim_r ||
      ((flush_state_r == FLUSH_HEAD) ? !next_valid_r : (!w_active_r && !next_valid_r));
  assign flush_head_read = flush_state_r == FLUSH_HEAD && flush_slot && !i_init_valid &&
      ends_open_r == '0 && data_end_empty;
  assign flush_step = flush_state_r == FLUSH_WALK && flush_left_r != '0 && flush_slot;
  assign flush_hold = flush_claim_r || flush_steal_r;
  assign head_hold = flush_hold || rewind_steal_r;
  assign flush_cell = flush_from_next_r ? i_next_read_value : flush_cell_r;
  // The walker's event leaves one cycle after its decision, so an event sent in a cycle without
  // one of the walker's never meets it, and the room covers both.
  assign flush_event = flush_state_r == FLUSH_EVENT && !event_valid_r && i_event_room;
  assign o_flush_done = flush_done_r;

  // Heads as the walker would start from them
  word_t flush_word;
  logic [POS_W:0] flush_data_end;
  logic [POS_W:0] flush_ctl_end;

  always_comb begin
    if (hw_valid_r && hw_conn_r == flush_conn_r) begin
      flush_word = hw_word;
    end else if (lw_valid_r && lw_conn_r == flush_conn_r) begin
      flush_word = lw_word_r;
    end else begin
      flush_word = ram_rdata;
    end
    flush_data_end = (POS_W + 1)'(flush_word.data.offset) + (POS_W + 1)'(flush_data_len_r);
    flush_ctl_end  = (POS_W + 1)'(flush_word.ctl.offset) + (POS_W + 1)'(flush_ctl_len_r);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      flush_state_r <= FLUSH_IDLE;
      flush_claim_r <= 1'b0;
      flush_steal_r <= 1'b0;
      flush_wait_r  <= '0;
      flush_free_r  <= 1'b0;
      flush_done_r  <= 1'b0;
    end else begin
      flush_steal_r <= flush_head_read;
      flush_free_r  <= flush_step;
      flush_done_r  <= flush_event;
      if (!flush_wants || flush_slot) begin
        flush_wait_r <= '0;
      end else begin
        flush_wait_r <= flush_wait_r + 1'b1;
      end
      flush_claim_r <= flush_wants && !flush_slot && flush_wait_r == ($clog2(
          FLUSH_PATIENCE
      ))'(FLUSH_PATIENCE - 1);

      case (flush_state_r)
        FLUSH_IDLE: begin
          if (i_flush_valid) begin
            flush_state_r <= FLUSH_HEAD;
          end
        end
        FLUSH_HEAD: begin
          if (flush_head_read) begin
            flush_state_r <= FLUSH_START;
          end
        end
        FLUSH_START: begin
          flush_state_r <= FLUSH_WALK;
        end
        FLUSH_WALK: begin
          if (flush_left_r == '0 && flush_list_r == LIST_CTL) begin
            flush_state_r <= FLUSH_EVENT;
          end
        end
        default: begin
          if (flush_event) begin
            flush_state_r <= FLUSH_IDLE;
          end
        end
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    flush_free_cell_r <= flush_cell;
    if (flush_state_r == FLUSH_IDLE && i_flush_valid) begin
      flush_conn_r <= i_flush_conn;
      flush_data_len_r <= i_flush_data_len;
      flush_ctl_len_r <= i_flush_ctl_len;
      flush_freed_r <= '0;
    end
    if (flush_state_r == FLUSH_START) begin
      flush_list_r <= LIST_DATA;
      flush_cell_r <= flush_word.data.cell_id;
      flush_from_next_r <= 1'b0;
      flush_left_r <= FLUSH_CELLS_W'(flush_data_end >> OFF_W);
      flush_ctl_cell_r <= flush_word.ctl.cell_id;
      flush_ctl_cells_r <= FLUSH_CELLS_W'(flush_ctl_end >> OFF_W);
    end
    if (flush_state_r == FLUSH_WALK) begin
      if (flush_step) begin
        flush_left_r <= flush_left_r - 1'b1;
        flush_from_next_r <= 1'b1;
        flush_freed_r <= flush_freed_r + 1'b1;
      end else if (flush_left_r == '0 && flush_list_r == LIST_DATA) begin
        flush_list_r <= LIST_CTL;
        flush_cell_r <= flush_ctl_cell_r;
        flush_from_next_r <= 1'b0;
        flush_left_r <= flush_ctl_cells_r;
      end else begin
        flush_cell_r <= flush_cell;
        flush_from_next_r <= 1'b0;
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_ctl_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) data_fifo_pop |-> !ctl_fifo_valid);

  a_reach_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_reach_valid && i_reach_list == LIST_DATA |-> reach_push_ready);

  a_data_end_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) data_end_push |-> data_end_push_ready);

  a_trim_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_trim_valid && !trim_direct |-> trim_push_ready);

  a_one_next_take :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(load && empty_load) &&
      !(zero_cell_load && empty_load));

  a_cell_queue_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) read_pending_r |-> cell_queue_ready);

  a_event_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) finish_cells != '0 |-> i_event_room);

  a_one_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {issue && leave, (zero_cell_load && carry_leave) || (load && carried && !carry_only)}
  ));

  // Without a completion the idle forms equal the general ones.
  a_idle_forms :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      next_valid_r && !w_active_r |-> idle_carry_only == carry_only &&
      (!carry_only || (idle_carry_leave == carry_leave && idle_end_offset == end_offset &&
                       idle_word == start_word)));

  a_carry_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      load && carried |-> start_head.offset != '0);

  // Flushes
  a_flush_one_at_a_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_flush_valid |-> flush_state_r == FLUSH_IDLE);

  // Ends and answers
  a_answer_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rewind_valid |-> answer_push_ready);

  a_ends_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(ends_open_r) + 32'(data_end_count) + 32'(w_active_r) <= ENDS_LIMIT);

  a_one_head_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {complete, zero_cell_load, reset_take, rewind_write}
  ));

  // A rewound list's head is where the drain left it, unless an enable has reset it since.
  a_rewind_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rewind_apply |-> rewind_match || rewind_head.offset == '0);

  a_flush_one_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(free_push_r && flush_free_r));

  a_flush_walker_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      flush_step |-> !issue && !load && !zero_cell_load);

  a_flush_head_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      flush_head_read |-> !fifo_pop && !load && !zero_cell_load);

  // The lists of one connection hold at most every free cell besides their own tail cells.
  a_flush_within_buffer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      flush_state_r == FLUSH_START |->
      32'(flush_data_end >> OFF_W) + 32'(flush_ctl_end >> OFF_W) <= CELLS - 2 * CONNS);

  // Place has stopped reading a connection before its flush, so no read of it is queued or
  // in flight. Every request ends with one last beat, and beats of one list keep request order.
  logic [CONN_A_W-1:0] reads_open[2][$];

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      reads_open[0].delete();
      reads_open[1].delete();
    end else begin
      if (i_req_valid) begin
        reads_open[int'(i_req.list)].push_back(i_req.conn[CONN_A_W-1:0]);
      end
      if (o_rd_valid && i_rd_ready && o_rd.last && reads_open[int'(o_rd.list)].size() != 0) begin
        void'(reads_open[int'(o_rd.list)].pop_front());
      end
      if (i_flush_valid) begin
        for (int list = 0; list < 2; list++) begin
          for (int index = 0; index < reads_open[list].size(); index++) begin
            a_flush_after_reads :
            assert (reads_open[list][index] != i_flush_conn)
            else $error("flush of connection %0d with a read of list %0d open", i_flush_conn, list);
          end
        end
      end
    end
  end

`endif

endmodule
