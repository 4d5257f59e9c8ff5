// Fence engine, per-connection fence state and the fault FIFO.
module ero_ctl_fence
  import ero_pkg::*;
#(
    parameter int CONNS = 1024,
    parameter int SOURCES = 4,
    localparam int CONN_W = $clog2(CONNS),
    localparam int FAULT_COUNT_W = $clog2(CONNS + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Fatal events from the units
    input logic [SOURCES-1:0] i_err_valid,
    input err_t               i_err      [SOURCES],

    // FENCE register write, done once its mark is on the bus
    input  logic                 i_write_valid,
    input  logic [CONN_ID_W-1:0] i_write_conn,
    output logic                 o_write_done,

    // Mode commits
    input logic              i_commit_valid,
    input logic [CONN_W-1:0] i_commit_conn,
    input logic              i_commit_enable,

    // Close flags applied by the receive buffer
    input logic                 i_close_valid,
    input logic [CONN_ID_W-1:0] i_close_conn,

    // State of one connection
    input  logic [CONN_W-1:0] i_status_conn,
    output logic              o_status_enabled,
    output logic              o_status_fencing,
    output logic              o_status_fenced,
    output logic              o_status_closed,
    output logic              o_status_reported,

    // Fault FIFO
    input  logic                          i_fault_pop,
    output logic      [FAULT_COUNT_W-1:0] o_fault_count,
    output logic                          o_fault_valid,
    output logic      [    CONN_ID_W-1:0] o_fault_conn,
    output err_code_e                     o_fault_code,

    // Whether a connection's mark has been sent since its enable
    input  logic [CONN_ID_W-1:0] i_marked_conn,
    output logic                 o_marked,

    // Fence bus
    output fence_cmd_t                  o_fence,
    input  logic       [FENCE_ACKS-1:0] i_fence_ack
);

  localparam int CODE_W = $bits(err_code_e);
  localparam int ENTRY_W = CONN_W + CODE_W;
  localparam int SETTLE_CYCLES = 4;  // push to head valid in the RAM FIFO, with margin

  typedef enum logic [2:0] {
    SEQ_IDLE,
    SEQ_ISSUE,
    SEQ_WAIT,
    SEQ_PUSH,
    SEQ_SETTLE
  } seq_state_e;

  function automatic logic [FENCE_ACKS-1:0] step_acks(input fence_step_e step);
    logic [FENCE_ACKS-1:0] acks;
    acks = '0;
    case (step)
      FS_QUIESCE: begin
        acks[FACK_PLACE]  = 1'b1;
        acks[FACK_INTAKE] = 1'b1;
      end
      FS_FLUSH: acks[FACK_RXBUF] = 1'b1;
      FS_SWEEP: acks[FACK_PLACE] = 1'b1;
      FS_TXDROP: begin
        acks[FACK_SCHED] = 1'b1;
        acks[FACK_BUILD] = 1'b1;
      end
      default:  ;
    endcase
    return acks;
  endfunction

  function automatic logic conn_in_range(input logic [CONN_ID_W-1:0] conn);
    return int'(conn) < CONNS;
  endfunction

  function automatic logic [CONN_ID_W-1:0] conn_id(input logic [CONN_W-1:0] conn);
    logic [CONN_ID_W-1:0] id;
    id = '0;
    id[CONN_W-1:0] = conn;
    return id;
  endfunction

  // PER-CONNECTION STATE
  logic [CONNS-1:0] enabled_r;  // mirror of the mode table's ENABLE
  logic [CONNS-1:0] open_r;  // a fence opened since the enable
  logic [CONNS-1:0] mark_r;  // mark not yet sent
  logic [CONNS-1:0] seq_r;  // marked, sequence not yet started
  logic [CONNS-1:0] fenced_r;
  logic [CONNS-1:0] closed_r;
  logic [CONNS-1:0] reported_r;  // fence-complete entry in the fault FIFO
  err_code_e [CONNS-1:0] code_r;  // code of the event that opened the fence, in flops

  // FATAL EVENTS
  // Taken one cycle late, straight from the error ports, so that a full log never loses one.
  logic [SOURCES-1:0] event_valid_r;
  logic [CONN_W-1:0] event_conn_r[SOURCES];
  err_code_e event_code_r[SOURCES];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      event_valid_r <= '0;
    end else begin
      for (int source = 0; source < SOURCES; source++) begin
        event_valid_r[source] <= i_err_valid[source] && i_err[source].fatal &&
            conn_in_range(i_err[source].conn);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int source = 0; source < SOURCES; source++) begin
      event_conn_r[source] <= i_err[source].conn[CONN_W-1:0];
      event_code_r[source] <= i_err[source].code;
    end
  end

  // OPENING
  logic write_opens;
  logic [CONNS-1:0] open_request;
  logic [CONNS-1:0] opening;

  assign write_opens = i_write_valid && conn_in_range(i_write_conn);

  always_comb begin
    open_request = '0;
    for (int source = 0; source < SOURCES; source++) begin
      if (event_valid_r[source]) begin
        open_request[event_conn_r[source]] = 1'b1;
      end
    end
    if (write_opens) begin
      open_request[i_write_conn[CONN_W-1:0]] = 1'b1;
    end
    opening = open_request & enabled_r & ~open_r;
  end

  // Several openers of one connection in a cycle: the lowest error port wins, a FENCE write last.
  always_ff @(posedge i_clk) begin
    if (write_opens && opening[i_write_conn[CONN_W-1:0]]) begin
      code_r[i_write_conn[CONN_W-1:0]] <= ERR_FENCE_CMD;
    end
    for (int source = SOURCES - 1; source >= 0; source--) begin
      if (event_valid_r[source] && opening[event_conn_r[source]]) begin
        code_r[event_conn_r[source]] <= event_code_r[source];
      end
    end
  end

  // MARKS
  // The pick is registered and checked against the pending bit, because the picker shows requests
  // as they were a cycle earlier and can name a connection whose mark has just gone.
  logic mark_pick_valid;
  logic [CONN_W-1:0] mark_pick_index;
  logic mark_pick_valid_r;
  logic [CONN_W-1:0] mark_pick_index_r;
  logic mark_send;

  ero_rr_pick #(
      .N(CONNS)
  ) u_mark_pick (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_req  (mark_r),
      .i_take (mark_pick_valid),
      .o_valid(mark_pick_valid),
      .o_index(mark_pick_index)
  );

  assign mark_send = mark_pick_valid_r && mark_r[mark_pick_index_r];

  // SEQUENCE PICK
  seq_state_e seq_state_r;
  logic seq_pick_valid;
  logic [CONN_W-1:0] seq_pick_index;
  logic seq_take;
  logic seq_pick_valid_r;
  logic [CONN_W-1:0] seq_pick_index_r;
  logic seq_start;

  ero_rr_pick #(
      .N(CONNS)
  ) u_seq_pick (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_req  (seq_r),
      .i_take (seq_take),
      .o_valid(seq_pick_valid),
      .o_index(seq_pick_index)
  );

  assign seq_take  = seq_pick_valid && seq_state_r == SEQ_IDLE && !seq_pick_valid_r;
  assign seq_start = seq_state_r == SEQ_IDLE && seq_pick_valid_r && seq_r[seq_pick_index_r];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mark_pick_valid_r <= 1'b0;
      mark_pick_index_r <= '0;
      seq_pick_valid_r  <= 1'b0;
      seq_pick_index_r  <= '0;
    end else begin
      mark_pick_valid_r <= mark_pick_valid;
      mark_pick_index_r <= mark_pick_index;
      seq_pick_valid_r  <= seq_take;
      seq_pick_index_r  <= seq_pick_index;
    end
  end

  // SEQUENCE
  // One connection at a time. A command waits a cycle when a mark takes the bus.
  fence_step_e seq_step_r;
  logic [CONN_W-1:0] seq_conn_r;
  err_code_e seq_code_r;
  logic [FENCE_ACKS-1:0] seq_acks_r;
  logic [FENCE_ACKS-1:0] seq_need;
  logic [FENCE_ACKS-1:0] seq_acks;
  logic [$clog2(SETTLE_CYCLES)-1:0] settle_r;
  logic seq_issue;
  logic seq_step_done;
  logic fault_push;
  logic fault_ready;
  logic seq_complete;

  assign seq_need = step_acks(seq_step_r);
  assign seq_acks = seq_acks_r | (i_fence_ack & seq_need);
  assign seq_issue = seq_state_r == SEQ_ISSUE && !mark_send;
  assign seq_step_done = seq_state_r == SEQ_WAIT && seq_acks == seq_need;
  assign fault_push = seq_state_r == SEQ_PUSH && fault_ready;
  assign seq_complete = seq_state_r == SEQ_SETTLE && settle_r == '1;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      seq_state_r <= SEQ_IDLE;
      seq_step_r <= FS_QUIESCE;
      seq_conn_r <= '0;
      seq_code_r <= ERR_NONE;
      seq_acks_r <= '0;
      settle_r <= '0;
    end else begin
      case (seq_state_r)
        SEQ_IDLE: begin
          if (seq_start) begin
            seq_state_r <= SEQ_ISSUE;
            seq_step_r  <= FS_QUIESCE;
            seq_conn_r  <= seq_pick_index_r;
            seq_code_r  <= code_r[seq_pick_index_r];
          end
        end
        SEQ_ISSUE: begin
          if (seq_issue) begin
            seq_state_r <= SEQ_WAIT;
            seq_acks_r  <= '0;
          end
        end
        SEQ_WAIT: begin
          seq_acks_r <= seq_acks;
          if (seq_step_done) begin
            if (seq_step_r == FS_TXDROP) begin
              seq_state_r <= SEQ_PUSH;
            end else begin
              seq_state_r <= SEQ_ISSUE;
              seq_step_r  <= fence_step_e'(seq_step_r + 1'b1);
            end
          end
        end
        SEQ_PUSH: begin
          if (fault_push) begin
            seq_state_r <= SEQ_SETTLE;
            settle_r <= '0;
          end
        end
        SEQ_SETTLE: begin
          settle_r <= settle_r + 1'b1;
          if (seq_complete) begin
            seq_state_r <= SEQ_IDLE;
          end
        end
        default: seq_state_r <= SEQ_IDLE;
      endcase
    end
  end

  // FENCE BUS
  // Marks go first.
  fence_cmd_t fence_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fence_r <= '0;
    end else begin
      fence_r <= '0;
      if (mark_send) begin
        fence_r.valid <= 1'b1;
        fence_r.step  <= FS_MARK;
        fence_r.conn  <= conn_id(mark_pick_index_r);
      end else if (seq_issue) begin
        fence_r.valid <= 1'b1;
        fence_r.step  <= seq_step_r;
        fence_r.conn  <= conn_id(seq_conn_r);
      end
    end
  end

  assign o_fence = fence_r;
  assign o_marked = conn_in_range(
      i_marked_conn
  ) && open_r[i_marked_conn[CONN_W-1:0]] && !mark_r[i_marked_conn[CONN_W-1:0]];

  // FAULT FIFO
  // An entry counts, and its connection shows FENCED, only a few cycles after the push, when the
  // RAM FIFO has it at its head or behind a valid head. So firmware never sees an entry counted
  // whose head reads as invalid.
  logic [FAULT_COUNT_W-1:0] fault_count_r;
  logic fault_take;
  logic fault_head_valid;
  logic [ENTRY_W-1:0] fault_head;
  logic [CONN_W-1:0] fault_head_conn;
  err_code_e fault_head_code;

  assign fault_take = i_fault_pop && fault_count_r != '0;
  assign fault_head_conn = fault_head[ENTRY_W-1:CODE_W];
  assign fault_head_code = err_code_e'(fault_head[CODE_W-1:0]);

  ero_fifo_ram #(
      .WIDTH(ENTRY_W),
      .DEPTH(CONNS)
  ) u_fault_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(fault_push),
      .o_ready(fault_ready),
      .i_data ({seq_conn_r, seq_code_r}),
      .o_valid(fault_head_valid),
      .i_ready(fault_take),
      .o_data (fault_head),
      .o_count(),
      .o_empty(),
      .o_full ()
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fault_count_r <= '0;
    end else if (seq_complete && !fault_take) begin
      fault_count_r <= fault_count_r + 1'b1;
    end else if (fault_take && !seq_complete) begin
      fault_count_r <= fault_count_r - 1'b1;
    end
  end

  assign o_fault_count = fault_count_r;
  assign o_fault_valid = fault_count_r != '0;
  assign o_fault_conn  = conn_id(fault_head_conn);
  assign o_fault_code  = fault_head_code;

  // STATE UPDATES
  logic [CONNS-1:0] enabling;
  logic [CONNS-1:0] disabling;
  logic [CONNS-1:0] close_set;
  logic [CONNS-1:0] mark_clear;
  logic [CONNS-1:0] seq_clear;
  logic [CONNS-1:0] complete_set;
  logic [CONNS-1:0] report_clear;

  always_comb begin
    enabling = '0;
    disabling = '0;
    close_set = '0;
    mark_clear = '0;
    seq_clear = '0;
    complete_set = '0;
    report_clear = '0;
    if (i_commit_valid) begin
      enabling[i_commit_conn]  = i_commit_enable && !enabled_r[i_commit_conn];
      disabling[i_commit_conn] = !i_commit_enable;
    end
    if (i_close_valid && conn_in_range(i_close_conn)) begin
      close_set[i_close_conn[CONN_W-1:0]] = 1'b1;
    end
    if (mark_send) begin
      mark_clear[mark_pick_index_r] = 1'b1;
    end
    if (seq_start) begin
      seq_clear[seq_pick_index_r] = 1'b1;
    end
    if (seq_complete) begin
      complete_set[seq_conn_r] = 1'b1;
    end
    if (fault_take) begin
      report_clear[fault_head_conn] = 1'b1;
    end
  end

  // An enable clears every bit of the connection. Nothing else can meet it, because the
  // connection was disabled and so had no fence.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      enabled_r <= '0;
      open_r <= '0;
      mark_r <= '0;
      seq_r <= '0;
      fenced_r <= '0;
      closed_r <= '0;
      reported_r <= '0;
    end else begin
      enabled_r <= (enabled_r | enabling) & ~disabling;
      open_r <= (open_r | opening) & ~enabling;
      mark_r <= (mark_r | opening) & ~mark_clear & ~enabling;
      seq_r <= (seq_r | mark_clear) & ~seq_clear & ~enabling;
      fenced_r <= (fenced_r | complete_set) & ~enabling;
      closed_r <= (closed_r | (close_set & enabled_r)) & ~enabling;
      reported_r <= (reported_r | complete_set) & ~report_clear & ~enabling;
    end
  end

  // FENCE WRITE
  // The response waits while the connection has a mark to send, also one opened by a fault just
  // before, so no byte is taken after the response without the connection being stopped.
  logic write_wait_r;
  logic write_in_range_r;
  logic [CONN_W-1:0] write_conn_r;

  assign o_write_done = write_wait_r && !(write_in_range_r && mark_r[write_conn_r]);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_wait_r <= 1'b0;
      write_in_range_r <= 1'b0;
      write_conn_r <= '0;
    end else if (i_write_valid) begin
      write_wait_r <= 1'b1;
      write_in_range_r <= conn_in_range(i_write_conn);
      write_conn_r <= i_write_conn[CONN_W-1:0];
    end else if (o_write_done) begin
      write_wait_r <= 1'b0;
    end
  end

  // STATUS
  // Not registered, so a read right after the response of a FAULT_POP or a commit sees its effect.
  assign o_status_enabled  = enabled_r[i_status_conn];
  assign o_status_fencing  = open_r[i_status_conn] && !fenced_r[i_status_conn];
  assign o_status_fenced   = fenced_r[i_status_conn];
  assign o_status_closed   = closed_r[i_status_conn];
  assign o_status_reported = reported_r[i_status_conn];

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [FENCE_ACKS-1:0] ack_expected;
  logic [CONN_W-1:0] fence_conn;
  int reported_count;

  assign ack_expected = (seq_state_r == SEQ_WAIT) ? seq_need & ~seq_acks_r : '0;
  assign fence_conn = o_fence.conn[CONN_W-1:0];
  assign reported_count = $countones(reported_r);

  a_write_needs_no_wait :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_write_valid |-> !write_wait_r);

  a_one_command_a_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(mark_send && seq_issue));

  a_ack_only_while_current :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_fence_ack & ~ack_expected) == '0);

  a_mark_of_enabled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_fence.valid |-> enabled_r[fence_conn] && open_r[fence_conn]);

  a_pending_only_when_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ((mark_r | seq_r | fenced_r) & ~open_r) == '0 && (mark_r & seq_r) == '0 &&
      ((mark_r | seq_r) & ~enabled_r) == '0);

  a_reported_only_when_fenced :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (reported_r & ~fenced_r) == '0);

  a_sequence_not_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      seq_state_r != SEQ_IDLE |-> !mark_r[seq_conn_r] && !seq_r[seq_conn_r] &&
      !fenced_r[seq_conn_r] && enabled_r[seq_conn_r]);

  a_commit_never_meets_fence :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ((enabling | disabling) & (mark_r | seq_r)) == '0);

  a_disable_only_fenced :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (disabling & enabled_r & ~(fenced_r & closed_r & ~reported_r)) == '0);

  a_fault_push_has_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) seq_state_r == SEQ_PUSH |-> fault_ready);

  a_fault_one_entry_per_conn :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fault_push |-> !reported_r[seq_conn_r]);

  a_fault_count_matches :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      int'(fault_count_r) == reported_count && int'(fault_count_r) <= CONNS);

  a_fault_head_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      fault_count_r != '0 |-> fault_head_valid && reported_r[fault_head_conn]);
`endif

endmodule
