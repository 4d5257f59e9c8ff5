// Unit testbench of the receive buffer.
module tb_ero_rx_buf;
  import ero_pkg::*;
  import ero_model_pkg::*;
  import tb_ero_rx_buf_pkg::*;

  parameter int CONNS = 1024;
  parameter int RXBUF_BYTES = 262144;
  parameter string NAME = "tb_ero_rx_buf";

  localparam int TOTAL = RXBUF_BYTES - 2 * CELL_BYTES * CONNS;
  localparam bit FULL = CONNS >= 1024;
  // Cycles from an accepted close or fence marker to the last legal grant. A list rewind taken
  // ahead of the marker frees bytes through the credit queue behind other connections' events.
  localparam int GRANT_LATENCY = 64;
  localparam longint WATCHDOG_CYCLES = FULL ? 400_000 : 200_000;  // runs end near 165,000 and 70,000
  localparam int PHASE_CYCLES = FULL ? 12000 : 8000;
  localparam int BUFFER_LATENCY = 4;  // the buffer's row of the capsule latency budget
  localparam int ENABLE_GRANT_CYCLES = 44;  // configuration write of an enable to its first grant
  localparam int ARRIVED_LAG = 64;  // cycles a grant may take to clear the all-arrived flag

  // CLOCK, RESET AND DUT
  logic clk;
  logic rst_n;
  longint cycle;

  logic chunk_valid;
  logic chunk_ready;
  rxb_chunk_t chunk;
  logic cfg_valid;
  logic cfg_ready;
  cfg_wr_t cfg;
  logic rxcr_valid;
  logic rxcr_ready;
  credit_t rxcr;
  logic [CONNS-1:0] rdy_data;
  logic [CONNS-1:0] rdy_ctl;
  logic stat_valid;
  logic [CONN_ID_W-1:0] stat_conn;
  logic stat_out_valid;
  rxb_stat_t stat_out;
  logic rd_valid;
  logic rd_ready;
  rxb_rd_req_t rd;
  logic beat_valid;
  logic beat_ready;
  rxb_rd_beat_t beat;
  logic need_valid;
  rxb_need_t need;
  fence_cmd_t fence_cmd;
  logic fence_ack;
  logic close_valid;
  logic [CONN_ID_W-1:0] close_conn;
  logic init_done;

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  ero_rx_buf #(
      .CONNS      (CONNS),
      .RXBUF_BYTES(RXBUF_BYTES)
  ) dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_chunk_valid(chunk_valid),
      .o_chunk_ready(chunk_ready),
      .i_chunk      (chunk),
      .i_cfg_valid  (cfg_valid),
      .o_cfg_ready  (cfg_ready),
      .i_cfg        (cfg),
      .o_rxcr_valid (rxcr_valid),
      .i_rxcr_ready (rxcr_ready),
      .o_rxcr       (rxcr),
      .o_rdy_data   (rdy_data),
      .o_rdy_ctl    (rdy_ctl),
      .i_stat_valid (stat_valid),
      .i_stat_conn  (stat_conn),
      .o_stat_valid (stat_out_valid),
      .o_stat       (stat_out),
      .i_rd_valid   (rd_valid),
      .o_rd_ready   (rd_ready),
      .i_rd         (rd),
      .o_rd_valid   (beat_valid),
      .i_rd_ready   (beat_ready),
      .o_rd         (beat),
      .i_need_valid (need_valid),
      .i_need       (need),
      .i_fence      (fence_cmd),
      .o_fence_ack  (fence_ack),
      .o_close_valid(close_valid),
      .o_close_conn (close_conn),
      .o_init_done  (init_done)
  );

  // TESTBENCH STATE
  ero_random rng;
  rxb_model model;
  expected_read_t reads[$];  // the model's newest read, moved at once to its list below
  expected_read_t reads_ctl[$];
  expected_read_t reads_data[$];

  typedef enum int {
    DRAIN_OFF,
    DRAIN_RANDOM,
    DRAIN_STREAM
  } drain_mode_e;

  // source settings
  bit source_on;
  int unsigned source_conns[$];
  int source_valid_pct;
  int source_ctl_pct;
  int source_switch_pct;
  int source_max_bytes;
  int source_min_bytes = 0;
  int source_rec_pct = 30;  // chance that a control chunk ends a record before its segment ends
  int source_free_pct;
  int source_retire_pct;
  int source_seg_chunks;
  int source_seg_max = 24;  // chunks in a random segment
  bit source_fixed;  // 64-byte data chunks in segments of source_seg_chunks
  int source_skip = -1;  // a connection the source leaves alone
  bit source_block[];  // fenced connections: no record bytes after the marker
  bit drain_block[];  // fenced connections: place has stopped reading them
  rxb_chunk_t directed[$];  // sent ahead of the random source
  bit chunk_directed;  // the chunk on the port came from the directed queue
  longint directed_taken;

  // drain settings
  drain_mode_e drain_mode;
  bit drain_only_ready;  // the drain reads only lists whose ready bit is set, as place does
  int beat_ready_pct;
  int rxcr_ready_pct;
  int need_pct;
  int max_request;

  // per list bookkeeping of the drain
  int unsigned need_bytes[];
  longint accepted_cycle[][$];
  int unsigned accepted_len[][$];
  int unsigned queued_len[];
  typedef struct {
    int unsigned conn;
    list_e list;
    int unsigned bytes;
  } need_item_t;

  typedef struct {
    int unsigned conn;
    bit manual;
    bit poll;  // asked only for the all-arrived check
  } stat_item_t;

  rxb_rd_req_t requests[$];
  int unsigned free_taken[$];  // bytes each queued control read without a status takes
  longint offer_seen_cycle[];
  longint free_reads;
  longint free_trimmed;  // reads without a status that found bytes to take
  longint free_empty_reads;
  longint overtakes_checked;
  longint trim_cycle[];  // last control read of each connection cut short of its length
  longint arrived_checks;  // statuses with the all-arrived flag checked against the lists
  longint arrived_early;  // of those, statuses that showed the flag ahead of the lists
  int poll_conn = -1;  // asked for every other cycle while not negative
  bit poll_arrived_seen;
  need_item_t needs[$];
  cfg_wr_t cfgs[$];
  fence_cmd_t fence_cmds[$];

  // counters
  longint chunks_in;
  longint beats_out;
  longint bytes_out;
  longint grants_seen;
  longint stats_seen;
  longint conflict_waits;
  longint ctl_statuses_checked;
  longint ctl_beat_ends;  // statuses whose control bytes end at a beat end inside a record
  longint readbacks;
  longint carried_starts;
  longint emptied_reads;  // reads that took every unread byte of their list
  longint last_grant_cycle;
  longint stat_issue_cycle[$];
  logic stat_result_valid;
  rxb_stat_t stat_result;
  longint stat_result_cycle;
  int unsigned stat_result_conn;
  stat_item_t stat_pending[$];
  bit stat_busy;
  bit manual_request;
  int unsigned manual_conn;
  bit manual_done;
  rxb_stat_t manual_result;
  longint flushes_sent;
  longint fence_acks;
  longint flushes_done;
  longint flushes_both_lists;  // flushes with bytes in both lists
  longint flushes_mid_record;  // flushes of a control list read up to inside a record
  longint flushes_mid_cell;  // flushes of a list read up to inside a cell
  longint flushes_reenabled;
  longint flush_store_waits;  // cycles a flush waited for the store with its marker through
  longint flush_cells;  // cells freed by flushes
  longint throughput_chunks;
  longint throughput_beats;
  longint throughput_window;
  longint enable_cycle[int unsigned];  // enables whose first grant has not been seen
  bit port_enabled[int unsigned];  // as written at the configuration port
  bit enable_bounded[int unsigned];  // enables queued while the pool held their share
  longint enable_grant_worst;
  int enable_grants_checked;
  bit close_reported[int unsigned];  // close applied since the enable, as CLOSED in ero_ctl
  longint grant_cycle_of[int unsigned];  // last grant of each connection
  longint cfg_cycle_of[int unsigned];  // last configuration write of each connection
  bit rxcr_waiting;
  credit_t rxcr_waiting_value;

  // directed timing of the configuration port and of rxcr
  longint cfg_not_before;
  longint rxcr_open_cycle;  // rxcr is ready from this cycle on, and random while negative

  // SEGMENT STATE OF THE SOURCE
  bit segment_active;
  int unsigned segment_conn;
  int segment_left;
  list_e segment_list;
  int first_chunk;

  function automatic int reads_left();
    return reads_ctl.size() + reads_data.size();
  endfunction

  function automatic longint window_left(int unsigned conn);
    return model.window(conn);
  endfunction

  function automatic bit pick_segment();
    int unsigned count = source_conns.size();
    int unsigned start;
    if (count == 0) return 0;
    start = int'(rng.range(0, count - 1));
    for (int unsigned step = 0; step < count; step++) begin
      int unsigned conn = source_conns[(start+step)%count];
      if (model.active(
              conn
          ) && window_left(
              conn
          ) > 0 && int'(conn) != source_skip && !source_block[conn]) begin
        segment_active = 1;
        segment_conn   = conn;
        segment_left   = source_fixed ? source_seg_chunks : int'(rng.range(1, source_seg_max));
        segment_list   = (rng.chance(source_ctl_pct)) ? LIST_CTL : LIST_DATA;
        if (source_fixed) segment_list = LIST_DATA;
        return 1;
      end
    end
    return 0;
  endfunction

  function automatic rxb_chunk_t make_chunk();
    rxb_chunk_t value;
    longint room = window_left(segment_conn);
    int nbytes;
    int free_bytes = 0;
    int retire_bytes = 0;
    value = '0;
    value.conn = CONN_ID_W'(segment_conn);
    for (int word = 0; word < BEAT_W / 64; word++) value.data[64*word+:64] = rng.next64();
    if (!source_fixed && rng.chance(source_switch_pct)) begin
      segment_list = (segment_list == LIST_DATA) ? LIST_CTL : LIST_DATA;
    end
    value.list = segment_list;
    if (source_fixed) begin
      nbytes = (first_chunk != 0) ? 10 : 64;
      first_chunk = 0;
    end else begin
      nbytes = int'(rng.range(source_min_bytes, source_max_bytes));
      if (rng.chance(source_free_pct)) free_bytes = int'(rng.range(1, 24));
      if (rng.chance(source_retire_pct)) retire_bytes = int'(rng.range(1, 8));
    end
    if (longint'(nbytes) > room) nbytes = int'(room);
    if (longint'(nbytes) + longint'(free_bytes) > room) free_bytes = int'(room) - nbytes;
    if (longint'(nbytes) + longint'(free_bytes) + longint'(retire_bytes) > room) begin
      retire_bytes = int'(room) - nbytes - free_bytes;
    end
    value.nbytes = NBYTES_W'(nbytes);
    value.credit_free = NBYTES_W'(free_bytes);
    value.credit_retire = NBYTES_W'(retire_bytes);
    segment_left--;
    value.seg_end = segment_left == 0 ||
        room == longint'(nbytes) + longint'(free_bytes) + longint'(retire_bytes);
    value.rec_end = value.list == LIST_CTL && nbytes != 0 &&
        (value.seg_end || rng.chance(source_rec_pct));
    if (value.seg_end) segment_active = 0;
    return value;
  endfunction

  // DRIVERS
  // Inputs change on the falling edge, and the monitors below sample on the rising edge.
  bit chunk_taken;
  bit request_taken;

  always @(negedge clk) begin
    if (!rst_n || !init_done) begin
      // An empty chunk waits on the input from the first cycle after reset, so the port is seen
      // to accept nothing before the init sweep ends.
      chunk_valid <= rst_n;
      chunk <= '0;
      rd_valid <= 1'b0;
      cfg_valid <= 1'b0;
      need_valid <= 1'b0;
      stat_valid <= 1'b0;
      fence_cmd <= '0;
    end else begin
      // fence commands, one a cycle
      fence_cmd <= '0;
      if (fence_cmds.size() > 0) fence_cmd <= fence_cmds.pop_front();

      // chunks
      if (!chunk_valid || chunk_taken) begin
        chunk_valid <= 1'b0;
        chunk_directed <= 1'b0;
        if (directed.size() > 0) begin
          chunk_valid <= 1'b1;
          chunk <= directed.pop_front();
          chunk_directed <= 1'b1;
        end else if (source_on && rng.chance(
                source_valid_pct
            ) && (segment_active || pick_segment())) begin
          if (model.active(
                  segment_conn
              ) && window_left(
                  segment_conn
              ) > 0 && !source_block[segment_conn]) begin
            chunk_valid <= 1'b1;
            chunk <= make_chunk();
          end else begin
            segment_active = 0;
          end
        end
      end

      // requests
      if (!rd_valid || request_taken) begin
        rd_valid <= 1'b0;
        if (requests.size() > 0) begin
          rd_valid <= 1'b1;
          rd <= requests.pop_front();
        end
      end

      // configuration writes, four cycles apart, as the mode commit waits for ready
      cfg_valid <= 1'b0;
      if (cfgs.size() > 0 && cycle % 4 == 0 && cycle >= cfg_not_before && cfg_ready) begin
        cfg_valid <= 1'b1;
        cfg <= cfgs.pop_front();
      end

      // needs
      need_valid <= 1'b0;
      if (needs.size() > 0) begin
        need_item_t item;
        item = needs.pop_front();
        need_valid <= 1'b1;
        need.conn  <= CONN_ID_W'(item.conn);
        need.list  <= item.list;
        need.bytes <= CREDIT_W'(item.bytes);
        need_bytes[2*item.conn+item.list] = item.bytes;
      end

      beat_ready <= rng.chance(beat_ready_pct);
      if (rxcr_open_cycle >= 0) rxcr_ready <= cycle >= rxcr_open_cycle;
      else rxcr_ready <= rng.chance(rxcr_ready_pct);

      drain_step();
    end
  end

  // DRAIN
  // A status read names one connection. Requests then take at most what it showed, less the
  // requests accepted after the status cycle and those still queued.
  function automatic longint own_requests_after(int unsigned index, longint status_cycle);
    longint sum = longint'(queued_len[index]);
    for (int entry = 0; entry < accepted_cycle[index].size(); entry++) begin
      if (accepted_cycle[index][entry] > status_cycle) begin
        sum += longint'(accepted_len[index][entry]);
      end
    end
    return sum;
  endfunction

  function automatic void plan_requests(int unsigned conn, list_e list, longint available);
    int unsigned index = 2 * conn + list;
    int pieces = int'(rng.range(1, 3));
    if (drain_mode == DRAIN_STREAM) pieces = 1;
    for (int piece = 0; piece < pieces && available > 0; piece++) begin
      longint len = longint'(rng.range(1, max_request));
      rxb_rd_req_t request;
      if (drain_mode == DRAIN_STREAM) begin
        len = longint'(rng.range(900, 1100));
        if (available < len) return;
      end
      if (rng.chance(40)) len = available;
      if (len > available) len = available;
      if (len > longint'(BURST_MAX)) len = longint'(BURST_MAX);
      request.conn = CONN_ID_W'(conn);
      request.list = list;
      request.len  = 13'(len);
      requests.push_back(request);
      queued_len[index] += int'(len);
      available -= len;
    end
  endfunction

  // The control bytes a status shows end where a record or one of its beats ends, unless every
  // granted byte has arrived. Bytes shown may fall below the requests of the drain, when they
  // took bytes offered while every granted byte had arrived.
  function automatic void check_ctl_status(int unsigned conn, longint shown, bit all_arrived,
                                           longint status_cycle);
    int unsigned index = 2 * conn + LIST_CTL;
    longint taken = model.requested[index];
    longint last;
    for (int entry = 0; entry < accepted_cycle[index].size(); entry++) begin
      if (accepted_cycle[index][entry] > status_cycle)
        taken -= longint'(accepted_len[index][entry]);
    end
    if (shown == 0) return;
    last = taken + shown;
    if (last > model.written[index]) begin
      model.error($sformatf(
                  "status of connection %0d shows control bytes up to %0d, %0d written",
                  conn,
                  last,
                  model.written[index]
                  ));
    end else if (!all_arrived && !model.ctl_stop(conn, last) && last > model.raw_mark[conn]) begin
      model.error(
          $sformatf(
          "status of connection %0d shows control bytes up to %0d, inside a record", conn, last));
    end
    // A status of the drain may be looked at after a later one, so only a newer one counts.
    if (status_cycle >= offer_seen_cycle[conn]) begin
      if (last < model.offer_seen[conn]) begin
        model.error($sformatf(
                    "status of connection %0d offers control bytes up to %0d, before %0d",
                    conn,
                    last,
                    model.offer_seen[conn]
                    ));
      end
      model.offer_seen[conn] = last;
      offer_seen_cycle[conn] = status_cycle;
    end
    ctl_statuses_checked++;
    if (!all_arrived && !model.ctl_bound(conn, last)) ctl_beat_ends++;
  endfunction

  // ALL-ARRIVED STATUS
  // With the all-arrived flag a status must show every byte of the segments and records sent by
  // the time the connection had used all its credit, as offered bytes or as bytes requested. The
  // engine clears the flag by a message that may reach the ready logic after the grant has left
  // rxcr, and the specification gives no bound, so grants of the last ARRIVED_LAG cycles before
  // the status are not counted. Statuses soon after a configuration write are not checked.
  function automatic longint taken_before(int unsigned index, longint status_cycle);
    longint taken = model.requested[index];
    for (int entry = 0; entry < accepted_cycle[index].size(); entry++) begin
      if (accepted_cycle[index][entry] > status_cycle)
        taken -= longint'(accepted_len[index][entry]);
    end
    return taken;
  endfunction

  function automatic void check_arrived(int unsigned conn, rxb_stat_t status, longint status_cycle);
    longint granted;
    int mark;
    if (!status.all_arrived || !model.active(conn)) return;
    if (!port_enabled.exists(int'(conn)) || !port_enabled[int'(conn)]) return;
    if (cfg_cycle_of.exists(
            int'(conn)
        ) && cfg_cycle_of[int'(conn)] + longint'(ARRIVED_LAG) >= status_cycle) begin
      return;
    end
    foreach (cfgs[index]) if (int'(cfgs[index].conn) == int'(conn)) return;
    granted = model.granted_at(conn, status_cycle - longint'(ARRIVED_LAG));
    mark = model.first_mark(conn, granted);
    arrived_checks++;
    if (mark < 0) begin
      model.error($sformatf(
                  "status of connection %0d in cycle %0d shows all arrived, not all of the %0d %s",
                  conn,
                  status_cycle,
                  granted,
                  $sformatf(
                      "bytes granted by cycle %0d", status_cycle - longint'(ARRIVED_LAG)
                  )
                  ));
      return;
    end
    for (int list = 0; list < 2; list++) begin
      int unsigned index = 2 * conn + list;
      longint shown = (list == 0) ? longint'(status.data_bytes) : longint'(status.ctl_bytes);
      longint readable = shown + taken_before(index, status_cycle);
      longint arrived = model.mark_done[conn][2*mark+list];
      // A status right after a control read cut short counts the read's whole length.
      if (list == int'(LIST_CTL) && trim_cycle[conn] >= status_cycle - 1) continue;
      if (readable < arrived || readable > model.written[index]) begin
        arrived_early++;
        model.error($sformatf(
                    "status of connection %0d in cycle %0d shows all arrived, list %0d %s",
                    conn,
                    status_cycle,
                    list,
                    $sformatf(
                        "readable up to byte %0d, %0d arrived, %0d written",
                        readable,
                        arrived,
                        model.written[index]
                    )
                    ));
      end
    end
  endfunction

  function automatic int unsigned pick_drain_conn();
    int unsigned count = source_conns.size();
    int unsigned start;
    if (count == 0) return 0;
    start = int'(rng.range(0, count - 1));
    for (int unsigned step = 0; step < count; step++) begin
      int unsigned conn = source_conns[(start+step)%count];
      if ((rdy_data[conn] || rdy_ctl[conn]) && !drain_block[conn]) return conn;
    end
    if (drain_only_ready) return CONNS;
    for (int unsigned step = 0; step < count; step++) begin
      int unsigned conn = source_conns[(start+step)%count];
      if ((model.unread(
              conn, LIST_DATA
          ) > 0 || model.unread(
              conn, LIST_CTL
          ) > 0) && !drain_block[conn]) begin
        return conn;
      end
    end
    return drain_block[source_conns[start]] ? CONNS : source_conns[start];
  endfunction

  function automatic void push_stat(int unsigned conn, bit manual, bit poll = 1'b0);
    stat_item_t item;
    item.conn   = conn;
    item.manual = manual;
    item.poll   = poll;
    stat_pending.push_back(item);
  endfunction

  task automatic drain_step();
    stat_valid <= 1'b0;
    if (manual_request) begin
      manual_request = 0;
      stat_valid <= 1'b1;
      stat_conn  <= CONN_ID_W'(manual_conn);
      push_stat(manual_conn, 1'b1);
      return;
    end
    // A status that comes back while the drain is off is dropped, because the requests made from
    // other statuses in the meantime are not counted against it.
    if (drain_mode == DRAIN_OFF) begin
      stat_result_valid = 0;
      stat_busy = 0;
      return;
    end

    if (stat_result_valid) begin
      stat_result_valid = 0;
      for (int list = 0; list < 2; list++) begin
        int unsigned index = 2 * stat_result_conn + list;
        longint shown = (list == 0) ? longint'(stat_result.data_bytes) :
            longint'(stat_result.ctl_bytes);
        longint available = shown - own_requests_after(index, stat_result_cycle);
        if (list == int'(LIST_CTL)) begin
          check_ctl_status(stat_result_conn, shown, stat_result.all_arrived, stat_result_cycle);
          if (available < 0) available = 0;
        end
        if (available < 0) begin
          model.error($sformatf(
                      "status of connection %0d list %0d shows %0d below own requests",
                      stat_result_conn,
                      list,
                      shown
                      ));
        end
        if (available > 0 && !drain_block[stat_result_conn] &&
            (drain_mode == DRAIN_STREAM || rng.chance(
                90
            ))) begin
          plan_requests(stat_result_conn, list_e'(list), available);
        end
      end
      stat_busy = 0;
    end

    if (drain_mode == DRAIN_STREAM) begin
      if (requests.size() < 2) begin
        stat_valid <= 1'b1;
        stat_conn  <= CONN_ID_W'(source_conns[0]);
        push_stat(source_conns[0], 1'b0);
      end
      return;
    end

    if (poll_conn >= 0 && cycle % 2 == 0) begin
      stat_valid <= 1'b1;
      stat_conn  <= CONN_ID_W'(poll_conn);
      push_stat(poll_conn, 1'b0, 1'b1);
    end else if (!stat_busy && requests.size() < 4 && rng.chance(70)) begin
      int unsigned conn = pick_drain_conn();
      if (conn < CONNS) begin
        stat_busy = 1;
        stat_valid <= 1'b1;
        stat_conn  <= CONN_ID_W'(conn);
        push_stat(conn, 1'b0);
      end
    end

    if (rng.chance(need_pct) && source_conns.size() > 0) begin
      need_item_t item;
      int slot = int'(rng.range(0, source_conns.size() - 1));
      item.conn  = source_conns[slot];
      item.list  = rng.chance(50) ? LIST_CTL : LIST_DATA;
      item.bytes = rng.chance(50) ? 1 : int'(rng.range(1, 700));
      if (model.enabled[item.conn] && !drain_block[item.conn]) needs.push_back(item);
    end
  endtask

  // TRACE
  // +trace prints every transfer at the ports.
  bit trace;
  logic [CONNS-1:0] rdy_data_seen;
  logic [CONNS-1:0] rdy_ctl_seen;

  initial trace = $test$plusargs("trace");

  always @(posedge clk) begin
    if (trace && rst_n) begin
      if (chunk_valid && chunk_ready) begin
        $display(
            "%0d chunk %0d list %0d bytes %0d free %0d retire %0d seg %0d rec %0d close %0d%s",
            cycle, chunk.conn, chunk.list, chunk.nbytes, chunk.credit_free, chunk.credit_retire,
            chunk.seg_end, chunk.rec_end, chunk.close, chunk.fence ? " fence" : "");
      end
      if (fence_cmd.valid) begin
        $display("%0d fence step %0d connection %0d", cycle, fence_cmd.step, fence_cmd.conn);
      end
      if (fence_ack) begin
        $display("%0d fence acknowledge", cycle);
      end
      if (rxcr_valid && rxcr_ready) begin
        $display("%0d grant %0d bytes %0d", cycle, rxcr.conn, rxcr.bytes);
      end
      if (cfg_valid) begin
        $display("%0d configure %0d enable %0d G %0d K %0d", cycle, cfg.conn, cfg.mode.enable,
                 cfg.mode.guar, cfg.mode.cap);
      end
      if (rd_valid && rd_ready) begin
        $display("%0d request %0d list %0d bytes %0d", cycle, rd.conn, rd.list, rd.len);
      end
      if (beat_valid && beat_ready) begin
        $display("%0d beat bytes %0d last %0d", cycle, beat.nbytes, beat.last);
      end
      if (stat_out_valid) begin
        $display("%0d status %0d/%0d all arrived %0d", cycle, stat_out.data_bytes,
                 stat_out.ctl_bytes, stat_out.all_arrived);
      end
      if (rdy_data != rdy_data_seen || rdy_ctl != rdy_ctl_seen) begin
        $display("%0d ready data %h control %h", cycle, rdy_data, rdy_ctl);
      end
    end
    rdy_data_seen <= rdy_data;
    rdy_ctl_seen  <= rdy_ctl;
  end

  // MONITORS
  always @(posedge clk) begin
    cycle <= cycle + 1;
    chunk_taken   = 0;
    request_taken = 0;
    if (!rst_n) begin
      port_enabled.delete();
      enable_cycle.delete();
      close_reported.delete();
      rxcr_waiting = 0;
    end
    if (rst_n) begin
      if (chunk_valid && chunk_ready) begin
        chunk_taken = 1;
        chunks_in++;
        if (chunk_directed) directed_taken++;
        if ((chunk.close || chunk.fence) && rxcr_valid && !rxcr_ready &&
            rxcr.conn == chunk.conn) begin
          model.hold_offer(int'(chunk.conn), longint'(rxcr.bytes));
        end
        model.chunk(chunk, cycle);
      end

      if (close_valid) close_reported[int'(close_conn)] = 1'b1;

      // handshake of rxcr
      if (rxcr_waiting && (!rxcr_valid || rxcr != rxcr_waiting_value)) begin
        model.error($sformatf(
                    "rxcr withdrew or changed its grant of %0d bytes to connection %0d",
                    rxcr_waiting_value.bytes,
                    rxcr_waiting_value.conn
                    ));
      end
      rxcr_waiting = rxcr_valid && !rxcr_ready;
      rxcr_waiting_value = rxcr;

      // The register block refuses a disable while a grant of the connection is on rxcr, so such
      // a write is a fault of this testbench.
      if (cfg_valid && !cfg.mode.enable && rxcr_valid && rxcr.conn == cfg.conn) begin
        model.error($sformatf(
                    "disable of connection %0d sent while rxcr offers a grant of it", cfg.conn));
      end
      if (cfg_valid) begin
        cfg_cycle_of[int'(cfg.conn)] = cycle;
        if (cfg.mode.enable && !(port_enabled.exists(
                int'(cfg.conn)
            ) && port_enabled[int'(cfg.conn)])) begin
          close_reported.delete(int'(cfg.conn));
        end
      end

      // The grant of an enable whose share the pool holds must come within the bound while rxcr
      // is always ready.
      if (cfg_valid) begin
        if (cfg.mode.enable && !(port_enabled.exists(
                int'(cfg.conn)
            ) && port_enabled[int'(cfg.conn)]) && enable_bounded.exists(
                int'(cfg.conn)
            )) begin
          enable_cycle[int'(cfg.conn)] = cycle;
          enable_bounded.delete(int'(cfg.conn));
        end
        port_enabled[int'(cfg.conn)] = cfg.mode.enable;
      end
      if (rxcr_valid && rxcr_ready && enable_cycle.exists(int'(rxcr.conn))) begin
        automatic longint waited = cycle - enable_cycle[int'(rxcr.conn)];
        if (rxcr_ready_pct == 100) begin
          enable_grants_checked++;
          if (waited > enable_grant_worst) enable_grant_worst = waited;
        end
        if (rxcr_ready_pct == 100 && waited > longint'(ENABLE_GRANT_CYCLES)) begin
          model.error(
              $sformatf(
              "enable of connection %0d granted %0d cycles after its write", rxcr.conn, waited));
        end
        enable_cycle.delete(int'(rxcr.conn));
      end

      if (rxcr_valid && rxcr_ready) begin
        grants_seen++;
        last_grant_cycle = cycle;
        grant_cycle_of[int'(rxcr.conn)] = cycle;
        model.grant(int'(rxcr.conn), longint'(rxcr.bytes), cycle, longint'(GRANT_LATENCY));
      end

      if (fence_cmd.valid && fence_cmd.step == FS_FLUSH) flushes_sent++;
      if (fence_ack) begin
        fence_acks++;
        if (fence_acks > flushes_sent) model.error("fence acknowledge without a flush");
      end

      if (rd_valid && rd_ready) begin
        int unsigned index;
        int unsigned taken;
        index = 2 * rd.conn + rd.list;
        request_taken = 1;
        taken = int'(rd.len);
        if (free_taken.size() > 0) begin
          taken = free_taken.pop_front();
          if (taken < int'(rd.len)) trim_cycle[rd.conn] = cycle;
          model.request_trimmed(rd, taken, reads);
        end else begin
          model.request(rd, reads);
        end
        if (rd.list == LIST_CTL) reads_ctl.push_back(reads.pop_back());
        else reads_data.push_back(reads.pop_back());
        if (model.unread(int'(rd.conn), rd.list) == 0) emptied_reads++;
        queued_len[index] -= int'(rd.len);
        accepted_cycle[index].push_back(cycle);
        accepted_len[index].push_back(taken);
        while (accepted_cycle[index].size() > 8) begin
          void'(accepted_cycle[index].pop_front());
          void'(accepted_len[index].pop_front());
        end
      end

      if (beat_valid && beat_ready) begin
        beats_out++;
        if (beat.list == LIST_CTL) check_beat(reads_ctl);
        else check_beat(reads_data);
      end

      if (stat_valid) stat_issue_cycle.push_back(cycle);
      if (stat_out_valid) begin
        stat_item_t item;
        longint issued;
        item   = stat_pending.pop_front();
        issued = stat_issue_cycle.pop_front();
        stats_seen++;
        check_arrived(item.conn, stat_out, issued);
        if (item.poll) begin
          if (stat_out.all_arrived) poll_arrived_seen = 1;
        end else if (item.manual) begin
          manual_done   = 1;
          manual_result = stat_out;
        end else begin
          stat_result_valid = 1;
          stat_result = stat_out;
          stat_result_cycle = issued;
          stat_result_conn = item.conn;
        end
      end

      // Tail cell rewrite waiting in the write queue while the drain reads that very cell
      for (int slot = 0; slot < $size(dut.u_store.queue_cell_r); slot++) begin
        if (slot < int'(dut.u_store.queue_count_r) && !dut.u_store.queue_issued_r[slot] &&
            dut.u_store.read_take && dut.u_store.queue_cell_r[slot] == dut.u_store.i_read_cell) begin
          conflict_waits++;
        end
      end
      if (dut.u_write.o_readback_valid) readbacks++;
      if (int'(dut.fence_state_r) == 1 && dut.marked_r[dut.fence_conn_r] && dut.probe_busy) begin
        flush_store_waits++;
      end
      if (dut.u_drain.o_event_valid && dut.u_drain.o_event_flush) begin
        flush_cells += longint'(dut.u_drain.o_event_cells);
      end
      if (dut.u_drain.load && dut.u_drain.carried) carried_starts++;
    end
  end

  // A control read may pass data reads in the buffer, so each beat is checked against the oldest
  // read of the list it names.
  task automatic check_beat(ref expected_read_t reads[$]);
    int unsigned count;
    if (reads.size() == 0) begin
      model.error("beat without a request");
      return;
    end
    count = reads[0].bytes.size() < 64 ? reads[0].bytes.size() : 64;
    if (beat.nbytes != NBYTES_W'(count)) begin
      model.error($sformatf(
                  "beat of connection %0d list %0d has %0d bytes, expected %0d",
                  reads[0].conn,
                  reads[0].list,
                  beat.nbytes,
                  count
                  ));
    end
    for (int lane = 0; lane < count; lane++) begin
      if (beat.data[8*lane+:8] != reads[0].bytes[lane]) begin
        model.error($sformatf(
                    "connection %0d list %0d byte %0d of beat: %02x, expected %02x",
                    reads[0].conn,
                    reads[0].list,
                    lane,
                    beat.data[8*lane+:8],
                    reads[0].bytes[lane]
                    ));
        break;
      end
    end
    bytes_out += longint'(count);
    for (int lane = 0; lane < count; lane++) void'(reads[0].bytes.pop_front());
    if (beat.last != (reads[0].bytes.size() == 0)) begin
      model.error($sformatf(
                  "last flag %0d on connection %0d with %0d bytes left",
                  beat.last,
                  reads[0].conn,
                  reads[0].bytes.size()
                  ));
    end
    if (reads[0].bytes.size() == 0) void'(reads.pop_front());
  endtask

  // SEQUENCES
  task automatic wait_cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic do_reset(int length);
    @(negedge clk);
    rst_n = 1'b0;
    source_on = 0;
    segment_active = 0;
    directed.delete();
    requests.delete();
    needs.delete();
    cfgs.delete();
    reads.delete();
    reads_ctl.delete();
    reads_data.delete();
    stat_issue_cycle.delete();
    stat_pending.delete();
    stat_busy = 0;
    stat_result_valid = 0;
    fence_cmds.delete();
    fence_acks = flushes_sent;
    cfg_not_before = 0;
    rxcr_open_cycle = -1;
    foreach (source_block[conn]) source_block[conn] = 0;
    foreach (drain_block[conn]) drain_block[conn] = 0;
    manual_request = 0;
    manual_done = 0;
    foreach (offer_seen_cycle[conn]) offer_seen_cycle[conn] = 0;
    for (int index = 0; index < 2 * CONNS; index++) begin
      queued_len[index] = 0;
      need_bytes[index] = 1;
      accepted_cycle[index].delete();
      accepted_len[index].delete();
    end
    model.clear();
    repeat (length) @(negedge clk);
    rst_n = 1'b1;
    @(posedge clk);
    if (chunk_ready || rd_ready) model.error("ready asserted in the first cycle after reset");
    while (!init_done) begin
      if (chunk_valid && chunk_ready) model.error("chunk accepted before the init sweep ended");
      @(posedge clk);
    end
    while (chunk_valid) @(posedge clk);
  endtask

  task automatic send_cfg(int unsigned conn, bit enable, int unsigned guar, int unsigned cap);
    cfg_wr_t item;
    item = '0;
    item.conn = CONN_ID_W'(conn);
    item.mode.enable = enable;
    item.mode.guar = CREDIT_W'(guar);
    item.mode.cap = CREDIT_W'(cap);
    cfgs.push_back(item);
  endtask

  task automatic wait_cfgs();
    while (cfgs.size() > 0) @(posedge clk);
    wait_cycles(4);
  endtask

  task automatic wait_close_report(int unsigned conn);
    longint start = cycle;
    while (!close_reported.exists(int'(conn)) && cycle - start < 2000) @(posedge clk);
    if (!close_reported.exists(int'(conn))) begin
      model.error($sformatf("close of connection %0d never reported", conn));
    end
  endtask

  // As the register block allows a disable: the close has been applied and no grant of the
  // connection is on rxcr. Firmware retries a refused disable, so the testbench waits.
  task automatic wait_disable_allowed(int unsigned conn);
    longint start;
    wait_close_report(conn);
    start = cycle;
    while (rxcr_valid && int'(rxcr.conn) == int'(conn) && cycle - start < 2000) @(posedge clk);
    if (rxcr_valid && int'(rxcr.conn) == int'(conn)) begin
      model.error($sformatf("grant of connection %0d still on rxcr before its disable", conn));
    end
  endtask

  // Waits until no grant has been seen for a while and the configuration queue is empty
  task automatic wait_grants_quiet(int quiet);
    longint start;
    wait_cfgs();
    start = cycle;
    while (cycle - start < longint'(quiet) || cycle - last_grant_cycle < longint'(quiet)) begin
      @(posedge clk);
    end
  endtask

  // Enables a set of connections and checks each grant against the pool of the model. An enable
  // grants the guaranteed share alone, as far as the pool holds it. When the pool holds every
  // share the connections are enabled together, otherwise one at a time.
  // The grant is checked against a range, because the design may still hold read bytes of a
  // list that the model counts as freed (see the model's slack).
  task automatic enable_conns(int unsigned conns[$], int unsigned guar, int unsigned cap_max,
                              bit fixed_cap = 1'b0);
    longint caps[int unsigned];
    longint wants[int unsigned];
    longint wants_low[int unsigned];
    longint want_sum = 0;
    bit together;
    needs.delete();
    wait_cycles(4);
    foreach (conns[index]) begin
      int unsigned conn = conns[index];
      int unsigned cap_cells = cap_max / CELL_BYTES;
      longint held = model.reserved(conn);
      caps[conn] = longint'(rng.range(0, cap_cells)) * CELL_BYTES;
      if (fixed_cap) caps[conn] = longint'(cap_cells * CELL_BYTES);
      wants[conn] = longint'(guar) - held;
      if (wants[conn] < 0) wants[conn] = 0;
      wants_low[conn] = wants[conn] - model.slack(conn);
      if (wants_low[conn] < 0) wants_low[conn] = 0;
      want_sum += wants[conn];
    end
    together = want_sum <= model.pool_low();
    foreach (conns[index]) begin
      int unsigned conn = conns[index];
      longint pool = model.pool();
      longint pool_low = model.pool_low();
      longint expected = (wants[conn] < pool) ? wants[conn] : pool;
      longint expected_low = (wants_low[conn] < pool_low) ? wants_low[conn] : pool_low;
      if (expected < 0) expected = 0;
      if (expected_low < 0) expected_low = 0;
      if (expected_low == wants[conn] && expected_low > 0) enable_bounded[conn] = 1'b1;
      model.enable(conn, longint'(guar), caps[conn]);
      need_bytes[2*conn]   = 1;
      need_bytes[2*conn+1] = 1;
      send_cfg(conn, 1'b1, guar, int'(caps[conn]));
      if (!together) begin
        wait_grants_quiet(40);
        check_enable_grant(conn, expected_low, expected);
      end
    end
    if (together) begin
      wait_grants_quiet(40);
      foreach (conns[index]) begin
        check_enable_grant(conns[index], wants_low[conns[index]], wants[conns[index]]);
      end
    end
  endtask

  // Queues one directed chunk and waits until it is accepted
  task automatic send_chunk(rxb_chunk_t value);
    directed.push_back(value);
    @(posedge clk);
    while (directed.size() > 0 || chunk_valid) @(posedge clk);
  endtask

  task automatic check_enable_grant(int unsigned conn, longint expected_low, longint expected);
    if (model.granted[conn] < expected_low || model.granted[conn] > expected) begin
      model.error($sformatf(
                  "enable of connection %0d granted %0d, expected %0d to %0d (pool %0d)",
                  conn,
                  model.granted[conn],
                  expected_low,
                  expected,
                  model.pool()
                  ));
    end
  endtask

  task automatic wait_idle();
    longint quiet_since = cycle;
    while (cycle - quiet_since < 60) begin
      @(posedge clk);
      if (chunk_valid || directed.size() > 0 || requests.size() > 0 || rd_valid ||
          reads_left() > 0 || cycle - last_grant_cycle < 2) begin
        quiet_since = cycle;
      end
    end
  endtask

  // Closes every enabled connection, drains both lists and checks the accounting: status and
  // ready vectors empty, no grant after the close, and after disabling all connections the pool
  // of the model is granted exactly to a probe connection.
  task automatic audit(string phase);
    int unsigned probe;
    longint expected;
    source_on = 0;
    while (chunk_valid) @(posedge clk);
    for (int unsigned conn = 0; conn < CONNS; conn++) begin
      if (model.enabled[conn] && !model.closed[conn]) begin
        rxb_chunk_t value = '0;
        value.conn  = CONN_ID_W'(conn);
        value.list  = rng.chance(50) ? LIST_CTL : LIST_DATA;
        value.close = 1'b1;
        directed.push_back(value);
      end
    end
    drain_mode = DRAIN_RANDOM;
    source_conns.delete();
    for (int unsigned conn = 0; conn < CONNS; conn++) begin
      if (model.enabled[conn]) source_conns.push_back(conn);
    end
    while (directed.size() > 0 || chunk_valid) @(posedge clk);
    begin
      longint start = cycle;
      bit left;
      do begin
        wait_cycles(50);
        left = 0;
        foreach (source_conns[index]) begin
          if (model.unread(
                  source_conns[index], LIST_DATA
              ) > 0 || model.unread(
                  source_conns[index], LIST_CTL
              ) > 0) begin
            left = 1;
          end
        end
      end while (left && cycle - start < 400000);
      if (left) model.error($sformatf("%s: lists not drained after close", phase));
    end
    drain_mode = DRAIN_OFF;
    wait_idle();

    // status and ready vectors
    for (int unsigned conn = 0; conn < CONNS; conn++) begin
      rxb_stat_t status;
      if (!model.enabled[conn]) continue;
      read_status(conn, status);
      if (status.data_bytes != 0 || status.ctl_bytes != 0 || !status.all_arrived) begin
        model.error($sformatf(
                    "%s: connection %0d status %0d/%0d all-arrived %0d after close",
                    phase,
                    conn,
                    status.data_bytes,
                    status.ctl_bytes,
                    status.all_arrived
                    ));
      end
      if (rdy_data[conn] || rdy_ctl[conn]) begin
        model.error($sformatf("%s: connection %0d ready with nothing to read", phase, conn));
      end
    end
    // disable, then the probe takes what the pool holds
    for (int unsigned conn = 0; conn < CONNS; conn++) begin
      if (model.enabled[conn]) begin
        wait_disable_allowed(conn);
        model.disable_conn(conn);
        send_cfg(conn, 1'b0, 0, 0);
      end
    end
    wait_grants_quiet(40);
    probe = int'(rng.range(0, CONNS - 1));
    expected = model.pool();
    if (expected > longint'(TOTAL) - model.reserved(probe)) begin
      expected = longint'(TOTAL) - model.reserved(probe);
    end
    model.enable(probe, longint'(TOTAL), 0);
    send_cfg(probe, 1'b1, TOTAL, 0);
    wait_grants_quiet(60);
    if (model.granted[probe] != expected) begin
      model.error($sformatf(
                  "%s: probe connection %0d granted %0d, pool of the model %0d",
                  phase,
                  probe,
                  model.granted[probe],
                  expected
                  ));
    end
    begin
      rxb_chunk_t value = '0;
      value.conn  = CONN_ID_W'(probe);
      value.close = 1'b1;
      send_chunk(value);
    end
    wait_grants_quiet(40);
    wait_disable_allowed(probe);
    model.disable_conn(probe);
    send_cfg(probe, 1'b0, 0, 0);
    wait_grants_quiet(20);
    // With every list drained, each connection keeps its two tail cells and every other cell is
    // back in the free queue.
    if (int'(dut.u_store.o_free_count) != RXBUF_BYTES / CELL_BYTES - 2 * CONNS) begin
      model.error($sformatf(
                  "%s: %0d cells free after the audit, expected %0d",
                  phase,
                  dut.u_store.o_free_count,
                  RXBUF_BYTES / CELL_BYTES - 2 * CONNS
                  ));
    end
    $display("%s: audit done at cycle %0d, pool %0d of %0d, %0d errors", phase, cycle,
             model.pool(), TOTAL, model.errors);
  endtask

  task automatic check_ready_rule(string phase);
    // With traffic stopped, every ready bit must follow the rule from the status.
    for (int index = 0; index < source_conns.size(); index++) begin
      int unsigned conn = source_conns[index];
      rxb_stat_t   status;
      read_status(conn, status);
      for (int list = 0; list < 2; list++) begin
        longint shown = (list == 0) ? longint'(status.data_bytes) : longint'(status.ctl_bytes);
        bit expect_ready = shown >= longint'(need_bytes[2*conn+list]) ||
            (status.all_arrived && shown > 0);
        bit seen = (list == 0) ? rdy_data[conn] : rdy_ctl[conn];
        // Control bytes offered inside a record while every granted byte had arrived stay
        // offered, so the model bounds the control count from both sides.
        longint least = (list == 0) ? model.unread(
            conn, LIST_DATA
        ) : model.ctl_offered(
            conn, status.all_arrived
        );
        longint most = model.unread(conn, list_e'(list));
        if (list == 0) most = least;
        if (shown < least || shown > most) begin
          model.error($sformatf(
                      "%s: connection %0d list %0d status %0d, model offers %0d to %0d",
                      phase,
                      conn,
                      list,
                      shown,
                      least,
                      most
                      ));
        end
        if (list == int'(LIST_CTL)) check_ctl_status(conn, shown, status.all_arrived, cycle);
        if (seen != expect_ready) begin
          model.error($sformatf(
                      "%s: connection %0d list %0d ready %0d, rule gives %0d",
                      phase,
                      conn,
                      list,
                      seen,
                      expect_ready
                      ));
        end
      end
    end
  endtask

  // CONTROL READS WITHOUT A STATUS
  // With traffic stopped, each connection gets a control read beyond what its list offers and a
  // second one right behind it. The first takes exactly the offered bytes, the second returns one
  // empty last beat, and the list is then neither ready nor shows control bytes.
  task automatic check_free_reads(string phase);
    for (int index = 0; index < source_conns.size(); index++) begin
      int unsigned conn = source_conns[index];
      rxb_stat_t status;
      longint offered;
      rxb_rd_req_t request;
      // A whole short record and the first 94 bytes of a long one give the read something to
      // take and a beat end to stop at, where the window allows. A byte of the window is left,
      // so the all-arrived flag cannot rise while the reads run.
      if (model.active(conn) && model.window(conn) > 20 + 94) begin
        rxb_chunk_t value = '0;
        value.conn = CONN_ID_W'(conn);
        value.list = LIST_CTL;
        for (int word = 0; word < BEAT_W / 64; word++) value.data[64*word+:64] = rng.next64();
        value.nbytes  = NBYTES_W'(REC_CQE_BYTES);
        value.rec_end = 1'b1;
        send_chunk(value);
        value.nbytes  = NBYTES_W'(64);
        value.rec_end = 1'b0;
        send_chunk(value);
        value.nbytes  = NBYTES_W'(30);
        value.seg_end = 1'b1;
        send_chunk(value);
        wait_cycles(12);
      end
      read_status(conn, status);
      offered = longint'(status.ctl_bytes);
      if (offered < model.ctl_offered(
              conn, status.all_arrived
          ) || offered > model.unread(
              conn, LIST_CTL
          )) begin
        model.error($sformatf(
                    "%s: connection %0d offers %0d control bytes, model %0d to %0d",
                    phase,
                    conn,
                    offered,
                    model.ctl_offered(
                        conn, status.all_arrived
                    ),
                    model.unread(
                        conn, LIST_CTL
                    )
                    ));
      end
      check_ctl_status(conn, offered, status.all_arrived, cycle);
      if (offered > 0) free_trimmed++;
      request.conn = CONN_ID_W'(conn);
      request.list = LIST_CTL;
      request.len = 13'((offered + longint'(rng.range(1, 100)) > longint'(BURST_MAX)) ?
                        longint'(BURST_MAX) : offered + longint'(rng.range(1, 100)));
      free_taken.push_back((offered < longint'(request.len)) ? int'(offered) : int'(request.len));
      requests.push_back(request);
      queued_len[2*conn+LIST_CTL] += int'(request.len);
      request.len = 13'(rng.range(1, 200));
      free_taken.push_back((offered < longint'(BURST_MAX)) ? 0 : 1);
      if (offered >= longint'(BURST_MAX)) begin
        // A list holding more than one read can take is left to the random drain.
        void'(free_taken.pop_back());
      end else begin
        requests.push_back(request);
        queued_len[2*conn+LIST_CTL] += int'(request.len);
        free_empty_reads++;
      end
      free_reads++;
      while (requests.size() > 0 || rd_valid || reads_left() > 0) @(posedge clk);
      wait_cycles(8);
      read_status(conn, status);
      if (offered < longint'(BURST_MAX) && (status.ctl_bytes != '0 || rdy_ctl[conn])) begin
        model.error($sformatf(
                    "%s: control list of connection %0d shows %0d bytes, ready %0d, after reads",
                    phase,
                    conn,
                    status.ctl_bytes,
                    rdy_ctl[conn]
                    ));
      end
    end
  endtask

  // CONTROL READ OVERTAKING DATA
  // One connection gets a data read of 320 bytes, two of 64 and a control read behind them while
  // beats are held off. The long read then holds the walker, the first short one waits as the
  // next request, and the second one is still queued when the control read arrives. The control
  // read must return all its beats before that second short read returns its first.
  task automatic run_overtake();
    int unsigned conn = int'(rng.range(0, CONNS - 1));
    int unsigned conns[$];
    int unsigned lengths[3] = '{320, 64, 64};
    int ready_pct;
    longint start;
    rxb_chunk_t value = '0;
    rxb_stat_t status;
    rxb_rd_req_t request;

    conns.push_back(conn);
    enable_conns(conns, 512, 512, 1'b1);
    source_conns = conns;
    drain_mode   = DRAIN_OFF;
    wait_cycles(50);

    // Data cells and one whole record
    value.conn = CONN_ID_W'(conn);
    value.list = LIST_DATA;
    value.nbytes = NBYTES_W'(64);
    start = cycle;
    while (model.unread(
        conn, LIST_DATA
    ) < 448 && cycle - start < 2000) begin
      if (model.window(conn) >= 64 + longint'(REC_CQE_BYTES)) begin
        for (int word = 0; word < BEAT_W / 64; word++) value.data[64*word+:64] = rng.next64();
        send_chunk(value);
      end else begin
        @(posedge clk);
      end
    end
    value.list = LIST_CTL;
    value.nbytes = NBYTES_W'(REC_CQE_BYTES);
    value.rec_end = 1'b1;
    value.seg_end = 1'b1;
    send_chunk(value);
    wait_cycles(12);
    read_status(conn, status);
    if (int'(status.data_bytes) < 448 || int'(status.ctl_bytes) != int'(REC_CQE_BYTES)) begin
      model.error($sformatf(
                  "overtake: connection %0d shows %0d data and %0d control bytes to read",
                  conn,
                  status.data_bytes,
                  status.ctl_bytes
                  ));
      return;
    end

    // Three data reads and the control read, with beats held off
    ready_pct = beat_ready_pct;
    beat_ready_pct = 0;
    wait_cycles(2);
    request.conn = CONN_ID_W'(conn);
    request.list = LIST_DATA;
    foreach (lengths[index]) begin
      request.len = 13'(lengths[index]);
      requests.push_back(request);
      queued_len[2*conn+LIST_DATA] += int'(request.len);
    end
    request.list = LIST_CTL;
    request.len  = 13'(REC_CQE_BYTES);
    requests.push_back(request);
    queued_len[2*conn+LIST_CTL] += int'(request.len);
    while (requests.size() > 0 || rd_valid) @(posedge clk);
    wait_cycles(20);
    beat_ready_pct = 100;
    while (reads_ctl.size() > 0) @(posedge clk);
    if (reads_data.size() == 0 || reads_data[$].bytes.size() != int'(lengths[2])) begin
      model.error($sformatf(
                  "overtake: control read of connection %0d came after the queued data read", conn
                  ));
    end else begin
      overtakes_checked++;
    end
    while (reads_left() > 0) @(posedge clk);
    beat_ready_pct = ready_pct;
    audit("overtake");
  endtask

  task automatic read_status(int unsigned conn, output rxb_stat_t status);
    manual_done = 0;
    manual_conn = conn;
    manual_request = 1;
    while (!manual_done) @(posedge clk);
    status = manual_result;
  endtask

  task automatic run_random(string phase, int unsigned conns[$], int unsigned guar,
                            int unsigned cap_max, int cycles, bit mid_reset);
    enable_conns(conns, guar, cap_max);
    source_conns = conns;
    source_on = 1;
    source_fixed = 0;
    source_valid_pct = int'(rng.range(40, 100));
    source_ctl_pct = 30;
    source_switch_pct = 10;
    source_max_bytes = 64;
    source_free_pct = 20;
    source_retire_pct = 3;
    drain_mode = DRAIN_RANDOM;
    beat_ready_pct = int'(rng.range(50, 100));
    rxcr_ready_pct = int'(rng.range(50, 100));
    need_pct = 3;
    max_request = 600;
    if (mid_reset) begin
      wait_cycles(int'(rng.range(cycles / 4, cycles / 2)));
      do_reset(int'(rng.range(1, 4)));
      enable_conns(conns, guar, cap_max);
      source_on = 1;
    end
    wait_cycles(cycles);
    source_on = 0;
    while (chunk_valid) @(posedge clk);
    drain_mode = DRAIN_OFF;
    wait_idle();
    wait_cycles(20);
    check_ready_rule(phase);
    check_free_reads(phase);
    audit(phase);
  endtask

  // One connection, 64-byte chunks every cycle and requests of about 1,000 bytes. Both ports
  // must move every cycle over the measured window.
  task automatic run_throughput();
    int unsigned conns[$];
    longint chunks_start;
    longint beats_start;
    longint window = 4000;
    conns.push_back(0);
    enable_conns(conns, 32768, 32768);
    source_conns = conns;
    source_fixed = 1;
    first_chunk = 1;
    source_seg_chunks = 23;
    source_valid_pct = 100;
    beat_ready_pct = 100;
    rxcr_ready_pct = 100;
    need_pct = 0;
    drain_mode = DRAIN_STREAM;
    source_on = 1;
    wait_cycles(3000);
    chunks_start = chunks_in;
    beats_start  = beats_out;
    wait_cycles(int'(window));
    throughput_chunks = chunks_in - chunks_start;
    throughput_beats  = beats_out - beats_start;
    throughput_window = window;
    $display("throughput: %0d chunks and %0d beats in %0d cycles", throughput_chunks,
             throughput_beats, window);
    if (throughput_chunks != window || throughput_beats != window) begin
      model.error($sformatf(
                  "throughput %0d chunks, %0d beats in %0d cycles",
                  throughput_chunks,
                  throughput_beats,
                  window
                  ));
    end
    source_on = 0;
    source_fixed = 0;
    while (chunk_valid) @(posedge clk);
    drain_mode  = DRAIN_RANDOM;
    max_request = 4096;
    wait_idle();
    audit("throughput");
  endtask

  // Small G, no cap, control records far longer than G, and a need above G on the control list.
  // The drain reads only ready lists, so only the all-arrived flag lets the records drain. After
  // the last record the need drops to one byte, as place does for the rest of a record.
  task automatic run_small_guar();
    int unsigned conns[$];
    int records = 12;
    conns.push_back(CONNS - 1);
    enable_conns(conns, 128, 0);
    source_conns = conns;
    begin
      need_item_t item;
      item.conn  = CONNS - 1;
      item.list  = LIST_CTL;
      item.bytes = 512;
      needs.push_back(item);
    end
    drain_mode = DRAIN_RANDOM;
    drain_only_ready = 1;
    beat_ready_pct = 80;
    rxcr_ready_pct = 80;
    need_pct = 0;
    max_request = 4096;
    for (int record = 0; record < records; record++) begin
      int left = int'(rng.range(300, 1500));
      while (left > 0) begin
        rxb_chunk_t value = '0;
        int nbytes;
        longint waited = 0;
        while (model.window(
            CONNS - 1
        ) == 0 && waited < 20000) begin
          @(posedge clk);
          waited++;
        end
        if (waited >= 20000) begin
          model.error("small G: no credit came back, the records stopped draining");
          break;
        end
        nbytes = left < 64 ? left : 64;
        if (longint'(nbytes) > model.window(CONNS - 1)) nbytes = int'(model.window(CONNS - 1));
        value.conn = CONN_ID_W'(CONNS - 1);
        value.list = LIST_CTL;
        for (int word = 0; word < BEAT_W / 64; word++) value.data[64*word+:64] = rng.next64();
        value.nbytes = NBYTES_W'(nbytes);
        left -= nbytes;
        value.rec_end = left == 0;
        value.seg_end = left == 0 || rng.chance(20);
        send_chunk(value);
      end
    end
    while (directed.size() > 0 || chunk_valid) @(posedge clk);
    begin
      need_item_t item;
      item.conn  = CONNS - 1;
      item.list  = LIST_CTL;
      item.bytes = 1;
      needs.push_back(item);
    end
    wait_idle();
    drain_only_ready = 0;
    if (model.unread(CONNS - 1, LIST_CTL) != 0) begin
      model.error($sformatf(
                  "small G: %0d control bytes never drained", model.unread(CONNS - 1, LIST_CTL)));
    end
    audit("small guaranteed share");
  endtask

  // Many one-chunk segments on one data list, each rewriting the partly filled tail cell, while
  // the drain reads that list as soon as a byte is readable.
  task automatic run_tail_conflict();
    int unsigned conns[$];
    conns.push_back(0);
    conns.push_back(1);
    enable_conns(conns, 256, 256);
    source_conns = conns;
    drain_mode = DRAIN_RANDOM;
    beat_ready_pct = 100;
    rxcr_ready_pct = 100;
    need_pct = 0;
    max_request = 64;
    for (int count = 0; count < 3000; count++) begin
      rxb_chunk_t value = '0;
      int unsigned conn = rng.chance(70) ? 0 : 1;
      int nbytes = int'(rng.range(1, 12));
      while (model.window(conn) < longint'(nbytes)) @(posedge clk);
      value.conn = CONN_ID_W'(conn);
      value.list = LIST_DATA;
      for (int word = 0; word < BEAT_W / 64; word++) value.data[64*word+:64] = rng.next64();
      value.nbytes  = NBYTES_W'(nbytes);
      value.seg_end = 1'b1;
      send_chunk(value);
    end
    wait_idle();
    audit("tail conflict");
  endtask

  // A fence marker followed by discarded bytes, then the close: no grant after the marker.
  task automatic run_fence_close();
    int unsigned conns[$];
    int unsigned conn = CONNS / 2;
    conns.push_back(conn);
    enable_conns(conns, 512, 512);
    source_conns = conns;
    drain_mode = DRAIN_RANDOM;
    beat_ready_pct = 70;
    rxcr_ready_pct = 100;
    need_pct = 0;
    max_request = 300;
    source_on = 1;
    source_fixed = 0;
    source_valid_pct = 80;
    source_free_pct = 20;
    source_retire_pct = 0;
    wait_cycles(600);
    source_on = 0;
    while (chunk_valid) @(posedge clk);
    begin
      rxb_chunk_t value = '0;
      value.conn  = CONN_ID_W'(conn);
      value.fence = 1'b1;
      send_chunk(value);
      while (model.window(
          conn
      ) > 0) begin
        longint room = model.window(conn);
        value = '0;
        value.conn = CONN_ID_W'(conn);
        value.credit_retire = NBYTES_W'(room < 64 ? room : 64);
        send_chunk(value);
      end
    end
    wait_idle();
    audit("fence and close");
  endtask

  // G of 128 with no cap. Short data segments and short records leave both tail cells partly
  // filled, and once the drain has read both lists the whole of G must be free again, so a
  // record of 128 bytes can arrive.
  task automatic wait_window(int unsigned conn, longint bytes, string what);
    longint waited = 0;
    while (model.window(
        conn
    ) < bytes && waited < 5000) begin
      @(posedge clk);
      waited++;
    end
    if (model.window(conn) < bytes) begin
      model.error($sformatf(
                  "tail credit: %s, window of connection %0d is %0d bytes, not %0d",
                  what,
                  conn,
                  model.window(
                      conn
                  ),
                  bytes
                  ));
    end
  endtask

  task automatic send_piece(int unsigned conn, list_e list, int nbytes, bit last);
    rxb_chunk_t value = '0;
    value.conn = CONN_ID_W'(conn);
    value.list = list;
    for (int word = 0; word < BEAT_W / 64; word++) value.data[64*word+:64] = rng.next64();
    value.nbytes  = NBYTES_W'(nbytes);
    value.seg_end = last;
    value.rec_end = list == LIST_CTL && last;
    send_chunk(value);
  endtask

  task automatic run_tail_credit();
    int unsigned conns[$];
    int unsigned conn = CONNS - 2;
    conns.push_back(conn);
    enable_conns(conns, 128, 0);
    source_conns = conns;
    drain_mode = DRAIN_RANDOM;
    beat_ready_pct = 100;
    rxcr_ready_pct = 100;
    need_pct = 0;
    max_request = 4096;
    for (int round = 0; round < 8; round++) begin
      int data_bytes = int'(rng.range(1, 63));
      int ctl_bytes = int'(rng.range(1, 64));
      wait_window(conn, 128, "G not free before the short pieces");
      if (model.errors != 0) break;
      if (data_bytes + ctl_bytes > 128) ctl_bytes = 128 - data_bytes;
      send_piece(conn, LIST_DATA, data_bytes, 1'b1);
      send_piece(conn, LIST_CTL, ctl_bytes, 1'b1);
      wait_window(conn, 128, "drained tail bytes still hold credit");
      if (model.errors != 0) break;
      send_piece(conn, LIST_CTL, 64, 1'b0);
      send_piece(conn, LIST_CTL, 64, 1'b1);
    end
    wait_idle();
    if (model.unread(conn, LIST_CTL) != 0 || model.unread(conn, LIST_DATA) != 0) begin
      model.error("tail credit: bytes left unread");
    end
    audit("tail credit");
  endtask

  // A grant waits on rxcr while the connection closes. It belongs to the closed life, so it
  // leaves before the disable, and the next enable with the same G is granted exactly G.
  task automatic run_grant_reenable();
    int unsigned conns[$];
    int unsigned conn = 3;
    longint guar = 320;
    conns.push_back(conn);
    enable_conns(conns, int'(guar), 0);
    source_conns = conns;
    drain_mode = DRAIN_RANDOM;
    beat_ready_pct = 100;
    rxcr_ready_pct = 0;
    need_pct = 0;
    max_request = 4096;
    wait_cycles(8);
    for (int piece = 0; piece < 4; piece++) send_piece(conn, LIST_DATA, 64, piece == 3);
    send_piece(conn, LIST_DATA, 24, 1'b1);
    wait_idle();
    if (!rxcr_valid) model.error("grant reenable: no grant waits on rxcr after the drain");
    begin
      rxb_chunk_t value = '0;
      value.conn  = CONN_ID_W'(conn);
      value.close = 1'b1;
      send_chunk(value);
    end
    wait_close_report(conn);
    wait_cycles(20);
    rxcr_ready_pct = 100;
    wait_disable_allowed(conn);
    model.disable_conn(conn);
    send_cfg(conn, 1'b0, 0, 0);
    wait_cfgs();
    model.enable(conn, guar, 0);
    need_bytes[2*conn]   = 1;
    need_bytes[2*conn+1] = 1;
    send_cfg(conn, 1'b1, int'(guar), 0);
    wait_grants_quiet(60);
    if (model.granted[conn] != guar) begin
      model.error($sformatf(
                  "grant reenable: the new life of connection %0d was granted %0d, G is %0d",
                  conn,
                  model.granted[conn],
                  guar
                  ));
    end
    audit("grant across a new enable");
  endtask

  // KEPT GRANT
  // Connection 3 gets G 1,024 and K 0, receives all of it and has it read while rxcr is held
  // off, so most of G waits there as one grant. The grant offered when the close or fence is
  // accepted belongs to the life that ends. It leaves before the disable and its bytes are
  // retired, so a probe then finds the pool as before the first enable. The next life, with G
  // 128 and K 0, is granted exactly G, a probe beside it finds the rest of the pool, and one
  // round of traffic gets G back in full.
  localparam int unsigned KEPT_CONN = 3;
  localparam int unsigned KEPT_PROBE = 1;
  localparam longint KEPT_GUAR = 128;

  longint kept_bytes[$];  // the kept grant of each case

  // Enables a connection with K 0, closes it and disables it. What the enable was granted is
  // the pool when G is at least the pool.
  task automatic probe_pool(int unsigned conn, longint guar, output longint granted);
    rxb_chunk_t value = '0;
    model.enable(conn, guar, 0);
    need_bytes[2*conn]   = 1;
    need_bytes[2*conn+1] = 1;
    send_cfg(conn, 1'b1, int'(guar), 0);
    wait_grants_quiet(60);
    granted = model.granted[conn];
    value.conn = CONN_ID_W'(conn);
    value.close = 1'b1;
    send_chunk(value);
    wait_disable_allowed(conn);
    model.disable_conn(conn);
    send_cfg(conn, 1'b0, 0, 0);
    wait_cfgs();
  endtask

  // Enables a connection with G 128 and K as large as the buffer, and frees every byte of its
  // window as it arrives until the window stops growing. The pool lends up to K against freed
  // bytes, so the window ends at G plus the pool, which shows a pool counted too high as well
  // as one counted too low.
  task automatic borrow_probe(int unsigned conn, output longint window);
    longint last = -1;
    int rounds = 0;
    model.enable(conn, KEPT_GUAR, longint'(TOTAL));
    need_bytes[2*conn]   = 1;
    need_bytes[2*conn+1] = 1;
    send_cfg(conn, 1'b1, int'(KEPT_GUAR), TOTAL);
    wait_grants_quiet(60);
    while (model.window(
        conn
    ) != last && rounds < 64) begin
      longint left;
      last = model.window(conn);
      left = last;
      while (left > 0) begin
        rxb_chunk_t value = '0;
        value.conn = CONN_ID_W'(conn);
        value.credit_free = NBYTES_W'(left < 64 ? left : 64);
        left -= longint'(value.credit_free);
        send_chunk(value);
      end
      wait_grants_quiet(60);
      rounds++;
    end
    window = model.window(conn);
    send_close(conn);
    wait_disable_allowed(conn);
    model.disable_conn(conn);
    send_cfg(conn, 1'b0, 0, 0);
    wait_cfgs();
  endtask

  task automatic fence_conn(string name, int unsigned conn);
    rxb_chunk_t value = '0;
    fence_cmd_t command = '0;
    longint acks = fence_acks;
    longint start;
    value.conn  = CONN_ID_W'(conn);
    value.fence = 1'b1;
    send_chunk(value);
    command.valid = 1'b1;
    command.step  = FS_FLUSH;
    command.conn  = CONN_ID_W'(conn);
    fence_cmds.push_back(command);
    start = cycle;
    while (fence_acks == acks && cycle - start < 5000) @(posedge clk);
    if (fence_acks == acks) begin
      model.error($sformatf("%s: flush of connection %0d not acknowledged", name, conn));
    end
    model.flush(conn);
  endtask

  task automatic send_close(int unsigned conn);
    rxb_chunk_t value = '0;
    value.conn  = CONN_ID_W'(conn);
    value.close = 1'b1;
    send_chunk(value);
  endtask

  // The first configuration slot, on the port's four-cycle grid, after the given cycles
  function automatic longint next_cfg_slot(int ahead);
    return (cycle + longint'(ahead)) / 4 * 4 + 4;
  endfunction

  task automatic check_offered(string name, int unsigned conn, longint kept);
    if (!rxcr_valid || int'(rxcr.conn) != int'(conn) || longint'(rxcr.bytes) != kept) begin
      model.error($sformatf(
                  "%s: the grant of %0d bytes offered at the close is no longer on rxcr", name, kept
                  ));
    end
  endtask

  // The case is void unless the grant and the write reached the ports in the cycles planned.
  task automatic check_timing(string name, int unsigned conn, longint grant_at, longint cfg_at);
    longint granted = grant_cycle_of.exists(int'(conn)) ? grant_cycle_of[int'(conn)] : -1;
    longint written = cfg_cycle_of.exists(int'(conn)) ? cfg_cycle_of[int'(conn)] : -1;
    if (granted != grant_at || written != cfg_at) begin
      model.error($sformatf(
                  "%s: kept grant left in cycle %0d and the write came in %0d, planned %0d and %0d",
                  name,
                  granted,
                  written,
                  grant_at,
                  cfg_at
                  ));
    end
  endtask

  // lead: cycles from the kept grant leaving to the disable, or from the write that keeps the
  // connection enabled to the grant leaving
  task automatic run_kept_case(string name, bit keep_write, int lead, longint baseline,
                               longint borrow_baseline);
    int unsigned conns[$];
    int unsigned conn = KEPT_CONN;
    longint kept;
    longint slot;
    longint granted;
    rxb_stat_t status;
    rxb_rd_req_t request;

    // Most of G waits on rxcr
    rxcr_open_cycle = -1;
    rxcr_ready_pct  = 100;
    conns.push_back(conn);
    enable_conns(conns, 1024, 0, 1'b1);
    source_conns = conns;
    drain_mode = DRAIN_OFF;
    beat_ready_pct = 100;
    need_pct = 0;
    rxcr_ready_pct = 0;
    wait_cycles(8);
    for (int piece = 0; piece < 16; piece++) send_piece(conn, LIST_DATA, 64, piece == 15);
    wait_cycles(40);
    read_status(conn, status);
    request.conn = CONN_ID_W'(conn);
    request.list = LIST_DATA;
    request.len  = 13'(status.data_bytes);
    queued_len[2*conn+LIST_DATA] += int'(request.len);
    requests.push_back(request);
    wait_idle();
    kept = (rxcr_valid && int'(rxcr.conn) == int'(conn)) ? longint'(rxcr.bytes) : 0;
    kept_bytes.push_back(kept);
    if (kept <= KEPT_GUAR) begin
      model.error($sformatf("%s: setup offers %0d bytes on rxcr, not above 128", name, kept));
      return;
    end

    if (keep_write) begin
      // Closed and not fenced, so a write that keeps ENABLE set is allowed while the grant
      // waits. The fence follows once the grant has left.
      send_close(conn);
      wait_close_report(conn);
      wait_cycles(20);
      check_offered(name, conn, kept);
      slot = next_cfg_slot(8);
      cfg_not_before = slot;
      rxcr_open_cycle = slot + longint'(lead);
      send_cfg(conn, 1'b1, 1024, 0);
      while (cycle <= slot + longint'(lead) + 2) @(posedge clk);
      check_timing(name, conn, slot + longint'(lead), slot);
      rxcr_open_cycle = -1;
      rxcr_ready_pct  = 100;
      fence_conn(name, conn);
      wait_disable_allowed(conn);
      model.disable_conn(conn);
      send_cfg(conn, 1'b0, 0, 0);
      wait_cfgs();
    end else begin
      // The disable comes lead cycles after the grant leaves. One cycle is the closest the
      // register block allows, because it refuses the disable while rxcr offers the grant.
      fence_conn(name, conn);
      send_close(conn);
      wait_close_report(conn);
      wait_cycles(100);
      check_offered(name, conn, kept);
      slot = next_cfg_slot(lead + 8);
      cfg_not_before = slot;
      rxcr_open_cycle = slot - longint'(lead);
      send_cfg(conn, 1'b0, 0, 0);
      wait_cfgs();
      model.disable_conn(conn);
      check_timing(name, conn, slot - longint'(lead), slot);
      rxcr_open_cycle = -1;
      rxcr_ready_pct  = 100;
    end
    if (model.kept[conn] != 0) begin
      model.error($sformatf("%s: the grant offered at the close never left rxcr", name));
    end
    cfg_not_before = 0;

    // Pool and shares as before the first enable
    wait_grants_quiet(60);
    probe_pool(KEPT_PROBE, longint'(TOTAL), granted);
    if (granted != baseline) begin
      model.error($sformatf(
                  "%s: after the disable a probe was granted %0d, before the first enable %0d",
                  name,
                  granted,
                  baseline
                  ));
    end
    borrow_probe(KEPT_PROBE, granted);
    if (granted != borrow_baseline) begin
      model.error($sformatf(
                  "%s: after the disable a probe borrowed up to %0d, before the first enable %0d",
                  name,
                  granted,
                  borrow_baseline
                  ));
    end

    // The next life
    model.enable(conn, KEPT_GUAR, 0);
    need_bytes[2*conn]   = 1;
    need_bytes[2*conn+1] = 1;
    send_cfg(conn, 1'b1, int'(KEPT_GUAR), 0);
    wait_grants_quiet(60);
    if (model.granted[conn] != KEPT_GUAR) begin
      model.error($sformatf(
                  "%s: the new life of connection %0d was granted %0d, G 128 and K 0",
                  name,
                  conn,
                  model.granted[conn]
                  ));
    end
    probe_pool(KEPT_PROBE, longint'(TOTAL) - KEPT_GUAR, granted);
    if (granted != baseline - KEPT_GUAR) begin
      model.error($sformatf(
                  "%s: beside the new life a probe was granted %0d, expected %0d",
                  name,
                  granted,
                  baseline - KEPT_GUAR
                  ));
    end
    send_piece(conn, LIST_DATA, 64, 1'b0);
    send_piece(conn, LIST_DATA, 64, 1'b1);
    wait_cycles(40);
    read_status(conn, status);
    request.conn = CONN_ID_W'(conn);
    request.list = LIST_DATA;
    request.len  = 13'(status.data_bytes);
    queued_len[2*conn+LIST_DATA] += int'(request.len);
    requests.push_back(request);
    wait_idle();
    wait_grants_quiet(60);
    if (model.granted[conn] != 2 * KEPT_GUAR || model.window(conn) != KEPT_GUAR) begin
      model.error($sformatf(
                  "%s: after 128 bytes read the new life was granted %0d, %0d unused, not 256, 128",
                  name,
                  model.granted[conn],
                  model.window(
                      conn
                  )
                  ));
    end

    // Both lives ended
    send_close(conn);
    wait_disable_allowed(conn);
    model.disable_conn(conn);
    send_cfg(conn, 1'b0, 0, 0);
    wait_cfgs();
    probe_pool(KEPT_PROBE, longint'(TOTAL), granted);
    if (granted != baseline) begin
      model.error($sformatf(
                  "%s: at the end a probe was granted %0d, before the first enable %0d",
                  name,
                  granted,
                  baseline
                  ));
    end
    borrow_probe(KEPT_PROBE, granted);
    if (granted != borrow_baseline) begin
      model.error($sformatf(
                  "%s: at the end a probe borrowed up to %0d, before the first enable %0d",
                  name,
                  granted,
                  borrow_baseline
                  ));
    end
    if (int'(dut.u_store.o_free_count) != RXBUF_BYTES / CELL_BYTES - 2 * CONNS) begin
      model.error($sformatf(
                  "%s: %0d cells free at the end, expected %0d",
                  name,
                  dut.u_store.o_free_count,
                  RXBUF_BYTES / CELL_BYTES - 2 * CONNS
                  ));
    end
    $display("%s: kept grant %0d bytes, done at cycle %0d, %0d errors", name, kept, cycle,
             model.errors);
  endtask

  task automatic run_kept_grant();
    longint baseline;
    longint borrow_baseline;
    probe_pool(KEPT_PROBE, longint'(TOTAL), baseline);
    borrow_probe(KEPT_PROBE, borrow_baseline);
    if (baseline != longint'(TOTAL) || borrow_baseline != longint'(TOTAL)) begin
      model.error($sformatf(
                  "kept grant: before the first enable probes were granted %0d and %0d of %0d",
                  baseline,
                  borrow_baseline,
                  TOTAL
                  ));
    end
    run_kept_case("kept grant, left 40 cycles before the disable", 1'b0, 40, baseline,
                  borrow_baseline);
    run_kept_case("kept grant, left the cycle before the disable", 1'b0, 1, baseline,
                  borrow_baseline);
    run_kept_case("kept grant, left the cycle after a write keeping it enabled", 1'b1, 1, baseline,
                  borrow_baseline);
    run_kept_case("kept grant, left 40 cycles after a write keeping it enabled", 1'b1, 40, baseline,
                  borrow_baseline);
  endtask

  // FENCE FLUSH
  // One connection of four is fenced while all four stream. Its record bytes stop at a fence
  // marker and only credit follows, place stops reading it, and the flush then drops both of its
  // lists. Variants: the close before the flush, the flush sent before the marker reaches the
  // buffer (it waits for the marker and for the write queue), and a disable and enable after the
  // close with traffic on the connection again.
  // Directed chunks leave in order, so the chunk is taken once the count passes the chunks ahead.
  function automatic longint push_directed(rxb_chunk_t value);
    longint ahead = longint'(directed.size()) + longint'(chunk_valid && chunk_directed);
    directed.push_back(value);
    return directed_taken + ahead + 1;
  endfunction

  task automatic send_directed(rxb_chunk_t value);
    longint target = push_directed(value);
    while (directed_taken < target) @(posedge clk);
  endtask

  function automatic bit reads_open(int unsigned conn);
    foreach (requests[index]) if (int'(requests[index].conn) == int'(conn)) return 1;
    if (rd_valid && int'(rd.conn) == int'(conn)) return 1;
    foreach (reads_ctl[index]) if (reads_ctl[index].conn == conn) return 1;
    foreach (reads_data[index]) if (reads_data[index].conn == conn) return 1;
    return 0;
  endfunction

  // Place stops picking the connection, and its reads finish.
  task automatic stop_reads(int unsigned conn);
    longint start = cycle;
    drain_block[conn] = 1;
    while (reads_open(conn) && cycle - start < 20000) @(posedge clk);
    if (reads_open(conn)) model.error($sformatf("reads of connection %0d never finished", conn));
  endtask

  // Place reads part of the control bytes on offer, which usually ends inside a record.
  task automatic partial_ctl_read(int unsigned conn);
    rxb_stat_t status;
    rxb_rd_req_t request;
    longint start = cycle;
    read_status(conn, status);
    if (status.ctl_bytes < 2) return;
    request.conn = CONN_ID_W'(conn);
    request.list = LIST_CTL;
    request.len = 13'(rng.range(
        1,
        (longint'(status.ctl_bytes) > longint'(BURST_MAX)) ?
                                      longint'(BURST_MAX) : longint'(status.ctl_bytes) - 1
    ));
    queued_len[2*conn+LIST_CTL] += int'(request.len);
    requests.push_back(request);
    @(posedge clk);
    while (reads_open(conn) && cycle - start < 20000) @(posedge clk);
  endtask

  function automatic rxb_chunk_t discard_chunk(int unsigned conn, bit close);
    rxb_chunk_t value = '0;
    longint room = model.window(conn);
    longint bytes = longint'(rng.range(0, 64));
    if (bytes > room) bytes = room;
    value.conn = CONN_ID_W'(conn);
    value.list = rng.chance(50) ? LIST_CTL : LIST_DATA;
    value.credit_retire = NBYTES_W'(bytes);
    value.seg_end = rng.chance(30);
    value.close = close;
    return value;
  endfunction

  task automatic run_fence_flush(string phase, bit close_first, bit flush_early, bit reenable);
    int unsigned conns[$];
    int unsigned victim;
    longint start;
    longint acks;
    bit mid_cell;
    rxb_chunk_t value;
    rxb_stat_t status;
    fence_cmd_t command;
    // The four shares fit the buffer, as ero_ctl requires.
    int unsigned guar = (TOTAL / 8 < 512) ? TOTAL / 8 / CELL_BYTES * CELL_BYTES : 512;

    for (int index = 0; index < 4; index++) conns.push_back((index * (CONNS / 4) + 2) % CONNS);
    victim = conns[rng.range(0, 3)];
    enable_conns(conns, guar, 1024);
    source_conns = conns;
    source_on = 1;
    source_fixed = 0;
    source_valid_pct = int'(rng.range(50, 100));
    source_ctl_pct = 40;
    source_switch_pct = 10;
    source_max_bytes = 64;
    source_free_pct = 20;
    source_retire_pct = 3;
    drain_mode = DRAIN_RANDOM;
    beat_ready_pct = int'(rng.range(50, 100));
    rxcr_ready_pct = int'(rng.range(50, 100));
    need_pct = 3;
    max_request = 600;
    wait_cycles(int'(rng.range(300, 1500)));

    // The connection's reads stall for a while, as with a stalled host, so its lists fill. The
    // fence then opens: place stops reading, and the marker ends the record bytes. A flush sent
    // early finds the marker still on its way, behind a chunk that leaves the tail cell open, so
    // the marker itself rewrites that cell.
    if (flush_early) begin
      source_block[victim] = 1;
      while (chunk_valid && int'(chunk.conn) == int'(victim)) @(posedge clk);
      start = cycle;
      while (model.window(victim) < 8 && cycle - start < 4000) @(posedge clk);
      stop_reads(victim);
    end else begin
      stop_reads(victim);
      wait_cycles(int'(rng.range(20, 400)));
      source_block[victim] = 1;
      while (chunk_valid && int'(chunk.conn) == int'(victim)) @(posedge clk);
    end
    command = '0;
    command.valid = 1'b1;
    command.step = FS_FLUSH;
    command.conn = CONN_ID_W'(victim);
    if (rng.chance(70)) partial_ctl_read(victim);
    value = discard_chunk(victim, 1'b0);
    value.fence = 1'b1;
    value.seg_end = 1'b0;
    acks = fence_acks;
    if (flush_early) begin
      longint target;
      rxb_chunk_t open_chunk = '0;
      longint room;
      value.credit_retire = '0;
      room = model.window(victim);
      open_chunk.conn = CONN_ID_W'(victim);
      open_chunk.list = value.list;
      for (int word = 0; word < BEAT_W / 64; word++) open_chunk.data[64*word+:64] = rng.next64();
      open_chunk.nbytes = NBYTES_W'((room < 40) ? room : rng.range(1, 40));
      void'(push_directed(open_chunk));
      target = push_directed(value);
      fence_cmds.push_back(command);
      while (directed_taken < target) @(posedge clk);
    end else begin
      send_directed(value);
    end
    repeat (rng.range(0, 4)) send_directed(discard_chunk(victim, 1'b0));
    if (close_first) send_directed(discard_chunk(victim, 1'b1));

    // Flush
    if (!flush_early) fence_cmds.push_back(command);
    start = cycle;
    while (fence_acks == acks && cycle - start < 20000) @(posedge clk);
    if (fence_acks == acks) begin
      model.error($sformatf("%s: flush of connection %0d not acknowledged", phase, victim));
    end
    flushes_done++;
    if (model.unread(victim, LIST_DATA) > 0 && model.unread(victim, LIST_CTL) > 0) begin
      flushes_both_lists++;
    end
    if (model.unread(
            victim, LIST_CTL
        ) > 0 && !model.ctl_bound(
            victim, model.requested[2*victim+LIST_CTL]
        )) begin
      flushes_mid_record++;
    end
    mid_cell = 0;
    for (int list = 0; list < 2; list++) begin
      int unsigned index = 2 * victim + list;
      if (model.unread(
              victim, list_e'(list)
          ) > 0 && (model.requested[index] - model.origin[index]) % CELL != 0) begin
        mid_cell = 1;
      end
    end
    if (mid_cell) flushes_mid_cell++;
    model.flush(victim);

    // Nothing readable, nothing ready, exactly one acknowledge
    wait_cycles(8);
    if (fence_acks != acks + 1) begin
      model.error($sformatf("%s: %0d acknowledges for one flush", phase, fence_acks - acks));
    end
    read_status(victim, status);
    if (status.data_bytes != 0 || status.ctl_bytes != 0 || rdy_data[victim] || rdy_ctl[victim]) begin
      model.error($sformatf(
                  "%s: connection %0d shows %0d/%0d bytes, ready %0d/%0d after its flush",
                  phase,
                  victim,
                  status.data_bytes,
                  status.ctl_bytes,
                  rdy_data[victim],
                  rdy_ctl[victim]
                  ));
    end

    // The rest of the window is discarded, then the close
    if (!close_first) begin
      while (model.window(
          victim
      ) > 0 && rng.chance(
          70
      )) begin
        send_directed(discard_chunk(victim, 1'b0));
      end
      send_directed(discard_chunk(victim, 1'b1));
    end
    // The others keep streaming, so the grant of the new enable is awaited rather than timed.
    if (reenable) begin
      wait_cycles(int'(rng.range(1, 40)));
      if (model.reserved(victim) != 0) begin
        model.error($sformatf(
                    "%s: connection %0d holds %0d bytes after its flush and close",
                    phase,
                    victim,
                    model.reserved(
                        victim
                    )
                    ));
      end
      wait_disable_allowed(victim);
      model.disable_conn(victim);
      send_cfg(victim, 1'b0, 0, 0);
      wait_cfgs();
      wait_cycles(40);
      model.enable(victim, longint'(guar), 1024);
      need_bytes[2*victim]   = 1;
      need_bytes[2*victim+1] = 1;
      send_cfg(victim, 1'b1, guar, 1024);
      source_block[victim] = 0;
      drain_block[victim] = 0;
      start = cycle;
      while (model.granted[victim] < longint'(guar) && cycle - start < 20000) @(posedge clk);
      if (model.granted[victim] < longint'(guar)) begin
        model.error($sformatf(
                    "%s: connection %0d granted %0d of its share %0d after the enable",
                    phase,
                    victim,
                    model.granted[victim],
                    guar
                    ));
      end
      flushes_reenabled++;
    end

    // The others, and the connection enabled again, go on
    wait_cycles(int'(rng.range(500, 1500)));
    source_on = 0;
    while (chunk_valid) @(posedge clk);
    drain_mode = DRAIN_OFF;
    wait_idle();
    wait_cycles(20);
    source_block[victim] = 0;
    drain_block[victim]  = 0;
    check_ready_rule(phase);
    check_free_reads(phase);
    audit(phase);
  endtask

  // A guaranteed share that the pool cannot cover at once is owed: A holds most of the buffer as
  // its share, C borrows the rest of the pool by its traffic, and B is then enabled with its share
  // owed. As C frees bytes the share reaches B.
  task automatic run_owed_share();
    int unsigned a_conn = 0;
    int unsigned b_conn = 1;
    int unsigned c_conn = 2;
    int unsigned one[$];
    longint start;
    one.push_back(a_conn);
    enable_conns(one, (TOTAL / 4 * 3) / CELL_BYTES * CELL_BYTES, 0, 1'b1);
    one.delete();
    one.push_back(c_conn);
    enable_conns(one, 128, TOTAL, 1'b1);
    source_conns.delete();
    source_conns.push_back(c_conn);
    source_fixed = 0;
    source_valid_pct = 100;
    source_ctl_pct = 20;
    source_switch_pct = 5;
    source_max_bytes = 64;
    source_free_pct = 10;
    source_retire_pct = 0;
    drain_mode = DRAIN_RANDOM;
    beat_ready_pct = 100;
    rxcr_ready_pct = 100;
    need_pct = 0;
    max_request = 1000;
    source_on = 1;
    wait_cycles(3000);
    source_on = 0;
    while (chunk_valid) @(posedge clk);
    wait_idle();
    if (model.pool_low() > 0) begin
      model.error($sformatf("owed share: %0d bytes of the pool were never lent", model.pool_low()));
    end
    one.delete();
    one.push_back(b_conn);
    enable_conns(one, 256, 0, 1'b1);
    if (model.granted[b_conn] >= 256) model.error("owed share: the share was not owed");
    source_on = 1;
    start = cycle;
    while (model.granted[b_conn] < 256 && cycle - start < 20000) @(posedge clk);
    if (model.granted[b_conn] < 256) model.error("owed share: the share was never granted");
    source_conns.push_back(a_conn);
    source_conns.push_back(b_conn);
    wait_cycles(2000);
    source_on = 0;
    while (chunk_valid) @(posedge clk);
    wait_idle();
    audit("owed share");
  endtask

  // CAPSULE LATENCY
  // One connection gets short control records while up to 256 others stream 64-byte data chunks
  // and the drain reads them. The monitor counts the cycles from the acceptance of a record's
  // last chunk to the first cycle in which its control list is ready. The list is empty before
  // each record, so that rise is the record's own, and the ready bit rises only once its bytes
  // are readable.
  bit latency_armed;
  bit latency_waiting;
  int unsigned latency_conn;
  longint latency_start;
  int latency_worst;
  int latency_worst_load;
  int latency_records;

  always @(posedge clk) begin
    if (latency_waiting && rdy_ctl[latency_conn]) begin
      automatic int latency = int'(cycle - latency_start);
      latency_waiting <= 1'b0;
      latency_records++;
      if (latency > latency_worst) latency_worst = latency;
      if (latency > BUFFER_LATENCY) begin
        model.error($sformatf(
                    "control record of connection %0d ready %0d cycles after its last chunk",
                    latency_conn,
                    latency
                    ));
      end
    end else if (latency_armed && chunk_valid && chunk_ready && int'(chunk.conn) == int'(latency_conn)
                 && chunk.list == LIST_CTL && chunk.rec_end) begin
      latency_start   <= cycle;
      latency_waiting <= 1'b1;
    end
  end

  task automatic run_latency();
    int unsigned conns[$];
    int data_conns = (CONNS - 1 < 256) ? CONNS - 1 : 256;
    latency_conn = CONNS - 1;
    for (int index = 0; index < data_conns; index++) conns.push_back(index);
    conns.push_back(latency_conn);
    enable_conns(conns, 256, 0, 1'b1);
    source_conns = conns;
    source_skip = int'(latency_conn);
    source_fixed = 1;
    first_chunk = 1;
    source_seg_chunks = 23;
    source_valid_pct = 60;  // 100 Gb/s of 1,448-byte segments
    drain_mode = DRAIN_RANDOM;
    beat_ready_pct = 100;
    rxcr_ready_pct = 100;
    need_pct = 0;
    max_request = 1000;
    source_on = 1;
    wait_cycles(400);
    latency_armed = 1'b1;
    for (int record = 0; record < 48; record++) begin
      rxb_chunk_t value;
      while (latency_records < record || rdy_ctl[latency_conn] || model.unread(
          latency_conn, LIST_CTL
      ) > 0) begin
        @(posedge clk);
      end
      wait_cycles(int'(rng.range(0, 20)));
      value = '0;
      value.conn = CONN_ID_W'(latency_conn);
      value.list = LIST_CTL;
      for (int word = 0; word < BEAT_W / 64; word++) value.data[64*word+:64] = rng.next64();
      value.nbytes  = NBYTES_W'(rng.chance(70) ? REC_CQE_BYTES : rng.range(4, 64));
      value.seg_end = 1'b1;
      value.rec_end = 1'b1;
      directed.push_back(value);
    end
    while (latency_records < 48) @(posedge clk);
    latency_armed = 1'b0;
    $display("capsule latency: %0d records, at most %0d cycles from the last chunk to ready",
             latency_records, latency_worst);
    source_on = 0;
    source_skip = -1;
    source_fixed = 0;
    while (chunk_valid) @(posedge clk);
    wait_idle();
    audit("capsule latency");
  endtask

  // CAPSULE LATENCY WITH THE DRAIN ON THE CELL'S BANK
  // Four data lists are filled in turns with whole cells, so each list takes its cells from one
  // bank. Before each record the drain streams the list whose bank holds the capsule list's tail
  // cell, one cell read a cycle. A record counts as forced when the drain asked for its cell's
  // bank while the record's chunk was in the fill stage.
  int bank_forced;
  int bank_deferred;
  bit bank_record_forced;
  logic [11:0] bank_ctl_cell;

  always @(posedge clk) begin
    if (rst_n && latency_armed) begin
      if (dut.u_store.i_read_valid && !dut.u_store.o_read_grant) bank_deferred++;
      if (dut.u_write.s4_claims && int'(dut.u_write.s4_chunk.conn) == int'(latency_conn) &&
          dut.u_store.i_read_valid && dut.u_write.o_claim_fill[dut.u_store.i_read_cell[1:0]]) begin
        bank_record_forced = 1;
      end
      for (int port = 0; port < 2; port++) begin
        if (dut.u_store.i_push_valid[port] && dut.u_store.i_push_list[port] == LIST_CTL &&
            int'(dut.u_store.i_push_conn[port]) == int'(latency_conn)) begin
          bank_ctl_cell = 12'(dut.u_store.i_push_cell[port]);
        end
      end
    end
  end

  function automatic void stream_bank(int unsigned conn, int cells);
    int unsigned index = 2 * conn + LIST_DATA;
    longint available = model.unread(conn, LIST_DATA) - longint'(queued_len[index]);
    rxb_rd_req_t request;
    if (requests.size() >= 2 || available < longint'(cells * CELL_BYTES)) return;
    request.conn = CONN_ID_W'(conn);
    request.list = LIST_DATA;
    request.len  = 13'(cells * CELL_BYTES);
    requests.push_back(request);
    queued_len[index] += cells * CELL_BYTES;
  endfunction

  task automatic run_latency_bank();
    int unsigned conns[$];
    int rounds = 448;
    for (int bank = 0; bank < 4; bank++) conns.push_back(bank);
    latency_conn = CONNS - 1;
    conns.push_back(latency_conn);
    enable_conns(conns, 28672, 0, 1'b1);
    drain_mode = DRAIN_OFF;
    beat_ready_pct = 100;
    rxcr_ready_pct = 100;
    need_pct = 0;

    // Cells come from the free queue in order, so list b takes every cell of bank b.
    for (int round = 0; round < rounds; round++) begin
      for (int bank = 0; bank < 4; bank++) begin
        rxb_chunk_t value = '0;
        value.conn = CONN_ID_W'(bank);
        value.list = LIST_DATA;
        for (int word = 0; word < BEAT_W / 64; word++) value.data[64*word+:64] = rng.next64();
        value.nbytes  = NBYTES_W'(CELL_BYTES);
        value.seg_end = 1'b1;
        directed.push_back(value);
      end
    end
    while (directed.size() > 0 || chunk_valid) @(posedge clk);
    wait_cycles(40);

    bank_ctl_cell   = 12'(2 * latency_conn + 1);
    latency_records = 0;
    latency_worst   = 0;
    latency_armed   = 1'b1;
    for (int record = 0; record < 48; record++) begin
      rxb_chunk_t value;
      int unsigned stream_conn = int'(bank_ctl_cell[1:0]);
      longint start = cycle;
      bank_record_forced = 0;
      while (cycle - start < 4) begin
        stream_bank(stream_conn, 1);
        @(posedge clk);
      end
      value = '0;
      value.conn = CONN_ID_W'(latency_conn);
      value.list = LIST_CTL;
      for (int word = 0; word < BEAT_W / 64; word++) value.data[64*word+:64] = rng.next64();
      value.nbytes  = NBYTES_W'(rng.chance(70) ? REC_CQE_BYTES : rng.range(4, 64));
      value.seg_end = 1'b1;
      value.rec_end = 1'b1;
      directed.push_back(value);
      while (latency_records <= record) begin
        stream_bank(stream_conn, 1);
        @(posedge clk);
      end
      if (bank_record_forced) bank_forced++;

      // The record is read behind the data requests, which then run out.
      while (requests.size() > 0 || rd_valid) @(posedge clk);
      begin
        rxb_rd_req_t request;
        request.conn = CONN_ID_W'(latency_conn);
        request.list = LIST_CTL;
        request.len  = 13'(model.unread(latency_conn, LIST_CTL));
        requests.push_back(request);
        queued_len[2*latency_conn+LIST_CTL] += int'(request.len);
      end
      while (reads_left() > 0 || requests.size() > 0 || rd_valid || rdy_ctl[latency_conn]) begin
        @(posedge clk);
      end
    end
    latency_armed = 1'b0;
    $display("capsule latency, drain on the cell's bank: %0d records (%0d forced), at most %0d %s",
             latency_records, bank_forced, latency_worst,
             $sformatf("cycles, %0d drain reads deferred", bank_deferred));
    if (bank_forced < 24) begin
      model.error($sformatf("only %0d of 48 records met a drain read on their bank", bank_forced));
    end
    wait_idle();
    audit("capsule latency, drain on the bank");
  endtask

  // ALL ARRIVED UNDER LOAD
  // Connection 0 is sent the credit it holds, as data segments after a short record in half the
  // rounds, and then waits. Meanwhile the other connections fill the chunk port with short
  // records and the drain reads them. The ready logic serves their readable events ahead of data
  // positions, so the readable position of the last data segment falls behind. The
  // status of connection 0 is asked for every other cycle and must not show all arrived before
  // its bytes are readable. The load stops a random number of cycles after the last chunk, the
  // flag must then rise, and both lists are read so that the freed credit is granted again.
  localparam int ARRIVED_ROUNDS = 40;
  localparam longint ARRIVED_GUAR = 512;

  longint arrived_rounds;
  longint arrived_early_rounds;  // rounds with a status that showed the flag ahead of the data

  task automatic run_arrived();
    int unsigned test_conn = 0;
    int unsigned one[$];
    int unsigned load[$];
    one.push_back(test_conn);
    for (int conn = 1; conn < 4; conn++) load.push_back(conn * (CONNS / 4));
    enable_conns(one, int'(ARRIVED_GUAR), 0, 1'b1);
    enable_conns(load, 320, 0, 1'b1);
    source_conns = load;
    source_fixed = 0;
    source_valid_pct = 100;
    source_switch_pct = 0;
    source_min_bytes = int'(REC_CQE_BYTES);
    source_max_bytes = int'(REC_CQE_BYTES);
    source_rec_pct = 100;
    source_free_pct = 0;
    source_retire_pct = 0;
    drain_mode = DRAIN_RANDOM;
    beat_ready_pct = 100;
    rxcr_ready_pct = 100;
    need_pct = 0;
    max_request = 600;
    poll_conn = int'(test_conn);
    for (int round = 0; round < ARRIVED_ROUNDS; round++) begin
      longint start = cycle;
      longint left;
      longint early = arrived_early;
      int load_cycles = int'(rng.range(8, 80));

      // Every byte read has been granted again, and the last grant is older than the flag's
      // allowed lag, so the check is exact.
      while ((model.window(
          test_conn
      ) < ARRIVED_GUAR || cycle - grant_cycle_of[int'(test_conn)] <= longint'(ARRIVED_LAG) + 8) &&
          cycle - start < 5000) begin
        @(posedge clk);
      end
      if (model.window(test_conn) < ARRIVED_GUAR) begin
        model.error($sformatf(
                    "all arrived: connection 0 holds %0d bytes of credit after its data was read",
                    model.window(
                        test_conn
                    )
                    ));
        break;
      end

      // Data segments of connection 0, sometimes after a record, ahead of the load
      source_ctl_pct = rng.chance(50) ? 100 : 80;
      source_on = 1;
      left = model.window(test_conn);
      if (rng.chance(50)) begin
        rxb_chunk_t value = '0;
        value.conn = CONN_ID_W'(test_conn);
        value.list = LIST_CTL;
        for (int word = 0; word < BEAT_W / 64; word++) value.data[64*word+:64] = rng.next64();
        value.nbytes  = NBYTES_W'(REC_CQE_BYTES);
        value.rec_end = 1'b1;
        value.seg_end = 1'b1;
        left -= longint'(REC_CQE_BYTES);
        directed.push_back(value);
      end
      while (left > 0) begin
        rxb_chunk_t value = '0;
        int nbytes = (left < 64) ? int'(left) : 64;
        value.conn = CONN_ID_W'(test_conn);
        value.list = LIST_DATA;
        for (int word = 0; word < BEAT_W / 64; word++) value.data[64*word+:64] = rng.next64();
        value.nbytes = NBYTES_W'(nbytes);
        left -= longint'(nbytes);
        value.seg_end = left == 0 || rng.chance(30);
        directed.push_back(value);
      end
      while (directed.size() > 0 || (chunk_valid && chunk_directed)) @(posedge clk);
      wait_cycles(load_cycles);
      source_on = 0;

      // The flag must rise while the connection waits.
      poll_arrived_seen = 0;
      start = cycle;
      while (!poll_arrived_seen && cycle - start < 2000) @(posedge clk);
      if (!poll_arrived_seen) begin
        model.error($sformatf("all arrived: round %0d never showed the flag", round));
        break;
      end
      wait_cycles(int'(rng.range(20, 80)));

      // Read both lists of the connection, which frees its credit
      start = cycle;
      while ((model.unread(
          test_conn, LIST_DATA
      ) > 0 || model.unread(
          test_conn, LIST_CTL
      ) > 0) && cycle - start < 5000) begin
        rxb_stat_t status;
        read_status(test_conn, status);
        for (int list = 0; list < 2; list++) begin
          longint shown = (list == 0) ? longint'(status.data_bytes) : longint'(status.ctl_bytes);
          rxb_rd_req_t request;
          if (shown == 0) continue;
          request.conn = CONN_ID_W'(test_conn);
          request.list = list_e'(list);
          request.len  = 13'((shown > longint'(BURST_MAX)) ? longint'(BURST_MAX) : shown);
          queued_len[2*test_conn+list] += int'(request.len);
          requests.push_back(request);
        end
        while (reads_open(test_conn)) @(posedge clk);
      end
      arrived_rounds++;
      if (arrived_early != early) arrived_early_rounds++;
    end
    poll_conn = -1;
    source_min_bytes = 0;
    source_rec_pct = 30;
    while (chunk_valid) @(posedge clk);
    wait_idle();
    audit("all arrived");
  endtask

  // LIST RESET FLOOD
  // One or two connections stream segments of a few bytes, and the drain reads their lists to
  // the end inside a cell, so rewind reports keep coming. The other connections are closed,
  // drained, and then disabled and enabled again in bursts of configuration writes at the minimum
  // spacing. rxcr is held off at the start of each burst, so grants back up into the credit
  // engine, chunk events wait for it and the write side stalls while list resets queue. The
  // small build has too few connections to queue four resets, so only the full build reaches
  // the case where the reset queue is full. A hang is left to the watchdog.
  localparam int FLOOD_RXCR_HOLD = 200;  // longest hold of rxcr at the start of a burst
  longint flood_enables;
  longint flood_bursts;
  longint flood_stalls;  // cycles a chunk waited at the port during a burst
  longint flood_offered;  // cycles a chunk was offered during a burst
  longint flood_cfg_held;  // cycles a configuration write waited for the port's ready
  longint flood_emptied_start;
  bit flood_burst;

  always @(posedge clk) begin
    if (rst_n && flood_burst && chunk_valid && !chunk_ready) flood_stalls++;
    if (rst_n && flood_burst && chunk_valid) flood_offered++;
    if (rst_n && flood_burst && cfgs.size() > 0 && !cfg_ready) flood_cfg_held++;
  end

  function automatic void pick_conns(int count, ref bit used[int unsigned],
                                     ref int unsigned picked[$]);
    while (count > 0) begin
      int unsigned conn = int'(rng.range(0, CONNS - 1));
      if (used.exists(conn)) continue;
      used[conn] = 1'b1;
      picked.push_back(conn);
      count--;
    end
  endfunction

  function automatic bit lists_open(int unsigned conn);
    bit unread = model.unread(conn, LIST_DATA) > 0 || model.unread(conn, LIST_CTL) > 0;
    return unread || reads_open(conn);
  endfunction

  task automatic wait_drained(string phase, int unsigned conn);
    longint start = cycle;
    while (lists_open(conn) && cycle - start < 20000) @(posedge clk);
    if (lists_open(conn)) begin
      model.error($sformatf("%s: lists of closed connection %0d not drained", phase, conn));
    end
  endtask

  // Waits out the gap of the configuration port when asked, so writes leave in bursts with
  // random holes on the four-cycle grid.
  task automatic flood_gap();
    if (rng.chance(15)) begin
      while (cfgs.size() > 0) @(posedge clk);
      wait_cycles(4 * int'(rng.range(1, 3)));
    end
  endtask

  task automatic run_reset_flood();
    string phase = "list reset flood";
    int unsigned streams[$];
    int unsigned cyclers[$];
    bit used[int unsigned];
    int rounds = FULL ? 10 : 30;
    int stream_count = int'(rng.range(1, 2));
    int cycler_count = FULL ? 32 : CONNS - stream_count;
    // The shares fit the buffer, as ero_ctl requires.
    int unsigned stream_guar = FULL ? 2048 : 384;
    int unsigned cycler_guar = FULL ? 512 : 128;
    longint start;

    pick_conns(stream_count, used, streams);
    pick_conns(cycler_count, used, cyclers);
    enable_conns(streams, stream_guar, 4 * stream_guar, 1'b1);
    enable_conns(cyclers, cycler_guar, 2 * cycler_guar);
    source_conns = streams;
    source_on = 1;
    source_fixed = 0;
    source_valid_pct = int'(rng.range(85, 100));
    source_ctl_pct = 30;
    source_switch_pct = 10;
    source_max_bytes = int'(rng.range(4, 16));
    source_seg_max = int'(rng.range(2, 24));
    source_free_pct = 10;
    source_retire_pct = 2;
    drain_mode = DRAIN_RANDOM;
    beat_ready_pct = int'(rng.range(80, 100));
    rxcr_ready_pct = rng.chance(50) ? 100 : int'(rng.range(60, 99));
    need_pct = 0;
    max_request = int'(rng.range(16, 128));
    flood_emptied_start = emptied_reads;

    for (int round = 0; round < rounds && model.errors == 0; round++) begin
      int unsigned order[$];
      bit paired = rng.chance(50);
      wait_cycles(int'(rng.range(50, 400)));

      // Close and drain every cycler
      foreach (cyclers[index]) begin
        rxb_chunk_t value = '0;
        value.conn  = CONN_ID_W'(cyclers[index]);
        value.list  = rng.chance(50) ? LIST_CTL : LIST_DATA;
        value.close = 1'b1;
        void'(push_directed(value));
      end
      foreach (cyclers[index]) wait_close_report(cyclers[index]);
      foreach (cyclers[index]) wait_drained(phase, cyclers[index]);
      foreach (cyclers[index]) wait_disable_allowed(cyclers[index]);

      // Disables and enables at the minimum spacing, either all disables first or in pairs
      order = cyclers;
      order.shuffle();
      while (cfgs.size() > 0) @(posedge clk);
      flood_burst = 1;
      flood_bursts++;
      rxcr_open_cycle = cycle + longint'(rng.range(1, FLOOD_RXCR_HOLD));
      foreach (order[index]) begin
        model.disable_conn(order[index]);
        send_cfg(order[index], 1'b0, 0, 0);
        if (paired) begin
          model.enable(order[index], longint'(cycler_guar), longint'(cycler_guar));
          need_bytes[2*order[index]]   = 1;
          need_bytes[2*order[index]+1] = 1;
          send_cfg(order[index], 1'b1, cycler_guar, cycler_guar);
          flood_enables++;
        end
        flood_gap();
      end
      if (!paired) begin
        foreach (order[index]) begin
          model.enable(order[index], longint'(cycler_guar), longint'(cycler_guar));
          need_bytes[2*order[index]]   = 1;
          need_bytes[2*order[index]+1] = 1;
          send_cfg(order[index], 1'b1, cycler_guar, cycler_guar);
          flood_enables++;
          flood_gap();
        end
      end
      while (cfgs.size() > 0) @(posedge clk);
      wait_cycles(40);
      flood_burst = 0;
      rxcr_open_cycle = -1;

      // Every new life gets its share while the streams go on
      start = cycle;
      foreach (cyclers[index]) begin
        while (model.granted[cyclers[index]] < longint'(cycler_guar) && cycle - start < 20000) begin
          @(posedge clk);
        end
        if (model.granted[cyclers[index]] < longint'(cycler_guar)) begin
          model.error($sformatf(
                      "%s: connection %0d granted %0d of its share %0d after its enable",
                      phase,
                      cyclers[index],
                      model.granted[cyclers[index]],
                      cycler_guar
                      ));
        end
      end
    end

    source_on = 0;
    while (chunk_valid) @(posedge clk);
    drain_mode = DRAIN_OFF;
    wait_idle();
    wait_cycles(20);
    source_seg_max = 24;
    check_ready_rule(phase);
    audit(phase);
    if (flood_stalls == 0)
      model.error("no chunk ever waited at the port during a burst of enables");
    if (emptied_reads == flood_emptied_start) model.error("no read ever emptied its list");
  endtask

  // RESULT
  // A phase that runs alone ends the test: FAIL with its error count, or PASS with its summary.
  task automatic finish_alone(string phase, string summary, string fail_detail, int seed);
    if (model.errors != 0) begin
      $display("FAIL %s %s: %0d errors%s, seed %0d", NAME, phase, model.errors,
               fail_detail == "" ? "" : {", ", fail_detail}, seed);
      $fatal(1, "failed");
    end
    $display("PASS %s %s: %s, seed %0d", NAME, phase, summary, seed);
    $finish;
  endtask

  initial begin
    int seed;
    int unsigned conns[$];
    string summary;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rng = new(64'(seed));
    model = new(CONNS, longint'(TOTAL));
    need_bytes = new[2 * CONNS];
    source_block = new[CONNS];
    drain_block = new[CONNS];
    accepted_cycle = new[2 * CONNS];
    accepted_len = new[2 * CONNS];
    queued_len = new[2 * CONNS];
    offer_seen_cycle = new[CONNS];
    trim_cycle = new[CONNS];
    model.mark_horizon = longint'(ARRIVED_LAG) + 8;
    cycle = 0;
    last_grant_cycle = 0;
    rst_n = 1'b0;
    chunk_valid = 1'b0;
    rd_valid = 1'b0;
    cfg_valid = 1'b0;
    need_valid = 1'b0;
    stat_valid = 1'b0;
    beat_ready = 1'b0;
    rxcr_ready = 1'b0;
    source_on = 0;
    drain_mode = DRAIN_OFF;
    beat_ready_pct = 100;
    rxcr_ready_pct = 100;
    do_reset(4);

    // The latency phase runs alone, as a test of its own.
    if ($test$plusargs("latency")) begin
      run_latency();
      latency_worst_load = latency_worst;
      do_reset(4);
      run_latency_bank();
      if (latency_worst_load > latency_worst) latency_worst = latency_worst_load;
      finish_alone("latency", $sformatf(
                   "%0d records, worst %0d cycles (limit %0d)",
                   latency_records,
                   latency_worst,
                   BUFFER_LATENCY
                   ), "", seed);
    end

    // The all-arrived case runs alone, as a test of its own.
    if ($test$plusargs("arrived")) begin
      run_arrived();
      finish_alone("all arrived", $sformatf(
                   "%0d rounds, %0d statuses with the flag checked", arrived_rounds, arrived_checks
                   ), $sformatf(
                   "%0d of %0d rounds and %0d of %0d statuses showed the flag ahead of the lists",
                   arrived_early_rounds,
                   arrived_rounds,
                   arrived_early,
                   arrived_checks
                   ), seed);
    end

    // The list reset flood runs alone, as a test of its own.
    if ($test$plusargs("reset_flood")) begin
      run_reset_flood();
      summary = $sformatf(
          "%0d enables in %0d bursts, chunks held in %0d of %0d cycles offered in bursts",
          flood_enables,
          flood_bursts,
          flood_stalls,
          flood_offered
      );
      summary = $sformatf("%s, configuration writes held %0d cycles", summary, flood_cfg_held);
      summary = $sformatf(
          "%s, %0d reads emptied their list, %0d chunks, %0d grants, %0d cycles",
          summary,
          emptied_reads - flood_emptied_start,
          chunks_in,
          grants_seen,
          cycle
      );
      finish_alone("reset flood", summary, "", seed);
    end

    // The kept grant case runs alone, as a test of its own.
    if ($test$plusargs("kept_grant")) begin
      run_kept_grant();
      summary = "";
      foreach (kept_bytes[index]) begin
        if (index == 0) summary = $sformatf("%0d", kept_bytes[index]);
        else summary = $sformatf("%s, %0d", summary, kept_bytes[index]);
      end
      finish_alone("kept grant", $sformatf(
                   "%0d cases, kept grants of %s bytes retired", kept_bytes.size(), summary), "",
                   seed);
    end

    if (FULL) run_throughput();

    conns.delete();
    conns.push_back(int'(rng.range(0, CONNS - 1)));
    run_random("one connection", conns, 256, 2048, PHASE_CYCLES / 2, 1'b0);

    conns.delete();
    for (int index = 0; index < 4; index++) conns.push_back(index * (CONNS / 4));
    run_random("four connections", conns, 128, 512, PHASE_CYCLES, 1'b0);

    run_small_guar();
    run_tail_credit();
    run_grant_reenable();
    run_owed_share();
    run_tail_conflict();
    run_fence_close();
    run_fence_flush("fence flush", 1'b0, 1'b0, 1'b0);
    run_fence_flush("fence flush after the close", 1'b1, 1'b0, 1'b0);
    run_fence_flush("fence flush before the marker", 1'b0, 1'b1, 1'b0);
    run_fence_flush("fence flush, enable again", 1'b0, 1'b0, 1'b1);
    for (int round = 0; round < 4; round++) begin
      run_fence_flush("fence flush, random", rng.chance(50), rng.chance(50), rng.chance(50));
    end

    conns.delete();
    for (int index = 0; index < 4; index++) conns.push_back((index * (CONNS / 4) + 1) % CONNS);
    run_random("reset in traffic", conns, 128, 256, PHASE_CYCLES, 1'b1);

    if (FULL) begin
      conns.delete();
      for (int index = 0; index < CONNS; index++) conns.push_back(index);
      run_random("all connections", conns, 128, 0, 2 * PHASE_CYCLES, 1'b0);
    end

    run_overtake();

    if (conflict_waits == 0) model.error("no tail rewrite ever waited behind a read of its cell");
    if (ctl_beat_ends == 0) model.error("no status ever ended control bytes at a beat end");
    if (free_empty_reads == 0) model.error("no control read without a status came back empty");
    if (free_trimmed == 0)
      model.error("no control read without a status was cut to the bytes offered");
    if (readbacks == 0) model.error("no tail cell was ever read back");
    if (overtakes_checked == 0) model.error("no control read was checked to pass data reads");
    if (flushes_both_lists == 0) model.error("no flush found bytes in both lists");
    if (flushes_mid_record == 0) model.error("no flush met a control record read in part");
    if (flushes_mid_cell == 0) model.error("no flush met a list read up to inside a cell");
    if (flushes_reenabled == 0) model.error("no flushed connection was enabled again");
    if (flush_store_waits == 0) model.error("no flush waited for a write of its connection");
    if (flush_cells == 0) model.error("no flush freed a cell");
    if (arrived_checks == 0) model.error("no status with the all-arrived flag was checked");
    if (model.errors != 0) begin
      $display("FAIL %s: %0d errors, %0d chunks, %0d beats, seed %0d", NAME, model.errors,
               chunks_in, beats_out, seed);
      $fatal(1, "failed");
    end
    summary = $sformatf(
        "%0d chunks, %0d beats, %0d bytes out, %0d grants, %0d read-backs, %0d tail conflicts",
        chunks_in,
        beats_out,
        bytes_out,
        grants_seen,
        readbacks,
        conflict_waits
    );
    summary = $sformatf(
        "%s, %0d control statuses (%0d at a beat end), %0d reads without status (%0d cut, %0d %s",
        summary,
        ctl_statuses_checked,
        ctl_beat_ends,
        free_reads,
        free_trimmed,
        free_empty_reads,
        $sformatf(
            "empty), %0d overtakes, %0d carried starts, %0d",
            overtakes_checked,
            carried_starts,
            enable_grants_checked
        )
    );
    summary = $sformatf(
        "%s enable grants within %0d cycles, %0d all-arrived statuses checked",
        summary,
        enable_grant_worst,
        arrived_checks
    );
    summary = $sformatf(
        "%s, %0d flushes (%0d both lists, %0d mid-record, %0d mid-cell, %0d enabled again), %0d %s",
        summary,
        flushes_done,
        flushes_both_lists,
        flushes_mid_record,
        flushes_mid_cell,
        flushes_reenabled,
        flush_cells,
        $sformatf(
            "cells freed by flushes, %0d cycles waiting for the store", flush_store_waits
        )
    );
    if (FULL) begin
      summary = $sformatf(
          "%s, throughput %0d chunks and %0d beats in %0d cycles",
          summary,
          throughput_chunks,
          throughput_beats,
          throughput_window
      );
    end
    $display("PASS %s: %s, %0d cycles, seed %0d", NAME, summary, cycle, seed);
    $finish;
  end

  // WATCHDOG
  always @(posedge clk) begin
    if (cycle >= WATCHDOG_CYCLES) begin
      $display("FAIL %s: watchdog at cycle %0d", NAME, cycle);
      $fatal(1, "watchdog");
    end
  end

endmodule
