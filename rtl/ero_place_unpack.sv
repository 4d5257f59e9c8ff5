// Control list unpacker: splits read bytes into short records and long-record fragments.
module ero_place_unpack
  import ero_pkg::*;
  import ero_place_pkg::*;
#(
    parameter int CONNS = 1024,
    parameter int CTL_BEATS = 8,
    parameter int CPLAN_DEPTH = 8,
    parameter int EXQ_DEPTH = 64,
    localparam int CONN_W = $clog2(CONNS),
    localparam int EXQ_W = $clog2(EXQ_DEPTH + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Control list beats and read plans
    input  logic               i_beat_valid,
    input  rxb_rd_beat_t       i_beat,
    output logic               o_beat_pop,
    input  logic               i_cplan_valid,
    output logic               o_cplan_ready,
    input  cplan_t             i_cplan,
    output logic         [3:0] o_cplan_free,

    // State write-back at the end of each read
    output logic                 o_cstate_wr_valid,
    input  logic                 i_cstate_wr_ready,
    output logic    [CONN_W-1:0] o_cstate_wr_conn,
    output cstate_t              o_cstate_wr,

    // Records and SQE fragments towards the capsule stage, and the tags of the two records that
    // the capsule stage looks up when it can take them
    output logic                    o_out_valid,
    input  logic                    i_out_ready,
    output unpack_out_t             o_out,
    output logic        [1:0][15:0] o_look_tag,

    // Exception queue
    input  logic [    CONNS-1:0] i_fenced,
    output logic                 o_exq_valid,
    input  logic                 i_exq_ready,
    output logic [CONN_ID_W-1:0] o_exq_conn,
    output logic [   BEAT_W-1:0] o_exq_data,
    output logic [ NBYTES_W-1:0] o_exq_nbytes,
    output logic                 o_exq_first,
    output logic                 o_exq_last,
    output logic [    EXQ_W-1:0] o_exq_count,
    output logic                 o_exq_release_valid,
    output logic [RESERVE_W-1:0] o_exq_release
);

  localparam int LEFT_W = READ_LEN_W + 1;
  localparam int WIN_BYTES = BEAT_BYTES + 1;  // one beat from the head, plus the trailer byte
  localparam logic [7:0] SHORT_BYTES = 8'(REC_CQE_BYTES);

  // FIFO STATUS
  logic [$clog2(CTL_BEATS+1)-1:0] beats_count;
  logic beats_empty;
  logic beats_full;
  logic beats_ready;
  logic plans_empty;
  logic plans_full;
  logic exq_empty;
  logic exq_full;

  function automatic logic [CONN_ID_W-1:0] wide_conn(input logic [CONN_W-1:0] narrow);
    logic [CONN_ID_W-1:0] wide;
    wide = '0;
    wide[CONN_W-1:0] = narrow;
    return wide;
  endfunction


  typedef struct packed {
    logic [CONN_ID_W-1:0] conn;
    logic [BEAT_W-1:0]    data;
    logic [NBYTES_W-1:0]  nbytes;
    logic                 first;
    logic                 last;
  } exq_beat_t;

  // INPUT QUEUES
  logic beat_valid;
  rxb_rd_beat_t beat;
  logic beat_pop;
  logic plan_valid;
  cplan_t plan;
  logic plan_pop;
  logic [$clog2(CPLAN_DEPTH+1)-1:0] plan_count;

  // A beat that finds the FIFO empty and the window waiting goes straight into the window.
  logic bypass;
  logic [BEAT_W-1:0] fill_data;
  logic [BEAT_W-1:0] fill_clean;
  rxb_rd_beat_t fill_beat;
  logic [BEAT_BYTES-1:0] fill_keep;

  ero_fifo #(
      .WIDTH($bits(rxb_rd_beat_t)),
      .DEPTH(CTL_BEATS)
  ) u_beats (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_beat_valid && !bypass),
      .o_ready(beats_ready),
      .i_data (i_beat),
      .o_valid(beat_valid),
      .i_ready(beat_pop),
      .o_data (beat),
      .o_count(beats_count),
      .o_empty(beats_empty),
      .o_full (beats_full)
  );

  ero_fifo #(
      .WIDTH($bits(cplan_t)),
      .DEPTH(CPLAN_DEPTH)
  ) u_plans (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_cplan_valid),
      .o_ready(o_cplan_ready),
      .i_data (i_cplan),
      .o_valid(plan_valid),
      .i_ready(plan_pop),
      .o_data (plan),
      .o_count(plan_count),
      .o_empty(plans_empty),
      .o_full (plans_full)
  );

  assign o_cplan_free = 4'(CPLAN_DEPTH) - plan_count;

  // WINDOW
  // Two beats, slot A holding the head. A carry from the last read of the connection sits at the
  // top of slot A, so the head starts inside it.
  logic act_r;
  logic [CONN_W-1:0] conn_r;
  logic [LEFT_W-1:0] left_r;  // read bytes from the head on, not yet consumed
  logic [BEATS_W-1:0] beats_r;  // read beats not yet loaded
  logic [RESERVE_W-1:0] reserve_r;
  logic [BEAT_W-1:0] slot_a_r;
  logic [BEAT_W-1:0] slot_b_r;
  logic have_a_r;
  logic have_b_r;
  logic [LANE_W-1:0] head_r;
  cstate_t st_r;
  logic in_frag_r;
  logic frag_first_r;

  logic [2*BEAT_W-1:0] joined;
  logic [8*WIN_BYTES-1:0] win;
  logic [7:0] loaded;
  logic [LEFT_W-1:0] avail;

  // A beat that arrives while the window is empty is decoded in the cycle it arrives. Its records
  // then start at lane 0, so the tags to look up are taken from fixed lanes of the beat, which
  // keeps the lookup address off the window's shifter.
  logic early;
  logic [BEAT_W-1:0] slot_a;
  logic have_a;
  logic [2*BEAT_W-1:0] joined_kept;

  // The decode assumes the beat is there whenever the window waits for one, and only the step at
  // the end checks that it came, which keeps the drain's valid off the decode.
  logic spec;
  logic beat_in;

  assign spec = act_r && !have_a_r && beats_r != '0;
  assign beat_in = beat_valid || i_beat_valid;
  assign early = spec && beat_in;
  assign slot_a = spec ? fill_data : slot_a_r;
  assign have_a = have_a_r || spec;

  assign joined = {slot_b_r, slot_a};
  assign win = joined[8*int'(head_r)+:8*WIN_BYTES];
  assign joined_kept = {slot_b_r, slot_a_r};

  localparam int TAG_LANE = REC_HDR_BYTES + 12;  // CID in bytes 12..13 of a CQE

  // When the first record is no response capsule, both lookups take the second one's tag, so its
  // bank reads the right row.
  logic [ 7:0] look_type;
  logic [15:0] look_first;

  always_comb begin
    if (early) begin
      look_type = fill_clean[7:0];
      look_first = fill_clean[8*TAG_LANE+:16];
      o_look_tag[1] = fill_clean[8*(REC_CQE_BYTES+TAG_LANE)+:16];
    end else begin
      look_type = joined_kept[8*int'(head_r)+:8];
      look_first = joined_kept[8*(int'(head_r)+TAG_LANE)+:16];
      o_look_tag[1] = joined_kept[8*(int'(head_r)+REC_CQE_BYTES+TAG_LANE)+:16];
    end
    o_look_tag[0] = (look_type == REC_CQE) ? look_first : o_look_tag[1];
  end
  assign loaded = have_a ? (8'd64 - 8'(head_r)) + (have_b_r ? 8'd64 : 8'd0) : 8'd0;
  assign avail  = (left_r < LEFT_W'(loaded)) ? left_r : LEFT_W'(loaded);

  function automatic logic [7:0] win_byte(input logic [8*WIN_BYTES-1:0] window, input int index);
    return window[8*index+:8];
  endfunction

  function automatic logic is_short(input logic [7:0] rtype);
    return rtype == REC_CQE || rtype == REC_R2T;
  endfunction

  // RECORD DECODE
  logic [7:0] type0;
  logic [7:0] type1;
  logic short0;
  logic short1;
  logic sqe0;
  logic [LEFT_W-1:0] header_need;
  logic [LONG_W-1:0] raw_total;
  logic [LEN_W-1:0] raw_plen;
  logic [15:0] sqe_icd;
  logic sqe_trailer;
  logic pair_ok;
  logic [LONG_W-1:0] payload;

  assign type0 = win_byte(win, 0);
  assign type1 = win_byte(win, REC_CQE_BYTES);
  assign short0 = is_short(type0);
  assign short1 = is_short(type1);
  assign sqe0 = type0 == REC_SQE;
  assign header_need = short0 ? LEFT_W'(REC_CQE_BYTES) : sqe0 ? LEFT_W'(REC_HDR_BYTES) : LEFT_W'(8);
  assign raw_plen = win[8*CH_PLEN+:LEN_W];
  assign raw_total = (raw_plen > RAW_MAX) ? LONG_W'(RAW_MAX) :
                     (raw_plen < 32'd8) ? LONG_W'(8) : LONG_W'(raw_plen);
  assign sqe_icd = win[16+:16];
  assign sqe_trailer = win[8+RF_TRAILER];

  // Two response capsules share a beat only when their contexts sit in different banks.
  assign pair_ok = short1 && avail >= LEFT_W'(2 * REC_CQE_BYTES) &&
      !(type0 == REC_CQE && type1 == REC_CQE &&
        win[8*16+:2] == win[8*(REC_CQE_BYTES+16)+:2]);

  assign payload = st_r.long_remain - (st_r.trailer ? LONG_W'(TRAILER_BYTES) : '0);

  // Trailer status bit of every window byte, indexed by the fragment length
  logic [2**NBYTES_W-1:0] digest_bits;

  always_comb begin
    digest_bits = '0;
    for (int index = 0; index < WIN_BYTES; index++) begin
      digest_bits[index] = win[8*index+TS_DIGEST_ERR];
    end
  end

  // ACTION
  logic action;
  logic [7:0] consume;
  logic out_short;
  logic out_long;
  logic out_exq;
  logic carry_finish;
  cstate_t st_next;
  logic [NBYTES_W-1:0] emit_bytes;
  logic emit_frag_end;
  logic frag_last;
  logic emit_last;
  logic emit_digest;
  logic [LONG_W-1:0] limit;

  always_comb begin
    action = 1'b0;
    consume = '0;
    out_short = 1'b0;
    out_long = 1'b0;
    out_exq = 1'b0;
    carry_finish = 1'b0;
    st_next = st_r;
    emit_bytes = '0;
    emit_frag_end = 1'b0;
    frag_last = 1'b0;
    emit_last = 1'b0;
    emit_digest = 1'b0;
    limit = '0;

    if (!st_r.in_long) begin
      if (avail < header_need) begin
        if (left_r < header_need && avail == left_r) begin
          action = 1'b1;
          carry_finish = 1'b1;
        end
      end else if (short0) begin
        action = 1'b1;
        out_short = 1'b1;
        consume = pair_ok ? 2 * SHORT_BYTES : SHORT_BYTES;
      end else if (sqe0) begin
        action = 1'b1;
        consume = 8'(REC_HDR_BYTES);
        st_next.in_long = 1'b1;
        st_next.long_raw = 1'b0;
        st_next.trailer = sqe_trailer;
        st_next.first_sent = 1'b0;
        st_next.long_remain = LONG_W'(REC_SQE_BYTES - REC_HDR_BYTES) + LONG_W'(sqe_icd) +
            (sqe_trailer ? LONG_W'(TRAILER_BYTES) : '0);
      end else begin
        action = 1'b1;
        st_next.in_long = 1'b1;
        st_next.long_raw = 1'b1;
        st_next.trailer = 1'b0;
        st_next.first_sent = 1'b0;
        st_next.long_remain = raw_total;
      end
    end else if (payload == '0) begin
      // Trailer bytes left after the final fragment
      if (avail >= LEFT_W'(st_r.long_remain)) begin
        action = 1'b1;
        consume = 8'(st_r.long_remain);
        st_next.in_long = 1'b0;
        st_next.long_remain = '0;
      end else if (left_r < LEFT_W'(st_r.long_remain) && avail == left_r) begin
        action = 1'b1;
        carry_finish = 1'b1;
      end
    end else begin
      // A read that ends inside the trailer keeps back one payload byte, so the last fragment
      // is never empty and carries the digest status. The last fragment of a record with a
      // trailer is cut to one beat, so the trailer is in the window at its first beat. Whether a
      // fragment ends the record is known at its first beat, because limit and payload then
      // fall by the same bytes.
      if (LONG_W'(left_r) >= st_r.long_remain) begin
        if (st_r.trailer && payload > LONG_W'(BEAT_BYTES)) begin
          limit = (payload - 1'b1) & ~LONG_W'(BEAT_BYTES - 1);
        end else begin
          limit = payload;
          frag_last = 1'b1;
        end
      end else if (LONG_W'(left_r) >= payload) begin
        limit = payload - 1'b1;
      end else begin
        limit = LONG_W'(left_r);
      end
      emit_bytes = (limit > LONG_W'(BEAT_BYTES)) ? NBYTES_W'(BEAT_BYTES) : NBYTES_W'(limit);
      emit_frag_end = LONG_W'(emit_bytes) == limit;
      emit_last = emit_frag_end && frag_last;
      emit_digest = emit_last && st_r.trailer && digest_bits[emit_bytes];
      if (limit == '0) begin
        if (avail == left_r) begin
          action = 1'b1;
          carry_finish = 1'b1;
        end
      end else if (st_r.long_raw && !emit_last && emit_bytes != NBYTES_W'(BEAT_BYTES)) begin
        // A raw record leaves in whole beats but for its last, so the part beat at the end of a
        // read is carried.
        if (avail == left_r) begin
          action = 1'b1;
          carry_finish = 1'b1;
        end
      end else if (avail >= LEFT_W'(emit_bytes) + LEFT_W'(emit_last && st_r.trailer)) begin
        action = 1'b1;
        out_long = !st_r.long_raw;
        out_exq = st_r.long_raw;
        consume = 8'(emit_bytes);
        st_next.long_remain = st_r.long_remain - LONG_W'(emit_bytes);
        st_next.first_sent = 1'b1;
        if (emit_last && !st_r.trailer) begin
          st_next.in_long = 1'b0;
        end
      end
    end
  end

  // OUTPUTS
  logic exq_push_ready;
  logic wb_valid_r;
  logic wb_free;
  logic go;
  logic [LEFT_W-1:0] left_after;
  logic finish;
  logic [BEAT_BYTES-1:0] emit_keep;
  logic emit_first;

  assign emit_keep = low_mask(emit_bytes);
  assign emit_first = in_frag_r ? frag_first_r : !st_r.first_sent;
  assign wb_free = !wb_valid_r || i_cstate_wr_ready;
  assign left_after = left_r - LEFT_W'(consume);
  // An offered beat waits for the write-back register like a read's last step, so it is
  // consumed exactly when it is valid and ready.
  assign go = act_r && action && (!(out_short || out_long) || (i_out_ready && wb_free)) &&
      (!out_exq || exq_push_ready) && (!(carry_finish || left_after == '0) || wb_free) &&
      (!spec || beat_in);
  assign finish = go && (carry_finish || left_after == '0);

  always_comb begin
    o_out = '0;
    o_out.conn = wide_conn(conn_r);
    o_out.long_beat = out_long;
    o_out.rec[0].valid = out_short;
    o_out.rec[0].cqe = type0 == REC_CQE;
    o_out.rec[0].hold = win[8+RF_HOLD];
    o_out.rec[0].stamp = win[16+:COUNT_W];
    o_out.rec[0].data = win[8*REC_HDR_BYTES+:8*SHORT_DATA_BYTES];
    o_out.rec[1].valid = out_short && pair_ok;
    o_out.rec[1].cqe = type1 == REC_CQE;
    o_out.rec[1].hold = win[8*REC_CQE_BYTES+8+RF_HOLD];
    o_out.rec[1].stamp = win[8*REC_CQE_BYTES+16+:COUNT_W];
    o_out.rec[1].data = win[8*(REC_CQE_BYTES+REC_HDR_BYTES)+:8*SHORT_DATA_BYTES];
    for (int lane = 0; lane < BEAT_BYTES; lane++) begin
      o_out.data[8*lane+:8] = emit_keep[lane] ? win[8*lane+:8] : 8'd0;
    end
    o_out.nbytes = emit_bytes;
    o_out.frag_end = emit_frag_end;
    o_out.first = emit_first;
    o_out.last = frag_last;
    o_out.digest_err = emit_digest;
  end

  assign o_out_valid = act_r && action && (out_short || out_long) && wb_free && (!spec || beat_in);

  // EXCEPTION QUEUE
  exq_beat_t exq_in;
  exq_beat_t exq_out;
  logic [EXQ_W-1:0] exq_count;
  logic exq_head_valid;
  logic exq_pop;
  logic exq_shown_r;
  logic exq_cut;

  assign exq_in = '{
          conn: wide_conn(conn_r),
          data: o_out.data,
          nbytes: emit_bytes,
          first: !st_r.first_sent,
          last: emit_last
      };

  ero_fifo_ram #(
      .WIDTH($bits(exq_beat_t)),
      .DEPTH(EXQ_DEPTH)
  ) u_exq (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(go && out_exq),
      .o_ready(exq_push_ready),
      .i_data (exq_in),
      .o_valid(exq_head_valid),
      .i_ready(exq_pop),
      .o_data (exq_out),
      .o_count(exq_count),
      .o_empty(exq_empty),
      .o_full (exq_full)
  );

  // Beats of a fenced connection leave the queue without being offered. A beat already offered
  // stays until it is taken.
  assign exq_cut = exq_head_valid && !exq_shown_r && i_fenced[exq_out.conn[CONN_W-1:0]];
  assign o_exq_valid = exq_head_valid && !exq_cut;
  assign exq_pop = exq_cut || i_exq_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      exq_shown_r <= 1'b0;
    end else begin
      exq_shown_r <= o_exq_valid && !i_exq_ready;
    end
  end

  assign o_exq_conn = exq_out.conn;
  assign o_exq_data = exq_out.data;
  assign o_exq_nbytes = exq_out.nbytes;
  assign o_exq_first = exq_out.first;
  assign o_exq_last = exq_out.last;
  assign o_exq_count = exq_count;
  assign o_exq_release_valid = finish;
  assign o_exq_release = reserve_r;

  // STATE WRITE-BACK
  cstate_t wb_state;

  always_comb begin
    wb_state = st_next;
    wb_state.carry = '0;
    wb_state.carry_len = '0;
    if (carry_finish) begin
      wb_state.carry = win[8*CARRY_BYTES-1:0] << (8 * (CARRY_BYTES - int'(left_r)));
      wb_state.carry_len = 7'(left_r);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wb_valid_r <= 1'b0;
    end else if (finish) begin
      wb_valid_r <= 1'b1;
    end else if (i_cstate_wr_ready) begin
      wb_valid_r <= 1'b0;
    end
    if (finish) begin
      o_cstate_wr_conn <= conn_r;
      o_cstate_wr <= wb_state;
    end
  end

  assign o_cstate_wr_valid = wb_valid_r;

  // WINDOW UPDATE
  // A finished read hands the window to the next plan in the same cycle.
  logic load;
  logic [7:0] head_sum;
  logic [BEAT_W-1:0] base_a;
  logic [BEAT_W-1:0] base_b;
  logic base_have_a;
  logic base_have_b;
  logic [LANE_W-1:0] base_head;
  logic [BEATS_W-1:0] base_beats;
  logic fill;

  // A plan that follows the read before it on the same connection takes that read's end state,
  // from the finish in this cycle or from the write-back register.
  cstate_t load_state;

  assign load = plan_valid && (!act_r || finish);
  assign load_state = !plan.follow ? plan.state : finish ? wb_state : o_cstate_wr;
  assign plan_pop = load;
  assign head_sum = 8'(head_r) + consume;

  always_comb begin
    base_a = early ? fill_clean : slot_a_r;
    base_b = slot_b_r;
    base_have_a = have_a_r || early;
    base_have_b = have_b_r;
    base_head = head_r;
    base_beats = beats_r - BEATS_W'(early);
    if (load) begin
      base_a = '0;
      base_a[BEAT_W-1-:8*CARRY_BYTES] = load_state.carry;
      base_b = '0;
      base_have_a = load_state.carry_len != '0;
      base_have_b = 1'b0;
      base_head = LANE_W'(7'd64 - load_state.carry_len);
      base_beats = beats_of(plan.len);
    end else if (go) begin
      if (head_sum >= 8'd64) begin
        base_a = slot_b_r;
        base_have_a = have_b_r;
        base_have_b = 1'b0;
        base_head = LANE_W'(head_sum - 8'd64);
      end else begin
        base_head = LANE_W'(head_sum);
      end
    end
    if (!base_have_a) begin
      base_head = '0;
    end
  end

  // Only a beat decoded on arrival passes the FIFO, and a beat leaves the FIFO only into a slot
  // that is free at the start of the cycle, so neither waits for the decode. In steady state the
  // window holds one beat at the start of a cycle, so a beat a cycle still flows.
  assign fill = !spec && beat_valid && !(have_a_r && have_b_r) &&
      ((act_r && beats_r != '0) || (!act_r && plan_valid && beats_of(
      plan.len
  ) != '0));
  assign beat_pop = (fill || early) && beat_valid;
  assign bypass = early && !beat_valid;
  assign o_beat_pop = fill || early;
  // Lanes past a part beat are cleared before they are stored, so the window's registers and the
  // lookup tags never hold unknown bytes from the buffer. The decode takes the beat as it is.

  assign fill_beat = beat_valid ? beat : i_beat;
  assign fill_data = fill_beat.data;
  assign fill_keep = low_mask(fill_beat.nbytes);

  always_comb begin
    for (int lane = 0; lane < BEAT_BYTES; lane++) begin
      fill_clean[8*lane+:8] = fill_keep[lane] ? fill_beat.data[8*lane+:8] : 8'd0;
    end
  end

  always_ff @(posedge i_clk) begin
    // The window and its connection are reset as well, because the lookups read with addresses
    // taken from them in every cycle.
    if (!i_rst_n) begin
      act_r <= 1'b0;
      have_a_r <= 1'b0;
      have_b_r <= 1'b0;
      in_frag_r <= 1'b0;
      slot_a_r <= '0;
      slot_b_r <= '0;
      head_r <= '0;
      conn_r <= '0;
    end else begin
      if (load) begin
        act_r <= 1'b1;
      end else if (finish) begin
        act_r <= 1'b0;
      end
      have_a_r <= base_have_a || (fill && !base_have_a);
      have_b_r <= base_have_b || (fill && base_have_a);
      if (load) begin
        in_frag_r <= 1'b0;
      end else if (go && out_long) begin
        in_frag_r <= !emit_frag_end;
      end
      slot_a_r <= (fill && !base_have_a) ? fill_clean : base_a;
      slot_b_r <= (fill && base_have_a) ? fill_clean : base_b;
      head_r   <= base_head;
      if (load) begin
        conn_r <= plan.conn[CONN_W-1:0];
      end
    end

    beats_r <= base_beats - BEATS_W'(fill);

    if (load) begin
      left_r <= LEFT_W'(load_state.carry_len) + LEFT_W'(plan.len);
      reserve_r <= plan.reserve;
      st_r <= load_state;
    end else if (go) begin
      left_r <= left_after;
      st_r   <= st_next;
    end
    if (go && out_long && !in_frag_r) begin
      frag_first_r <= !st_r.first_sent;
    end
  end

  // UNUSED FIFO STATUS
  logic unused_fifo_status;
  logic unused_beat;

  assign unused_beat = ^{fill_beat.last, fill_beat.list};

  assign unused_fifo_status = ^{beats_count, beats_empty, beats_full, beats_ready, plans_empty,
                                plans_full, exq_empty, exq_full};

  // ASSERTIONS
`ifndef SYNTHESIS
  a_beat_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_beat_valid && !bypass |-> beats_ready);

  logic last_conn_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_conn_valid_r <= 1'b0;
    end else if (finish) begin
      last_conn_valid_r <= 1'b1;
    end
  end

  a_follow_same_conn :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      load && plan.follow |-> (finish ? conn_r : o_cstate_wr_conn) == plan.conn[CONN_W-1:0] &&
      (finish || last_conn_valid_r));

  // A fragment never spans two reads, so it holds at most the carry and one read of at most
  // 256 bytes: five beats.
  logic [2:0] frag_beats_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      frag_beats_r <= '0;
    end else if (go && out_long) begin
      frag_beats_r <= emit_frag_end ? '0 : frag_beats_r + 3'd1;
    end
  end

  a_fragment_beats :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) go && out_long |-> frag_beats_r < 3'd5);

  a_carry_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      finish && carry_finish |-> int'(left_r) < CARRY_BYTES);

  a_read_fully_loaded_at_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) finish |-> beats_r == BEATS_W'(early));

  a_consume_within_avail :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) go |-> LEFT_W'(consume) <= avail);

  logic frag_open_after;

  assign frag_open_after = (go && out_long) ? !emit_frag_end : in_frag_r;

  a_fragment_within_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) finish |-> !frag_open_after);

  a_out_taken_when_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (go && (out_short || out_long) |-> o_out_valid && i_out_ready) and
      (o_out_valid && i_out_ready |-> go));

  // The descriptor of a fragment is that of its first beat
  logic frag_desc_last_r;
  logic frag_desc_digest_r;

  always_ff @(posedge i_clk) begin
    if (go && out_long && !in_frag_r) begin
      frag_desc_last_r   <= o_out.last;
      frag_desc_digest_r <= o_out.digest_err;
    end
  end

  a_fragment_descriptor_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_out_valid && o_out.long_beat && in_frag_r |->
      o_out.last == frag_desc_last_r && o_out.digest_err == frag_desc_digest_r);
`endif

endmodule
