// Read-ahead of the requests of the planner's connection, with the links between ready requests.
module ero_tx_build_queue
  import ero_pkg::*;
#(
    parameter int POOL = 512,
    localparam int COUNT_W = TXB_ENTRY_W + 1
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic i_flush,  // the planner takes another job or event
    input logic i_start,  // a job starts: read from its head
    input logic [TXB_ENTRY_W-1:0] i_head,
    input logic [COUNT_W-1:0] i_count,
    input tx_mode_t i_mode,  // modes of the job, valid from the cycle after start

    input  logic                          i_pop,
    output tx_request_t                   o_head,
    output logic                          o_ready,
    output logic        [TXB_ENTRY_W-1:0] o_unread, // first request of the job not yet retired

    // Request descriptors
    output logic                       o_desc_re,
    output logic     [TXB_ENTRY_W-1:0] o_desc_entry,
    input  tx_desc_t                   i_desc,

    // Links written by ready events
    input logic                   i_link_we,
    input logic [TXB_ENTRY_W-1:0] i_link_waddr,
    input logic [TXB_ENTRY_W-1:0] i_link_wdata
);

  // The requests of the job's connection are read ahead into a short queue, one a cycle: the
  // descriptor and link of the head first, then those of each link read. A read address is a
  // register or the link RAM's output, so the planner's decisions never reach a RAM address.
  localparam int QUEUE_DEPTH = 4;
  localparam int QUEUE_W = $clog2(QUEUE_DEPTH);

  // LINKS BETWEEN READY REQUESTS
  logic link_re;
  logic [TXB_ENTRY_W-1:0] link_raddr;
  logic [TXB_ENTRY_W-1:0] link_rdata;

  ero_ram_1r1w #(
      .DEPTH(POOL),
      .WIDTH(TXB_ENTRY_W)
  ) u_link (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_re   (link_re),
      .i_raddr(link_raddr),
      .o_rdata(link_rdata),
      .i_we   (i_link_we),
      .i_waddr(i_link_waddr),
      .i_wdata(i_link_wdata)
  );

  // READ CHAIN
  tx_request_t queue_r[QUEUE_DEPTH];
  logic [QUEUE_W-1:0] queue_read_r;
  logic [QUEUE_W-1:0] queue_write_r;
  logic [QUEUE_W:0] queue_count_r;
  logic chain_active_r;
  logic chain_first_r;  // the next read is of the head, from chain_addr_r
  logic [TXB_ENTRY_W-1:0] chain_addr_r;
  logic [COUNT_W-1:0] chain_left_r;  // requests not yet read
  logic chain_read_r;  // a read was issued last cycle
  logic [TXB_ENTRY_W-1:0] chain_entry_r;
  logic chain_issue;
  logic [TXB_ENTRY_W-1:0] chain_address;
  logic queue_push;
  tx_request_t queue_in;

  assign chain_address = chain_first_r ? chain_addr_r : link_rdata;
  assign chain_issue = chain_active_r && chain_left_r != '0 &&
      int'(queue_count_r) + int'(chain_read_r) < QUEUE_DEPTH && !i_flush;
  assign queue_push = chain_read_r && !i_flush;

  always_comb begin
    queue_in.entry = chain_entry_r;
    queue_in.desc = i_desc;
    queue_in.layout =
        tx_layout_of(i_desc.op, i_desc.flags, i_desc.raw_len, i_desc.data_len, i_mode, '0);
  end

  assign o_head  = queue_r[queue_read_r];
  assign o_ready = queue_count_r != '0;

  always_comb begin
    if (queue_count_r != '0) begin
      o_unread = o_head.entry;
    end else if (chain_read_r) begin
      o_unread = chain_entry_r;
    end else if (chain_first_r) begin
      o_unread = chain_addr_r;
    end else begin
      o_unread = link_rdata;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      queue_read_r   <= '0;
      queue_write_r  <= '0;
      queue_count_r  <= '0;
      chain_active_r <= 1'b0;
      chain_first_r  <= 1'b0;
      chain_read_r   <= 1'b0;
    end else if (i_flush) begin
      queue_read_r   <= '0;
      queue_write_r  <= '0;
      queue_count_r  <= '0;
      chain_active_r <= i_start;
      chain_first_r  <= 1'b1;
      chain_read_r   <= 1'b0;
    end else begin
      if (queue_push) begin
        queue_write_r <= queue_write_r + 1'b1;
      end
      if (i_pop) begin
        queue_read_r <= queue_read_r + 1'b1;
      end
      queue_count_r <= queue_count_r + (QUEUE_W + 1)'(queue_push) - (QUEUE_W + 1)'(i_pop);
      if (chain_issue) begin
        chain_first_r <= 1'b0;
      end
      chain_read_r <= chain_issue;
    end
  end

  always_ff @(posedge i_clk) begin
    if (queue_push) begin
      queue_r[queue_write_r] <= queue_in;
    end
    if (i_flush) begin
      chain_addr_r <= i_head;
      chain_left_r <= i_count;
    end else if (chain_issue) begin
      chain_left_r <= chain_left_r - 1'b1;
    end
    if (chain_issue) begin
      chain_entry_r <= chain_address;
    end
  end

  assign o_desc_re = chain_issue;
  assign o_desc_entry = chain_address;
  assign link_re = chain_issue;
  assign link_raddr = chain_address;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_queue_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(queue_count_r) <= QUEUE_DEPTH);

  a_pop_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> o_ready && !i_flush);

  a_no_link_clash :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_link_we && link_re |-> i_link_waddr != link_raddr);
`endif

endmodule
