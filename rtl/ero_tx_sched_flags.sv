// Connection flags of the transmit scheduler and the checks that queue a connection.
module ero_tx_sched_flags
  import ero_pkg::*;
#(
    parameter  int CONNS   = 1024,
    parameter  int SOURCES = 4,
    localparam int CONN_W  = $clog2(CONNS)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Registered events
    input logic              i_cfg_valid,
    input logic [CONN_W-1:0] i_cfg_conn,
    input logic              i_cfg_enable,
    input logic              i_work_valid,
    input logic [CONN_W-1:0] i_work_conn,
    input logic              i_idle_valid,
    input logic [CONN_W-1:0] i_idle_conn,
    input logic              i_block_valid,
    input logic [CONN_W-1:0] i_block_conn,
    input logic              i_block,
    input logic              i_wake_valid,   // window was added
    input logic [CONN_W-1:0] i_wake_conn,
    input logic              i_mark_valid,
    input logic [CONN_W-1:0] i_mark_conn,
    input logic [ CONNS-1:0] i_fenced,

    // Decision at the head of the list
    input logic [CONN_W-1:0] i_decide_conn,
    input logic              i_went_dry,        // it leaves the list with no window
    input logic              i_left,            // it leaves the list
    input logic              i_deficit_written,

    // A window drop of a fenced connection
    input logic              i_clear,
    input logic [CONN_W-1:0] i_clear_conn,

    input  logic [CONN_W-1:0] i_read_conn,
    output logic              o_read_stale,   // the deficit entry of i_read_conn reads as fresh
    output logic              o_clear_queued,

    output logic               o_disable,            // a disable of an enabled connection
    output logic               o_enable,             // an enable of a disabled connection
    output logic [SOURCES-1:0] o_join_push,
    output logic [ CONN_W-1:0] o_join_conn[SOURCES],

    // The decided connection's flags as they stand after this cycle's events
    output logic o_decide_open,    // enabled and not fenced
    output logic o_decide_work,
    output logic o_decide_blocked,

    output logic [CONNS-1:0] o_enabled,
    output logic [CONNS-1:0] o_queued
);

  logic [CONNS-1:0] enabled_r;
  logic [CONNS-1:0] work_r;
  logic [CONNS-1:0] blocked_r;
  logic [CONNS-1:0] dry_r;  // left the list with no window, and nothing has added window since
  logic [CONNS-1:0] queued_r;  // in the entry queue or the active list
  logic [CONNS-1:0] deficit_stale_r;  // the deficit entry reads as fresh and empty
  logic work_take;
  logic [SOURCES-1:0] source_valid;
  logic [CONN_W-1:0] source_conn[SOURCES];

  assign o_disable = i_cfg_valid && !i_cfg_enable && enabled_r[i_cfg_conn];
  assign o_enable = i_cfg_valid && i_cfg_enable && !enabled_r[i_cfg_conn];

  // Work of a fenced connection is ignored.
  assign work_take = i_work_valid && !(i_mark_valid && i_mark_conn == i_work_conn) &&
      !(i_fenced[i_work_conn] && !(o_enable && i_cfg_conn == i_work_conn));

  // JOIN CHECKS
  // A connection that is enabled, not fenced, has work, is not blocked and has window is always
  // queued. Each event that can make these true checks its connection and queues it if needed.
  always_comb begin
    source_valid[0] = i_cfg_valid && i_cfg_enable;
    source_conn[0]  = i_cfg_conn;
    source_valid[1] = work_take;
    source_conn[1]  = i_work_conn;
    source_valid[2] = i_block_valid && !i_block;
    source_conn[2]  = i_block_conn;
    source_valid[3] = i_wake_valid;
    source_conn[3]  = i_wake_conn;
  end

  // Flags of the looked-up connections as they stand after this cycle's events. The last
  // lookup is the connection being decided.
  localparam int LOOKUPS = SOURCES + 1;

  logic [LOOKUPS-1:0] enabled_next;
  logic [LOOKUPS-1:0] work_next;
  logic [LOOKUPS-1:0] blocked_next;
  logic [LOOKUPS-1:0] dry_next;
  logic [LOOKUPS-1:0] fenced_next;

  always_comb begin
    for (int index = 0; index < LOOKUPS; index++) begin
      logic [CONN_W-1:0] conn;
      conn = (index == SOURCES) ? i_decide_conn : source_conn[index];
      enabled_next[index] = (i_cfg_valid && i_cfg_conn == conn) ? i_cfg_enable : enabled_r[conn];
      fenced_next[index] = (i_mark_valid && i_mark_conn == conn) ||
          (i_fenced[conn] && !(o_enable && i_cfg_conn == conn));
      work_next[index] = (work_take && i_work_conn == conn) ||
          (work_r[conn] && !(i_idle_valid && i_idle_conn == conn) &&
           !(o_enable && i_cfg_conn == conn));
      if (i_block_valid && i_block_conn == conn) begin
        blocked_next[index] = i_block;
      end else begin
        blocked_next[index] = blocked_r[conn] && !(o_enable && i_cfg_conn == conn);
      end
      if (i_cfg_valid && i_cfg_conn == conn && !i_cfg_enable && enabled_r[conn]) begin
        dry_next[index] = 1'b1;
      end else if (i_wake_valid && i_wake_conn == conn) begin
        dry_next[index] = 1'b0;
      end else begin
        dry_next[index] = dry_r[conn];
      end
    end
  end

  always_comb begin
    for (int source = 0; source < SOURCES; source++) begin
      logic repeated;
      repeated = 1'b0;
      for (int earlier = 0; earlier < source; earlier++) begin
        repeated |= source_valid[earlier] && source_conn[earlier] == source_conn[source];
      end
      o_join_push[source] = source_valid[source] && !repeated && !queued_r[source_conn[source]] &&
          enabled_next[source] && !fenced_next[source] && work_next[source] &&
          !blocked_next[source] && !dry_next[source];
    end
  end

  assign o_join_conn = source_conn;
  assign o_decide_open = enabled_next[SOURCES] && !fenced_next[SOURCES];
  assign o_decide_work = work_next[SOURCES];
  assign o_decide_blocked = blocked_next[SOURCES];
  assign o_read_stale = deficit_stale_r[i_read_conn];
  assign o_clear_queued = queued_r[i_clear_conn];
  assign o_enabled = enabled_r;
  assign o_queued = queued_r;

  // FLAG UPDATES
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      enabled_r <= '0;
      work_r <= '0;
      blocked_r <= '0;
      dry_r <= '0;
      queued_r <= '0;
      deficit_stale_r <= '0;
    end else begin
      if (i_cfg_valid) begin
        enabled_r[i_cfg_conn] <= i_cfg_enable;
      end
      // An enable starts the connection without work and unblocked, as the builder starts it.
      if (o_enable) begin
        work_r[i_cfg_conn] <= 1'b0;
        blocked_r[i_cfg_conn] <= 1'b0;
      end
      if (i_idle_valid) begin
        work_r[i_idle_conn] <= 1'b0;
      end
      if (work_take) begin
        work_r[i_work_conn] <= 1'b1;
      end
      if (i_mark_valid) begin
        work_r[i_mark_conn] <= 1'b0;
      end
      if (i_block_valid) begin
        blocked_r[i_block_conn] <= i_block;
      end

      if (i_went_dry) begin
        dry_r[i_decide_conn] <= 1'b1;
      end
      if (i_wake_valid) begin
        dry_r[i_wake_conn] <= 1'b0;
      end

      if (i_left) begin
        queued_r[i_decide_conn] <= 1'b0;
      end
      for (int source = 0; source < SOURCES; source++) begin
        if (o_join_push[source]) begin
          queued_r[source_conn[source]] <= 1'b1;
        end
      end

      if (i_deficit_written) begin
        deficit_stale_r[i_decide_conn] <= 1'b0;
      end

      // A disable, or the window drop of a fence, drops the window, the deficit and the
      // reservations of the connection.
      if (o_disable) begin
        dry_r[i_cfg_conn] <= 1'b1;
        deficit_stale_r[i_cfg_conn] <= 1'b1;
      end
      if (i_clear) begin
        dry_r[i_clear_conn] <= 1'b1;
        deficit_stale_r[i_clear_conn] <= 1'b1;
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  // Nothing is lost: every connection that could be served is in the entry queue or the list.
  a_ready_is_queued :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (enabled_r & ~i_fenced & work_r & ~blocked_r & ~dry_r & ~queued_r) == '0);
`endif

endmodule
