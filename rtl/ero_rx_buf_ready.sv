// Readable and requested byte counts of every list, the ready vectors and the status port.
module ero_rx_buf_ready
  import ero_pkg::*;
#(
    parameter int CONNS = 1024,
    localparam int CONN_A_W = $clog2(CONNS),
    localparam int POS_W = CREDIT_W + 1,
    localparam int REQ_LEN_W = 13
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic                i_init_valid,
    input logic [CONN_A_W-1:0] i_init_index,
    input logic                i_init_done,

    input  logic        i_rd_valid,
    input  rxb_rd_req_t i_rd,
    output logic        o_rd_ready,
    input  logic        i_drain_ready,

    output logic                  o_trim_valid,
    output logic  [REQ_LEN_W-1:0] o_trim_len,
    output logic                  o_reach_valid,    // every request, in request order
    output list_e                 o_reach_list,
    output logic                  o_reach,          // the request takes every readable byte
    output logic  [    POS_W-1:0] o_reach_position, // stream position where the request ends

    input logic      i_need_valid,
    input rxb_need_t i_need,

    input  logic                 i_readable_valid,
    input  logic  [CONN_A_W-1:0] i_readable_conn,
    input  list_e                i_readable_list,
    input  logic  [   POS_W-1:0] i_readable_frontier,
    output logic                 o_readable_ready,

    input logic                i_ctl_rise_valid,
    input logic [CONN_A_W-1:0] i_ctl_rise_conn,

    input  logic                i_ctl_readable_valid,
    input  logic [CONN_A_W-1:0] i_ctl_readable_conn,
    input  logic [   POS_W-1:0] i_ctl_readable_frontier,
    input  logic                i_ctl_readable_rec_end,
    output logic                o_ctl_readable_ready,

    input  logic                i_msg_valid,
    input  logic [CONN_A_W-1:0] i_msg_conn,
    input  logic                i_msg_all_arrived,
    input  logic                i_msg_need_reset,
    input  logic [   POS_W-1:0] i_msg_arrived_end,
    output logic                o_msg_ready,

    input  logic                i_flush_valid,
    input  logic [CONN_A_W-1:0] i_flush_conn,
    output logic                o_flush_ready,
    output logic                o_flush_valid,
    output logic [CONN_A_W-1:0] o_flush_conn,
    output logic [   POS_W-1:0] o_flush_data_len,
    output logic [   POS_W-1:0] o_flush_ctl_len,

    input  logic                      i_stat_valid,
    input  logic      [CONN_ID_W-1:0] i_stat_conn,
    output logic                      o_stat_valid,
    output rxb_stat_t                 o_stat,

    output logic [CONNS-1:0] o_rdy_data,
    output logic [CONNS-1:0] o_rdy_ctl
);

  typedef struct packed {
    logic [POS_W-1:0]    readable;   // stream position up to which bytes are readable
    logic [POS_W-1:0]    requested;  // stream position up to which bytes are requested
    logic [CREDIT_W-1:0] need;
  } list_state_t;

  typedef struct packed {
    logic             all_arrived;
    logic [POS_W-1:0] arrived_end;  // data plus control position when the flag rose
    logic [POS_W-1:0] ctl_start;    // start of the newest control record not wholly readable
    logic [POS_W-1:0] ctl_offer;    // control bytes offered up to here, never moving back
    list_state_t      ctl;
    list_state_t      data;
  } word_t;

  typedef enum logic [1:0] {
    EV_REQUEST  = 2'd0,
    EV_NEED     = 2'd1,
    EV_MESSAGE  = 2'd2,
    EV_READABLE = 2'd3
  } event_kind_e;

  typedef struct packed {
    logic                valid;
    event_kind_e         kind;
    logic [CONN_A_W-1:0] conn;
    list_e               list;
    logic [POS_W-1:0]    value;
    logic                rec_end;      // a control readable position that ends a record
    logic                all_arrived;
    logic                need_reset;
    logic                flush;        // a message that drops both lists of a fenced connection
  } event_t;

  localparam word_t INIT_WORD = '{
      all_arrived: 1'b1,
      arrived_end: '0,
      ctl_start: '0,
      ctl_offer: '0,
      ctl: '{readable: '0, requested: '0, need: CREDIT_W'(1)},
      data: '{readable: '0, requested: '0, need: CREDIT_W'(1)}
  };

  // ALL ARRIVED
  // The credit engine's flag rises with the sum of both lists' write positions after the event
  // that raised it. The flag counts only once the readable positions add up to that sum, because
  // the readable events of the last bytes may come after the message. Each readable position
  // lags its write position by less than half the range, so the sum matches only when both do.
  function automatic logic arrived_readable(
      input logic all_arrived, input logic [POS_W-1:0] data_readable,
      input logic [POS_W-1:0] ctl_readable, input logic [POS_W-1:0] arrived_end);
    return all_arrived && data_readable + ctl_readable == arrived_end;
  endfunction

  function automatic logic list_ready(input list_state_t state, input logic all_arrived);
    logic [POS_W-1:0] available;
    available = state.readable - state.requested;
    return available >= POS_W'(state.need) || (all_arrived && available != '0);
  endfunction

  // WHOLE CONTROL BYTES
  // Control bytes are offered up to the newest record end, or within a record longer than one
  // cap beat up to its newest beat end (record start + 4 + 64k). Once every granted byte has
  // arrived, no byte can follow until some are freed, so every readable byte is offered.
  localparam int FIRST_BEAT = REC_HDR_BYTES + BEAT_BYTES;

  function automatic logic [POS_W-1:0] whole_end(input logic [POS_W-1:0] start,
                                                 input logic [POS_W-1:0] readable);
    logic [POS_W-1:0] span;
    logic [POS_W-1:0] beats;
    span  = readable - start;
    beats = (span - POS_W'(REC_HDR_BYTES)) & ~POS_W'(BEAT_BYTES - 1);
    return (span >= POS_W'(FIRST_BEAT)) ? start + POS_W'(REC_HDR_BYTES) + beats : start;
  endfunction

  // Bytes once offered stay offered, so a request within a status is never cut when the flag
  // clears. Positions wrap, and the later of two lies less than half the range ahead.
  function automatic logic [POS_W-1:0] offer_after(
      input logic [POS_W-1:0] offer, input logic [POS_W-1:0] readable,
      input logic [POS_W-1:0] start, input logic all_arrived);
    logic [POS_W-1:0] whole;
    logic [POS_W-1:0] ahead;
    whole = whole_end(start, readable);
    ahead = whole - offer;
    if (all_arrived) begin
      return readable;
    end
    return ahead[POS_W-1] ? offer : whole;
  endfunction

  function automatic logic ctl_ready(input logic [POS_W-1:0] requested,
                                     input logic [CREDIT_W-1:0] need, input logic [POS_W-1:0] offer,
                                     input logic all_arrived);
    logic [POS_W-1:0] offered;
    offered = offer - requested;
    return offered >= POS_W'(need) || (all_arrived && offered != '0);
  endfunction

  // EVENT SELECTION
  // A request enters S0 in the cycle it is accepted, so the status sees it at once. A need waits
  // one cycle in its register and always gets the next slot, because o_rd_ready is dropped for
  // that cycle. Credit messages come next, then a flush, then control readable events, which hold
  // requests off for a cycle when they wait, and data readable events take turns with requests.
  logic ready_r;
  logic need_held_r;
  rxb_need_t need_r;
  logic request_fire;
  event_t s0_event;
  event_t s1_event;
  event_t s2_event;

  assign o_rd_ready   = ready_r && i_drain_ready;
  assign request_fire = i_rd_valid && o_rd_ready;

  always_comb begin
    s0_event = '0;
    o_msg_ready = 1'b0;
    o_flush_ready = 1'b0;
    o_ctl_readable_ready = 1'b0;
    o_readable_ready = 1'b0;
    if (request_fire) begin
      s0_event.valid = 1'b1;
      s0_event.kind  = EV_REQUEST;
      s0_event.conn  = i_rd.conn[CONN_A_W-1:0];
      s0_event.list  = i_rd.list;
      s0_event.value = POS_W'(i_rd.len);
    end else if (need_held_r) begin
      s0_event.valid = 1'b1;
      s0_event.kind  = EV_NEED;
      s0_event.conn  = need_r.conn[CONN_A_W-1:0];
      s0_event.list  = need_r.list;
      s0_event.value = POS_W'(need_r.bytes);
    end else if (i_msg_valid && i_init_done) begin
      o_msg_ready = 1'b1;
      s0_event.valid = 1'b1;
      s0_event.kind = EV_MESSAGE;
      s0_event.conn = i_msg_conn;
      s0_event.value = i_msg_arrived_end;
      s0_event.all_arrived = i_msg_all_arrived;
      s0_event.need_reset = i_msg_need_reset;
    end else if (i_flush_valid && i_init_done) begin
      o_flush_ready  = 1'b1;
      s0_event.valid = 1'b1;
      s0_event.kind  = EV_MESSAGE;
      s0_event.conn  = i_flush_conn;
      s0_event.flush = 1'b1;
    end else if (i_ctl_readable_valid && i_init_done) begin
      o_ctl_readable_ready = 1'b1;
      s0_event.valid = 1'b1;
      s0_event.kind = EV_READABLE;
      s0_event.conn = i_ctl_readable_conn;
      s0_event.list = LIST_CTL;
      s0_event.value = i_ctl_readable_frontier;
      s0_event.rec_end = i_ctl_readable_rec_end;
    end else if (i_readable_valid && i_init_done) begin
      o_readable_ready = 1'b1;
      s0_event.valid = 1'b1;
      s0_event.kind = EV_READABLE;
      s0_event.conn = i_readable_conn;
      s0_event.list = i_readable_list;
      s0_event.value = i_readable_frontier;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ready_r <= 1'b0;
      need_held_r <= 1'b0;
    end else begin
      ready_r <= i_init_done && !i_need_valid && !(i_msg_valid && !o_msg_ready) &&
          !(i_flush_valid && !o_flush_ready) && !(i_ctl_readable_valid && !o_ctl_readable_ready) &&
          !(i_readable_valid && !o_readable_ready && ready_r);
      need_held_r <= i_need_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    need_r <= i_need;
  end

  // STATE RAMS
  // The second copy serves the status port, written with the first.
  word_t ram_rdata;
  word_t stat_rdata;
  logic write_valid;
  logic [CONN_A_W-1:0] write_conn;
  word_t write_word;
  logic last_write_valid;
  logic [CONN_A_W-1:0] last_write_conn;
  word_t last_write_word;

  ero_ram_1r1w #(
      .DEPTH(CONNS),
      .WIDTH($bits(word_t))
  ) u_state_ram (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_re   (s0_event.valid),
      .i_raddr(s0_event.conn),
      .o_rdata(ram_rdata),
      .i_we   (write_valid),
      .i_waddr(write_conn),
      .i_wdata(write_word)
  );

  ero_ram_1r1w #(
      .DEPTH(CONNS),
      .WIDTH($bits(word_t))
  ) u_status_ram (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_re   (i_stat_valid),
      .i_raddr(i_stat_conn[CONN_A_W-1:0]),
      .o_rdata(stat_rdata),
      .i_we   (write_valid),
      .i_waddr(write_conn),
      .i_wdata(write_word)
  );

  // S1 AND S2
  word_t s2_word;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_event.valid <= 1'b0;
      s2_event.valid <= 1'b0;
    end else begin
      s1_event <= s0_event;
      s2_event <= s1_event;
    end
  end

  always_ff @(posedge i_clk) begin
    s2_word <= (last_write_valid && last_write_conn == s1_event.conn) ? last_write_word : ram_rdata;
  end

  // S2: UPDATE
  // A control request takes at most the bytes its list offers, and none when it offers none.
  // The length taken goes to the drain, which loads the request only with it.
  word_t current_word;
  word_t next_word;
  logic next_complete;
  list_state_t current_list;
  list_state_t next_list;
  logic [POS_W-1:0] ctl_left;
  logic [POS_W-1:0] request_len;
  logic trim_valid_r;
  logic [REQ_LEN_W-1:0] trim_len_r;
  logic reach_valid_r;
  list_e reach_list_r;
  logic reach_r;
  logic [POS_W-1:0] reach_position_r;

  assign ctl_left = current_word.ctl_offer - current_word.ctl.requested;
  assign request_len = (s2_event.list == LIST_CTL && ctl_left < s2_event.value) ? ctl_left :
      s2_event.value;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      trim_valid_r  <= 1'b0;
      reach_valid_r <= 1'b0;
    end else begin
      trim_valid_r  <= s2_event.valid && s2_event.kind == EV_REQUEST && s2_event.list == LIST_CTL;
      reach_valid_r <= s2_event.valid && s2_event.kind == EV_REQUEST;
    end
    trim_len_r <= REQ_LEN_W'(request_len);
    reach_list_r <= s2_event.list;
    reach_r <= current_list.requested + request_len == current_list.readable;
    reach_position_r <= current_list.requested + request_len;
  end

  assign o_trim_valid     = trim_valid_r;
  assign o_trim_len       = trim_len_r;
  assign o_reach_valid    = reach_valid_r;
  assign o_reach_list     = reach_list_r;
  assign o_reach          = reach_r;
  assign o_reach_position = reach_position_r;

  // FLUSH LENGTHS
  // A flush drops every readable byte not yet requested, and the drain frees the cells that hold
  // them.
  logic flush_valid_r;
  logic [CONN_A_W-1:0] flush_conn_r;
  logic [POS_W-1:0] flush_data_len_r;
  logic [POS_W-1:0] flush_ctl_len_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      flush_valid_r <= 1'b0;
    end else begin
      flush_valid_r <= s2_event.valid && s2_event.kind == EV_MESSAGE && s2_event.flush;
    end
    flush_conn_r <= s2_event.conn;
    flush_data_len_r <= current_word.data.readable - current_word.data.requested;
    flush_ctl_len_r <= current_word.ctl.readable - current_word.ctl.requested;
  end

  assign o_flush_valid = flush_valid_r;
  assign o_flush_conn = flush_conn_r;
  assign o_flush_data_len = flush_data_len_r;
  assign o_flush_ctl_len = flush_ctl_len_r;

  always_comb begin
    current_word = (last_write_valid && last_write_conn == s2_event.conn) ? last_write_word :
        s2_word;
    current_list = (s2_event.list == LIST_CTL) ? current_word.ctl : current_word.data;
    next_list = current_list;
    next_word = current_word;
    case (s2_event.kind)
      EV_REQUEST: next_list.requested = current_list.requested + request_len;
      EV_NEED: next_list.need = CREDIT_W'(s2_event.value);
      EV_READABLE: begin
        next_list.readable = s2_event.value;
        if (s2_event.list == LIST_CTL && s2_event.rec_end) begin
          next_word.ctl_start = s2_event.value;
        end
      end
      default: begin
        if (s2_event.flush) begin
          next_word.data.requested = current_word.data.readable;
          next_word.ctl.requested = current_word.ctl.readable;
          next_word.ctl_start = current_word.ctl.readable;
        end else begin
          next_word.all_arrived = s2_event.all_arrived;
          if (s2_event.all_arrived && !current_word.all_arrived) begin
            next_word.arrived_end = s2_event.value;
          end
        end
        // An enable starts the control list at a record start.
        if (s2_event.need_reset) begin
          next_word.data.need = CREDIT_W'(1);
          next_word.ctl.need  = CREDIT_W'(1);
          next_word.ctl_start = current_word.ctl.readable;
        end
      end
    endcase
    if (s2_event.kind != EV_MESSAGE) begin
      if (s2_event.list == LIST_CTL) begin
        next_word.ctl = next_list;
      end else begin
        next_word.data = next_list;
      end
    end
    next_complete = arrived_readable(next_word.all_arrived, next_word.data.readable,
                                     next_word.ctl.readable, next_word.arrived_end);
    next_word.ctl_offer = offer_after(current_word.ctl_offer, next_word.ctl.readable,
                                      next_word.ctl_start, next_complete);
  end

  always_comb begin
    write_valid = s2_event.valid;
    write_conn  = s2_event.conn;
    write_word  = next_word;
    if (i_init_valid) begin
      write_valid = 1'b1;
      write_conn  = i_init_index;
      write_word  = INIT_WORD;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_write_valid <= 1'b0;
    end else begin
      if (write_valid) begin
        last_write_valid <= 1'b1;
        last_write_conn  <= write_conn;
        last_write_word  <= write_word;
      end
    end
  end

  // S3: READY VECTORS
  logic s3_valid;
  logic s3_flush;
  logic s3_complete;
  logic [CONN_A_W-1:0] s3_conn;
  word_t s3_word;
  logic [CONNS-1:0] rdy_data_r;
  logic [CONNS-1:0] rdy_ctl_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s3_valid <= 1'b0;
    end else begin
      s3_valid <= s2_event.valid;
    end
    s3_flush <= s2_event.kind == EV_MESSAGE && s2_event.flush;
    s3_complete <= next_complete;
    s3_conn <= s2_event.conn;
    s3_word <= next_word;
  end

  // A control list whose need is one byte (the default after an enable) is ready with a whole
  // record, so its bit rises as the cell write that ends a record issues, ahead of the readable
  // event. The rise wins over an older event in S3, and the readable event overwrites it when it
  // gets there.
  logic [CONNS-1:0] ctl_need_one_r;
  logic s3_ready_data;
  logic s3_ready_ctl;

  assign s3_ready_data = list_ready(s3_word.data, s3_complete) && !s3_flush;
  assign s3_ready_ctl = ctl_ready(
      s3_word.ctl.requested, s3_word.ctl.need, s3_word.ctl_offer, s3_complete
  ) && !s3_flush;

  // The control list's readiness follows its offered position alone.
  logic unused_s3_ctl;
  assign unused_s3_ctl = ^{s3_word.ctl_start, s3_word.ctl.readable, s3_word.all_arrived,
                           s3_word.arrived_end};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ctl_need_one_r <= '1;
    end else if (i_init_valid) begin
      ctl_need_one_r[i_init_index] <= 1'b1;
    end else if (s2_event.valid && s2_event.kind == EV_NEED && s2_event.list == LIST_CTL) begin
      ctl_need_one_r[s2_event.conn] <= s2_event.value <= POS_W'(1);
    end else if (s2_event.valid && s2_event.kind == EV_MESSAGE && s2_event.need_reset) begin
      ctl_need_one_r[s2_event.conn] <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rdy_data_r <= '0;
      rdy_ctl_r  <= '0;
    end else begin
      // Bit by bit, so the late rise only gates the connection's own decode.
      for (int conn = 0; conn < CONNS; conn++) begin
        if (s3_valid && s3_conn == CONN_A_W'(conn)) begin
          rdy_data_r[conn] <= s3_ready_data;
          rdy_ctl_r[conn]  <= s3_ready_ctl;
        end
        if (i_ctl_rise_valid && i_ctl_rise_conn == CONN_A_W'(conn) && ctl_need_one_r[conn]) begin
          rdy_ctl_r[conn] <= 1'b1;
        end
      end
    end
  end

  assign o_rdy_data = rdy_data_r;
  assign o_rdy_ctl  = rdy_ctl_r;

  // STATUS
  // The status holds every request accepted up to its own cycle. The RAM copy misses the writes
  // of the last two events, which are taken from the last-write register and from the requests
  // still in S1 and S2.
  logic stat_valid_r;
  logic [CONN_A_W-1:0] stat_conn_r;
  logic [POS_W-1:0] pending_data;
  logic [POS_W-1:0] pending_ctl;
  word_t stat_word;
  logic stat_out_valid_r;
  rxb_stat_t stat_out_r;

  logic [1:0] pending_request;
  logic [1:0][CONN_A_W-1:0] pending_conn;
  list_e [1:0] pending_list;
  logic [1:0][POS_W-1:0] pending_len;

  // The requests of the status cycle and the one before are in S1 and S2 a cycle later.
  assign pending_request = {
    s2_event.valid && s2_event.kind == EV_REQUEST, s1_event.valid && s1_event.kind == EV_REQUEST
  };
  assign pending_conn = {s2_event.conn, s1_event.conn};
  assign pending_list = {s2_event.list, s1_event.list};
  assign pending_len = {s2_event.value, s1_event.value};

  // Readable events and credit messages in S1 and S2 are not yet in the RAM copy either, and are
  // applied in order, the older first. Control requests in S1 and S2 count with their full
  // length, so for two cycles a request beyond the offered bytes shows as none left.
  logic [POS_W-1:0] stat_readable_data;
  logic [POS_W-1:0] stat_readable_ctl;
  logic [POS_W-1:0] stat_start_ctl;
  logic [POS_W-1:0] stat_offer_ctl;
  logic stat_all_arrived;
  logic [POS_W-1:0] stat_arrived_end;
  logic stat_complete;
  logic stat_flushed;
  logic [POS_W-1:0] stat_ctl_left;
  event_t [1:0] pending_event;

  assign pending_event = {s2_event, s1_event};

  always_comb begin
    stat_readable_data = stat_word.data.readable;
    stat_readable_ctl  = stat_word.ctl.readable;
    stat_start_ctl     = stat_word.ctl_start;
    stat_offer_ctl     = stat_word.ctl_offer;
    stat_all_arrived   = stat_word.all_arrived;
    stat_arrived_end   = stat_word.arrived_end;
    stat_flushed       = 1'b0;
    for (int stage = 1; stage >= 0; stage--) begin
      if (pending_event[stage].valid && pending_event[stage].conn == stat_conn_r) begin
        if (pending_event[stage].kind == EV_READABLE) begin
          if (pending_event[stage].list == LIST_CTL) begin
            stat_readable_ctl = pending_event[stage].value;
            if (pending_event[stage].rec_end) begin
              stat_start_ctl = pending_event[stage].value;
            end
          end else begin
            stat_readable_data = pending_event[stage].value;
          end
        end else if (pending_event[stage].kind == EV_MESSAGE && pending_event[stage].flush) begin
          stat_flushed = 1'b1;
        end else if (pending_event[stage].kind == EV_MESSAGE) begin
          if (pending_event[stage].all_arrived && !stat_all_arrived) begin
            stat_arrived_end = pending_event[stage].value;
          end
          stat_all_arrived = pending_event[stage].all_arrived;
          if (pending_event[stage].need_reset) begin
            stat_start_ctl = stat_readable_ctl;
          end
        end
        stat_complete = arrived_readable(stat_all_arrived, stat_readable_data, stat_readable_ctl,
                                         stat_arrived_end);
        stat_offer_ctl =
            offer_after(stat_offer_ctl, stat_readable_ctl, stat_start_ctl, stat_complete);
      end
    end
    stat_complete =
        arrived_readable(stat_all_arrived, stat_readable_data, stat_readable_ctl, stat_arrived_end);
  end

  assign stat_ctl_left = stat_offer_ctl - stat_word.ctl.requested - pending_ctl;

  always_comb begin
    pending_data = '0;
    pending_ctl  = '0;
    for (int stage = 0; stage < 2; stage++) begin
      if (pending_request[stage] && pending_conn[stage] == stat_conn_r) begin
        if (pending_list[stage] == LIST_CTL) begin
          pending_ctl = pending_ctl + pending_len[stage];
        end else begin
          pending_data = pending_data + pending_len[stage];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stat_valid_r <= 1'b0;
      stat_out_valid_r <= 1'b0;
    end else begin
      stat_valid_r <= i_stat_valid;
      stat_out_valid_r <= stat_valid_r;
    end
    stat_conn_r <= i_stat_conn[CONN_A_W-1:0];
    stat_out_r.data_bytes <= stat_flushed ? '0 :
        CREDIT_W'(stat_readable_data - stat_word.data.requested - pending_data);
    stat_out_r.ctl_bytes <= (stat_flushed || stat_ctl_left[POS_W-1]) ? '0 :
        CREDIT_W'(stat_ctl_left);
    stat_out_r.all_arrived <= stat_complete;
  end

  assign stat_word = (last_write_valid && last_write_conn == stat_conn_r) ? last_write_word :
      stat_rdata;
  assign o_stat_valid = stat_out_valid_r;
  assign o_stat = stat_out_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [POS_W-1:0] available_now;
  logic [POS_W-1:0] readable_step;
  logic [POS_W-1:0] arrived_gap;

  assign available_now = current_list.readable - current_list.requested;
  assign readable_step = s2_event.value - current_list.readable;
  assign arrived_gap   = next_word.arrived_end - next_word.data.readable - next_word.ctl.readable;

  a_request_within_readable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s2_event.valid && s2_event.kind == EV_REQUEST |-> request_len <= available_now);

  a_ctl_within_offer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s2_event.valid |-> !ctl_left[POS_W-1] &&
      ctl_left <= current_word.ctl.readable - current_word.ctl.requested);

  a_data_request_within_readable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s2_event.valid && s2_event.kind == EV_REQUEST && s2_event.list == LIST_DATA |->
      s2_event.value <= available_now);

  a_request_length :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rd_valid |-> i_rd.len != '0 && i_rd.len <= 13'(BURST_MAX));

  a_request_conn_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_valid |-> 32'(i_rd.conn) < (CONNS));

  a_need_conn_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_need_valid |-> 32'(i_need.conn) < (CONNS));

  a_stat_conn_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_stat_valid |-> 32'(i_stat_conn) < (CONNS));

  a_readable_forward :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s2_event.valid && s2_event.kind == EV_READABLE |->
      readable_step <= POS_W'(2 ** CREDIT_W));

  // No byte beyond the arrived end is readable while the flag is set, because the message that
  // clears it is sent with the grant, long before those bytes can arrive.
  a_readable_within_arrived :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s2_event.valid && next_word.all_arrived |-> !arrived_gap[POS_W-1]);

  a_need_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) need_held_r |-> !request_fire);

  a_request_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rd_valid && !o_rd_ready |=> i_rd_valid && $stable(
      i_rd
  ));
`endif

endmodule
