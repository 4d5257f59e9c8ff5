// Event queues and admission of the receive credit engine.
module ero_rx_buf_admit
  import ero_pkg::*;
#(
    parameter int CONNS = 1024,
    localparam int CONN_A_W = $clog2(CONNS),
    localparam int RES_W = CREDIT_W + 1,
    localparam int POS_W = CREDIT_W + 1,
    localparam int CELLS_W = 14
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_init_valid,

    input  logic    i_cfg_valid,
    input  cfg_wr_t i_cfg,
    output logic    o_cfg_ready,

    input  logic                i_chunk_event_valid,
    input  logic [CONN_A_W-1:0] i_chunk_event_conn,
    input  logic [   RES_W-1:0] i_chunk_event_arrived,
    input  logic [   RES_W-1:0] i_chunk_event_freed,
    input  logic [   RES_W-1:0] i_chunk_event_retired,
    input  logic                i_chunk_event_close,
    input  logic                i_chunk_event_fence,
    input  logic [   RES_W-1:0] i_chunk_event_released,
    input  logic [   POS_W-1:0] i_chunk_event_position,
    output logic                o_chunk_event_room,

    input  logic                i_drain_event_valid,
    input  logic [CONN_A_W-1:0] i_drain_event_conn,
    input  logic [ CELLS_W-1:0] i_drain_event_cells,
    input  logic                i_drain_event_flush,
    output logic                o_drain_event_room,

    input  logic                i_wait_valid,  // head of the wait queue
    input  logic [CONN_A_W-1:0] i_wait_conn,
    output logic                o_wait_pop,
    input  logic                i_pool_open,   // the pool holds bytes to serve a waiter

    input logic                     i_room_msg,    // the message queue takes the event's output
    input logic                     i_room_reset,  // the list reset queue does
    input logic                     i_room_grant,  // the grant queue does
    input logic [4:0]               i_busy_valid,  // events in the engine's stages S1 to S4
    input logic [4:0][CONN_A_W-1:0] i_busy_conn,

    output logic                o_event_valid,
    output logic [         1:0] o_event_kind,
    output logic [CONN_A_W-1:0] o_event_conn,
    output logic [   RES_W-1:0] o_event_arrived,
    output logic [   RES_W-1:0] o_event_freed,
    output logic [   RES_W-1:0] o_event_retired,
    output logic [   RES_W-1:0] o_event_released,
    output logic [   POS_W-1:0] o_event_position,
    output logic                o_event_close,
    output logic                o_event_fence,
    output logic                o_event_flush,
    output logic                o_event_enable,
    output logic [CREDIT_W-1:0] o_event_guar,
    output logic [CREDIT_W-1:0] o_event_cap
);

  localparam int CFG_DEPTH = 4;
  localparam int CFG_W = CONN_A_W + 1 + 2 * CREDIT_W;
  localparam int CHUNK_FLAGS = 2;
  // The chunk queue absorbs the events of other connections while the head waits for an event
  // of its own connection to leave the pipeline, so the write side does not stall on it.
  localparam int CHUNK_DEPTH = 8;
  localparam int DRAIN_DEPTH = 4;
  localparam int CHUNK_COUNT_W = $clog2(CHUNK_DEPTH + 1);
  localparam int DRAIN_COUNT_W = $clog2(DRAIN_DEPTH + 1);

  typedef enum logic [1:0] {
    EV_CFG   = 2'd0,
    EV_CHUNK = 2'd1,
    EV_DRAIN = 2'd2,
    EV_SERVE = 2'd3
  } event_kind_e;

  typedef struct packed {
    logic                valid;
    event_kind_e         kind;
    logic [CONN_A_W-1:0] conn;
    logic [RES_W-1:0]    arrived;
    logic [RES_W-1:0]    freed;
    logic [RES_W-1:0]    retired;
    logic [RES_W-1:0]    released;
    logic [POS_W-1:0]    position;
    logic                close;
    logic                fence;
    logic                flush;
    logic                enable;
    logic [CREDIT_W-1:0] guar;
    logic [CREDIT_W-1:0] cap;
  } event_t;

  // EVENT QUEUES
  logic cfg_valid;
  logic cfg_pop;
  logic [CFG_W-1:0] cfg_data;
  logic cfg_push_ready;
  logic [$clog2(CFG_DEPTH+1)-1:0] cfg_count;
  logic cfg_empty;
  logic cfg_full;
  logic [CONN_A_W-1:0] cfg_conn;
  logic cfg_chunk_queued;  // a close or marker event of the connection is queued
  logic cfg_drain_queued;  // a flush event of the connection is queued
  logic cfg_enable;
  logic [CREDIT_W-1:0] cfg_guar;
  logic [CREDIT_W-1:0] cfg_cap;

  logic chunk_valid;
  logic chunk_pop;
  logic [CONN_A_W-1:0] chunk_conn;
  logic [4*RES_W-1:0] chunk_fields;
  logic [CHUNK_FLAGS-1:0] chunk_flags;
  logic [POS_W-1:0] chunk_position;
  logic [CHUNK_COUNT_W-1:0] chunk_count;

  logic drain_valid;
  logic drain_pop;
  logic [CONN_A_W-1:0] drain_conn;
  logic [CELLS_W-1:0] drain_cells;
  logic [DRAIN_COUNT_W-1:0] drain_count;
  logic drain_flags;
  logic drain_last;


  ero_fifo #(
      .WIDTH(CFG_W),
      .DEPTH(CFG_DEPTH)
  ) u_cfg_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_cfg_valid),
      .o_ready(cfg_push_ready),
      .i_data ({i_cfg.conn[CONN_A_W-1:0], i_cfg.mode.enable, i_cfg.mode.guar, i_cfg.mode.cap}),
      .o_valid(cfg_valid),
      .i_ready(cfg_pop),
      .o_data (cfg_data),
      .o_count(cfg_count),
      .o_empty(cfg_empty),
      .o_full (cfg_full)
  );

  assign {cfg_conn, cfg_enable, cfg_guar, cfg_cap} = cfg_data;

  ero_rx_buf_merge_fifo #(
      .KEY_W  (CONN_A_W),
      .FIELDS (4),
      .FIELD_W(RES_W),
      .FLAGS  (CHUNK_FLAGS),
      .LAST_W (POS_W),
      .DEPTH  (CHUNK_DEPTH)
  ) u_chunk_queue (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_chunk_event_valid),
      .i_key(i_chunk_event_conn),
      .i_fields({
        i_chunk_event_arrived, i_chunk_event_freed, i_chunk_event_retired, i_chunk_event_released
      }),
      .i_flags({i_chunk_event_close, i_chunk_event_fence}),
      .i_last(i_chunk_event_position),
      .o_room(o_chunk_event_room),
      .o_valid(chunk_valid),
      .i_ready(chunk_pop),
      .o_key(chunk_conn),
      .o_fields(chunk_fields),
      .o_flags(chunk_flags),
      .o_last(chunk_position),
      .o_count(chunk_count),
      .i_probe_key(cfg_conn),
      .o_probe_hit(cfg_chunk_queued)
  );

  ero_rx_buf_merge_fifo #(
      .KEY_W  (CONN_A_W),
      .FIELDS (1),
      .FIELD_W(CELLS_W),
      .FLAGS  (1),
      .LAST_W (1),
      .DEPTH  (DRAIN_DEPTH)
  ) u_drain_queue (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_valid (i_drain_event_valid),
      .i_key   (i_drain_event_conn),
      .i_fields(i_drain_event_cells),
      .i_flags (i_drain_event_flush),
      .i_last(1'b0),
      .o_room  (o_drain_event_room),
      .o_valid (drain_valid),
      .i_ready (drain_pop),
      .o_key   (drain_conn),
      .o_fields(drain_cells),
      .o_flags (drain_flags),
      .o_last(drain_last),
      .o_count (drain_count),
      .i_probe_key(cfg_conn),
      .o_probe_hit(cfg_drain_queued)
  );

  event_t event_out;

  // ADMISSION
  // An event enters only when no event of its connection sits in S1 to S4 of the engine, so the
  // one write it can miss is the one made in its own read cycle. Configuration writes never
  // grant, so they need room only in the message and list reset queues. Only they fill the list
  // reset queue, and no other event waits for it, because the write side takes a reset only as
  // its pipeline advances, which can need room in the chunk queue. A write that enables waits
  // while a close, fence marker or flush event of its connection is queued, so an enable never
  // overtakes the events that end the connection's previous life. Other events and every disable
  // may pass.
  logic [3:0] busy_match;
  logic cfg_ok;
  logic chunk_ok;
  logic drain_ok;
  logic serve_ok;
  logic [1:0] turn_r;
  logic [1:0] pick;
  logic pick_valid;


  function automatic logic conn_busy(input logic [CONN_A_W-1:0] conn, input logic [4:0] valid,
                                     input logic [4:0][CONN_A_W-1:0] conns);
    logic busy;
    busy = 1'b0;
    for (int stage = 0; stage < 5; stage++) begin
      busy = busy || (valid[stage] && conns[stage] == conn);
    end
    return busy;
  endfunction

  assign cfg_ok = cfg_valid && i_room_msg && i_room_reset && !conn_busy(
      cfg_conn, i_busy_valid, i_busy_conn
  ) && !(cfg_enable && (cfg_chunk_queued || cfg_drain_queued));
  assign chunk_ok = chunk_valid && i_room_msg && i_room_grant && !conn_busy(
      chunk_conn, i_busy_valid, i_busy_conn
  );
  assign drain_ok = drain_valid && i_room_msg && i_room_grant && !conn_busy(
      drain_conn, i_busy_valid, i_busy_conn
  );
  assign serve_ok = i_wait_valid && i_pool_open && i_room_msg && i_room_grant && !conn_busy(
      i_wait_conn, i_busy_valid, i_busy_conn
  );
  assign busy_match = {serve_ok, drain_ok, chunk_ok, cfg_ok};

  // Configuration first, then the other three in turn
  always_comb begin
    logic [1:0] candidate;
    pick = EV_CFG;
    pick_valid = 1'b0;
    candidate = EV_CHUNK;
    if (cfg_ok) begin
      pick = EV_CFG;
      pick_valid = 1'b1;
    end else begin
      for (int step = 0; step < 3; step++) begin
        candidate = 2'(1 + (int'(turn_r) + step) % 3);
        if (!pick_valid && busy_match[candidate]) begin
          pick = candidate;
          pick_valid = 1'b1;
        end
      end
    end
  end

  assign cfg_pop = pick_valid && !i_init_valid && pick == EV_CFG;
  assign chunk_pop = pick_valid && !i_init_valid && pick == EV_CHUNK;
  assign drain_pop = pick_valid && !i_init_valid && pick == EV_DRAIN;
  assign o_wait_pop = pick_valid && !i_init_valid && pick == EV_SERVE;

  always_comb begin
    event_out = '0;
    event_out.valid = pick_valid && !i_init_valid;
    event_out.kind = event_kind_e'(pick);
    case (pick)
      EV_CFG: begin
        event_out.conn = cfg_conn;
        event_out.enable = cfg_enable;
        event_out.guar = cfg_guar;
        event_out.cap = cfg_cap;
      end
      EV_CHUNK: begin
        event_out.conn = chunk_conn;
        {event_out.arrived, event_out.freed, event_out.retired, event_out.released} = chunk_fields;
        {event_out.close, event_out.fence} = chunk_flags;
        event_out.position = chunk_position;
      end
      EV_DRAIN: begin
        event_out.conn  = drain_conn;
        event_out.freed = RES_W'({drain_cells, 6'd0});
        // A flush fences the connection's credit itself, because the marker's event may still
        // wait in the chunk queue.
        event_out.flush = drain_flags;
        event_out.fence = drain_flags;
      end
      default: begin
        event_out.conn = i_wait_conn;
      end
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      turn_r <= '0;
    end else if (pick_valid && pick != EV_CFG) begin
      turn_r <= (pick == EV_SERVE) ? 2'd0 : pick;
    end
  end

  assign o_event_valid = event_out.valid;
  assign o_event_kind = event_out.kind;
  assign o_event_conn = event_out.conn;
  assign o_event_arrived = event_out.arrived;
  assign o_event_freed = event_out.freed;
  assign o_event_retired = event_out.retired;
  assign o_event_released = event_out.released;
  assign o_event_position = event_out.position;
  assign o_event_close = event_out.close;
  assign o_event_fence = event_out.fence;
  assign o_event_flush = event_out.flush;
  assign o_event_enable = event_out.enable;
  assign o_event_guar = event_out.guar;
  assign o_event_cap = event_out.cap;
  assign o_cfg_ready = cfg_push_ready;

  logic unused_queue_status;
  assign unused_queue_status = ^{cfg_count, cfg_empty, cfg_full, chunk_count, drain_count,
                                 drain_last};

  // ASSERTIONS
`ifndef SYNTHESIS
  a_one_pop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {cfg_pop, chunk_pop, drain_pop, o_wait_pop}
  ));

  a_event_not_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_event_valid |-> !conn_busy(
      o_event_conn, i_busy_valid, i_busy_conn
  ));
`endif

endmodule
