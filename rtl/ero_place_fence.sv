// Fence steps of the placement unit: mark, quiesce and context sweep.
module ero_place_fence
  import ero_pkg::*;
  import ero_place_pkg::*;
#(
    parameter int CONNS = 1024,
    parameter int CONTEXTS = 4096,
    localparam int CONN_W = $clog2(CONNS),
    localparam int BANKS = 4,
    localparam int BANK_DEPTH = CONTEXTS / BANKS,
    localparam int BANK_ADDR_W = $clog2(BANK_DEPTH)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Fence bus
    input  fence_cmd_t i_fence,
    output logic       o_fence_ack,

    // Marks towards the pick stage and the hold store
    output logic              o_mark_valid,
    output logic [CONN_W-1:0] o_mark_conn,

    // Connection state of the pick stage
    input logic [CONNS-1:0]             i_fenced,
    input logic [CONNS-1:0]             i_busy,
    input logic [CONNS-1:0]             i_ext_pending,
    input logic [      1:0]             i_stage_valid,
    input logic [      1:0][CONN_W-1:0] i_stage_conn,

    // Write engine progress and the W channel
    input logic       i_plan_push,
    input logic       i_plan_done,
    input logic [2:0] i_finish_count,
    input logic       i_finish_pop,
    input logic       i_w_valid,
    input logic       i_w_ready,

    // Writes out of the swept connection
    output logic [CONN_W-1:0] o_writes_conn,
    input  logic              i_writes_out,

    // Owner word writes of the context table, and the sweep's clears
    input  logic    [      BANKS-1:0]                  i_id_we,
    input  logic    [      BANKS-1:0][BANK_ADDR_W-1:0] i_id_waddr,
    input  ctx_id_t [      BANKS-1:0]                  i_id_wdata,
    output logic    [      BANKS-1:0]                  o_sweep_clear,
    output logic    [BANK_ADDR_W-1:0]                  o_sweep_row
);

  typedef enum logic [1:0] {
    Q_IDLE,
    Q_PICKS,
    Q_PLANS,
    Q_FINISH
  } quiesce_e;

  typedef enum logic [1:0] {
    S_IDLE,
    S_WAIT,
    S_RUN
  } sweep_e;

  typedef struct packed {
    logic              valid;
    logic [CONN_W-1:0] owner;
  } owner_t;

  // MARK
  assign o_mark_valid = i_fence.valid && i_fence.step == FS_MARK;
  assign o_mark_conn  = i_fence.conn[CONN_W-1:0];

  // QUIESCE
  // Once the connection has no pick, control read or data pick left, every plan of it is in the
  // write engine, which works in order. The plans ahead are counted down, then the record ends
  // they queued and the W beat in the output register.
  quiesce_e q_state_r;
  logic [CONN_W-1:0] q_conn_r;
  logic [3:0] plans_out_r;
  logic [3:0] q_plans_r;
  logic [2:0] q_finish_r;
  logic q_w_wait_r;
  logic q_picks;
  logic q_ack;

  assign q_picks = i_busy[q_conn_r] || (i_stage_valid[0] && i_stage_conn[0] == q_conn_r) ||
      (i_stage_valid[1] && i_stage_conn[1] == q_conn_r);
  assign q_ack = q_state_r == Q_FINISH && q_finish_r == '0 && !q_w_wait_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      q_state_r   <= Q_IDLE;
      plans_out_r <= '0;
    end else begin
      plans_out_r <= plans_out_r + 4'(i_plan_push) - 4'(i_plan_done);
      case (q_state_r)
        Q_PICKS: begin
          if (!q_picks) begin
            q_state_r <= Q_PLANS;
          end
        end
        Q_PLANS: begin
          if (q_plans_r == '0) begin
            q_state_r <= Q_FINISH;
          end
        end
        Q_FINISH: begin
          if (q_ack) begin
            q_state_r <= Q_IDLE;
          end
        end
        default: begin
          if (i_fence.valid && i_fence.step == FS_QUIESCE) begin
            q_state_r <= Q_PICKS;
          end
        end
      endcase
    end
    if (q_state_r == Q_IDLE) begin
      q_conn_r <= i_fence.conn[CONN_W-1:0];
    end
    if (q_state_r == Q_PICKS) begin
      q_plans_r <= plans_out_r - 4'(i_plan_done);
    end else begin
      q_plans_r <= q_plans_r - 4'(i_plan_done && q_plans_r != '0);
    end
    if (q_state_r == Q_PLANS) begin
      q_finish_r <= i_finish_count - 3'(i_finish_pop);
      q_w_wait_r <= i_w_valid && !i_w_ready;
    end else begin
      q_finish_r <= q_finish_r - 3'(i_finish_pop && q_finish_r != '0);
      q_w_wait_r <= q_w_wait_r && !i_w_ready;
    end
  end

  // SWEEP
  // The sweep waits until the connection has no write or extent fetch out, then reads one row of
  // the four banks a cycle from its own copy of the owner words, checks the owners against the
  // fenced bits in the next cycle and clears in the cycle after. It has the owner word write
  // port to itself in the banks it clears, so it takes exactly BANK_DEPTH + 3 cycles. A row
  // written by a setup or a close after its read is left alone, because the new word is either
  // invalid or owned by a connection that is not fenced.
  sweep_e s_state_r;
  logic [CONN_W-1:0] s_conn_r;
  logic [BANK_ADDR_W:0] read_row_r;
  logic read_en;
  logic c_valid_r;
  logic [BANK_ADDR_W-1:0] c_row_r;
  logic [BANKS-1:0] c_hit_r;
  owner_t [BANKS-1:0] c_owner;
  logic [BANKS-1:0] c_hit;
  logic [BANKS-1:0] c_clear;
  logic w_valid_r;
  logic [BANK_ADDR_W-1:0] w_row_r;
  logic [BANKS-1:0] w_clear_r;
  logic s_ack;

  assign o_writes_conn = s_conn_r;
  assign read_en = s_state_r == S_RUN && read_row_r < (BANK_ADDR_W + 1)'(BANK_DEPTH);
  assign s_ack = w_valid_r && w_row_r == BANK_ADDR_W'(BANK_DEPTH - 1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s_state_r <= S_IDLE;
      c_valid_r <= 1'b0;
      w_valid_r <= 1'b0;
    end else begin
      case (s_state_r)
        S_WAIT: begin
          if (!i_writes_out && !i_ext_pending[s_conn_r]) begin
            s_state_r <= S_RUN;
          end
        end
        S_RUN: begin
          if (s_ack) begin
            s_state_r <= S_IDLE;
          end
        end
        default: begin
          if (i_fence.valid && i_fence.step == FS_SWEEP) begin
            s_state_r <= S_WAIT;
          end
        end
      endcase
      c_valid_r <= read_en;
      w_valid_r <= c_valid_r;
    end
    if (s_state_r == S_IDLE) begin
      s_conn_r <= i_fence.conn[CONN_W-1:0];
    end
    if (s_state_r != S_RUN) begin
      read_row_r <= '0;
    end else if (read_en) begin
      read_row_r <= read_row_r + 1'b1;
    end
    c_row_r   <= read_row_r[BANK_ADDR_W-1:0];
    w_row_r   <= c_row_r;
    w_clear_r <= c_valid_r ? c_clear : '0;
    for (int bank = 0; bank < BANKS; bank++) begin
      c_hit_r[bank] <= i_id_we[bank] && i_id_waddr[bank] == read_row_r[BANK_ADDR_W-1:0];
    end
  end

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    owner_t written;

    assign written.valid = i_id_wdata[bank].valid;
    assign written.owner = i_id_wdata[bank].owner[CONN_W-1:0];

    ero_ram_1r1w #(
        .DEPTH(BANK_DEPTH),
        .WIDTH($bits(owner_t))
    ) u_owner (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_re   (read_en),
        .i_raddr(read_row_r[BANK_ADDR_W-1:0]),
        .o_rdata(c_owner[bank]),
        .i_we   (i_id_we[bank]),
        .i_waddr(i_id_waddr[bank]),
        .i_wdata(written)
    );

    assign c_hit[bank]   = c_hit_r[bank] || (i_id_we[bank] && i_id_waddr[bank] == c_row_r);
    assign c_clear[bank] = c_owner[bank].valid && i_fenced[c_owner[bank].owner] && !c_hit[bank];
  end

  assign o_sweep_clear = w_clear_r;
  assign o_sweep_row   = w_row_r;

  // ACKNOWLEDGE
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_fence_ack <= 1'b0;
    end else begin
      o_fence_ack <= q_ack || (s_state_r == S_RUN && s_ack);
    end
  end

  // UNUSED FIELDS
  logic unused_fields;

  assign unused_fields = ^{i_fence.conn, i_id_wdata};

  // ASSERTIONS
`ifndef SYNTHESIS
  a_one_quiesce :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_fence.valid && i_fence.step == FS_QUIESCE |-> q_state_r == Q_IDLE);

  a_one_sweep :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_fence.valid && i_fence.step == FS_SWEEP |-> s_state_r == S_IDLE);

  a_plans_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(plans_out_r) <= 9);

  a_quiesce_of_fenced :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      q_state_r == Q_PICKS |-> i_fenced[q_conn_r]);

  a_sweep_of_fenced :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s_state_r != S_IDLE |-> i_fenced[s_conn_r]);
`endif

endmodule
