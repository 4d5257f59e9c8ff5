// Held completions: store, release check and the queue of released records.
module ero_place_hold
  import ero_pkg::*;
  import ero_place_pkg::*;
#(
    parameter int CONNS = 1024,
    parameter int CONTEXTS = 4096,
    parameter int HOLD_SLOTS = 32,
    parameter int PENDING = 8,
    localparam int CONN_W = $clog2(CONNS),
    localparam int INDEX_W = $clog2(CONTEXTS),
    localparam int SLOT_W = $clog2(HOLD_SLOTS)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Response capsules of the lookup stage, and completions of the data list
    input  logic  [     1:0] i_cqe_valid,
    input  cmpl_t [     1:0] i_cqe,
    output logic  [SLOT_W:0] o_free_count,
    input  logic             i_cmpl_valid,
    output logic             o_cmpl_ready,
    input  cmpl_t            i_cmpl,

    // Events that can release a held completion, and flushes of a connection
    input logic [      2:0]             i_event_valid,
    input logic [      2:0][CONN_W-1:0] i_event_conn,
    input logic [      3:0]             i_flush_valid,
    input logic [      3:0][CONN_W-1:0] i_flush_conn,
    input logic [CONNS-1:0]             i_inactive,

    // Completion check
    output logic                   o_eval_valid,
    output logic     [INDEX_W-1:0] o_eval_index,
    input  ctx_id_t                i_eval_id,
    input  logic                   i_eval_failed,
    input  logic                   i_eval_done,
    input  ctx_seq_t               i_eval_seq,
    output logic     [ CONN_W-1:0] o_eval_conn,
    input  logic                   i_eval_has,
    input  logic     [  SEQ_W-1:0] i_eval_done_seq,
    input  logic     [  SEQ_W-1:0] i_eval_issue_seq,

    // Conditions that hold a release back for a cycle: a fetch of the context, a bank closed by
    // the lookup stage, a write issued in the last cycle and the planner's burst at issue
    input  logic [PENDING-1:0]              i_pend_valid,
    input  logic [PENDING-1:0][INDEX_W-1:0] i_pend_index,
    input  logic [        3:0]              i_closed_banks,
    input  logic                            i_wr_issue_valid,
    input  logic [INDEX_W-1:0]              i_wr_issue_index,
    input  logic                            i_busy_index_valid,
    input  logic [INDEX_W-1:0]              i_busy_index,
    output logic                            o_close_valid,
    output logic [INDEX_W-1:0]              o_close_index,
    output logic                            o_freeze_valid,
    output logic [INDEX_W-1:0]              o_freeze_index,

    // Data records drained per connection
    input logic               i_drained_clear_valid,
    input logic [ CONN_W-1:0] i_drained_clear_conn,
    input logic               i_drained_valid,
    input logic [ CONN_W-1:0] i_drained_conn,
    input logic [COUNT_W-1:0] i_drained,

    // Released completions and hold occupancy
    output logic                                  o_release_valid,
    input  logic                                  i_release_pop,
    output release_t                              o_release,
    output logic     [HOLD_SLOTS-1:0]             o_hold_valid,
    output logic     [HOLD_SLOTS-1:0][CONN_W-1:0] o_hold_conn
);

  localparam int RELEASE_DEPTH = 4;

  function automatic logic [CONN_ID_W-1:0] wide_conn(input logic [CONN_W-1:0] narrow);
    logic [CONN_ID_W-1:0] wide;
    wide = '0;
    wide[CONN_W-1:0] = narrow;
    return wide;
  endfunction

  function automatic cap_type_e cap_type_of(input cmpl_e kind);
    case (kind)
      CMPL_C2H: return CAP_C2H_DONE;
      CMPL_H2C: return CAP_H2C_DONE;
      default:  return CAP_CQE;
    endcase
  endfunction

  // STORE
  logic [HOLD_SLOTS-1:0] hold_valid_r;
  logic [HOLD_SLOTS-1:0] hold_dirty_r;
  logic [HOLD_SLOTS-1:0] hold_busy_r;
  logic [HOLD_SLOTS-1:0] hold_flush_r;
  logic [HOLD_SLOTS-1:0][CONN_W-1:0] hold_conn_r;
  cmpl_e [HOLD_SLOTS-1:0] hold_kind_r;
  logic [HOLD_SLOTS-1:0][TAG_W-1:0] hold_tag_r;
  logic [HOLD_SLOTS-1:0] hold_use_stamp_r;
  logic [HOLD_SLOTS-1:0][COUNT_W-1:0] hold_stamp_r;
  logic [HOLD_SLOTS-1:0][8*SHORT_DATA_BYTES-1:0] hold_data_r;
  logic [HOLD_SLOTS-1:0] hold_taken_r;  // the last write to wait for is taken
  ctx_seq_t [HOLD_SLOTS-1:0] hold_wait_r;
  logic [SLOT_W:0] free_count_r;

  logic [SLOT_W-1:0] free_low;
  logic [SLOT_W-1:0] free_high;
  logic [1:0] insert_valid;
  logic [1:0][SLOT_W-1:0] insert_slot;
  cmpl_t [1:0] insert_entry;
  logic cmpl_room;
  logic [1:0] inserts;
  logic release_free;

  always_comb begin
    free_low  = '0;
    free_high = '0;
    for (int slot = HOLD_SLOTS - 1; slot >= 0; slot--) begin
      if (!hold_valid_r[slot]) begin
        free_low = SLOT_W'(slot);
      end
    end
    for (int slot = 0; slot < HOLD_SLOTS; slot++) begin
      if (!hold_valid_r[slot]) begin
        free_high = SLOT_W'(slot);
      end
    end
  end

  // Response capsules take the low free slot first, the data list completion what is left.
  always_comb begin
    insert_valid = '0;
    insert_slot[0] = free_low;
    insert_slot[1] = free_high;
    insert_entry[0] = i_cmpl;
    insert_entry[1] = i_cmpl;
    if (i_cqe_valid[0]) begin
      insert_valid[0] = 1'b1;
      insert_entry[0] = i_cqe[0];
      if (i_cqe_valid[1]) begin
        insert_valid[1] = 1'b1;
        insert_entry[1] = i_cqe[1];
      end
    end else if (i_cqe_valid[1]) begin
      insert_valid[0] = 1'b1;
      insert_entry[0] = i_cqe[1];
    end
    cmpl_room = !insert_valid[1] && free_count_r > (SLOT_W + 1)'(insert_valid[0]);
    if (i_cmpl_valid && cmpl_room) begin
      if (insert_valid[0]) begin
        insert_valid[1] = 1'b1;
        insert_entry[1] = i_cmpl;
      end else begin
        insert_valid[0] = 1'b1;
        insert_entry[0] = i_cmpl;
      end
    end
  end

  assign o_cmpl_ready = cmpl_room;
  assign o_free_count = free_count_r;
  assign inserts = 2'(insert_valid[0]) + 2'(insert_valid[1]);

  // COMPLETION CHECK
  // A held completion is checked again after any event of its connection. Slots with nothing
  // pending are polled in turn, which covers an event that raced with the check.
  logic [HOLD_SLOTS-1:0] eval_candidates;
  logic [SLOT_W-1:0] eval_pick;
  logic eval_found;
  logic [SLOT_W-1:0] poll_r;
  logic [SLOT_W-1:0] e0_slot;
  logic e0_valid;
  logic e1_valid_r;
  logic [SLOT_W-1:0] e1_slot_r;
  logic e1_has_r;
  logic [SEQ_W-1:0] e1_done_seq_r;
  logic [SEQ_W-1:0] e1_issue_seq_r;
  logic [COUNT_W-1:0] drained_rdata;
  logic release_room;
  logic [$clog2(RELEASE_DEPTH+1)-1:0] release_count;
  logic release_push_ready;

  // A flushed completion is dropped without a release, so it is checked even while the release
  // FIFO is full. Completions of a fenced connection then go within the fence's first cycles.
  assign eval_candidates = hold_valid_r & hold_dirty_r & ~hold_busy_r &
      (release_room ? {HOLD_SLOTS{1'b1}} : hold_flush_r);

  always_comb begin
    eval_pick  = '0;
    eval_found = 1'b0;
    for (int slot = HOLD_SLOTS - 1; slot >= 0; slot--) begin
      if (eval_candidates[slot]) begin
        eval_pick  = SLOT_W'(slot);
        eval_found = 1'b1;
      end
    end
  end

  assign release_room = int'(release_count) + int'(e1_valid_r) < RELEASE_DEPTH;
  assign e0_slot = eval_found ? eval_pick : poll_r;
  assign e0_valid = eval_found || (release_room && hold_valid_r[poll_r] && !hold_busy_r[poll_r]);

  assign o_eval_valid = e0_valid;
  assign o_eval_index = hold_tag_r[e0_slot][INDEX_W-1:0];
  assign o_eval_conn = hold_conn_r[e0_slot];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      e1_valid_r <= 1'b0;
      poll_r <= '0;
    end else begin
      e1_valid_r <= e0_valid;
      if (!eval_found) begin
        poll_r <= (poll_r == SLOT_W'(HOLD_SLOTS - 1)) ? '0 : poll_r + 1'b1;
      end
    end
    if (e0_valid) begin
      e1_slot_r <= e0_slot;
      e1_has_r <= i_eval_has;
      e1_done_seq_r <= i_eval_done_seq;
      e1_issue_seq_r <= i_eval_issue_seq;
    end
  end

  logic [INDEX_W-1:0] e1_index;
  logic e1_index_ok;
  logic e1_match;
  logic [COUNT_W-1:0] stamp_gap;
  logic stamp_ok;
  logic seq_out;
  logic fetch_out;
  logic e1_drop;
  logic e1_wants;
  logic e1_free;
  logic e1_release;
  logic e1_emit;
  release_t e1_record;

  assign e1_index = hold_tag_r[e1_slot_r][INDEX_W-1:0];
  assign e1_index_ok = 32'(hold_tag_r[e1_slot_r][CTX_ID_W-1:0]) < CONTEXTS;
  assign e1_match = e1_index_ok && i_eval_id.valid && i_eval_id.owner == wide_conn(
      hold_conn_r[e1_slot_r]
  ) && i_eval_id.gen == hold_tag_r[e1_slot_r][TAG_W-1:CTX_ID_W];
  assign stamp_gap = drained_rdata - hold_stamp_r[e1_slot_r];
  assign stamp_ok = !hold_use_stamp_r[e1_slot_r] || !stamp_gap[COUNT_W-1];
  // The last write to wait for is the context's last write when the command's own data records
  // have drained. Writes of data that arrived after the completion are not its own, so they
  // never hold it, and that data finds the context closed.
  ctx_seq_t wait_seq;
  logic take_seq;

  assign wait_seq = hold_taken_r[e1_slot_r] ? hold_wait_r[e1_slot_r] : i_eval_seq;
  assign take_seq = e1_valid_r && e1_match && !hold_taken_r[e1_slot_r] && (stamp_ok || i_eval_done);
  assign seq_out = wait_seq.written && e1_has_r &&
      (wait_seq.seq - e1_done_seq_r) < (e1_issue_seq_r - e1_done_seq_r);

  // A completion also waits while an extent fetch of its context is out, because the fetch
  // writes the context's extent slots when it returns.
  always_comb begin
    fetch_out = 1'b0;
    for (int entry = 0; entry < PENDING; entry++) begin
      fetch_out |= i_pend_valid[entry] && i_pend_index[entry] == e1_index;
    end
  end

  // A completion of a connection that is disabled or faulted is dropped, also one that entered
  // after the flush of its connection.
  assign e1_drop = hold_flush_r[e1_slot_r] || i_inactive[hold_conn_r[e1_slot_r]];
  assign e1_wants = e1_valid_r && (e1_drop || !e1_match || ((stamp_ok || i_eval_done) &&
      !seq_out && !fetch_out));
  // A release held back by the planner's burst at issue freezes that burst, so the next check
  // can close the context and the burst becomes a tag error instead of waiting forever behind a
  // stream of bursts of the same context.
  logic freeze_valid_r;
  logic [INDEX_W-1:0] freeze_index_r;
  logic frozen;
  logic busy_block;

  assign frozen = freeze_valid_r && freeze_index_r == e1_index;
  assign busy_block = i_busy_index_valid && i_busy_index == e1_index && !frozen;
  assign e1_free = !i_closed_banks[e1_index[1:0]] &&
      !(i_wr_issue_valid && i_wr_issue_index == e1_index) && !busy_block;
  assign e1_release = e1_wants && (!e1_match || e1_free);

  // A freeze lasts until the next check of its context.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      freeze_valid_r <= 1'b0;
    end else if (e1_valid_r && frozen) begin
      freeze_valid_r <= 1'b0;
    end else if (e1_valid_r && !freeze_valid_r && e1_match && e1_wants && busy_block) begin
      freeze_valid_r <= 1'b1;
    end
    if (e1_valid_r && !freeze_valid_r) begin
      freeze_index_r <= e1_index;
    end
  end

  assign o_freeze_valid = freeze_valid_r;
  assign o_freeze_index = freeze_index_r;
  assign e1_emit = e1_release && !e1_drop;

  always_comb begin
    e1_record.conn   = wide_conn(hold_conn_r[e1_slot_r]);
    e1_record.rtype  = cap_type_of(hold_kind_r[e1_slot_r]);
    e1_record.status = '0;
    if (e1_match) begin
      e1_record.status[CS_FAILED] = i_eval_failed;
    end else if (hold_kind_r[e1_slot_r] != CMPL_CQE) begin
      e1_record.status[CS_FAILED] = 1'b1;
    end
    e1_record.data = hold_data_r[e1_slot_r];
  end

  assign o_close_valid = e1_release && e1_match;
  assign o_close_index = e1_index;
  assign release_free  = e1_release;

  ero_ram_1r1w #(
      .DEPTH(CONNS),
      .WIDTH(COUNT_W)
  ) u_drained (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_re   (e0_valid),
      .i_raddr(hold_conn_r[e0_slot]),
      .o_rdata(drained_rdata),
      .i_we   (i_drained_clear_valid || i_drained_valid),
      .i_waddr(i_drained_clear_valid ? i_drained_clear_conn : i_drained_conn),
      .i_wdata(i_drained_clear_valid ? '0 : i_drained)
  );

  // STORE UPDATE
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hold_valid_r <= '0;
      hold_busy_r  <= '0;
      hold_dirty_r <= '0;
      hold_flush_r <= '0;
      hold_taken_r <= '0;
      free_count_r <= (SLOT_W + 1)'(HOLD_SLOTS);
    end else begin
      free_count_r <= free_count_r - (SLOT_W + 1)'(inserts) + (SLOT_W + 1)'(release_free);
      if (e0_valid) begin
        hold_busy_r[e0_slot]  <= 1'b1;
        hold_dirty_r[e0_slot] <= 1'b0;
      end
      if (e1_valid_r) begin
        hold_busy_r[e1_slot_r] <= 1'b0;
      end
      if (e1_wants && !e1_release) begin
        hold_dirty_r[e1_slot_r] <= 1'b1;
      end
      if (release_free) begin
        hold_valid_r[e1_slot_r] <= 1'b0;
      end
      if (take_seq) begin
        hold_taken_r[e1_slot_r] <= 1'b1;
      end
      for (int slot = 0; slot < HOLD_SLOTS; slot++) begin
        for (int source = 0; source < 3; source++) begin
          if (i_event_valid[source] && hold_conn_r[slot] == i_event_conn[source]) begin
            hold_dirty_r[slot] <= 1'b1;
          end
        end
        for (int source = 0; source < 4; source++) begin
          if (i_flush_valid[source] && hold_conn_r[slot] == i_flush_conn[source]) begin
            hold_dirty_r[slot] <= 1'b1;
            hold_flush_r[slot] <= 1'b1;
          end
        end
      end
      for (int port = 0; port < 2; port++) begin
        if (insert_valid[port]) begin
          hold_valid_r[insert_slot[port]] <= 1'b1;
          hold_dirty_r[insert_slot[port]] <= 1'b1;
          hold_flush_r[insert_slot[port]] <= 1'b0;
          hold_busy_r[insert_slot[port]]  <= 1'b0;
          hold_taken_r[insert_slot[port]] <= 1'b0;
        end
      end
    end
    if (take_seq) begin
      hold_wait_r[e1_slot_r] <= i_eval_seq;
    end
    for (int port = 0; port < 2; port++) begin
      if (insert_valid[port]) begin
        hold_conn_r[insert_slot[port]] <= insert_entry[port].conn[CONN_W-1:0];
        hold_kind_r[insert_slot[port]] <= insert_entry[port].kind;
        hold_tag_r[insert_slot[port]] <= insert_entry[port].tag;
        hold_use_stamp_r[insert_slot[port]] <= insert_entry[port].use_stamp;
        hold_stamp_r[insert_slot[port]] <= insert_entry[port].stamp;
        hold_data_r[insert_slot[port]] <= insert_entry[port].data;
      end
    end
  end

  assign o_hold_valid = hold_valid_r;
  assign o_hold_conn  = hold_conn_r;

  // RELEASED COMPLETIONS
  logic release_empty;
  logic release_full;

  ero_fifo #(
      .WIDTH($bits(release_t)),
      .DEPTH(RELEASE_DEPTH)
  ) u_release (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(e1_emit),
      .o_ready(release_push_ready),
      .i_data (e1_record),
      .o_valid(o_release_valid),
      .i_ready(i_release_pop),
      .o_data (o_release),
      .o_count(release_count),
      .o_empty(release_empty),
      .o_full (release_full)
  );

  logic unused_fifo_status;

  assign unused_fifo_status = ^{release_empty, release_full};

  // ASSERTIONS
`ifndef SYNTHESIS
  a_free_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      int'(free_count_r) == HOLD_SLOTS - $countones(
      hold_valid_r
  ));

  a_insert_into_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (insert_valid[0] |-> !hold_valid_r[insert_slot[0]]) and
      (insert_valid[1] |-> !hold_valid_r[insert_slot[1]] && insert_slot[0] != insert_slot[1]));

  a_release_has_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) e1_emit |-> release_push_ready);

  a_check_of_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      e0_valid |-> hold_valid_r[e0_slot] && !hold_busy_r[e0_slot]);
`endif

endmodule
