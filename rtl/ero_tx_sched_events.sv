// Event ports of the transmit scheduler, registered, with the fence state of every connection.
module ero_tx_sched_events
  import ero_pkg::*;
#(
    parameter  int CONNS       = 1024,
    parameter  int QUANTUM_MIN = 64,
    localparam int CONN_W      = $clog2(CONNS)
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_init,   // events are ignored during the init sweep

    input logic                       i_cfg_valid,
    input cfg_wr_t                    i_cfg,
    input glb_cfg_t                   i_glb,
    input logic                       i_work_valid,
    input logic       [CONN_ID_W-1:0] i_work_conn,
    input logic                       i_idle_valid,
    input logic       [CONN_ID_W-1:0] i_idle_conn,
    input logic                       i_block_valid,
    input logic       [CONN_ID_W-1:0] i_block_conn,
    input logic                       i_block,
    input fence_cmd_t                 i_fence,

    output logic              o_cfg_valid,
    output logic [CONN_W-1:0] o_cfg_conn,
    output logic              o_cfg_enable,
    output logic [       3:0] o_cfg_weight,
    output logic [      15:0] o_cfg_mss,
    output logic              o_work_valid,
    output logic [CONN_W-1:0] o_work_conn,
    output logic              o_idle_valid,
    output logic [CONN_W-1:0] o_idle_conn,
    output logic              o_block_valid,
    output logic [CONN_W-1:0] o_block_conn,
    output logic              o_block,
    output logic [      15:0] o_quantum,

    // An enable of a disabled connection ends its fence.
    input logic i_enable,

    output logic              o_mark_valid,
    output logic [CONN_W-1:0] o_mark_conn,
    output logic [ CONNS-1:0] o_fenced,

    // The drop waits until its connection is off the list, out of the decision pipeline and the
    // clear port of the tables is free.
    output logic [CONN_W-1:0] o_drop_conn,
    input  logic              i_drop_free,
    output logic              o_clear,
    output logic              o_fence_ack
);

  // EVENTS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_cfg_valid   <= 1'b0;
      o_work_valid  <= 1'b0;
      o_idle_valid  <= 1'b0;
      o_block_valid <= 1'b0;
      o_quantum     <= 16'(QUANTUM_MIN);
    end else begin
      o_cfg_valid   <= i_cfg_valid && !i_init;
      o_work_valid  <= i_work_valid && !i_init;
      o_idle_valid  <= i_idle_valid && !i_init;
      o_block_valid <= i_block_valid && !i_init;
      o_quantum     <= i_glb.quantum < 16'(QUANTUM_MIN) ? 16'(QUANTUM_MIN) : i_glb.quantum;
    end
  end

  always_ff @(posedge i_clk) begin
    o_cfg_conn <= i_cfg.conn[CONN_W-1:0];
    o_cfg_enable <= i_cfg.mode.enable;
    o_cfg_weight <= i_cfg.mode.weight;
    o_cfg_mss <= i_cfg.mode.mss;
    o_work_conn <= i_work_conn[CONN_W-1:0];
    o_idle_conn <= i_idle_conn[CONN_W-1:0];
    o_block_conn <= i_block_conn[CONN_W-1:0];
    o_block <= i_block;
  end

  // MARKS
  logic mark_valid_r;
  logic [CONN_W-1:0] mark_conn_r;
  logic [CONNS-1:0] fenced_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mark_valid_r <= 1'b0;
      fenced_r <= '0;
    end else begin
      mark_valid_r <= i_fence.valid && i_fence.step == FS_MARK && !i_init;
      if (i_enable) begin
        fenced_r[o_cfg_conn] <= 1'b0;
      end
      if (mark_valid_r) begin
        fenced_r[mark_conn_r] <= 1'b1;
      end
    end
    mark_conn_r <= i_fence.conn[CONN_W-1:0];
  end

  assign o_mark_valid = mark_valid_r;
  assign o_mark_conn  = mark_conn_r;
  assign o_fenced     = fenced_r;

  // WINDOW DROP
  logic drop_request;
  logic drop_pending_r;
  logic [CONN_W-1:0] drop_conn_r;
  logic ack_r;

  assign drop_request = i_fence.valid && i_fence.step == FS_TXDROP && !i_init;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      drop_pending_r <= 1'b0;
      ack_r <= 1'b0;
    end else begin
      if (drop_request) begin
        drop_pending_r <= 1'b1;
      end else if (o_clear) begin
        drop_pending_r <= 1'b0;
      end
      ack_r <= o_clear;
    end
    if (drop_request) begin
      drop_conn_r <= i_fence.conn[CONN_W-1:0];
    end
  end

  assign o_drop_conn = drop_conn_r;
  assign o_clear = drop_pending_r && i_drop_free;
  assign o_fence_ack = ack_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  // The fence sequence runs one connection at a time, so a drop never meets another.
  a_one_drop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) drop_request |-> !drop_pending_r);

  a_fence_conn_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_fence.valid |-> int'(i_fence.conn) < CONNS);

  a_drop_of_fenced :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_clear |-> fenced_r[drop_conn_r]);

  a_ack_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_fence_ack |=> !o_fence_ack);
`endif

endmodule
