// Models and checks of the transmit scheduler testbench.
package tb_ero_tx_sched_pkg;
  import ero_pkg::*;

  localparam int LINK_BYTES = 64;  // bytes the link sends in a cycle
  localparam int TABLE_JOBS = 64;  // jobs the builder holds
  localparam longint MIN_JOB = 64;
  localparam longint EVENT_LAG = 3;  // cycles in which a job decided before an event may still show
  localparam longint MODE_LAG = 5;  // the same for the MSS of a mode write
  localparam longint FENCE_LAG = 2;  // a job shown this many cycles after a mark is still allowed
  localparam longint DROP_LIMIT = 20_000;  // cycles from a window drop to its acknowledge
  localparam longint ENDLESS = 64'd1 << 40;

  // SHARE MODEL
  // Backlogged connections share the link in proportion to their weights.
  class share_model;
    static function real expected(int unsigned weight, int unsigned weight_sum, longint total);
      return real'(total) * real'(weight) / real'(weight_sum);
    endfunction

    // Relative error of one connection against its weighted share
    static function real error(longint bytes, int unsigned weight, int unsigned weight_sum,
                               longint total);
      real share;
      share = expected(weight, weight_sum, total);
      if (share <= 0.0) return 1.0;
      if (real'(bytes) > share) return (real'(bytes) - share) / share;
      return (share - real'(bytes)) / share;
    endfunction
  endclass

  class job_item;
    int unsigned conn;
    int unsigned max;
    int unsigned used;
    int unsigned left;  // bytes still to leave on the link
    bit stale;  // taken after its connection was disabled
    longint ready_at;  // cycle from which its done may be returned
  endclass

  // Testbench view of one connection
  class conn_model;
    bit active;  // takes part in the current phase
    bit enabled;
    int unsigned weight;
    int unsigned mss;
    int unsigned mss_before;  // MSS before the last change
    longint mss_changed_at;
    longint disabled_at;
    longint blocked_at;
    longint idle_at;
    longint window;  // credits taken minus bytes sent
    longint reserved;  // bytes of jobs taken and not yet done
    longint backlog;  // bytes of work the builder holds
    bit work_sent;  // the last work or idle event said work
    bit blocked_sent;
    int unsigned block_cap;
    int unsigned in_flight;
    int unsigned stale_jobs;
    job_item dones[$];  // finished on the link, waiting to be returned in order
    longint sent_bytes;  // bytes sent inside the measurement window
    longint jobs;
    longint credit_pending;  // credit queued on the credit port
    longint credit_last;  // cycle of the last credit taken
    longint paused_until;  // no credit is returned before this cycle
    longint paused_credit;
    bit waiting;
    longint wait_start;  // jobs of all connections when it became ready
    longint wait_max;
    bit fenced;  // from the mark to the next enable
    bit dropped;  // its window drop was acknowledged
    longint mark_at;
    longint taken_bytes;  // bytes of the jobs taken for it while enabled and not fenced
  endclass

  class credit_item;
    int unsigned conn;
    int unsigned bytes;
    longint due;
  endclass

  class cfg_item;
    int unsigned conn;
    bit enable;
    int unsigned weight;
    int unsigned mss;
  endclass

  // ENVIRONMENT
  // Builder, TCP engine and intake models around the scheduler, with the checks. step() is
  // called once per rising edge with the outputs as they were before the edge and returns the
  // inputs for the next cycle.
  class sched_env;
    int unsigned conns;
    conn_model conn[];
    int unsigned active[$];  // connections of the current phase
    longint cycle;
    int unsigned errors;
    int unsigned quantum;

    // Phase knobs
    int unsigned ready_percent;
    int unsigned done_latency_max;
    int unsigned reopen_min;
    int unsigned reopen_max;
    bit link_limited;  // jobs leave at LINK_BYTES a cycle, else at once
    int unsigned work_percent;  // chance a cycle that some connection gets more work
    int unsigned repeat_percent;  // chance a cycle of a repeated work event

    // Builder
    job_item link[$];
    int unsigned table_jobs;

    // Ports
    credit_item credits[$];
    cfg_item cfgs[$];
    bit job_ready;
    longint shown_at;  // cycle in which the job on the port was first seen
    bit job_seen;
    bit txcr_valid;
    credit_t txcr;

    // Figures
    longint total_jobs;
    longint total_bytes;
    bit measuring;
    longint measure_bytes;
    int unsigned lag_jobs;  // jobs taken within EVENT_LAG of an event that forbids them
    longint wait_bound_max;

    // Fence bus
    fence_cmd_t fences[$];
    bit drop_open;  // a window drop waits for its acknowledge
    int unsigned drop_conn;
    longint drop_at;
    int unsigned marks;
    int unsigned drops;
    int unsigned acks;
    longint drop_wait_max;
    int unsigned fence_lag_jobs;  // jobs shown within FENCE_LAG of their connection's mark

    function new(int unsigned conns);
      this.conns = conns;
      conn = new[conns];
      foreach (conn[index]) conn[index] = new();
      quantum = 512;
      reset();
    endfunction

    function void fail(string text);
      errors++;
      if (errors <= 20) $display("ERROR: cycle %0d: %s", cycle, text);
    endfunction

    // Forgets everything the scheduler held; a reset of the scheduler resets its surroundings.
    function void reset();
      foreach (conn[index]) begin
        conn_model state = conn[index];
        state.active = 1'b0;
        state.enabled = 1'b0;
        state.window = 0;
        state.reserved = 0;
        state.backlog = 0;
        state.work_sent = 1'b0;
        state.blocked_sent = 1'b0;
        state.in_flight = 0;
        state.stale_jobs = 0;
        state.dones.delete();
        state.credit_pending = 0;
        state.credit_last = -1000;
        state.paused_until = 0;
        state.paused_credit = 0;
        state.waiting = 1'b0;
        state.disabled_at = -1000;
        state.blocked_at = -1000;
        state.idle_at = -1000;
        state.mss_changed_at = -1000;
        state.block_cap = 1000;
        state.fenced = 1'b0;
        state.dropped = 1'b0;
        state.mark_at = -1000;
      end
      fences.delete();
      drop_open = 1'b0;
      active.delete();
      link.delete();
      credits.delete();
      cfgs.delete();
      table_jobs = 0;
      job_ready  = 1'b0;
      job_seen   = 1'b0;
      txcr_valid = 1'b0;
    endfunction

    // CONFIGURATION
    function void enable(int unsigned index, int unsigned weight, int unsigned mss,
                         longint first_credit, longint backlog);
      cfg_item   item = new();
      conn_model state = conn[index];
      item.conn = index;
      item.enable = 1'b1;
      item.weight = weight;
      item.mss = mss;
      cfgs.push_back(item);
      if (!state.active) active.push_back(index);
      state.active  = 1'b1;
      state.backlog = backlog;
      // The first credit goes out with the enable, not ahead of it: credit taken before the
      // enable would be dropped.
      if (first_credit > 0) grant(index, first_credit, cycle + longint'(cfgs.size()) - 1);
    endfunction

    function void change(int unsigned index, int unsigned weight, int unsigned mss);
      cfg_item   item = new();
      conn_model state = conn[index];
      item.conn = index;
      item.enable = 1'b1;
      item.weight = weight;
      item.mss = mss;
      cfgs.push_back(item);
    endfunction

    // A disable drops the window, the work and the jobs of the connection, as a fence would.
    function void disable_conn(int unsigned index);
      cfg_item   item = new();
      conn_model state = conn[index];
      state.backlog = 0;
      item.conn = index;
      item.enable = 1'b0;
      item.weight = state.weight;
      item.mss = state.mss;
      cfgs.push_back(item);
    endfunction

    // The testbench view follows a mode write when it goes out.
    function void apply_cfg(cfg_item item);
      conn_model state = conn[item.conn];
      if (!item.enable) begin
        state.enabled = 1'b0;
        state.disabled_at = cycle;
        state.window = 0;
        state.reserved = 0;
        state.backlog = 0;
        state.waiting = 1'b0;
      end else begin
        if (!state.enabled) begin
          // The enable starts the connection without work, unblocked and without a fence, so the
          // builder's next work and block events count.
          state.mss_before = item.mss;
          state.fenced = 1'b0;
          state.dropped = 1'b0;
          state.work_sent = 1'b0;
          state.blocked_sent = 1'b0;
        end else begin
          state.mss_before = state.mss > item.mss ? state.mss : item.mss;
          state.mss_changed_at = cycle;
        end
        state.enabled = 1'b1;
        state.weight = item.weight;
        state.mss = item.mss;
      end
    endfunction

    // FENCE
    // A mark stops the connection's jobs; a window drop zeroes its window once acknowledged.
    function void fence(int unsigned index, fence_step_e step);
      fence_cmd_t command;
      command.valid = 1'b1;
      command.step  = step;
      command.conn  = CONN_ID_W'(index);
      fences.push_back(command);
    endfunction

    function void apply_fence(fence_cmd_t command);
      conn_model state = conn[command.conn];
      case (command.step)
        FS_MARK: begin
          marks++;
          state.fenced  = 1'b1;
          state.mark_at = cycle;
          state.waiting = 1'b0;
        end
        FS_TXDROP: begin
          if (drop_open) fail("window drop while another waits");
          drops++;
          drop_open = 1'b1;
          drop_conn = int'(command.conn);
          drop_at   = cycle;
        end
        default: ;
      endcase
    endfunction

    function void take_ack();
      conn_model state;
      acks++;
      if (!drop_open) begin
        fail("fence acknowledge without a window drop");
        return;
      end
      drop_open = 1'b0;
      if (cycle - drop_at > drop_wait_max) drop_wait_max = cycle - drop_at;
      state = conn[drop_conn];
      state.dropped = 1'b1;
      state.window = 0;
      state.reserved = 0;
    endfunction

    // A fenced connection is disabled only after its fence has completed.
    function bit can_disable(int unsigned index);
      conn_model state = conn[index];
      return state.enabled && !(state.fenced && !state.dropped) && state.in_flight == 0 && state.dones.size() == 0 &&
          state.credit_pending == 0 && cycle - state.credit_last > 16 && cfgs.size() == 0;
    endfunction

    function bit can_enable(int unsigned index);
      conn_model state = conn[index];
      return !state.enabled && state.in_flight == 0 && state.dones.size() == 0 &&
          cycle - state.disabled_at > 16 && cfgs.size() == 0 && state.credit_pending == 0 &&
          cycle - state.credit_last > 16;
    endfunction

    function void grant(int unsigned index, longint bytes, longint due);
      while (bytes > 0) begin
        credit_item item = new();
        item.conn  = index;
        item.bytes = bytes > 200000 ? 200000 : int'(bytes);
        item.due   = due;
        bytes -= longint'(item.bytes);
        conn[index].credit_pending += longint'(item.bytes);
        credits.push_back(item);
      end
    endfunction

    function int unsigned quantum_of(int unsigned index);
      int unsigned weight;
      weight = conn[index].weight == 0 ? 1 : conn[index].weight;
      return weight * (quantum < 64 ? 64 : quantum);
    endfunction

    // Jobs that other connections can take before a ready connection gets one: a visit brings
    // at most a quantum and 63 bytes, each job but the last of a visit is a whole MSS, every
    // connection ahead gets one visit, and a first visit may end without a job. The slack
    // covers credits and dones still queued in the scheduler.
    function longint wait_bound();
      longint bound;
      bound = 0;
      foreach (active[position]) begin
        int unsigned other;
        int unsigned mss;
        other = active[position];
        if (!conn[other].enabled || conn[other].fenced) continue;
        mss = conn[other].mss < conn[other].mss_before ? conn[other].mss : conn[other].mss_before;
        if (mss == 0) mss = 1;
        bound += 2 * ((longint'(quantum_of(other)) + MIN_JOB - 1) / longint'(mss) + 1);
      end
      return bound + longint'(TABLE_JOBS) + longint'(active.size()) + 16;
    endfunction

    // STEP
    function void step(bit job_valid, int unsigned job_conn, int unsigned job_bytes, bit txcr_ready,
                       output bit out_cfg_valid, output cfg_wr_t out_cfg, output bit out_work_valid,
                       output int unsigned out_work_conn, output bit out_idle_valid,
                       output int unsigned out_idle_conn, output bit out_block_valid,
                       output int unsigned out_block_conn, output bit out_block,
                       output bit out_done_valid, output int unsigned out_done_conn,
                       output int unsigned out_done_max, output int unsigned out_done_used,
                       input bit fence_ack, output fence_cmd_t out_fence);
      out_cfg_valid = 1'b0;
      out_cfg = '0;
      out_work_valid = 1'b0;
      out_work_conn = 0;
      out_idle_valid = 1'b0;
      out_idle_conn = 0;
      out_block_valid = 1'b0;
      out_block_conn = 0;
      out_block = 1'b0;
      out_done_valid = 1'b0;
      out_done_conn = 0;
      out_done_max = 0;
      out_done_used = 0;
      out_fence = '0;

      // Transfers at this edge. Credit of a connection that is disabled or fenced is dropped.
      if (txcr_valid && txcr_ready) begin
        conn_model  state = conn[txcr.conn];
        credit_item item = credits.pop_front();
        state.credit_pending -= longint'(item.bytes);
        state.credit_last = cycle;
        if (state.enabled && !state.fenced) state.window += longint'(txcr.bytes);
      end
      if (fence_ack) take_ack();
      if (drop_open && cycle - drop_at > DROP_LIMIT) begin
        fail($sformatf(
             "no acknowledge %0d cycles after the window drop of connection %0d",
             DROP_LIMIT,
             drop_conn
             ));
        drop_open = 1'b0;
      end
      if (job_valid && !job_seen) shown_at = cycle;
      job_seen = job_valid && !job_ready;
      if (job_valid && job_ready) take_job(job_conn, job_bytes);

      move_link();
      check_waits();

      // Dones, one a cycle, each connection in order
      begin
        int unsigned start;
        start = active.size() == 0 ? 0 : $urandom_range(active.size() - 1);
        for (int offset = 0; offset < active.size(); offset++) begin
          int unsigned index;
          conn_model   state;
          index = active[(start+offset)%active.size()];
          state = conn[index];
          if (state.dones.size() != 0 && state.dones[0].ready_at <= cycle) begin
            job_item item = state.dones.pop_front();
            out_done_valid = 1'b1;
            out_done_conn  = index;
            out_done_max   = item.max;
            out_done_used  = item.used;
            finish_job(item);
            break;
          end
        end
      end

      // Work and idle follow the backlog; a repeated work event now and then
      foreach (active[position]) begin
        int unsigned index;
        conn_model   state;
        index = active[position];
        state = conn[index];
        if (!state.enabled) continue;
        if (!out_idle_valid && state.work_sent && state.backlog == 0) begin
          out_idle_valid  = 1'b1;
          out_idle_conn   = index;
          state.work_sent = 1'b0;
          state.idle_at   = cycle;
        end else if (!out_work_valid && !state.work_sent && state.backlog > 0) begin
          out_work_valid  = 1'b1;
          out_work_conn   = index;
          state.work_sent = 1'b1;
        end
      end
      if (!out_work_valid && $urandom_range(99) < repeat_percent) begin
        int unsigned index;
        index = active.size() == 0 ? 0 : active[$urandom_range(active.size()-1)];
        if (conn[index].enabled && (conn[index].work_sent || conn[index].fenced)) begin
          out_work_valid = 1'b1;
          out_work_conn  = index;
        end
      end
      if ($urandom_range(99) < work_percent) begin
        int unsigned index;
        index = active.size() == 0 ? 0 : active[$urandom_range(active.size()-1)];
        if (conn[index].active && conn[index].enabled && conn[index].backlog < ENDLESS) begin
          conn[index].backlog += longint'($urandom_range(20000, 100));
        end
      end

      // Block at the builder's cap, unblock below it
      foreach (active[position]) begin
        int unsigned index;
        conn_model state;
        bit want;
        index = active[position];
        state = conn[index];
        want  = state.in_flight >= state.block_cap;
        if (want != state.blocked_sent) begin
          out_block_valid = 1'b1;
          out_block_conn = index;
          out_block = want;
          state.blocked_sent = want;
          if (want) state.blocked_at = cycle;
          break;
        end
      end

      if (fences.size() != 0) begin
        out_fence = fences.pop_front();
        apply_fence(out_fence);
      end

      if (cfgs.size() != 0) begin
        cfg_item item = cfgs.pop_front();
        apply_cfg(item);
        out_cfg_valid = 1'b1;
        out_cfg.conn = CONN_ID_W'(item.conn);
        out_cfg.mode.enable = item.enable;
        out_cfg.mode.weight = 4'(item.weight);
        out_cfg.mode.mss = 16'(item.mss);
      end

      // Credit port, with gaps
      if (!(txcr_valid && !txcr_ready)) begin
        txcr_valid = 1'b0;
        if (credits.size() != 0 && credits[0].due <= cycle && $urandom_range(9) != 0) begin
          txcr_valid = 1'b1;
          txcr.conn  = CONN_ID_W'(credits[0].conn);
          txcr.bytes = CREDIT_W'(credits[0].bytes);
        end
      end

      job_ready = table_jobs < TABLE_JOBS && $urandom_range(99) < ready_percent;
      cycle++;
    endfunction

    function void take_job(int unsigned index, int unsigned bytes);
      conn_model state = conn[index];
      job_item   item = new();
      total_jobs++;
      state.jobs++;
      item.conn = index;
      item.max  = bytes;
      if (bytes == 0) fail($sformatf("empty job for connection %0d", index));
      if (state.fenced) begin
        // Decided before the mark took effect
        if (shown_at - state.mark_at > FENCE_LAG) begin
          fail($sformatf(
               "job for connection %0d %0d cycles after its mark", index, shown_at - state.mark_at
               ));
        end
        fence_lag_jobs++;
        state.stale_jobs++;
        item.stale = 1'b1;
        item.used  = 0;
      end else if (!state.enabled) begin
        // Decided before the disable took effect
        if (shown_at - state.disabled_at > EVENT_LAG || state.stale_jobs != 0) begin
          fail($sformatf("job for disabled connection %0d", index));
        end
        lag_jobs++;
        state.stale_jobs++;
        item.stale = 1'b1;
        item.used  = 0;
      end else begin
        int unsigned mss_limit;
        mss_limit = (shown_at - state.mss_changed_at <= MODE_LAG) ? state.mss_before : state.mss;
        if (bytes > mss_limit) begin
          fail($sformatf(
               "job of %0d bytes over the MSS %0d of connection %0d", bytes, mss_limit, index));
        end
        if (state.blocked_sent && shown_at - state.blocked_at > EVENT_LAG) begin
          fail($sformatf("job for blocked connection %0d", index));
        end
        if (!state.work_sent && shown_at - state.idle_at > EVENT_LAG) begin
          fail($sformatf("job for idle connection %0d", index));
        end
        state.reserved += longint'(bytes);
        if (state.reserved > state.window) begin
          fail($sformatf(
               "connection %0d reserved %0d bytes against a window of %0d",
               index,
               state.reserved,
               state.window
               ));
        end
        state.taken_bytes += longint'(bytes);
        item.used = state.backlog > longint'(bytes) ? bytes : int'(state.backlog);
        state.backlog -= longint'(item.used);
        if (state.waiting) begin
          longint waited;
          waited = total_jobs - 1 - state.wait_start;
          if (waited > state.wait_max) state.wait_max = waited;
          state.waiting = 1'b0;
        end
      end
      item.left = item.used;
      state.in_flight++;
      table_jobs++;
      link.push_back(item);
    endfunction

    function void move_link();
      int budget;
      budget = link_limited ? LINK_BYTES : 1 << 30;
      while (link.size() != 0) begin
        job_item item = link[0];
        int unsigned part;
        part = item.left > budget ? budget : item.left;
        item.left -= part;
        budget -= int'(part);
        if (measuring) begin
          conn[item.conn].sent_bytes += longint'(part);
          measure_bytes += longint'(part);
        end
        total_bytes += longint'(part);
        if (item.left != 0) break;
        void'(link.pop_front());
        item.ready_at = cycle + longint'($urandom_range(done_latency_max));
        if (conn[item.conn].dones.size() != 0 &&
            conn[item.conn].dones[$].ready_at > item.ready_at) begin
          item.ready_at = conn[item.conn].dones[$].ready_at;
        end
        conn[item.conn].dones.push_back(item);
        if (budget == 0) break;
      end
    endfunction

    function void finish_job(job_item item);
      conn_model state = conn[item.conn];
      state.in_flight--;
      table_jobs--;
      if (item.stale) begin
        state.stale_jobs--;
        return;
      end
      // The window of a fenced connection is dropped, and its peer returns nothing.
      if (state.fenced) return;
      state.reserved -= longint'(item.max);
      state.window -= longint'(item.used);
      // The peer's acknowledgement opens the window again, unless it is paused.
      if (item.used != 0) begin
        if (state.paused_until > cycle) begin
          state.paused_credit += longint'(item.used);
        end else begin
          grant(item.conn, longint'(item.used), cycle + longint'($urandom_range(
                reopen_max, reopen_min)));
        end
      end
    endfunction

    // A connection that is enabled, has work, is not blocked and has window must get a job
    // before the others have taken more than the bound.
    function void check_waits();
      longint bound;
      bound = wait_bound();
      if (bound > wait_bound_max) wait_bound_max = bound;
      foreach (active[position]) begin
        int unsigned index;
        conn_model state;
        bit ready;
        index = active[position];
        state = conn[index];
        if (state.paused_until != 0 && state.paused_until <= cycle &&
            state.paused_credit != 0) begin
          grant(index, state.paused_credit, cycle);
          state.paused_credit = 0;
        end
        ready = state.enabled && !state.fenced && state.work_sent && !state.blocked_sent &&
            state.window > state.reserved && state.backlog > 0;
        if (!ready) begin
          state.waiting = 1'b0;
        end else if (!state.waiting) begin
          state.waiting = 1'b1;
          state.wait_start = total_jobs;
        end else begin
          if (total_jobs - state.wait_start > bound) begin
            fail($sformatf(
                 "connection %0d waited %0d jobs of others, bound %0d",
                 index,
                 total_jobs - state.wait_start,
                 bound
                 ));
            state.waiting = 1'b0;
          end
        end
      end
    endfunction
  endclass

endpackage
