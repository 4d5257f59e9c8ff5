// Head RAM of the drain, with its write register, forwarding and list resets.
module ero_rx_buf_heads
  import ero_pkg::*;
#(
    parameter int CONNS = 1024,
    parameter int RXBUF_BYTES = 262144,
    localparam int CONN_A_W = $clog2(CONNS),
    localparam int CELLS = RXBUF_BYTES / CELL_BYTES,
    localparam int CELL_W = $clog2(CELLS),
    localparam int OFF_W = $clog2(CELL_BYTES),
    localparam int WORD_W = 2 * (CELL_W + OFF_W)
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic                i_init_valid,
    input logic [CONN_A_W-1:0] i_init_index,

    input logic                i_read_enable,
    input logic [CONN_A_W-1:0] i_read_conn,
    input logic [  CELL_W-1:0] i_next_read_value,

    // Heads with the newest write forwarded
    input  logic [CONN_A_W-1:0] i_next_conn,
    output logic [  WORD_W-1:0] o_next_word,
    input  logic [CONN_A_W-1:0] i_answer_conn,
    output logic [  WORD_W-1:0] o_answer_word,
    input  logic [CONN_A_W-1:0] i_flush_conn,
    output logic [  WORD_W-1:0] o_flush_word,

    // Head writes, at most one a cycle
    input logic                 i_complete,
    input logic  [CONN_A_W-1:0] i_complete_conn,
    input logic  [  WORD_W-1:0] i_complete_word,
    input logic                 i_complete_pend,
    input list_e                i_complete_list,
    input logic                 i_zero_load,
    input logic  [CONN_A_W-1:0] i_zero_conn,
    input logic  [  WORD_W-1:0] i_zero_word,
    input logic                 i_zero_pend,
    input list_e                i_zero_list,
    input logic                 i_rewind_write,
    input logic  [CONN_A_W-1:0] i_rewind_conn,
    input logic  [  WORD_W-1:0] i_rewind_word,

    // List resets
    input  logic                i_head_reset_valid,
    input  logic [CONN_A_W-1:0] i_head_reset_conn,
    input  logic [  CELL_W-1:0] i_head_reset_data_cell,
    input  logic [  CELL_W-1:0] i_head_reset_ctl_cell,
    output logic                o_head_reset_room,
    output logic                o_reset_valid,
    output logic                o_reset_take,
    output logic [CONN_A_W-1:0] o_reset_conn,
    output logic [  WORD_W-1:0] o_reset_word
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

  // HEAD RAM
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
  word_t ram_rdata;

  ero_ram_1r1w #(
      .DEPTH(CONNS),
      .WIDTH($bits(word_t))
  ) u_head_ram (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_re   (i_read_enable),
      .i_raddr(i_read_conn),
      .o_rdata(ram_rdata),
      .i_we   (ram_we),
      .i_waddr(ram_waddr),
      .i_wdata(ram_wdata)
  );

  // The RAM's read data is at most one write behind, and the write register and the last write
  // are forwarded over it.
  always_comb begin
    hw_word = hw_word_r;
    if (hw_pend_r) begin
      hw_word = with_head(hw_word_r, hw_pend_list_r, '{cell_id: i_next_read_value, offset: '0});
    end
  end

  always_comb begin
    if (hw_valid_r && hw_conn_r == i_next_conn) begin
      o_next_word = hw_word;
    end else if (lw_valid_r && lw_conn_r == i_next_conn) begin
      o_next_word = lw_word_r;
    end else begin
      o_next_word = ram_rdata;
    end
  end

  always_comb begin
    if (hw_valid_r && hw_conn_r == i_answer_conn) begin
      o_answer_word = hw_word;
    end else if (lw_valid_r && lw_conn_r == i_answer_conn) begin
      o_answer_word = lw_word_r;
    end else begin
      o_answer_word = ram_rdata;
    end
  end

  always_comb begin
    if (hw_valid_r && hw_conn_r == i_flush_conn) begin
      o_flush_word = hw_word;
    end else if (lw_valid_r && lw_conn_r == i_flush_conn) begin
      o_flush_word = lw_word_r;
    end else begin
      o_flush_word = ram_rdata;
    end
  end

  // LIST RESETS
  // A reset writes the head of a newly enabled connection. No request is loaded while one waits,
  // so it takes the head write slot at the latest one cycle after the current request completes.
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
      .o_valid(o_reset_valid),
      .i_ready(o_reset_take),
      .o_data ({o_reset_conn, reset_data_cell, reset_ctl_cell}),
      .o_count(reset_count),
      .o_empty(reset_empty),
      .o_full (reset_full)
  );

  assign o_head_reset_room = reset_push_ready;
  assign o_reset_take = o_reset_valid && !i_complete && !i_init_valid;
  assign reset_word = '{
          ctl: '{cell_id: reset_ctl_cell, offset: '0},
          data: '{cell_id: reset_data_cell, offset: '0}
      };
  assign o_reset_word = reset_word;

  // HEAD RAM WRITES
  // A finished request writes its head one cycle later, when a next pointer it needs has
  // arrived.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hw_valid_r <= 1'b0;
      hw_pend_r  <= 1'b0;
      lw_valid_r <= 1'b0;
    end else begin
      hw_valid_r <= i_complete || i_zero_load || o_reset_take || i_rewind_write;
      if (o_reset_take) begin
        hw_conn_r <= o_reset_conn;
        hw_word_r <= reset_word;
        hw_pend_r <= 1'b0;
      end else if (i_rewind_write) begin
        hw_conn_r <= i_rewind_conn;
        hw_word_r <= i_rewind_word;
        hw_pend_r <= 1'b0;
      end else if (i_complete) begin
        hw_conn_r <= i_complete_conn;
        hw_word_r <= i_complete_word;
        hw_pend_r <= i_complete_pend;
        hw_pend_list_r <= i_complete_list;
      end else if (i_zero_load) begin
        hw_conn_r <= i_zero_conn;
        hw_word_r <= i_zero_word;
        hw_pend_r <= i_zero_pend;
        hw_pend_list_r <= i_zero_list;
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

  logic unused_reset_status;
  assign unused_reset_status = ^{reset_count, reset_empty, reset_full};

  // ASSERTIONS
`ifndef SYNTHESIS
  a_one_head_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {i_complete, i_zero_load, o_reset_take, i_rewind_write}
  ));

  // The init sweep takes the write port without a grant, so no head write may wait or start.
  a_init_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_init_valid |-> !hw_valid_r && !i_complete && !i_zero_load && !o_reset_take &&
      !i_rewind_write);
`endif

endmodule
