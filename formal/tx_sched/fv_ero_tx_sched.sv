// Proof harness of the transmit scheduler at four connections.
module fv_ero_tx_sched
  import ero_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic    i_cfg_valid,
    input cfg_wr_t i_cfg,

    input logic    i_txcr_valid,
    input credit_t i_txcr,

    input logic                 i_work_valid,
    input logic [CONN_ID_W-1:0] i_work_conn,
    input logic                 i_idle_valid,
    input logic [CONN_ID_W-1:0] i_idle_conn,
    input logic                 i_block_valid,
    input logic [CONN_ID_W-1:0] i_block_conn,
    input logic                 i_block,

    input logic i_job_ready,

    input logic                 i_done_valid,
    input logic [CONN_ID_W-1:0] i_done_conn,
    input logic [         15:0] i_done_max,
    input logic [         15:0] i_done_used,

    input logic       i_fence_valid,
    input logic [2:0] i_fence_step,
    input logic [1:0] i_fence_conn,

    // Fixed for the whole run: the connection the properties watch, and each weight and MSS
    input logic [1:0] i_watch,
    input logic [1:0] i_weight[4],
    input logic [7:0] i_mss[4]
);

  // The properties hold for every connection alike, so one connection, chosen freely, is
  // watched and the others run free around it.
  localparam int CONNS = 4;
  localparam int JOBS = 2;
  localparam int COUNT_W = 10;
  localparam int QUANTUM = 64;
  localparam int WEIGHT_MAX = 2;
  localparam int CREDIT_MAX = 127;
  localparam int WINDOW_MAX = 380;  // keeps the watched sums far from wrapping
`ifdef FV_PROGRESS
  localparam int MSS_MIN = 192;
`else
  localparam int MSS_MIN = 64;
