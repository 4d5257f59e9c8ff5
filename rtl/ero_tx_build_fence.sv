// Transmit builder fence: fenced connections and the drop step.
module ero_tx_build_fence
  import ero_pkg::*;
#(
    parameter  int CONNS  = 1024,
    localparam int CONN_W = $clog2(CONNS)
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic    i_cfg_valid,
    input cfg_wr_t i_cfg,

    input  fence_cmd_t i_fence,
    output logic       o_fence_ack,

    output logic [    CONNS-1:0] o_fenced,
    output logic                 o_mark,
    output logic [CONN_ID_W-1:0] o_mark_conn,

    // Drop of the ready queue in the planner
    output logic                 o_drop_valid,
    output logic [CONN_ID_W-1:0] o_drop_conn,
    input  logic                 i_drop_taken,
    input  logic                 i_drop_done,

    // Drop of the connection's jobs
    output logic o_jobs_drop,
    output logic o_dropping,
    input  logic i_drop_busy,

    // Drain of the output
    output logic o_drain,
    input  logic i_clear
);

  localparam int SETTLE = 3;  // cycles for the job table's busy flag to follow its slots

  typedef enum logic [2:0] {
    DROP_IDLE,
    DROP_PUSH,
    DROP_QUEUE,
    DROP_JOBS,
    DROP_DRAIN
  } drop_e;

  // FENCED CONNECTIONS
  // A connection is fenced from its mark until it is disabled, so it is clear at the next enable.
  logic [CONNS-1:0] fenced_r;
  logic mark;
  logic txdrop;

  assign mark   = i_fence.valid && i_fence.step == FS_MARK;
  assign txdrop = i_fence.valid && i_fence.step == FS_TXDROP;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fenced_r <= '0;
    end else begin
      if (i_cfg_valid && !i_cfg.mode.enable) begin
        fenced_r[i_cfg.conn[CONN_W-1:0]] <= 1'b0;
      end
      if (mark) begin
        fenced_r[i_fence.conn[CONN_W-1:0]] <= 1'b1;
      end
    end
  end

  assign o_fenced = fenced_r;
  assign o_mark = mark;
  assign o_mark_conn = i_fence.conn;

  // DROP STEP
  drop_e drop_r;
  logic [CONN_ID_W-1:0] drop_conn_r;
  logic [$clog2(SETTLE+1)-1:0] settle_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      drop_r <= DROP_IDLE;
      settle_r <= '0;
      o_fence_ack <= 1'b0;
    end else begin
      o_fence_ack <= 1'b0;
      case (drop_r)
        DROP_IDLE: begin
          if (txdrop) begin
            drop_r <= DROP_PUSH;
          end
        end
        DROP_PUSH: begin
          if (i_drop_taken) begin
            drop_r <= DROP_QUEUE;
          end
        end
        DROP_QUEUE: begin
          settle_r <= '0;
          if (i_drop_done) begin
            drop_r <= DROP_JOBS;
          end
        end
        DROP_JOBS: begin
          if (int'(settle_r) < SETTLE) begin
            settle_r <= settle_r + 1'b1;
          end else if (!i_drop_busy) begin
            drop_r <= DROP_DRAIN;
          end
        end
        default: begin
          if (i_clear) begin
            drop_r <= DROP_IDLE;
            o_fence_ack <= 1'b1;
          end
        end
      endcase
    end
    if (drop_r == DROP_IDLE && txdrop) begin
      drop_conn_r <= i_fence.conn;
    end
  end

  assign o_drop_valid = drop_r == DROP_PUSH;
  assign o_drop_conn = (drop_r == DROP_IDLE) ? i_fence.conn : drop_conn_r;
  assign o_jobs_drop = drop_r == DROP_IDLE && txdrop;
  assign o_dropping = drop_r != DROP_IDLE;
  assign o_drain = drop_r == DROP_JOBS && int'(settle_r) == SETTLE && !i_drop_busy;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_one_drop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) txdrop |-> drop_r == DROP_IDLE);

  a_taken_when_asked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_drop_taken |-> o_drop_valid);

  a_done_after_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_drop_done |-> drop_r == DROP_QUEUE);
`endif

endmodule
