// Cell banks, write queue, next pointers and free cells of the receive buffer.
module ero_rx_buf_store
  import ero_pkg::*;
#(
    parameter int CONNS = 1024,
    parameter int RXBUF_BYTES = 262144,
    parameter int INIT_W = 12,
    localparam int CONN_A_W = $clog2(CONNS),
    localparam int CELLS = RXBUF_BYTES / CELL_BYTES,
    localparam int CELL_W = $clog2(CELLS),
    localparam int POS_W = CREDIT_W + 1
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic              i_init_valid,
    input logic [INIT_W-1:0] i_init_index,

    input  logic              i_readback_valid,
    input  logic [CELL_W-1:0] i_readback_cell,
    input  logic              i_readback_first,
    output logic              o_readback_grant,

    input logic [3:0] i_claim_fill,
    input logic [3:0] i_claim_prefetch,
    output logic [BEAT_W-1:0] o_readback_data,

    input  logic  [1:0]               i_push_valid,
    input  logic  [1:0][  CELL_W-1:0] i_push_cell,
    input  logic  [1:0][CONN_A_W-1:0] i_push_conn,
    input  list_e [1:0]               i_push_list,
    input  logic  [1:0][   POS_W-1:0] i_push_frontier,
    input  logic  [1:0][  BEAT_W-1:0] i_push_data,
    input  logic  [1:0]               i_push_rec_end,
    output logic                      o_push_room,

    input  logic              i_read_valid,
    input  logic [CELL_W-1:0] i_read_cell,
    output logic              o_read_grant,
    output logic [BEAT_W-1:0] o_read_data,

    input  logic              i_next_write_valid,
    input  logic [CELL_W-1:0] i_next_write_cell,
    input  logic [CELL_W-1:0] i_next_write_value,
    input  logic              i_next_read_valid,
    input  logic [CELL_W-1:0] i_next_read_cell,
    output logic [CELL_W-1:0] o_next_read_value,

    input  logic              i_free_push_valid,
    input  logic [CELL_W-1:0] i_free_push_cell,
    output logic              o_free_valid,
    output logic [CELL_W-1:0] o_free_cell,
    input  logic              i_free_pop,
    output logic [  CELL_W:0] o_free_count,

    output logic                 o_readable_valid,
    output logic  [CONN_A_W-1:0] o_readable_conn,
    output list_e                o_readable_list,
    output logic  [   POS_W-1:0] o_readable_frontier,
    input  logic                 i_readable_ready,

    output logic [3:0]             o_issue_valid,
    output logic [3:0][CELL_W-1:0] o_issue_cell,

    output logic                o_ctl_rise_valid,
    output logic [CONN_A_W-1:0] o_ctl_rise_conn,

    output logic                o_ctl_readable_valid,
    output logic [CONN_A_W-1:0] o_ctl_readable_conn,
    output logic [   POS_W-1:0] o_ctl_readable_frontier,
    output logic                o_ctl_readable_rec_end,
    input  logic                i_ctl_readable_ready,

    input  logic [CONN_A_W-1:0] i_probe_conn,
    output logic                o_probe_busy
);

  localparam int BANKS = 4;
  localparam int ROWS = CELLS / BANKS;
  localparam int ROW_W = CELL_W - 2;
  localparam int QUEUE_DEPTH = 8;
  localparam int QUEUE_COUNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam int READABLE_DEPTH = 4;
  localparam int READABLE_COUNT_W = $clog2(READABLE_DEPTH + 1);
  localparam int READABLE_INDEX_W = $clog2(READABLE_DEPTH);
  localparam int QUEUE_INDEX_W = $clog2(QUEUE_DEPTH);
  localparam int FIRST_FREE = 2 * CONNS;

  // Cell c sits in bank c[1:0], row c[CELL_W-1:2].
  function automatic logic [1:0] bank_of(input logic [CELL_W-1:0] cell_id);
    return 2'(cell_id & CELL_W'(BANKS - 1));
  endfunction

  function automatic logic [ROW_W-1:0] row_of(input logic [CELL_W-1:0] cell_id);
    return ROW_W'(cell_id >> 2);
  endfunction

  // WRITE QUEUE
  // Slot 0 is the oldest entry. A write may issue ahead of older writes, but never ahead of an
  // older write of the same cell.
  logic [CELL_W-1:0] queue_cell_r[QUEUE_DEPTH];
  logic [CONN_A_W-1:0] queue_conn_r[QUEUE_DEPTH];
  list_e queue_list_r[QUEUE_DEPTH];
  logic [POS_W-1:0] queue_frontier_r[QUEUE_DEPTH];
  logic [QUEUE_DEPTH-1:0] queue_rec_end_r;  // control entry whose frontier is a record end
  logic [BEAT_W-1:0] queue_data_r[QUEUE_DEPTH];
  logic [QUEUE_DEPTH-1:0] queue_issued_r;  // written to its bank, waiting for older entries
  logic [QUEUE_DEPTH-1:0] queue_announced_r;  // control entry whose readable event has left
  logic [QUEUE_COUNT_W-1:0] queue_count_r;
  logic [QUEUE_COUNT_W-1:0] queue_count_nxt;
  logic push_room_r;

  logic [BANKS-1:0] bank_reading;
  logic [QUEUE_DEPTH-1:0] in_queue;
  logic [QUEUE_DEPTH-1:0] blocked;
  logic [BANKS-1:0] candidate_valid;
  logic [BANKS-1:0][QUEUE_INDEX_W-1:0] candidate_slot;
  logic [BANKS-1:0] ctl_candidate_valid;
  logic [BANKS-1:0][QUEUE_INDEX_W-1:0] ctl_candidate_slot;
  logic [BANKS-1:0] any_candidate_valid;
  logic [BANKS-1:0][QUEUE_INDEX_W-1:0] any_candidate_slot;
  logic [BANKS-1:0] queue_issue;  // the bank would take its queued candidate
  logic [BANKS-1:0] issue;
  logic [QUEUE_DEPTH-1:0] issue_now;
  logic [QUEUE_DEPTH-1:0] written;
  logic [QUEUE_DEPTH-1:0] retire;
  logic [1:0] end_valid;
  logic [1:0][QUEUE_INDEX_W-1:0] end_slot;
  logic readable_room_r;

  function automatic logic same_list(input logic [QUEUE_INDEX_W-1:0] first,
                                     input logic [QUEUE_INDEX_W-1:0] second);
    return queue_conn_r[first] == queue_conn_r[second] &&
        queue_list_r[first] == queue_list_r[second];
  endfunction

  // BANK ARBITRATION
  // Banks are claimed ahead of the drain by queued control cell writes, by the oldest queued
  // write, by the read-back that the fill stage waits for, and by a control chunk for its
  // read-back and its cell writes. A capsule cell therefore never waits for a drain read, and for
  // another control write of its bank at most one cycle. The drain read goes next, then a
  // read-back from S2, then one queued write per bank, the oldest control cell write ahead of
  // older data writes. The write that a bank would take is chosen from registers alone, so a
  // read only gates it. A control cell never shares a cell with a data write, so passing data
  // writes keeps the order of every cell.
  logic [BANKS-1:0] claim_write;
  logic [BANKS-1:0] claim;
  logic read_take;

  // The oldest entry holds back every entry behind it, because entries leave in age order. It
  // claims its bank too, so a run of drain reads on one bank never fills the queue and stalls the
  // fill stage in front of a capsule chunk.
  always_comb begin
    claim_write = ctl_candidate_valid | i_claim_fill;
    if (in_queue[0] && !queue_issued_r[0]) begin
      claim_write[bank_of(queue_cell_r[0])] = 1'b1;
    end
    claim = claim_write | i_claim_prefetch;
    if (i_readback_valid && i_readback_first) begin
      claim[bank_of(i_readback_cell)] = 1'b1;
    end
  end

  assign o_read_grant = !claim[bank_of(i_read_cell)];
  assign read_take = i_read_valid && o_read_grant;
  assign o_readback_grant = i_readback_valid && (i_readback_first || (!claim_write[bank_of(
      i_readback_cell
  )] && !(read_take && bank_of(
      i_readback_cell
  ) == bank_of(
      i_read_cell
  ))));

  always_comb begin
    bank_reading = '0;
    if (read_take) begin
      bank_reading[bank_of(i_read_cell)] = 1'b1;
    end
    if (o_readback_grant) begin
      bank_reading[bank_of(i_readback_cell)] = 1'b1;
    end
  end

  always_comb begin
    for (int slot = 0; slot < QUEUE_DEPTH; slot++) begin
      in_queue[slot] = QUEUE_COUNT_W'(slot) < queue_count_r;
      blocked[slot]  = 1'b0;
      for (int older = 0; older < slot; older++) begin
        if (!queue_issued_r[older] && queue_cell_r[older] == queue_cell_r[slot]) begin
          blocked[slot] = 1'b1;
        end
      end
    end
    for (int bank = 0; bank < BANKS; bank++) begin
      any_candidate_valid[bank] = 1'b0;
      any_candidate_slot[bank]  = '0;
      ctl_candidate_valid[bank] = 1'b0;
      ctl_candidate_slot[bank]  = '0;
      for (int slot = QUEUE_DEPTH - 1; slot >= 0; slot--) begin
        if (in_queue[slot] && !queue_issued_r[slot] && !blocked[slot] && bank_of(
                queue_cell_r[slot]
            ) == 2'(bank)) begin
          any_candidate_valid[bank] = 1'b1;
          any_candidate_slot[bank]  = QUEUE_INDEX_W'(slot);
          if (queue_list_r[slot] == LIST_CTL) begin
            ctl_candidate_valid[bank] = 1'b1;
            ctl_candidate_slot[bank]  = QUEUE_INDEX_W'(slot);
          end
        end
      end
      candidate_valid[bank] = any_candidate_valid[bank];
      candidate_slot[bank] = ctl_candidate_valid[bank] ? ctl_candidate_slot[bank] :
          any_candidate_slot[bank];
      queue_issue[bank] = candidate_valid[bank] && !bank_reading[bank];
    end
  end

  // DIRECT WRITES
  // A pushed cell whose bank has no queued write waiting and is not read in this cycle is
  // written at once, and enters the queue as written. Nothing older can wait for that cell,
  // because it would wait for the same bank. A control cell on port 0 also passes queued writes
  // of its bank, unless one of them is for its own cell.
  logic [1:0] direct;
  logic [BANKS-1:0] bank_waiting;
  logic [BANKS-1:0] direct_bank;
  logic [BANKS-1:0] direct_port;
  logic cell_waiting;

  always_comb begin
    for (int bank = 0; bank < BANKS; bank++) begin
      bank_waiting[bank] = 1'b0;
      for (int slot = 0; slot < QUEUE_DEPTH; slot++) begin
        if (in_queue[slot] && !queue_issued_r[slot] && bank_of(
                queue_cell_r[slot]
            ) == 2'(bank)) begin
          bank_waiting[bank] = 1'b1;
        end
      end
    end
    cell_waiting = 1'b0;
    for (int slot = 0; slot < QUEUE_DEPTH; slot++) begin
      if (in_queue[slot] && !queue_issued_r[slot] && queue_cell_r[slot] == i_push_cell[0]) begin
        cell_waiting = 1'b1;
      end
    end
    direct[0] = i_push_valid[0] && !bank_reading[bank_of(i_push_cell[0])] &&
        ((i_push_list[0] == LIST_CTL) ? !cell_waiting : !bank_waiting[bank_of(i_push_cell[0])]);
    direct[1] = i_push_valid[1] && !bank_waiting[bank_of(i_push_cell[1])] &&
        !bank_reading[bank_of(i_push_cell[1])] &&
        !(direct[0] && bank_of(i_push_cell[0]) == bank_of(i_push_cell[1]));
    direct_bank = '0;
    direct_port = '0;
    for (int port = 0; port < 2; port++) begin
      if (direct[port]) begin
        direct_bank[bank_of(i_push_cell[port])] = 1'b1;
        direct_port[bank_of(i_push_cell[port])] = 1'(port);
      end
    end
    issue = queue_issue & ~direct_bank;
  end

  // RETIREMENT
  // Entries leave in age order, up to two a cycle, once written, so the readable position of a
  // data list only moves over cells already in their banks. Control entries announce their
  // readable position on their own, oldest first, in the cycle their write issues, and leave
  // later without a second event. The readable position moves with the write, because the drain
  // can ask for the cell no earlier than the next cycle.
  logic [1:0] shift;
  logic [QUEUE_DEPTH-1:0] ctl_open;
  logic announce_found;
  logic [QUEUE_INDEX_W-1:0] announce_slot;
  logic announce;
  logic ctl_event_ready;
  logic [QUEUE_DEPTH-1:0] announce_now;
  logic announce_push;  // push port 0 is announced as it is written
  logic announce_both;  // and port 1 with it, whose position covers both
  logic [1:0] may_leave;  // the two oldest entries are written and announced where needed
  logic [1:0] tail_takes;  // the newest readable event is of the entry's list and takes its own
  logic pair_leaves;  // both oldest entries leave and are of one list
  logic first_data;

  always_comb begin
    for (int slot = 0; slot < QUEUE_DEPTH; slot++) begin
      issue_now[slot] = 1'b0;
      for (int bank = 0; bank < BANKS; bank++) begin
        if (issue[bank] && candidate_slot[bank] == QUEUE_INDEX_W'(slot)) begin
          issue_now[slot] = 1'b1;
        end
      end
      written[slot] = queue_issued_r[slot] || issue_now[slot];
    end
    announce_found = 1'b0;
    announce_slot  = '0;
    for (int slot = QUEUE_DEPTH - 1; slot >= 0; slot--) begin
      ctl_open[slot] = in_queue[slot] && queue_list_r[slot] == LIST_CTL && !queue_announced_r[slot];
      if (ctl_open[slot]) begin
        announce_found = 1'b1;
        announce_slot  = QUEUE_INDEX_W'(slot);
      end
    end
    announce = announce_found && written[announce_slot] && ctl_event_ready;
    // With no control entry open in the queue, a control push written at once on port 0 is
    // announced in its own cycle, together with port 1 when that is written at once too. A
    // second push that waits goes to the queue for its turn.
    announce_push = !announce_found && ctl_event_ready && i_push_list[0] == LIST_CTL && direct[0];
    announce_both = announce_push && direct[1];
    for (int slot = 0; slot < QUEUE_DEPTH; slot++) begin
      announce_now[slot] = announce && announce_slot == QUEUE_INDEX_W'(slot);
    end
    for (int slot = 0; slot < 2; slot++) begin
      may_leave[slot] = queue_issued_r[slot] &&
          (queue_list_r[slot] == LIST_DATA || queue_announced_r[slot]);
    end
    // Without room in the readable queue an entry still leaves when its readable event joins the
    // queue's newest event, which is of the same list. A data position only moves forward, so
    // the newer one stands for both, and the write queue keeps moving while the ready logic is
    // busy.
    retire = '0;
    retire[0] = in_queue[0] && may_leave[0] &&
        (readable_room_r || queue_list_r[0] == LIST_CTL || tail_takes[0]);
    retire[1] = retire[0] && in_queue[1] && may_leave[1] &&
        (readable_room_r || queue_list_r[1] == LIST_CTL ||
         ((queue_list_r[0] == LIST_DATA) ? same_list(QUEUE_INDEX_W'(0), QUEUE_INDEX_W'(1)) :
        tail_takes[1]));
    shift = 2'(retire[0]) + 2'(retire[1]);
    // Two leaving data entries of one list make one readable event, on the port that can join.
    pair_leaves = retire[1] && same_list(QUEUE_INDEX_W'(0), QUEUE_INDEX_W'(1));
    first_data = retire[0] && queue_list_r[0] == LIST_DATA;
    end_valid[0] = first_data || (retire[1] && queue_list_r[1] == LIST_DATA);
    end_slot[0] = (first_data && !pair_leaves) ? '0 : QUEUE_INDEX_W'(1);
    end_valid[1] = first_data && retire[1] && queue_list_r[1] == LIST_DATA && !pair_leaves;
    end_slot[1] = QUEUE_INDEX_W'(1);
  end

  // Kept entries move down by the number leaving and new entries go behind them.
  always_ff @(posedge i_clk) begin
    for (int slot = 0; slot < QUEUE_DEPTH; slot++) begin
      int source;
      int port;
      logic [QUEUE_INDEX_W-1:0] from;
      source = slot + int'(shift);
      port   = slot - (int'(queue_count_r) - int'(shift));
      from   = (source < QUEUE_DEPTH) ? QUEUE_INDEX_W'(source) : QUEUE_INDEX_W'(slot);
      if (source < QUEUE_DEPTH && QUEUE_COUNT_W'(source) < queue_count_r) begin
        queue_cell_r[slot] <= queue_cell_r[from];
        queue_conn_r[slot] <= queue_conn_r[from];
        queue_list_r[slot] <= queue_list_r[from];
        queue_frontier_r[slot] <= queue_frontier_r[from];
        queue_rec_end_r[slot] <= queue_rec_end_r[from];
        queue_data_r[slot] <= queue_data_r[from];
        queue_issued_r[slot] <= written[from];
        queue_announced_r[slot] <= queue_announced_r[from] || announce_now[from];
      end else if (port == 0 && i_push_valid[0]) begin
        queue_cell_r[slot] <= i_push_cell[0];
        queue_conn_r[slot] <= i_push_conn[0];
        queue_list_r[slot] <= i_push_list[0];
        queue_frontier_r[slot] <= i_push_frontier[0];
        queue_rec_end_r[slot] <= i_push_rec_end[0];
        queue_data_r[slot] <= i_push_data[0];
        queue_issued_r[slot] <= direct[0];
        queue_announced_r[slot] <= announce_push;
      end else if (port == 1 && i_push_valid[1]) begin
        queue_cell_r[slot] <= i_push_cell[1];
        queue_conn_r[slot] <= i_push_conn[1];
        queue_list_r[slot] <= i_push_list[1];
        queue_frontier_r[slot] <= i_push_frontier[1];
        queue_rec_end_r[slot] <= i_push_rec_end[1];
        queue_data_r[slot] <= i_push_data[1];
        queue_issued_r[slot] <= direct[1];
        queue_announced_r[slot] <= announce_both;
      end
    end
  end

  always_comb begin
    queue_count_nxt = queue_count_r + QUEUE_COUNT_W'(i_push_valid[0]) +
        QUEUE_COUNT_W'(i_push_valid[1]);
    for (int slot = 0; slot < QUEUE_DEPTH; slot++) begin
      queue_count_nxt = queue_count_nxt - QUEUE_COUNT_W'(retire[slot]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      queue_count_r <= '0;
      push_room_r   <= 1'b0;
    end else begin
      queue_count_r <= queue_count_nxt;
      push_room_r   <= queue_count_nxt <= QUEUE_COUNT_W'(QUEUE_DEPTH - 2);
    end
  end

  assign o_push_room = push_room_r;

  always_comb begin
    for (int bank = 0; bank < BANKS; bank++) begin
      o_issue_valid[bank] = issue[bank] || direct_bank[bank];
      o_issue_cell[bank] = direct_bank[bank] ? i_push_cell[direct_port[bank]] :
          queue_cell_r[candidate_slot[bank]];
    end
  end

  // READ-BACK FORWARDING
  // A tail cell whose newest copy still waits in the queue is taken from the queue.
  logic forward_hit;
  logic [BEAT_W-1:0] forward_data;
  logic forward_hit_r;
  logic [BEAT_W-1:0] forward_data_r;
  logic [1:0] readback_bank_r;
  logic [1:0] read_bank_r;

  always_comb begin
    forward_hit  = 1'b0;
    forward_data = queue_data_r[0];
    for (int slot = 0; slot < QUEUE_DEPTH; slot++) begin
      if (QUEUE_COUNT_W'(slot) < queue_count_r && queue_cell_r[slot] == i_readback_cell) begin
        forward_hit  = 1'b1;
        forward_data = queue_data_r[slot];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    forward_hit_r <= forward_hit;
    if (o_readback_grant && forward_hit) begin
      forward_data_r <= forward_data;
    end
    readback_bank_r <= bank_of(i_readback_cell);
    read_bank_r <= bank_of(i_read_cell);
  end

  // BANKS
  logic [BEAT_W-1:0] bank_rdata[BANKS];

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    logic enable;
    logic write;
    logic [ROW_W-1:0] address;
    logic [BEAT_W-1:0] wdata;

    always_comb begin
      write   = issue[bank] || direct_bank[bank];
      enable  = bank_reading[bank] || write;
      address = row_of(queue_cell_r[candidate_slot[bank]]);
      wdata   = queue_data_r[candidate_slot[bank]];
      if (direct_bank[bank]) begin
        address = row_of(i_push_cell[direct_port[bank]]);
        wdata   = i_push_data[direct_port[bank]];
      end
      if (read_take && bank_of(i_read_cell) == 2'(bank)) begin
        address = row_of(i_read_cell);
      end else if (o_readback_grant && bank_of(i_readback_cell) == 2'(bank)) begin
        address = row_of(i_readback_cell);
      end
    end

    ero_ram_sp #(
        .DEPTH(ROWS),
        .WIDTH(BEAT_W)
    ) u_bank (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_en   (enable),
        .i_we   (write),
        .i_addr (address),
        .i_wdata(wdata),
        .o_rdata(bank_rdata[bank])
    );
  end

  assign o_readback_data = forward_hit_r ? forward_data_r : bank_rdata[readback_bank_r];
  assign o_read_data = bank_rdata[read_bank_r];

  // READABLE EVENTS
  // Each leaving list becomes readable up to the position of its youngest leaving entry. The
  // first event of a cycle joins the tail entry of its list while that entry is not the head.
  logic [CONN_A_W-1:0] readable_conn_r[READABLE_DEPTH];
  list_e readable_list_r[READABLE_DEPTH];
  logic [POS_W-1:0] readable_frontier_r[READABLE_DEPTH];
  logic [READABLE_COUNT_W-1:0] readable_count_r;
  logic [READABLE_COUNT_W-1:0] readable_count_nxt;
  logic readable_pop;
  logic readable_merge;
  logic [READABLE_INDEX_W-1:0] readable_tail;
  logic [1:0] readable_push;
  logic [1:0][CONN_A_W-1:0] readable_push_conn;
  list_e [1:0] readable_push_list;
  logic [1:0][POS_W-1:0] readable_push_frontier;

  assign readable_pop = i_readable_ready && readable_count_r != '0;
  assign readable_tail = READABLE_INDEX_W'(readable_count_r - 1'b1);
  assign readable_push_conn = {queue_conn_r[end_slot[1]], queue_conn_r[end_slot[0]]};
  assign readable_push_list = {queue_list_r[end_slot[1]], queue_list_r[end_slot[0]]};
  assign readable_push_frontier = {queue_frontier_r[end_slot[1]], queue_frontier_r[end_slot[0]]};
  assign readable_merge = end_valid[0] && readable_count_r >= READABLE_COUNT_W'(2) &&
      readable_conn_r[readable_tail] == readable_push_conn[0] &&
      readable_list_r[readable_tail] == readable_push_list[0];

  always_comb begin
    for (int slot = 0; slot < 2; slot++) begin
      tail_takes[slot] = readable_count_r >= READABLE_COUNT_W'(2) &&
          readable_conn_r[readable_tail] == queue_conn_r[slot] &&
          readable_list_r[readable_tail] == queue_list_r[slot];
    end
  end
  assign readable_push = {end_valid[1], end_valid[0] && !readable_merge};
  assign readable_count_nxt = readable_count_r + READABLE_COUNT_W'(readable_push[0]) +
      READABLE_COUNT_W'(readable_push[1]) - READABLE_COUNT_W'(readable_pop);

  always_ff @(posedge i_clk) begin
    logic [READABLE_COUNT_W-1:0] target;
    if (readable_pop) begin
      for (int slot = 0; slot < READABLE_DEPTH - 1; slot++) begin
        readable_conn_r[slot] <= readable_conn_r[slot+1];
        readable_list_r[slot] <= readable_list_r[slot+1];
        readable_frontier_r[slot] <= readable_frontier_r[slot+1];
      end
    end
    if (readable_merge) begin
      readable_frontier_r[readable_pop ? readable_tail - 1'b1 : readable_tail] <=
          readable_push_frontier[0];
    end
    target = readable_pop ? readable_count_r - 1'b1 : readable_count_r;
    for (int port = 0; port < 2; port++) begin
      if (readable_push[port] && target < READABLE_COUNT_W'(READABLE_DEPTH)) begin
        readable_conn_r[READABLE_INDEX_W'(target)] <= readable_push_conn[port];
        readable_list_r[READABLE_INDEX_W'(target)] <= readable_push_list[port];
        readable_frontier_r[READABLE_INDEX_W'(target)] <= readable_push_frontier[port];
        target = target + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      readable_count_r <= '0;
      readable_room_r  <= 1'b0;
    end else begin
      readable_count_r <= readable_count_nxt;
      readable_room_r  <= readable_count_nxt <= READABLE_COUNT_W'(READABLE_DEPTH - 2);
    end
  end

  // CONTROL READABLE EVENTS
  // A write that ends a record makes a whole record readable, so the ready logic raises the
  // list's bit in the cycle the write issues, ahead of the readable event, which waits in a queue
  // of its own and passes the data events.
  // The slot behind the newest entry takes the candidate in every cycle, so only the count
  // waits for the late decision to push.
  logic [CONN_A_W+POS_W:0] ctl_event_r[READABLE_DEPTH];
  logic [READABLE_INDEX_W-1:0] ctl_head_r;
  logic [READABLE_INDEX_W-1:0] ctl_tail_r;
  logic [READABLE_COUNT_W-1:0] ctl_count_r;
  logic ctl_event_pop;

  logic event_push;
  logic [CONN_A_W-1:0] event_conn;
  logic [POS_W-1:0] event_frontier;
  logic event_rec_end;

  assign event_push = announce || announce_push;
  // The queue's choice is known from registers, and a push is announced only without one.
  assign event_conn = announce_found ? queue_conn_r[announce_slot] : i_push_conn[0];
  assign event_frontier = announce_found ? queue_frontier_r[announce_slot] :
      i_push_frontier[announce_both];
  assign event_rec_end = announce_found ? queue_rec_end_r[announce_slot] :
      i_push_rec_end[announce_both];
  assign o_ctl_rise_valid = event_push && event_rec_end;
  assign o_ctl_rise_conn = event_conn;

  assign ctl_event_ready = ctl_count_r != READABLE_COUNT_W'(READABLE_DEPTH);
  assign ctl_event_pop = i_ctl_readable_ready && ctl_count_r != '0;

  always_ff @(posedge i_clk) begin
    if (ctl_event_ready) begin
      ctl_event_r[ctl_tail_r] <= {event_conn, event_frontier, event_rec_end};
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ctl_head_r  <= '0;
      ctl_tail_r  <= '0;
      ctl_count_r <= '0;
    end else begin
      if (event_push) begin
        ctl_tail_r <= ctl_tail_r + 1'b1;
      end
      if (ctl_event_pop) begin
        ctl_head_r <= ctl_head_r + 1'b1;
      end
      ctl_count_r <= ctl_count_r + READABLE_COUNT_W'(event_push) - READABLE_COUNT_W'(ctl_event_pop);
    end
  end

  assign o_ctl_readable_valid = ctl_count_r != '0;
  assign {o_ctl_readable_conn, o_ctl_readable_frontier, o_ctl_readable_rec_end} =
      ctl_event_r[ctl_head_r];

  assign o_readable_valid = readable_count_r != '0;
  assign o_readable_conn = readable_conn_r[0];
  assign o_readable_list = readable_list_r[0];
  assign o_readable_frontier = readable_frontier_r[0];

  // CONNECTION PROBE
  // A connection is busy while the write queue or one of the readable queues holds an entry of
  // it. A flush waits for this, so no write or readable position of its lists can follow it.
  always_comb begin
    logic [READABLE_INDEX_W-1:0] age;
    o_probe_busy = 1'b0;
    for (int slot = 0; slot < QUEUE_DEPTH; slot++) begin
      if (in_queue[slot] && queue_conn_r[slot] == i_probe_conn) begin
        o_probe_busy = 1'b1;
      end
    end
    for (int slot = 0; slot < READABLE_DEPTH; slot++) begin
      if (READABLE_COUNT_W'(slot) < readable_count_r && readable_conn_r[slot] == i_probe_conn) begin
        o_probe_busy = 1'b1;
      end
      age = READABLE_INDEX_W'(slot) - ctl_head_r;
      if (READABLE_COUNT_W'(age) < ctl_count_r &&
          ctl_event_r[slot][CONN_A_W+POS_W:POS_W+1] == i_probe_conn) begin
        o_probe_busy = 1'b1;
      end
    end
  end

  // NEXT POINTERS
  ero_ram_1r1w #(
      .DEPTH(CELLS),
      .WIDTH(CELL_W)
  ) u_next_ram (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_re   (i_next_read_valid),
      .i_raddr(i_next_read_cell),
      .o_rdata(o_next_read_value),
      .i_we   (i_next_write_valid),
      .i_waddr(i_next_write_cell),
      .i_wdata(i_next_write_value)
  );

  // FREE CELLS
  // The init sweep hands every cell above the two first cells of each connection to the queue.
  logic free_push;
  logic [CELL_W-1:0] free_push_cell;
  logic free_push_ready;
  logic free_empty;
  logic free_full;

  assign free_push = (i_init_valid && 32'(i_init_index) < (CELLS - FIRST_FREE)) ||
      i_free_push_valid;
  assign free_push_cell = i_init_valid ? CELL_W'(32'(i_init_index) + FIRST_FREE) : i_free_push_cell;

  ero_fifo_ram #(
      .WIDTH(CELL_W),
      .DEPTH(CELLS)
  ) u_free_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(free_push),
      .o_ready(free_push_ready),
      .i_data (free_push_cell),
      .o_valid(o_free_valid),
      .i_ready(i_free_pop),
      .o_data (o_free_cell),
      .o_count(o_free_count),
      .o_empty(free_empty),
      .o_full (free_full)
  );

  logic unused_free_status;
  assign unused_free_status = ^{free_empty, free_full};

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    assert (CELLS > FIRST_FREE && CELLS % BANKS == 0 && (1 << CELL_W) == CELLS)
    else $fatal(1, "ero_rx_buf_store: %0d cells do not fit %0d connections", CELLS, CONNS);
  end

  a_queue_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      int'(queue_count_r) + int'(i_push_valid[0]) + int'(i_push_valid[1]) -
      $countones(
      retire
  ) <= QUEUE_DEPTH);

  a_push_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push_valid[1] |-> i_push_valid[0]);

  a_readable_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      int'(readable_count_r) + int'(readable_push[0]) + int'(readable_push[1]) -
      int'(readable_pop) <= READABLE_DEPTH);

  a_leaving_entries_written :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (retire & ~queue_issued_r) == '0);

  a_readback_not_in_flight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_readback_valid |->
      !(i_push_valid[0] && i_push_cell[0] == i_readback_cell) &&
      !(i_push_valid[1] && i_push_cell[1] == i_readback_cell));

  a_free_push_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) free_push |-> free_push_ready);

  a_free_pop_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_free_pop |-> o_free_valid);

  a_free_count_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(o_free_count) <= (CELLS - FIRST_FREE));

  a_one_free_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_init_valid && i_free_push_valid));

  a_ctl_events_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) event_push |-> ctl_event_ready);

  a_readable_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_readable_valid && !i_readable_ready |=> o_readable_valid &&
      $stable(
      o_readable_conn
  ) && $stable(
      o_readable_list
  ));
`endif

endmodule
