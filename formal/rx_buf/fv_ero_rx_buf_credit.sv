// Proof harness of the receive credit engine at four connections and a 2 KiB buffer.
module fv_ero_rx_buf_credit
  import ero_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Amounts come in cells or bytes of their real range, so the wide fields of the engine carry
    // constant upper bits and the solver reaches further.
    input logic       i_cfg_valid,
    input logic [1:0] i_cfg_conn,
    input logic       i_cfg_enable,
    input logic [4:0] i_cfg_guar_cells,
    input logic [5:0] i_cfg_cap_cells,

    input logic       i_chunk_valid,
    input logic [1:0] i_chunk_conn,
    input logic [6:0] i_chunk_record,    // record bytes
    input logic [6:0] i_chunk_freed,
    input logic [6:0] i_chunk_retired,
    input logic       i_chunk_close,
    input logic       i_chunk_fence,
    input logic [6:0] i_chunk_released,
    input logic [5:0] i_chunk_drained,   // a list read to its end, freed with no byte arriving

    input logic       i_drain_valid,
    input logic [1:0] i_drain_conn,
    input logic [5:0] i_drain_cells,
    input logic       i_drain_flush,

    input logic i_rxcr_ready,
    input logic i_msg_ready,
    input logic i_reset_ready
);

  localparam int CONNS = 4;
  localparam int RXBUF_BYTES = 2048;
  localparam int TOTAL = RXBUF_BYTES - 2 * CELL_BYTES * CONNS;
  localparam int CAP_MAX = 2048;  // K beyond the buffer adds nothing the solver needs
  localparam int CFG_GAP = 4;

  // The opening enables connections 0 and 1 at fixed cycles with these shares, so that a run
  // reaches traffic, fences and closes within the depth the solver affords. Connections 2 and 3
  // may be enabled freely after it.
`ifdef FV_OPENING
  localparam int OPEN_CYCLES = 20;
`else
  localparam int OPEN_CYCLES = 0;
