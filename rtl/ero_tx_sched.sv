// Transmit scheduler: deficit round-robin over the connections, cutting segment jobs.
module ero_tx_sched
  import ero_pkg::*;
#(
    parameter int CONNS = 1024,
    parameter int JOBS = 64,  // jobs out and not yet done
    parameter int COUNT_W = 32,  // running sums of window and deficit, modulo 2**COUNT_W
    localparam int CONN_W = $clog2(CONNS)
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic     i_cfg_valid,
    input cfg_wr_t  i_cfg,
    input glb_cfg_t i_glb,

    input  logic    i_txcr_valid,
    output logic    o_txcr_ready,
    input  credit_t i_txcr,

    input logic                 i_work_valid,
    input logic [CONN_ID_W-1:0] i_work_conn,

    input logic                 i_idle_valid,
    input logic [CONN_ID_W-1:0] i_idle_conn,

    input logic                 i_block_valid,
    input logic [CONN_ID_W-1:0] i_block_conn,
    input logic                 i_block,

    output logic                 o_job_valid,
    input  logic                 i_job_ready,
    output logic [CONN_ID_W-1:0] o_job_conn,
    output logic [         15:0] o_job_bytes,

    input logic                 i_done_valid,
    input logic [CONN_ID_W-1:0] i_done_conn,
    input logic [         15:0] i_done_max,
    input logic [         15:0] i_done_used,

    // Fence bus
    input  fence_cmd_t i_fence,
    output logic       o_fence_ack,

    output logic o_init_done
);

  localparam logic [COUNT_W-1:0] CAP_MARGIN = TXS_MIN_JOB - 1;
  localparam int QUANTUM_MIN = 64;
  localparam int JOBS_W = $clog2(JOBS + 1);
  localparam int SWEEP_W = $clog2(CONNS + 1);
  localparam int Q_W = 20;  // weight times quantum
  localparam int SOURCES = 4;  // events that can add a connection to the list in one cycle

  typedef struct packed {
    logic               fresh;    // the next visit starts with exactly one quantum
    logic [COUNT_W-1:0] reserve;  // bytes of all jobs issued
    logic [COUNT_W-1:0] base;     // deficit left minus the slack sum
  } deficit_t;

  typedef struct packed {
    logic [3:0]  weight;
    logic [15:0] mss;
  } conn_cfg_t;

  // INIT SWEEP
  logic init_r;
  logic [SWEEP_W-1:0] sweep_r;
  logic sweep;
  logic [CONN_W-1:0] sweep_conn;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      init_r  <= 1'b1;
      sweep_r <= '0;
    end else if (init_r) begin
      sweep_r <= sweep_r + 1'b1;
      init_r  <= sweep_r != SWEEP_W'(CONNS - 1);
    end
  end

  assign sweep = init_r;
  assign sweep_conn = CONN_W'(sweep_r);
  assign o_init_done = !init_r;

  // Decisions read in phase 0 and credits and dones in phase 1.
  logic phase_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || init_r) begin
      phase_r <= 1'b0;
    end else begin
      phase_r <= !phase_r;
    end
  end

  // EVENTS
  // Every event port is registered first, and all state changes from the registered copy.
  logic cfg_valid_r;
  logic [CONN_W-1:0] cfg_conn_r;
  logic cfg_enable_r;
  conn_cfg_t cfg_fields_r;
  logic work_valid_r;
  logic [CONN_W-1:0] work_conn_r;
  logic idle_valid_r;
  logic [CONN_W-1:0] idle_conn_r;
  logic block_valid_r;
  logic [CONN_W-1:0] block_conn_r;
  logic block_r;
  logic [15:0] quantum_r;

  // From its mark a connection takes no job, no work and no window. The drop zeroes its window
  // and deficit once it is off the list, as a disable does.
  logic enable_now;
  logic mark_valid;
  logic [CONN_W-1:0] mark_conn;
  logic [CONNS-1:0] fenced;
  logic [CONN_W-1:0] drop_conn;
  logic drop_free;
  logic fence_clear;

  ero_tx_sched_events #(
      .CONNS      (CONNS),
      .QUANTUM_MIN(QUANTUM_MIN)
  ) u_events (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_init       (init_r),
      .i_cfg_valid  (i_cfg_valid),
      .i_cfg        (i_cfg),
      .i_glb        (i_glb),
      .i_work_valid (i_work_valid),
      .i_work_conn  (i_work_conn),
      .i_idle_valid (i_idle_valid),
      .i_idle_conn  (i_idle_conn),
      .i_block_valid(i_block_valid),
      .i_block_conn (i_block_conn),
      .i_block      (i_block),
      .i_fence      (i_fence),
      .o_cfg_valid  (cfg_valid_r),
      .o_cfg_conn   (cfg_conn_r),
      .o_cfg_enable (cfg_enable_r),
      .o_cfg_weight (cfg_fields_r.weight),
      .o_cfg_mss    (cfg_fields_r.mss),
      .o_work_valid (work_valid_r),
      .o_work_conn  (work_conn_r),
      .o_idle_valid (idle_valid_r),
      .o_idle_conn  (idle_conn_r),
      .o_block_valid(block_valid_r),
      .o_block_conn (block_conn_r),
      .o_block      (block_r),
      .o_quantum    (quantum_r),
      .i_enable     (enable_now),
      .o_mark_valid (mark_valid),
      .o_mark_conn  (mark_conn),
      .o_fenced     (fenced),
      .o_drop_conn  (drop_conn),
      .i_drop_free  (drop_free),
      .o_clear      (fence_clear),
      .o_fence_ack  (o_fence_ack)
  );

  // PIPELINE REGISTERS
  logic r_valid_r;
  logic [CONN_W-1:0] r_conn_r;
  logic deficit_we;
  logic d_valid_r;
  logic [CONN_W-1:0] d_conn_r;
  logic d_killed_r;
  logic d_first_r;
  logic [COUNT_W-1:0] d_window_r;
  logic [COUNT_W-1:0] d_deficit_r;
  logic [COUNT_W-1:0] d_reserve_r;
  logic [COUNT_W-1:0] d_base_r;
  logic [Q_W-1:0] d_quantum_r;
  logic [15:0] d_mss_r;
  logic [16:0] d_mss_twice_r;
  logic [16:0] d_mss_beat_r;  // MSS plus TXS_MIN_JOB

  // CONNECTION FLAGS
  // A credit wakes a connection in phase 0 and a done in phase 1, one cycle after its write, so
  // no more than four connections join in a cycle.
  logic credit_wake;
  logic [CONN_W-1:0] credit_wake_conn;
  logic slack_wake;
  logic [CONN_W-1:0] slack_wake_conn;
  logic slack_wake_r;
  logic [CONN_W-1:0] slack_wake_conn_r;
  logic wake_valid;
  logic [CONN_W-1:0] wake_conn;
  logic disable_now;
  logic [SOURCES-1:0] join_push;
  logic [CONN_W-1:0] source_conn[SOURCES];
  logic went_dry;
  logic left_list;
  logic read_stale;
  logic drop_queued;
  logic d_enabled;
  logic d_work;
  logic d_blocked;
  logic [CONNS-1:0] enabled;
  logic [CONNS-1:0] queued;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slack_wake_r <= 1'b0;
    end else begin
      slack_wake_r <= slack_wake;
    end
    slack_wake_conn_r <= slack_wake_conn;
  end

  assign wake_valid = phase_r ? slack_wake_r : credit_wake;
  assign wake_conn  = phase_r ? slack_wake_conn_r : credit_wake_conn;

  ero_tx_sched_flags #(
      .CONNS  (CONNS),
      .SOURCES(SOURCES)
  ) u_flags (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_cfg_valid      (cfg_valid_r),
      .i_cfg_conn       (cfg_conn_r),
      .i_cfg_enable     (cfg_enable_r),
      .i_work_valid     (work_valid_r),
      .i_work_conn      (work_conn_r),
      .i_idle_valid     (idle_valid_r),
      .i_idle_conn      (idle_conn_r),
      .i_block_valid    (block_valid_r),
      .i_block_conn     (block_conn_r),
      .i_block          (block_r),
      .i_wake_valid     (wake_valid),
      .i_wake_conn      (wake_conn),
      .i_mark_valid     (mark_valid),
      .i_mark_conn      (mark_conn),
      .i_fenced         (fenced),
      .i_decide_conn    (d_conn_r),
      .i_went_dry       (went_dry),
      .i_left           (left_list),
      .i_deficit_written(deficit_we && !sweep),
      .i_clear          (fence_clear),
      .i_clear_conn     (drop_conn),
      .i_read_conn      (r_conn_r),
      .o_read_stale     (read_stale),
      .o_clear_queued   (drop_queued),
      .o_disable        (disable_now),
      .o_enable         (enable_now),
      .o_join_push      (join_push),
      .o_join_conn      (source_conn),
      .o_decide_open    (d_enabled),
      .o_decide_work    (d_work),
      .o_decide_blocked (d_blocked),
      .o_enabled        (enabled),
      .o_queued         (queued)
  );

  // ENTRY QUEUE AND ACTIVE LIST
  logic join_valid;
  logic join_pop;
  logic [CONN_W-1:0] join_conn;
  logic [SWEEP_W-1:0] join_count;
  logic list_pop;
  logic list_push;
  logic [CONN_W-1:0] list_push_conn;
  logic [CONN_W-1:0] list_head;
  logic [CONN_W-1:0] list_second;
  logic [SWEEP_W-1:0] list_count;

  ero_tx_sched_join #(
      .CONNS(CONNS),
      .PORTS(SOURCES)
  ) u_join (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_push     (join_push),
      .i_push_conn(source_conn),
      .o_valid    (join_valid),
      .i_pop      (join_pop),
      .o_conn     (join_conn),
      .o_count    (join_count)
  );

  ero_tx_sched_list #(
      .CONNS(CONNS)
  ) u_list (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_pop      (list_pop),
      .i_push     (list_push),
      .i_push_conn(list_push_conn),
      .o_head     (list_head),
      .o_second   (list_second),
      .o_count    (list_count)
  );

  // CREDIT AND SLACK SUMS
  logic sums_read;
  logic [CONN_W-1:0] sums_read_conn;
  logic [COUNT_W-1:0] credit_sum;
  logic [COUNT_W-1:0] slack_sum;
  logic credit_fifo_ready;
  logic done_taken;

  ero_tx_sched_sums #(
      .CONNS  (CONNS),
      .JOBS   (JOBS),
      .COUNT_W(COUNT_W)
  ) u_sums (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_phase           (phase_r),
      .i_sweep           (sweep),
      .i_sweep_conn      (sweep_conn),
      .i_open            (enabled & ~fenced),
      .i_credit_valid    (i_txcr_valid && o_txcr_ready),
      .o_credit_ready    (credit_fifo_ready),
      .i_credit          (i_txcr),
      .i_done_valid      (i_done_valid && !init_r),
      .o_done_ready      (),
      .i_done_conn       (i_done_conn[CONN_W-1:0]),
      .i_done_slack      (i_done_max - i_done_used),
      .o_done_taken      (done_taken),
      .i_clear           (disable_now || fence_clear),
      .i_clear_conn      (disable_now ? cfg_conn_r : drop_conn),
      .i_read            (sums_read),
      .i_read_conn       (sums_read_conn),
      .o_credit_sum      (credit_sum),
      .o_slack_sum       (slack_sum),
      .o_credit_wake     (credit_wake),
      .o_credit_wake_conn(credit_wake_conn),
      .o_slack_wake      (slack_wake),
      .o_slack_wake_conn (slack_wake_conn)
  );

  assign o_txcr_ready = credit_fifo_ready && !init_r;

  // DECISION PIPELINE
  // Read in phase 0, sum in phase 1, decide in the next phase 0 together with the read of the
  // next decision. The deficit entry is written by the decision alone.
  logic read_valid;
  logic [CONN_W-1:0] read_conn;
  deficit_t deficit_rdata;
  conn_cfg_t cfg_rdata;
  logic [CONN_W-1:0] deficit_waddr;
  deficit_t deficit_wdata;
  logic cfg_we;
  logic [CONN_W-1:0] cfg_waddr;
  conn_cfg_t cfg_wdata;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      r_valid_r <= 1'b0;
    end else if (!phase_r) begin
      r_valid_r <= read_valid;
    end
    if (!phase_r) begin
      r_conn_r <= read_conn;
    end
  end

  assign sums_read = read_valid;
  assign sums_read_conn = read_conn;

  ero_ram_1r1w #(
      .DEPTH(CONNS),
      .WIDTH($bits(deficit_t))
  ) u_deficit_table (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_re   (read_valid),
      .i_raddr(read_conn),
      .o_rdata(deficit_rdata),
      .i_we   (deficit_we),
      .i_waddr(deficit_waddr),
      .i_wdata(deficit_wdata)
  );

  always_comb begin
    cfg_we = sweep || cfg_valid_r;
    cfg_waddr = sweep ? sweep_conn : cfg_conn_r;
    cfg_wdata = sweep ? '0 : cfg_fields_r;
  end

  ero_ram_1r1w #(
      .DEPTH(CONNS),
      .WIDTH($bits(conn_cfg_t))
  ) u_cfg_table (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_re   (read_valid),
      .i_raddr(read_conn),
      .o_rdata(cfg_rdata),
      .i_we   (cfg_we),
      .i_waddr(cfg_waddr),
      .i_wdata(cfg_wdata)
  );

  // SUM STAGE (phase 1)
  // The first decision of a visit takes the slack sum as it stands and keeps it, so slack that
  // dones return during the visit counts from the next visit on. That bounds a visit.
  logic deficit_fwd_r;
  deficit_t deficit_fwd_data_r;
  logic visit_open_r;
  logic [COUNT_W-1:0] visit_slack_r;
  deficit_t entry;
  logic [3:0] weight;
  logic [15:0] mss;
  logic [Q_W-1:0] quantum;
  logic [COUNT_W-1:0] quantum_cap;
  logic first;
  logic [COUNT_W-1:0] visit_slack;
  logic [COUNT_W-1:0] deficit_raw;
  logic [COUNT_W-1:0] deficit_avail;
  logic [COUNT_W-1:0] deficit_base;
  logic [COUNT_W-1:0] window_avail;
  logic killed;

  always_comb begin
    if (read_stale) begin
      entry = '{fresh: 1'b1, reserve: '0, base: '0};
    end else if (deficit_fwd_r) begin
      entry = deficit_fwd_data_r;
    end else begin
      entry = deficit_rdata;
    end

    weight = (cfg_rdata.weight == '0) ? 4'd1 : cfg_rdata.weight;
    mss = (cfg_rdata.mss == '0) ? 16'd1 : cfg_rdata.mss;
    // Weight times base quantum as four shifted terms, the weight being four bits
    quantum = '0;
    for (int bit_index = 0; bit_index < 4; bit_index++) begin
      if (weight[bit_index]) begin
        quantum = quantum + (Q_W'(quantum_r) << bit_index);
      end
    end
    quantum_cap = COUNT_W'(quantum) + CAP_MARGIN;

    first = !visit_open_r || entry.fresh;
    visit_slack = first ? slack_sum : visit_slack_r;
    // The cap test subtracts the margin from the deficit instead of adding it to the quantum,
    // so the product of weight and quantum is not followed by a second adder.
    deficit_raw = entry.base + visit_slack;
    if (entry.fresh) begin
      deficit_avail = COUNT_W'(quantum);
      deficit_base  = COUNT_W'(quantum) - slack_sum;
    end else if (first && deficit_raw > CAP_MARGIN &&
                 deficit_raw - CAP_MARGIN > COUNT_W'(quantum)) begin
      deficit_avail = quantum_cap;
      deficit_base  = quantum_cap - slack_sum;
    end else begin
      deficit_avail = deficit_raw;
      deficit_base  = entry.base;
    end
    window_avail = credit_sum + slack_sum - entry.reserve;

    // A disable now would clear the tables under this snapshot.
    killed = cfg_valid_r && !cfg_enable_r && cfg_conn_r == r_conn_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      d_valid_r <= 1'b0;
    end else if (phase_r) begin
      d_valid_r <= r_valid_r;
    end
    if (phase_r) begin
      d_conn_r <= r_conn_r;
      d_killed_r <= killed;
      d_first_r <= first;
      d_window_r <= window_avail;
      d_deficit_r <= deficit_avail;
      d_reserve_r <= entry.reserve;
      d_base_r <= deficit_base;
      d_quantum_r <= quantum;
      d_mss_r <= mss;
      d_mss_twice_r <= {mss, 1'b0};
      d_mss_beat_r <= 17'(mss) + 17'(TXS_MIN_JOB);
    end
    if (phase_r && r_valid_r && first) begin
      visit_slack_r <= slack_sum;
    end
  end

  // DECIDE STAGE (phase 0)
  logic d_active;
  logic d_wake;
  logic window_spent;
  logic rotate_after;
  logic requeue;
  logic [15:0] job_bytes;
  logic out_free;
  logic [JOBS_W-1:0] in_flight_r;
  txs_action_e action;
  logic rotate;
  logic alone;

  assign d_active = d_valid_r && !phase_r;
  assign d_wake = (credit_wake && credit_wake_conn == d_conn_r) ||
      (slack_wake && slack_wake_conn == d_conn_r);
  assign out_free = !o_job_valid && int'(in_flight_r) < JOBS;
  assign alone = list_count == SWEEP_W'(1);

  ero_tx_sched_decide #(
      .COUNT_W(COUNT_W)
  ) u_decide (
      .i_active      (d_active),
      .i_enabled     (d_enabled),
      .i_killed      (d_killed_r),
      .i_work        (d_work),
      .i_blocked     (d_blocked),
      .i_wake        (d_wake),
      .i_out_free    (out_free),
      .i_window      (d_window_r),
      .i_deficit     (d_deficit_r),
      .i_mss         (d_mss_r),
      .i_mss_twice   (d_mss_twice_r),
      .i_mss_beat    (d_mss_beat_r),
      .o_action      (action),
      .o_job_bytes   (job_bytes),
      .o_window_spent(window_spent),
      .o_rotate_after(rotate_after)
  );

  // LIST UPDATE
  // A job that spends the window while more window arrives ends the visit without a new quantum,
  // so a trickle of small credits cannot stretch one visit. A move to the tail of the only entry
  // keeps it at the head with a new visit.
  always_comb begin
    rotate = action == TXS_ROTATE || (action == TXS_JOB && rotate_after);
    requeue = action == TXS_JOB && window_spent && d_wake;
    list_pop = 1'b0;
    list_push = 1'b0;
    list_push_conn = d_conn_r;
    join_pop = 1'b0;
    if (!phase_r) begin
      list_pop = action inside {TXS_REMOVE, TXS_REMOVE_IDLE, TXS_REMOVE_DRY} ||
          (action == TXS_JOB && window_spent && !d_wake) || ((rotate || requeue) && !alone);
      list_push = (rotate || requeue) && !alone;
    end else if (join_valid) begin
      join_pop = 1'b1;
      list_push = 1'b1;
      list_push_conn = join_conn;
    end
  end

  always_comb begin
    read_valid = 1'b0;
    read_conn  = list_head;
    if (!phase_r) begin
      if (list_pop) begin
        read_valid = list_count > SWEEP_W'(1) || list_push;
        read_conn  = list_second;
      end else begin
        read_valid = list_count != '0;
      end
    end
  end

  // DEFICIT WRITE
  always_comb begin
    deficit_we = sweep;
    deficit_waddr = sweep ? sweep_conn : d_conn_r;
    deficit_wdata = '{fresh: 1'b1, reserve: '0, base: '0};
    if (!sweep) begin
      case (action)
        TXS_REMOVE_IDLE: begin
          deficit_we = 1'b1;
          deficit_wdata = '{fresh: 1'b1, reserve: d_reserve_r, base: d_base_r};
        end
        TXS_ROTATE: begin
          deficit_we = 1'b1;
          deficit_wdata = '{
              fresh: 1'b0,
              reserve: d_reserve_r,
              base: d_base_r + COUNT_W'(d_quantum_r)
          };
        end
        TXS_JOB: begin
          deficit_we = 1'b1;
          deficit_wdata = '{
              fresh: 1'b0,
              reserve: d_reserve_r + COUNT_W'(job_bytes),
              base: d_base_r - COUNT_W'(job_bytes) + (rotate_after ? COUNT_W'(d_quantum_r) : '0)
          };
        end
        default: ;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    deficit_fwd_r <= deficit_we && deficit_waddr == read_conn;
    deficit_fwd_data_r <= deficit_wdata;
  end

  // VISIT
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      visit_open_r <= 1'b0;
    end else if (d_active) begin
      if (action == TXS_JOB) begin
        visit_open_r <= !rotate_after && !window_spent;
      end else if (action != TXS_HOLD || d_killed_r) begin
        visit_open_r <= 1'b0;
      end
    end
  end

  // LIST EXITS
  assign went_dry  = action == TXS_REMOVE_DRY || (action == TXS_JOB && window_spent && !d_wake);
  assign left_list = list_pop && !list_push;

  // JOB OUTPUT
  logic job_valid_r;
  logic [CONN_W-1:0] job_conn_r;
  logic [15:0] job_bytes_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      job_valid_r <= 1'b0;
      in_flight_r <= '0;
    end else begin
      if (action == TXS_JOB) begin
        job_valid_r <= 1'b1;
      end else if (i_job_ready) begin
        job_valid_r <= 1'b0;
      end
      in_flight_r <= in_flight_r + JOBS_W'(action == TXS_JOB) - JOBS_W'(done_taken);
    end
    if (action == TXS_JOB) begin
      job_conn_r  <= d_conn_r;
      job_bytes_r <= job_bytes;
    end
  end

  assign o_job_valid = job_valid_r;
  always_comb begin
    o_job_conn = '0;
    o_job_conn[CONN_W-1:0] = job_conn_r;
  end
  assign o_job_bytes = job_bytes_r;

  // WINDOW DROP
  // No decision of the connection may be in flight, and a disable takes the clear port first.
  assign drop_free = !drop_queued && !(r_valid_r && r_conn_r == drop_conn) &&
      !(d_valid_r && d_conn_r == drop_conn) && !disable_now;

  // ASSERTIONS
