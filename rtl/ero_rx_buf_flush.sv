// Fence flush of the drain, which frees the cells of both lists of one connection.
module ero_rx_buf_flush
  import ero_pkg::*;
#(
    parameter int CONNS = 1024,
    parameter int RXBUF_BYTES = 262144,
    localparam int CONN_A_W = $clog2(CONNS),
    localparam int CELLS = RXBUF_BYTES / CELL_BYTES,
    localparam int CELL_W = $clog2(CELLS),
    localparam int CELLS_W = 14,
    localparam int POS_W = CREDIT_W + 1,
    localparam int OFF_W = $clog2(CELL_BYTES),
    localparam int WORD_W = 2 * (CELL_W + OFF_W)
) (
    input logic i_clk,
    input logic i_rst_n,

    input  logic                i_flush_valid,
    input  logic [CONN_A_W-1:0] i_flush_conn,
    input  logic [   POS_W-1:0] i_flush_data_len,
    input  logic [   POS_W-1:0] i_flush_ctl_len,
    output logic                o_flush_done,

    // Drain state the flush waits for
    input logic i_init_valid,
    input logic i_next_valid,     // a request waits for its load
    input logic i_walker_active,
    input logic i_ends_idle,      // no end is open or waits for its flag

    // Head RAM read
    output logic [CONN_A_W-1:0] o_conn,
    output logic                o_head_wait,  // the flush still has to read the heads
    output logic                o_head_read,
    input  logic [  WORD_W-1:0] i_word,       // heads of the flushed connection
    output logic                o_claim,      // the walker and request loads hold
    output logic                o_hold,       // the head RAM read data is not the request's

    // Next pointer walk and frees
    output logic              o_step,
    output logic [CELL_W-1:0] o_cell,
    input  logic [CELL_W-1:0] i_next_read_value,
    output logic              o_free_valid,
    output logic [CELL_W-1:0] o_free_cell,

    // Credit event of the freed cells
    input  logic               i_event_busy,  // the walker's event leaves in this cycle
    input  logic               i_event_room,
    output logic               o_event,
    output logic [CELLS_W-1:0] o_event_cells
);

  typedef struct packed {
    logic [CELL_W-1:0] cell_id;  // cell under the read pointer
    logic [OFF_W-1:0]  offset;   // next unread byte in that cell
  } head_t;

  typedef struct packed {
    head_t ctl;
    head_t data;
  } word_t;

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
  logic flush_step;
  logic flush_free_r;
  logic [CELL_W-1:0] flush_free_cell_r;
  logic flush_event;
  logic flush_done_r;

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
      ((flush_state_r == FLUSH_HEAD) ? !i_next_valid : (!i_walker_active && !i_next_valid));
  assign flush_head_read = flush_state_r == FLUSH_HEAD && flush_slot && !i_init_valid &&
      i_ends_idle;
  assign flush_step = flush_state_r == FLUSH_WALK && flush_left_r != '0 && flush_slot;
  assign flush_cell = flush_from_next_r ? i_next_read_value : flush_cell_r;
  // The walker's event leaves one cycle after its decision, so an event sent in a cycle without
  // one of the walker's never meets it, and the room covers both.
  assign flush_event = flush_state_r == FLUSH_EVENT && !i_event_busy && i_event_room;
  assign o_flush_done = flush_done_r;

  assign o_conn = flush_conn_r;
  assign o_head_wait = flush_state_r == FLUSH_HEAD;
  assign o_head_read = flush_head_read;
  assign o_claim = flush_claim_r;
  assign o_hold = flush_claim_r || flush_steal_r;
  assign o_step = flush_step;
  assign o_cell = flush_cell;
  assign o_free_valid = flush_free_r;
  assign o_free_cell = flush_free_cell_r;
  assign o_event = flush_event;
  assign o_event_cells = flush_freed_r;

  // Heads as the walker would start from them
  word_t flush_word;
  logic [POS_W:0] flush_data_end;
  logic [POS_W:0] flush_ctl_end;

  assign flush_word = i_word;

  always_comb begin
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
  a_flush_one_at_a_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_flush_valid |-> flush_state_r == FLUSH_IDLE);

  // The lists of one connection hold at most every free cell besides their own tail cells.
  a_flush_within_buffer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      flush_state_r == FLUSH_START |->
      32'(flush_data_end >> OFF_W) + 32'(flush_ctl_end >> OFF_W) <= CELLS - 2 * CONNS);
`endif

endmodule
