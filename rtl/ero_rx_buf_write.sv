// Chunk intake of the receive buffer: list tails, cell fill, allocation and cell writes.
module ero_rx_buf_write
  import ero_pkg::*;
#(
    parameter int CONNS = 1024,
    parameter int RXBUF_BYTES = 262144,
    localparam int CONN_A_W = $clog2(CONNS),
    localparam int CELLS = RXBUF_BYTES / CELL_BYTES,
    localparam int CELL_W = $clog2(CELLS),
    localparam int POS_W = CREDIT_W + 1,
    localparam int RES_W = CREDIT_W + 1,
    localparam int FILL_W = $clog2(CELL_BYTES)
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic                i_init_valid,
    input logic [CONN_A_W-1:0] i_init_index,
    input logic                i_init_done,

    input  logic       i_chunk_valid,
    output logic       o_chunk_ready,
    input  rxb_chunk_t i_chunk,

    output logic              o_readback_valid,
    output logic [CELL_W-1:0] o_readback_cell,
    output logic              o_readback_first,
    input  logic              i_readback_grant,

    output logic [3:0] o_claim_fill,
    output logic [3:0] o_claim_prefetch,
    input logic [BEAT_W-1:0] i_readback_data,

    output logic  [1:0]               o_push_valid,
    output logic  [1:0][  CELL_W-1:0] o_push_cell,
    output logic  [1:0][CONN_A_W-1:0] o_push_conn,
    output list_e [1:0]               o_push_list,
    output logic  [1:0][   POS_W-1:0] o_push_frontier,
    output logic  [1:0][  BEAT_W-1:0] o_push_data,
    output logic  [1:0]               o_push_rec_end,
    input  logic                      i_push_room,

    output logic              o_next_write_valid,
    output logic [CELL_W-1:0] o_next_write_cell,
    output logic [CELL_W-1:0] o_next_write_value,

    input  logic              i_free_valid,
    input  logic [CELL_W-1:0] i_free_cell,
    output logic              o_free_pop,

    output logic                o_event_valid,
    output logic [CONN_A_W-1:0] o_event_conn,
    output logic [   RES_W-1:0] o_event_arrived,
    output logic [   RES_W-1:0] o_event_freed,
    output logic [   RES_W-1:0] o_event_retired,
    output logic                o_event_close,
    output logic                o_event_fence,
    output logic [   RES_W-1:0] o_event_released,
    output logic [   POS_W-1:0] o_event_position,  // data plus control tail positions after it
    input  logic                i_event_room,

    input  logic                i_reset_valid,
    input  logic [CONN_A_W-1:0] i_reset_conn,
    output logic                o_reset_ready,

    output logic                o_head_reset_valid,
    output logic [CONN_A_W-1:0] o_head_reset_conn,
    output logic [  CELL_W-1:0] o_head_reset_data_cell,
    output logic [  CELL_W-1:0] o_head_reset_ctl_cell,
    input  logic                i_head_reset_room,

    // Ends of drain reads inside a cell, and whether each was the list's tail
    input  logic                 i_drained_valid,
    input  logic  [CONN_A_W-1:0] i_drained_conn,
    input  list_e                i_drained_list,
    input  logic  [  CELL_W-1:0] i_drained_cell,
    input  logic  [  FILL_W-1:0] i_drained_offset,
    input  logic  [   POS_W-1:0] i_drained_position,
    output logic                 o_rewind_valid,
    output logic  [CONN_A_W-1:0] o_rewind_conn,
    output list_e                o_rewind_list,
    output logic  [  CELL_W-1:0] o_rewind_cell,
    output logic  [  FILL_W-1:0] o_rewind_offset,
    output logic                 o_rewind_done
);

  localparam int DRAINED_DEPTH = 8;
  localparam int DRAINED_URGENT = 4;  // queued ends that go ahead of chunks
  localparam int DRAINED_PATIENCE = 15;  // cycles the oldest end waits before it goes ahead
  localparam int DRAINED_COUNT_W = $clog2(DRAINED_DEPTH + 1);
  localparam int DRAINED_WAIT_W = $clog2(DRAINED_PATIENCE + 1);

  typedef struct packed {
    logic [CELL_W-1:0] cell_id;   // tail cell
    logic [FILL_W-1:0] fill;      // bytes in the tail cell
    logic [POS_W-1:0]  position;  // stream position of the next byte
  } tail_t;

  typedef struct packed {
    logic  stopped;  // fence marker or close seen, no rewind until the next enable
    tail_t ctl;
    tail_t data;
  } word_t;

  function automatic logic same_list(input logic [CONN_ID_W-1:0] conn_a, input list_e list_a,
                                     input logic [CONN_ID_W-1:0] conn_b, input list_e list_b);
    return conn_a == conn_b && list_a == list_b;
  endfunction

  function automatic tail_t tail_of(input tail_t ctl, input tail_t data, input list_e list);
    return (list == LIST_CTL) ? ctl : data;
  endfunction

  // INPUT QUEUE
  logic input_valid;
  logic input_pop;
  logic input_ready;
  logic direct_take;  // a chunk that bypasses the empty input queue
  rxb_chunk_t input_chunk;
  logic [1:0] input_count;
  logic input_empty;
  logic input_full;

  ero_fifo #(
      .WIDTH($bits(rxb_chunk_t)),
      .DEPTH(2)
  ) u_input_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_chunk_valid && o_chunk_ready && !direct_take),
      .o_ready(input_ready),
      .i_data (i_chunk),
      .o_valid(input_valid),
      .i_ready(input_pop),
      .o_data (input_chunk),
      .o_count(input_count),
      .o_empty(input_empty),
      .o_full (input_full)
  );

  assign o_chunk_ready = input_ready && i_init_done;

  logic unused_input_status;
  assign unused_input_status = ^{input_count, input_empty, input_full};

  // PIPELINE
  // S0 reads the tail RAM, S2 decides on its read data whether the tail cell must be read back
  // and asks for it, S4 fills the cell and writes. Only S4 stalls, and then the whole pipeline
  // holds, with the RAM's read data held as well. Each stage takes the last tail write on entry,
  // because its RAM read may have missed it.
  logic s2_valid;
  rxb_chunk_t s2_chunk;
  logic s2_reset;  // list reset of a newly enabled connection, not a chunk
  logic s2_drained;  // drained end, not a chunk
  logic [CELL_W-1:0] s2_drained_cell;
  logic [FILL_W-1:0] s2_drained_offset;
  logic [POS_W-1:0] s2_drained_position;
  logic s2_issued;  // the read-back was granted
  logic s2_fresh;  // read-back data arrives in this cycle
  logic s2_have;  // read-back data is held
  logic [BEAT_W-1:0] s2_readback_data;
  logic s4_valid;
  rxb_chunk_t s4_chunk;
  logic s4_reset;
  logic s4_drained;
  logic [CELL_W-1:0] s4_drained_cell;
  logic [FILL_W-1:0] s4_drained_offset;
  logic [POS_W-1:0] s4_drained_position;
  word_t s4_word;
  logic s4_readback;
  logic [CELL_W-1:0] s4_readback_cell;
  logic s4_issued;
  logic s4_fresh;
  logic s4_have;
  logic [BEAT_W-1:0] s4_readback_data;
  logic advance;
  logic s4_stall;

  word_t ram_rdata;
  logic write_valid;
  logic [CONN_A_W-1:0] write_conn;
  word_t write_word;
  logic last_write_valid;
  logic [CONN_A_W-1:0] last_write_conn;
  word_t last_write_word;

  logic open_valid_r;
  logic [CONN_A_W-1:0] open_conn_r;
  list_e open_list_r;
  logic open_dirty_r;
  logic [BEAT_W-1:0] open_data_r;

  function automatic word_t latest(input word_t word, input logic [CONN_A_W-1:0] conn,
                                   input logic lw_valid, input logic [CONN_A_W-1:0] lw_conn,
                                   input word_t lw_word);
    return (lw_valid && lw_conn == conn) ? lw_word : word;
  endfunction

  // DRAINED ENDS
  // The drain reports every read that ends inside a cell and takes every readable byte of its list.
  // If that cell is still the list's tail and holds no later byte, the list is empty, and the tail
  // is rewound to byte 0 of the same cell. Its bytes are freed at once, so a connection never waits
  // for credit held by bytes it has already drained, and the cell stays the one set aside for the
  // tail.
  logic drained_valid;
  logic drained_take;
  logic drained_urgent;
  logic [CONN_A_W-1:0] drained_conn;
  list_e drained_list;
  logic [CELL_W-1:0] drained_cell;
  logic [FILL_W-1:0] drained_offset;
  logic [POS_W-1:0] drained_position;
  logic drained_push_ready;
  logic [DRAINED_COUNT_W-1:0] drained_count;
  logic drained_empty;
  logic drained_full;

  ero_fifo #(
      .WIDTH(CONN_A_W + 1 + CELL_W + FILL_W + POS_W),
      .DEPTH(DRAINED_DEPTH)
  ) u_drained_fifo (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_drained_valid),
      .o_ready(drained_push_ready),
      .i_data({
        i_drained_conn, i_drained_list, i_drained_cell, i_drained_offset, i_drained_position
      }),
      .o_valid(drained_valid),
      .i_ready(drained_take),
      .o_data({drained_conn, drained_list, drained_cell, drained_offset, drained_position}),
      .o_count(drained_count),
      .o_empty(drained_empty),
      .o_full(drained_full)
  );

  logic unused_drained_status;
  assign unused_drained_status = ^{drained_empty, drained_full};

  // A list reset goes ahead of any waiting chunk. It is queued before the enable grant is made, so
  // no chunk of the new connection can pass it. A drained end takes a cycle without a chunk, or
  // goes first once half its queue is used or the oldest has waited DRAINED_PATIENCE cycles. A
  // chunk that finds the input queue empty goes straight to S0 and saves the queue's cycle.
  logic reset_take;
  logic chunk_waiting;
  logic s0_valid;
  rxb_chunk_t s0_chunk;

  assign advance = !s4_stall;
  assign chunk_waiting = input_valid || (i_chunk_valid && o_chunk_ready);

  logic [DRAINED_WAIT_W-1:0] drained_wait_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      drained_wait_r <= '0;
    end else if (!drained_valid || drained_take) begin
      drained_wait_r <= '0;
    end else if (drained_wait_r != DRAINED_WAIT_W'(DRAINED_PATIENCE)) begin
      drained_wait_r <= drained_wait_r + 1'b1;
    end
  end

  assign drained_urgent = drained_count >= DRAINED_COUNT_W'(DRAINED_URGENT) ||
      drained_wait_r == DRAINED_WAIT_W'(DRAINED_PATIENCE);

  // RESET ORDER
  // A list reset waits until every end that was queued when it arrived has left, and those ends
  // go ahead of chunks meanwhile. An end of the previous life is thus decided before the reset
  // clears the stop bit. An end that arrives after the reset finds the fill at zero, and could
  // match again only after the list's stream position has wrapped.
  logic reset_seen_r;
  logic [DRAINED_COUNT_W-1:0] reset_ahead_r;
  logic [DRAINED_COUNT_W-1:0] reset_ahead;

  assign reset_ahead = reset_seen_r ? reset_ahead_r : drained_count;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reset_seen_r  <= 1'b0;
      reset_ahead_r <= '0;
    end else begin
      reset_seen_r  <= i_reset_valid && !reset_take;
      reset_ahead_r <= reset_ahead - DRAINED_COUNT_W'(drained_take);
    end
  end

  assign reset_take = advance && i_reset_valid && !i_init_valid && reset_ahead == '0;
  assign drained_take = advance && drained_valid && !i_init_valid && !reset_take &&
      (drained_urgent || i_reset_valid || !chunk_waiting);
  assign input_pop = advance && input_valid && !i_init_valid && !i_reset_valid && !drained_take;
  assign direct_take = advance && !input_valid && !i_init_valid && !i_reset_valid &&
      !drained_take && i_chunk_valid && o_chunk_ready;
  assign s0_valid = reset_take || input_pop || direct_take || drained_take;
  assign o_reset_ready = reset_take;

  always_comb begin
    s0_chunk = input_valid ? input_chunk : i_chunk;
    if (drained_take) begin
      s0_chunk = '0;
      s0_chunk.conn[CONN_A_W-1:0] = drained_conn;
      s0_chunk.list = drained_list;
    end else if (i_reset_valid) begin
      s0_chunk = '0;
      s0_chunk.conn[CONN_A_W-1:0] = i_reset_conn;
    end
  end

  ero_ram_1r1w #(
      .DEPTH(CONNS),
      .WIDTH($bits(word_t))
  ) u_tail_ram (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_re   (s0_valid),
      .i_raddr(s0_chunk.conn[CONN_A_W-1:0]),
      .o_rdata(ram_rdata),
      .i_we   (write_valid),
      .i_waddr(write_conn),
      .i_wdata(write_word)
  );

  // S4 RESULT SEEN BY S2
  tail_t s4_tail;
  tail_t s4_tail_next;

  // S2: READ-BACK DECISION
  // The tail cell is read back when it holds bytes and the open cell will belong to another list
  // when the chunk reaches S4. That list is the one of the chunk in S4 if it carries bytes, else
  // the open cell's. A chunk of the same list in S4 writes its tail in this cycle, so its result
  // is taken.
  word_t s2_current;
  tail_t s2_tail;
  logic  s2_open_match;
  logic  s2_readback;

  assign s2_current = latest(
      ram_rdata, s2_chunk.conn[CONN_A_W-1:0], last_write_valid, last_write_conn, last_write_word
  );

  always_comb begin
    s2_tail = tail_of(s2_current.ctl, s2_current.data, s2_chunk.list);
    if (s4_valid && s4_chunk.conn == s2_chunk.conn) begin
      if (s4_reset) begin
        s2_tail.fill = '0;
      end else if (s4_chunk.list == s2_chunk.list) begin
        s2_tail = s4_tail_next;
      end
    end
    if (s4_valid && s4_chunk.nbytes != '0) begin
      s2_open_match = same_list(s4_chunk.conn, s4_chunk.list, s2_chunk.conn, s2_chunk.list);
    end else begin
      s2_open_match = open_valid_r && open_conn_r == s2_chunk.conn[CONN_A_W-1:0] &&
          open_list_r == s2_chunk.list;
    end
    s2_readback = s2_valid && s2_chunk.nbytes != '0 && s2_tail.fill != '0 && !s2_open_match;
  end

  logic unused_s2_position;
  assign unused_s2_position = ^s2_tail.position;

  // READ-BACK
  // A read-back is asked for from S2, where a drain read or a control write may hold its bank,
  // or from S4 if the chunk got there first. S4 waits for its data, so its read-back goes ahead
  // of the drain.
  logic s4_asks;
  logic grant_s2;
  logic grant_s4;

  assign s4_asks = s4_valid && s4_readback && !s4_issued;
  assign o_readback_valid = s4_asks || (s2_readback && !s2_issued);
  assign o_readback_cell = s4_asks ? s4_readback_cell : s2_tail.cell_id;
  assign o_readback_first = s4_asks;

  assign grant_s4 = i_readback_grant && s4_asks;
  assign grant_s2 = i_readback_grant && !s4_asks;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_valid <= 1'b0;
      s4_valid <= 1'b0;
    end else if (advance) begin
      s2_valid <= s0_valid;
      s4_valid <= s2_valid;
    end
  end

  // Read-back data is valid only in the cycle after the read, so it is kept with the chunk that
  // asked for it, whichever stage that chunk is in by then.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_issued <= 1'b0;
      s2_fresh <= 1'b0;
      s2_have <= 1'b0;
      s4_readback <= 1'b0;
      s4_issued <= 1'b0;
      s4_fresh <= 1'b0;
      s4_have <= 1'b0;
    end else if (advance) begin
      s2_issued <= 1'b0;
      s2_fresh <= 1'b0;
      s2_have <= 1'b0;
      s4_readback <= s2_readback;
      s4_issued <= s2_issued || grant_s2;
      s4_fresh <= grant_s2;
      s4_have <= s2_have || s2_fresh;
    end else begin
      s2_issued <= s2_issued || grant_s2;
      s2_fresh  <= grant_s2;
      s2_have   <= s2_have || s2_fresh;
      s4_issued <= s4_issued || grant_s4;
      s4_fresh  <= grant_s4;
      s4_have   <= s4_have || s4_fresh;
    end
  end

  always_ff @(posedge i_clk) begin
    if (advance) begin
      s2_chunk <= s0_chunk;
      s2_reset <= reset_take;
      s2_drained <= drained_take;
      s2_drained_cell <= drained_cell;
      s2_drained_offset <= drained_offset;
      s2_drained_position <= drained_position;
      s4_chunk <= s2_chunk;
      s4_reset <= s2_reset;
      s4_drained <= s2_drained;
      s4_drained_cell <= s2_drained_cell;
      s4_drained_offset <= s2_drained_offset;
      s4_drained_position <= s2_drained_position;
      s4_word <= s2_current;
      s4_readback_cell <= s2_tail.cell_id;
      s4_readback_data <= s2_fresh ? i_readback_data : s2_readback_data;
    end else begin
      if (s2_fresh) begin
        s2_readback_data <= i_readback_data;
      end
      if (s4_fresh) begin
        s4_readback_data <= i_readback_data;
      end
    end
  end

  // S4: FILL AND WRITE
  word_t s4_current;
  logic [BEAT_W-1:0] base;
  logic [2*BEAT_W-1:0] shifted;
  logic [BEAT_BYTES-1:0] lane_mask;
  logic [BEAT_W-1:0] filled;
  logic [FILL_W:0] fill_sum;
  logic cell_full;
  logic [BEAT_W-1:0] tail_data;
  logic tail_dirty;
  logic trigger;
  logic write_tail;
  logic run_end;
  logic [RES_W-1:0] arrived;
  logic event_wanted;
  logic chunk_event;
  rxb_chunk_t chunk;

  assign chunk = s4_chunk;
  assign s4_current = latest(
      s4_word, chunk.conn[CONN_A_W-1:0], last_write_valid, last_write_conn, last_write_word
  );
  assign s4_tail = tail_of(s4_current.ctl, s4_current.data, chunk.list);

  always_comb begin
    base = open_data_r;
    if (s4_readback) begin
      base = s4_fresh ? i_readback_data : s4_readback_data;
    end
    shifted = {{BEAT_W{1'b0}}, chunk.data} << (8 * int'(s4_tail.fill));
    for (int lane = 0; lane < BEAT_BYTES; lane++) begin
      lane_mask[lane] = lane >= int'(s4_tail.fill) &&
          lane < int'(s4_tail.fill) + int'(chunk.nbytes);
      filled[8*lane+:8] = lane_mask[lane] ? shifted[8*lane+:8] : base[8*lane+:8];
    end
  end

  assign fill_sum  = (FILL_W + 1)'(s4_tail.fill) + chunk.nbytes;
  assign cell_full = fill_sum[FILL_W];

  // A control chunk claims banks ahead of the drain: in S2 the bank of its tail cell for the
  // read-back, in S4 the banks of the cells it writes. The claims may be spent on a chunk that
  // reads or writes no cell, which costs the drain a cycle.
  logic s2_claims;
  logic s4_claims;

  assign s2_claims = s2_valid && !s2_reset && s2_chunk.list == LIST_CTL && s2_chunk.nbytes != '0;
  assign s4_claims = s4_valid && !s4_reset && s4_chunk.list == LIST_CTL && s4_chunk.nbytes != '0;

  always_comb begin
    o_claim_prefetch = '0;
    o_claim_fill = '0;
    if (s2_claims) begin
      o_claim_prefetch[s2_tail.cell_id[1:0]] = 1'b1;
    end
    if (s4_claims) begin
      o_claim_fill[s4_readback_cell[1:0]] = 1'b1;
      if (cell_full) begin
        o_claim_fill[i_free_cell[1:0]] = 1'b1;
      end
    end
  end

  assign run_end = !(s2_valid && !s2_reset && !s2_drained && same_list(
      s2_chunk.conn, s2_chunk.list, chunk.conn, chunk.list
  ));
  assign trigger = run_end || chunk.close || chunk.fence ||
      (chunk.list == LIST_DATA && chunk.seg_end) || (chunk.list == LIST_CTL && chunk.rec_end);

  // REWIND
  // The drained end must still be the tail's end. The stream position is compared as well as
  // the cell and fill, because the cell may have been left, freed and taken again as the same
  // list's tail while the end waited. A dirty open cell of the list holds bytes the drain has not
  // seen, which the fill already tells, and is checked as well.
  logic rewind;

  assign rewind = s4_drained && !s4_current.stopped && s4_drained_offset != '0 &&
      s4_tail.position == s4_drained_position && s4_tail.cell_id == s4_drained_cell &&
      s4_tail.fill == s4_drained_offset &&
      !(open_valid_r && open_dirty_r && open_conn_r == chunk.conn[CONN_A_W-1:0] &&
        open_list_r == chunk.list);

  assign o_rewind_valid = s4_valid && advance && s4_drained;
  assign o_rewind_conn = chunk.conn[CONN_A_W-1:0];
  assign o_rewind_list = chunk.list;
  assign o_rewind_cell = s4_drained_cell;
  assign o_rewind_offset = s4_drained_offset;
  assign o_rewind_done = rewind;

  // A chunk without bytes rewrites the tail cell only when it is still open and dirty, so it
  // never needs a read-back.
  always_comb begin
    s4_tail_next.fill = rewind ? '0 : fill_sum[FILL_W-1:0];
    s4_tail_next.position = s4_tail.position + POS_W'(chunk.nbytes);
    s4_tail_next.cell_id = cell_full ? i_free_cell : s4_tail.cell_id;
    tail_data = cell_full ? shifted[BEAT_W+:BEAT_W] : filled;
    if (chunk.nbytes == '0) begin
      tail_dirty = !s4_reset && !s4_drained && open_dirty_r && open_valid_r &&
          open_conn_r == chunk.conn[CONN_A_W-1:0] && open_list_r == chunk.list;
    end else begin
      tail_dirty = s4_tail_next.fill != '0;
    end
    write_tail = tail_dirty && trigger;
  end

  always_comb begin
    o_push_valid = '0;
    o_push_cell = '0;
    o_push_conn = '0;
    o_push_list = '0;
    o_push_frontier = '0;
    o_push_data = '0;
    o_push_rec_end = '0;
    if (s4_valid && advance && cell_full) begin
      o_push_valid[0] = 1'b1;
      o_push_cell[0] = s4_tail.cell_id;
      o_push_data[0] = filled;
      o_push_frontier[0] = s4_tail.position + POS_W'(BEAT_BYTES - int'(s4_tail.fill));
      o_push_rec_end[0] = chunk.list == LIST_CTL && chunk.rec_end && !write_tail;
      if (write_tail) begin
        o_push_valid[1] = 1'b1;
        o_push_cell[1] = s4_tail_next.cell_id;
        o_push_data[1] = tail_data;
        o_push_frontier[1] = s4_tail_next.position;
        o_push_rec_end[1] = chunk.list == LIST_CTL && chunk.rec_end;
      end
    end else if (s4_valid && advance && write_tail) begin
      o_push_valid[0] = 1'b1;
      o_push_cell[0] = s4_tail_next.cell_id;
      o_push_data[0] = tail_data;
      o_push_frontier[0] = s4_tail_next.position;
      o_push_rec_end[0] = chunk.list == LIST_CTL && chunk.rec_end;
    end
    for (int port = 0; port < 2; port++) begin
      o_push_conn[port] = chunk.conn[CONN_A_W-1:0];
      o_push_list[port] = chunk.list;
    end
  end

  assign arrived = RES_W'(chunk.nbytes) + RES_W'(chunk.credit_free) + RES_W'(chunk.credit_retire);
  assign event_wanted = chunk_event || rewind;
  assign chunk_event = chunk.nbytes != '0 || chunk.credit_free != '0 || chunk.credit_retire != '0 ||
      chunk.close || chunk.fence;

  // Every drained end waits for event room, so the stall does not wait for the tail compare.
  assign s4_stall = s4_valid && ((cell_full && !i_free_valid) || !i_push_room ||
                                 ((chunk_event || s4_drained) && !i_event_room) ||
                                 (s4_reset && !i_head_reset_room) ||
                                 (s4_readback && !s4_have && !s4_fresh));

  assign o_free_pop = s4_valid && advance && cell_full;
  assign o_next_write_valid = s4_valid && advance && cell_full;
  assign o_next_write_cell = s4_tail.cell_id;
  assign o_next_write_value = i_free_cell;

  assign o_event_valid = s4_valid && advance && event_wanted;
  assign o_event_conn = chunk.conn[CONN_A_W-1:0];
  assign o_event_arrived = arrived;
  assign o_event_freed = RES_W'(chunk.credit_free) + (rewind ? RES_W'(s4_drained_offset) : '0);
  assign o_event_retired = RES_W'(chunk.credit_retire);
  assign o_event_close = chunk.close;
  assign o_event_fence = chunk.fence;
  assign o_event_position = s4_current.data.position + s4_current.ctl.position +
      POS_W'(chunk.nbytes);

  // After the close no byte is added, so the bytes left in the tail cells are never freed by the
  // drain. They sit in the cells set aside for each list and are released at once.
  always_comb begin
    o_event_released = '0;
    if (chunk.close) begin
      o_event_released = RES_W'(s4_tail_next.fill) +
          RES_W'((chunk.list == LIST_CTL) ? s4_current.data.fill : s4_current.ctl.fill);
    end
  end

  // LIST RESET
  // The lists restart at byte 0 of their tail cells, which the drain takes as its heads.
  assign o_head_reset_valid = s4_valid && s4_reset && advance;
  assign o_head_reset_conn = chunk.conn[CONN_A_W-1:0];
  assign o_head_reset_data_cell = s4_current.data.cell_id;
  assign o_head_reset_ctl_cell = s4_current.ctl.cell_id;

  // TAIL RAM WRITE
  always_comb begin
    write_valid = s4_valid && advance;
    write_conn  = chunk.conn[CONN_A_W-1:0];
    write_word  = s4_current;
    if (chunk.list == LIST_CTL) begin
      write_word.ctl = s4_tail_next;
    end else begin
      write_word.data = s4_tail_next;
    end
    if (chunk.close || chunk.fence) begin
      write_word.stopped = 1'b1;
    end
    if (s4_reset) begin
      write_word.data.fill = '0;
      write_word.ctl.fill  = '0;
      write_word.stopped   = 1'b0;
    end
    if (i_init_valid) begin
      write_valid = 1'b1;
      write_conn = i_init_index;
      write_word.stopped = 1'b0;
      write_word.data = '{cell_id: CELL_W'(2 * int'(i_init_index)), fill: '0, position: '0};
      write_word.ctl = '{cell_id: CELL_W'(2 * int'(i_init_index) + 1), fill: '0, position: '0};
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_write_valid <= 1'b0;
      open_valid_r <= 1'b0;
      open_dirty_r <= 1'b0;
    end else begin
      // The last write is held until the next one, because an event that stalls after its
      // RAM read still needs it.
      if (write_valid) begin
        last_write_valid <= 1'b1;
        last_write_conn  <= write_conn;
        last_write_word  <= write_word;
      end
      if (s4_valid && advance && (chunk.nbytes != '0 || tail_dirty)) begin
        open_valid_r <= 1'b1;
        open_conn_r  <= chunk.conn[CONN_A_W-1:0];
        open_list_r  <= chunk.list;
        open_dirty_r <= tail_dirty && !write_tail;
        open_data_r  <= tail_data;
      end
      if (s4_valid && advance && s4_reset && open_conn_r == chunk.conn[CONN_A_W-1:0]) begin
        open_valid_r <= 1'b0;
        open_dirty_r <= 1'b0;
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_push_gated :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_push_valid != '0 |-> advance);

  a_reset_of_written_lists :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s4_valid && s4_reset |->
      !(open_valid_r && open_dirty_r && open_conn_r == chunk.conn[CONN_A_W-1:0]));

  a_chunk_conn_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_chunk_valid |-> 32'(i_chunk.conn) < CONNS);

  a_chunk_bytes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_chunk_valid |-> i_chunk.nbytes <= NBYTES_W'(BEAT_BYTES));

  a_chunk_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_chunk_valid && !o_chunk_ready |=> i_chunk_valid && $stable(
      i_chunk
  ));

  // The drain has room for every answer, because it sends no more ends than its queue holds.
  a_drained_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_drained_valid |-> drained_push_ready);

  a_reset_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_reset_valid && !o_reset_ready |=> i_reset_valid && $stable(
      i_reset_conn
  ));

  // The ends counted ahead of a waiting list reset are still queued.
  a_reset_ahead_queued :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_reset_valid |-> reset_ahead <= drained_count);

  a_one_take :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {reset_take, drained_take, input_pop, direct_take}
  ));

  a_rewind_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s4_valid && s4_drained |-> !cell_full && o_push_valid == '0 && !chunk.close && !chunk.fence);

  a_open_cell_used :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s4_valid && !s4_readback && chunk.nbytes != '0 && s4_tail.fill != '0 |->
      open_valid_r && open_conn_r == chunk.conn[CONN_A_W-1:0] && open_list_r == chunk.list);
`endif

endmodule
