// Unit testbench of the transmit scheduler.
module tb_ero_tx_sched;
  import ero_pkg::*;
  import tb_ero_tx_sched_pkg::*;

  parameter int CONNS = 1024;
  parameter int JOBS = 64;

  localparam int FAIR_CONNS = CONNS < 32 ? CONNS : 32;
  localparam int RANDOM_CONNS = CONNS < 48 ? CONNS : 48;
  localparam int FENCE_CONNS = CONNS < 12 ? CONNS : 12;
  localparam int FENCE_CYCLES = 40_000;
  localparam int FAIR_CYCLES = 100_000;
  localparam int WARM_CYCLES = 5_000;
  localparam int RANDOM_CYCLES = 60_000;
  localparam longint WATCHDOG_CYCLES = 400_000;
  localparam real FAIR_LIMIT = 0.02;
  localparam real RATE_LIMIT = 0.49;  // jobs a cycle, one decision every two cycles less start-up

  // CLOCK, RESET AND DUT
  logic clk;
  logic rst_n;
  longint cycle;

  logic cfg_valid;
  cfg_wr_t cfg;
  glb_cfg_t glb;
  logic txcr_valid;
  logic txcr_ready;
  credit_t txcr;
  logic work_valid;
  logic [CONN_ID_W-1:0] work_conn;
  logic idle_valid;
  logic [CONN_ID_W-1:0] idle_conn;
  logic block_valid;
  logic [CONN_ID_W-1:0] block_conn;
  logic block;
  logic job_valid;
  logic job_ready;
  logic [CONN_ID_W-1:0] job_conn;
  logic [15:0] job_bytes;
  logic done_valid;
  logic [CONN_ID_W-1:0] done_conn;
  logic [15:0] done_max;
  logic [15:0] done_used;
  fence_cmd_t fence;
  logic fence_ack;
  logic init_done;

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  ero_tx_sched #(
      .CONNS(CONNS),
      .JOBS (JOBS)
  ) dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_cfg_valid  (cfg_valid),
      .i_cfg        (cfg),
      .i_glb        (glb),
      .i_txcr_valid (txcr_valid),
      .o_txcr_ready (txcr_ready),
      .i_txcr       (txcr),
      .i_work_valid (work_valid),
      .i_work_conn  (work_conn),
      .i_idle_valid (idle_valid),
      .i_idle_conn  (idle_conn),
      .i_block_valid(block_valid),
      .i_block_conn (block_conn),
      .i_block      (block),
      .o_job_valid  (job_valid),
      .i_job_ready  (job_ready),
      .o_job_conn   (job_conn),
      .o_job_bytes  (job_bytes),
      .i_done_valid (done_valid),
      .i_done_conn  (done_conn),
      .i_done_max   (done_max),
      .i_done_used  (done_used),
      .i_fence      (fence),
      .o_fence_ack  (fence_ack),
      .o_init_done  (init_done)
  );

  // ENVIRONMENT
  sched_env env;
  bit running;  // the environment drives the ports
  int unsigned resets;
  int unsigned first_cycle_events;

  initial begin
    env = new(CONNS);
    running = 1'b0;
  end

  always @(posedge clk) begin
    bit cfg_v;
    cfg_wr_t cfg_d;
    bit work_v;
    int unsigned work_c;
    bit idle_v;
    int unsigned idle_c;
    bit block_v;
    int unsigned block_c;
    bit block_d;
    bit done_v;
    int unsigned done_c;
    int unsigned done_m;
    int unsigned done_u;
    fence_cmd_t fence_d;
    logic [159:0] junk;
    junk = {$urandom(), $urandom(), $urandom(), $urandom(), $urandom()};
    cycle <= cycle + 1;
    if (cycle >= WATCHDOG_CYCLES) begin
      $display("FAIL tb_ero_tx_sched: watchdog at cycle %0d", cycle);
      $fatal(1, "watchdog");
    end
    if (running && rst_n && init_done) begin
      env.step(job_valid, int'(job_conn), int'(job_bytes), txcr_ready, cfg_v, cfg_d, work_v, work_c,
               idle_v, idle_c, block_v, block_c, block_d, done_v, done_c, done_m, done_u,
               fence_ack === 1'b1, fence_d);
      fence       <= fence_d;
      cfg_valid   <= cfg_v;
      cfg         <= cfg_d;
      work_valid  <= work_v;
      work_conn   <= CONN_ID_W'(work_c);
      idle_valid  <= idle_v;
      idle_conn   <= CONN_ID_W'(idle_c);
      block_valid <= block_v;
      block_conn  <= CONN_ID_W'(block_c);
      block       <= block_d;
      done_valid  <= done_v;
      done_conn   <= CONN_ID_W'(done_c);
      done_max    <= 16'(done_m);
      done_used   <= 16'(done_u);
      job_ready   <= env.job_ready;
      txcr_valid  <= env.txcr_valid;
      txcr        <= env.txcr;
      glb.quantum <= 16'(env.quantum);
    end else begin
      // Idle ports carry junk, which the scheduler must ignore.
      cfg_valid   <= 1'b0;
      cfg         <= cfg_wr_t'(junk[$bits(cfg_wr_t)-1:0]);
      work_valid  <= 1'b0;
      work_conn   <= CONN_ID_W'($urandom());
      idle_valid  <= 1'b0;
      block_valid <= 1'b0;
      done_valid  <= 1'b0;
      job_ready   <= 1'($urandom());
      txcr_valid  <= 1'b0;
      txcr        <= credit_t'(junk[$bits(credit_t)-1:0]);
      fence_d = fence_cmd_t'(junk[$bits(fence_cmd_t)-1:0]);
      fence_d.valid = 1'b0;
      fence <= fence_d;
    end
    if (rst_n && !init_done && txcr_ready !== 1'b0) env.fail("credit ready during the sweep");
    if (rst_n && job_valid !== 1'b0 && !init_done) env.fail("job during the sweep");
    if (rst_n && init_done && !running && fence_ack === 1'b1)
      env.fail("fence acknowledge when idle");
    if (rst_n && init_done && $isunknown({job_valid, txcr_ready, fence_ack})) begin
      env.fail("unknown output after reset");
    end
  end

  // PHASES
  task automatic do_reset(int unsigned length);
    running = 1'b0;
    rst_n <= 1'b0;
    repeat (length) @(posedge clk);
    rst_n <= 1'b1;
    env.reset();
    @(posedge clk);
    while (init_done !== 1'b1) @(posedge clk);
  endtask

  task automatic wait_cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  // Decision rate: short segments on many connections, the builder always ready.
  real rate;

  task automatic phase_rate();
    longint jobs_before;
    do_reset(4);
    env.ready_percent = 100;
    env.done_latency_max = 8;
    env.reopen_min = 10;
    env.reopen_max = 40;
    env.link_limited = 1'b0;
    env.work_percent = 0;
    env.repeat_percent = 0;
    env.quantum = 512;
    for (int index = 0; index < FAIR_CONNS; index++) begin
      env.enable(index, 1, 128, 1_000_000, ENDLESS);
    end
    running = 1'b1;
    wait_cycles(1000);
    jobs_before = env.total_jobs;
    wait_cycles(2000);
    rate = real'(env.total_jobs - jobs_before) / 2000.0;
    if (rate < RATE_LIMIT) env.fail($sformatf("%0.3f jobs a cycle with 128-byte segments", rate));
  endtask

  // Fairness: backlogged connections at weights 1, 2 and 4 on a link of 64 bytes a cycle.
  real fair_error;
  longint fair_bytes;

  task automatic phase_fair();
    int unsigned weights[3] = '{1, 2, 4};
    int unsigned weight_sum;
    do_reset(3);
    env.ready_percent = 100;
    env.done_latency_max = 40;
    env.reopen_min = 20;
    env.reopen_max = 200;
    env.link_limited = 1'b1;
    env.work_percent = 0;
    env.repeat_percent = 5;
    env.quantum = 512;
    weight_sum = 0;
    for (int index = 0; index < FAIR_CONNS; index++) begin
      int unsigned weight;
      weight = weights[index%3];
      weight_sum += weight;
      env.enable(index, weight, 1448, 65536, ENDLESS);
      // Caps well above each connection's share of the builder's table, so every connection
      // stays backlogged
      env.conn[index].block_cap = FAIR_CONNS >= 32 ? 16 : TABLE_JOBS;
    end
    running = 1'b1;
    wait_cycles(WARM_CYCLES);
    foreach (env.conn[index]) env.conn[index].sent_bytes = 0;
    env.measure_bytes = 0;
    env.measuring = 1'b1;
    wait_cycles(FAIR_CYCLES);
    env.measuring = 1'b0;
    fair_error = 0.0;
    fair_bytes = env.measure_bytes;
    for (int index = 0; index < FAIR_CONNS; index++) begin
      real error;
      error = share_model::error(env.conn[index].sent_bytes, env.conn[index].weight, weight_sum,
                                 env.measure_bytes);
      if (error > fair_error) fair_error = error;
    end
    if (fair_error > FAIR_LIMIT) begin
      for (int index = 0; index < FAIR_CONNS; index++) begin
        $display("connection %0d weight %0d bytes %0d expected %0.0f", index,
                 env.conn[index].weight, env.conn[index].sent_bytes, share_model::expected(
                 env.conn[index].weight, weight_sum, env.measure_bytes));
      end
      env.fail($sformatf("fairness error %0.3f%%", 100.0 * fair_error));
    end
    if (real'(fair_bytes) < 0.9 * 64.0 * real'(FAIR_CYCLES)) begin
      env.fail($sformatf("only %0d bytes in %0d cycles", fair_bytes, FAIR_CYCLES));
    end
  endtask

  // Fencing: a connection marked while backlogged among others takes no job after its mark, the
  // others share the link by their weights, credit of a fenced or disabled connection is dropped,
  // each window drop is acknowledged once, and an enable after the fence starts with no window.
  real fence_error;
  longint fence_bytes;

  task automatic wait_drop_ack(int unsigned index);
    int unsigned acks_before;
    acks_before = env.acks;
    while (env.drop_open) @(posedge clk);
    if (env.acks == acks_before) env.fail($sformatf("window drop of %0d not acknowledged", index));
  endtask

  task automatic wait_quiet(int unsigned index);
    for (int count = 0; count < 5000; count++) begin
      if (env.conn[index].in_flight == 0 && env.conn[index].credit_pending == 0 &&
          env.cfgs.size() == 0 && env.fences.size() == 0) begin
        break;
      end
      @(posedge clk);
    end
    wait_cycles(20);
  endtask

  task automatic phase_fence();
    int unsigned weights[3] = '{1, 2, 4};
    int unsigned weight_sum;
    int unsigned first;  // marked and dropped at once, while backlogged
    int unsigned second;  // dropped after its jobs are done
    longint jobs_before;
    longint taken_first;
    longint taken_second;
    do_reset(3);
    env.ready_percent = 100;
    env.done_latency_max = 40;
    env.reopen_min = 20;
    env.reopen_max = 200;
    env.link_limited = 1'b1;
    env.work_percent = 0;
    env.repeat_percent = 5;
    env.quantum = 512;
    for (int index = 0; index < FENCE_CONNS; index++) begin
      env.enable(index, weights[index%3], 1448, 65536, ENDLESS);
      env.conn[index].block_cap = FENCE_CONNS >= 12 ? 16 : TABLE_JOBS;
    end
    first   = FENCE_CONNS - 1;
    second  = 0;
    running = 1'b1;
    wait_cycles(WARM_CYCLES);

    // Mark and drop at once, with jobs of the connection still out
    if (env.conn[first].in_flight == 0) env.fail("fenced connection not backlogged at its mark");
    env.fence(first, FS_MARK);
    env.fence(first, FS_TXDROP);
    wait_cycles(2);
    wait_drop_ack(first);
    env.grant(first, 50_000, env.cycle);
    wait_cycles(WARM_CYCLES);

    // The others share the link by their weights.
    weight_sum = 0;
    for (int index = 0; index < FENCE_CONNS; index++) begin
      if (index != first) weight_sum += env.conn[index].weight;
      env.conn[index].sent_bytes = 0;
    end
    env.measure_bytes = 0;
    env.measuring = 1'b1;
    wait_cycles(FENCE_CYCLES);
    env.measuring = 1'b0;
    fence_error   = 0.0;
    fence_bytes   = env.measure_bytes;
    for (int index = 0; index < FENCE_CONNS; index++) begin
      real error;
      if (index == first) continue;
      error = share_model::error(env.conn[index].sent_bytes, env.conn[index].weight, weight_sum,
                                 env.measure_bytes);
      if (error > fence_error) fence_error = error;
    end
    if (FENCE_CONNS > 2 && fence_error > FAIR_LIMIT) begin
      env.fail($sformatf("fairness error %0.3f%% after a mark", 100.0 * fence_error));
    end
    if (env.conn[first].sent_bytes != 0) env.fail("bytes of the fenced connection sent");
    if (real'(fence_bytes) < 0.9 * 64.0 * real'(FENCE_CYCLES)) begin
      env.fail($sformatf("only %0d bytes in %0d cycles after a mark", fence_bytes, FENCE_CYCLES));
    end

    // Mark, credit while fenced, drop once the jobs are done, credit after the drop
    env.fence(second, FS_MARK);
    wait_cycles(4);
    env.grant(second, 30_000, env.cycle);
    wait_quiet(second);
    env.fence(second, FS_TXDROP);
    wait_cycles(2);
    wait_drop_ack(second);
    env.grant(second, 20_000, env.cycle);
    wait_quiet(second);

    // Disable both, credit while disabled, and enable again with no window
    env.disable_conn(first);
    env.disable_conn(second);
    wait_quiet(first);
    env.grant(first, 40_000, env.cycle);
    env.grant(second, 40_000, env.cycle);
    wait_quiet(first);
    wait_quiet(second);
    env.enable(first, 4, 1448, 0, ENDLESS);
    env.enable(second, 1, 536, 0, ENDLESS);
    taken_first  = env.conn[first].taken_bytes;
    taken_second = env.conn[second].taken_bytes;
    jobs_before  = env.conn[first].jobs + env.conn[second].jobs;
    wait_cycles(3000);
    if (env.conn[first].jobs + env.conn[second].jobs != jobs_before) begin
      env.fail("job after an enable with no window");
    end

    // New credit is used exactly, with the peer's returns held back.
    env.conn[first].paused_until  = env.cycle + 1_000_000;
    env.conn[second].paused_until = env.cycle + 1_000_000;
    env.grant(first, 5000, env.cycle);
    env.grant(second, 3000, env.cycle);
    wait_cycles(4000);
    if (env.conn[first].taken_bytes - taken_first != 5000 ||
        env.conn[second].taken_bytes - taken_second != 3000) begin
      env.fail($sformatf(
               "after the fence %0d and %0d bytes taken for 5000 and 3000 of credit",
               env.conn[first].taken_bytes - taken_first,
               env.conn[second].taken_bytes - taken_second
               ));
    end
    env.conn[first].paused_until  = env.cycle;
    env.conn[second].paused_until = env.cycle;
    if (env.marks != 2 || env.drops != 2 || env.acks != 2) begin
      env.fail($sformatf("%0d marks, %0d drops, %0d acknowledges", env.marks, env.drops, env.acks));
    end
  endtask

  bit drop_planned;
  int unsigned drop_index;
  longint drop_due;

  // Random traffic with zero windows, blocking, idle and work, mode changes, disables and
  // resets in mid-traffic.
  int unsigned random_quantum;
  int unsigned mss_choices[6] = '{128, 536, 1024, 1448, 4096, 9000};

  function automatic int unsigned random_mss();
    return ($urandom_range(5) == 0) ? $urandom_range(9000, 64) : mss_choices[$urandom_range(5)];
  endfunction

  task automatic random_setup();
    int unsigned quanta[5] = '{64, 256, 512, 1024, 2048};
    env.ready_percent = 70;
    env.done_latency_max = 60;
    env.reopen_min = 10;
    env.reopen_max = 300;
    env.link_limited = 1'b1;
    env.work_percent = 20;
    env.repeat_percent = 10;
    random_quantum = quanta[$urandom_range(4)];
    env.quantum = random_quantum;
    for (int count = 0; count < RANDOM_CONNS; count++) begin
      int unsigned index;
      longint credit;
      longint backlog;
      index = (CONNS == RANDOM_CONNS) ? count : $urandom_range(CONNS - 1);
      if (env.conn[index].active) continue;
      credit  = ($urandom_range(3) == 0) ? 0 : longint'($urandom_range(40000, 1));
      backlog = ($urandom_range(2) == 0) ? ENDLESS : longint'($urandom_range(30000));
      env.enable(index, $urandom_range(15, 1), random_mss(), credit, backlog);
      env.conn[index].block_cap = $urandom_range(8, 1);
    end
  endtask

  task automatic phase_random();
    int reset_at[2];
    do_reset(2);
    drop_planned = 1'b0;
    random_setup();
    running = 1'b1;
    // The first cycle after the sweep already carries events.
    first_cycle_events++;
    reset_at[0] = $urandom_range(RANDOM_CYCLES / 3, 2000);
    reset_at[1] = $urandom_range(2 * RANDOM_CYCLES / 3, RANDOM_CYCLES / 2);
    for (int step = 0; step < RANDOM_CYCLES; step++) begin
      @(posedge clk);
      if (step == reset_at[0] || step == reset_at[1]) begin
        do_reset($urandom_range(4, 1));
        drop_planned = 1'b0;
        resets++;
        random_setup();
        running = 1'b1;
        first_cycle_events++;
      end
      random_events();
    end
  endtask

  task automatic random_events();
    int unsigned index;
    if (drop_planned && env.cycle >= drop_due && !env.drop_open && env.fences.size() == 0) begin
      if (env.conn[drop_index].fenced) env.fence(drop_index, FS_TXDROP);
      drop_planned = 1'b0;
    end
    if (env.active.size() == 0) return;
    index = env.active[$urandom_range(env.active.size()-1)];
    case ($urandom_range(
        999
    ))
      0, 1, 2: begin
        if (env.conn[index].enabled && env.cfgs.size() == 0) begin
          env.change(index, $urandom_range(15, 1), random_mss());
        end
      end
      3, 4: begin
        if (env.can_disable(index)) env.disable_conn(index);
      end
      5, 6, 7, 8: begin
        if (env.can_enable(index)) begin
          env.enable(index, $urandom_range(15, 1), random_mss(), longint'($urandom_range(20000, 1)),
                     longint'($urandom_range(30000, 100)));
        end
      end
      9, 10: begin
        // Zero window for a while
        env.conn[index].paused_until = env.cycle + longint'($urandom_range(3000, 200));
      end
      11: begin
        env.conn[index].block_cap = $urandom_range(8, 1);
      end
      12: begin
        // A fence, its window drop some cycles later
        if (env.conn[index].enabled && !env.conn[index].fenced && !drop_planned &&
            env.cfgs.size() == 0) begin
          env.fence(index, FS_MARK);
          drop_planned = 1'b1;
          drop_index = index;
          drop_due = env.cycle + longint'($urandom_range(400, 1));
        end
      end
      default: ;
    endcase
  endtask

  // RUN
  initial begin
    cycle = 0;
    resets = 0;
    first_cycle_events = 0;
    rst_n = 1'b0;
    glb = '0;
    glb.quantum = 16'd512;
    phase_rate();
    phase_fair();
    phase_fence();
    phase_random();
    running = 1'b0;
    wait_cycles(10);
    if (env.errors == 0 && env.total_jobs > 0 && env.marks > 2) begin
      $display("PASS tb_ero_tx_sched: %s, %s, %s, %s",
               $sformatf("conns %0d, fairness error %0.3f%% over %0d cycles (%0d bytes)", CONNS,
                         100.0 * fair_error, FAIR_CYCLES, fair_bytes),
               $sformatf("%0.3f jobs a cycle at 128 bytes, %0d jobs, %0d bytes", rate,
                         env.total_jobs, env.total_bytes),
               $sformatf("longest wait %0d jobs of others (bound %0d), %0d late jobs, %0d resets",
                         longest_wait(), env.wait_bound_max, env.lag_jobs, resets),
               $sformatf(
                   "%0d marks, %0d drops, %0d acknowledges (longest %0d cycles), %0d %s %0.3f%%",
                   env.marks, env.drops, env.acks, env.drop_wait_max, env.fence_lag_jobs,
                   "jobs within the mark's lag, fairness error after a mark", 100.0 * fence_error));
    end else begin
      $display("FAIL tb_ero_tx_sched: %s",
               $sformatf(
                   "conns %0d, %0d errors, fairness error %0.3f%%, %0.3f jobs a cycle, %0d jobs",
                   CONNS, env.errors, 100.0 * fair_error, rate, env.total_jobs));
      $fatal(1, "tb_ero_tx_sched failed");
    end
    $finish;
  end

  function automatic longint longest_wait();
    longint result;
    result = 0;
    foreach (env.conn[index]) begin
      if (env.conn[index].wait_max > result) result = env.conn[index].wait_max;
    end
    return result;
  endfunction

endmodule
