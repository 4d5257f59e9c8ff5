// Connection picker, drain state and read lengths.
module ero_place_pick
  import ero_pkg::*;
  import ero_place_pkg::*;
#(
    parameter int CONNS = 1024,
    parameter int HOLD_SLOTS = 32,
    parameter int CTL_BEATS = 8,  // control beat FIFO in the unpacker
    parameter int EXQ_DEPTH = 64,  // exception queue FIFO in the unpacker
    parameter int CTL_READ_MAX = 256,
    localparam int CONN_W = $clog2(CONNS),
    localparam int HOLD_COUNT_W = $clog2(HOLD_SLOTS + 1)
) (
    input logic     i_clk,
    input logic     i_rst_n,
    input logic     i_run,
    input glb_cfg_t i_glb,

    // Init sweep and configuration
    input  logic                 i_init_valid,
    input  logic    [CONN_W-1:0] i_init_index,
    input  logic                 i_cfg_valid,
    input  cfg_wr_t              i_cfg,
    output logic                 o_fresh_valid,
    output logic    [CONN_W-1:0] o_fresh_conn,
    output logic                 o_flush_valid,
    output logic    [CONN_W-1:0] o_flush_conn,
    output logic    [ CONNS-1:0] o_inactive,     // disabled or faulted

    // Fence marks, and the state that quiesce and sweep wait on
    input  logic                          i_mark_valid,
    input  logic [CONN_W-1:0]             i_mark_conn,
    output logic [ CONNS-1:0]             o_fenced,       // faulted or marked since the last enable
    output logic [ CONNS-1:0]             o_busy,         // a control read or a data pick in flight
    output logic [ CONNS-1:0]             o_ext_pending,
    output logic [       1:0]             o_stage_valid,
    output logic [       1:0][CONN_W-1:0] o_stage_conn,

    // Drain side of the receive buffer
    input  logic      [ CONNS-1:0] i_rdy_data,
    input  logic      [ CONNS-1:0] i_rdy_ctl,
    output logic                   o_stat_valid,
    output logic      [CONN_W-1:0] o_stat_conn,
    input  logic                   i_stat_valid,
    input  rxb_stat_t              i_stat,
    output logic                   o_need_valid,
    output rxb_need_t              o_need,

    // Control reads, taken by the buffer in the cycle they are offered, and the credit of the
    // unpacker's beat FIFO
    output logic        o_ctl_rd_valid,
    input  logic        i_ctl_rd_ready,
    output rxb_rd_req_t o_ctl_rd,
    output logic        o_ctl_coming,
    output logic        o_ctl_soon,
    input  logic        i_ctl_beat_pop,

    // Faults and blocks
    input logic [       1:0]             i_fault_valid,
    input logic [       1:0][CONN_W-1:0] i_fault_conn,
    input logic                          i_ext_set_valid,
    input logic [CONN_W-1:0]             i_ext_set_conn,
    input logic                          i_ext_clear_valid,
    input logic [CONN_W-1:0]             i_ext_clear_conn,
    input logic                          i_cap_set_valid,
    input logic [CONN_W-1:0]             i_cap_set_conn,
    input logic                          i_cap_clear_valid,
    input logic [CONN_W-1:0]             i_cap_clear_conn,

    // Held completions and exception queue space
    input logic [         HOLD_SLOTS-1:0]             i_hold_valid,
    input logic [         HOLD_SLOTS-1:0][CONN_W-1:0] i_hold_conn,
    input logic [$clog2(EXQ_DEPTH+1)-1:0]             i_exq_count,
    input logic                                       i_exq_release_valid,
    input logic [          RESERVE_W-1:0]             i_exq_release,

    // Control plans and state write-back
    output logic                 o_cplan_valid,
    input  logic                 i_cplan_ready,
    output cplan_t               o_cplan,
    input  logic    [       3:0] i_cplan_free,
    input  logic                 i_cstate_wr_valid,
    output logic                 o_cstate_wr_ready,
    input  logic    [CONN_W-1:0] i_cstate_wr_conn,
    input  cstate_t              i_cstate_wr,

    // Data picks and state write-back (0 planner, 1 descriptor handler), and the release of the
    // data list by the planner, the descriptor handler and the read issue
    output logic                        o_dpick_valid,
    output dpick_t                      o_dpick,
    input  logic      [2:0]             i_dpick_free,
    input  logic      [1:0]             i_dstate_wr_valid,
    output logic      [1:0]             o_dstate_wr_ready,
    input  logic      [1:0][CONN_W-1:0] i_dstate_wr_conn,
    input  dstate_t   [1:0]             i_dstate_wr,
    input  logic      [2:0]             i_dbusy_clear_valid,
    input  logic      [2:0][CONN_W-1:0] i_dbusy_clear_conn,
    input  logic      [1:0]             i_need_valid,
    output logic      [1:0]             o_need_ready,
    input  rxb_need_t [1:0]             i_need
);

  localparam int CTL_CREDIT_W = $clog2(CTL_BEATS + 1);
  localparam int EXQ_W = $clog2(EXQ_DEPTH + 1);

  function automatic logic [CONN_ID_W-1:0] wide_conn(input logic [CONN_W-1:0] narrow);
    logic [CONN_ID_W-1:0] wide;
    wide = '0;
    wide[CONN_W-1:0] = narrow;
    return wide;
  endfunction


  // CONNECTION VECTORS
  logic [CONNS-1:0] enabled_r;
  logic [CONNS-1:0] faulted_r;
  logic [CONNS-1:0] inflight_ctl_r;  // a control read whose end state is not yet written back
  logic [CONNS-1:0] parked_r;  // waits for exception queue room or a free hold slot
  logic [CONNS-1:0] busy_data_r;
  logic [CONNS-1:0] ext_pending_r;
  logic [CONNS-1:0] write_capped_r;
  logic [CONNS-1:0] active;
  logic [CONNS-1:0] ctl_req;
  logic [CONNS-1:0] data_req;

  assign active = enabled_r & ~faulted_r;
  assign o_inactive = ~active;
  assign ctl_req = (i_run && !i_init_valid) ? i_rdy_ctl & active & ~parked_r : '0;
  assign data_req = (i_run && !i_init_valid) ?
      i_rdy_data & active & ~busy_data_r & ~ext_pending_r & ~write_capped_r : '0;

  // PICK
  // Control goes first, and data gets every fourth pick while both wait.
  logic ctl_pick_valid;
  logic [CONN_W-1:0] ctl_pick_index;
  logic data_pick_valid;
  logic [CONN_W-1:0] data_pick_index;
  logic take_ctl;
  logic take_data;
  logic [1:0] ctl_streak_r;
  logic [1:0] ctl_inflight;
  logic [1:0] data_inflight;
  logic ctl_room;
  logic data_room;

  logic [CONN_W-1:0] pick_conn;
  logic p1_valid_r;
  list_e p1_list_r;
  logic [CONN_W-1:0] p1_conn_r;
  logic p2_asked_r;
  logic p2_valid_r;
  list_e p2_list_r;
  logic [CONN_W-1:0] p2_conn_r;
  logic [HOLD_COUNT_W-1:0] p2_hold_r;
  dstate_t p2_dstate_r;
  cstate_t p2_cstate_r;

  ero_rr_pick #(
      .N(CONNS)
  ) u_ctl_pick (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_req  (ctl_req),
      .i_take (take_ctl),
      .o_valid(ctl_pick_valid),
      .o_index(ctl_pick_index)
  );

  ero_rr_pick #(
      .N(CONNS)
  ) u_data_pick (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_req  (data_req),
      .i_take (take_data),
      .o_valid(data_pick_valid),
      .o_index(data_pick_index)
  );

  assign ctl_inflight = 2'(p1_valid_r && p1_list_r == LIST_CTL) +
      2'(p2_valid_r && p2_list_r == LIST_CTL);
  assign data_inflight = 2'(p1_valid_r && p1_list_r == LIST_DATA) +
      2'(p2_valid_r && p2_list_r == LIST_DATA);
  assign ctl_room = i_cplan_free > 4'(ctl_inflight);
  assign data_room = i_dpick_free > 3'(data_inflight);

  always_comb begin
    take_ctl  = 1'b0;
    take_data = 1'b0;
    if (ctl_pick_valid && ctl_room && !(data_pick_valid && data_room && ctl_streak_r == 2'd3)) begin
      take_ctl = 1'b1;
    end else if (data_pick_valid && data_room) begin
      take_data = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ctl_streak_r <= '0;
    end else if (take_data) begin
      ctl_streak_r <= '0;
    end else if (take_ctl && data_pick_valid && ctl_streak_r != 2'd3) begin
      ctl_streak_r <= ctl_streak_r + 1'b1;
    end
  end

  // STAGE 0: STATUS REQUEST AND STATE READ
  // The status and the state are asked for in the pick cycle, and a data pick is checked against
  // the live busy bits one cycle later. A status that returns for a dropped pick is ignored.
  // Control picks need no busy bit: their status is corrected for the reads of the connection
  // that it does not count yet, and a second read in flight takes its start state from the one
  // before it.
  assign pick_conn = take_ctl ? ctl_pick_index : data_pick_index;
  assign o_stat_valid = take_ctl || take_data;
  assign o_stat_conn = pick_conn;

  // STAGE 1: CHECK
  logic cstate_we;
  logic [CONN_W-1:0] cstate_waddr;
  cstate_t cstate_wdata;
  logic p1_go;
  logic p1_busy;
  dstate_t dstate_rdata;
  cstate_t cstate_rdata;
  cstate_t p1_cstate;
  logic take_hit_r;
  cstate_t take_wdata_r;
  logic [HOLD_COUNT_W-1:0] p1_hold;

  assign p1_busy = (p1_list_r == LIST_DATA) && busy_data_r[p1_conn_r];
  assign p1_go   = p1_valid_r && !p1_busy && active[p1_conn_r];

  always_comb begin
    p1_hold = '0;
    for (int slot = 0; slot < HOLD_SLOTS; slot++) begin
      p1_hold += HOLD_COUNT_W'(i_hold_valid[slot] && i_hold_conn[slot] == p1_conn_r);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      p1_valid_r <= 1'b0;
      p2_asked_r <= 1'b0;
      p2_valid_r <= 1'b0;
    end else begin
      p1_valid_r <= take_ctl || take_data;
      p2_asked_r <= p1_valid_r;
      p2_valid_r <= p1_go;
    end
  end

  // A control state written back while it is read, or one cycle later, is taken from the write.
  assign p1_cstate = take_hit_r ? take_wdata_r : cstate_rdata;

  always_ff @(posedge i_clk) begin
    p1_list_r    <= take_ctl ? LIST_CTL : LIST_DATA;
    p1_conn_r    <= pick_conn;
    p2_list_r    <= p1_list_r;
    p2_conn_r    <= p1_conn_r;
    p2_hold_r    <= p1_hold;
    p2_dstate_r  <= dstate_rdata;
    p2_cstate_r  <= (cstate_we && cstate_waddr == p1_conn_r) ? cstate_wdata : p1_cstate;
    take_hit_r   <= cstate_we && cstate_waddr == pick_conn;
    take_wdata_r <= cstate_wdata;
  end

  // STATE RAMS
  // Sweep and fresh state after an enable go first, then the planner, then the descriptor
  // handler.
  logic fresh_valid_r;
  logic [CONN_W-1:0] fresh_conn_r;
  logic state_override;
  logic [CONN_W-1:0] state_override_conn;
  logic dstate_we;
  logic [CONN_W-1:0] dstate_waddr;
  dstate_t dstate_wdata;

  assign o_fresh_valid = fresh_valid_r;
  assign o_fresh_conn = fresh_conn_r;
  assign state_override = i_init_valid || fresh_valid_r;
  assign state_override_conn = i_init_valid ? i_init_index : fresh_conn_r;
  assign o_dstate_wr_ready[0] = !state_override;
  assign o_dstate_wr_ready[1] = !state_override && !i_dstate_wr_valid[0];
  assign o_cstate_wr_ready = !state_override;

  always_comb begin
    dstate_we = 1'b1;
    dstate_waddr = state_override_conn;
    dstate_wdata = '0;
    if (state_override) begin
      dstate_wdata = '0;
    end else if (i_dstate_wr_valid[0]) begin
      dstate_waddr = i_dstate_wr_conn[0];
      dstate_wdata = i_dstate_wr[0];
    end else if (i_dstate_wr_valid[1]) begin
      dstate_waddr = i_dstate_wr_conn[1];
      dstate_wdata = i_dstate_wr[1];
    end else begin
      dstate_we = 1'b0;
    end
  end

  assign cstate_we = state_override || i_cstate_wr_valid;
  assign cstate_waddr = state_override ? state_override_conn : i_cstate_wr_conn;
  assign cstate_wdata = state_override ? '0 : i_cstate_wr;

  ero_ram_1r1w #(
      .DEPTH(CONNS),
      .WIDTH($bits(dstate_t))
  ) u_dstate (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_re   (take_data),
      .i_raddr(pick_conn),
      .o_rdata(dstate_rdata),
      .i_we   (dstate_we),
      .i_waddr(dstate_waddr),
      .i_wdata(dstate_wdata)
  );

  ero_ram_1r1w #(
      .DEPTH(CONNS),
      .WIDTH($bits(cstate_t))
  ) u_cstate (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_re   (take_ctl),
      .i_raddr(pick_conn),
      .o_rdata(cstate_rdata),
      .i_we   (cstate_we),
      .i_waddr(cstate_waddr),
      .i_wdata(cstate_wdata)
  );

  // STAGE 2: CONTROL READ LENGTH
  // A read holds room in the exception queue for the beats of the longest read and two more
  // record ends, which covers raw records of 64 bytes and more. Shorter raw records can need
  // more, and the unpacker then waits for the queue. While the queue lacks room, a read stops at
  // the end of the record whose type is known, and at a record start it takes a response
  // capsule's length or only the record header. A connection inside a raw record waits.
  localparam logic [READ_LEN_W-1:0] READ_MAX = READ_LEN_W'(CTL_READ_MAX);

  logic [CTL_CREDIT_W-1:0] ctl_reserved_r;
  logic [RESERVE_W:0] exq_reserved_r;
  logic [EXQ_W+1:0] exq_used;
  logic [READ_LEN_W-1:0] ctl_avail;
  logic [READ_LEN_W-1:0] normal_len;
  logic [RESERVE_W-1:0] normal_reserve;
  logic normal_ok;
  logic [READ_LEN_W-1:0] limited_len;
  logic limited_skip;
  logic [READ_LEN_W-1:0] ctl_len;
  logic [RESERVE_W-1:0] ctl_reserve;
  logic ctl_go;
  logic [6:0] carry_len;
  logic [6:0] carry_head;
  logic [7:0] carry_type;
  logic [7:0] carry_flags;
  logic [15:0] carry_icd;
  logic [LONG_W-1:0] sqe_total;
  logic hold_ok;
  logic ctl_fifo_ready;
  logic ctl_credit_ok;

  // The carry is read as 128 bytes, so an index past its end reads zero.
  function automatic logic [7:0] carry_byte(input logic [8*CARRY_BYTES-1:0] carry,
                                            input logic [6:0] index);
    logic [8*128-1:0] padded;
    padded = {{(8 * (128 - CARRY_BYTES)) {1'b0}}, carry};
    return padded[8*index+:8];
  endfunction

  function automatic logic [READ_LEN_W-1:0] min_len(input logic [LONG_W-1:0] a,
                                                    input logic [READ_LEN_W-1:0] b);
    return (a < LONG_W'(b)) ? READ_LEN_W'(a) : b;
  endfunction

  // The status counts the reads taken up to its own cycle. Reads of the same connection taken in
  // that cycle and the next are subtracted, which may take off one read too many but never too
  // few.
  logic go_d1_r;
  logic go_d2_r;
  logic [CONN_W-1:0] go_d1_conn_r;
  logic [CONN_W-1:0] go_d2_conn_r;
  logic [READ_LEN_W-1:0] go_d1_len_r;
  logic [READ_LEN_W-1:0] go_d2_len_r;
  logic [CREDIT_W-1:0] uncounted;
  logic [CREDIT_W-1:0] ctl_unread;
  logic ctl_some;

  assign uncounted = ((go_d1_r && go_d1_conn_r == p2_conn_r) ? CREDIT_W'(go_d1_len_r) : '0) +
      ((go_d2_r && go_d2_conn_r == p2_conn_r) ? CREDIT_W'(go_d2_len_r) : '0);
  assign ctl_unread = (i_stat.ctl_bytes > uncounted) ? i_stat.ctl_bytes - uncounted : '0;
  assign ctl_some = i_stat.ctl_bytes > uncounted;
  assign ctl_avail = (ctl_unread > CREDIT_W'(READ_MAX)) ? READ_MAX : READ_LEN_W'(ctl_unread);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      go_d1_r <= 1'b0;
      go_d2_r <= 1'b0;
    end else begin
      go_d1_r <= ctl_go;
      go_d2_r <= go_d1_r;
    end
    go_d1_conn_r <= p2_conn_r;
    go_d1_len_r  <= ctl_len;
    go_d2_conn_r <= go_d1_conn_r;
    go_d2_len_r  <= go_d1_len_r;
  end
  assign exq_used = (EXQ_W + 2)'(i_exq_count) + (EXQ_W + 2)'(exq_reserved_r);

  assign normal_len = ctl_avail;
  assign normal_reserve = beats_of(READ_MAX) + RESERVE_W'(2);
  assign normal_ok = exq_used + (EXQ_W + 2)'(normal_reserve) <= (EXQ_W + 2)'(EXQ_DEPTH);

  assign carry_len = p2_cstate_r.carry_len;
  assign carry_head = 7'(CARRY_BYTES) - carry_len;
  assign carry_type = carry_byte(p2_cstate_r.carry, carry_head);
  assign carry_flags = carry_byte(p2_cstate_r.carry, carry_head + 7'd1);
  assign carry_icd = {
    carry_byte(p2_cstate_r.carry, carry_head + 7'd3),
    carry_byte(p2_cstate_r.carry, carry_head + 7'd2)
  };
  assign sqe_total = LONG_W'(REC_SQE_BYTES) + LONG_W'(carry_icd) +
      (carry_flags[RF_TRAILER] ? LONG_W'(TRAILER_BYTES) : '0);

  // The limit of a read without exception queue room comes from the state alone, so the status
  // only meets it in the last minimum. At a record start with one free beat the read takes a
  // whole response capsule, which needs at most that beat: a raw record that starts in it either
  // ends there or is carried.
  logic [LONG_W-1:0] limited_cap;
  logic one_ok;

  assign one_ok = exq_used + (EXQ_W + 2)'(1) <= (EXQ_W + 2)'(EXQ_DEPTH);

  always_comb begin
    limited_skip = 1'b0;
    limited_cap  = '0;
    if (p2_cstate_r.in_long) begin
      limited_skip = p2_cstate_r.long_raw;
      limited_cap  = p2_cstate_r.long_remain - LONG_W'(carry_len);
    end else if (carry_len == '0) begin
      limited_cap = one_ok ? LONG_W'(REC_CQE_BYTES) : LONG_W'(REC_HDR_BYTES);
    end else if (carry_type == REC_CQE || carry_type == REC_R2T) begin
      limited_cap = LONG_W'(REC_CQE_BYTES) - LONG_W'(carry_len);
    end else if (carry_type == REC_SQE) begin
      if (carry_len >= 7'(REC_HDR_BYTES)) begin
        limited_cap = sqe_total - LONG_W'(carry_len);
      end else begin
        limited_cap = LONG_W'(REC_HDR_BYTES) - LONG_W'(carry_len);
      end
    end else begin
      limited_skip = 1'b1;
    end
  end

  assign limited_len = min_len(limited_cap, ctl_avail);
  assign ctl_len = normal_ok ? normal_len : limited_len;
  assign ctl_reserve = normal_ok ? normal_reserve :
      (!p2_cstate_r.in_long && carry_len == '0 && one_ok) ? RESERVE_W'(1) : '0;
  assign hold_ok = (i_glb.hold_cap == '0) || (7'(p2_hold_r) < i_glb.hold_cap);
  // Credit is checked for the longest read, which keeps the status off this path.
  assign ctl_credit_ok = (CTL_CREDIT_W + 1)'(ctl_reserved_r) + (CTL_CREDIT_W + 1)'(beats_of(
      READ_MAX
  )) <= (CTL_CREDIT_W + 1)'(CTL_BEATS);
  // A connection whose earlier read is still being unpacked may read again only right behind it,
  // with no other control read between, so the unpacker hands the end state straight on.
  logic [CONN_W-1:0] last_go_conn_r;
  logic last_go_valid_r;
  logic [CONN_W-1:0] chain_conn_r;
  logic [3:0] chain_count_r;
  logic p2_inflight;
  logic p2_follow;
  logic follow_ok;

  assign p2_inflight = inflight_ctl_r[p2_conn_r];
  logic p1_may_follow;
  logic p2_may_follow;

  assign p1_may_follow = last_go_valid_r && last_go_conn_r == p1_conn_r &&
      (chain_count_r == '0 || chain_conn_r == p1_conn_r);
  assign p2_may_follow = last_go_valid_r && last_go_conn_r == p2_conn_r &&
      (chain_count_r == '0 || chain_conn_r == p2_conn_r);
  assign follow_ok = p2_may_follow && normal_ok;
  assign p2_follow = p2_inflight;

  assign ctl_go = p2_valid_r && p2_list_r == LIST_CTL && ctl_some && hold_ok &&
      (normal_ok || (!limited_skip && limited_cap != '0)) && ctl_credit_ok && i_cplan_ready &&
      ctl_fifo_ready && (!p2_inflight || follow_ok);

  // Data reads stand back for a control pick only while it can go, so picks that wait for room
  // in the unpacker never starve the data list.
  assign o_ctl_coming = p1_valid_r && p1_list_r == LIST_CTL && ctl_credit_ok && i_cplan_ready &&
      (!inflight_ctl_r[p1_conn_r] || p1_may_follow);

  assign o_ctl_soon = ctl_pick_valid || (p1_valid_r && p1_list_r == LIST_CTL) ||
      (p2_valid_r && p2_list_r == LIST_CTL);

  // PARKED CONNECTIONS
  // A control pick that cannot go until the exception queue drains or a held completion leaves
  // parks its connection, so it takes no picks and holds back no data reads meanwhile. Every
  // parked connection is let go when room returns.
  logic park;
  logic unpark;
  logic normal_ok_r;
  logic [HOLD_SLOTS-1:0] hold_valid_r;

  assign park = p2_valid_r && p2_list_r == LIST_CTL && ctl_some &&
      (!hold_ok || (!normal_ok && (limited_skip || limited_cap == '0)));
  assign unpark = (normal_ok && !normal_ok_r) || |(hold_valid_r & ~i_hold_valid);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      normal_ok_r  <= 1'b1;
      hold_valid_r <= '0;
    end else begin
      normal_ok_r  <= normal_ok;
      hold_valid_r <= i_hold_valid;
    end
  end
  assign o_cplan_valid = ctl_go;
  assign o_ctl_rd_valid = ctl_go;
  assign o_ctl_rd = '{conn: wide_conn(p2_conn_r), list: LIST_CTL, len: ctl_len};
  assign ctl_fifo_ready = i_ctl_rd_ready;
  assign o_cplan = '{
          conn: wide_conn(p2_conn_r),
          len: ctl_len,
          reserve: ctl_reserve,
          follow: p2_follow,
          state: p2_cstate_r
      };

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ctl_reserved_r <= '0;
      exq_reserved_r <= '0;
    end else begin
      ctl_reserved_r <= ctl_reserved_r + (ctl_go ? CTL_CREDIT_W'(beats_of(
          ctl_len
      )) : '0) - CTL_CREDIT_W'(i_ctl_beat_pop);
      exq_reserved_r <= exq_reserved_r + (ctl_go ? (RESERVE_W + 1)'(ctl_reserve) : '0) -
          (i_exq_release_valid ? (RESERVE_W + 1)'(i_exq_release) : '0);
    end
  end

  // Write-backs of a chain: every read of the chained connection but its last hands its state on,
  // so only the last one ends the connection's reads in flight.
  logic wb_fire;
  logic wb_chained;
  logic follow_go;

  assign wb_fire = i_cstate_wr_valid && o_cstate_wr_ready;
  assign follow_go = ctl_go && p2_follow;
  assign wb_chained = wb_fire && ((chain_count_r != '0 && i_cstate_wr_conn == chain_conn_r) ||
                                  (follow_go && i_cstate_wr_conn == p2_conn_r));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_go_valid_r <= 1'b0;
      chain_count_r   <= '0;
    end else begin
      if (ctl_go) begin
        last_go_valid_r <= 1'b1;
      end
      chain_count_r <= chain_count_r + 4'(follow_go) - 4'(wb_chained);
    end
    if (ctl_go) begin
      last_go_conn_r <= p2_conn_r;
    end
    if (follow_go) begin
      chain_conn_r <= p2_conn_r;
    end
  end

  // STAGE 2: DATA PICK
  assign o_dpick_valid = p2_valid_r && p2_list_r == LIST_DATA;
  assign o_dpick = '{
          conn: wide_conn(p2_conn_r),
          state: p2_dstate_r,
          readable: i_stat.data_bytes,
          all_arrived: i_stat.all_arrived
      };

  // NEED
  assign o_need_ready[0] = 1'b1;
  assign o_need_ready[1] = !i_need_valid[0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_need_valid <= 1'b0;
    end else begin
      o_need_valid <= |i_need_valid;
    end
    o_need <= i_need_valid[0] ? i_need[0] : i_need[1];
  end

  // CONFIGURATION
  logic enable_now;

  assign enable_now = i_cfg_valid && i_cfg.mode.enable && !enabled_r[i_cfg.conn[CONN_W-1:0]];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fresh_valid_r <= 1'b0;
      o_flush_valid <= 1'b0;
    end else begin
      fresh_valid_r <= enable_now;
      o_flush_valid <= i_cfg_valid && !i_cfg.mode.enable;
    end
    fresh_conn_r <= i_cfg.conn[CONN_W-1:0];
    o_flush_conn <= i_cfg.conn[CONN_W-1:0];
  end

  // VECTOR UPDATES
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      enabled_r <= '0;
      faulted_r <= '0;
      inflight_ctl_r <= '0;
      parked_r <= '0;
      busy_data_r <= '0;
      ext_pending_r <= '0;
      write_capped_r <= '0;
    end else begin
      if (i_cfg_valid) begin
        enabled_r[i_cfg.conn[CONN_W-1:0]] <= i_cfg.mode.enable;
      end
      if (enable_now) begin
        faulted_r[i_cfg.conn[CONN_W-1:0]] <= 1'b0;
      end
      for (int source = 0; source < 2; source++) begin
        if (i_fault_valid[source]) begin
          faulted_r[i_fault_conn[source]] <= 1'b1;
        end
      end
      if (i_mark_valid) begin
        faulted_r[i_mark_conn] <= 1'b1;
      end

      if (wb_fire && !wb_chained) begin
        inflight_ctl_r[i_cstate_wr_conn] <= 1'b0;
      end
      if (ctl_go) begin
        inflight_ctl_r[p2_conn_r] <= 1'b1;
      end
      if (state_override) begin
        inflight_ctl_r[state_override_conn] <= 1'b0;
      end
      if (unpark) begin
        parked_r <= '0;
      end else if (park) begin
        parked_r[p2_conn_r] <= 1'b1;
      end

      if (p1_go && p1_list_r == LIST_DATA) begin
        busy_data_r[p1_conn_r] <= 1'b1;
      end
      for (int source = 0; source < 3; source++) begin
        if (i_dbusy_clear_valid[source]) begin
          busy_data_r[i_dbusy_clear_conn[source]] <= 1'b0;
        end
      end

      if (i_ext_set_valid) begin
        ext_pending_r[i_ext_set_conn] <= 1'b1;
      end
      if (i_ext_clear_valid) begin
        ext_pending_r[i_ext_clear_conn] <= 1'b0;
      end
      if (i_cap_set_valid) begin
        write_capped_r[i_cap_set_conn] <= 1'b1;
      end
      if (i_cap_clear_valid) begin
        write_capped_r[i_cap_clear_conn] <= 1'b0;
      end
    end
  end

  // FENCE STATUS
  assign o_fenced = faulted_r;
  assign o_busy = inflight_ctl_r | busy_data_r;
  assign o_ext_pending = ext_pending_r;
  assign o_stage_valid = {p2_valid_r, p1_valid_r};
  assign o_stage_conn = {p2_conn_r, p1_conn_r};

  // UNUSED INPUTS
  logic unused_glb;

  assign unused_glb = ^{i_glb.wr_cap, i_glb.burst_min, i_glb.quantum, i_glb.pool_cap};

  // ASSERTIONS
`ifndef SYNTHESIS
  a_stat_returns :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) p2_asked_r |-> i_stat_valid);

  a_stat_only_when_asked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_stat_valid |-> p2_asked_r);

  a_dpick_has_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_dpick_valid |-> i_dpick_free != '0);

  a_ctl_credit_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(ctl_reserved_r) <= CTL_BEATS);

  a_exq_reserve_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(exq_reserved_r) <= EXQ_DEPTH);

  a_write_back_in_flight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      wb_fire |-> inflight_ctl_r[i_cstate_wr_conn]);

  a_chain_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(chain_count_r) <= CTL_BEATS);

  // A state write that is refused waits for its turn
  a_state_writes_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_dstate_wr_valid[0] && !o_dstate_wr_ready[0] |=> i_dstate_wr_valid[0]);
  a_control_state_writes_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_cstate_wr_valid && !o_cstate_wr_ready |=> i_cstate_wr_valid);
`endif

endmodule
