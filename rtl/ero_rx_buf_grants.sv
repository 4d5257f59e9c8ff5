// Output queue of receive credit grants, merging grants of one connection.
module ero_rx_buf_grants
  import ero_pkg::*;
#(
    parameter int CONNS = 1024,
    parameter int DEPTH = 16,
    localparam int CONN_A_W = $clog2(CONNS),
    localparam int RES_W = CREDIT_W + 1,
    localparam int COUNT_W = $clog2(DEPTH + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic                i_valid,
    input logic [CONN_A_W-1:0] i_conn,
    input logic [   RES_W-1:0] i_bytes,

    // Close of a connection: its grant on rxcr stays and the others are dropped
    input logic                i_drop_valid,
    input logic [CONN_A_W-1:0] i_drop_conn,

    output logic    o_rxcr_valid,
    input  logic    i_rxcr_ready,
    output credit_t o_rxcr,

    output logic [COUNT_W-1:0] o_count
);

  localparam int INDEX_W = $clog2(DEPTH);
  localparam logic [INDEX_W-1:0] LAST = INDEX_W'(DEPTH - 1);

  logic [CONN_A_W-1:0] conn_r[DEPTH];
  logic [CREDIT_W-1:0] bytes_r[DEPTH];
  logic [DEPTH-1:0] dead_r;  // dropped by a close, leaves without rxcr
  logic [COUNT_W-1:0] count_r;
  logic [INDEX_W-1:0] head_r;
  logic [INDEX_W-1:0] next_r;  // next free entry
  logic [INDEX_W-1:0] tail;  // newest entry
  logic in_valid_r;
  logic [CONN_A_W-1:0] in_conn_r;
  logic [RES_W-1:0] in_bytes_r;
  logic [CONN_A_W-1:0] newest_conn_r;
  logic [CREDIT_W-1:0] newest_bytes_r;
  logic newest_dead;
  logic head_dead;
  logic [CREDIT_W-1:0] merged;
  logic merge;
  logic push;
  logic pop;

  function automatic logic [INDEX_W-1:0] step(input logic [INDEX_W-1:0] slot);
    return (slot == LAST) ? '0 : slot + 1'b1;
  endfunction

  // INPUT REGISTER
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_valid_r <= 1'b0;
    end else begin
      in_valid_r <= i_valid;
    end
    in_conn_r  <= i_conn;
    in_bytes_r <= i_bytes;
  end

  // DROP AT CLOSE
  // The connection's queued grants leave without rxcr. The grant offered on rxcr can't be
  // withdrawn, so the head is never marked. The engine has retired its bytes with the rest.
  assign tail = (next_r == '0) ? LAST : next_r - 1'b1;
  assign head_dead = dead_r[head_r];
  // A merge needs two entries, so the newest entry is never the offered head.
  assign newest_dead = dead_r[tail] || (i_drop_valid && newest_conn_r == i_drop_conn);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dead_r <= '0;
    end else begin
      for (int slot = 0; slot < DEPTH; slot++) begin
        if (i_drop_valid && conn_r[slot] == i_drop_conn && INDEX_W'(slot) != head_r) begin
          dead_r[slot] <= 1'b1;
        end
      end
      if (push) begin
        dead_r[next_r] <= i_drop_valid && in_conn_r == i_drop_conn;
      end
    end
  end

  // MERGE
  // A grant joins the newest entry of its connection while that entry is not the head and not
  // dropped. The newest entry is also kept in registers, and a merge is allowed only while both
  // amounts are below half the field, so the decision needs no sum.
  assign pop = (i_rxcr_ready || head_dead) && count_r != '0;
  assign merged = newest_bytes_r + CREDIT_W'(in_bytes_r);
  assign merge = in_valid_r && count_r >= COUNT_W'(2) && newest_conn_r == in_conn_r &&
      !newest_dead && !newest_bytes_r[CREDIT_W-1] && in_bytes_r[RES_W-1:CREDIT_W-1] == '0;
  assign push = in_valid_r && !merge;

  always_ff @(posedge i_clk) begin
    if (merge) begin
      bytes_r[tail]  <= merged;
      newest_bytes_r <= merged;
    end
    if (push) begin
      conn_r[next_r]  <= in_conn_r;
      bytes_r[next_r] <= CREDIT_W'(in_bytes_r);
      newest_conn_r   <= in_conn_r;
      newest_bytes_r  <= CREDIT_W'(in_bytes_r);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
      head_r  <= '0;
      next_r  <= '0;
    end else begin
      if (push && !pop) begin
        count_r <= count_r + 1'b1;
      end else if (pop && !push) begin
        count_r <= count_r - 1'b1;
      end
      if (push) begin
        next_r <= step(next_r);
      end
      if (pop) begin
        head_r <= step(head_r);
      end
    end
  end

  // OUTPUTS
  assign o_rxcr_valid = count_r != '0 && !head_dead;
  assign o_count = count_r;

  always_comb begin
    o_rxcr = '0;
    o_rxcr.conn[CONN_A_W-1:0] = conn_r[head_r];
    o_rxcr.bytes = bytes_r[head_r];
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    assert ((1 << INDEX_W) == DEPTH)
    else $fatal(1, "ero_rx_buf_grants: DEPTH %0d is not a power of two", DEPTH);
  end

  a_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      push |-> count_r != COUNT_W'(DEPTH) || pop);

  a_grant_size :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid |-> i_bytes != '0 && i_bytes < RES_W'(2 ** CREDIT_W));

  a_rxcr_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rxcr_valid && !i_rxcr_ready |=> o_rxcr_valid && $stable(
      o_rxcr
  ));

  // A grant that meets the drop of its connection is never offered, so no merge joins it.
  a_no_merge_at_drop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_drop_valid && in_valid_r && in_conn_r == i_drop_conn |-> push);
`endif

endmodule
