// Drained ends of the lists sent to the write side, and the head rewinds it answers.
module ero_rx_buf_rewind
  import ero_pkg::*;
#(
    parameter int CONNS = 1024,
    parameter int RXBUF_BYTES = 262144,
    localparam int CONN_A_W = $clog2(CONNS),
    localparam int CELLS = RXBUF_BYTES / CELL_BYTES,
    localparam int CELL_W = $clog2(CELLS),
    localparam int POS_W = CREDIT_W + 1,
    localparam int OFF_W = $clog2(CELL_BYTES),
    localparam int WORD_W = 2 * (CELL_W + OFF_W)
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic i_init_valid,

    // Ends of finished requests
    input logic                 i_end_valid,
    input list_e                i_end_list,
    input logic                 i_end_reach,    // the request took every readable byte
    input logic                 i_end_in_cell,  // the request ended inside a cell
    input logic  [CONN_A_W-1:0] i_end_conn,
    input logic  [  CELL_W-1:0] i_end_cell,
    input logic  [   OFF_W-1:0] i_end_offset,
    input logic  [   POS_W-1:0] i_end_position,

    input logic              i_reach_valid,
    input list_e             i_reach_list,
    input logic              i_reach,
    input logic  [POS_W-1:0] i_reach_position,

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
    input  logic                 i_rewind_done,

    // Load permission
    input  logic [CONN_A_W-1:0] i_next_conn,
    input  logic                i_flush_head_wait,
    output logic                o_ends_room,
    output logic                o_ends_idle,

    // Walker and head RAM
    input  logic                 i_complete,
    input  logic                 i_reset_valid,
    input  logic                 i_flush_head_read,
    input  logic                 i_walker_active,
    input  logic                 i_walker_seen,
    input  logic  [CONN_A_W-1:0] i_walker_conn,
    input  logic  [  WORD_W-1:0] i_walker_word,
    input  logic  [  WORD_W-1:0] i_head_word,
    output logic  [CONN_A_W-1:0] o_conn,
    output list_e                o_list,
    output logic                 o_read,
    output logic                 o_steal,            // the head RAM read data is the rewind's
    output logic                 o_write,
    output logic  [  WORD_W-1:0] o_word
);

  typedef struct packed {
    logic [CELL_W-1:0] cell_id;  // cell under the read pointer
    logic [OFF_W-1:0]  offset;   // next unread byte in that cell
  } head_t;

  typedef struct packed {
    head_t ctl;
    head_t data;
  } word_t;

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

  data_end_t finish_end;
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

  assign finish_end = '{
          in_cell: i_end_in_cell,
          conn: i_end_conn,
          cell_id: i_end_cell,
          offset: i_end_offset,
          position: i_end_position
      };
  assign ctl_end = i_end_valid && i_end_list == LIST_CTL && finish_end.in_cell && i_end_reach;
  assign data_end_push = i_end_valid && i_end_list == LIST_DATA;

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
      if (pending_valid_r[slot] && pending_conn_r[slot] == i_next_conn) begin
        rewind_blocks = 1'b1;
      end
    end
  end

  // Data ends waiting for their flags count as sent.
  assign o_ends_room = 32'(ends_open_r) + 32'(data_end_count) <= ENDS_LIMIT - 2 &&
      32'(data_end_count) <= DATA_END_DEPTH - 2 && !rewind_blocks && !i_flush_head_wait;
  assign o_ends_idle = ends_open_r == '0 && data_end_empty;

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

  assign rewind_read = answer_valid && answer_done && !rewind_steal_r && !i_flush_head_read &&
      !i_init_valid && !i_reset_valid && !(i_walker_active && i_walker_conn == answer_conn);
  assign rewind_apply = rewind_steal_r && !i_complete && !i_reset_valid && !i_init_valid &&
      !(i_walker_active && i_walker_conn == answer_conn);

  always_comb begin
    if (i_walker_seen && i_walker_conn == answer_conn) begin
      rewind_base = i_walker_word;
    end else begin
      rewind_base = i_head_word;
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

  assign o_conn  = answer_conn;
  assign o_list  = answer_list;
  assign o_read  = rewind_read;
  assign o_steal = rewind_steal_r;
  assign o_write = rewind_write;
  assign o_word  = rewound_word;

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

  // ASSERTIONS
`ifndef SYNTHESIS
  a_reach_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_reach_valid && i_reach_list == LIST_DATA |-> reach_push_ready);

  a_data_end_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) data_end_push |-> data_end_push_ready);

  a_answer_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rewind_valid |-> answer_push_ready);

  a_ends_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(ends_open_r) + 32'(data_end_count) + 32'(i_walker_active) <= ENDS_LIMIT);

  // A rewound list's head is where the drain left it, unless an enable has reset it since.
  a_rewind_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rewind_apply |-> rewind_match || rewind_head.offset == '0);

  // Every answer has its end, so with no end open no answer or rewind is left when a flush
  // reads the heads.
  a_flush_no_answer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_flush_head_read |-> !answer_valid && !rewind_steal_r && pending_valid_r == '0);
`endif

endmodule
