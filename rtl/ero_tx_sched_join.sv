// Entry queue of the transmit scheduler: up to PORTS connections in a cycle, one out.
module ero_tx_sched_join #(
    parameter  int CONNS   = 1024,
    parameter  int PORTS   = 4,
    localparam int CONN_W  = $clog2(CONNS),
    localparam int COUNT_W = $clog2(CONNS + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic [ PORTS-1:0] i_push,
    input logic [CONN_W-1:0] i_push_conn[PORTS],

    output logic              o_valid,
    input  logic              i_pop,
    output logic [CONN_W-1:0] o_conn,

    output logic [COUNT_W-1:0] o_count  // entries held, o_conn included
);

  // Entry n of the queue sits in bank n mod PORTS, so the pushes of one cycle always land in
  // different banks. A connection is queued at most once, so CONNS entries never overflow.
  localparam int BANK_W = $clog2(PORTS);
  localparam int ROWS = (CONNS + PORTS - 1) / PORTS < 2 ? 2 : 2 ** $clog2(
      (CONNS + PORTS - 1) / PORTS
  );
  localparam int ROW_W = $clog2(ROWS);
  localparam int POS_W = BANK_W + ROW_W;

  logic [POS_W-1:0] write_pos_r;
  logic [POS_W-1:0] read_pos_r;
  logic [COUNT_W-1:0] stored_r;  // written to the banks and not yet read
  logic [COUNT_W-1:0] stored_nxt;
  logic [COUNT_W-1:0] push_count;
  logic [POS_W-1:0] push_step;
  logic [POS_W-1:0] rank[PORTS];
  logic out_valid_r;
  logic [BANK_W-1:0] out_bank_r;
  logic read;
  logic [BANK_W-1:0] read_bank;
  logic [CONN_W-1:0] bank_rdata[PORTS];
  logic bank_we[PORTS];
  logic [CONN_W-1:0] bank_wdata[PORTS];

  // PUSH RANKS
  always_comb begin
    push_count = '0;
    push_step  = '0;
    for (int port = 0; port < PORTS; port++) begin
      rank[port] = push_step;
      push_count = push_count + COUNT_W'(i_push[port]);
      push_step  = push_step + POS_W'(i_push[port]);
    end
  end

  // BANK WRITES
  always_comb begin
    for (int bank = 0; bank < PORTS; bank++) begin
      bank_we[bank] = 1'b0;
      bank_wdata[bank] = '0;
      for (int port = 0; port < PORTS; port++) begin
        if (i_push[port] && BANK_W'(write_pos_r + rank[port]) == BANK_W'(bank)) begin
          bank_we[bank] = 1'b1;
          bank_wdata[bank] = i_push_conn[port];
        end
      end
    end
  end

  // READ SIDE
  // The output register is refilled in the cycle it empties, so entries leave one a cycle.
  assign read = stored_r != '0 && (!out_valid_r || i_pop);
  assign read_bank = BANK_W'(read_pos_r);

  always_comb begin
    stored_nxt = stored_r + push_count;
    if (read) begin
      stored_nxt = stored_nxt - 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_pos_r <= '0;
      read_pos_r <= '0;
      stored_r <= '0;
      out_valid_r <= 1'b0;
      out_bank_r <= '0;
    end else begin
      write_pos_r <= write_pos_r + push_step;
      stored_r <= stored_nxt;
      if (read) begin
        read_pos_r  <= read_pos_r + 1'b1;
        out_bank_r  <= read_bank;
        out_valid_r <= 1'b1;
      end else if (i_pop) begin
        out_valid_r <= 1'b0;
      end
    end
  end

  for (genvar bank = 0; bank < PORTS; bank++) begin : g_bank
    logic [BANK_W-1:0] offset;
    logic [ ROW_W-1:0] write_row;

    // Row of the bank's entry among this cycle's pushes
    assign offset = BANK_W'(bank) - write_pos_r[BANK_W-1:0];
    assign write_row = ROW_W'((write_pos_r + POS_W'(offset)) >> BANK_W);

    ero_ram_1r1w #(
        .DEPTH(ROWS),
        .WIDTH(CONN_W)
    ) u_bank (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_re   (read && read_bank == BANK_W'(bank)),
        .i_raddr(read_pos_r[POS_W-1:BANK_W]),
        .o_rdata(bank_rdata[bank]),
        .i_we   (bank_we[bank]),
        .i_waddr(write_row),
        .i_wdata(bank_wdata[bank])
    );
  end

  // OUTPUTS
  assign o_valid = out_valid_r;
  assign o_conn  = bank_rdata[out_bank_r];
  assign o_count = stored_r + COUNT_W'(out_valid_r);

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    assert (PORTS >= 2 && 2 ** BANK_W == PORTS)
    else $fatal(1, "ero_tx_sched_join: PORTS %0d must be a power of two", PORTS);
  end

  a_pop_needs_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> out_valid_r);

  a_capacity :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(o_count) <= CONNS);

  for (genvar port = 0; port < PORTS; port++) begin : g_push_checks
    a_push_conn_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_push[port] |-> int'(i_push_conn[port]) < CONNS);
  end
`endif

endmodule
