// Credit and slack tables of the transmit scheduler, each a running sum per connection.
module ero_tx_sched_sums
  import ero_pkg::*;
#(
    parameter int CONNS = 1024,
    parameter int JOBS = 64,
    parameter int COUNT_W = 32,
    localparam int CONN_W = $clog2(CONNS)
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_phase,  // 0: the decision reads, 1: credits and dones read

    input logic              i_sweep,
    input logic [CONN_W-1:0] i_sweep_conn,
    input logic [ CONNS-1:0] i_open,        // enabled and not fenced

    input  logic    i_credit_valid,
    output logic    o_credit_ready,
    input  credit_t i_credit,

    input  logic              i_done_valid,
    output logic              o_done_ready,
    input  logic [CONN_W-1:0] i_done_conn,
    input  logic [      15:0] i_done_slack,  // bytes reserved and not sent
    output logic              o_done_taken,  // a done left the queue

    // A disable zeroes both sums of the connection.
    input logic              i_clear,
    input logic [CONN_W-1:0] i_clear_conn,

    // Snapshot for the decision, read in phase 0 and shown in phase 1
    input  logic               i_read,
    input  logic [ CONN_W-1:0] i_read_conn,
    output logic [COUNT_W-1:0] o_credit_sum,
    output logic [COUNT_W-1:0] o_slack_sum,

    // Writes that add window, in phase 0
    output logic              o_credit_wake,
    output logic [CONN_W-1:0] o_credit_wake_conn,
    output logic              o_slack_wake,
    output logic [CONN_W-1:0] o_slack_wake_conn
);

  typedef struct packed {
    logic [CONN_W-1:0] conn;
    logic [15:0]       slack;
  } done_t;

  typedef struct packed {
    logic [CONN_W-1:0]  conn;
    logic [COUNT_W-1:0] sum;
  } write_t;

  // Each sum has one writer, its own update path, so no update is ever lost. The decision reads
  // in phase 0 and the update paths read in phase 1 and write in phase 0. A sum only grows
  // between clears, so a snapshot that misses a write is smaller than the truth, never larger.

  // QUEUES
  logic credit_out_valid;
  logic credit_pop;
  credit_t credit_head;
  logic done_out_valid;
  logic done_pop;
  done_t done_in;
  done_t done_head;

  assign done_in.conn  = i_done_conn;
  assign done_in.slack = i_done_slack;

  ero_fifo #(
      .WIDTH($bits(credit_t)),
      .DEPTH(2)
  ) u_credit_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_credit_valid),
      .o_ready(o_credit_ready),
      .i_data (i_credit),
      .o_valid(credit_out_valid),
      .i_ready(credit_pop),
      .o_data (credit_head),
      .o_count(),
      .o_empty(),
      .o_full ()
  );

  ero_fifo #(
      .WIDTH($bits(done_t)),
      .DEPTH(JOBS)
  ) u_done_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_done_valid),
      .o_ready(o_done_ready),
      .i_data (done_in),
      .o_valid(done_out_valid),
      .i_ready(done_pop),
      .o_data (done_head),
      .o_count(),
      .o_empty(),
      .o_full ()
  );

  assign credit_pop   = i_phase && credit_out_valid && !i_sweep;
  assign done_pop     = i_phase && done_out_valid && !i_sweep;
  assign o_done_taken = done_pop;

  // UPDATE PATHS
  // Phase 1 reads the sum, phase 0 adds and writes it back.
  logic credit_busy_r;
  logic [CONN_W-1:0] credit_conn_r;
  logic [CREDIT_W-1:0] credit_bytes_r;
  logic slack_busy_r;
  logic [CONN_W-1:0] slack_conn_r;
  logic [15:0] slack_bytes_r;
  logic credit_apply;
  logic slack_apply;
  logic [COUNT_W-1:0] credit_rdata;
  logic [COUNT_W-1:0] slack_rdata;
  logic [COUNT_W-1:0] credit_base;
  logic [COUNT_W-1:0] slack_base;
  logic [CONNS-1:0] credit_stale_r;  // the credit sum reads as zero
  logic [CONNS-1:0] slack_stale_r;
  write_t credit_write;
  write_t slack_write;
  logic credit_we;
  logic slack_we;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      credit_busy_r <= 1'b0;
      slack_busy_r  <= 1'b0;
    end else begin
      credit_busy_r <= credit_pop;
      slack_busy_r  <= done_pop;
    end
  end

  always_ff @(posedge i_clk) begin
    if (credit_pop) begin
      credit_conn_r  <= credit_head.conn[CONN_W-1:0];
      credit_bytes_r <= credit_head.bytes;
    end
    if (done_pop) begin
      slack_conn_r  <= done_head.conn;
      slack_bytes_r <= done_head.slack;
    end
  end

  // Credits of a connection that is disabled or fenced are dropped, and so are its dones, which
  // belong to a window that was dropped.
  assign credit_apply = credit_busy_r && i_open[credit_conn_r];
  assign slack_apply  = slack_busy_r && i_open[slack_conn_r];

  assign credit_base  = credit_stale_r[credit_conn_r] ? '0 : credit_rdata;
  assign slack_base   = slack_stale_r[slack_conn_r] ? '0 : slack_rdata;

  always_comb begin
    credit_we = i_sweep || credit_apply;
    credit_write.conn = i_sweep ? i_sweep_conn : credit_conn_r;
    credit_write.sum = i_sweep ? '0 : credit_base + COUNT_W'(credit_bytes_r);
    slack_we = i_sweep || slack_apply;
    slack_write.conn = i_sweep ? i_sweep_conn : slack_conn_r;
    slack_write.sum = i_sweep ? '0 : slack_base + COUNT_W'(slack_bytes_r);
  end

  assign o_credit_wake = credit_apply && credit_bytes_r != '0;
  assign o_credit_wake_conn = credit_conn_r;
  assign o_slack_wake = slack_apply && slack_bytes_r != '0;
  assign o_slack_wake_conn = slack_conn_r;

  // A clear and a write of one connection in the same cycle leave the sum stale: the write
  // belonged to the window that the clear drops.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      credit_stale_r <= '0;
      slack_stale_r  <= '0;
    end else begin
      if (credit_we && !i_sweep) begin
        credit_stale_r[credit_write.conn] <= 1'b0;
      end
      if (slack_we && !i_sweep) begin
        slack_stale_r[slack_write.conn] <= 1'b0;
      end
      if (i_clear) begin
        credit_stale_r[i_clear_conn] <= 1'b1;
        slack_stale_r[i_clear_conn]  <= 1'b1;
      end
    end
  end

  // TABLES
  logic table_read;
  logic [CONN_W-1:0] credit_raddr;
  logic [CONN_W-1:0] slack_raddr;

  assign table_read   = i_phase ? 1'b1 : i_read;
  assign credit_raddr = i_phase ? credit_head.conn[CONN_W-1:0] : i_read_conn;
  assign slack_raddr  = i_phase ? done_head.conn : i_read_conn;

  ero_ram_1r1w #(
      .DEPTH(CONNS),
      .WIDTH(COUNT_W)
  ) u_credit_table (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_re   (table_read && (!i_phase || credit_pop)),
      .i_raddr(credit_raddr),
      .o_rdata(credit_rdata),
      .i_we   (credit_we),
      .i_waddr(credit_write.conn),
      .i_wdata(credit_write.sum)
  );

  ero_ram_1r1w #(
      .DEPTH(CONNS),
      .WIDTH(COUNT_W)
  ) u_slack_table (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_re   (table_read && (!i_phase || done_pop)),
      .i_raddr(slack_raddr),
      .o_rdata(slack_rdata),
      .i_we   (slack_we),
      .i_waddr(slack_write.conn),
      .i_wdata(slack_write.sum)
  );

  // SNAPSHOT
  // A phase-0 write to the connection read in that cycle is not in the RAM's answer, so it is
  // taken from the write register instead.
  logic [CONN_W-1:0] read_conn_r;
  logic credit_fwd_r;
  logic slack_fwd_r;
  logic [COUNT_W-1:0] credit_fwd_sum_r;
  logic [COUNT_W-1:0] slack_fwd_sum_r;

  always_ff @(posedge i_clk) begin
    if (!i_phase) begin
      read_conn_r <= i_read_conn;
      credit_fwd_r <= credit_we && credit_write.conn == i_read_conn;
      slack_fwd_r <= slack_we && slack_write.conn == i_read_conn;
      credit_fwd_sum_r <= credit_write.sum;
      slack_fwd_sum_r <= slack_write.sum;
    end
  end

  assign o_credit_sum = credit_stale_r[read_conn_r] ? '0 :
      credit_fwd_r ? credit_fwd_sum_r : credit_rdata;
  assign o_slack_sum = slack_stale_r[read_conn_r] ? '0 :
      slack_fwd_r ? slack_fwd_sum_r : slack_rdata;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_credit_conn_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_credit_valid |-> int'(i_credit.conn) < CONNS);

  a_done_conn_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_done_valid |-> int'(i_done_conn) < CONNS);

  // The in-flight cap of the scheduler keeps the done queue from filling.
  a_done_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_done_valid |-> o_done_ready);

  a_updates_in_phase_0 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (credit_busy_r || slack_busy_r) |-> !i_phase);

  a_no_read_in_sweep :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_sweep |-> !i_read);
`endif

endmodule
