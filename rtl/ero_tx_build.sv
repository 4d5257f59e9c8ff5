// Transmit segment builder: plans jobs into pieces, fetches payload and emits segments on tx.
module ero_tx_build
  import ero_pkg::*;
#(
    parameter int CONNS = 1024,
    parameter int POOL = 512,
    parameter int TXLAND_BYTES = 65536,
    localparam int CELLS = TXLAND_BYTES / CELL_BYTES
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic    i_cfg_valid,
    input cfg_wr_t i_cfg,

    // Scheduler
    input  logic                 i_job_valid,
    output logic                 o_job_ready,
    input  logic [CONN_ID_W-1:0] i_job_conn,
    input  logic [         15:0] i_job_bytes,
    output logic                 o_work_valid,
    output logic [CONN_ID_W-1:0] o_work_conn,
    output logic                 o_idle_valid,
    output logic [CONN_ID_W-1:0] o_idle_conn,
    output logic                 o_block_valid,
    output logic [CONN_ID_W-1:0] o_block_conn,
    output logic                 o_block,
    output logic                 o_done_valid,
    output logic [CONN_ID_W-1:0] o_done_conn,
    output logic [         15:0] o_done_max,
    output logic [         15:0] o_done_used,

    // Intake
    input  logic                       i_ready_valid,
    input  logic     [  CONN_ID_W-1:0] i_ready_conn,
    input  logic     [TXB_ENTRY_W-1:0] i_ready_entry,
    output logic                       o_ready_room,
    output logic                       o_desc_re,
    output logic     [TXB_ENTRY_W-1:0] o_desc_entry,
    input  tx_desc_t                   i_desc,
    output logic                       o_pool_hold,
    output logic                       o_pool_re,
    output logic     [TXB_ENTRY_W-1:0] o_pool_entry,
    output logic     [            1:0] o_pool_beat,
    input  logic     [     BEAT_W-1:0] i_pool_rdata,
    output logic                       o_retire_valid,
    input  logic                       i_retire_ready,
    output logic     [  CONN_ID_W-1:0] o_retire_conn,
    output logic     [TXB_ENTRY_W-1:0] o_retire_entry,

    // Payload reads
    output logic                o_axi_arvalid,
    input  logic                i_axi_arready,
    output logic [AXI_ID_W-1:0] o_axi_arid,
    output logic [  ADDR_W-1:0] o_axi_araddr,
    output logic [         7:0] o_axi_arlen,
    input  logic                i_axi_rvalid,
    output logic                o_axi_rready,
    input  logic [AXI_ID_W-1:0] i_axi_rid,
    input  logic [  BEAT_W-1:0] i_axi_rdata,
    input  logic [         1:0] i_axi_rresp,
    input  logic                i_axi_rlast,

    // Segments
    output logic                      o_tx_tvalid,
    input  logic                      i_tx_tready,
    output logic     [    BEAT_W-1:0] o_tx_tdata,
    output logic     [BEAT_BYTES-1:0] o_tx_tkeep,
    output logic                      o_tx_tlast,
    output rx_user_t                  o_tx_tuser,

    // CAP_WR_DONE and CAP_FLUSHED notices
    output logic    o_ntc_valid,
    input  logic    i_ntc_ready,
    output notice_t o_ntc,

    output logic o_err_valid,
    output err_t o_err,

    // Fence bus
    input  fence_cmd_t i_fence,
    output logic       o_fence_ack,

    output logic o_init_done
);

  localparam int JOBS = 64;
  localparam int JOB_PIECES = 8;
  localparam int JOB_CELLS = (CELLS / 4 < 64) ? CELLS / 4 : 64;
  localparam int JOB_READS = 4;
  localparam int CONN_JOBS = 16;
  localparam int CONN_CELLS = CELLS / 4;
  localparam int CONN_READS = 16;
  localparam int JOB_W = $clog2(JOBS);
  localparam int PIECE_W = $clog2(JOB_PIECES);
  localparam int PIECE_ADDR_W = JOB_W + PIECE_W;
  localparam int CELL_W = $clog2(JOB_CELLS);
  localparam int CELL_COUNT_W = $clog2(JOB_CELLS + 1);
  localparam int CELL_ID_W = $clog2(CELLS);
  localparam int LIST_W = JOB_W + CELL_W;
  localparam int JOB_SUM_W = JOB_W + 1;
  localparam int CELL_SUM_W = 16;
  localparam int READ_SUM_W = 8;

  // FENCE
  logic [CONNS-1:0] fenced;
  logic mark;
  logic [CONN_ID_W-1:0] mark_conn;
  logic drop_valid;
  logic [CONN_ID_W-1:0] drop_conn;
  logic drop_taken;
  logic drop_done;
  logic jobs_drop;
  logic dropping;
  logic drop_busy;
  logic drain;
  logic clear;

  ero_tx_build_fence #(
      .CONNS(CONNS)
  ) u_fence (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_cfg_valid (i_cfg_valid),
      .i_cfg       (i_cfg),
      .i_fence     (i_fence),
      .o_fence_ack (o_fence_ack),
      .o_fenced    (fenced),
      .o_mark      (mark),
      .o_mark_conn (mark_conn),
      .o_drop_valid(drop_valid),
      .o_drop_conn (drop_conn),
      .i_drop_taken(drop_taken),
      .i_drop_done (drop_done),
      .o_jobs_drop (jobs_drop),
      .o_dropping  (dropping),
      .i_drop_busy (drop_busy),
      .o_drain     (drain),
      .i_clear     (clear)
  );

  // RETIRES
  // The emitter retires first. A request of a dropped queue waits for a cycle without one.
  logic emit_retire_valid;
  logic [CONN_ID_W-1:0] emit_retire_conn;
  logic [TXB_ENTRY_W-1:0] emit_retire_entry;
  logic emit_flush_valid;
  notice_t emit_flush;
  logic drop_retire_valid;
  logic drop_retire_ready;
  logic [CONN_ID_W-1:0] drop_retire_conn;
  logic [TXB_ENTRY_W-1:0] drop_retire_entry;
  logic [63:0] drop_retire_cookie;
  wr_op_e drop_retire_op;
  logic drop_fire;
  logic flush_room;
  logic flush_valid;
  notice_t flush;

  assign drop_retire_ready = i_retire_ready && !emit_retire_valid && flush_room;
  assign drop_fire = drop_retire_valid && drop_retire_ready;
  assign o_retire_valid = emit_retire_valid || drop_fire;
  assign o_retire_conn = emit_retire_valid ? emit_retire_conn : drop_retire_conn;
  assign o_retire_entry = emit_retire_valid ? emit_retire_entry : drop_retire_entry;

  always_comb begin
    flush_valid = emit_flush_valid || drop_fire;
    flush = emit_flush;
    if (!emit_flush_valid) begin
      flush = '0;
      flush.conn = drop_retire_conn;
      flush.rtype = CAP_FLUSHED;
      flush.data[63:0] = drop_retire_cookie;
      flush.data[79:64] = 16'(drop_retire_conn);
      flush.data[87:80] = drop_retire_op;
    end
  end

  // PLANNER
  logic slot_valid;
  logic backlog;
  logic [JOB_W-1:0] slot;
  logic alloc;
  logic [JOB_W-1:0] alloc_slot;
  logic [CONN_ID_W-1:0] alloc_conn;
  logic [CONN_ID_W-1:0] sum_conn;
  logic [JOB_SUM_W-1:0] sum_jobs;
  logic [CELL_SUM_W-1:0] sum_cells;
  logic [READ_SUM_W-1:0] sum_reads;
  logic read_add;
  logic [JOB_W-1:0] read_add_slot;
  logic [CELL_COUNT_W-1:0] read_add_cells;
  logic end_valid;
  logic [JOB_W-1:0] end_slot;
  logic [CONN_ID_W-1:0] end_conn;
  logic [JOB_W-1:0] end_prev;
  logic [PIECE_W:0] end_pieces;
  logic end_block;
  logic piece_we;
  logic [PIECE_ADDR_W-1:0] piece_addr;
  tx_piece_t piece;
  logic rd_valid;
  logic rd_ready;
  logic [JOB_W-1:0] rd_slot;
  logic [CELL_W-1:0] rd_base;
  logic [CELL_COUNT_W-1:0] rd_cells;
  logic [ADDR_W-1:0] rd_addr;
  logic [CONN_ID_W-1:0] rd_conn;
  logic plan_init_done;

  ero_tx_build_plan #(
      .CONNS     (CONNS),
      .POOL      (POOL),
      .JOBS      (JOBS),
      .JOB_PIECES(JOB_PIECES),
      .JOB_CELLS (JOB_CELLS),
      .JOB_READS (JOB_READS),
      .CONN_JOBS (CONN_JOBS),
      .CONN_CELLS(CONN_CELLS),
      .CONN_READS(CONN_READS)
  ) u_plan (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_cfg_valid         (i_cfg_valid),
      .i_cfg               (i_cfg),
      .i_job_valid         (i_job_valid),
      .o_job_ready         (o_job_ready),
      .i_job_conn          (i_job_conn),
      .i_job_bytes         (i_job_bytes),
      .i_ready_valid       (i_ready_valid),
      .i_ready_conn        (i_ready_conn),
      .i_ready_entry       (i_ready_entry),
      .o_ready_room        (o_ready_room),
      .o_desc_re           (o_desc_re),
      .o_desc_entry        (o_desc_entry),
      .i_desc              (i_desc),
      .o_work_valid        (o_work_valid),
      .o_work_conn         (o_work_conn),
      .o_idle_valid        (o_idle_valid),
      .o_idle_conn         (o_idle_conn),
      .o_done_valid        (o_done_valid),
      .o_done_conn         (o_done_conn),
      .o_done_max          (o_done_max),
      .o_done_used         (o_done_used),
      .i_slot_valid        (slot_valid),
      .i_backlog           (backlog),
      .i_slot              (slot),
      .o_alloc             (alloc),
      .o_alloc_slot        (alloc_slot),
      .o_alloc_conn        (alloc_conn),
      .o_sum_conn          (sum_conn),
      .i_sum_jobs          (sum_jobs),
      .i_sum_cells         (sum_cells),
      .i_sum_reads         (sum_reads),
      .o_read_add          (read_add),
      .o_read_add_slot     (read_add_slot),
      .o_read_add_cells    (read_add_cells),
      .o_end               (end_valid),
      .o_end_slot          (end_slot),
      .o_end_conn          (end_conn),
      .o_end_prev          (end_prev),
      .o_end_pieces        (end_pieces),
      .o_end_block         (end_block),
      .o_piece_we          (piece_we),
      .o_piece_addr        (piece_addr),
      .o_piece             (piece),
      .o_rd_valid          (rd_valid),
      .i_rd_ready          (rd_ready),
      .o_rd_slot           (rd_slot),
      .o_rd_base           (rd_base),
      .o_rd_cells          (rd_cells),
      .o_rd_addr           (rd_addr),
      .o_rd_conn           (rd_conn),
      .i_fenced            (fenced),
      .i_drop_valid        (drop_valid),
      .i_drop_conn         (drop_conn),
      .o_drop_taken        (drop_taken),
      .o_drop_done         (drop_done),
      .o_drop_retire_valid (drop_retire_valid),
      .i_drop_retire_ready (drop_retire_ready),
      .o_drop_retire_conn  (drop_retire_conn),
      .o_drop_retire_entry (drop_retire_entry),
      .o_drop_retire_cookie(drop_retire_cookie),
      .o_drop_retire_op    (drop_retire_op),
      .o_init_done         (plan_init_done)
  );

  // JOB TABLE
  logic landed;
  logic landed_error;
  logic [JOB_W-1:0] landed_slot;
  logic pick_valid;
  logic [JOB_W-1:0] pick_slot;
  logic pick_drop;
  logic [PIECE_W:0] pick_pieces;
  logic [CONN_ID_W-1:0] pick_conn;
  logic pick_take;
  logic job_free;
  logic [JOB_W-1:0] job_free_slot;

  ero_tx_build_jobs #(
      .CONNS     (CONNS),
      .JOBS      (JOBS),
      .JOB_PIECES(JOB_PIECES),
      .JOB_CELLS (JOB_CELLS),
      .JOB_READS (JOB_READS)
  ) u_jobs (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .o_slot_valid    (slot_valid),
      .o_slot          (slot),
      .i_alloc         (alloc),
      .i_alloc_slot    (alloc_slot),
      .i_alloc_conn    (alloc_conn),
      .i_sum_conn      (sum_conn),
      .o_sum_jobs      (sum_jobs),
      .o_sum_cells     (sum_cells),
      .o_sum_reads     (sum_reads),
      .i_read_add      (read_add),
      .i_read_add_slot (read_add_slot),
      .i_read_add_cells(read_add_cells),
      .i_landed        (landed),
      .i_landed_slot   (landed_slot),
      .i_landed_error  (landed_error),
      .i_end           (end_valid),
      .i_end_slot      (end_slot),
      .i_end_conn      (end_conn),
      .i_end_prev      (end_prev),
      .i_end_pieces    (end_pieces),
      .i_end_block     (end_block),
      .o_pick_valid    (pick_valid),
      .o_pick_slot     (pick_slot),
      .o_pick_drop     (pick_drop),
      .o_pick_pieces   (pick_pieces),
      .o_pick_conn     (pick_conn),
      .o_backlog       (backlog),
      .i_pick_take     (pick_take),
      .i_free          (job_free),
      .i_free_slot     (job_free_slot),
      .o_block_valid   (o_block_valid),
      .o_block_conn    (o_block_conn),
      .o_block         (o_block),
      .i_fenced        (fenced),
      .i_mark          (mark),
      .i_mark_conn     (mark_conn),
      .i_drop          (jobs_drop),
      .i_dropping      (dropping),
      .i_drop_conn     (drop_conn),
      .o_drop_busy     (drop_busy)
  );

  // READS AND LANDING BUFFER
  logic list_re;
  logic [LIST_W-1:0] list_addr;
  logic [CELL_ID_W-1:0] list_cell;
  logic land_re;
  logic [CELL_ID_W-1:0] land_cell;
  logic [BEAT_W-1:0] land_data;
  logic cell_free;
  logic [CELL_ID_W-1:0] cell_free_id;
  logic read_init_done;

  ero_tx_build_read #(
      .JOBS     (JOBS),
      .JOB_CELLS(JOB_CELLS),
      .CELLS    (CELLS)
  ) u_read (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_rd_valid    (rd_valid),
      .o_rd_ready    (rd_ready),
      .i_rd_slot     (rd_slot),
      .i_rd_base     (rd_base),
      .i_rd_cells    (rd_cells),
      .i_rd_addr     (rd_addr),
      .i_rd_conn     (rd_conn),
      .o_axi_arvalid (o_axi_arvalid),
      .i_axi_arready (i_axi_arready),
      .o_axi_arid    (o_axi_arid),
      .o_axi_araddr  (o_axi_araddr),
      .o_axi_arlen   (o_axi_arlen),
      .i_axi_rvalid  (i_axi_rvalid),
      .o_axi_rready  (o_axi_rready),
      .i_axi_rid     (i_axi_rid),
      .i_axi_rdata   (i_axi_rdata),
      .i_axi_rresp   (i_axi_rresp),
      .i_axi_rlast   (i_axi_rlast),
      .o_landed      (landed),
      .o_landed_slot (landed_slot),
      .o_landed_error(landed_error),
      .i_list_re     (list_re),
      .i_list_addr   (list_addr),
      .o_list_cell   (list_cell),
      .i_land_re     (land_re),
      .i_land_cell   (land_cell),
      .o_land_data   (land_data),
      .i_cell_free   (cell_free),
      .i_cell_free_id(cell_free_id),
      .o_err_valid   (o_err_valid),
      .o_err         (o_err),
      .o_init_done   (read_init_done)
  );

  // EMITTER
  logic room;
  logic issue;
  logic drained;
  logic held_re;
  logic [CONN_ID_W-1:0] held_conn;
  logic [31:0] held_value;
  logic chunk_valid;
  logic [CONN_ID_W-1:0] chunk_conn;
  logic [BEAT_W-1:0] chunk_data;
  crc_region_t chunk_region;
  tx_chunk_t chunk;

  ero_tx_build_emit #(
      .JOBS      (JOBS),
      .JOB_PIECES(JOB_PIECES),
      .JOB_CELLS (JOB_CELLS),
      .CELLS     (CELLS)
  ) u_emit (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_piece_we    (piece_we),
      .i_piece_addr  (piece_addr),
      .i_piece       (piece),
      .i_pick_valid  (pick_valid),
      .i_pick_slot   (pick_slot),
      .i_pick_pieces (pick_pieces),
      .i_pick_conn   (pick_conn),
      .i_pick_drop   (pick_drop),
      .o_pick_take   (pick_take),
      .o_free        (job_free),
      .o_free_slot   (job_free_slot),
      .o_list_re     (list_re),
      .o_list_addr   (list_addr),
      .i_list_cell   (list_cell),
      .o_land_re     (land_re),
      .o_land_cell   (land_cell),
      .i_land_data   (land_data),
      .o_cell_free   (cell_free),
      .o_cell_free_id(cell_free_id),
      .o_pool_hold   (o_pool_hold),
      .o_pool_re     (o_pool_re),
      .o_pool_entry  (o_pool_entry),
      .o_pool_beat   (o_pool_beat),
      .i_pool_rdata  (i_pool_rdata),
      .o_retire_valid(emit_retire_valid),
      .i_retire_ready(i_retire_ready),
      .o_retire_conn (emit_retire_conn),
      .o_retire_entry(emit_retire_entry),
      .o_flush_valid (emit_flush_valid),
      .i_flush_room  (flush_room),
      .o_flush       (emit_flush),
      .i_room        (room),
      .o_issue       (issue),
      .i_drained     (drained),
      .o_held_re     (held_re),
      .o_held_conn   (held_conn),
      .i_held_value  (held_value),
      .o_chunk_valid (chunk_valid),
      .o_chunk_conn  (chunk_conn),
      .o_chunk_data  (chunk_data),
      .o_chunk_region(chunk_region),
      .o_chunk       (chunk)
  );

  // CRC AND OUTPUT
  ero_tx_build_out #(
      .CONNS(CONNS)
  ) u_out (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_issue       (issue),
      .o_room        (room),
      .o_drained     (drained),
      .i_held_re     (held_re),
      .i_held_conn   (held_conn),
      .o_held_value  (held_value),
      .i_chunk_valid (chunk_valid),
      .i_chunk_conn  (chunk_conn),
      .i_chunk_data  (chunk_data),
      .i_chunk_region(chunk_region),
      .i_chunk       (chunk),
      .o_tx_tvalid   (o_tx_tvalid),
      .i_tx_tready   (i_tx_tready),
      .o_tx_tdata    (o_tx_tdata),
      .o_tx_tkeep    (o_tx_tkeep),
      .o_tx_tlast    (o_tx_tlast),
      .o_tx_tuser    (o_tx_tuser),
      .i_flush_valid (flush_valid),
      .o_flush_room  (flush_room),
      .i_flush       (flush),
      .o_ntc_valid   (o_ntc_valid),
      .i_ntc_ready   (i_ntc_ready),
      .o_ntc         (o_ntc),
      .i_fence_drain (drain),
      .o_fence_clear (clear)
  );

  assign o_init_done = plan_init_done && read_init_done;

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    assert (POOL == 1 << TXB_ENTRY_W && JOB_CELLS <= 64 && CELLS >= 64)
    else $fatal(1, "ero_tx_build: POOL %0d or TXLAND_BYTES %0d not supported", POOL, TXLAND_BYTES);
  end

  a_no_tx_before_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_init_done |-> !o_tx_tvalid);

  a_one_retire :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(emit_retire_valid && drop_fire));

  a_tx_keep_whole :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_tx_tvalid && !o_tx_tlast |-> o_tx_tkeep == '1);
`endif

endmodule
