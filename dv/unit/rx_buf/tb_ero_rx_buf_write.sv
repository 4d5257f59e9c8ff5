// Unit testbench of the receive buffer's write side on its own, for list rewind reports.
module tb_ero_rx_buf_write;
  import ero_pkg::*;

  localparam int CONNS = 4;
  localparam int RXBUF_BYTES = 2048;
  localparam int CONN_A_W = $clog2(CONNS);
  localparam int CELLS = RXBUF_BYTES / CELL_BYTES;
  localparam int CELL_W = $clog2(CELLS);
  localparam int POS_W = CREDIT_W + 1;
  localparam int RES_W = CREDIT_W + 1;
  localparam int FILL_W = $clog2(CELL_BYTES);
  localparam int CONN = 2;  // its data list starts in cell 2 * CONN
  localparam int PATIENCE = 15;  // cycles a report waits before it goes ahead of chunks
  localparam int WATCHDOG_CYCLES = 4000;

  // CLOCK, RESET AND DUT
  logic clk;
  logic rst_n;
  int cycle;

  logic init_valid;
  logic [CONN_A_W-1:0] init_index;
  logic init_done;
  logic chunk_valid;
  logic chunk_ready;
  rxb_chunk_t chunk;
  logic readback_valid;
  logic [CELL_W-1:0] readback_cell;
  logic readback_first;
  logic [3:0] claim_fill;
  logic [3:0] claim_prefetch;
  logic [1:0] push_valid;
  logic [1:0][CELL_W-1:0] push_cell;
  logic [1:0][CONN_A_W-1:0] push_conn;
  list_e [1:0] push_list;
  logic [1:0][POS_W-1:0] push_frontier;
  logic [1:0][BEAT_W-1:0] push_data;
  logic [1:0] push_rec_end;
  logic next_write_valid;
  logic [CELL_W-1:0] next_write_cell;
  logic [CELL_W-1:0] next_write_value;
  logic free_valid;
  logic [CELL_W-1:0] free_cell;
  logic free_pop;
  logic event_valid;
  logic [CONN_A_W-1:0] event_conn;
  logic [RES_W-1:0] event_arrived;
  logic [RES_W-1:0] event_freed;
  logic [RES_W-1:0] event_retired;
  logic event_close;
  logic event_fence;
  logic [RES_W-1:0] event_released;
  logic [POS_W-1:0] event_position;
  logic reset_valid;
  logic [CONN_A_W-1:0] reset_conn;
  logic reset_ready;
  logic head_reset_valid;
  logic [CONN_A_W-1:0] head_reset_conn;
  logic [CELL_W-1:0] head_reset_data_cell;
  logic [CELL_W-1:0] head_reset_ctl_cell;
  logic drained_valid;
  logic [CONN_A_W-1:0] drained_conn;
  list_e drained_list;
  logic [CELL_W-1:0] drained_cell;
  logic [FILL_W-1:0] drained_offset;
  logic [POS_W-1:0] drained_position;
  logic rewind_valid;
  logic [CONN_A_W-1:0] rewind_conn;
  list_e rewind_list;
  logic [CELL_W-1:0] rewind_cell;
  logic [FILL_W-1:0] rewind_offset;
  logic rewind_done;

  initial clk = 1'b0;
  always #5 clk = !clk;

  ero_rx_buf_write #(
      .CONNS      (CONNS),
      .RXBUF_BYTES(RXBUF_BYTES)
  ) dut (
      .i_clk                 (clk),
      .i_rst_n               (rst_n),
      .i_init_valid          (init_valid),
      .i_init_index          (init_index),
      .i_init_done           (init_done),
      .i_chunk_valid         (chunk_valid),
      .o_chunk_ready         (chunk_ready),
      .i_chunk               (chunk),
      .o_readback_valid      (readback_valid),
      .o_readback_cell       (readback_cell),
      .o_readback_first      (readback_first),
      .i_readback_grant      (1'b1),
      .o_claim_fill          (claim_fill),
      .o_claim_prefetch      (claim_prefetch),
      .i_readback_data       ('0),
      .o_push_valid          (push_valid),
      .o_push_cell           (push_cell),
      .o_push_conn           (push_conn),
      .o_push_list           (push_list),
      .o_push_frontier       (push_frontier),
      .o_push_data           (push_data),
      .o_push_rec_end        (push_rec_end),
      .i_push_room           (1'b1),
      .o_next_write_valid    (next_write_valid),
      .o_next_write_cell     (next_write_cell),
      .o_next_write_value    (next_write_value),
      .i_free_valid          (free_valid),
      .i_free_cell           (free_cell),
      .o_free_pop            (free_pop),
      .o_event_valid         (event_valid),
      .o_event_conn          (event_conn),
      .o_event_arrived       (event_arrived),
      .o_event_freed         (event_freed),
      .o_event_retired       (event_retired),
      .o_event_close         (event_close),
      .o_event_fence         (event_fence),
      .o_event_released      (event_released),
      .o_event_position      (event_position),
      .i_event_room          (1'b1),
      .i_reset_valid         (reset_valid),
      .i_reset_conn          (reset_conn),
      .o_reset_ready         (reset_ready),
      .o_head_reset_valid    (head_reset_valid),
      .o_head_reset_conn     (head_reset_conn),
      .o_head_reset_data_cell(head_reset_data_cell),
      .o_head_reset_ctl_cell (head_reset_ctl_cell),
      .i_head_reset_room     (1'b1),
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

  // FREE CELLS
  // The testbench stands in for the free-cell FIFO and hands out the cells queued here.
  int free_cells[$];

  assign free_valid = free_cells.size() != 0;
  assign free_cell  = free_valid ? CELL_W'(free_cells[0]) : '0;

  always @(posedge clk) begin
    if (rst_n && free_pop) void'(free_cells.pop_front());
  end

  // CHUNKS AND REPORTS
  // Inputs change on the falling edge. Queued chunks follow each other in consecutive cycles, and
  // a chunk counts as taken by the ready seen at the rising edge.
  rxb_chunk_t chunks[$];
  int reports_sent;

  logic chunk_taken;

  always @(posedge clk) chunk_taken <= chunk_valid && chunk_ready;

  always @(negedge clk) begin
    if (!rst_n) begin
      chunk_valid <= 1'b0;
    end else if (!chunk_valid || chunk_taken) begin
      chunk_valid <= chunks.size() != 0;
      if (chunks.size() != 0) chunk <= chunks.pop_front();
    end
  end

  function automatic rxb_chunk_t data_chunk(int nbytes, bit seg_end, int conn = CONN);
    rxb_chunk_t value = '0;
    value.conn = CONN_ID_W'(conn);
    value.list = LIST_DATA;
    value.nbytes = NBYTES_W'(nbytes);
    value.seg_end = seg_end;
    for (int lane = 0; lane < nbytes; lane++) value.data[8*lane+:8] = 8'(lane + 1);
    return value;
  endfunction

  task automatic send_report(int cell_id, int offset, int position);
    @(negedge clk);
    drained_valid <= 1'b1;
    drained_conn <= CONN_A_W'(CONN);
    drained_list <= LIST_DATA;
    drained_cell <= CELL_W'(cell_id);
    drained_offset <= FILL_W'(offset);
    drained_position <= POS_W'(position);
    @(negedge clk);
    drained_valid <= 1'b0;
  endtask

  // Chunks of the other connections, back to back, none of which fills a cell
  task automatic queue_others(int count);
    int others[3] = '{0, 1, 3};
    for (int index = 0; index < count; index++) begin
      chunks.push_back(data_chunk(1, 1'b0, others[index%3]));
    end
  endtask

  // LIST RESET
  // The sequence asks for a reset of CONN, which is raised on the next falling edge and held
  // until it is taken.
  int   resets_asked;
  int   resets_raised;
  logic reset_taken;

  always @(posedge clk) reset_taken <= reset_valid && reset_ready;

  always @(negedge clk) begin
    if (!rst_n) begin
      reset_valid   <= 1'b0;
      resets_raised <= 0;
    end else if (reset_valid && reset_taken) begin
      reset_valid <= 1'b0;
    end else if (!reset_valid && resets_raised < resets_asked) begin
      reset_valid <= 1'b1;
      reset_conn <= CONN_A_W'(CONN);
      resets_raised <= resets_raised + 1;
    end
  end

  task automatic raise_reset();
    @(negedge clk);
    resets_asked++;
  endtask

  // ANSWERS
  int answers;
  int answers_done;
  longint freed;
  longint arrived;
  int errors;

  longint answer_time;
  longint head_reset_time;
  longint last_take_time;
  int stopped_cycles;

  always @(posedge clk) begin
    if (rst_n && rewind_valid) begin
      answers++;
      if (rewind_done) answers_done++;
      answer_time = longint'($time);
    end
    if (rst_n && head_reset_valid && int'(head_reset_conn) == CONN) begin
      head_reset_time = longint'($time);
    end
    if (rst_n && chunk_valid && chunk_ready) last_take_time = longint'($time);
    if (rst_n && chunk_valid && !chunk_ready) stopped_cycles++;
    if (rst_n && event_valid && int'(event_conn) == CONN) begin
      freed += longint'(event_freed);
      arrived += longint'(event_arrived);
    end
  end

  task automatic wait_answers(int count);
    int waited = 0;
    while (answers < count && waited < 100) begin
      @(posedge clk);
      waited++;
    end
    if (answers < count) begin
      $display("ERROR: %0d answers after %0d cycles, expected %0d", answers, waited, count);
      errors++;
    end
  endtask

  task automatic expect_result(string what, int done, longint bytes_freed);
    if (answers_done != done || freed != bytes_freed) begin
      $display("ERROR: %s: %0d rewinds and %0d bytes freed, expected %0d and %0d", what,
               answers_done, freed, done, bytes_freed);
      errors++;
    end
  endtask

  // SEQUENCE
  // The list's tail cell is left and taken again as its tail while a report of its old end
  // waits, so the cell and fill match the report again at a later stream position.
  initial begin
    rst_n = 1'b0;
    init_valid = 1'b0;
    init_index = '0;
    init_done = 1'b0;
    drained_valid = 1'b0;
    drained_conn = '0;
    drained_list = LIST_DATA;
    drained_cell = '0;
    drained_offset = '0;
    drained_position = '0;
    resets_asked = 0;
    stopped_cycles = 0;
    cycle = 0;
    errors = 0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    for (int conn = 0; conn < CONNS; conn++) begin
      @(negedge clk);
      init_valid = 1'b1;
      init_index = CONN_A_W'(conn);
    end
    @(negedge clk);
    init_valid = 1'b0;
    init_done  = 1'b1;
    repeat (4) @(negedge clk);

    // 40 bytes fill the tail cell up to the report's offset
    chunks.push_back(data_chunk(40, 1'b1));
    repeat (12) @(negedge clk);

    // The report of the 40 bytes waits behind chunks that fill the cell, fill the next cell
    // and take the first cell back as the tail, with 40 bytes again.
    free_cells.push_back(2 * CONNS + 1);
    free_cells.push_back(2 * CONN);
    chunks.push_back(data_chunk(24, 1'b0));
    chunks.push_back(data_chunk(64, 1'b0));
    chunks.push_back(data_chunk(40, 1'b1));
    @(negedge clk);
    send_report(2 * CONN, 40, 40);
    wait_answers(1);
    repeat (4) @(posedge clk);
    expect_result("stale report", 0, 0);
    if (free_cells.size() != 0) begin
      $display("ERROR: %0d free cells not taken", free_cells.size());
      errors++;
    end
    if (arrived != 168) begin
      $display("ERROR: %0d bytes arrived, expected 168", arrived);
      errors++;
    end

    // A report of the list's current end rewinds it
    send_report(2 * CONN, 40, 168);
    wait_answers(2);
    repeat (4) @(posedge clk);
    expect_result("current report", 1, 40);

    // A report under back-to-back chunks of other connections waits for the end of the run,
    // which is shorter than the patience, and so takes none of the chunks' cycles.
    chunks.push_back(data_chunk(40, 1'b1));
    repeat (12) @(negedge clk);
    queue_others(PATIENCE - 4);
    repeat (2) @(negedge clk);
    send_report(2 * CONN, 40, 208);
    wait_answers(3);
    repeat (4) @(posedge clk);
    expect_result("report under chunks", 2, 80);
    if (stopped_cycles != 0 || answer_time <= last_take_time) begin
      $display("ERROR: report under chunks: %0d stopped cycles, answer at %0t, last chunk at %0t",
               stopped_cycles, answer_time, last_take_time);
      errors++;
    end

    // Under a longer run the report goes ahead once it has waited the patience, and the input
    // queue absorbs the cycle it takes.
    chunks.push_back(data_chunk(24, 1'b1));
    repeat (12) @(negedge clk);
    queue_others(3 * PATIENCE);
    repeat (2) @(negedge clk);
    send_report(2 * CONN, 24, 232);
    wait_answers(4);
    repeat (4) @(posedge clk);
    expect_result("report under a long run", 3, 104);
    if (stopped_cycles != 0 || answer_time >= last_take_time) begin
      $display(
          "ERROR: report under a long run: %0d stopped cycles, answer at %0t, last chunk at %0t",
          stopped_cycles, answer_time, last_take_time);
      errors++;
    end
    wait (chunks.size() == 0);
    repeat (8) @(negedge clk);

    // A list reset that arrives after a report waits for it, so the report still rewinds the
    // list of the life it was read from.
    chunks.push_back(data_chunk(16, 1'b1));
    repeat (12) @(negedge clk);
    queue_others(PATIENCE - 4);
    repeat (2) @(negedge clk);
    send_report(2 * CONN, 16, 248);
    raise_reset();
    wait_answers(5);
    wait (!reset_valid);
    repeat (6) @(posedge clk);
    expect_result("report ahead of a reset", 4, 120);
    if (head_reset_time <= answer_time) begin
      $display("ERROR: list reset at %0t met the report answered at %0t", head_reset_time,
               answer_time);
      errors++;
    end
    wait (chunks.size() == 0);
    repeat (8) @(negedge clk);

    // A report that arrives after the reset finds the fill at zero and rewinds nothing
    chunks.push_back(data_chunk(16, 1'b1));
    repeat (12) @(negedge clk);
    queue_others(PATIENCE - 4);
    repeat (2) @(negedge clk);
    raise_reset();
    send_report(2 * CONN, 16, 264);
    wait_answers(6);
    wait (!reset_valid);
    repeat (6) @(posedge clk);
    expect_result("report behind a reset", 4, 120);
    if (answer_time <= head_reset_time) begin
      $display("ERROR: report answered at %0t passed the list reset at %0t", answer_time,
               head_reset_time);
      errors++;
    end

    if (errors != 0) begin
      $display("FAIL tb_ero_rx_buf_write: %0d errors", errors);
      $fatal(1, "failed");
    end
    $display("PASS tb_ero_rx_buf_write: %0d answers, %0d rewinds, %0d bytes freed", answers,
             answers_done, freed);
    $finish;
  end

  // WATCHDOG
  always @(posedge clk) begin
    cycle++;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("FAIL tb_ero_rx_buf_write: watchdog at cycle %0d", cycle);
      $fatal(1, "watchdog");
    end
  end

endmodule
