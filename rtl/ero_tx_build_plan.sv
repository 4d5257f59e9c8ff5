// Transmit planner: walks each job through its connection's PDUs and writes the pieces.
module ero_tx_build_plan
  import ero_pkg::*;
#(
    parameter int CONNS = 1024,
    parameter int POOL = 512,
    parameter int JOBS = 64,
    parameter int JOB_PIECES = 8,
    parameter int JOB_CELLS = 64,
    parameter int JOB_READS = 4,
    parameter int CONN_JOBS = 16,  // jobs of one connection in the table
    parameter int CONN_CELLS = 256,  // landing cells of one connection
    parameter int CONN_READS = 16,  // reads of one connection outstanding
    localparam int CONN_W = $clog2(CONNS),
    localparam int JOB_W = $clog2(JOBS),
    localparam int PIECE_W = $clog2(JOB_PIECES),
    localparam int PIECE_ADDR_W = JOB_W + PIECE_W,
    localparam int CELL_COUNT_W = $clog2(JOB_CELLS + 1),
    localparam int CELL_W = $clog2(JOB_CELLS),
    localparam int READ_COUNT_W = $clog2(JOB_READS + 1),
    localparam int JOB_SUM_W = JOB_W + 1,
    localparam int CELL_SUM_W = 16,
    localparam int READ_SUM_W = 8
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic    i_cfg_valid,
    input cfg_wr_t i_cfg,

    // Jobs from the scheduler
    input  logic                 i_job_valid,
    output logic                 o_job_ready,
    input  logic [CONN_ID_W-1:0] i_job_conn,
    input  logic [         15:0] i_job_bytes,

    // Ready requests from intake
    input  logic                   i_ready_valid,
    input  logic [  CONN_ID_W-1:0] i_ready_conn,
    input  logic [TXB_ENTRY_W-1:0] i_ready_entry,
    output logic                   o_ready_room,

    // Request descriptors
    output logic                       o_desc_re,
    output logic     [TXB_ENTRY_W-1:0] o_desc_entry,
    input  tx_desc_t                   i_desc,

    // Scheduler events
    output logic                 o_work_valid,
    output logic [CONN_ID_W-1:0] o_work_conn,
    output logic                 o_idle_valid,
    output logic [CONN_ID_W-1:0] o_idle_conn,
    output logic                 o_done_valid,
    output logic [CONN_ID_W-1:0] o_done_conn,
    output logic [         15:0] o_done_max,
    output logic [         15:0] o_done_used,

    // Job table
    input  logic                    i_slot_valid,
    input  logic                    i_backlog,
    input  logic [       JOB_W-1:0] i_slot,
    output logic                    o_alloc,
    output logic [       JOB_W-1:0] o_alloc_slot,
    output logic [   CONN_ID_W-1:0] o_alloc_conn,
    output logic [   CONN_ID_W-1:0] o_sum_conn,
    input  logic [   JOB_SUM_W-1:0] i_sum_jobs,
    input  logic [  CELL_SUM_W-1:0] i_sum_cells,
    input  logic [  READ_SUM_W-1:0] i_sum_reads,
    output logic                    o_read_add,
    output logic [       JOB_W-1:0] o_read_add_slot,
    output logic [CELL_COUNT_W-1:0] o_read_add_cells,
    output logic                    o_end,
    output logic [       JOB_W-1:0] o_end_slot,
    output logic [   CONN_ID_W-1:0] o_end_conn,
    output logic [       JOB_W-1:0] o_end_prev,
    output logic [       PIECE_W:0] o_end_pieces,
    output logic                    o_end_block,

    // Pieces
    output logic                         o_piece_we,
    output logic      [PIECE_ADDR_W-1:0] o_piece_addr,
    output tx_piece_t                    o_piece,

    // Payload reads
    output logic                    o_rd_valid,
    input  logic                    i_rd_ready,
    output logic [       JOB_W-1:0] o_rd_slot,
    output logic [      CELL_W-1:0] o_rd_base,
    output logic [CELL_COUNT_W-1:0] o_rd_cells,
    output logic [      ADDR_W-1:0] o_rd_addr,
    output logic [   CONN_ID_W-1:0] o_rd_conn,

    // Fence
    input  logic   [      CONNS-1:0] i_fenced,
    input  logic                     i_drop_valid,          // drop the connection's ready queue
    input  logic   [  CONN_ID_W-1:0] i_drop_conn,
    output logic                     o_drop_taken,
    output logic                     o_drop_done,
    output logic                     o_drop_retire_valid,
    input  logic                     i_drop_retire_ready,
    output logic   [  CONN_ID_W-1:0] o_drop_retire_conn,
    output logic   [TXB_ENTRY_W-1:0] o_drop_retire_entry,
    output logic   [           63:0] o_drop_retire_cookie,
    output wr_op_e                   o_drop_retire_op,

    output logic o_init_done
);

  localparam int EVENT_DEPTH = 8;
  localparam int SWEEP_W = $clog2(CONNS + 1);
  localparam int COUNT_W = TXB_ENTRY_W + 1;


  typedef struct packed {
    logic [TXB_ENTRY_W-1:0] head;       // oldest ready request
    logic [TXB_ENTRY_W-1:0] tail;
    logic [COUNT_W-1:0]     count;      // ready requests not yet wholly planned
    logic [JOB_W-1:0]       last_job;   // the connection's latest job with pieces
    logic [31:0]            data_done;  // request data in the PDUs before the current one
    logic                   active;     // a PDU is in progress
    logic [31:0]            pos;        // planned bytes of the current PDU
    tx_layout_t             layout;     // of the current PDU
  } build_state_t;

  typedef struct packed {
    logic                   drop;   // a queue drop of the fence, not a ready request
    logic [CONN_ID_W-1:0]   conn;
    logic [TXB_ENTRY_W-1:0] entry;
  } ready_event_t;

  // INIT SWEEP
  logic init_r;
  logic [SWEEP_W-1:0] sweep_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      init_r  <= 1'b1;
      sweep_r <= '0;
    end else if (init_r) begin
      sweep_r <= sweep_r + 1'b1;
      init_r  <= sweep_r != SWEEP_W'(CONNS - 1);
    end
  end

  assign o_init_done = !init_r;

  // READY EVENTS
  // A queue drop joins the ready events, so every event of its connection that intake sent before
  // the drop step is queued before the drop flushes the queue. It waits for a cycle without an
  // event and leaves intake its room.
  ready_event_t event_head;
  ready_event_t event_in;
  logic event_valid;
  logic event_pop;
  logic [$clog2(EVENT_DEPTH+1)-1:0] event_count;
  logic drop_push;

  assign drop_push = i_drop_valid && !i_ready_valid && !init_r &&
      int'(event_count) < EVENT_DEPTH - 4;
  assign o_drop_taken = drop_push;
  assign event_in = i_ready_valid ?
      '{drop: 1'b0, conn: i_ready_conn, entry: i_ready_entry} :
      '{drop: 1'b1, conn: i_drop_conn, entry: '0};

  ero_fifo #(
      .WIDTH($bits(ready_event_t)),
      .DEPTH(EVENT_DEPTH)
  ) u_events (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_ready_valid || drop_push),
      .o_ready(),
      .i_data (event_in),
      .o_valid(event_valid),
      .i_ready(event_pop),
      .o_data (event_head),
      .o_count(event_count),
      .o_empty(),
      .o_full ()
  );

  // Intake holds its events while a drop waits, so a stream of events cannot starve the drop.
  assign o_ready_room = int'(event_count) <= EVENT_DEPTH - 3 && !i_drop_valid;

  // FETCH STAGE
  // The fetch register holds the next job or event with its connection's state. A write-back of
  // the same connection while it waits is copied into it, so it never holds a stale state.
  logic f_valid_r;
  logic f_event_r;
  logic f_drop_r;
  logic [CONN_ID_W-1:0] f_conn_r;
  logic [15:0] f_bytes_r;
  logic [TXB_ENTRY_W-1:0] f_entry_r;
  logic f_fresh_r;  // the state RAM shows this entry's read now
  build_state_t f_state_r;
  tx_mode_t f_mode_r;
  build_state_t f_state_now;
  tx_mode_t f_mode_now;
  logic f_take;
  logic f_take_event;
  logic f_move;
  logic [CONN_ID_W-1:0] f_in_conn;

  build_state_t state_rdata;
  tx_mode_t mode_rdata;
  logic wb_valid;
  logic [CONN_ID_W-1:0] wb_conn;
  build_state_t wb_state;
  logic wb_hit_r;
  build_state_t wb_state_r;
  logic sw_valid;  // a state write, the planner's write-back or an event taken in the fetch stage
  logic [CONN_ID_W-1:0] sw_conn;
  build_state_t sw_state;
  logic f_event_done;
  build_state_t f_event_state;

  assign f_take_event = event_valid;
  assign f_take = (!f_valid_r || f_move) && !init_r && (event_valid || i_job_valid);
  assign event_pop = f_take && f_take_event;
  assign o_job_ready = (!f_valid_r || f_move) && !init_r && !event_valid;
  assign f_in_conn = f_take_event ? event_head.conn : i_job_conn;

  always_comb begin
    if (wb_valid && wb_conn == f_conn_r) begin
      f_state_now = wb_state;
    end else if (f_fresh_r) begin
      f_state_now = wb_hit_r ? wb_state_r : state_rdata;
    end else begin
      f_state_now = f_state_r;
    end
    f_mode_now = f_fresh_r ? mode_rdata : f_mode_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      f_valid_r <= 1'b0;
      f_fresh_r <= 1'b0;
      wb_hit_r  <= 1'b0;
    end else begin
      if (f_take) begin
        f_valid_r <= 1'b1;
      end else if (f_move) begin
        f_valid_r <= 1'b0;
      end
      f_fresh_r <= f_take;
      wb_hit_r  <= f_take && sw_valid && sw_conn == f_in_conn;
    end
    wb_state_r <= sw_state;
    if (f_take) begin
      f_event_r <= f_take_event;
      f_drop_r  <= f_take_event && event_head.drop;
      f_conn_r  <= f_in_conn;
      f_bytes_r <= i_job_bytes;
      f_entry_r <= event_head.entry;
    end
    if (f_valid_r) begin
      f_state_r <= f_state_now;
      f_mode_r  <= f_mode_now;
    end
  end

  // STATE AND MODE TABLES
  logic state_we;
  logic [CONN_W-1:0] state_waddr;
  build_state_t state_wdata;

  assign state_we = init_r || sw_valid;
  assign state_waddr = init_r ? CONN_W'(sweep_r) : sw_conn[CONN_W-1:0];
  assign state_wdata = init_r ? '0 : sw_state;

  ero_ram_1r1w #(
      .DEPTH(CONNS),
      .WIDTH($bits(build_state_t))
  ) u_state (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_re   (f_take),
      .i_raddr(f_in_conn[CONN_W-1:0]),
      .o_rdata(state_rdata),
      .i_we   (state_we),
      .i_waddr(state_waddr),
      .i_wdata(state_wdata)
  );

  tx_mode_t cfg_mode;

  assign cfg_mode = '{
          hdgst: i_cfg.mode.hdgst,
          ddgst: i_cfg.mode.ddgst,
          tx_pda: i_cfg.mode.tx_pda,
          maxh2c: i_cfg.mode.maxh2c
      };

  ero_ram_1r1w #(
      .DEPTH(CONNS),
      .WIDTH($bits(tx_mode_t))
  ) u_mode (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_re   (f_take),
      .i_raddr(f_in_conn[CONN_W-1:0]),
      .o_rdata(mode_rdata),
      .i_we   (init_r || i_cfg_valid),
      .i_waddr(init_r ? CONN_W'(sweep_r) : i_cfg.conn[CONN_W-1:0]),
      .i_wdata(init_r ? '0 : cfg_mode)
  );

  // PLANNER REGISTERS
  logic p_done;  // the planner finishes its job or event in this cycle
  logic load;
  logic load_job_ok;
  build_state_t load_state;
  build_state_t event_state;
  logic p_valid_r;
  logic p_event_r;
  logic p_drop_r;  // a queue drop: every ready request is retired as flushed
  logic p_fenced_r;  // the job's connection is fenced, so it plans nothing more
  logic p_check_r;  // first cycle of a job: sums and the request are being read
  logic p_first_r;  // second cycle: caps are checked
  logic [CONN_ID_W-1:0] p_conn_r;
  logic [TXB_ENTRY_W-1:0] p_entry_r;
  logic [JOB_W-1:0] p_slot_r;
  logic [15:0] p_max_r;
  logic [15:0] p_rem_r;
  logic [PIECE_W:0] p_pieces_r;
  logic [CELL_COUNT_W-1:0] p_cells_r;
  logic [READ_COUNT_W-1:0] p_reads_r;
  build_state_t p_state_r;
  tx_mode_t p_mode_r;

  // REQUESTS OF THE JOB
  logic run;
  logic step;
  logic queue_pop;
  logic drop_pop;
  logic drop_end;
  logic queue_flush;
  tx_request_t head_request;
  logic head_ready;
  logic [TXB_ENTRY_W-1:0] unread_head;  // first request not yet retired in this job
  logic link_we;
  logic [TXB_ENTRY_W-1:0] link_waddr;
  logic [TXB_ENTRY_W-1:0] link_wdata;

  assign queue_flush = load || p_done;

  ero_tx_build_queue #(
      .POOL(POOL)
  ) u_queue (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (queue_flush),
      .i_start     (load && (!f_event_r || f_drop_r)),
      .i_head      (load_state.head),
      .i_count     (load_state.count),
      .i_mode      (p_mode_r),
      .i_pop       (queue_pop),
      .o_head      (head_request),
      .o_ready     (head_ready),
      .o_unread    (unread_head),
      .o_desc_re   (o_desc_re),
      .o_desc_entry(o_desc_entry),
      .i_desc      (i_desc),
      .i_link_we   (link_we),
      .i_link_waddr(link_waddr),
      .i_link_wdata(link_wdata)
  );

  // Events write the link of the old tail. Only a job or a drop reads links, never an event.
  assign link_we = p_valid_r && p_event_r && p_state_r.count != '0 ||
      f_event_done && f_state_now.count != '0;
  assign link_waddr = f_event_done ? f_state_now.tail : p_state_r.tail;
  assign link_wdata = f_event_done ? f_entry_r : p_entry_r;

  // PDU LAYOUT
  // A request's first PDU takes the layout computed when the request was queued. A later PDU of
  // an H2CData request takes one cycle to lay out from the bytes already sent.
  logic cont_ok_r;
  tx_layout_t cont_r;
  logic need_cont;

  assign need_cont = !p_state_r.active && p_state_r.data_done != '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cont_ok_r <= 1'b0;
    end else begin
      cont_ok_r <= run && need_cont && head_ready && !step;
    end
    cont_r <= tx_layout_of(
        head_request.desc.op,
        head_request.desc.flags,
        head_request.desc.raw_len,
        head_request.desc.data_len,
        p_mode_r,
        p_state_r.data_done
    );
  end

  // PIECE
  tx_layout_t layout;
  logic [31:0] pos_next;
  logic [31:0] bytes;
  logic [12:0] data_bytes;
  logic [63:0] host_addr;
  logic [12:0] cell_room;
  logic [CELL_COUNT_W-1:0] piece_cells;
  txp_kind_e kind;
  logic piece_ok;  // a piece of at least one byte fits
  logic need_read;
  logic pdu_end;
  logic req_end;
  logic at_cap;
  logic empty;
  logic job_full;
  logic job_end;
  build_state_t state_next;
  tx_piece_t piece;

  ero_tx_build_piece #(
      .JOB_PIECES(JOB_PIECES),
      .JOB_CELLS (JOB_CELLS),
      .JOB_READS (JOB_READS)
  ) u_piece (
      .i_active     (p_state_r.active),
      .i_pos        (p_state_r.pos),
      .i_data_done  (p_state_r.data_done),
      .i_layout     (p_state_r.layout),
      .i_cont       (cont_r),
      .i_head       (head_request),
      .i_rem        (p_rem_r),
      .i_pieces     (p_pieces_r),
      .i_cells      (p_cells_r),
      .i_reads      (p_reads_r),
      .o_layout     (layout),
      .o_kind       (kind),
      .o_bytes      (bytes),
      .o_data_bytes (data_bytes),
      .o_host_addr  (host_addr),
      .o_cell_room  (cell_room),
      .o_piece_cells(piece_cells),
      .o_piece_ok   (piece_ok),
      .o_pos_next   (pos_next),
      .o_pdu_end    (pdu_end),
      .o_req_end    (req_end),
      .o_piece      (piece)
  );

  assign need_read = kind == TXP_DATA;

  always_comb begin
    at_cap = int'(i_sum_jobs) >= CONN_JOBS || int'(i_sum_cells) + JOB_CELLS > CONN_CELLS ||
        int'(i_sum_reads) + JOB_READS > CONN_READS;
    empty = !p_state_r.active && p_state_r.count == '0;
    job_full = p_rem_r == '0 || int'(p_pieces_r) == JOB_PIECES;
  end

  // STEP AND END
  // A job ends when its bytes are used, its piece list is full, it cannot take another piece, the
  // connection has nothing ready, is at a cap or is fenced.
  logic end_block;
  logic end_idle;

  // The head request must be queued, and a later PDU of a request laid out, before a step.
  logic request_ready;

  assign request_ready = head_ready && (!need_cont || cont_ok_r);
  assign run = p_valid_r && !p_event_r && !p_drop_r && !p_check_r;
  assign end_block = run && p_first_r && at_cap && !p_fenced_r;
  // A job that fills its piece list, its cells or its reads with bytes granted and work left goes
  // on in a new slot as a further segment, so the scheduler finds its grant used.
  logic data_cap;
  logic job_cap;
  logic go_on;
  logic cap_wait;  // the next segment of the job waits for a slot or for the emitter

  assign data_cap = request_ready && kind == TXP_DATA &&
      (int'(p_reads_r) == JOB_READS || cell_room == '0);
  assign job_cap = int'(p_pieces_r) == JOB_PIECES || data_cap;
  assign go_on = run && !p_fenced_r && !end_block && p_rem_r != '0 && !empty && job_cap &&
      i_slot_valid && !i_backlog;
  assign cap_wait = run && !p_fenced_r && !end_block && p_rem_r != '0 && !empty && job_cap &&
      (!i_slot_valid || i_backlog);
  // A fenced job reports idle too, so the scheduler stops offering the connection.
  assign end_idle = run && (p_fenced_r || !end_block && !job_full && empty);
  assign step = run && !p_fenced_r && !end_block && !job_full && !empty && request_ready &&
      piece_ok && (!need_read || i_rd_ready);
  assign job_end = run && !go_on && !cap_wait &&
      (p_fenced_r || end_block || job_full || empty || request_ready && !piece_ok);
  assign queue_pop = step && pdu_end && req_end || drop_pop;

  // QUEUE DROP
  // Each ready request still queued, including one planned in part, is retired as flushed, and
  // the connection's state is written back fresh.
  assign o_drop_retire_valid = p_valid_r && p_drop_r && p_state_r.count != '0 && head_ready;
  assign drop_pop = o_drop_retire_valid && i_drop_retire_ready;
  assign drop_end = p_valid_r && p_drop_r && p_state_r.count == '0;
  assign o_drop_done = drop_end;
  assign o_drop_retire_conn = p_conn_r;
  assign o_drop_retire_entry = head_request.entry;
  assign o_drop_retire_cookie = head_request.desc.cookie;
  assign o_drop_retire_op = head_request.desc.op;

  always_comb begin
    state_next = p_state_r;
    state_next.layout = layout;
    state_next.active = 1'b1;
    state_next.pos = pos_next;
    if (pdu_end) begin
      state_next.active = 1'b0;
      state_next.data_done = p_state_r.data_done + layout.datal;
      if (req_end) begin
        state_next.data_done = '0;
        state_next.count = p_state_r.count - 1'b1;
      end
    end
  end

  assign o_piece_we = step;
  assign o_piece_addr = {p_slot_r, PIECE_W'(p_pieces_r)};
  assign o_piece = piece;

  assign o_rd_valid = step && need_read;
  assign o_rd_slot = p_slot_r;
  assign o_rd_base = CELL_W'(p_cells_r);
  assign o_rd_cells = piece_cells;
  assign o_rd_addr = {host_addr[ADDR_W-1:6], 6'd0};
  assign o_rd_conn = p_conn_r;

  assign o_read_add = step && need_read;
  assign o_read_add_slot = p_slot_r;
  assign o_read_add_cells = piece_cells;

  // LOAD

  assign p_done = p_valid_r && (p_event_r || job_end || drop_end);
  // A job waits while the emitter has enough ready jobs, so jobs are cut at the rate they leave and
  // in the scheduler's order, and the scheduler's shares hold when tx is the bottleneck.
  assign load_job_ok = f_event_r || i_slot_valid && !i_backlog;
  // An event of a connection the planner does not hold is taken in the fetch stage, so ready
  // requests keep coming while the planner works on a long job.
  assign f_event_done = f_valid_r && f_event_r && !f_drop_r && !wb_valid &&
      !(p_valid_r && (p_event_r || p_conn_r == f_conn_r));
  assign load = f_valid_r && (!p_valid_r || p_done) && load_job_ok && !f_event_done;
  assign f_move = load || f_event_done;

  always_comb begin
    load_state = f_state_now;
    if (p_done && p_conn_r == f_conn_r) begin
      load_state = wb_state;
    end
  end

  always_comb begin
    f_event_state = f_state_now;
    f_event_state.count = f_state_now.count + 1'b1;
    f_event_state.tail = f_entry_r;
    if (f_state_now.count == '0) begin
      f_event_state.head = f_entry_r;
    end
  end

  assign sw_valid = wb_valid || f_event_done;
  assign sw_conn  = wb_valid ? wb_conn : f_conn_r;
  assign sw_state = wb_valid ? wb_state : f_event_state;

  always_comb begin
    event_state = p_state_r;
    event_state.count = p_state_r.count + 1'b1;
    event_state.tail = p_entry_r;
    if (p_state_r.count == '0) begin
      event_state.head = p_entry_r;
    end
  end

  // WRITE-BACK
  assign wb_valid = p_done;
  assign wb_conn  = p_conn_r;

  always_comb begin
    if (p_drop_r) begin
      wb_state = '0;
    end else if (p_event_r) begin
      wb_state = event_state;
    end else begin
      wb_state = p_state_r;
      if (p_state_r.count != '0) begin
        wb_state.head = unread_head;
      end
      if (p_pieces_r != '0) begin
        wb_state.last_job = p_slot_r;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      p_valid_r <= 1'b0;
      p_event_r <= 1'b0;
      p_drop_r  <= 1'b0;
      p_check_r <= 1'b0;
      p_first_r <= 1'b0;
    end else begin
      if (load) begin
        p_valid_r <= 1'b1;
        p_event_r <= f_event_r && !f_drop_r;
        p_drop_r  <= f_drop_r;
        p_check_r <= !f_event_r;
      end else if (p_done) begin
        p_valid_r <= 1'b0;
      end
      if (!load) begin
        p_check_r <= go_on;
      end
      p_first_r <= p_check_r && !load;
    end
  end

  // Both fenced bits are looked up ahead of the load decision, which settles late in the cycle.
  logic fenced_next;
  logic fenced_planned;

  assign fenced_next    = i_fenced[f_conn_r[CONN_W-1:0]];
  assign fenced_planned = i_fenced[p_conn_r[CONN_W-1:0]];

  always_ff @(posedge i_clk) begin
    p_fenced_r <= load ? fenced_next : fenced_planned;
    if (load) begin
      p_conn_r <= f_conn_r;
      p_entry_r <= f_entry_r;
      p_slot_r <= i_slot;
      p_max_r <= f_bytes_r;
      p_rem_r <= f_bytes_r;
      p_pieces_r <= '0;
      p_cells_r <= '0;
      p_reads_r <= '0;
      p_state_r <= load_state;
      p_mode_r <= f_mode_now;
    end else if (go_on) begin
      p_slot_r <= i_slot;
      p_pieces_r <= '0;
      p_cells_r <= '0;
      p_reads_r <= '0;
      p_state_r.last_job <= p_slot_r;
    end else if (step) begin
      p_rem_r <= p_rem_r - 16'(bytes);
      p_pieces_r <= p_pieces_r + 1'b1;
      if (need_read) begin
        p_cells_r <= p_cells_r + piece_cells;
        p_reads_r <= p_reads_r + 1'b1;
      end
      p_state_r <= state_next;
    end else if (drop_pop) begin
      p_state_r.count <= p_state_r.count - 1'b1;
    end
  end

  // JOB TABLE
  assign o_alloc = load && !f_event_r || go_on;
  assign o_alloc_slot = i_slot;
  assign o_alloc_conn = go_on ? p_conn_r : f_conn_r;
  assign o_sum_conn = load ? f_conn_r : p_conn_r;

  assign o_end = p_valid_r && !p_event_r && (job_end || go_on);
  assign o_end_slot = p_slot_r;
  assign o_end_conn = p_conn_r;
  assign o_end_prev = p_state_r.last_job;
  assign o_end_pieces = p_pieces_r;
  assign o_end_block = end_block;

  // SCHEDULER EVENTS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_work_valid <= 1'b0;
      o_idle_valid <= 1'b0;
      o_done_valid <= 1'b0;
    end else begin
      o_work_valid <= p_valid_r && p_event_r || f_event_done;
      o_idle_valid <= end_idle;
      o_done_valid <= p_valid_r && !p_event_r && job_end;
    end
    o_work_conn <= f_event_done ? f_conn_r : p_conn_r;
    o_idle_conn <= p_conn_r;
    o_done_conn <= p_conn_r;
    o_done_max  <= p_max_r;
    o_done_used <= p_max_r - p_rem_r;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_event_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_ready_valid |-> int'(event_count) < EVENT_DEPTH);

  a_step_within_job :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) step |-> bytes <= 32'(p_rem_r));

  a_step_moves :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) step |-> bytes != '0);

  a_pdu_not_passed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) step |-> pos_next <= layout.plen);

  a_read_within_page :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rd_valid |-> 13'(host_addr[11:0]) + data_bytes <= 13'd4096);

  a_job_cells :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rd_valid |-> int'(p_cells_r) + int'(piece_cells) <= JOB_CELLS);

  a_digest_with_region :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      step && kind == TXP_DDGST |-> p_state_r.active);

  a_count_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      p_valid_r |-> int'(p_state_r.count) <= POOL);

  a_load_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_alloc |-> i_slot_valid);

  a_go_on_with_pieces :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) go_on |-> p_pieces_r != '0);

  a_one_load :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(go_on && load));

  a_drop_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) p_drop_r |-> !step && !go_on);

  a_drop_retire_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_drop_retire_valid && !i_drop_retire_ready |=> o_drop_retire_valid && $stable(
      o_drop_retire_entry
  ));

  a_job_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_job_valid && !o_job_ready |=> i_job_valid && $stable(
      i_job_conn
  ) && $stable(
      i_job_bytes
  ));
`endif

endmodule