`endif

  // Decisions that others can take before a ready connection gets a job. The progress proof
  // runs with ACTIVE connections enabled, so that the bound fits in a depth the solver reaches.
  // Each other connection may be ahead in the entry queue or the list and gets at most two
  // visits before the watched one gets its job, the watched one's own first visit may end
  // without a job, one more visit for each other connection may pass while the watched one
  // waits in the entry queue, and one decision may already be in the pipeline. A visit takes at
  // most (quantum + 63) / MSS + 1 decisions.
  localparam int ACTIVE = 2;
  localparam int JOBS_PER_VISIT = (WEIGHT_MAX * QUANTUM + 63) / MSS_MIN + 1;
  localparam int BOUND = 2 * (ACTIVE - 1) * JOBS_PER_VISIT + 1 + (ACTIVE - 1) + 1;

  typedef logic signed [10:0] amount_t;

  logic txcr_ready;
  logic job_valid;
  logic [CONN_ID_W-1:0] job_conn;
  logic [15:0] job_bytes;
  logic init_done;
  glb_cfg_t glb;
  logic [15:0] done_max;
  fence_cmd_t fence;
  logic fence_ack;

  always_comb begin
    glb = '0;
    glb.quantum = 16'(QUANTUM);
    fence = '0;
    fence.valid = i_fence_valid;
    fence.step = fence_step_e'(i_fence_step);
    fence.conn = CONN_ID_W'(i_fence_conn);
  end

  ero_tx_sched #(
      .CONNS  (CONNS),
      .JOBS   (JOBS),
      .COUNT_W(COUNT_W)
  ) dut (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_cfg_valid  (i_cfg_valid),
      .i_cfg        (i_cfg),
      .i_glb        (glb),
      .i_txcr_valid (i_txcr_valid),
      .o_txcr_ready (txcr_ready),
      .i_txcr       (i_txcr),
      .i_work_valid (i_work_valid),
      .i_work_conn  (i_work_conn),
      .i_idle_valid (i_idle_valid),
      .i_idle_conn  (i_idle_conn),
      .i_block_valid(i_block_valid),
      .i_block_conn (i_block_conn),
      .i_block      (i_block),
      .o_job_valid  (job_valid),
      .i_job_ready  (i_job_ready),
      .o_job_conn   (job_conn),
      .o_job_bytes  (job_bytes),
      .i_done_valid (i_done_valid),
      .i_done_conn  (i_done_conn),
      .i_done_max   (done_max),
      .i_done_used  (i_done_used),
      .i_fence      (fence),
      .o_fence_ack  (fence_ack),
      .o_init_done  (init_done)
  );

  // RESET AND FIXED CHOICES
  logic started = 1'b0;
  logic [1:0] watch_first;
  logic [1:0] weight_first[CONNS];
  logic [7:0] mss_first[CONNS];

  always_ff @(posedge i_clk) begin
    started <= 1'b1;
    if (!started) begin
      watch_first <= i_watch;
      weight_first <= i_weight;
      mss_first <= i_mss;
    end
  end

  always_comb begin
    assume (i_rst_n == started);
    if (started) begin
      assume (i_watch == watch_first);
      for (int conn = 0; conn < CONNS; conn++) begin
        assume (i_weight[conn] == weight_first[conn] && i_mss[conn] == mss_first[conn]);
      end
    end
  end

  // GHOST STATE
  // Every connection: jobs decided and not done, jobs the builder holds, cycles since a credit.
  // The watched one: mode, work, block, window, reserved bytes, the deficit kept the plain way
  // (D - R) and the bytes of the jobs the builder holds.
  logic [1:0] out_count[CONNS];
  logic [1:0] held_count[CONNS];
  logic [3:0] credit_age[CONNS];
  logic enabled;
  logic work;
  logic blocked;
  logic fresh;
  amount_t window;  // credits taken minus bytes sent
  amount_t reserved;  // bytes of jobs decided and not done
  amount_t deficit;  // deficit left minus reserved
  amount_t available;  // deficit of the watched connection as its decision sees it
  logic [15:0] held[JOBS];  // bytes of the jobs the builder holds, oldest first

  // Fences: every connection's enable and fence, the window drop waiting for its acknowledge,
  // and the cycles since the watched connection's mark.
  logic [CONNS-1:0] enabled_all;
  logic [CONNS-1:0] fenced_all;
  logic [CONNS-1:0] dropped_all;
  logic drop_open;
  logic [1:0] drop_conn;
  logic [1:0] mark_age;
  logic job_hold;  // the job on the port was there in the last cycle and not taken
  logic job_new;
  logic mark;
  logic drop;
  logic fenced;

  logic [1:0] watch;
  logic credit_take;
  logic job_take;
  logic decided;
  logic job_decided;
  logic [1:0] decided_conn;
  logic [1:0] cfg_conn;
  logic [1:0] done_conn;
  logic watch_cfg;
  logic watch_credit;
  logic watch_done;
  logic watch_decided;
  logic watch_job;
  logic disabling;

  assign watch = i_watch;
  assign credit_take = i_txcr_valid && txcr_ready;
  assign job_take = job_valid && i_job_ready;
  assign decided = dut.action != TXS_NONE && dut.action != TXS_HOLD;
  assign job_decided = dut.action == TXS_JOB;
  assign decided_conn = 2'(dut.d_conn_r);
  assign cfg_conn = i_cfg.conn[1:0];
  assign done_conn = i_done_conn[1:0];
  assign watch_cfg = i_cfg_valid && cfg_conn == watch;
  assign watch_credit = credit_take && i_txcr.conn[1:0] == watch;
  assign watch_done = i_done_valid && done_conn == watch;
  assign watch_decided = decided_conn == watch;
  assign watch_job = job_decided && watch_decided;
  assign disabling = watch_cfg && !i_cfg.mode.enable && enabled;
  assign done_max = watch_done ? held[0] : i_done_max;
  assign mark = i_fence_valid && fence.step == FS_MARK;
  assign drop = i_fence_valid && fence.step == FS_TXDROP;
  assign fenced = fenced_all[watch];
  assign job_new = job_valid && !job_hold;

  function automatic amount_t quantum_of(logic [1:0] conn_weight);
    return (conn_weight == '0) ? amount_t'(QUANTUM) : amount_t'(conn_weight) << $clog2(QUANTUM);
  endfunction

  // A visit starts fresh with one quantum, or with what is left capped at a quantum and 63.
  always_comb begin
    available = deficit;
    if (dut.d_first_r) begin
      if (fresh) begin
        available = quantum_of(i_weight[watch]);
      end else if (available > quantum_of(i_weight[watch]) + 63) begin
        available = quantum_of(i_weight[watch]) + 63;
      end
    end
  end

  // ENVIRONMENT
  // The ports follow the interface rules, and the watched sums stay far from wrapping.
  always_comb begin
    if (!init_done || !i_rst_n) begin
      assume (!i_cfg_valid && !i_work_valid && !i_idle_valid && !i_block_valid && !i_done_valid);
      assume (!i_fence_valid);
    end
    // Fences as the controller runs them: a mark for an enabled connection without a fence, one
    // window drop at a time for a connection marked earlier, and a disable only after the drop.
    if (i_fence_valid) begin
      assume (i_fence_step <= 3'(FS_TXDROP));
      if (mark) assume (enabled_all[i_fence_conn] && !fenced_all[i_fence_conn]);
      if (drop) begin
        assume (fenced_all[i_fence_conn] && !dropped_all[i_fence_conn] && !drop_open);
      end
    end
    if (i_cfg_valid && fenced_all[cfg_conn]) begin
      assume (dropped_all[cfg_conn] && !(drop_open && drop_conn == cfg_conn));
    end
    // Credit of the watched connection comes while it is enabled and not fenced, so the window
    // kept here is exact. The unit testbench sends credit at other times.
    if (watch_credit) begin
      assume ((enabled || (watch_cfg && i_cfg.mode.enable)) && !fenced);
    end
`ifdef FV_PROGRESS
    // The progress proof keeps the builder ready, returns every job whole, takes credits of 64
    // bytes, never disables and enables ACTIVE connections only. These limits keep the proof
    // within reach of the solver; the unit testbench covers the rest.
    assume (i_job_ready);
    if (i_done_valid) assume (i_done_used == done_max);
    if (i_txcr_valid) assume (i_txcr.bytes == 20'd64);
    if (i_cfg_valid) assume (i_cfg.mode.enable);
    if (i_cfg_valid) assume (cfg_conn == watch || cfg_conn == watch + 2'(ACTIVE - 1));
    assume (!i_fence_valid);
`endif
`ifdef FV_COVER
    // Fences have covers of their own, which keeps this search as short as before.
    assume (!i_fence_valid);
`endif
    if (i_cfg_valid) begin
      assume (int'(i_cfg.conn) < CONNS);
      assume (i_cfg.mode.weight == 4'(i_weight[cfg_conn]));
      assume (i_weight[cfg_conn] != '0 && int'(i_weight[cfg_conn]) <= WEIGHT_MAX);
      assume (i_cfg.mode.mss == 16'(i_mss[cfg_conn]) && i_mss[cfg_conn] >= 8'(MSS_MIN));
      // A disable comes after the fence: no job left and no credit lately.
      if (!i_cfg.mode.enable) begin
        assume (out_count[cfg_conn] == '0 && held_count[cfg_conn] == '0);
        assume (!(job_decided && decided_conn == cfg_conn));
        assume (!(job_valid && job_conn[1:0] == cfg_conn));
        assume (credit_age[cfg_conn] > 4'd8 && !(credit_take && i_txcr.conn[1:0] == cfg_conn));
      end
    end
    if (i_txcr_valid) begin
      assume (int'(i_txcr.conn) < CONNS && int'(i_txcr.bytes) <= CREDIT_MAX);
      if (i_txcr.conn[1:0] == watch) begin
        assume (window + amount_t'(i_txcr.bytes) <= amount_t'(WINDOW_MAX));
      end
    end
    if (i_work_valid) assume (int'(i_work_conn) < CONNS);
    if (i_idle_valid) assume (int'(i_idle_conn) < CONNS);
    if (i_block_valid) assume (int'(i_block_conn) < CONNS);
    if (i_done_valid) begin
      assume (int'(i_done_conn) < CONNS && held_count[done_conn] != '0);
      assume (i_done_used <= done_max && done_max <= 16'd255);
    end
  end

  // GHOST UPDATES
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int conn = 0; conn < CONNS; conn++) begin
        out_count[conn]  <= '0;
        held_count[conn] <= '0;
        credit_age[conn] <= '1;
      end
      enabled <= 1'b0;
      work <= 1'b0;
      blocked <= 1'b0;
      fresh <= 1'b1;
      window <= '0;
      reserved <= '0;
      deficit <= '0;
      enabled_all <= '0;
      fenced_all <= '0;
      dropped_all <= '0;
      drop_open <= 1'b0;
      drop_conn <= '0;
      mark_age <= '0;
      job_hold <= 1'b0;
    end else begin
      job_hold <= job_valid && !i_job_ready;
      if (i_cfg_valid) begin
        enabled_all[cfg_conn] <= i_cfg.mode.enable;
        if (i_cfg.mode.enable && !enabled_all[cfg_conn]) begin
          fenced_all[cfg_conn]  <= 1'b0;
          dropped_all[cfg_conn] <= 1'b0;
        end
      end
      if (mark) fenced_all[i_fence_conn] <= 1'b1;
      if (mark && i_fence_conn == watch) begin
        mark_age <= '0;
      end else if (mark_age != '1) begin
        mark_age <= mark_age + 1'b1;
      end
      if (drop) begin
        drop_open <= 1'b1;
        drop_conn <= i_fence_conn;
      end
      if (fence_ack) begin
        drop_open <= 1'b0;
        dropped_all[drop_conn] <= 1'b1;
      end
      for (int conn = 0; conn < CONNS; conn++) begin
        logic decided_here;
        logic done_here;
        logic taken_here;
        decided_here = job_decided && decided_conn == 2'(conn);
        done_here = i_done_valid && done_conn == 2'(conn);
        taken_here = job_take && job_conn[1:0] == 2'(conn);
        out_count[conn]  <= out_count[conn] + 2'(decided_here) - 2'(done_here);
        held_count[conn] <= held_count[conn] + 2'(taken_here) - 2'(done_here);
        if (credit_take && i_txcr.conn[1:0] == 2'(conn)) begin
          credit_age[conn] <= '0;
        end else if (credit_age[conn] != '1) begin
          credit_age[conn] <= credit_age[conn] + 1'b1;
        end
      end

      begin
        amount_t window_next;
        amount_t reserved_next;
        amount_t deficit_next;
        window_next   = window;
        reserved_next = reserved;
        deficit_next  = deficit;
        if (watch_credit) window_next += amount_t'(i_txcr.bytes);
        // The window of a fenced connection is dropped, and its dones with it.
        if (watch_done && !fenced) begin
          window_next -= amount_t'(i_done_used);
          reserved_next -= amount_t'(done_max);
        end
        // The deficit gets back the unsent bytes of a done when the scheduler takes the done in.
        if (dut.u_sums.slack_apply && 2'(dut.u_sums.slack_conn_r) == watch) begin
          deficit_next += amount_t'(dut.u_sums.slack_bytes_r);
        end
        if (watch_decided) begin
          if (dut.action == TXS_JOB || dut.action == TXS_ROTATE) begin
            deficit_next = available + deficit_next - deficit;
            fresh <= 1'b0;
          end
          if (watch_job) begin
            reserved_next += amount_t'(dut.job_bytes);
            deficit_next -= amount_t'(dut.job_bytes);
          end
          if (dut.rotate) deficit_next += quantum_of(i_weight[watch]);
          if (dut.action == TXS_REMOVE_IDLE) fresh <= 1'b1;
        end
        if (watch_cfg) enabled <= i_cfg.mode.enable;
        if (disabling || (fence_ack && drop_conn == watch)) begin
          window_next   = '0;
          reserved_next = '0;
          deficit_next  = '0;
          fresh <= 1'b1;
        end
        window   <= window_next;
        reserved <= reserved_next;
        deficit  <= deficit_next;
      end

      // An enable starts the connection without work and unblocked.
      if (watch_cfg && i_cfg.mode.enable && !enabled) begin
        work <= 1'b0;
        blocked <= 1'b0;
      end
      if (i_idle_valid && i_idle_conn[1:0] == watch) work <= 1'b0;
      if (i_work_valid && i_work_conn[1:0] == watch) work <= 1'b1;
      if (i_block_valid && i_block_conn[1:0] == watch) blocked <= i_block;

      if (watch_done) held[0] <= held[1];
      if (job_take && job_conn[1:0] == watch) begin
        held[held_count[watch]==2'd0||(held_count[watch]==2'd1&&watch_done)?0 : 1] <= job_bytes;
      end
    end
  end

  // PROPERTIES
  // No overdraw: a job never takes more than the window or the deficit left. Reserved bytes only
  // grow with jobs, so checking each job keeps them within the window at all times.
`ifdef FV_OVERDRAW
  always_ff @(posedge i_clk) begin
    if (i_rst_n && watch_job) begin
      assert (amount_t'(dut.job_bytes) <= window - reserved);
      assert (amount_t'(dut.job_bytes) <= available);
      assert (dut.job_bytes <= 16'(i_mss[watch]));
      assert (enabled && !fenced && work && !blocked);
    end
  end
`endif

  // Fence: from the second cycle after its mark no new job of the watched connection shows on the
  // job port, and a window drop is acknowledged only once the connection is off the list, out of
  // the decision pipeline, and its window and deficit read as zero.
`ifdef FV_FENCE
  always_ff @(posedge i_clk) begin
    if (i_rst_n) begin
      assert (!(job_new && job_conn[1:0] == watch && fenced && mark_age != '0));
      if (fence_ack && drop_conn == watch) begin
        assert (!dut.u_flags.queued_r[watch] && !(dut.d_valid_r && dut.d_conn_r == watch));
        assert (dut.u_sums.credit_stale_r[watch] && dut.u_sums.slack_stale_r[watch]);
        assert (dut.u_flags.deficit_stale_r[watch]);
      end
      assert (!(fence_ack && !drop_open));
    end
  end
`endif

  // Progress: while the watched connection is enabled, has work and window and is not blocked,
  // and the scheduler has seen its window (it has not left the list for want of window since),
  // it gets a job within BOUND decisions.
`ifdef FV_PROGRESS
  logic ready;
  logic [5:0] wait_decisions;

  assign ready = enabled && !fenced && work && !blocked && !dut.u_flags.dry_r[watch] && window > reserved;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !ready || watch_job) begin
      wait_decisions <= '0;
    end else if (decided && wait_decisions != '1) begin
      wait_decisions <= wait_decisions + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_rst_n) begin
      assert (int'(wait_decisions) <= BOUND);
    end
  end
`endif

  // Nothing is lost: a connection that is enabled, has work, is not blocked and has not left
  // for want of window is always in the entry queue or the active list.
`ifdef FV_LOST
  always_ff @(posedge i_clk) begin
    if (i_rst_n) begin
      assert ((dut.u_flags.enabled_r & ~dut.fenced & dut.u_flags.work_r & ~dut.u_flags.blocked_r & ~dut.u_flags.dry_r &
               ~dut.u_flags.queued_r) == '0);
    end
  end
`endif

  // Reachability of what the properties are about, so neither passes for want of traffic
`ifdef FV_COVER
  always_ff @(posedge i_clk) begin
    if (i_rst_n) begin
      cover (watch_job && dut.rotate);
      cover (watch_job && dut.window_spent);
      cover (watch_job && reserved != '0 && held_count[watch] != '0);
      cover (watch_done && i_done_used < done_max);
      cover (watch_decided && dut.action == TXS_REMOVE_IDLE);
      cover (watch_job && fresh && deficit != '0);
    end
  end
`endif

`ifdef FV_FENCE_COVER
  always_ff @(posedge i_clk) begin
    if (i_rst_n) begin
      cover (job_new && job_conn[1:0] == watch && fenced);
      cover (fence_ack && drop_conn == watch);
    end
  end
`endif

endmodule
