// Shared receive buffer with per-connection lists and receive credit.
module ero_rx_buf
  import ero_pkg::*;
#(
    parameter int CONNS = 1024,
    parameter int RXBUF_BYTES = 262144
) (
    input logic i_clk,
    input logic i_rst_n,

    input  logic       i_chunk_valid,
    output logic       o_chunk_ready,
    input  rxb_chunk_t i_chunk,

    input  logic    i_cfg_valid,
    output logic    o_cfg_ready,
    input  cfg_wr_t i_cfg,

    output logic    o_rxcr_valid,
    input  logic    i_rxcr_ready,
    output credit_t o_rxcr,

    output logic [CONNS-1:0] o_rdy_data,
    output logic [CONNS-1:0] o_rdy_ctl,

    input  logic                      i_stat_valid,
    input  logic      [CONN_ID_W-1:0] i_stat_conn,
    output logic                      o_stat_valid,
    output rxb_stat_t                 o_stat,

    input  logic         i_rd_valid,
    output logic         o_rd_ready,
    input  rxb_rd_req_t  i_rd,
    output logic         o_rd_valid,
    input  logic         i_rd_ready,
    output rxb_rd_beat_t o_rd,

    input logic      i_need_valid,
    input rxb_need_t i_need,

    // Fence bus
    input  fence_cmd_t i_fence,
    output logic       o_fence_ack,

    // Close flags applied to credit
    output logic                 o_close_valid,
    output logic [CONN_ID_W-1:0] o_close_conn,

    output logic o_init_done
);

  localparam int CONN_A_W = $clog2(CONNS);
  localparam int CELLS = RXBUF_BYTES / CELL_BYTES;
  localparam int CELL_W = $clog2(CELLS);
  localparam int POS_W = CREDIT_W + 1;
  localparam int RES_W = CREDIT_W + 1;
  localparam int OFF_W = $clog2(CELL_BYTES);
  localparam int CELLS_W = 14;
  localparam int FIRST_FREE = 2 * CONNS;
  localparam int INIT_CYCLES = (CELLS - FIRST_FREE > CONNS) ? CELLS - FIRST_FREE : CONNS;
  localparam int INIT_W = $clog2(INIT_CYCLES + 1);

  // INIT SWEEP
  // Every per-connection RAM is written once and the free queue is filled, one entry a cycle.
  logic init_valid;
  logic [INIT_W-1:0] init_index_r;
  logic init_done_r;
  logic init_conn_valid;
  logic [CONN_A_W-1:0] init_conn;

  // The sweep starts one cycle after reset, when the FIFOs accept pushes again, and init-done
  // rises one cycle after the last write, when the free queue counts every cell.
  logic init_started_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      init_started_r <= 1'b0;
      init_index_r <= '0;
      init_done_r <= 1'b0;
    end else begin
      init_started_r <= 1'b1;
      if (init_valid) begin
        init_index_r <= init_index_r + 1'b1;
      end
      init_done_r <= init_index_r == INIT_W'(INIT_CYCLES);
    end
  end

  assign init_valid = init_started_r && init_index_r != INIT_W'(INIT_CYCLES);
  assign init_conn_valid = init_valid && 32'(init_index_r) < CONNS;
  assign init_conn = CONN_A_W'(init_index_r);
  assign o_init_done = init_done_r;

  // WRITE SIDE
  logic readback_valid;
  logic readback_first;
  logic readback_grant;
  logic [3:0] claim_fill;
  logic [3:0] claim_prefetch;
  logic [CELL_W-1:0] readback_cell;
  logic [BEAT_W-1:0] readback_data;
  logic [1:0] push_valid;
  logic [1:0][CELL_W-1:0] push_cell;
  logic [1:0][CONN_A_W-1:0] push_conn;
  list_e [1:0] push_list;
  logic [1:0][POS_W-1:0] push_frontier;
  logic [1:0][BEAT_W-1:0] push_data;
  logic [1:0] push_rec_end;
  logic push_room;
  logic next_write_valid;
  logic [CELL_W-1:0] next_write_cell;
  logic [CELL_W-1:0] next_write_value;
  logic free_valid;
  logic [CELL_W-1:0] free_cell;
  logic free_pop;
  logic chunk_event_valid;
  logic [CONN_A_W-1:0] chunk_event_conn;
  logic [RES_W-1:0] chunk_event_arrived;
  logic [RES_W-1:0] chunk_event_freed;
  logic [RES_W-1:0] chunk_event_retired;
  logic chunk_event_close;
  logic chunk_event_fence;
  logic [RES_W-1:0] chunk_event_released;
  logic [POS_W-1:0] chunk_event_position;
  logic chunk_event_room;
  logic reset_valid;
  logic reset_ready;
  logic [CONN_A_W-1:0] reset_conn;
  logic head_reset_valid;
  logic [CONN_A_W-1:0] head_reset_conn;
  logic [CELL_W-1:0] head_reset_data_cell;
  logic [CELL_W-1:0] head_reset_ctl_cell;
  logic head_reset_room;
  logic drained_valid;
  logic [CONN_A_W-1:0] drained_conn;
  list_e drained_list;
  logic [CELL_W-1:0] drained_cell;
  logic [OFF_W-1:0] drained_offset;
  logic [POS_W-1:0] drained_position;
  logic rewind_valid;
  logic [CONN_A_W-1:0] rewind_conn;
  list_e rewind_list;
  logic [CELL_W-1:0] rewind_cell;
  logic [OFF_W-1:0] rewind_offset;
  logic rewind_done;

  ero_rx_buf_write #(
      .CONNS      (CONNS),
      .RXBUF_BYTES(RXBUF_BYTES)
  ) u_write (
      .i_clk                 (i_clk),
      .i_rst_n               (i_rst_n),
      .i_init_valid          (init_conn_valid),
      .i_init_index          (init_conn),
      .i_init_done           (init_done_r),
      .i_chunk_valid         (i_chunk_valid),
      .o_chunk_ready         (o_chunk_ready),
      .i_chunk               (i_chunk),
      .o_readback_valid      (readback_valid),
      .o_readback_cell       (readback_cell),
      .o_readback_first      (readback_first),
      .i_readback_grant      (readback_grant),
      .o_claim_fill          (claim_fill),
      .o_claim_prefetch      (claim_prefetch),
      .i_readback_data       (readback_data),
      .o_push_valid          (push_valid),
      .o_push_cell           (push_cell),
      .o_push_conn           (push_conn),
      .o_push_list           (push_list),
      .o_push_frontier       (push_frontier),
      .o_push_data           (push_data),
      .o_push_rec_end        (push_rec_end),
      .i_push_room           (push_room),
      .o_next_write_valid    (next_write_valid),
      .o_next_write_cell     (next_write_cell),
      .o_next_write_value    (next_write_value),
      .i_free_valid          (free_valid),
      .i_free_cell           (free_cell),
      .o_free_pop            (free_pop),
      .o_event_valid         (chunk_event_valid),
      .o_event_conn          (chunk_event_conn),
      .o_event_arrived       (chunk_event_arrived),
      .o_event_freed         (chunk_event_freed),
      .o_event_retired       (chunk_event_retired),
      .o_event_close         (chunk_event_close),
      .o_event_fence         (chunk_event_fence),
      .o_event_released      (chunk_event_released),
      .o_event_position      (chunk_event_position),
      .i_event_room          (chunk_event_room),
      .i_reset_valid         (reset_valid),
      .i_reset_conn          (reset_conn),
      .o_reset_ready         (reset_ready),
      .o_head_reset_valid    (head_reset_valid),
      .o_head_reset_conn     (head_reset_conn),
      .o_head_reset_data_cell(head_reset_data_cell),
      .o_head_reset_ctl_cell (head_reset_ctl_cell),
      .i_head_reset_room     (head_reset_room),
      .i_drained_valid       (drained_valid),
      .i_drained_conn        (drained_conn),
      .i_drained_list        (drained_list),
      .i_drained_cell        (drained_cell),
      .i_drained_offset      (drained_offset),
      .i_drained_position    (drained_position),
      .o_rewind_valid        (rewind_valid),
      .o_rewind_conn         (rewind_conn),
      .o_rewind_list         (rewind_list),
      .o_rewind_cell         (rewind_cell),
      .o_rewind_offset       (rewind_offset),
      .o_rewind_done         (rewind_done)
  );

  // CELL STORE
  logic read_valid;
  logic read_grant;
  logic [CELL_W-1:0] read_cell;
  logic [BEAT_W-1:0] read_data;
  logic next_read_valid;
  logic [CELL_W-1:0] next_read_cell;
  logic [CELL_W-1:0] next_read_value;
  logic free_push_valid;
  logic [CELL_W-1:0] free_push_cell;
  logic [CELL_W:0] free_count;
  logic readable_valid;
  logic [CONN_A_W-1:0] readable_conn;
  list_e readable_list;
  logic [POS_W-1:0] readable_frontier;
  logic readable_ready;
  logic [3:0] issue_valid;
  logic [3:0][CELL_W-1:0] issue_cell;
  logic ctl_rise_valid;
  logic [CONN_A_W-1:0] ctl_rise_conn;
  logic ctl_readable_valid;
  logic [CONN_A_W-1:0] ctl_readable_conn;
  logic [POS_W-1:0] ctl_readable_frontier;
  logic ctl_readable_rec_end;
  logic ctl_readable_ready;
  logic [CONN_A_W-1:0] probe_conn;
  logic probe_busy;

  ero_rx_buf_store #(
      .CONNS      (CONNS),
      .RXBUF_BYTES(RXBUF_BYTES),
      .INIT_W     (INIT_W)
  ) u_store (
      .i_clk                  (i_clk),
      .i_rst_n                (i_rst_n),
      .i_init_valid           (init_valid),
      .i_init_index           (init_index_r),
      .i_readback_valid       (readback_valid),
      .i_readback_cell        (readback_cell),
      .i_readback_first       (readback_first),
      .o_readback_grant       (readback_grant),
      .i_claim_fill           (claim_fill),
      .i_claim_prefetch       (claim_prefetch),
      .o_readback_data        (readback_data),
      .i_push_valid           (push_valid),
      .i_push_cell            (push_cell),
      .i_push_conn            (push_conn),
      .i_push_list            (push_list),
      .i_push_frontier        (push_frontier),
      .i_push_data            (push_data),
      .i_push_rec_end         (push_rec_end),
      .o_push_room            (push_room),
      .i_read_valid           (read_valid),
      .i_read_cell            (read_cell),
      .o_read_grant           (read_grant),
      .o_read_data            (read_data),
      .i_next_write_valid     (next_write_valid),
      .i_next_write_cell      (next_write_cell),
      .i_next_write_value     (next_write_value),
      .i_next_read_valid      (next_read_valid),
      .i_next_read_cell       (next_read_cell),
      .o_next_read_value      (next_read_value),
      .i_free_push_valid      (free_push_valid),
      .i_free_push_cell       (free_push_cell),
      .o_free_valid           (free_valid),
      .o_free_cell            (free_cell),
      .i_free_pop             (free_pop),
      .o_free_count           (free_count),
      .o_readable_valid       (readable_valid),
      .o_readable_conn        (readable_conn),
      .o_readable_list        (readable_list),
      .o_readable_frontier    (readable_frontier),
      .i_readable_ready       (readable_ready),
      .o_issue_valid          (issue_valid),
      .o_issue_cell           (issue_cell),
      .o_ctl_rise_valid       (ctl_rise_valid),
      .o_ctl_rise_conn        (ctl_rise_conn),
      .o_ctl_readable_valid   (ctl_readable_valid),
      .o_ctl_readable_conn    (ctl_readable_conn),
      .o_ctl_readable_frontier(ctl_readable_frontier),
      .o_ctl_readable_rec_end (ctl_readable_rec_end),
      .i_ctl_readable_ready   (ctl_readable_ready),
      .i_probe_conn           (probe_conn),
      .o_probe_busy           (probe_busy)
  );

  // DRAIN
  logic rd_fire;
  logic drain_ready;
  logic drain_event_valid;
  logic [CONN_A_W-1:0] drain_event_conn;
  logic [CELLS_W-1:0] drain_event_cells;
  logic drain_event_flush;
  logic drain_event_room;
  logic flush_len_valid;
  logic [CONN_A_W-1:0] flush_len_conn;
  logic [POS_W-1:0] flush_data_len;
  logic [POS_W-1:0] flush_ctl_len;
  logic flush_done;

  assign rd_fire = i_rd_valid && o_rd_ready;

  logic trim_valid;
  logic [$bits(i_rd.len)-1:0] trim_len;
  logic reach_valid;
  list_e reach_list;
  logic reach;
  logic [POS_W-1:0] reach_position;

  ero_rx_buf_drain #(
      .CONNS      (CONNS),
      .RXBUF_BYTES(RXBUF_BYTES)
  ) u_drain (
      .i_clk                 (i_clk),
      .i_rst_n               (i_rst_n),
      .i_init_valid          (init_conn_valid),
      .i_init_index          (init_conn),
      .i_req_valid           (rd_fire),
      .i_req                 (i_rd),
      .o_req_ready           (drain_ready),
      .i_trim_valid          (trim_valid),
      .i_trim_len            (trim_len),
      .i_reach_valid         (reach_valid),
      .i_reach_list          (reach_list),
      .i_reach               (reach),
      .i_reach_position      (reach_position),
      .o_read_valid          (read_valid),
      .o_read_cell           (read_cell),
      .i_read_grant          (read_grant),
      .i_read_data           (read_data),
      .o_next_read_valid     (next_read_valid),
      .o_next_read_cell      (next_read_cell),
      .i_next_read_value     (next_read_value),
      .o_free_push_valid     (free_push_valid),
      .o_free_push_cell      (free_push_cell),
      .i_issue_valid         (issue_valid),
      .i_issue_cell          (issue_cell),
      .i_head_reset_valid    (head_reset_valid),
      .i_head_reset_conn     (head_reset_conn),
      .i_head_reset_data_cell(head_reset_data_cell),
      .i_head_reset_ctl_cell (head_reset_ctl_cell),
      .o_head_reset_room     (head_reset_room),
      .o_event_valid         (drain_event_valid),
      .o_event_conn          (drain_event_conn),
      .o_event_cells         (drain_event_cells),
      .o_event_flush         (drain_event_flush),
      .i_event_room          (drain_event_room),
      .i_flush_valid         (flush_len_valid),
      .i_flush_conn          (flush_len_conn),
      .i_flush_data_len      (flush_data_len),
      .i_flush_ctl_len       (flush_ctl_len),
      .o_flush_done          (flush_done),
      .o_rd_valid            (o_rd_valid),
      .i_rd_ready            (i_rd_ready),
      .o_rd                  (o_rd),
      .o_drained_valid       (drained_valid),
      .o_drained_conn        (drained_conn),
      .o_drained_list        (drained_list),
      .o_drained_cell        (drained_cell),
      .o_drained_offset      (drained_offset),
      .o_drained_position    (drained_position),
      .i_rewind_valid        (rewind_valid),
      .i_rewind_conn         (rewind_conn),
      .i_rewind_list         (rewind_list),
      .i_rewind_cell         (rewind_cell),
      .i_rewind_offset       (rewind_offset),
      .i_rewind_done         (rewind_done)
  );

  // CREDIT
  logic msg_valid;
  logic msg_ready;
  logic [CONN_A_W-1:0] msg_conn;
  logic msg_all_arrived;
  logic msg_need_reset;
  logic [POS_W-1:0] msg_arrived_end;
  logic [31:0] reserved_total;
  logic close_valid;
  logic [CONN_A_W-1:0] close_conn;

  assign o_close_valid = close_valid;
  always_comb begin
    o_close_conn = '0;
    o_close_conn[CONN_A_W-1:0] = close_conn;
  end

  ero_rx_buf_credit #(
      .CONNS      (CONNS),
      .RXBUF_BYTES(RXBUF_BYTES)
  ) u_credit (
      .i_clk                 (i_clk),
      .i_rst_n               (i_rst_n),
      .i_init_valid          (init_conn_valid),
      .i_init_index          (init_conn),
      .i_cfg_valid           (i_cfg_valid),
      .o_cfg_ready           (o_cfg_ready),
      .i_cfg                 (i_cfg),
      .i_chunk_event_valid   (chunk_event_valid),
      .i_chunk_event_conn    (chunk_event_conn),
      .i_chunk_event_arrived (chunk_event_arrived),
      .i_chunk_event_freed   (chunk_event_freed),
      .i_chunk_event_retired (chunk_event_retired),
      .i_chunk_event_close   (chunk_event_close),
      .i_chunk_event_fence   (chunk_event_fence),
      .i_chunk_event_released(chunk_event_released),
      .i_chunk_event_position(chunk_event_position),
      .o_chunk_event_room    (chunk_event_room),
      .i_drain_event_valid   (drain_event_valid),
      .i_drain_event_conn    (drain_event_conn),
      .i_drain_event_cells   (drain_event_cells),
      .i_drain_event_flush   (drain_event_flush),
      .o_drain_event_room    (drain_event_room),
      .o_rxcr_valid          (o_rxcr_valid),
      .i_rxcr_ready          (i_rxcr_ready),
      .o_rxcr                (o_rxcr),
      .o_msg_valid           (msg_valid),
      .i_msg_ready           (msg_ready),
      .o_msg_conn            (msg_conn),
      .o_msg_all_arrived     (msg_all_arrived),
      .o_msg_need_reset      (msg_need_reset),
      .o_msg_arrived_end     (msg_arrived_end),
      .o_reset_valid         (reset_valid),
      .i_reset_ready         (reset_ready),
      .o_reset_conn          (reset_conn),
      .o_reserved_total      (reserved_total),
      .o_close_valid         (close_valid),
      .o_close_conn          (close_conn)
  );

  // READY AND STATUS
  logic flush_valid;
  logic flush_ready;

  ero_rx_buf_ready #(
      .CONNS(CONNS)
  ) u_ready (
      .i_clk                  (i_clk),
      .i_rst_n                (i_rst_n),
      .i_init_valid           (init_conn_valid),
      .i_init_index           (init_conn),
      .i_init_done            (init_done_r),
      .i_rd_valid             (i_rd_valid),
      .i_rd                   (i_rd),
      .o_rd_ready             (o_rd_ready),
      .i_drain_ready          (drain_ready),
      .o_trim_valid           (trim_valid),
      .o_trim_len             (trim_len),
      .o_reach_valid          (reach_valid),
      .o_reach_list           (reach_list),
      .o_reach                (reach),
      .o_reach_position       (reach_position),
      .i_need_valid           (i_need_valid),
      .i_need                 (i_need),
      .i_readable_valid       (readable_valid),
      .i_readable_conn        (readable_conn),
      .i_readable_list        (readable_list),
      .i_readable_frontier    (readable_frontier),
      .o_readable_ready       (readable_ready),
      .i_ctl_rise_valid       (ctl_rise_valid),
      .i_ctl_rise_conn        (ctl_rise_conn),
      .i_ctl_readable_valid   (ctl_readable_valid),
      .i_ctl_readable_conn    (ctl_readable_conn),
      .i_ctl_readable_frontier(ctl_readable_frontier),
      .i_ctl_readable_rec_end (ctl_readable_rec_end),
      .o_ctl_readable_ready   (ctl_readable_ready),
      .i_msg_valid            (msg_valid),
      .i_msg_conn             (msg_conn),
      .i_msg_all_arrived      (msg_all_arrived),
      .i_msg_need_reset       (msg_need_reset),
      .i_msg_arrived_end      (msg_arrived_end),
      .o_msg_ready            (msg_ready),
      .i_flush_valid          (flush_valid),
      .i_flush_conn           (probe_conn),
      .o_flush_ready          (flush_ready),
      .o_flush_valid          (flush_len_valid),
      .o_flush_conn           (flush_len_conn),
      .o_flush_data_len       (flush_data_len),
      .o_flush_ctl_len        (flush_ctl_len),
      .i_stat_valid           (i_stat_valid),
      .i_stat_conn            (i_stat_conn),
      .o_stat_valid           (o_stat_valid),
      .o_stat                 (o_stat),
      .o_rdy_data             (o_rdy_data),
      .o_rdy_ctl              (o_rdy_ctl)
  );

  // FENCE FLUSH
  // A flush starts once the connection's fence marker has left the write side and the store holds
  // no write or readable position of it. The ready logic then drops the readable bytes of both
  // lists and hands their lengths to the drain, which frees the cells. The marker bits are
  // cleared by the list reset of the next enable.
  typedef enum logic [1:0] {
    FENCE_IDLE,
    FENCE_WAIT,   // for the marker and the store
    FENCE_READY,  // the flush waits for its slot in the ready logic
    FENCE_DRAIN   // the drain frees the cells
  } fence_state_e;

  fence_state_e fence_state_r;
  logic [CONN_A_W-1:0] fence_conn_r;
  logic [CONNS-1:0] marked_r;
  logic fence_ack_r;
  logic flush_cmd;

  assign flush_cmd   = i_fence.valid && i_fence.step == FS_FLUSH;
  assign probe_conn  = fence_conn_r;
  assign flush_valid = fence_state_r == FENCE_READY;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      marked_r <= '0;
    end else begin
      if (chunk_event_valid && chunk_event_fence) begin
        marked_r[chunk_event_conn] <= 1'b1;
      end
      if (head_reset_valid) begin
        marked_r[head_reset_conn] <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fence_state_r <= FENCE_IDLE;
      fence_ack_r   <= 1'b0;
    end else begin
      fence_ack_r <= 1'b0;
      case (fence_state_r)
        FENCE_IDLE: begin
          if (flush_cmd) begin
            fence_state_r <= FENCE_WAIT;
          end
        end
        FENCE_WAIT: begin
          if (marked_r[fence_conn_r] && !probe_busy) begin
            fence_state_r <= FENCE_READY;
          end
        end
        FENCE_READY: begin
          if (flush_ready) begin
            fence_state_r <= FENCE_DRAIN;
          end
        end
        default: begin
          if (flush_done) begin
            fence_state_r <= FENCE_IDLE;
            fence_ack_r   <= 1'b1;
          end
        end
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (fence_state_r == FENCE_IDLE && flush_cmd) begin
      fence_conn_r <= i_fence.conn[CONN_A_W-1:0];
    end
  end

  assign o_fence_ack = fence_ack_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  // Each list holds at most one cell beyond its record bytes, and record bytes are reserved
  // until their cell is freed, so the cells in use stay within the reservations plus two cells
  // per connection.
  logic [31:0] cells_in_use;

  assign cells_in_use = (CELLS) - 32'(free_count);

  a_cells_within_buffer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !init_done_r) cells_in_use <= (CELLS));

  a_cells_within_reservations :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !init_done_r)
      64 * cells_in_use <= reserved_total + 2 * CELL_BYTES * CONNS);

  a_no_ready_in_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !init_done_r |-> !o_chunk_ready && !o_rd_ready);

  a_no_need_in_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !init_done_r |-> !i_need_valid && !i_stat_valid);

  // Fence flushes
  a_flush_one_at_a_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      flush_cmd |-> fence_state_r == FENCE_IDLE);

  a_flush_conn_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) flush_cmd |-> 32'(i_fence.conn) < CONNS);

  // After its marker a connection sends no record byte, only credit and its close.
  a_no_bytes_after_marker :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_chunk_valid && o_chunk_ready && marked_r[i_chunk.conn[CONN_A_W-1:0]] |->
      i_chunk.nbytes == '0);

  // Nothing of the connection is written or made readable once its flush has started.
  a_flush_after_store :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      fence_state_r == FENCE_READY || fence_state_r == FENCE_DRAIN |-> !probe_busy);
`endif

endmodule
