// Active list of the transmit scheduler, a queue of connections linked through a RAM.
module ero_tx_sched_list #(
    parameter  int CONNS   = 1024,
    localparam int CONN_W  = $clog2(CONNS),
    localparam int COUNT_W = $clog2(CONNS + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic              i_pop,       // remove the head
    input logic              i_push,      // append i_push_conn at the tail
    input logic [CONN_W-1:0] i_push_conn,

    output logic [ CONN_W-1:0] o_head,
    output logic [ CONN_W-1:0] o_second,  // the entry after the head, while o_count is 2 or more
    output logic [COUNT_W-1:0] o_count
);

  localparam logic [COUNT_W-1:0] ONE = COUNT_W'(1);
  localparam logic [COUNT_W-1:0] TWO = COUNT_W'(2);

  logic [CONN_W-1:0] head_r;
  logic [CONN_W-1:0] second_r;
  logic [CONN_W-1:0] tail_r;
  logic [COUNT_W-1:0] count_r;
  logic second_load_r;  // the second entry arrives from the link RAM this cycle
  logic [CONN_W-1:0] link_rdata;
  logic link_read;
  logic link_write;

  // The second entry is kept in a register, so a pop never waits for the link RAM. After a pop
  // the new second entry is read from the RAM and shows one cycle later.
  assign o_head = head_r;
  assign o_second = second_load_r ? link_rdata : second_r;
  assign o_count = count_r;

  assign link_read = i_pop && count_r > TWO;
  assign link_write = i_push && count_r != '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
      second_load_r <= 1'b0;
    end else begin
      second_load_r <= link_read;
      if (i_push && !i_pop) begin
        count_r <= count_r + 1'b1;
      end else if (i_pop && !i_push) begin
        count_r <= count_r - 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (second_load_r) begin
      second_r <= link_rdata;
    end

    if (i_pop) begin
      head_r <= o_second;
    end

    if (i_push) begin
      tail_r <= i_push_conn;
      if (count_r == '0 || (i_pop && count_r == ONE)) begin
        head_r <= i_push_conn;
      end else if ((count_r == ONE && !i_pop) || (count_r == TWO && i_pop)) begin
        second_r <= i_push_conn;
      end
    end
  end

  // LINK RAM
  ero_ram_1r1w #(
      .DEPTH(CONNS),
      .WIDTH(CONN_W)
  ) u_links (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_re   (link_read),
      .i_raddr(o_second),
      .o_rdata(link_rdata),
      .i_we   (link_write),
      .i_waddr(tail_r),
      .i_wdata(i_push_conn)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  a_pop_needs_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> count_r != '0);

  a_push_needs_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_push && !i_pop |-> int'(count_r) < CONNS);

  a_push_conn_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push |-> int'(i_push_conn) < CONNS);
`endif

endmodule
