// Write ID table and write responses.
module ero_place_ids
  import ero_pkg::*;
  import ero_place_pkg::*;
#(
    parameter int CONNS = 1024,
    parameter int CONTEXTS = 4096,
    localparam int CONN_W = $clog2(CONNS),
    localparam int INDEX_W = $clog2(CONTEXTS)
) (
    input logic     i_clk,
    input logic     i_rst_n,
    input glb_cfg_t i_glb,

    // Write responses
    input  logic                i_axi_bvalid,
    output logic                o_axi_bready,
    input  logic [AXI_ID_W-1:0] i_axi_bid,
    input  logic [         1:0] i_axi_bresp,

    // ID of a connection for the planner, and a write taking it
    input  logic [    CONN_W-1:0] i_id_conn,
    output logic                  o_id_has,
    output logic [WRITE_ID_W-1:0] o_id_index,
    output logic [WRITE_ID_W-1:0] o_id_free,
    output logic [  WRITE_ID_W:0] o_id_total,
    input  logic                  i_id_use_valid,
    input  logic [WRITE_ID_W-1:0] i_id_use_index,
    input  logic [    CONN_W-1:0] i_id_use_conn,
    input  logic [     SEQ_W-1:0] i_id_use_seq,
    input  logic [     TAG_W-1:0] i_id_use_tag,

    // Writes out of a connection for the completion check
    input  logic [CONN_W-1:0] i_eval_conn,
    output logic              o_eval_has,
    output logic [ SEQ_W-1:0] o_eval_done_seq,
    output logic [ SEQ_W-1:0] o_eval_issue_seq,
    input  logic [CONN_W-1:0] i_look_conn,
    output logic              o_look_has,
    output logic [ SEQ_W-1:0] o_look_done_seq,
    output logic [ SEQ_W-1:0] o_look_issue_seq,

    // Writes out of the connection in a fence sweep
    input  logic [CONN_W-1:0] i_fence_conn,
    output logic              o_fence_writes,

    // Write cap of each connection
    output logic              o_cap_set_valid,
    output logic [CONN_W-1:0] o_cap_set_conn,
    output logic              o_cap_clear_valid,
    output logic [CONN_W-1:0] o_cap_clear_conn,

    // Response results
    output logic               o_bfail_valid,
    output logic [INDEX_W-1:0] o_bfail_index,
    output logic               o_bevent_valid,
    output logic [ CONN_W-1:0] o_bevent_conn,
    output logic               o_err_valid,
    input  logic               i_err_ready,
    output err_t               o_err
);

  function automatic logic [CONN_ID_W-1:0] wide_conn(input logic [CONN_W-1:0] narrow);
    logic [CONN_ID_W-1:0] wide;
    wide = '0;
    wide[CONN_W-1:0] = narrow;
    return wide;
  endfunction

  // ID TABLE
  // A connection keeps one ID while it has writes out, so its responses come back in order.
  logic [WRITE_IDS-1:0] id_valid_r;
  logic [WRITE_IDS-1:0][CONN_W-1:0] id_conn_r;
  logic [WRITE_IDS-1:0][WRITE_ID_W:0] id_count_r;
  logic [WRITE_IDS-1:0][SEQ_W-1:0] id_done_r;  // sequence number of the oldest write out
  logic [WRITE_IDS-1:0][SEQ_W-1:0] id_issue_r;  // sequence number of the next write
  logic [WRITE_ID_W:0] total_r;
  logic [WRITE_IDS-1:0] lookup_match;
  logic [WRITE_IDS-1:0] eval_match;
  logic [WRITE_IDS-1:0] look_match;
  logic [WRITE_IDS-1:0] fence_match;
  logic [WRITE_ID_W:0] wr_cap;
  logic b_fire;
  logic b0_valid_r;
  logic [WRITE_ID_W-1:0] b0_id_r;
  logic b0_error_r;
  logic b0_go;
  logic [WRITE_IDS-1:0][WRITE_ID_W:0] count_next;

  always_comb begin
    lookup_match = '0;
    eval_match = '0;
    look_match = '0;
    fence_match = '0;
    o_id_free = '0;
    for (int id = WRITE_IDS - 1; id >= 0; id--) begin
      lookup_match[id] = id_valid_r[id] && id_conn_r[id] == i_id_conn;
      eval_match[id]   = id_valid_r[id] && id_conn_r[id] == i_eval_conn;
      look_match[id]   = id_valid_r[id] && id_conn_r[id] == i_look_conn;
      fence_match[id]  = id_valid_r[id] && id_conn_r[id] == i_fence_conn;
      if (!id_valid_r[id]) begin
        o_id_free = WRITE_ID_W'(id);
      end
    end
  end

  always_comb begin
    o_id_index = '0;
    o_eval_done_seq = '0;
    o_eval_issue_seq = '0;
    o_look_done_seq = '0;
    o_look_issue_seq = '0;
    for (int id = 0; id < WRITE_IDS; id++) begin
      if (lookup_match[id]) begin
        o_id_index |= WRITE_ID_W'(id);
      end
      if (eval_match[id]) begin
        o_eval_done_seq |= id_done_r[id];
        o_eval_issue_seq |= id_issue_r[id];
      end
      if (look_match[id]) begin
        o_look_done_seq |= id_done_r[id];
        o_look_issue_seq |= id_issue_r[id];
      end
    end
  end

  assign o_id_has = |lookup_match;
  assign o_eval_has = |eval_match;
  assign o_look_has = |look_match;
  assign o_fence_writes = |fence_match;
  assign o_id_total = total_r;
  assign wr_cap = (i_glb.wr_cap == '0 || i_glb.wr_cap > 6'd32) ? 6'd32 : i_glb.wr_cap;

  always_comb begin
    for (int id = 0; id < WRITE_IDS; id++) begin
      count_next[id] = id_count_r[id] +
          (WRITE_ID_W + 1)'(i_id_use_valid && i_id_use_index == WRITE_ID_W'(id)) -
          (WRITE_ID_W + 1)'(b0_go && b0_id_r == WRITE_ID_W'(id));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      id_valid_r <= '0;
      id_count_r <= '0;
      total_r <= '0;
    end else begin
      total_r <= total_r + (WRITE_ID_W + 1)'(i_id_use_valid) - (WRITE_ID_W + 1)'(b0_go);
      for (int id = 0; id < WRITE_IDS; id++) begin
        id_count_r[id] <= count_next[id];
        id_valid_r[id] <= count_next[id] != '0;
      end
    end
    for (int id = 0; id < WRITE_IDS; id++) begin
      if (i_id_use_valid && i_id_use_index == WRITE_ID_W'(id)) begin
        id_conn_r[id]  <= i_id_use_conn;
        id_issue_r[id] <= i_id_use_seq + 1'b1;
        if (!id_valid_r[id]) begin
          id_done_r[id] <= i_id_use_seq;
        end
      end
      if (b0_go && b0_id_r == WRITE_ID_W'(id)) begin
        id_done_r[id] <= id_done_r[id] + 1'b1;
      end
    end
  end

  assign o_cap_set_valid = i_id_use_valid && count_next[i_id_use_index] >= wr_cap;
  assign o_cap_set_conn = i_id_use_conn;
  assign o_cap_clear_valid = b0_go && count_next[b0_id_r] < wr_cap;
  assign o_cap_clear_conn = id_conn_r[b0_id_r];

  // WRITE RESPONSES
  // The write's tag is kept by ID and sequence number, so a response finds it in one read. A
  // response taken while the previous one of the same ID is being retired reads one further.
  logic [WRITE_ID_W-1:0] b_id;
  logic [WRITE_ID_W-1:0] b_seq;
  logic [TAG_W-1:0] b0_tag;

  assign b_id = i_axi_bid[WRITE_ID_W-1:0];
  assign b0_go = b0_valid_r && (!b0_error_r || i_err_ready);
  assign o_axi_bready = !b0_valid_r || b0_go;
  assign b_fire = i_axi_bvalid && o_axi_bready;
  assign b_seq = id_done_r[b_id][WRITE_ID_W-1:0] + WRITE_ID_W'(b0_go && b0_id_r == b_id);

  ero_ram_1r1w #(
      .DEPTH(WRITE_IDS * WRITE_IDS),
      .WIDTH(TAG_W)
  ) u_write_tag (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_re   (b_fire),
      .i_raddr({b_id, b_seq}),
      .o_rdata(b0_tag),
      .i_we   (i_id_use_valid),
      .i_waddr({i_id_use_index, i_id_use_seq[WRITE_ID_W-1:0]}),
      .i_wdata(i_id_use_tag)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      b0_valid_r <= 1'b0;
    end else if (b_fire) begin
      b0_valid_r <= 1'b1;
    end else if (b0_go) begin
      b0_valid_r <= 1'b0;
    end
    if (b_fire) begin
      b0_id_r <= b_id;
      b0_error_r <= i_axi_bresp[1];
    end
  end

  assign o_bfail_valid = b0_go && b0_error_r;
  assign o_bfail_index = b0_tag[INDEX_W-1:0];
  assign o_bevent_valid = b0_go;
  assign o_bevent_conn = id_conn_r[b0_id_r];
  assign o_err_valid = b0_valid_r && b0_error_r;
  assign o_err = '{
          conn: wide_conn(id_conn_r[b0_id_r]),
          code: ERR_AXI_WRITE,
          fatal: 1'b0,
          tag: b0_tag
      };

  // UNUSED INPUTS
  logic unused_inputs;

  assign unused_inputs = ^{i_glb.burst_min, i_glb.quantum, i_glb.pool_cap, i_glb.hold_cap,
                           i_axi_bresp[0], i_axi_bid[AXI_ID_W-1:WRITE_ID_W]};

  // ASSERTIONS
`ifndef SYNTHESIS
  a_response_has_id :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) b_fire |-> id_valid_r[b_id]);

  a_response_id_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      b_fire |-> i_axi_bid[AXI_ID_W-1:WRITE_ID_W] == '0);

  a_use_own_id :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_id_use_valid && id_valid_r[i_id_use_index] |->
      id_conn_r[i_id_use_index] == i_id_use_conn);

  a_one_id_per_connection :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(lookup_match));

  a_writes_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(total_r) <= WRITE_IDS);

  a_ids_counted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_id_use_valid |-> int'(total_r) < WRITE_IDS);

  a_id_count_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_id_use_valid |-> int'(count_next[i_id_use_index]) <= WRITE_IDS);
`endif

endmodule
