// Request queues of the drain, with control requests ahead of data and their lengths.
module ero_rx_buf_request
  import ero_pkg::*;
#(
    localparam int REQ_LEN_W = 13,
    localparam int POS_W = CREDIT_W + 1
) (
    input logic i_clk,
    input logic i_rst_n,

    input  logic        i_req_valid,
    input  rxb_rd_req_t i_req,
    output logic        o_req_ready,

    input logic                 i_trim_valid,
    input logic [REQ_LEN_W-1:0] i_trim_len,
    input logic                 i_reach,
    input logic [    POS_W-1:0] i_reach_position,

    // Request to the next request register
    input  logic                        i_next_free,
    output logic                        o_pop,
    output rxb_rd_req_t                 o_pop_req,
    output logic        [REQ_LEN_W-1:0] o_pop_len,      // length of a control request
    output logic                        o_pop_reach,
    output logic        [    POS_W-1:0] o_pop_position
);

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

  assign trim_here = trim_valid || i_trim_valid;

  // POP
  // A waiting control request holds data back until its length arrives, so data never passes it.
  assign ctl_fifo_pop = ctl_fifo_valid && i_next_free && trim_here;
  assign data_fifo_pop = data_fifo_valid && !ctl_fifo_valid && i_next_free;
  assign trim_take = ctl_fifo_pop;
  assign trim_pop = trim_take && trim_valid;
  assign trim_direct = trim_take && !trim_valid;

  assign o_pop = ctl_fifo_pop || data_fifo_pop;
  assign o_pop_req = ctl_fifo_valid ? ctl_fifo_req : data_fifo_req;
  assign o_pop_len = trim_valid ? trim_len : i_trim_len;
  assign o_pop_reach = ctl_fifo_valid && (trim_valid ? trim_reach : i_reach);
  assign o_pop_position = trim_valid ? trim_position : i_reach_position;

  logic unused_queue_status;
  assign unused_queue_status = ^{ctl_fifo_count, ctl_fifo_empty, ctl_fifo_full, data_fifo_count,
                                 data_fifo_empty, data_fifo_full, trim_count, trim_empty,
                                 trim_full};

  // ASSERTIONS
`ifndef SYNTHESIS
  a_trim_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_trim_valid && !trim_direct |-> trim_push_ready);

  // A control request never leaves without its length.
  a_ctl_pop_len :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_pop && o_pop_req.list == LIST_CTL |-> trim_here);
`endif

endmodule