`endif
  localparam logic [4:0] OPEN_GUAR[2] = '{5'd4, 5'd6};
  localparam logic [5:0] OPEN_CAP[2] = '{6'd8, 6'd16};

  typedef logic [15:0] ghost_t;

  // RESET, INIT SWEEP AND OPENING
  // Reset in the first cycle, then the state RAM is cleared one entry a cycle as the buffer does.
  logic started = 1'b0;
  logic [2:0] init_index;
  logic init_valid;
  logic init_done;
  logic [5:0] age;
  logic opening;
  logic [1:0] open_conn;

  always_ff @(posedge i_clk) begin
    started <= 1'b1;
    if (!i_rst_n) begin
      init_index <= '0;
      age <= '0;
    end else begin
      if (init_valid) init_index <= init_index + 1'b1;
      if (age != '1) age <= age + 1'b1;
    end
  end

  assign init_valid = i_rst_n && init_index < 3'(CONNS);
  assign init_done = i_rst_n && !init_valid;
  assign opening = 32'(age) < OPEN_CYCLES;
  assign open_conn = age[3:2] - 2'd1;

  always_comb begin
    assume (i_rst_n == started);
  end

  // INPUTS OF THE ENGINE
  logic cfg_valid;
  logic [1:0] cfg_conn;
  logic cfg_enable;
  logic [4:0] guar_cells;
  logic [5:0] cap_cells;
  cfg_wr_t cfg;
  logic chunk_valid;
  logic [1:0] chunk_conn;
  logic [6:0] chunk_record;
  logic [6:0] chunk_freed;
  logic [6:0] chunk_retired;
  logic chunk_close;
  logic chunk_fence;
  logic [6:0] chunk_released;
  logic [5:0] chunk_drained;
  logic [CREDIT_W:0] chunk_arrived;
  logic [CREDIT_W:0] chunk_position;
  logic drain_valid;
  logic [1:0] drain_conn;
  logic [5:0] drain_cells;
  logic drain_flush;
  logic rxcr_ready;
  logic msg_ready;
  logic reset_ready;

  always_comb begin
    cfg_valid = i_cfg_valid;
    cfg_conn = i_cfg_conn;
    cfg_enable = i_cfg_enable;
    guar_cells = i_cfg_guar_cells;
    cap_cells = i_cfg_cap_cells;
    chunk_valid = i_chunk_valid;
    drain_valid = i_drain_valid;
    rxcr_ready = i_rxcr_ready;
    msg_ready = i_msg_ready;
    reset_ready = i_reset_ready;
    if (opening) begin
      cfg_valid = age == 6'd4 || age == 6'd8;
      cfg_conn = open_conn;
      cfg_enable = 1'b1;
      guar_cells = OPEN_GUAR[open_conn[0]];
      cap_cells = OPEN_CAP[open_conn[0]];
      chunk_valid = 1'b0;
      drain_valid = 1'b0;
      rxcr_ready = 1'b1;
      msg_ready = 1'b1;
      reset_ready = 1'b1;
    end

    cfg = '0;
    cfg.conn = CONN_ID_W'(cfg_conn);
    cfg.mode.enable = cfg_enable;
    cfg.mode.guar = CREDIT_W'({guar_cells, 6'd0});
    cfg.mode.cap = CREDIT_W'({cap_cells, 6'd0});
  end

  assign chunk_conn = i_chunk_conn;
  assign chunk_record = i_chunk_record;
  assign chunk_freed = i_chunk_freed;
  assign chunk_retired = i_chunk_retired;
  assign chunk_close = i_chunk_close;
  assign chunk_fence = i_chunk_fence;
  assign chunk_released = i_chunk_released;
  assign chunk_drained = i_chunk_drained;
  assign chunk_arrived = (CREDIT_W + 1)'(chunk_record) + (CREDIT_W + 1)'(chunk_freed) +
      (CREDIT_W + 1)'(chunk_retired);
  // The write side's list positions move only by record bytes. Eight bits of them are enough
  // for the solver, which compares them only for equality.
  logic [CONNS-1:0][7:0] written;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      written <= '0;
    end else if (chunk_valid) begin
      written[chunk_conn] <= written[chunk_conn] + 8'(chunk_record);
    end
  end

  assign chunk_position = (CREDIT_W + 1)'(written[chunk_conn] + 8'(chunk_record));
  assign drain_conn = i_drain_conn;
  assign drain_cells = i_drain_cells;
  assign drain_flush = i_drain_flush;

  logic cfg_ready;
  logic chunk_room;
  logic drain_room;
  logic rxcr_valid;
  credit_t rxcr;
  logic msg_valid;
  logic [1:0] msg_conn;
  logic msg_all_arrived;
  logic msg_need_reset;
  logic [CREDIT_W:0] msg_arrived_end;
  logic reset_valid;
  logic [1:0] reset_conn;
  logic [31:0] reserved_total;

  ero_rx_buf_credit #(
      .CONNS      (CONNS),
      .RXBUF_BYTES(RXBUF_BYTES)
  ) dut (
      .i_clk                 (i_clk),
      .i_rst_n               (i_rst_n),
      .i_init_valid          (init_valid),
      .i_init_index          (init_index[1:0]),
      .i_cfg_valid           (cfg_valid),
      .o_cfg_ready           (cfg_ready),
      .i_cfg                 (cfg),
      .i_chunk_event_valid   (chunk_valid),
      .i_chunk_event_conn    (chunk_conn),
      .i_chunk_event_arrived (chunk_arrived),
      .i_chunk_event_freed   ((CREDIT_W + 1)'(chunk_freed) + (CREDIT_W + 1)'(chunk_drained)),
      .i_chunk_event_retired ((CREDIT_W + 1)'(chunk_retired)),
      .i_chunk_event_close   (chunk_close),
      .i_chunk_event_fence   (chunk_fence),
      .i_chunk_event_released((CREDIT_W + 1)'(chunk_released)),
      .i_chunk_event_position(chunk_position),
      .o_chunk_event_room    (chunk_room),
      .i_drain_event_valid   (drain_valid),
      .i_drain_event_conn    (drain_conn),
      .i_drain_event_cells   (14'(drain_cells)),
      .i_drain_event_flush   (drain_flush),
      .o_drain_event_room    (drain_room),
      .o_rxcr_valid          (rxcr_valid),
      .i_rxcr_ready          (rxcr_ready),
      .o_rxcr                (rxcr),
      .o_msg_valid           (msg_valid),
      .i_msg_ready           (msg_ready),
      .o_msg_conn            (msg_conn),
      .o_msg_all_arrived     (msg_all_arrived),
      .o_msg_need_reset      (msg_need_reset),
      .o_msg_arrived_end     (msg_arrived_end),
      .o_reset_valid         (reset_valid),
      .i_reset_ready         (reset_ready),
      .o_reset_conn          (reset_conn),
      .o_reserved_total      (reserved_total)
  );

  // GHOSTS
  // The checker bound into the engine counts each connection's bytes. What the neighbours
  // guarantee is stated on those counts, plus the connections enabled since reset and the
  // cycles since the last configuration write.
  logic [CONNS-1:0] opened;
  logic [2:0] cfg_age;
  ghost_t [CONNS-1:0] held;  // record bytes in the buffer
  ghost_t [CONNS-1:0] unused;  // credit taken on rxcr and not yet used
  ghost_t guar_enabled;

  always_comb begin
    guar_enabled = '0;
    for (int conn = 0; conn < CONNS; conn++) begin
      held[conn] = dut.u_credit_check.arrived[conn] - dut.u_credit_check.freed[conn] -
          dut.u_credit_check.retired[conn];
      unused[conn] = dut.u_credit_check.granted[conn] - dut.u_credit_check.arrived[conn];
      if (dut.u_credit_check.enabled[conn]) begin
        guar_enabled += ghost_t'(dut.u_credit_check.guar[conn]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      opened  <= '0;
      cfg_age <= '0;
    end else begin
      if (cfg_valid) begin
        cfg_age <= '0;
      end else if (cfg_age != '1) begin
        cfg_age <= cfg_age + 1'b1;
      end
      if (cfg_valid && cfg_enable) opened[cfg_conn] <= 1'b1;
    end
  end

  // ENVIRONMENT
  logic   chunk_closed;
  logic   chunk_marked;
  ghost_t chunk_held;
  ghost_t drain_held;
  ghost_t drained;

  assign chunk_closed = dut.u_credit_check.closed[chunk_conn];
  assign chunk_marked = dut.u_credit_check.marked[chunk_conn];
  assign chunk_held = held[chunk_conn];
  assign drain_held = held[drain_conn];
  assign drained = ghost_t'({drain_cells, 6'd0});

  always_comb begin
    if (!init_done) begin
      assume (!cfg_valid && !chunk_valid && !drain_valid);
    end

    // Configuration as the mode table commits it: writes only with ready and at least CFG_GAP
    // cycles apart, G of two cells or more, G and K locked while enabled, the sum of G within the
    // buffer, and a disable only once the fence has flushed the lists. An enable comes once the
    // close and every event of the connection's previous life have been applied, and that life
    // then holds no record byte. A disable may also meet a grant of it still waiting on rxcr,
    // which the register block refuses, so the proofs cover that case too.
    if (cfg_valid) begin
      assume (cfg_ready && cfg_age >= 3'(CFG_GAP - 1));
      assume (guar_cells >= 5'd2 && guar_cells <= 5'(TOTAL / CELL_BYTES));
      assume (cap_cells <= 6'(CAP_MAX / CELL_BYTES));
      if (dut.u_credit_check.enabled[cfg_conn]) begin
        assume (cfg.mode.guar == dut.u_credit_check.guar[cfg_conn]);
        assume (cfg.mode.cap == dut.u_credit_check.cap[cfg_conn]);
        if (!cfg_enable) assume (dut.u_credit_check.flushed[cfg_conn]);
      end else if (cfg_enable) begin
        assume (guar_enabled + ghost_t'(cfg.mode.guar) <= ghost_t'(TOTAL));
        assume (held[cfg_conn] == '0);
        assume (!opened[cfg_conn] || (dut.u_credit_check.closed[cfg_conn] &&
                                      dut.u_credit_check.flushed[cfg_conn] &&
                                      dut.u_credit_check.i_settled));
      end
    end

    // Chunk events as the write side sends them: only with room, bytes only against credit taken
    // on rxcr, at most one chunk of record bytes and one slice of freed and retired bytes, no
    // record byte after the fence marker, one marker and one close, and released tail bytes only
    // with the close. A list read to its end frees its bytes in the tail cell, fewer than a cell,
    // and never after the marker or the close. After the close only a bare marker may follow.
    if (chunk_valid) begin
      assume (chunk_room && opened[chunk_conn]);
      assume (ghost_t'(chunk_arrived) <= unused[chunk_conn]);
      assume (chunk_record <= 7'(BEAT_BYTES));
      assume (chunk_freed <= 7'(BEAT_BYTES) && chunk_retired <= 7'(BEAT_BYTES));
      if (chunk_marked) assume (chunk_record == '0);
      if (chunk_fence) assume (dut.u_credit_check.enabled[chunk_conn] && !chunk_marked);
      if (chunk_close) begin
        assume (ghost_t'(chunk_released) <= chunk_held + ghost_t'(chunk_record));
      end else begin
        assume (chunk_released == '0);
      end
      if (chunk_closed) assume (chunk_fence && !chunk_close && chunk_arrived == '0);
      if (chunk_closed || chunk_marked) assume (chunk_drained == '0);
      assume (ghost_t'(chunk_drained) + ghost_t'(chunk_released) <=
              chunk_held + ghost_t'(chunk_record));
    end else begin
      assume (chunk_drained == '0);
    end

    // Drain events: whole cells of record bytes, none after the flush, and the flush only after
    // the marker has been given.
    if (drain_valid) begin
      assume (drain_room && !dut.u_credit_check.flushed[drain_conn]);
      assume (drained <= drain_held);
      if (drain_flush) assume (dut.u_credit_check.marked[drain_conn]);
    end
    if (chunk_valid && drain_valid && chunk_conn == drain_conn) begin
      assume (drained + ghost_t'(chunk_released) + ghost_t'(chunk_drained) <= drain_held);
    end
  end

  // REACHABILITY
  // Covers that show the checks meet the states they are about
`ifdef FV_COVER
  logic idle;
  logic [CONNS-1:0] drained_seen;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      drained_seen <= '0;
    end else if (chunk_valid && chunk_drained != '0) begin
      drained_seen[chunk_conn] <= 1'b1;
    end
  end

  assign idle = dut.u_credit_check.i_idle;

  always_ff @(posedge i_clk) begin
    if (init_done) begin
      // Credit freed and granted again
      cover (idle && dut.u_credit_check.freed[0] != '0 &&
             dut.u_credit_check.granted[0] > ghost_t'({OPEN_GUAR[0], 6'd0}));
      // A list read to its end frees its tail bytes, which are granted again
      cover (idle && drained_seen[0] &&
             dut.u_credit_check.granted[0] > ghost_t'({OPEN_GUAR[0], 6'd0}));
      // Fenced with unused credit still reserved
      cover (idle && dut.u_credit_check.marked[0] && unused[0] != '0 &&
             dut.u_credit_check.reserved[0] != '0);
      // Flushed and closed after credit was taken, so the close retired it
      cover (idle && dut.u_credit_check.flushed[0] && dut.u_credit_check.closed[0] &&
             dut.u_credit_check.granted[0] != '0);
      // A grant offered on rxcr at the close leaves after it
      cover (dut.u_credit_check.kept_left[0] && dut.u_credit_check.kept[0] != '0);
      // Disabled after the close with no grant on rxcr
      cover (dut.u_credit_check.shut[0]);
      // All-arrived raised after record bytes, with their list positions
      cover (dut.u_credit_check.i_rise_valid && dut.u_credit_check.i_rise_end != '0);
    end
  end
`endif

endmodule
