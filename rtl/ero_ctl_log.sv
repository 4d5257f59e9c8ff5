// Log of errors reported by the units, read by firmware.
module ero_ctl_log
  import ero_pkg::*;
#(
    parameter int SOURCES = 3,
    parameter int DEPTH   = 64
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic [SOURCES-1:0] i_err_valid,
    input err_t               i_err      [SOURCES],

    output logic        o_head_valid,
    output err_t        o_head,
    output logic [ 7:0] o_count,
    output logic [15:0] o_overflow,
    input  logic        i_pop,
    input  logic        i_clear_overflow
);

  localparam int ERR_W = $bits(err_t);
  localparam int SOURCE_DEPTH = 4;
  localparam int SOURCE_W = (SOURCES > 1) ? $clog2(SOURCES) : 1;

  // SOURCE QUEUES
  // Each unit reports at most one error a cycle. A short queue per source absorbs bursts while the
  // merge takes one entry a cycle. A report that finds its queue full is dropped and counted, so a
  // storm of errors never stalls a unit. The merge never waits for the log either: a report that
  // reaches it while the log is full is dropped and counted, so nothing is held back to enter the
  // log after firmware has made room.
  logic [SOURCES-1:0] source_ready;
  logic [SOURCES-1:0] source_valid;
  logic [SOURCES-1:0] source_take;
  logic [SOURCES-1:0] source_drop;
  logic [  ERR_W-1:0] source_head  [SOURCES];

  for (genvar source = 0; source < SOURCES; source++) begin : g_source
    ero_fifo #(
        .WIDTH(ERR_W),
        .DEPTH(SOURCE_DEPTH)
    ) u_queue (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_valid(i_err_valid[source]),
        .o_ready(source_ready[source]),
        .i_data (i_err[source]),
        .o_valid(source_valid[source]),
        .i_ready(source_take[source]),
        .o_data (source_head[source]),
        .o_count(),
        .o_empty(),
        .o_full ()
    );
    assign source_drop[source] = i_err_valid[source] && !source_ready[source];
  end

  // MERGE
  logic [SOURCE_W-1:0] turn_r;
  logic log_ready;
  logic merge_valid;
  logic [ERR_W-1:0] merge_data;
  logic [SOURCE_W-1:0] merge_source;

  always_comb begin
    merge_valid  = 1'b0;
    merge_source = turn_r;
    for (int step = SOURCES - 1; step >= 0; step--) begin
      int candidate;
      candidate = int'(turn_r) + step;
      if (candidate >= SOURCES) begin
        candidate -= SOURCES;
      end
      if (source_valid[candidate]) begin
        merge_valid  = 1'b1;
        merge_source = SOURCE_W'(candidate);
      end
    end
    merge_data = source_head[merge_source];
    source_take = '0;
    source_take[merge_source] = merge_valid;
  end

  // LOG
  logic log_valid;
  logic [ERR_W-1:0] log_head;
  logic [$clog2(DEPTH+1)-1:0] log_count;
  logic [15:0] overflow_r;
  logic merge_drop;
  logic [16:0] overflow_sum;

  assign merge_drop = merge_valid && !log_ready;

  always_comb begin
    overflow_sum = {1'b0, overflow_r} + 17'(merge_drop);
    for (int source = 0; source < SOURCES; source++) begin
      overflow_sum += 17'(source_drop[source]);
    end
  end

  ero_fifo #(
      .WIDTH(ERR_W),
      .DEPTH(DEPTH)
  ) u_log (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(merge_valid),
      .o_ready(log_ready),
      .i_data (merge_data),
      .o_valid(log_valid),
      .i_ready(i_pop),
      .o_data (log_head),
      .o_count(log_count),
      .o_empty(),
      .o_full ()
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      turn_r <= '0;
      overflow_r <= '0;
    end else begin
      if (merge_valid) begin
        turn_r <= (merge_source == SOURCE_W'(SOURCES - 1)) ? '0 : merge_source + 1'b1;
      end
      if (i_clear_overflow) begin
        overflow_r <= '0;
      end else if (overflow_sum[16]) begin
        overflow_r <= '1;
      end else begin
        overflow_r <= overflow_sum[15:0];
      end
    end
  end

  assign o_head_valid = log_valid;
  assign o_head = err_t'(log_head);
  assign o_count = 8'(log_count);
  assign o_overflow = overflow_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_one_take :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(source_take));

  a_merge_never_waits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) merge_valid |-> source_take != '0);

  a_overflow_saturates :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_clear_overflow && $past(
      !i_clear_overflow
  ) |-> overflow_r >= $past(
      overflow_r
  ));
`endif

endmodule
