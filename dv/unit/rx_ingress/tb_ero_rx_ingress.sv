// Unit testbench of the receive ingress against a layout model of each connection's stream.

// The testbench widens narrow fields into int and longint arithmetic on purpose.
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
module tb_ero_rx_ingress #(
    parameter int unsigned CONNS = 1024
);

  import ero_pkg::*;
  import ero_model_pkg::*;
  import tb_ero_rx_ingress_pkg::*;

  localparam int unsigned SLICE_CREDITS = 8;
  localparam longint WATCHDOG_CYCLES = 3_000_000;
  localparam longint STALL_CYCLES = 20_000;
  localparam int unsigned TRAFFIC_CONNS = (CONNS < 256) ? CONNS : 256;
  localparam int unsigned SMALL_SET = (CONNS < 4) ? CONNS : 4;

  // DUT
  logic                      clk;
  logic                      rst_n;
  logic                      rx_tvalid;
  logic                      rx_tready;
  logic     [    BEAT_W-1:0] rx_tdata;
  logic     [BEAT_BYTES-1:0] rx_tkeep;
  logic                      rx_tlast;
  rx_user_t                  rx_tuser;
  logic                      cfg_valid;
  cfg_wr_t                   cfg;
  logic                      fence_valid;
  logic     [ CONN_ID_W-1:0] fence_conn;
  logic                      slice_valid;
  slice_t                    slice;
  logic                      slice_credit;
  logic                      err_valid;
  err_t                      err;
  logic                      init_done;

  ero_rx_ingress #(
      .CONNS        (CONNS),
      .SLICE_CREDITS(SLICE_CREDITS)
  ) u_dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_rx_tvalid   (rx_tvalid),
      .o_rx_tready   (rx_tready),
      .i_rx_tdata    (rx_tdata),
      .i_rx_tkeep    (rx_tkeep),
      .i_rx_tlast    (rx_tlast),
      .i_rx_tuser    (rx_tuser),
      .i_cfg_valid   (cfg_valid),
      .i_cfg         (cfg),
      .i_fence_valid (fence_valid),
      .i_fence_conn  (fence_conn),
      .o_slice_valid (slice_valid),
      .o_slice       (slice),
      .i_slice_credit(slice_credit),
      .o_err_valid   (err_valid),
      .o_err         (err),
      .o_init_done   (init_done)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  // TESTBENCH STATE
  typedef enum int {
    CONN_IDLE,  // not enabled
    CONN_OPEN,
    CONN_SHUT,  // fenced or disabled, bytes still arrive
    CONN_WAIT   // closed, waiting for the close and the marker to come out
  } conn_state_e;

  typedef enum int {
    PICK_RANDOM,
    PICK_ROUND,
    PICK_ALTERNATE
  } pick_e;

  typedef enum int {
    CREDIT_AT_ONCE,
    CREDIT_RANDOM,
    CREDIT_STARVE,
    CREDIT_HOLD  // no credit returns, so slices stop once the credits are spent
  } credit_mode_e;

  ero_random rng;
  ing_checker chk;
  ing_source src[];
  conn_state_e state[];
  bit fenced[];
  bit mute[];  // the connection sends nothing while traffic runs
  int shut_left[];

  // Phase settings
  int unsigned set_conns;
  pick_e pick;
  int unsigned seg_min;
  int unsigned seg_max;
  int unsigned tiny_percent;
  int unsigned gap_percent;
  credit_mode_e credit_mode;
  int unsigned fence_permille;
  int unsigned disable_permille;
  int unsigned mode_write_permille;
  bit traffic_on;

  // Driver
  byte unsigned seg_bytes[$];
  int unsigned seg_conn;
  bit seg_close;
  bit seg_active;
  bit beat_out;
  int unsigned beat_len;
  int unsigned round_next;
  int unsigned alt_index;
  int unsigned held;
  int starve_left;
  cfg_wr_t cfg_queue[$];
  int unsigned fence_queue[$];

  // Monitor
  longint cycle;
  longint last_slice_cycle;
  longint accepted_beats;
  longint valid_cycles;
  longint stall_cycles;
  int unsigned errors_tb;

  function automatic void tb_error(string text);
    errors_tb++;
    if (errors_tb <= 20) $display("ERROR cycle %0d: %s", cycle, text);
  endfunction

  // MONITOR
  // Samples every handshake and output at the clock edge, before the design's registers move.
  always @(posedge clk) begin
    cycle++;
    if (cycle >= WATCHDOG_CYCLES) begin
      $display("FAIL tb_ero_rx_ingress conns=%0d: watchdog at cycle %0d", CONNS, cycle);
      $fatal(1, "watchdog");
    end
    if (rst_n) begin
      if (rx_tvalid) valid_cycles++;
      if (rx_tvalid && !rx_tready) stall_cycles++;
      if (rx_tvalid && rx_tready) begin
        byte unsigned data[$];
        int unsigned  n;
        data.delete();
        n = 0;
        for (int lane = 0; lane < BEAT_BYTES; lane++) if (rx_tkeep[lane]) n++;
        for (int lane = 0; lane < int'(n); lane++) data.push_back(rx_tdata[8*lane+:8]);
        chk.accept(rx_tuser.conn, data, rx_tlast, rx_tuser.close, cycle);
        accepted_beats++;
        beat_out = 1'b0;
      end
      if (cfg_valid) begin
        if (!cfg.mode.enable) chk.shut(cfg.conn, 1'b0, cycle);
        else if (state[cfg.conn] == CONN_IDLE || state[cfg.conn] == CONN_WAIT) begin
          chk.conn[cfg.conn].restart();
          state[cfg.conn]  = CONN_OPEN;
          fenced[cfg.conn] = 1'b0;
        end
      end
      if (fence_valid) chk.shut(fence_conn, 1'b1, cycle);
      if (slice_valid) begin
        held++;
        if (held > SLICE_CREDITS) tb_error("slice sent without a credit");
        chk.slice(slice, err_valid, err, cycle);
        last_slice_cycle = cycle;
      end else if (err_valid) begin
        tb_error("framing error without a slice");
      end
      if (err_valid && err.conn < CONNS && state[err.conn] == CONN_OPEN) begin
        fence_queue.push_back(err.conn);
        state[err.conn] = CONN_SHUT;
        fenced[err.conn] = 1'b1;
        shut_left[err.conn] = 32'(rng.range(0, 3));
      end
    end
  end

  // DRIVER
  function automatic bit eligible(int unsigned c);
    return (state[c] == CONN_OPEN || state[c] == CONN_SHUT) && !mute[c];
  endfunction

  function automatic int pick_conn();
    int unsigned tries;
    int unsigned c;
    // Between phases only fenced or disabled connections send, to close.
    if (!traffic_on) begin
      for (c = 0; c < set_conns; c++) begin
        if (state[c] == CONN_SHUT) begin
          shut_left[c] = 0;
          return c;
        end
      end
      return -1;
    end
    case (pick)
      PICK_ROUND: begin
        for (tries = 0; tries < set_conns; tries++) begin
          c = round_next;
          round_next = (round_next + 1) % set_conns;
          if (eligible(c)) return c;
        end
      end
      PICK_ALTERNATE: begin
        for (tries = 0; tries < 3; tries++) begin
          c = alt_index % set_conns;
          alt_index = (alt_index + 1) % ((set_conns < 3) ? set_conns : 3);
          if (eligible(c)) return c;
        end
      end
      default: begin
        for (tries = 0; tries < 8; tries++) begin
          c = 32'(rng.range(0, set_conns - 1));
          if (eligible(c)) return c;
        end
      end
    endcase
    for (c = 0; c < set_conns; c++) if (eligible(c)) return c;
    return -1;
  endfunction

  function automatic void start_segment();
    int picked;
    int unsigned length;
    picked = pick_conn();
    if (picked < 0) return;
    seg_conn = picked;
    seg_close = 1'b0;
    length = 32'(rng.range(seg_min, seg_max));
    if (tiny_percent != 0 && rng.chance(tiny_percent)) length = 32'(rng.range(1, 9));
    if (state[seg_conn] == CONN_SHUT) begin
      if (shut_left[seg_conn] <= 0) begin
        seg_close = 1'b1;
        state[seg_conn] = CONN_WAIT;
        if (rng.chance(40)) length = 0;
      end else begin
        shut_left[seg_conn]--;
      end
    end
    src[seg_conn].take(length, seg_bytes);
    seg_active = 1'b1;
  endfunction

  // Puts the next beat of the segment on the bus.
  function automatic void drive_beat();
    beat_len  = (seg_bytes.size() > BEAT_BYTES) ? BEAT_BYTES : seg_bytes.size();
    rx_tvalid = 1'b1;
    rx_tdata  = '0;
    for (int lane = 0; lane < BEAT_BYTES; lane++) begin
      rx_tkeep[lane] = lane < int'(beat_len);
      if (lane < int'(beat_len)) rx_tdata[8*lane+:8] = seg_bytes[lane];
    end
    for (int lane = BEAT_BYTES - 1; lane >= int'(beat_len); lane--) rx_tdata[8*lane+:8] = 8'hEE;
    rx_tlast = seg_bytes.size() <= BEAT_BYTES;
    rx_tuser.conn = CONN_ID_W'(seg_conn);
    rx_tuser.close = rx_tlast && seg_close;
    beat_out = 1'b1;
  endfunction

  function automatic void drive_cycle();
    // Bus
    if (rx_tvalid && !beat_out) begin
      for (int unsigned i = 0; i < beat_len; i++) void'(seg_bytes.pop_front());
      if (rx_tlast) seg_active = 1'b0;
    end
    if (!beat_out) begin
      rx_tvalid = 1'b0;
      if (!seg_active && !rng.chance(gap_percent)) start_segment();
      if (seg_active && (seg_bytes.size() == 0 || !rng.chance(gap_percent))) drive_beat();
    end

    // Modes and fences
    cfg_valid   = 1'b0;
    fence_valid = 1'b0;
    if (traffic_on) begin
      int unsigned c;
      c = 32'(rng.range(0, set_conns - 1));
      if (fence_permille != 0 && state[c] == CONN_OPEN && rng.range(0, 999) < fence_permille) begin
        fence_queue.push_back(c);
        state[c] = CONN_SHUT;
        fenced[c] = 1'b1;
        shut_left[c] = 32'(rng.range(0, 3));
      end else if (disable_permille != 0 && state[c] == CONN_OPEN && rng.range(
              0, 999
          ) < disable_permille) begin
        cfg_wr_t write;
        write = '0;
        write.conn = CONN_ID_W'(c);
        cfg_queue.push_back(write);
        state[c] = CONN_SHUT;
        shut_left[c] = 32'(rng.range(0, 3));
      end else if (mode_write_permille != 0 && state[c] == CONN_OPEN && rng.range(
              0, 999
          ) < mode_write_permille) begin
        cfg_wr_t write;
        write = '0;
        write.conn = CONN_ID_W'(c);
        write.mode.enable = 1'b1;
        write.mode.hdgst = rng.chance(50);
        write.mode.ddgst = rng.chance(50);
        cfg_queue.push_back(write);
      end
    end
    for (int unsigned c = 0; c < TRAFFIC_CONNS; c++) begin
      if (state[c] == CONN_WAIT && chk.conn[c].close_seen && chk.conn[c].markers_due == 0 &&
          chk.conn[c].q.size() == 0 && !(seg_active && seg_conn == c)) begin
        cfg_wr_t write;
        write = '0;
        write.conn = CONN_ID_W'(c);
        write.mode.enable = 1'b1;
        src[c].restart(src[c].profile, src[c].fault_permille);
        cfg_queue.push_back(write);
        state[c] = CONN_IDLE;
        break;
      end
    end
    if (fence_queue.size() != 0) begin
      fence_valid = 1'b1;
      fence_conn  = CONN_ID_W'(fence_queue.pop_front());
    end else if (cfg_queue.size() != 0) begin
      cfg_valid = 1'b1;
      cfg = cfg_queue.pop_front();
    end

    // Credits back from the parse stage
    slice_credit = 1'b0;
    if (held != 0) begin
      case (credit_mode)
        CREDIT_AT_ONCE: slice_credit = 1'b1;
        CREDIT_RANDOM:  slice_credit = rng.chance(60);
        CREDIT_HOLD:    slice_credit = 1'b0;
        default: begin
          if (starve_left > 0) starve_left--;
          else if (rng.chance(2)) starve_left = 32'(rng.range(20, 400));
          else slice_credit = rng.chance(70);
        end
      endcase
      if (slice_credit) held--;
    end
  endfunction

  // RESET
  task automatic reset_dut(int unsigned cycles);
    rst_n = 1'b0;
    rx_tvalid = 1'b0;
    rx_tkeep = '0;
    rx_tdata = '0;
    rx_tlast = 1'b0;
    rx_tuser = '0;
    cfg_valid = 1'b0;
    cfg = '0;
    fence_valid = 1'b0;
    fence_conn = '0;
    slice_credit = 1'b0;
    seg_active = 1'b0;
    beat_out = 1'b0;
    seg_bytes.delete();
    cfg_queue.delete();
    fence_queue.delete();
    held = 0;
    starve_left = 0;
    chk.reset_all();
    for (int unsigned c = 0; c < CONNS; c++) begin
      state[c]  = CONN_IDLE;
      fenced[c] = 1'b0;
      src[c].restart(src[c].profile, src[c].fault_permille);
    end
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;

    // In the first cycle after reset a fence and a mode write arrive. The fenced connection
    // reopens once its marker is out.
    fence_valid = 1'b1;
    fence_conn = CONN_ID_W'(TRAFFIC_CONNS - 1);
    cfg_valid = 1'b1;
    cfg = '0;
    cfg.mode.enable = 1'b1;
    @(negedge clk);
    fence_valid = 1'b0;
    cfg_valid = 1'b0;
    state[TRAFFIC_CONNS-1] = CONN_WAIT;
    chk.conn[TRAFFIC_CONNS-1].close_seen = 1;

    while (!init_done) @(negedge clk);
    for (int unsigned c = 0; c < TRAFFIC_CONNS - 1; c++) begin
      cfg_wr_t write;
      write = '0;
      write.conn = CONN_ID_W'(c);
      write.mode.enable = 1'b1;
      cfg_queue.push_back(write);
    end
    while (cfg_queue.size() != 0) begin
      cfg_valid = 1'b1;
      cfg = cfg_queue.pop_front();
      @(negedge clk);
    end
    cfg_valid = 1'b0;
  endtask

  // DIRECTED FENCES
  // The fence of a connection that sends nothing gives exactly one marker, and a fence that meets
  // beats still queued in ingress discards all of them. For the second, credits are held back
  // until no slice has left for longer than the slice pipeline, so every byte taken but not yet
  // in a slice is queued at the fence.
  int unsigned fences_idle;
  int unsigned fences_queued;
  longint bytes_queued_at_fence;

  function automatic void open_fence(int unsigned c);
    fence_queue.push_back(c);
    state[c] = CONN_SHUT;
    fenced[c] = 1'b1;
    shut_left[c] = 32'(rng.range(0, 3));
  endfunction

  task automatic run_fence_directed();
    int unsigned quiet;
    int unsigned idle;
    int due;
    longint start;

    // A connection without traffic
    idle = 32'(rng.range(0, set_conns - 1));
    mute[idle] = 1'b1;
    traffic_on = 1'b1;
    repeat (300) begin
      @(negedge clk);
      drive_cycle();
    end
    while (seg_active && seg_conn == idle) begin
      @(negedge clk);
      drive_cycle();
    end
    repeat (50) begin
      @(negedge clk);
      drive_cycle();
    end
    if (state[idle] == CONN_OPEN && chk.conn[idle].q.size() == 0) begin
      due = chk.conn[idle].markers_due;
      open_fence(idle);
      start = cycle;
      while (!(chk.conn[idle].marker_seen && chk.conn[idle].markers_due == due) &&
             cycle - start < 200) begin
        @(negedge clk);
        drive_cycle();
      end
      if (chk.conn[idle].markers_due != due || !chk.conn[idle].marker_seen) begin
        tb_error($sformatf("fence of idle connection %0d gave no marker in 200 cycles", idle));
      end else begin
        fences_idle++;
      end
    end
    mute[idle] = 1'b0;

    // Beats queued in ingress with no credit to leave
    credit_mode = CREDIT_HOLD;
    quiet = 0;
    start = cycle;
    while (quiet < 8 && cycle - start < 2000) begin
      @(negedge clk);
      drive_cycle();
      quiet = slice_valid ? 0 : quiet + 1;
    end
    for (int unsigned c = 0; c < set_conns; c++) begin
      if (state[c] == CONN_OPEN && chk.conn[c].q.size() != 0 && quiet >= 8) begin
        bytes_queued_at_fence += longint'(chk.conn[c].q.size());
        chk.conn[c].strict_shut = 1'b1;
        open_fence(c);
        fences_queued++;
        break;
      end
    end
    repeat (20) begin
      @(negedge clk);
      drive_cycle();
    end
    credit_mode = CREDIT_AT_ONCE;
    run(2000, -1);
  endtask

  // PHASES
  task automatic set_profile(ing_profile_e profile, int unsigned fault_permille);
    for (int unsigned c = 0; c < CONNS; c++) src[c].change(profile, fault_permille);
  endtask

  // Runs traffic for a number of cycles, then lets every taken byte come out.
  task automatic run(int unsigned cycles, int reset_at);
    longint drain_start;
    traffic_on = 1'b1;
    for (int unsigned i = 0; i < cycles; i++) begin
      @(negedge clk);
      if (int'(i) == reset_at) reset_dut(32'(rng.range(1, 4)));
      drive_cycle();
    end
    traffic_on  = 1'b0;
    drain_start = cycle;
    while (seg_active || beat_out || !chk.idle() || held != 0 || cfg_queue.size() != 0 ||
           fence_queue.size() != 0) begin
      @(negedge clk);
      drive_cycle();
      if (cycle - last_slice_cycle > STALL_CYCLES && cycle - drain_start > STALL_CYCLES) begin
        $display("FAIL tb_ero_rx_ingress conns=%0d: no slice for %0d cycles", CONNS, STALL_CYCLES);
        $fatal(1, "stall");
      end
    end
    // Fenced and disabled connections close and reopen before the next phase.
    while (!all_open() || seg_active || beat_out || !chk.idle() || cfg_queue.size() != 0) begin
      @(negedge clk);
      drive_cycle();
      if (cycle - drain_start > 4 * STALL_CYCLES) begin
        $display("FAIL tb_ero_rx_ingress conns=%0d: connections did not reopen", CONNS);
        $fatal(1, "stall");
      end
    end
  endtask

  function automatic bit current_profile();
    for (int unsigned c = 0; c < set_conns; c++) if (src[c].foreign != 0) return 0;
    return 1;
  endfunction

  function automatic bit all_open();
    for (int unsigned c = 0; c < TRAFFIC_CONNS; c++) if (state[c] != CONN_OPEN) return 0;
    return 1;
  endfunction

  task automatic configure(int unsigned conns_in, pick_e pick_in, int unsigned seg_min_in,
                           int unsigned seg_max_in, int unsigned tiny_in, int unsigned gap_in,
                           credit_mode_e credit_in);
    set_conns = conns_in;
    pick = pick_in;
    seg_min = seg_min_in;
    seg_max = seg_max_in;
    tiny_percent = tiny_in;
    gap_percent = gap_in;
    credit_mode = credit_in;
    fence_permille = 0;
    disable_permille = 0;
    mode_write_permille = 0;
    round_next = 0;
    alt_index = 0;
  endtask

  // Accepted beats per cycle with the bus always valid and credits returned at once
  task automatic measure(int unsigned cycles, output real beats_per_cycle,
                         output real pdus_per_cycle, output longint stalls);
    longint beats0;
    longint valid0;
    longint stalls0;
    longint pdus0;
    longint discard0;
    longint kept0;
    longint start;
    traffic_on = 1'b1;
    repeat (2000) begin
      @(negedge clk);
      drive_cycle();
    end
    while (!current_profile()) begin
      @(negedge clk);
      drive_cycle();
    end
    beats0 = accepted_beats;
    valid0 = valid_cycles;
    stalls0 = stall_cycles;
    pdus0 = chk.pdus_ended;
    discard0 = chk.discard_bytes;
    kept0 = chk.kept_bytes;
    start = cycle;
    repeat (cycles) begin
      @(negedge clk);
      drive_cycle();
    end
    $display("  measured %0d cycles: %0d beats, %0d PDU ends, %0d discarded bytes, %0d kept bytes",
             cycle - start, accepted_beats - beats0, chk.pdus_ended - pdus0,
             chk.discard_bytes - discard0, chk.kept_bytes - kept0);
    beats_per_cycle = real'(accepted_beats - beats0) / real'(cycle - start);
    pdus_per_cycle = real'(chk.pdus_ended - pdus0) / real'(cycle - start);
    stalls = stall_cycles - stalls0;
    if (valid_cycles - valid0 != cycle - start) tb_error("measure: the bus was not always valid");
    run(0, -1);
  endtask

  // MAIN
  real data_rate;
  real data_pdus;
  longint data_stalls;
  real capsule_rate;
  real capsule_pdus;
  longint capsule_stalls;
  real large_rate;
  real large_pdus;
  longint large_stalls;
  real unused_rate;

  initial begin
    longint seed;
    seed = 1;
    void'($value$plusargs("seed=%d", seed));
    rng = new(64'(seed));
    chk = new(CONNS);
    src = new[CONNS];
    state = new[CONNS];
    fenced = new[CONNS];
    mute = new[CONNS];
    shut_left = new[CONNS];
    for (int unsigned c = 0; c < CONNS; c++) src[c] = new(rng.split());
    cycle = 0;
    last_slice_cycle = 0;
    traffic_on = 1'b0;
    configure(1, PICK_RANDOM, 1, 2000, 0, 0, CREDIT_AT_ONCE);
    reset_dut(4);

    // One connection, back-to-back segments of every size
    $display("phase: one connection, mixed PDUs, random segments");
    configure(1, PICK_RANDOM, 1, 3000, 20, 10, CREDIT_RANDOM);
    set_profile(PROFILE_MIX, 0);
    run(6000, -1);

    // Header and digest split over three or more segments
    $display("phase: split headers");
    configure(SMALL_SET > 1 ? 2 : 1, PICK_RANDOM, 1, 40, 30, 5, CREDIT_RANDOM);
    set_profile(PROFILE_SPLIT, 0);
    run(6000, -1);

    // One-beat segments alternating between connections
    $display("phase: A-B-A one-beat segments");
    configure(SMALL_SET > 1 ? 2 : 1, PICK_ALTERNATE, 1, 64, 20, 0, CREDIT_AT_ONCE);
    set_profile(PROFILE_MIX, 0);
    run(5000, -1);
    configure(SMALL_SET > 2 ? 3 : 1, PICK_ALTERNATE, 1, 64, 20, 0, CREDIT_RANDOM);
    set_profile(PROFILE_SMALL, 0);
    run(5000, -1);

    // Many PDU ends per beat
    $display("phase: small PDUs");
    configure(SMALL_SET, PICK_RANDOM, 1, 1500, 10, 0, CREDIT_AT_ONCE);
    set_profile(PROFILE_SMALL, 0);
    run(6000, -1);

    // Faults, fences, disables and mode writes under credit starvation
    $display("phase: faults, fences and starvation");
    configure(SMALL_SET, PICK_RANDOM, 1, 1500, 15, 10, CREDIT_STARVE);
    set_profile(PROFILE_MIX, 20);
    fence_permille = 2;
    disable_permille = 1;
    mode_write_permille = 5;
    run(20000, -1);

    // Fences at a high rate over long segments, so some meet a segment as it starts
    $display("phase: fence storm");
    configure(SMALL_SET, PICK_RANDOM, 300, 1500, 0, 0, CREDIT_AT_ONCE);
    set_profile(PROFILE_MIX, 0);
    fence_permille   = 40;
    disable_permille = 10;
    run(15000, -1);

    // Directed fences: a connection without traffic, and beats queued at the fence
    $display("phase: directed fences");
    for (int round = 0; round < 6; round++) begin
      configure(SMALL_SET, PICK_RANDOM, 64, 1500, 0, 0, CREDIT_AT_ONCE);
      set_profile(PROFILE_MIX, 0);
      run_fence_directed();
    end

    // Framing faults of every kind, PLEN of zero and below eight among them
    $display("phase: framing faults");
    configure(SMALL_SET, PICK_RANDOM, 1, 700, 15, 0, CREDIT_RANDOM);
    set_profile(PROFILE_SMALL, 150);
    run(8000, -1);

    // Reset in mid-traffic
    $display("phase: reset in mid-traffic");
    configure(SMALL_SET, PICK_RANDOM, 1, 1500, 10, 5, CREDIT_RANDOM);
    set_profile(PROFILE_MIX, 10);
    fence_permille = 2;
    run(8000, 32'(rng.range(1000, 6000)));

    // Many connections, random interleaving
    $display("phase: %0d connections", TRAFFIC_CONNS);
    configure(TRAFFIC_CONNS, PICK_RANDOM, 1, 2000, 10, 5, CREDIT_RANDOM);
    set_profile(PROFILE_MIX, 5);
    fence_permille = 1;
    mode_write_permille = 2;
    run(20000, -1);

    // Throughput: 4 KiB data PDUs over interleaved 1,448-byte segments
    $display("phase: data throughput");
    configure(TRAFFIC_CONNS, PICK_ROUND, 1448, 1448, 0, 0, CREDIT_AT_ONCE);
    set_profile(PROFILE_DATA4K, 0);
    measure(20000, data_rate, data_pdus, data_stalls);

    // Throughput: back-to-back CapsuleResp with header digests
    $display("phase: capsule throughput");
    configure(SMALL_SET, PICK_ROUND, 1448, 1448, 0, 0, CREDIT_AT_ONCE);
    set_profile(PROFILE_RESP28, 0);
    measure(20000, capsule_rate, capsule_pdus, capsule_stalls);

    // Throughput: 128 KiB data PDUs
    $display("phase: 128 KiB data throughput");
    configure(SMALL_SET, PICK_ROUND, 1448, 1448, 0, 0, CREDIT_AT_ONCE);
    set_profile(PROFILE_DATA128K, 0);
    measure(20000, large_rate, large_pdus, large_stalls);
    unused_rate = data_pdus + capsule_rate + large_pdus;

    // RESULT
    for (int unsigned c = 0; c < CONNS; c++)
    if (chk.conn[c].q.size() != 0) tb_error($sformatf("connection %0d has bytes left", c));
    if (chk.ends_hist[3] == 0) tb_error("no slice with three PDU ends");
    if (chk.multi_slice_beats == 0) tb_error("no beat cut into several slices");
    if (chk.framing_faults == 0) tb_error("no framing fault");
    if (chk.markers == 0) tb_error("no fence marker");
    if (fences_idle == 0) tb_error("no fence of a connection without traffic");
    if (fences_queued == 0) tb_error("no fence met beats queued in ingress");
    if (chk.checks_held == 0) tb_error("no held check");
    if (chk.continued_regions == 0) tb_error("no continued region");
    if (data_rate < 1.0) tb_error($sformatf("4 KiB data took %0.4f beats a cycle", data_rate));
    if (large_rate < 1.0) tb_error($sformatf("128 KiB data took %0.4f beats a cycle", large_rate));
    if (capsule_pdus < 1.0)
      tb_error($sformatf("capsule traffic passed %0.3f PDUs a cycle", capsule_pdus));
    if (chk.errors + errors_tb == 0) begin
      $display(
          "PASS tb_ero_rx_ingress conns=%0d: 4 KiB data %0.4f beats/cycle (%0d stalls), 128 KiB data %0.4f beats/cycle (%0d stalls), capsules %0.3f PDUs/cycle, slices %0d, PDUs %0d, headers %0d, checks %0d+%0d held, framing %0d, markers %0d, cut beats %0d, ends/slice %0d/%0d/%0d/%0d, fences %0d idle and %0d on %0d queued bytes",
          CONNS, data_rate, data_stalls, large_rate, large_stalls, capsule_pdus, chk.slices,
          chk.pdus_ended, chk.headers, chk.checks_region, chk.checks_held, chk.framing_faults,
          chk.markers, chk.multi_slice_beats, chk.ends_hist[0], chk.ends_hist[1], chk.ends_hist[2],
          chk.ends_hist[3], fences_idle, fences_queued, bytes_queued_at_fence);
    end else begin
      $display("FAIL tb_ero_rx_ingress conns=%0d: %0d errors", CONNS, chk.errors + errors_tb);
      $fatal(1, "failed");
    end
    $finish;
  end

endmodule
