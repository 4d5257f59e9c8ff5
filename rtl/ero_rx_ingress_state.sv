// Per-connection parse state RAM with look-ahead fetch, forwarding and write-back.
module ero_rx_ingress_state
  import ero_pkg::*;
  import ero_rx_ingress_pkg::*;
#(
    parameter int unsigned CONNS = 1024,
    parameter int unsigned BUSY  = 3
) (
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    // Segment starts in arrival order
    input  logic                         i_seg_valid,
    input  logic       [  CONN_ID_W-1:0] i_seg_conn,
    output logic                         o_seg_ready,
    // Stages that still hold bytes of older segments
    input  logic       [       BUSY-1:0] i_busy_valid,
    input  logic       [  CONN_ID_W-1:0] i_busy_conn  [BUSY],
    // State of the next segment
    output logic                         o_next_valid,
    output logic                         o_next_bypass,
    output ing_state_t                   o_next_state,
    output logic       [8*ING_CARRY-1:0] o_next_carry,         // header bytes held, aligned to end
    input  logic                         i_next_take,
    // Write-back
    input  logic                         i_wb_valid,
    input  logic       [  CONN_ID_W-1:0] i_wb_conn,
    input  ing_state_t                   i_wb_state,
    output logic                         o_init_done
);

  localparam int unsigned CONN_ADDR_W = $clog2(CONNS);
  localparam int unsigned STATE_W = $bits(ing_state_t);
  localparam logic [CONN_ADDR_W-1:0] LAST_ADDR = CONN_ADDR_W'(CONNS - 1);

  // INIT SWEEP
  logic                   sweep_r;
  logic                   done_r;
  logic [CONN_ADDR_W-1:0] sweep_addr_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sweep_r      <= 1'b1;
      done_r       <= 1'b0;
      sweep_addr_r <= '0;
    end else if (sweep_r) begin
      sweep_addr_r <= sweep_addr_r + 1'b1;
      if (sweep_addr_r == LAST_ADDR) begin
        sweep_r <= 1'b0;
        done_r  <= 1'b1;
      end
    end
  end

  assign o_init_done = done_r;

  // FETCH DECISION
  // A segment that directly follows one of its own connection continues the working state in
  // the search stage. Any other segment waits until no stage holds bytes of its connection, then
  // takes the state from the write-back register in flight or reads the RAM. A read issued while
  // an older segment of the connection is still in a stage would return a stale value, which the
  // wait rules out.
  logic                       next_valid_r;
  logic                       next_ready_r;
  logic                       next_bypass_r;
  ing_state_t                 next_state_r;
  logic                       read_r;
  logic                       last_valid_r;
  logic       [CONN_ID_W-1:0] last_conn_r;

  logic                       free;
  logic                       bypass;
  logic                       hazard;
  logic                       forward;
  logic                       take;
  logic                       read;

  always_comb begin
    hazard = 1'b0;
    for (int unsigned b = 0; b < BUSY; b++) begin
      if (i_busy_valid[b] && i_busy_conn[b] == i_seg_conn) begin
        hazard = 1'b1;
      end
    end
  end

  assign free = !next_valid_r || i_next_take;
  assign bypass = last_valid_r && last_conn_r == i_seg_conn;
  assign forward = i_wb_valid && i_wb_conn == i_seg_conn;
  assign take = i_seg_valid && free && done_r && (bypass || (!hazard && (forward || !i_wb_valid)));
  assign read = take && !bypass && !forward;
  assign o_seg_ready = take;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      next_valid_r  <= 1'b0;
      next_ready_r  <= 1'b0;
      next_bypass_r <= 1'b0;
      read_r        <= 1'b0;
      last_valid_r  <= 1'b0;
      last_conn_r   <= '0;
    end else begin
      read_r <= read;
      if (take) begin
        next_valid_r  <= 1'b1;
        next_ready_r  <= !read;
        next_bypass_r <= bypass;
        last_valid_r  <= 1'b1;
        last_conn_r   <= i_seg_conn;
      end else if (i_next_take) begin
        next_valid_r <= 1'b0;
        next_ready_r <= 1'b0;
      end else if (read_r) begin
        next_ready_r <= 1'b1;
      end
    end
  end

  // STATE RAM
  // The sweep and the write-back have priority over a read.
  logic                         ram_en;
  logic                         ram_we;
  logic       [CONN_ADDR_W-1:0] ram_addr;
  ing_state_t                   ram_wdata;
  ing_state_t                   ram_rdata;

  always_comb begin
    ram_en = sweep_r || i_wb_valid || read;
    ram_we = sweep_r || i_wb_valid;
    ram_addr = i_seg_conn[CONN_ADDR_W-1:0];
    ram_wdata = i_wb_state;
    if (sweep_r) begin
      ram_addr  = sweep_addr_r;
      ram_wdata = '0;
    end else if (i_wb_valid) begin
      ram_addr = i_wb_conn[CONN_ADDR_W-1:0];
    end
  end

  ero_ram_sp #(
      .DEPTH(CONNS),
      .WIDTH(STATE_W)
  ) u_ram (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (ram_en),
      .i_we   (ram_we),
      .i_addr (ram_addr),
      .i_wdata(ram_wdata),
      .o_rdata(ram_rdata)
  );

  // A segment that starts inside a common header carries the header bytes received so far,
  // aligned to end at the beat start, so the scan needs no shift of its own.
  function automatic logic [8*ING_CARRY-1:0] align(input logic [2:0] pos,
                                                   input logic [8*HLEN_CH-1:0] ch);
    logic [8*ING_CARRY-1:0] carry;
    carry = '0;
    for (int unsigned i = 0; i < ING_CARRY; i++) begin
      for (int unsigned held = 1; held <= ING_CARRY; held++) begin
        if (pos == 3'(held) && i + held >= ING_CARRY) begin
          carry[8*i+:8] = ch[8*(i+held-ING_CARRY)+:8];
        end
      end
    end
    return carry;
  endfunction

  logic [8*ING_CARRY-1:0] next_carry_r;

  always_ff @(posedge i_clk) begin
    if (take && forward) begin
      next_state_r <= i_wb_state;
      next_carry_r <= align(i_wb_state.parse.pos[2:0], i_wb_state.parse.ch);
    end else if (read_r) begin
      next_state_r <= ram_rdata;
      next_carry_r <= align(ram_rdata.parse.pos[2:0], ram_rdata.parse.ch);
    end
  end

  assign o_next_valid  = next_valid_r && next_ready_r;
  assign o_next_bypass = next_bypass_r;
  assign o_next_state  = next_state_r;
  assign o_next_carry  = next_carry_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    assert (CONNS >= 2 && CONNS <= (1 << CONN_ID_W))
    else $fatal(1, "ero_rx_ingress_state: CONNS %0d not supported", CONNS);
  end

  a_take_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_next_take |-> o_next_valid);

  a_read_port_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) read |-> !sweep_r && !i_wb_valid);

  a_no_stale_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) read |-> !hazard);

  a_read_lands :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) read |=> next_valid_r && !next_ready_r);

  a_no_wb_during_sweep :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sweep_r |-> !i_wb_valid);

  a_seg_conn_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_seg_valid |-> int'(i_seg_conn) < CONNS);

  a_wb_conn_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wb_valid |-> int'(i_wb_conn) < CONNS);
`endif

endmodule
