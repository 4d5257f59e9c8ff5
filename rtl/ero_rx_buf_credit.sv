// Receive credit engine: reservations, guaranteed shares, the shared pool and its wait queue.
module ero_rx_buf_credit
  import ero_pkg::*;
#(
    parameter int CONNS = 1024,
    parameter int RXBUF_BYTES = 262144,
    localparam int CONN_A_W = $clog2(CONNS),
    localparam int RES_W = CREDIT_W + 1,
    localparam int POS_W = CREDIT_W + 1,
    localparam int CELLS_W = 14
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic                i_init_valid,
    input logic [CONN_A_W-1:0] i_init_index,

    input  logic    i_cfg_valid,
    output logic    o_cfg_ready,
    input  cfg_wr_t i_cfg,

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

    output logic    o_rxcr_valid,
    input  logic    i_rxcr_ready,
    output credit_t o_rxcr,

    output logic                o_msg_valid,
    input  logic                i_msg_ready,
    output logic [CONN_A_W-1:0] o_msg_conn,
    output logic                o_msg_all_arrived,
    output logic                o_msg_need_reset,
    output logic [   POS_W-1:0] o_msg_arrived_end,  // list positions summed, when the flag rises

    output logic                o_reset_valid,
    input  logic                i_reset_ready,
    output logic [CONN_A_W-1:0] o_reset_conn,

    output logic [31:0] o_reserved_total,

    // A close flag applied to the connection's credit
    output logic                o_close_valid,
    output logic [CONN_A_W-1:0] o_close_conn
);

  // The buffer sets aside two cells per connection for partly filled cells, so reservations and
  // guaranteed shares together never exceed TOTAL.
  localparam int POOL_W = RES_W + 2;
  localparam int TOTAL = RXBUF_BYTES - 2 * CELL_BYTES * CONNS;
  localparam int GRANT_DEPTH = 16;
  localparam int GRANT_COUNT_W = $clog2(GRANT_DEPTH + 1);
  localparam int MSG_DEPTH = 10;
  localparam int MSG_W = CONN_A_W + 2 + POS_W;
  localparam int MSG_COUNT_W = $clog2(MSG_DEPTH + 1);
  localparam int INFLIGHT_LIMIT = 5;  // entries kept free for the events on their way to S5

  // The codes of ero_rx_buf_admit's event kind
  typedef enum logic [1:0] {
    EV_CFG   = 2'd0,
    EV_CHUNK = 2'd1,
    EV_DRAIN = 2'd2,
    EV_SERVE = 2'd3
  } event_kind_e;

  typedef struct packed {
    logic [RES_W-1:0]    reserved;     // granted, not yet freed or retired
    logic [RES_W-1:0]    outstanding;  // granted, not yet arrived
    logic [CREDIT_W-1:0] guar;
    logic [CREDIT_W-1:0] cap;
    logic [CREDIT_W-1:0] share;        // part of the guaranteed share set aside so far
    logic                enable;
    logic                closed;
    logic                fenced;
    logic                queued;       // in the wait queue
    logic                demand;       // freed bytes are waiting to be lent again from the pool
    logic [RES_W-1:0]    alloc;        // bytes set aside: the reservation or the share if larger
  } conn_state_t;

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
    logic                flush;     // the drain freed the lists of a fenced connection
    logic                enable;
    logic [CREDIT_W-1:0] guar;
    logic [CREDIT_W-1:0] cap;
  } event_t;

  // Part one of the update, everything that does not depend on the pool
  typedef struct packed {
    logic                     valid;
    logic                     is_serve;
    logic                     is_cfg;
    logic [CONN_A_W-1:0]      conn;
    conn_state_t              old_state;
    logic [RES_W-1:0]         reserved;
    logic [RES_W-1:0]         outstanding;
    logic [CREDIT_W-1:0]      guar;
    logic [CREDIT_W-1:0]      cap;
    logic [CREDIT_W-1:0]      share;
    logic                     enable;
    logic                     closed;
    logic                     fenced;
    logic                     may_grant;
    logic                     is_debt;
    logic [RES_W-1:0]         base;         // reservation after the own share is refilled
    logic signed [POOL_W-1:0] released;     // returned to the pool
    logic [RES_W-1:0]         amount_lend;  // wanted from the pool when lending is open
    logic [RES_W-1:0]         amount_shut;  // wanted from the pool when lending is closed
    logic signed [POOL_W-1:0] rest_lend;    // released minus amount_lend
    logic signed [POOL_W-1:0] rest_shut;
    logic                     need_reset;
    logic                     may_lend;     // the event may lend from the pool
    logic                     demand;
    logic [RES_W-1:0]         freed;
    logic [RES_W-1:0]         retired;
    logic                     from_write;   // a chunk event, which carries list positions
    logic [POS_W-1:0]         position;
  } part_t;

  // WAIT QUEUE
  logic cfg_push_ready;
  logic wait_valid;
  logic wait_pop;
  logic [CONN_A_W-1:0] wait_conn;
  logic wait_push;
  logic [CONN_A_W-1:0] wait_push_conn;
  logic wait_push_r;
  logic [CONN_A_W-1:0] wait_push_conn_r;
  logic wait_push_ready;
  logic [CONN_A_W:0] wait_count;
  logic wait_empty;
  logic wait_full;

  // Every connection is queued at most once, so the queue never overflows.
  ero_fifo_ram #(
      .WIDTH(CONN_A_W),
      .DEPTH(CONNS)
  ) u_wait_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(wait_push_r),
      .o_ready(wait_push_ready),
      .i_data (wait_push_conn_r),
      .o_valid(wait_valid),
      .i_ready(wait_pop),
      .o_data (wait_conn),
      .o_count(wait_count),
      .o_empty(wait_empty),
      .o_full (wait_full)
  );

  // PIPELINE REGISTERS
  logic admit_valid;
  logic [1:0] admit_kind;
  logic [CONN_A_W-1:0] admit_conn;
  logic [RES_W-1:0] admit_arrived;
  logic [RES_W-1:0] admit_freed;
  logic [RES_W-1:0] admit_retired;
  logic [RES_W-1:0] admit_released;
  logic [POS_W-1:0] admit_position;
  logic admit_close;
  logic admit_fence;
  logic admit_flush;
  logic admit_enable;
  logic [CREDIT_W-1:0] admit_guar;
  logic [CREDIT_W-1:0] admit_cap;
  event_t s0_event;
  event_t s1_event;
  event_t s2_event;
  conn_state_t s2_state;
  // Every difference is formed against both choices of base in one stage, and the larger base
  // is picked in the next, which keeps each stage to one subtraction.
  typedef struct packed {
    logic                     reserved_wins;
    logic                     active;
    logic [RES_W:0]           debt_by_reserved;
    logic [RES_W:0]           debt_by_share;
    logic [RES_W:0]           lend_by_reserved;
    logic [RES_W:0]           lend_by_share;
    logic signed [POOL_W-1:0] release_by_reserved;
    logic signed [POOL_W-1:0] release_by_share;
    logic signed [POOL_W-1:0] rest_by_guar;
    logic signed [POOL_W-1:0] rest_by_top;
  } choice_t;

  choice_t s3_choice;
  part_t s3b_part;
  choice_t s3b_choice;
  part_t s3_next;

  part_t s3_part;
  part_t s4_part;
  part_t s5_part;
  logic [RES_W-1:0] s5_got;

  logic signed [POOL_W-1:0] pool_r;
  logic signed [POOL_W-1:0] pool_nxt;
  logic [CONN_A_W:0] debt_count_r;
  logic [31:0] reserved_total_r;

  conn_state_t ram_rdata;
  conn_state_t write_state;
  logic write_valid;
  logic [CONN_A_W-1:0] write_conn;
  logic last_write_valid;
  logic [CONN_A_W-1:0] last_write_conn;
  conn_state_t last_write_state;

  // OUTPUT QUEUES
  logic [RES_W-1:0] grant_bytes;

  logic msg_push;
  logic [GRANT_COUNT_W-1:0] grant_count;
  logic reset_push_ready;
  logic [MSG_COUNT_W-1:0] reset_count;
  logic reset_empty;
  logic reset_full;
  logic [MSG_W-1:0] msg_push_data;
  logic msg_push_ready;
  logic [MSG_W-1:0] msg_data;
  logic [MSG_COUNT_W-1:0] msg_count;
  logic msg_empty;
  logic msg_full;

  // ADMISSION
  // The stages whose connection a new event must not share, and the room it needs at the end
  logic room_grant;
  logic room_msg;
  logic room_reset;
  logic [4:0] busy_valid;
  logic [4:0][CONN_A_W-1:0] busy_conn;

  assign busy_valid = {
    s4_part.valid, s3b_part.valid, s3_part.valid, s2_event.valid, s1_event.valid
  };
  assign busy_conn = {s4_part.conn, s3b_part.conn, s3_part.conn, s2_event.conn, s1_event.conn};
  assign room_grant = grant_count <= GRANT_COUNT_W'(GRANT_DEPTH - 3 - INFLIGHT_LIMIT);
  assign room_msg = msg_count <= MSG_COUNT_W'(MSG_DEPTH - 2 - INFLIGHT_LIMIT);
  assign room_reset = reset_count <= MSG_COUNT_W'(MSG_DEPTH - 2 - INFLIGHT_LIMIT);
  assign o_cfg_ready = cfg_push_ready;

  ero_rx_buf_admit #(
      .CONNS(CONNS)
  ) u_admit (
      .i_clk                 (i_clk),
      .i_rst_n               (i_rst_n),
      .i_init_valid          (i_init_valid),
      .i_cfg_valid           (i_cfg_valid),
      .i_cfg                 (i_cfg),
      .o_cfg_ready           (cfg_push_ready),
      .i_chunk_event_valid   (i_chunk_event_valid),
      .i_chunk_event_conn    (i_chunk_event_conn),
      .i_chunk_event_arrived (i_chunk_event_arrived),
      .i_chunk_event_freed   (i_chunk_event_freed),
      .i_chunk_event_retired (i_chunk_event_retired),
      .i_chunk_event_close   (i_chunk_event_close),
      .i_chunk_event_fence   (i_chunk_event_fence),
      .i_chunk_event_released(i_chunk_event_released),
      .i_chunk_event_position(i_chunk_event_position),
      .o_chunk_event_room    (o_chunk_event_room),
      .i_drain_event_valid   (i_drain_event_valid),
      .i_drain_event_conn    (i_drain_event_conn),
      .i_drain_event_cells   (i_drain_event_cells),
      .i_drain_event_flush   (i_drain_event_flush),
      .o_drain_event_room    (o_drain_event_room),
      .i_wait_valid          (wait_valid),
      .i_wait_conn           (wait_conn),
      .o_wait_pop            (wait_pop),
      .i_pool_open           (pool_r > 0),
      .i_room_msg            (room_msg),
      .i_room_reset          (room_reset),
      .i_room_grant          (room_grant),
      .i_busy_valid          (busy_valid),
      .i_busy_conn           (busy_conn),
      .o_event_valid         (admit_valid),
      .o_event_kind          (admit_kind),
      .o_event_conn          (admit_conn),
      .o_event_arrived       (admit_arrived),
      .o_event_freed         (admit_freed),
      .o_event_retired       (admit_retired),
      .o_event_released      (admit_released),
      .o_event_position      (admit_position),
      .o_event_close         (admit_close),
      .o_event_fence         (admit_fence),
      .o_event_flush         (admit_flush),
      .o_event_enable        (admit_enable),
      .o_event_guar          (admit_guar),
      .o_event_cap           (admit_cap)
  );

  always_comb begin
    s0_event = '0;
    s0_event.valid = admit_valid;
    s0_event.kind = event_kind_e'(admit_kind);
    s0_event.conn = admit_conn;
    s0_event.arrived = admit_arrived;
    s0_event.freed = admit_freed;
    s0_event.retired = admit_retired;
    s0_event.released = admit_released;
    s0_event.position = admit_position;
    s0_event.close = admit_close;
    s0_event.fence = admit_fence;
    s0_event.flush = admit_flush;
    s0_event.enable = admit_enable;
    s0_event.guar = admit_guar;
    s0_event.cap = admit_cap;
  end


  // STATE RAM
  ero_ram_1r1w #(
      .DEPTH(CONNS),
      .WIDTH($bits(conn_state_t))
  ) u_state_ram (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_re   (s0_event.valid),
      .i_raddr(s0_event.conn),
      .o_rdata(ram_rdata),
      .i_we   (write_valid),
      .i_waddr(write_conn),
      .i_wdata(write_state)
  );

  // S1 AND S2
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_event.valid <= 1'b0;
      s2_event.valid <= 1'b0;
    end else begin
      s1_event <= s0_event;
      s2_event <= s1_event;
    end
  end

  always_ff @(posedge i_clk) begin
    s2_state <= (last_write_valid && last_write_conn == s1_event.conn) ? last_write_state :
        ram_rdata;
  end

  // S2: ARRIVALS, FREES, CLOSE AND CONFIGURATION
  part_t s2_part;

  always_comb begin
    conn_state_t state;
    logic [RES_W-1:0] outstanding_left;

    state = s2_state;
    outstanding_left = state.outstanding - s2_event.arrived;
    s2_part = '0;
    s2_part.valid = s2_event.valid;
    s2_part.is_serve = s2_event.kind == EV_SERVE;
    s2_part.is_cfg = s2_event.kind == EV_CFG;
    s2_part.conn = s2_event.conn;
    s2_part.old_state = state;
    s2_part.freed = s2_event.freed;
    s2_part.retired = s2_event.retired;
    s2_part.from_write = s2_event.kind == EV_CHUNK;
    s2_part.position = s2_event.position;
    s2_part.closed = state.closed;
    s2_part.fenced = state.fenced || s2_event.fence;
    s2_part.outstanding = outstanding_left;
    s2_part.reserved = state.reserved - s2_event.freed - s2_event.retired;

    // The close flag retires what was granted and will never arrive. A grant still offered on
    // rxcr belongs to the life the close ends, so its bytes are retired here as well.
    if (s2_event.close) begin
      s2_part.reserved = state.reserved - s2_event.freed - s2_event.retired - outstanding_left -
          s2_event.released;
      s2_part.retired = s2_event.retired + outstanding_left;
      s2_part.freed = s2_event.freed + s2_event.released;
      s2_part.outstanding = '0;
      s2_part.closed = 1'b1;
    end

    s2_part.enable = state.enable;
    s2_part.guar = state.guar;
    s2_part.cap = state.cap;
    if (s2_event.kind == EV_CFG) begin
      s2_part.enable = s2_event.enable;
      s2_part.guar = s2_event.guar;
      s2_part.cap = s2_event.cap;
      if (!state.enable && s2_event.enable) begin
        s2_part.closed = 1'b0;
        s2_part.fenced = 1'b0;
        s2_part.need_reset = 1'b1;
        s2_part.demand = 1'b0;
      end
    end
    if (s2_part.enable && state.enable) begin
      s2_part.share = (state.share < s2_part.guar) ? state.share : s2_part.guar;
    end

    // The pool lends only again what a connection frees, or to a connection that waits for it
    // after a free. An enable alone takes nothing beyond the guaranteed share.
    if (!s2_part.need_reset) begin
      s2_part.demand = state.demand || (s2_event.freed != '0 && s2_event.kind != EV_CFG);
    end
    s2_part.may_lend = s2_part.demand && s2_event.kind != EV_CFG;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s3_part.valid <= 1'b0;
    end else begin
      s3_part <= s2_part;
    end
  end

  // S3: WHAT THE POOL MUST GIVE
  // Bytes already reserved count towards the guaranteed share at no cost to the pool, so the
  // share grows to min(G, base) with base = max(reserved, share). What is still owed is G - base,
  // and a cap is lent only when nothing is owed, up to G + K - base.
  always_comb begin
    logic [RES_W-1:0] reserved;
    logic [RES_W-1:0] share;
    logic [RES_W-1:0] guar;
    logic [RES_W-1:0] top;
    logic [RES_W-1:0] old_alloc;

    reserved = s3_part.reserved;
    share = RES_W'(s3_part.share);
    guar = RES_W'(s3_part.guar);
    top = RES_W'(s3_part.guar) + RES_W'(s3_part.cap);
    old_alloc = s3_part.old_state.alloc;
    s3_choice.reserved_wins = reserved > share;
    s3_choice.active = s3_part.enable && !s3_part.closed && !s3_part.fenced;
    s3_choice.debt_by_reserved = {1'b0, guar} - {1'b0, reserved};
    s3_choice.debt_by_share = {1'b0, guar} - {1'b0, share};
    s3_choice.lend_by_reserved = {1'b0, top} - {1'b0, reserved};
    s3_choice.lend_by_share = {1'b0, top} - {1'b0, share};
    s3_choice.release_by_reserved = POOL_W'(old_alloc) - POOL_W'(reserved);
    s3_choice.release_by_share = POOL_W'(old_alloc) - POOL_W'(share);
    s3_choice.rest_by_guar = POOL_W'(old_alloc) - POOL_W'(guar);
    s3_choice.rest_by_top = POOL_W'(old_alloc) - POOL_W'(top);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s3b_part.valid <= 1'b0;
    end else begin
      s3b_part <= s3_part;
    end
    s3b_choice <= s3_choice;
  end

  always_comb begin
    logic [RES_W:0] debt;
    logic [RES_W:0] lend;
    logic wins;

    wins = s3b_choice.reserved_wins;
    debt = wins ? s3b_choice.debt_by_reserved : s3b_choice.debt_by_share;
    lend = wins ? s3b_choice.lend_by_reserved : s3b_choice.lend_by_share;
    s3_next = s3b_part;
    s3_next.base = wins ? s3b_part.reserved : RES_W'(s3b_part.share);
    s3_next.released = (s3b_part.enable && !wins) ? s3b_choice.release_by_share :
        s3b_choice.release_by_reserved;
    s3_next.share = (debt[RES_W] || debt == '0) ? s3b_part.guar : CREDIT_W'(s3_next.base);
    if (!s3b_part.enable) begin
      s3_next.share = '0;
    end
    s3_next.may_grant = s3b_choice.active && !s3b_part.is_cfg;
    s3_next.is_debt = s3b_choice.active && !debt[RES_W] && debt != '0;
    s3_next.amount_shut = '0;
    s3_next.amount_lend = '0;
    s3_next.rest_shut = s3_next.released;
    s3_next.rest_lend = s3_next.released;
    if (s3_next.may_grant && s3_next.is_debt) begin
      s3_next.amount_shut = RES_W'(debt);
      s3_next.amount_lend = RES_W'(debt);
      s3_next.rest_shut   = s3b_choice.rest_by_guar;
      s3_next.rest_lend   = s3b_choice.rest_by_guar;
    end else if (s3_next.may_grant && s3b_part.may_lend && !lend[RES_W] && lend != '0) begin
      s3_next.amount_lend = RES_W'(lend);
      s3_next.rest_lend   = s3b_choice.rest_by_top;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s4_part.valid <= 1'b0;
    end else begin
      s4_part <= s3_next;
    end
  end

  // S4: POOL
  // The loop through the pool is one add and a select. A debt is always served, lending only
  // from the head of the wait queue or while the queue is empty, and never while a guaranteed
  // share is still owed.
  logic lend_open;
  logic use_lend;
  logic signed [POOL_W-1:0] pool_after;
  logic signed [POOL_W-1:0] pool_released;
  logic [RES_W-1:0] got;

  assign lend_open = (s4_part.is_serve || (wait_empty && !wait_push_r)) && debt_count_r == '0;
  assign use_lend = s4_part.is_debt || lend_open;
  assign pool_after = pool_r + (use_lend ? s4_part.rest_lend : s4_part.rest_shut);
  assign pool_released = pool_r + s4_part.released;
  assign got = (pool_after >= 0) ? (use_lend ? s4_part.amount_lend : s4_part.amount_shut) :
      RES_W'(pool_released);

  always_comb begin
    pool_nxt = pool_r;
    if (s4_part.valid) begin
      pool_nxt = (pool_after >= 0) ? pool_after : '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s5_part.valid <= 1'b0;
      pool_r <= POOL_W'(TOTAL);
    end else begin
      s5_part <= s4_part;
      s5_got  <= got;
      pool_r  <= pool_nxt;
    end
  end

  // S5: FINISH AND WRITE
  conn_state_t s5_state;
  logic [RES_W-1:0] s5_reserved;
  logic [CREDIT_W-1:0] s5_share;
  logic s5_want;
  logic s5_queued;
  logic s5_debt_old;
  logic s5_debt_new;
  logic s5_all_arrived_old;
  logic s5_all_arrived_new;

  always_comb begin
    s5_share = s5_part.share;
    s5_reserved = s5_part.reserved;
    if (s5_part.may_grant) begin
      if (s5_part.is_debt) begin
        s5_share = CREDIT_W'(s5_part.base + s5_got);
      end
      s5_reserved = s5_part.base + s5_got;
    end
    grant_bytes = s5_reserved - s5_part.reserved;

    s5_want = s5_part.enable && !s5_part.closed && !s5_part.fenced &&
        (s5_share < s5_part.guar ||
         (s5_part.demand && s5_reserved < RES_W'(s5_share) + RES_W'(s5_part.cap)));
    s5_queued = s5_part.is_serve ? 1'b0 : s5_part.old_state.queued;
    wait_push = s5_part.valid && s5_want && !s5_queued;
    wait_push_conn = s5_part.conn;

    s5_state.reserved = s5_reserved;
    s5_state.outstanding = s5_part.outstanding + grant_bytes;
    s5_state.guar = s5_part.guar;
    s5_state.cap = s5_part.cap;
    s5_state.share = s5_share;
    s5_state.enable = s5_part.enable;
    s5_state.closed = s5_part.closed;
    s5_state.fenced = s5_part.fenced;
    s5_state.queued = s5_queued || wait_push;
    s5_state.demand = s5_part.demand && s5_part.enable && !s5_part.closed && !s5_part.fenced &&
        s5_reserved < RES_W'(s5_share) + RES_W'(s5_part.cap);
    s5_state.alloc = (s5_part.enable && RES_W'(s5_share) > s5_reserved) ? RES_W'(s5_share) :
        s5_reserved;

    s5_debt_old = s5_part.old_state.enable && !s5_part.old_state.closed &&
        !s5_part.old_state.fenced && s5_part.old_state.share < s5_part.old_state.guar;
    s5_debt_new = s5_part.enable && !s5_part.closed && !s5_part.fenced && s5_share < s5_part.guar;
    s5_all_arrived_old = s5_part.old_state.outstanding == '0;
    // Nothing outstanding and no new grant, told without waiting for the sums
    s5_all_arrived_new = s5_part.outstanding == '0 &&
        (!s5_part.may_grant || (s5_got == '0 && s5_part.base == s5_part.reserved));
  end

  always_comb begin
    write_valid = s5_part.valid;
    write_conn  = s5_part.conn;
    write_state = s5_state;
    if (i_init_valid) begin
      write_valid = 1'b1;
      write_conn  = i_init_index;
      write_state = '0;
    end
  end

  // The push into the wait queue is registered, because the decision ends a long sum. The entry
  // is marked queued at once, so the connection is never pushed twice.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wait_push_r <= 1'b0;
    end else begin
      wait_push_r <= wait_push;
    end
    wait_push_conn_r <= wait_push_conn;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_write_valid <= 1'b0;
      debt_count_r <= '0;
      reserved_total_r <= '0;
    end else begin
      if (write_valid) begin
        last_write_valid <= 1'b1;
        last_write_conn  <= write_conn;
        last_write_state <= write_state;
      end
      if (s5_part.valid) begin
        debt_count_r <= debt_count_r + (CONN_A_W + 1)'(s5_debt_new) - (CONN_A_W + 1)'(s5_debt_old);
        reserved_total_r <= reserved_total_r + 32'(s5_reserved) - 32'(s5_part.old_state.reserved);
      end
    end
  end

  assign o_reserved_total = reserved_total_r;

  // CLOSE REPORT
  // Reported once the close has been written back, so a later enable of the connection is
  // applied after it.
  logic close_valid_r;
  logic [CONN_A_W-1:0] close_conn_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      close_valid_r <= 1'b0;
    end else begin
      close_valid_r <= s5_part.valid && s5_part.closed && !s5_part.old_state.closed;
    end
  end

  always_ff @(posedge i_clk) begin
    close_conn_r <= s5_part.conn;
  end

  assign o_close_valid = close_valid_r;
  assign o_close_conn  = close_conn_r;

  logic unused_queue_status;
  assign unused_queue_status = ^{reset_empty, reset_full, wait_count, wait_full, msg_empty, msg_full,
                                 s5_part.is_cfg, s5_part.from_write, s5_part.may_lend,
                                 s5_part.amount_lend,
                                 s5_part.amount_shut,
                                 s5_part.rest_lend,
                                 s5_part.rest_shut, pool_released[POOL_W-1:RES_W]};

  // MESSAGES TO THE READY LOGIC
  // Only an arrival or a close lowers what is outstanding, so the flag rises only on a chunk
  // event. Its list positions go with the message, because the ready logic must not take the
  // flag before those bytes are readable.
  assign msg_push = s5_part.valid && (s5_part.need_reset ||
      s5_all_arrived_old != s5_all_arrived_new);
  assign msg_push_data = {s5_part.conn, s5_all_arrived_new, s5_part.need_reset, s5_part.position};

  ero_fifo #(
      .WIDTH(MSG_W),
      .DEPTH(MSG_DEPTH)
  ) u_msg_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(msg_push),
      .o_ready(msg_push_ready),
      .i_data (msg_push_data),
      .o_valid(o_msg_valid),
      .i_ready(i_msg_ready),
      .o_data (msg_data),
      .o_count(msg_count),
      .o_empty(msg_empty),
      .o_full (msg_full)
  );

  assign {o_msg_conn, o_msg_all_arrived, o_msg_need_reset, o_msg_arrived_end} = msg_data;

  // LIST RESETS
  // An enable restarts the lists of the connection, and the write side passes the reset on to
  // the drain.
  ero_fifo #(
      .WIDTH(CONN_A_W),
      .DEPTH(MSG_DEPTH)
  ) u_reset_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(s5_part.valid && s5_part.need_reset),
      .o_ready(reset_push_ready),
      .i_data (s5_part.conn),
      .o_valid(o_reset_valid),
      .i_ready(i_reset_ready),
      .o_data (o_reset_conn),
      .o_count(reset_count),
      .o_empty(reset_empty),
      .o_full (reset_full)
  );

  // GRANTS

  ero_rx_buf_grants #(
      .CONNS(CONNS),
      .DEPTH(GRANT_DEPTH)
  ) u_grants (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_valid     (s5_part.valid && grant_bytes != '0),
      .i_conn      (s5_part.conn),
      .i_bytes     (grant_bytes),
      .i_drop_valid(s2_event.valid && s2_event.close),
      .i_drop_conn (s2_event.conn),
      .o_rxcr_valid(o_rxcr_valid),
      .i_rxcr_ready(i_rxcr_ready),
      .o_rxcr      (o_rxcr),
      .o_count     (grant_count)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [31:0] granted_total_r;
  logic [31:0] freed_total_r;
  logic [31:0] retired_total_r;
  logic [31:0] alloc_total_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      alloc_total_r <= '0;
    end else if (s4_part.valid) begin
      alloc_total_r <= alloc_total_r + 32'(got) - 32'(s4_part.released);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      granted_total_r <= '0;
      freed_total_r   <= '0;
      retired_total_r <= '0;
    end else if (s5_part.valid) begin
      granted_total_r <= granted_total_r + 32'(grant_bytes);
      freed_total_r   <= freed_total_r + 32'(s5_part.freed);
      retired_total_r <= retired_total_r + 32'(s5_part.retired);
    end
  end

  initial begin
    assert (TOTAL > 0 && CONNS >= 2)
    else $fatal(1, "ero_rx_buf_credit: buffer too small for %0d connections", CONNS);
  end

  a_conservation :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      granted_total_r - freed_total_r - retired_total_r == reserved_total_r);

  a_pool_not_overdrawn :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pool_r >= 0);

  a_pool_accounts_buffer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) alloc_total_r + 32'(pool_r) == (TOTAL));

  a_reserved_within_cap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s5_part.valid && s5_part.may_grant |->
      s5_reserved <= RES_W'(s5_part.guar) + RES_W'(s5_part.cap));

  a_no_grant_when_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s5_part.valid && (s5_part.closed || s5_part.fenced || !s5_part.enable) |->
      grant_bytes == '0);

  a_allocation_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s5_part.valid |->
      32'((s5_state.enable && RES_W'(s5_state.share) > s5_state.reserved) ?
      RES_W'(s5_state.share) : s5_state.reserved) -
      32'((s5_part.old_state.enable &&
      RES_W'(s5_part.old_state.share) > s5_part.old_state.reserved) ?
      RES_W'(s5_part.old_state.share) : s5_part.old_state.reserved) ==
      32'(s5_got) - 32'(s5_part.released));

  a_all_arrived_shortcut :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s5_part.valid |-> s5_all_arrived_new == (s5_state.outstanding == '0));

  a_closed_owes_nothing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s5_part.valid && s5_part.closed |-> s5_state.outstanding == '0);

  a_arrivals_granted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s2_event.valid |-> s2_state.outstanding >= s2_event.arrived);

  a_frees_reserved :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s2_event.valid |-> s2_state.reserved >= s2_event.freed + s2_event.retired +
      (s2_event.close ? s2_state.outstanding - s2_event.arrived + s2_event.released : '0));

  a_cap_fits_credit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_cfg_valid && i_cfg.mode.enable |->
      (CREDIT_W + 1)'(i_cfg.mode.guar) + (CREDIT_W + 1)'(i_cfg.mode.cap) <
      (CREDIT_W + 1)'(2 ** CREDIT_W));

  a_cfg_conn_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_cfg_valid |-> 32'(i_cfg.conn) < (CONNS));

  a_cfg_accepted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_cfg_valid |-> cfg_push_ready);

  a_wait_queue_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wait_push_r |-> wait_push_ready);

  a_reset_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s5_part.valid && s5_part.need_reset |-> reset_push_ready);

  a_msg_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) msg_push |-> msg_push_ready);

  a_rise_from_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s5_part.valid && !s5_all_arrived_old && s5_all_arrived_new |-> s5_part.from_write);

  // Once its lists are flushed and its close has arrived, a connection holds no credit, so a new
  // life never starts with bytes of the last one.
  logic [CONNS-1:0] flushed_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      flushed_r <= '0;
    end else if (s2_event.valid) begin
      if (s2_event.kind == EV_DRAIN && s2_event.flush) begin
        flushed_r[s2_event.conn] <= 1'b1;
      end
      if (s2_part.need_reset) begin
        flushed_r[s2_event.conn] <= 1'b0;
      end
    end
  end

  a_flushed_and_closed_hold_nothing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s2_event.valid && s2_part.need_reset && flushed_r[s2_event.conn] && s2_state.closed |->
      s2_state.reserved == '0);

  a_new_life_owes_nothing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s2_event.valid && s2_part.need_reset && s2_state.closed |-> s2_state.outstanding == '0);

  // A disable is written only while no grant of the connection waits on rxcr, and after the
  // close has dropped its queued grants, so none leaves until the next enable.
  logic [CONNS-1:0] cfg_enabled_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cfg_enabled_r <= '0;
    end else if (i_cfg_valid) begin
      cfg_enabled_r[i_cfg.conn[CONN_A_W-1:0]] <= i_cfg.mode.enable;
    end
  end

  a_disable_meets_no_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_cfg_valid && !i_cfg.mode.enable |-> !(o_rxcr_valid && o_rxcr.conn == i_cfg.conn));

  a_no_grant_while_disabled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rxcr_valid |-> cfg_enabled_r[o_rxcr.conn[CONN_A_W-1:0]]);

  a_no_event_in_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_init_valid |-> !i_chunk_event_valid && !i_drain_event_valid && !i_cfg_valid);
`endif

endmodule
