// Deep first-word-fall-through FIFO on a one-read one-write RAM.
module ero_fifo_ram #(
    parameter int WIDTH = 64,
    parameter int DEPTH = 1024,
    localparam int COUNT_WIDTH = $clog2(DEPTH + 1)
) (
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic                   i_valid,
    output logic                   o_ready,
    input  logic [      WIDTH-1:0] i_data,
    output logic                   o_valid,
    input  logic                   i_ready,
    output logic [      WIDTH-1:0] o_data,
    output logic [COUNT_WIDTH-1:0] o_count,
    output logic                   o_empty,
    output logic                   o_full
);

  // Every word passes through the RAM, so a word pushed into an empty FIFO is valid two cycles
  // later and o_valid can lag o_empty. Three prefetch slots cover the read latency without a path
  // from i_ready to the RAM read.
  localparam int PREFETCH_DEPTH = 3;
  localparam int PREFETCH_COUNT_WIDTH = $clog2(PREFETCH_DEPTH + 1);
  localparam int ADDR_WIDTH = $clog2(DEPTH);
  localparam logic [ADDR_WIDTH-1:0] LAST_ADDR = ADDR_WIDTH'(DEPTH - 1);
  localparam logic [COUNT_WIDTH-1:0] FULL_COUNT = COUNT_WIDTH'(DEPTH);
  localparam logic [PREFETCH_COUNT_WIDTH:0] PREFETCH_LIMIT = (PREFETCH_COUNT_WIDTH + 1)'(PREFETCH_DEPTH);

  logic push;
  logic pop;
  logic ready_r;
  logic [COUNT_WIDTH-1:0] count_r;
  logic [COUNT_WIDTH-1:0] count_nxt;
  logic [COUNT_WIDTH-1:0] ram_count_r;
  logic [COUNT_WIDTH-1:0] ram_count_nxt;
  logic [ADDR_WIDTH-1:0] write_addr_r;
  logic [ADDR_WIDTH-1:0] read_addr_r;
  logic read_issue;
  logic ram_read_enable;
  logic ram_write_enable;
  logic read_pending_r;
  logic [WIDTH-1:0] ram_rdata;
  logic prefetch_ready;
  logic prefetch_valid;
  logic [PREFETCH_COUNT_WIDTH-1:0] prefetch_count;
  logic prefetch_empty;
  logic prefetch_full;

  // HANDSHAKES
  // Ready is low during reset and in the first cycle after it.
  assign push = i_valid && ready_r;
  assign pop = i_ready && prefetch_valid;

  // Read ahead while the RAM holds words and the prefetch slots have room for one more.
  assign read_issue = ram_count_r != '0 && {1'b0, prefetch_count} + read_pending_r < PREFETCH_LIMIT;

  // The RAM is left alone while in reset, when the counters may still hold any value.
  assign ram_read_enable = read_issue && i_rst_n;
  assign ram_write_enable = push && i_rst_n;

  // COUNTS
  always_comb begin
    count_nxt = count_r;
    if (push && !pop) begin
      count_nxt = count_r + 1'b1;
    end else if (pop && !push) begin
      count_nxt = count_r - 1'b1;
    end

    ram_count_nxt = ram_count_r;
    if (push && !read_issue) begin
      ram_count_nxt = ram_count_r + 1'b1;
    end else if (read_issue && !push) begin
      ram_count_nxt = ram_count_r - 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
      ram_count_r <= '0;
      ready_r <= 1'b0;
      read_pending_r <= 1'b0;
      write_addr_r <= '0;
      read_addr_r <= '0;
    end else begin
      count_r <= count_nxt;
      ram_count_r <= ram_count_nxt;
      ready_r <= count_nxt != FULL_COUNT;
      read_pending_r <= read_issue;
      if (push) begin
        write_addr_r <= (write_addr_r == LAST_ADDR) ? '0 : write_addr_r + 1'b1;
      end
      if (read_issue) begin
        read_addr_r <= (read_addr_r == LAST_ADDR) ? '0 : read_addr_r + 1'b1;
      end
    end
  end

  // RAM
  ero_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_re   (ram_read_enable),
      .i_raddr(read_addr_r),
      .o_rdata(ram_rdata),
      .i_we   (ram_write_enable),
      .i_waddr(write_addr_r),
      .i_wdata(i_data)
  );

  // PREFETCH
  ero_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(PREFETCH_DEPTH)
  ) u_prefetch (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(read_pending_r),
      .o_ready(prefetch_ready),
      .i_data (ram_rdata),
      .o_valid(prefetch_valid),
      .i_ready(i_ready),
      .o_data (o_data),
      .o_count(prefetch_count),
      .o_empty(prefetch_empty),
      .o_full (prefetch_full)
  );

  // OUTPUTS
  assign o_ready = ready_r;
  assign o_valid = prefetch_valid;
  assign o_count = count_r;
  assign o_empty = count_r == '0;
  assign o_full  = count_r == FULL_COUNT;

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    assert (DEPTH >= 2 && WIDTH >= 1)
    else $fatal(1, "ero_fifo_ram: DEPTH %0d WIDTH %0d not supported", DEPTH, WIDTH);
  end

  a_prefetch_has_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) read_pending_r |-> prefetch_ready);

  a_prefetch_never_full_on_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) read_issue |-> !prefetch_full);

  a_no_push_when_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push |-> count_r != FULL_COUNT);

  a_no_pop_when_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pop |-> count_r != '0);

  a_count_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(count_r) <= DEPTH);

  a_empty_drains_prefetch :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_empty |-> prefetch_empty);

  a_counts_add_up :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      int'(count_r) == int'(ram_count_r) + int'(read_pending_r) + int'(prefetch_count));
`endif

endmodule
