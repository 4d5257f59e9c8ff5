// Transmit job table: per-connection job order, landing state and the caps of each connection.
module ero_tx_build_jobs
  import ero_pkg::*;
#(
    parameter int CONNS = 1024,
    parameter int JOBS = 64,
    parameter int JOB_PIECES = 8,
    parameter int JOB_CELLS = 64,
    parameter int JOB_READS = 4,
    localparam int CONN_W = $clog2(CONNS),
    localparam int JOB_W = $clog2(JOBS),
    localparam int PIECE_W = $clog2(JOB_PIECES),
    localparam int CELL_COUNT_W = $clog2(JOB_CELLS + 1),
    localparam int READ_COUNT_W = $clog2(JOB_READS + 1),
    localparam int JOB_SUM_W = JOB_W + 1,
    localparam int CELL_SUM_W = 16,
    localparam int READ_SUM_W = 8
) (
    input logic i_clk,
    input logic i_rst_n,

    // Allocation by the planner
    output logic                 o_slot_valid,
    output logic [    JOB_W-1:0] o_slot,
    input  logic                 i_alloc,
    input  logic [    JOB_W-1:0] i_alloc_slot,
    input  logic [CONN_ID_W-1:0] i_alloc_conn,

    // Use of one connection by its other jobs, two cycles after its connection
    input  logic [ CONN_ID_W-1:0] i_sum_conn,
    output logic [ JOB_SUM_W-1:0] o_sum_jobs,
    output logic [CELL_SUM_W-1:0] o_sum_cells,
    output logic [READ_SUM_W-1:0] o_sum_reads,

    // Reads
    input logic                    i_read_add,
    input logic [       JOB_W-1:0] i_read_add_slot,
    input logic [CELL_COUNT_W-1:0] i_read_add_cells,
    input logic                    i_landed,
    input logic [       JOB_W-1:0] i_landed_slot,
    input logic                    i_landed_error,

    // End of planning
    input logic                 i_end,
    input logic [    JOB_W-1:0] i_end_slot,
    input logic [CONN_ID_W-1:0] i_end_conn,
    input logic [    JOB_W-1:0] i_end_prev,
    input logic [    PIECE_W:0] i_end_pieces,
    input logic                 i_end_block,

    // Emission
    output logic                 o_pick_valid,
    output logic [    JOB_W-1:0] o_pick_slot,
    output logic                 o_pick_drop,    // the job leaves without sending
    output logic [    PIECE_W:0] o_pick_pieces,
    output logic [CONN_ID_W-1:0] o_pick_conn,
    output logic                 o_backlog,      // enough jobs wait for the emitter
    input  logic                 i_pick_take,
    input  logic                 i_free,
    input  logic [    JOB_W-1:0] i_free_slot,

    // Block events to the scheduler
    output logic                 o_block_valid,
    output logic [CONN_ID_W-1:0] o_block_conn,
    output logic                 o_block,

    // Fence
    input  logic [    CONNS-1:0] i_fenced,
    input  logic                 i_mark,
    input  logic [CONN_ID_W-1:0] i_mark_conn,
    input  logic                 i_drop,       // jobs of the connection are to be dropped
    input  logic                 i_dropping,
    input  logic [CONN_ID_W-1:0] i_drop_conn,
    output logic                 o_drop_busy   // a job of the dropped connection is in the table
);

  localparam int UNBLOCK_DEPTH = 4;
  localparam int BACKLOG = 8;  // ready jobs that hold off further planning

  // TABLE
  logic [JOBS-1:0] valid_r;
  logic [JOBS-1:0] planned_r;
  logic [JOBS-1:0] head_r;  // oldest job of its connection
  logic [JOBS-1:0] picked_r;
  logic [JOBS-1:0] poisoned_r;  // a read failed, so the job waits for its fence to drop it
  logic [JOBS-1:0] fenced_r;  // its connection is fenced, so it must not start
  logic [JOBS-1:0] drop_r;  // it leaves without sending once its reads have returned
  logic [JOBS-1:0] next_valid_r;
  logic [JOB_W-1:0] next_r[JOBS];
  logic [CONN_ID_W-1:0] conn_r[JOBS];
  logic [PIECE_W:0] pieces_r[JOBS];
  logic [CELL_COUNT_W-1:0] cells_r[JOBS];
  logic [READ_COUNT_W-1:0] pending_r[JOBS];  // reads not yet landed

  // FREE SLOT
  always_comb begin
    o_slot_valid = 1'b0;
    o_slot = '0;
    for (int slot = JOBS - 1; slot >= 0; slot--) begin
      if (!valid_r[slot]) begin
        o_slot_valid = 1'b1;
        o_slot = JOB_W'(slot);
      end
    end
  end

  // CHAINING AT THE END OF PLANNING
  // The connection's previous job is still in the table when it is valid, of the same connection,
  // and not leaving in this cycle.
  logic prev_alive;
  logic end_keep;

  assign prev_alive = valid_r[i_end_prev] && conn_r[i_end_prev] == i_end_conn &&
      i_end_prev != i_end_slot && !(i_free && i_free_slot == i_end_prev);
  assign end_keep = i_end && i_end_pieces != '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
      planned_r <= '0;
      head_r <= '0;
      picked_r <= '0;
      poisoned_r <= '0;
      next_valid_r <= '0;
      fenced_r <= '0;
      drop_r <= '0;
    end else begin
      for (int slot = 0; slot < JOBS; slot++) begin
        if (i_mark && conn_r[slot] == i_mark_conn) begin
          fenced_r[slot] <= 1'b1;
        end
        if (i_drop && conn_r[slot] == i_drop_conn) begin
          drop_r[slot] <= 1'b1;
        end
      end
      if (i_alloc) begin
        fenced_r[i_alloc_slot] <= i_fenced[i_alloc_conn[CONN_W-1:0]] ||
            i_mark && i_mark_conn == i_alloc_conn;
        drop_r[i_alloc_slot] <= (i_drop || i_dropping) && i_drop_conn == i_alloc_conn;
        valid_r[i_alloc_slot] <= 1'b1;
        planned_r[i_alloc_slot] <= 1'b0;
        head_r[i_alloc_slot] <= 1'b0;
        picked_r[i_alloc_slot] <= 1'b0;
        poisoned_r[i_alloc_slot] <= 1'b0;
        next_valid_r[i_alloc_slot] <= 1'b0;
      end
      if (i_landed && i_landed_error) begin
        poisoned_r[i_landed_slot] <= 1'b1;
      end
      if (i_end) begin
        if (end_keep) begin
          planned_r[i_end_slot] <= 1'b1;
          head_r[i_end_slot] <= !prev_alive;
          if (prev_alive) begin
            next_valid_r[i_end_prev] <= 1'b1;
          end
        end else begin
          valid_r[i_end_slot] <= 1'b0;
        end
      end
      if (i_pick_take) begin
        picked_r[o_pick_slot] <= 1'b1;
      end
      if (i_free) begin
        valid_r[i_free_slot] <= 1'b0;
        if (next_valid_r[i_free_slot]) begin
          head_r[next_r[i_free_slot]] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int slot = 0; slot < JOBS; slot++) begin
        pending_r[slot] <= '0;
        cells_r[slot]   <= '0;
      end
    end else begin
      for (int slot = 0; slot < JOBS; slot++) begin
        if (i_alloc && i_alloc_slot == JOB_W'(slot)) begin
          pending_r[slot] <= '0;
          cells_r[slot]   <= '0;
        end else begin
          pending_r[slot] <= pending_r[slot] +
              READ_COUNT_W'(i_read_add && i_read_add_slot == JOB_W'(slot)) -
              READ_COUNT_W'(i_landed && i_landed_slot == JOB_W'(slot));
          if (i_read_add && i_read_add_slot == JOB_W'(slot)) begin
            cells_r[slot] <= cells_r[slot] + i_read_add_cells;
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_alloc) begin
      conn_r[i_alloc_slot] <= i_alloc_conn;
    end
    if (end_keep) begin
      pieces_r[i_end_slot] <= i_end_pieces;
      if (prev_alive) begin
        next_r[i_end_prev] <= i_end_slot;
      end
    end
  end

  // USE OF ONE CONNECTION
  // The slots of the connection are found in one cycle and summed in the next. A job leaving in the
  // second cycle no longer counts, so a cap decided on the sums always has a job left whose
  // departure unblocks the connection. The job allocated in the first cycle is left out.
  logic [JOBS-1:0] match_r;
  logic [JOB_SUM_W-1:0] sum_jobs;
  logic [CELL_SUM_W-1:0] sum_cells;
  logic [READ_SUM_W-1:0] sum_reads;

  always_ff @(posedge i_clk) begin
    for (int slot = 0; slot < JOBS; slot++) begin
      match_r[slot] <= conn_r[slot] == i_sum_conn && !(i_alloc && i_alloc_slot == JOB_W'(slot));
    end
  end

  always_comb begin
    sum_jobs  = '0;
    sum_cells = '0;
    sum_reads = '0;
    for (int slot = 0; slot < JOBS; slot++) begin
      if (match_r[slot] && valid_r[slot] && !(i_free && i_free_slot == JOB_W'(slot))) begin
        sum_jobs  = sum_jobs + 1'b1;
        sum_cells = sum_cells + CELL_SUM_W'(cells_r[slot]);
        sum_reads = sum_reads + READ_SUM_W'(pending_r[slot]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    o_sum_jobs  <= sum_jobs;
    o_sum_cells <= sum_cells;
    o_sum_reads <= sum_reads;
  end

  // EMISSION PICK
  // The oldest ready job leaves first, so jobs leave in the scheduler's order unless a read holds
  // one back. An age matrix records which of two jobs was allocated first. The pick is registered,
  // and a job taken in this cycle is left out of the next pick. Jobs being dropped go first,
  // because they send nothing and their connection's fence waits for them.
  logic [JOBS-1:0] older_r[JOBS];  // older_r[i][j]: job i was allocated before job j
  logic [JOBS-1:0] ready;
  logic [JOBS-1:0] candidate;
  logic [JOBS-1:0] oldest;
  logic pick_valid;
  logic [JOB_W-1:0] pick_slot;
  logic pick_valid_r;
  logic [JOB_W-1:0] pick_slot_r;

  always_ff @(posedge i_clk) begin
    if (i_alloc) begin
      for (int slot = 0; slot < JOBS; slot++) begin
        older_r[slot][i_alloc_slot] <= valid_r[slot];
      end
      older_r[i_alloc_slot] <= '0;
    end
  end

  always_comb begin
    for (int slot = 0; slot < JOBS; slot++) begin
      ready[slot] = valid_r[slot] && planned_r[slot] && head_r[slot] && !picked_r[slot] &&
          (drop_r[slot] || !poisoned_r[slot] && !fenced_r[slot]) && pending_r[slot] == '0 &&
          !(i_pick_take && o_pick_slot == JOB_W'(slot));
    end
    candidate = ((ready & drop_r) != '0) ? ready & drop_r : ready;
    for (int slot = 0; slot < JOBS; slot++) begin
      logic younger;
      younger = 1'b0;
      for (int other = 0; other < JOBS; other++) begin
        younger |= candidate[other] && older_r[other][slot];
      end
      oldest[slot] = candidate[slot] && !younger;
    end
    pick_valid = ready != '0;
    pick_slot  = '0;
    for (int slot = 0; slot < JOBS; slot++) begin
      if (oldest[slot]) begin
        pick_slot = JOB_W'(slot);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pick_valid_r <= 1'b0;
      pick_slot_r  <= '0;
      o_backlog    <= 1'b0;
    end else begin
      pick_valid_r <= pick_valid;
      pick_slot_r  <= pick_slot;
      o_backlog    <= $countones(ready) >= BACKLOG;
    end
  end

  // A mark that arrives after the pick was registered still holds the job back.
  assign o_pick_valid  = pick_valid_r && (drop_r[pick_slot_r] || !fenced_r[pick_slot_r]);
  assign o_pick_slot   = pick_slot_r;
  assign o_pick_drop   = drop_r[pick_slot_r];
  assign o_pick_pieces = pieces_r[pick_slot_r];
  assign o_pick_conn   = conn_r[pick_slot_r];

  // DROPPED CONNECTION
  logic [JOBS-1:0] drop_match_r;

  always_ff @(posedge i_clk) begin
    for (int slot = 0; slot < JOBS; slot++) begin
      drop_match_r[slot] <= conn_r[slot] == i_drop_conn;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_drop_busy <= 1'b1;
    end else begin
      o_drop_busy <= (valid_r & drop_match_r) != '0;
    end
  end

  // BLOCKS
  // A connection is blocked when a job meets a cap, and unblocked when one of its jobs leaves.
  logic [CONNS-1:0] blocked_r;
  logic block_now;
  logic unblock_push;
  logic unblock_valid;
  logic [CONN_ID_W-1:0] unblock_conn;
  logic [CONN_ID_W-1:0] free_conn;

  assign free_conn = conn_r[i_free_slot];
  assign block_now = i_end && i_end_block && !(i_free && free_conn == i_end_conn);
  assign unblock_push = i_free && blocked_r[free_conn[CONN_W-1:0]];

  ero_fifo #(
      .WIDTH(CONN_ID_W),
      .DEPTH(UNBLOCK_DEPTH)
  ) u_unblock (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(unblock_push),
      .o_ready(),
      .i_data (free_conn),
      .o_valid(unblock_valid),
      .i_ready(!block_now),
      .o_data (unblock_conn),
      .o_count(),
      .o_empty(),
      .o_full ()
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      blocked_r <= '0;
      o_block_valid <= 1'b0;
      o_block <= 1'b0;
      o_block_conn <= '0;
    end else begin
      if (unblock_push) begin
        blocked_r[free_conn[CONN_W-1:0]] <= 1'b0;
      end
      if (block_now) begin
        blocked_r[i_end_conn[CONN_W-1:0]] <= 1'b1;
      end
      o_block_valid <= block_now || unblock_valid;
      o_block <= block_now;
      o_block_conn <= block_now ? i_end_conn : unblock_conn;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_alloc_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_alloc |-> !valid_r[i_alloc_slot]);

  a_end_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_end |-> valid_r[i_end_slot] && !planned_r[i_end_slot]);

  a_free_picked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_free |-> valid_r[i_free_slot] && picked_r[i_free_slot]);

  a_take_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_pick_take |-> o_pick_valid && valid_r[o_pick_slot] && !picked_r[o_pick_slot]);

  a_landed_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_landed |-> pending_r[i_landed_slot] != '0 || i_read_add && i_read_add_slot == i_landed_slot);

  a_unblock_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) unblock_push |-> u_unblock.o_ready);

  a_poisoned_stays :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_pick_take && !o_pick_drop |-> !poisoned_r[o_pick_slot]);

  a_fenced_stays :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_pick_take && !o_pick_drop |-> !fenced_r[o_pick_slot]);

  a_one_oldest :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pick_valid |-> $onehot(oldest));

  a_chain_same_connection :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      end_keep && prev_alive |-> conn_r[i_end_prev] == i_end_conn && i_end_prev != i_end_slot);

  a_one_head_per_chain :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_free && next_valid_r[i_free_slot] |-> valid_r[next_r[i_free_slot]]);
`endif

endmodule