`ifndef SYNTHESIS
  localparam logic [COUNT_W-1:0] SIGN = {1'b1, {(COUNT_W - 1) {1'b0}}};

  a_job_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_job_valid && !i_job_ready |=> o_job_valid && $stable(
      o_job_conn
  ) && $stable(
      o_job_bytes
  ));

  a_job_not_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_job_valid |-> o_job_bytes != '0);

  // No overdraw: a job never exceeds the window or the deficit left, and neither goes negative.
  a_window_not_negative :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      d_active && !d_killed_r |-> (d_window_r & SIGN) == '0);

  a_deficit_not_negative :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      d_active && !d_killed_r |-> (d_deficit_r & SIGN) == '0);

  a_job_within_limits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      action == TXS_JOB |-> job_bytes != '0 && COUNT_W'(job_bytes) <= d_window_r &&
      COUNT_W'(job_bytes) <= d_deficit_r && job_bytes <= d_mss_r);

  a_job_enabled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      action == TXS_JOB |-> d_enabled && d_work && !d_blocked);

  // A decision from the cycle after a mark on is never a job of the marked connection.
  a_no_job_after_mark :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      action == TXS_JOB |-> !fenced[d_conn_r] && !(mark_valid && mark_conn == d_conn_r));

  a_drop_clears_off_list :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      fence_clear |-> !queued[drop_conn] && !(d_active && d_conn_r == drop_conn));

  a_queued_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $countones(
      queued
  ) == int'(list_count) + int'(join_count));

  a_in_flight_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(in_flight_r) <= JOBS);

  a_done_used :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_done_valid |-> i_done_used <= i_done_max);

  a_done_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) done_taken |-> in_flight_r != '0);

  a_event_conn_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (!i_cfg_valid || int'(i_cfg.conn) < CONNS) && (!i_work_valid || int'(i_work_conn) < CONNS) &&
      (!i_idle_valid || int'(i_idle_conn) < CONNS) &&
      (!i_block_valid || int'(i_block_conn) < CONNS) &&
      (!i_done_valid || int'(i_done_conn) < CONNS) && (!o_job_valid || int'(o_job_conn) < CONNS));

  a_no_ready_in_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) init_r |-> !o_txcr_ready);

  a_no_events_in_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      init_r |-> !i_cfg_valid && !i_work_valid && !i_idle_valid && !i_block_valid &&
      !i_done_valid);

  // Progress: a visit starts with at most one quantum and 63 bytes, and every job that does not
  // end it takes a whole MSS, so a visit makes at most (quantum + 63) / MSS + 1 jobs.
  a_visit_start_capped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      d_active && d_first_r && !d_killed_r |->
      d_deficit_r <= COUNT_W'(d_quantum_r) + CAP_MARGIN);

  a_staying_job_is_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      action == TXS_JOB && !rotate_after && !window_spent |-> job_bytes == d_mss_r);

  a_head_decided :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      d_active |-> d_conn_r == list_head && list_count != '0);
`endif

endmodule
