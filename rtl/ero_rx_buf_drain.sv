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
  localparam int WORD_W = 2 * (CELL_W + OFF_W);

  // REQUEST QUEUES
  logic next_free;
  logic fifo_pop;
  rxb_rd_req_t fifo_req;
  logic [REQ_LEN_W-1:0] fifo_len;
  logic fifo_reach;
  logic [POS_W-1:0] fifo_position;

  ero_rx_buf_request u_request (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_req_valid     (i_req_valid),
      .i_req           (i_req),
      .o_req_ready     (o_req_ready),
      .i_trim_valid    (i_trim_valid),
      .i_trim_len      (i_trim_len),
      .i_reach         (i_reach),
      .i_reach_position(i_reach_position),
      .i_next_free     (next_free),
      .o_pop           (fifo_pop),
      .o_pop_req       (fifo_req),
      .o_pop_len       (fifo_len),
      .o_pop_reach     (fifo_reach),
      .o_pop_position  (fifo_position)
  );

  // LOAD OF THE NEXT REQUEST
  logic next_valid;
  rxb_rd_req_t next_req;
  logic next_reach;
  logic [POS_W-1:0] next_position;
  logic load;
  logic [WORD_W-1:0] start_word;
  logic [CELL_W-1:0] start_cell;
  logic [OFF_W-1:0] start_offset;
  logic start_pend;
  logic [OFF_W-1:0] end_offset;
  logic last_at_start;
  logic last_after_carry;
  logic carried;
  logic [REQ_LEN_W-1:0] carry_take;
  logic carry_leave;
  logic carry_only;
  logic zero_cell_load;
  logic [WORD_W-1:0] zero_word;
  logic [CELL_W-1:0] idle_cell;
  logic [OFF_W-1:0] idle_end_offset;
  logic idle_carry_leave;
  logic meta_valid;
  logic [OFF_W-1:0] meta_offset;
  logic [REQ_LEN_W-1:0] meta_len;
  logic meta_carried;
  logic meta_empty;
  list_e meta_list;
  logic meta_pop;

  // Walker state
  logic w_active;
  logic w_seen;
  logic [CONN_A_W-1:0] w_conn;
  list_e w_list;
  logic [OFF_W-1:0] w_end_offset;
  logic w_end_leave;
  logic w_reach;
  logic [POS_W-1:0] w_position;
  logic [WORD_W-1:0] w_word;
  logic issue;
  logic complete;
  logic [CELL_W-1:0] cur_cell;
  logic [WORD_W-1:0] finish_word;
  logic finish_pend;
  logic carry_next_valid;
  logic carry_valid;
  logic carry_written;
  logic [CONN_A_W-1:0] carry_conn;
  list_e carry_list;
  logic [CELL_W-1:0] carry_cell;

  // Head RAM, rewinds and flushes
  logic [WORD_W-1:0] base_word;
  logic reset_valid;
  logic reset_take;
  logic [CONN_A_W-1:0] reset_conn;
  logic [WORD_W-1:0] reset_word;
  logic ends_room;
  logic ends_idle;
  logic [CONN_A_W-1:0] answer_conn;
  list_e answer_list;
  logic [WORD_W-1:0] answer_word;
  logic rewind_read;
  logic rewind_steal;
  logic rewind_write;
  logic [WORD_W-1:0] rewound_word;
  logic [CONN_A_W-1:0] flush_conn;
  logic flush_head_wait;
  logic flush_head_read;
  logic [WORD_W-1:0] flush_word;
  logic flush_claim;
  logic flush_hold;
  logic head_hold;  // the head RAM read data of this cycle belongs to a flush or a rewind
  logic flush_step;
  logic [CELL_W-1:0] flush_cell;

  ero_rx_buf_load #(
      .CONNS      (CONNS),
      .RXBUF_BYTES(RXBUF_BYTES)
  ) u_load (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_init_valid       (i_init_valid),
      .i_event_room       (i_event_room),
      .o_next_free        (next_free),
      .i_pop              (fifo_pop),
      .i_pop_req          (fifo_req),
      .i_pop_len          (fifo_len),
      .i_pop_reach        (fifo_reach),
      .i_pop_position     (fifo_position),
      .o_next_valid       (next_valid),
      .o_next_req         (next_req),
      .o_next_reach       (next_reach),
      .o_next_position    (next_position),
      .i_walker_active    (w_active),
      .i_walker_seen      (w_seen),
      .i_walker_conn      (w_conn),
      .i_walker_list      (w_list),
      .i_walker_end_offset(w_end_offset),
      .i_walker_end_leave (w_end_leave),
      .i_walker_word      (w_word),
      .i_complete         (complete),
      .i_finish_word      (finish_word),
      .i_finish_pend      (finish_pend),
      .i_carry_next_valid (carry_next_valid),
      .i_carry_valid      (carry_valid),
      .i_carry_written    (carry_written),
      .i_carry_conn       (carry_conn),
      .i_carry_list       (carry_list),
      .i_carry_cell       (carry_cell),
      .i_head_word        (base_word),
      .i_reset_valid      (reset_valid),
      .i_head_hold        (head_hold),
      .i_ends_room        (ends_room),
      .i_flush_head_read  (flush_head_read),
      .o_load             (load),
      .o_start_word       (start_word),
      .o_start_cell       (start_cell),
      .o_start_offset     (start_offset),
      .o_start_pend       (start_pend),
      .o_end_offset       (end_offset),
      .o_last_at_start    (last_at_start),
      .o_last_after_carry (last_after_carry),
      .o_carried          (carried),
      .o_carry_take       (carry_take),
      .o_carry_leave      (carry_leave),
      .o_carry_only       (carry_only),
      .o_zero_load        (zero_cell_load),
      .o_zero_word        (zero_word),
      .o_idle_cell        (idle_cell),
      .o_idle_end_offset  (idle_end_offset),
      .o_idle_carry_leave (idle_carry_leave),
      .o_meta_valid       (meta_valid),
      .o_meta_offset      (meta_offset),
      .o_meta_len         (meta_len),
      .o_meta_carried     (meta_carried),
      .o_meta_empty       (meta_empty),
      .o_meta_list        (meta_list),
      .i_meta_pop         (meta_pop)
  );

  // CELL WALKER
  logic read_pending_r;
  logic [2:0] cell_count;
  logic cells_credit;
  logic walker_free_push;
  logic [CELL_W-1:0] walker_free_cell;
  logic walker_event;
  logic [CONN_A_W-1:0] walker_event_conn;
  logic [CELLS_W-1:0] walker_event_cells;

  assign cells_credit = int'(cell_count) + int'(read_pending_r) < CELL_QUEUE_DEPTH;

  ero_rx_buf_walker #(
      .CONNS      (CONNS),
      .RXBUF_BYTES(RXBUF_BYTES)
  ) u_walker (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .o_read_valid      (o_read_valid),
      .o_read_cell       (o_read_cell),
      .i_read_grant      (i_read_grant),
      .i_cells_credit    (cells_credit),
      .i_next_read_value (i_next_read_value),
      .o_issue           (issue),
      .o_cur_cell        (cur_cell),
      .i_issue_valid     (i_issue_valid),
      .i_issue_cell      (i_issue_cell),
      .i_load            (load),
      .i_next_req        (next_req),
      .i_next_reach      (next_reach),
      .i_next_position   (next_position),
      .i_start_word      (start_word),
      .i_start_cell      (start_cell),
      .i_start_offset    (start_offset),
      .i_start_pend      (start_pend),
      .i_end_offset      (end_offset),
      .i_last_at_start   (last_at_start),
      .i_last_after_carry(last_after_carry),
      .i_carried         (carried),
      .i_carry_take      (carry_take),
      .i_carry_leave     (carry_leave),
      .i_carry_only      (carry_only),
      .i_zero_load       (zero_cell_load),
      .i_idle_carry_leave(idle_carry_leave),
      .o_active          (w_active),
      .o_seen            (w_seen),
      .o_conn            (w_conn),
      .o_list            (w_list),
      .o_end_offset      (w_end_offset),
      .o_end_leave       (w_end_leave),
      .o_reach           (w_reach),
      .o_position        (w_position),
      .o_word            (w_word),
      .o_complete        (complete),
      .o_finish_word     (finish_word),
      .o_finish_pend     (finish_pend),
      .o_carry_next_valid(carry_next_valid),
      .o_carry_valid     (carry_valid),
      .o_carry_written   (carry_written),
      .o_carry_conn      (carry_conn),
      .o_carry_list      (carry_list),
      .o_carry_cell      (carry_cell),
      .i_rewind_write    (rewind_write),
      .i_answer_conn     (answer_conn),
      .i_answer_list     (answer_list),
      .i_rewound_word    (rewound_word),
      .i_reset_take      (reset_take),
      .i_reset_conn      (reset_conn),
      .i_reset_word      (reset_word),
      .i_flush_claim     (flush_claim),
      .i_flush_step      (flush_step),
      .o_free_valid      (walker_free_push),
      .o_free_cell       (walker_free_cell),
      .o_event_valid     (walker_event),
      .o_event_conn      (walker_event_conn),
      .o_event_cells     (walker_event_cells),
      .i_event_room      (i_event_room)
  );

  // HEAD RAM AND LIST RESETS
  // The head RAM is read every cycle for the waiting request, and in place of it for a flush or
  // a rewind.
  logic [CONN_A_W-1:0] ram_raddr;

  always_comb begin
    ram_raddr = next_req.conn[CONN_A_W-1:0];
    if (flush_head_read) begin
      ram_raddr = flush_conn;
    end else if (rewind_read) begin
      ram_raddr = answer_conn;
    end else if (fifo_pop) begin
      ram_raddr = fifo_req.conn[CONN_A_W-1:0];
    end
  end

  ero_rx_buf_heads #(
      .CONNS      (CONNS),
      .RXBUF_BYTES(RXBUF_BYTES)
  ) u_heads (
      .i_clk                 (i_clk),
      .i_rst_n               (i_rst_n),
      .i_init_valid          (i_init_valid),
      .i_init_index          (i_init_index),
      .i_read_enable         (fifo_pop || next_valid || flush_head_read || rewind_read),
      .i_read_conn           (ram_raddr),
      .i_next_read_value     (i_next_read_value),
      .i_next_conn           (next_req.conn[CONN_A_W-1:0]),
      .o_next_word           (base_word),
      .i_answer_conn         (answer_conn),
      .o_answer_word         (answer_word),
      .i_flush_conn          (flush_conn),
      .o_flush_word          (flush_word),
      .i_complete            (complete),
      .i_complete_conn       (w_conn),
      .i_complete_word       (finish_word),
      .i_complete_pend       (finish_pend),
      .i_complete_list       (w_list),
      .i_zero_load           (zero_cell_load),
      .i_zero_conn           (next_req.conn[CONN_A_W-1:0]),
      .i_zero_word           (zero_word),
      .i_zero_pend           (idle_carry_leave),
      .i_zero_list           (next_req.list),
      .i_rewind_write        (rewind_write),
      .i_rewind_conn         (answer_conn),
      .i_rewind_word         (rewound_word),
      .i_head_reset_valid    (i_head_reset_valid),
      .i_head_reset_conn     (i_head_reset_conn),
      .i_head_reset_data_cell(i_head_reset_data_cell),
      .i_head_reset_ctl_cell (i_head_reset_ctl_cell),
      .o_head_reset_room     (o_head_reset_room),
      .o_reset_valid         (reset_valid),
      .o_reset_take          (reset_take),
      .o_reset_conn          (reset_conn),
      .o_reset_word          (reset_word)
  );

  // ENDS AND REWINDS
  ero_rx_buf_rewind #(
      .CONNS      (CONNS),
      .RXBUF_BYTES(RXBUF_BYTES)
  ) u_rewind (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_init_valid      (i_init_valid),
      .i_end_valid       (complete || zero_cell_load),
      .i_end_list        (complete ? w_list : next_req.list),
      .i_end_reach       (complete ? w_reach : next_reach),
      .i_end_in_cell     (complete ? !w_end_leave : !idle_carry_leave),
      .i_end_conn        (complete ? w_conn : next_req.conn[CONN_A_W-1:0]),
      .i_end_cell        (complete ? cur_cell : idle_cell),
      .i_end_offset      (complete ? w_end_offset : idle_end_offset),
      .i_end_position    (complete ? w_position : next_position),
      .i_reach_valid     (i_reach_valid),
      .i_reach_list      (i_reach_list),
      .i_reach           (i_reach),
      .i_reach_position  (i_reach_position),
      .o_drained_valid   (o_drained_valid),
      .o_drained_conn    (o_drained_conn),
      .o_drained_list    (o_drained_list),
      .o_drained_cell    (o_drained_cell),
      .o_drained_offset  (o_drained_offset),
      .o_drained_position(o_drained_position),
      .i_rewind_valid    (i_rewind_valid),
      .i_rewind_conn     (i_rewind_conn),
      .i_rewind_list     (i_rewind_list),
      .i_rewind_cell     (i_rewind_cell),
      .i_rewind_offset   (i_rewind_offset),
      .i_rewind_done     (i_rewind_done),
      .i_next_conn       (next_req.conn[CONN_A_W-1:0]),
      .i_flush_head_wait (flush_head_wait),
      .o_ends_room       (ends_room),
      .o_ends_idle       (ends_idle),
      .i_complete        (complete),
      .i_reset_valid     (reset_valid),
      .i_flush_head_read (flush_head_read),
      .i_walker_active   (w_active),
      .i_walker_seen     (w_seen),
      .i_walker_conn     (w_conn),
      .i_walker_word     (w_word),
      .i_head_word       (answer_word),
      .o_conn            (answer_conn),
      .o_list            (answer_list),
      .o_read            (rewind_read),
      .o_steal           (rewind_steal),
      .o_write           (rewind_write),
      .o_word            (rewound_word)
  );

  // FENCE FLUSH
  logic flush_free;
  logic [CELL_W-1:0] flush_free_cell;
  logic flush_event;
  logic [CELLS_W-1:0] flush_freed;

  ero_rx_buf_flush #(
      .CONNS      (CONNS),
      .RXBUF_BYTES(RXBUF_BYTES)
  ) u_flush (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_flush_valid    (i_flush_valid),
      .i_flush_conn     (i_flush_conn),
      .i_flush_data_len (i_flush_data_len),
      .i_flush_ctl_len  (i_flush_ctl_len),
      .o_flush_done     (o_flush_done),
      .i_init_valid     (i_init_valid),
      .i_next_valid     (next_valid),
      .i_walker_active  (w_active),
      .i_ends_idle      (ends_idle),
      .o_conn           (flush_conn),
      .o_head_wait      (flush_head_wait),
      .o_head_read      (flush_head_read),
      .i_word           (flush_word),
      .o_claim          (flush_claim),
      .o_hold           (flush_hold),
      .o_step           (flush_step),
      .o_cell           (flush_cell),
      .i_next_read_value(i_next_read_value),
      .o_free_valid     (flush_free),
      .o_free_cell      (flush_free_cell),
      .i_event_busy     (walker_event),
      .i_event_room     (i_event_room),
      .o_event          (flush_event),
      .o_event_cells    (flush_freed)
  );

  assign head_hold = flush_hold || rewind_steal;

  // NEXT POINTERS, FREES AND CREDIT EVENTS
  assign o_next_read_valid = issue || flush_step;
  assign o_next_read_cell = flush_step ? flush_cell : cur_cell;
  assign o_free_push_valid = walker_free_push || flush_free;
  assign o_free_push_cell = flush_free ? flush_free_cell : walker_free_cell;
  assign o_event_valid = walker_event || flush_event;
  assign o_event_conn = flush_event ? flush_conn : walker_event_conn;
  assign o_event_cells = flush_event ? flush_freed : walker_event_cells;
  assign o_event_flush = flush_event;

  // ALIGNMENT
  logic [BEAT_W-1:0] cell_queue_data;
  logic cell_queue_valid;
  logic cell_queue_pop;
  logic cell_queue_ready;
  logic cell_queue_empty;
  logic cell_queue_full;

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

  ero_rx_buf_align u_align (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_meta_valid  (meta_valid),
      .i_meta_offset (meta_offset),
      .i_meta_len    (meta_len),
      .i_meta_carried(meta_carried),
      .i_meta_empty  (meta_empty),
      .i_meta_list   (meta_list),
      .o_meta_pop    (meta_pop),
      .i_cell_valid  (cell_queue_valid),
      .i_cell_data   (cell_queue_data),
      .o_cell_pop    (cell_queue_pop),
      .o_rd_valid    (o_rd_valid),
      .i_rd_ready    (i_rd_ready),
      .o_rd          (o_rd)
  );

  logic unused_queue_status;
  assign unused_queue_status = ^{cell_queue_empty, cell_queue_full};

  // ASSERTIONS
`ifndef SYNTHESIS
  a_cell_queue_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) read_pending_r |-> cell_queue_ready);

  // Flushes
  a_flush_one_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(walker_free_push && flush_free));

  a_flush_walker_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      flush_step |-> !issue && !load && !zero_cell_load);

  a_flush_head_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      flush_head_read |-> !fifo_pop && !load && !zero_cell_load);

  // A claimed cycle belongs to the flush alone.
  a_flush_claim_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      flush_claim |-> !o_read_valid && !load && !zero_cell_load);

  // The head RAM's read data goes to the rewind for one cycle, in which no request is loaded.
  a_rewind_read_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rewind_steal |-> !load && !zero_cell_load);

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
