// Credit checks of the receive credit engine, bound into ero_rx_buf_credit.
module fv_ero_rx_buf_credit_check
  import ero_pkg::*;
#(
    parameter int CONNS = 4,
    parameter int RXBUF_BYTES = 2048,
    parameter int GHOST_W = 32,  // byte counts since the enable
    localparam int CONN_A_W = $clog2(CONNS),
    localparam int RES_W = CREDIT_W + 1,
    localparam int POS_W = CREDIT_W + 1,
    localparam int CELLS_W = 14
) (
    input logic i_clk,
    input logic i_rst_n,

    // Ports of the engine
    input logic                   i_cfg_valid,
    input cfg_wr_t                i_cfg,
    input logic                   i_chunk_event_valid,
    input logic    [CONN_A_W-1:0] i_chunk_event_conn,
    input logic    [   RES_W-1:0] i_chunk_event_arrived,
    input logic    [   RES_W-1:0] i_chunk_event_freed,
    input logic    [   RES_W-1:0] i_chunk_event_retired,
    input logic                   i_chunk_event_close,
    input logic                   i_chunk_event_fence,
    input logic    [   RES_W-1:0] i_chunk_event_released,
    input logic    [   POS_W-1:0] i_chunk_event_position,
    input logic                   i_drain_event_valid,
    input logic    [CONN_A_W-1:0] i_drain_event_conn,
    input logic    [ CELLS_W-1:0] i_drain_event_cells,
    input logic                   i_drain_event_flush,
    input logic                   o_rxcr_valid,
    input logic                   i_rxcr_ready,
    input credit_t                o_rxcr,

    // State written back by the engine's last stage, and its pool
    input logic                       i_write_valid,
    input logic        [CONN_A_W-1:0] i_write_conn,
    input logic        [   RES_W-1:0] i_write_reserved,
    input logic        [CREDIT_W-1:0] i_write_share,
    input logic        [CREDIT_W-1:0] i_write_guar,
    input logic        [CREDIT_W-1:0] i_write_cap,
    input logic                       i_write_enable,
    input logic                       i_write_closed,
    input logic                       i_write_fenced,
    input logic                       i_grant_valid,     // a grant enters the rxcr queue
    input logic        [CONN_A_W-1:0] i_grant_conn,
    input logic signed [   RES_W+1:0] i_pool,
    input logic                       i_rise_valid,      // a message raises all-arrived
    input logic        [CONN_A_W-1:0] i_rise_conn,
    input logic        [   POS_W-1:0] i_rise_end,
    input logic                       i_close_valid,     // a close reaches the engine's S2
    input logic        [CONN_A_W-1:0] i_close_conn,
    input logic                       i_settled,         // no event in flight
    input logic                       i_idle             // no event or grant in flight
);

  localparam int TOTAL = RXBUF_BYTES - 2 * CELL_BYTES * CONNS;

  typedef logic [GHOST_W-1:0] ghost_t;
  typedef logic [31:0] wide_t;  // engine quantities, compared at full width

  // PORT GHOSTS
  // Counted per connection from its enable: credit taken on rxcr, bytes arrived, bytes freed
  // (freed at once, drained list ends, released tail bytes and drained cells) and bytes retired.
  // A grant offered on rxcr when the close reaches the engine is kept: it may still leave, but
  // it belongs to the closed life and the close retires its bytes.
  ghost_t [CONNS-1:0] granted;
  ghost_t [CONNS-1:0] arrived;
  ghost_t [CONNS-1:0] freed;
  ghost_t [CONNS-1:0] retired;
  logic [CONNS-1:0] enabled;
  logic [CONNS-1:0] closed;
  logic [CONNS-1:0] marked;  // fence marker or flush seen
  logic [CONNS-1:0] flushed;
  logic [CONNS-1:0] stopped;  // fenced or closed, and seen so with nothing in flight
  logic [CONNS-1:0][CREDIT_W-1:0] guar;
  logic [CONNS-1:0][CREDIT_W-1:0] cap;
  ghost_t [CONNS-1:0] kept;
  logic [CONNS-1:0] kept_left;  // the kept grant has been taken on rxcr
  logic [CONNS-1:0] after_close;  // the close has reached S2, up to the next enable
  logic [CONNS-1:0] shut;  // disabled after the close with no grant on rxcr, up to the enable
  logic [CONNS-1:0][POS_W-1:0] position;  // of the connection's newest chunk event

  // ENGINE STATE
  // The engine's reservation, share and flags as its last stage wrote them
  logic [CONNS-1:0][RES_W-1:0] reserved;
  logic [CONNS-1:0][CREDIT_W-1:0] share;
  logic [CONNS-1:0][CREDIT_W-1:0] state_guar;
  logic [CONNS-1:0][CREDIT_W-1:0] state_cap;
  logic [CONNS-1:0] state_enable;
  logic [CONNS-1:0] state_closed;
  logic [CONNS-1:0] state_fenced;
  wide_t alloc_total;

  function automatic wide_t alloc_of(input logic enable, input logic [RES_W-1:0] reserve,
                                     input logic [CREDIT_W-1:0] part);
    return (enable && RES_W'(part) > reserve) ? wide_t'(part) : wide_t'(reserve);
  endfunction

  logic [CONNS-1:0] cfg_enabling;

  always_comb begin
    for (int conn = 0; conn < CONNS; conn++) begin
      cfg_enabling[conn] = i_cfg_valid && int'(i_cfg.conn) == conn && i_cfg.mode.enable &&
          !enabled[conn];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      enabled <= '0;
      closed <= '0;
      marked <= '0;
      flushed <= '0;
      stopped <= '0;
      state_enable <= '0;
      state_closed <= '0;
      state_fenced <= '0;
      alloc_total <= '0;
      kept_left <= '0;
      after_close <= '0;
      shut <= '0;
      position <= '0;
      for (int conn = 0; conn < CONNS; conn++) begin
        granted[conn] <= '0;
        arrived[conn] <= '0;
        freed[conn] <= '0;
        retired[conn] <= '0;
        guar[conn] <= '0;
        cap[conn] <= '0;
        kept[conn] <= '0;
        reserved[conn] <= '0;
        share[conn] <= '0;
        state_guar[conn] <= '0;
        state_cap[conn] <= '0;
      end
    end else begin
      for (int conn = 0; conn < CONNS; conn++) begin
        ghost_t granted_next;
        ghost_t arrived_next;
        ghost_t freed_next;
        ghost_t retired_next;
        ghost_t kept_now;
        logic   kept_left_now;
        granted_next = granted[conn];
        arrived_next = arrived[conn];
        freed_next   = freed[conn];
        retired_next = retired[conn];

        // Configuration. A disable is clean when the close reached S2 before it and no grant of
        // the connection is on rxcr, as the register block ensures.
        if (i_cfg_valid && int'(i_cfg.conn) == conn) begin
          enabled[conn] <= i_cfg.mode.enable;
          guar[conn] <= i_cfg.mode.guar;
          cap[conn] <= i_cfg.mode.cap;
          shut[conn] <= !i_cfg.mode.enable && after_close[conn] &&
              !(o_rxcr_valid && int'(o_rxcr.conn) == conn);
        end
        // Kept grants, the grant offered on rxcr in the cycle the close reaches S2
        kept_now = kept[conn];
        kept_left_now = kept_left[conn];
        if (i_close_valid && int'(i_close_conn) == conn) begin
          kept_now = (o_rxcr_valid && int'(o_rxcr.conn) == conn) ? ghost_t'(o_rxcr.bytes) : '0;
          kept_left_now = 1'b0;
          after_close[conn] <= 1'b1;
        end
        if (cfg_enabling[conn]) begin
          kept_now = '0;
        end
        if (o_rxcr_valid && i_rxcr_ready && int'(o_rxcr.conn) == conn &&
            (after_close[conn] || (i_close_valid && int'(i_close_conn) == conn))) begin
          kept_left_now = 1'b1;
        end
        kept[conn] <= kept_now;
        kept_left[conn] <= kept_left_now;
        if (cfg_enabling[conn]) after_close[conn] <= 1'b0;

        if (cfg_enabling[conn]) begin
          granted_next = '0;
          arrived_next = '0;
          freed_next   = '0;
          retired_next = '0;
          closed[conn]  <= 1'b0;
          marked[conn]  <= 1'b0;
          flushed[conn] <= 1'b0;
          stopped[conn] <= 1'b0;
        end

        // Grants taken and events given
        if (o_rxcr_valid && i_rxcr_ready && int'(o_rxcr.conn) == conn) begin
          granted_next += ghost_t'(o_rxcr.bytes);
        end
        if (i_chunk_event_valid && int'(i_chunk_event_conn) == conn) begin
          arrived_next += ghost_t'(i_chunk_event_arrived);
          freed_next += ghost_t'(i_chunk_event_freed) + ghost_t'(i_chunk_event_released);
          retired_next += ghost_t'(i_chunk_event_retired);
          position[conn] <= i_chunk_event_position;
          if (i_chunk_event_close) closed[conn] <= 1'b1;
          if (i_chunk_event_fence) marked[conn] <= 1'b1;
        end
        if (i_drain_event_valid && int'(i_drain_event_conn) == conn) begin
          freed_next += ghost_t'(i_drain_event_cells) * ghost_t'(CELL_BYTES);
          if (i_drain_event_flush) begin
            flushed[conn] <= 1'b1;
            marked[conn]  <= 1'b1;
          end
        end
        if (i_idle && (closed[conn] || marked[conn]) && !cfg_enabling[conn]) begin
          stopped[conn] <= 1'b1;
        end

        granted[conn] <= granted_next;
        arrived[conn] <= arrived_next;
        freed[conn]   <= freed_next;
        retired[conn] <= retired_next;
      end

      // Engine state
      if (i_write_valid) begin
        reserved[i_write_conn] <= i_write_reserved;
        share[i_write_conn] <= i_write_share;
        state_guar[i_write_conn] <= i_write_guar;
        state_cap[i_write_conn] <= i_write_cap;
        state_enable[i_write_conn] <= i_write_enable;
        state_closed[i_write_conn] <= i_write_closed;
        state_fenced[i_write_conn] <= i_write_fenced;
        alloc_total <= alloc_total + alloc_of(
            i_write_enable, i_write_reserved, i_write_share
        ) - alloc_of(
            state_enable[i_write_conn], reserved[i_write_conn], share[i_write_conn]
        );
      end
    end
  end

  // PROPERTIES
  // Each property is one clocked expression, which both the simulator and the proof take.
  logic started;

  always_ff @(posedge i_clk) begin
    started <= i_rst_n;
  end

  // The pool is never overdrawn, reservations and unreserved shares fit the buffer less the cells
  // set aside, and with nothing in flight the pool holds exactly the rest.
  a_pool_not_overdrawn :
  assert property (@(posedge i_clk) !started || !i_rst_n || i_pool >= 0);

  a_allocation_fits :
  assert property (@(posedge i_clk) !started || !i_rst_n || alloc_total <= wide_t'(TOTAL));

  a_pool_holds_rest :
  assert property (@(posedge i_clk)
      !started || !i_rst_n || !i_idle || alloc_total + wide_t'(i_pool) == wide_t'(TOTAL));

  // Nothing is granted to a connection whose state is fenced, closed or disabled.
  a_grant_only_active :
  assert property (@(posedge i_clk)
      !started || !i_rst_n || !i_grant_valid || !i_write_valid || i_grant_conn != i_write_conn ||
      (i_write_enable && !i_write_closed && !i_write_fenced));

  // A message that raises all-arrived carries the list positions of the connection's newest chunk
  // event. No later event can have moved them, because its bytes would still be outstanding.
  a_rise_end :
  assert property (@(posedge i_clk)
      !started || !i_rst_n || !i_rise_valid || i_rise_end == position[i_rise_conn]);

  for (genvar conn = 0; conn < CONNS; conn++) begin : g_conn
    ghost_t owed;  // granted minus freed and retired, with the close retiring what never came

    assign owed = (closed[conn] ? arrived[conn] : granted[conn]) - freed[conn] - retired[conn];

    // Conservation, judged when nothing of any connection is in flight
    a_conservation :
    assert property (@(posedge i_clk)
        !started || !i_rst_n || !i_idle || wide_t'(reserved[conn]) == wide_t'(owed));

    // No enabled connection's reservation exceeds its G + K, as the engine holds them. The unit
    // testbench disables a connection with G and K of zero while its tail bytes are still
    // reserved, which the mode table would refuse.
    a_within_cap :
    assert property (@(posedge i_clk)
        !started || !i_rst_n || !state_enable[conn] ||
        wide_t'(reserved[conn]) <= wide_t'(state_guar[conn]) + wide_t'(state_cap[conn]));

    // The engine's flags, G and K follow the port once everything has been applied.
    a_flags_follow :
    assert property (@(posedge i_clk)
        !started || !i_rst_n || !i_idle || (state_closed[conn] == closed[conn] &&
        state_fenced[conn] == marked[conn] && state_enable[conn] == enabled[conn] &&
        (!enabled[conn] || (state_guar[conn] == guar[conn] && state_cap[conn] == cap[conn]))));

    // Unused credit stays reserved through a fence until the close retires it.
    a_unused_kept :
    assert property (@(posedge i_clk)
        !started || !i_rst_n || !i_idle || closed[conn] ||
        wide_t'(reserved[conn]) >= wide_t'(granted[conn] - arrived[conn]));

    // No credit leaves on rxcr once the fence or close has been applied, up to the next enable.
    a_nothing_after_stop :
    assert property (@(posedge i_clk)
        !started || !i_rst_n || !stopped[conn] || !(o_rxcr_valid && i_rxcr_ready &&
        o_rxcr.conn == CONN_ID_W'(conn)));

    // After the flush and the close, a connection whose bytes have all been freed or discarded
    // holds nothing, even while its kept grant waits on rxcr.
    a_empty_after_fence_and_close :
    assert property (@(posedge i_clk)
        !started || !i_rst_n || !i_settled || !(flushed[conn] && closed[conn]) ||
        arrived[conn] != freed[conn] + retired[conn] || reserved[conn] == '0);

    // A new life starts with no byte of the last one reserved but its unread records.
    a_kept_is_retired :
    assert property (@(posedge i_clk)
        !started || !i_rst_n || !cfg_enabling[conn] || !closed[conn] || !i_settled ||
        wide_t'(reserved[conn]) == wide_t'(arrived[conn] - freed[conn] - retired[conn]));

    // After the close only the grant offered at that moment may leave, and after a clean disable
    // none is offered until the next enable.
    a_none_while_shut :
    assert property (@(posedge i_clk)
        !started || !i_rst_n || !shut[conn] || !(o_rxcr_valid && int'(o_rxcr.conn) == conn));

    a_only_kept_after_close :
    assert property (@(posedge i_clk)
        !started || !i_rst_n || !after_close[conn] || cfg_enabling[conn] ||
        !(o_rxcr_valid && i_rxcr_ready && int'(o_rxcr.conn) == conn) ||
        (!kept_left[conn] && ghost_t'(o_rxcr.bytes) == kept[conn]));
  end

endmodule
