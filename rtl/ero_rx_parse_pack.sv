// Packs the record bytes of slices into chunks for the receive buffer.
module ero_rx_parse_pack
  import ero_pkg::*;
  import ero_rx_parse_pkg::*;
#(
    parameter int unsigned OUT_DEPTH = 4
) (
    input  logic                               i_clk,
    input  logic                               i_rst_n,
    input  logic                               i_valid,
    output logic                               o_ready,
    input  logic       [        CONN_ID_W-1:0] i_conn,
    input  logic       [           BEAT_W-1:0] i_data,
    input  logic       [8*RXP_REC_A_BYTES-1:0] i_rec_a,
    input  logic       [8*RXP_REC_B_BYTES-1:0] i_rec_b,
    input  rxp_plan_t  [     SLICE_PIECES-1:0] i_plan,
    input  logic       [         NBYTES_W-1:0] i_free,
    input  logic       [     RXP_RETIRE_W-1:0] i_retire,
    input  logic                               i_seg_end,
    input  logic                               i_close,
    input  logic                               i_fence,
    output logic                               o_chunk_valid,
    input  logic                               i_chunk_ready,
    output rxb_chunk_t                         o_chunk,
    output logic                               o_idle          // no job, no chunk waiting
);

  // The data list of a connection is packed across slices: the bytes after its last full chunk
  // are carried to the next slice and sent at the end of the segment, so a segment costs no more
  // chunks than beats. The control list is sent whole with every slice, for capsule latency.
  localparam int unsigned TOTAL_W = RXP_POS_W + 1;
  localparam int unsigned INDEX_W = 2;  // chunk index in one list of one slice
  localparam int unsigned BANK_DEPTH = OUT_DEPTH / 2;
  localparam int unsigned PEND_W = LANE_W;  // free credit held with the carry, up to 63
  localparam logic [RXP_RETIRE_W-1:0] FIELD_MAX = RXP_RETIRE_W'((1 << NBYTES_W) - 1);

  typedef enum logic [2:0] {
    STEP_HOLD  = 3'd0,  // send bytes held for another connection
    STEP_EXTRA = 3'd1,  // retire beyond one chunk's field
    STEP_CTL   = 3'd2,
    STEP_DATA  = 3'd3,
    STEP_FINAL = 3'd4,  // credit and flags alone
    STEP_NONE  = 3'd5
  } step_e;

  function automatic logic [BEAT_BYTES-1:0] lane_mask(logic [LANE_W-1:0] lo,
                                                      logic [NBYTES_W-1:0] len);
    logic [BEAT_BYTES-1:0] mask;
    for (int unsigned lane = 0; lane < BEAT_BYTES; lane++) begin
      mask[lane] = lane >= 32'(lo) && lane < 32'(lo) + 32'(len);
    end
    return mask;
  endfunction

  function automatic logic [RXP_REC_A_BYTES-1:0] record_mask(logic [7:0] len);
    logic [RXP_REC_A_BYTES-1:0] mask;
    for (int unsigned index = 0; index < RXP_REC_A_BYTES; index++) begin
      mask[index] = index < 32'(len);
    end
    return mask;
  endfunction

  function automatic logic [INDEX_W:0] chunks_for(logic [TOTAL_W-1:0] bytes);
    return (INDEX_W + 1)'(bytes[TOTAL_W-1:LANE_W]) + (INDEX_W + 1)'(bytes[LANE_W-1:0] != '0);
  endfunction

  // LAYOUT OF THE SLICE'S RECORD BYTES
  // Each piece adds its header record, its run of slice bytes and its trailer to its list.
  typedef struct packed {
    logic [CONN_ID_W-1:0]          conn;
    logic [BEAT_W-1:0]             data;
    logic [8*RXP_REC_A_BYTES-1:0]  rec_a;
    logic [8*RXP_REC_B_BYTES-1:0]  rec_b;
    rxp_run_t [SLICE_PIECES-1:0]   run;
    rxp_rec_src_t [SLICE_HDRS-1:0] rec;
    rxp_mark_t [SLICE_PIECES-1:0]  trailer;
    rxp_mark_t [SLICE_PIECES-1:0]  rec_end;
    logic [TOTAL_W-1:0]            data_total;
    logic [TOTAL_W-1:0]            ctl_total;
    logic [NBYTES_W-1:0]           free;
    logic [RXP_RETIRE_W-1:0]       retire;
    logic                          seg_end;
    logic                          close;
    logic                          fence;
  } job_t;

  logic [SLICE_PIECES-1:0][TOTAL_W-1:0] piece_total;
  logic [SLICE_PIECES-1:0][TOTAL_W-1:0] piece_offset;
  logic [TOTAL_W-1:0] list_total[2];
  job_t job;

  always_comb begin
    for (int unsigned p = 0; p < SLICE_PIECES; p++) begin
      piece_total[p] = TOTAL_W'(i_plan[p].rec_len) + TOTAL_W'(i_plan[p].run_len) +
          (i_plan[p].trailer ? TOTAL_W'(TRAILER_BYTES) : '0);
    end
    for (int unsigned p = 0; p < SLICE_PIECES; p++) begin
      piece_offset[p] = '0;
      for (int unsigned q = 0; q < p; q++) begin
        if (i_plan[q].list == i_plan[p].list) begin
          piece_offset[p] = piece_offset[p] + piece_total[q];
        end
      end
    end
    list_total[LIST_DATA] = '0;
    list_total[LIST_CTL]  = '0;
    for (int unsigned p = 0; p < SLICE_PIECES; p++) begin
      list_total[i_plan[p].list] = list_total[i_plan[p].list] + piece_total[p];
    end
  end

  always_comb begin
    logic [TOTAL_W-1:0] run_start;
    job.conn  = i_conn;
    job.data  = i_data;
    job.rec_a = i_rec_a;
    job.rec_b = i_rec_b;
    job.rec   = '0;
    for (int unsigned p = 0; p < SLICE_PIECES; p++) begin
      run_start = piece_offset[p] + TOTAL_W'(i_plan[p].rec_len);

      job.run[p].enable = i_plan[p].run_len != '0;
      job.run[p].list = i_plan[p].list;
      job.run[p].start = RXP_POS_W'(run_start);
      job.run[p].lo = i_plan[p].run_lo;
      job.run[p].lanes = lane_mask(i_plan[p].run_lo, i_plan[p].run_len);

      job.trailer[p].enable = i_plan[p].trailer;
      job.trailer[p].bad = i_plan[p].trailer_bad;
      job.trailer[p].list = i_plan[p].list;
      job.trailer[p].position = RXP_POS_W'(run_start + TOTAL_W'(i_plan[p].run_len));

      job.rec_end[p].enable = i_plan[p].rec_end && piece_total[p] != '0;
      job.rec_end[p].bad = 1'b0;
      job.rec_end[p].list = i_plan[p].list;
      job.rec_end[p].position = RXP_POS_W'(piece_offset[p] + piece_total[p] - 1'b1);

      if (i_plan[p].rec_len != '0) begin
        job.rec[i_plan[p].slot].enable = 1'b1;
        job.rec[i_plan[p].slot].list   = i_plan[p].list;
        job.rec[i_plan[p].slot].start  = RXP_POS_W'(piece_offset[p]);
        job.rec[i_plan[p].slot].lanes  = record_mask(i_plan[p].rec_len);
      end
    end
    job.data_total = list_total[LIST_DATA];
    job.ctl_total = list_total[LIST_CTL];
    job.free = i_free;
    job.retire = i_retire;
    job.seg_end = i_seg_end;
    job.close = i_close;
    job.fence = i_fence;
  end

  // JOB REGISTER
  logic job_valid_r;
  job_t job_r;
  logic job_done;

  assign o_ready = !job_valid_r || job_done;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      job_valid_r <= 1'b0;
    end else if (o_ready) begin
      job_valid_r <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid && o_ready) begin
      job_r <= job;
    end
  end

  // HELD DATA BYTES
  logic [CONN_ID_W-1:0] hold_conn_r;
  logic [BEAT_W-1:0] carry_r;
  logic [LANE_W-1:0] carry_len_r;
  logic carry_end_r;  // a record ends in the carried bytes
  logic [PEND_W-1:0] pend_free_r;

  // STEP PLAN
  logic flush;
  logic need_hold;
  logic [LANE_W-1:0] carry_len;
  logic carry_end;
  logic [PEND_W-1:0] pend_free;
  logic [TOTAL_W-1:0] stream_total;
  logic [INDEX_W:0] data_full;
  logic data_moves;
  logic [INDEX_W:0] data_chunks;
  logic data_save;
  logic [INDEX_W:0] data_last;
  logic [1:0] data_steps;
  logic [INDEX_W:0] ctl_chunks;
  logic [1:0] ctl_steps;
  logic extra;
  logic pendable;
  logic need_zero;
  logic final_step;

  assign flush = job_r.seg_end || job_r.close || job_r.fence;
  assign need_hold = job_valid_r && (carry_len_r != '0 || pend_free_r != '0) &&
      hold_conn_r != job_r.conn;
  assign carry_len = need_hold ? '0 : carry_len_r;
  assign carry_end = !need_hold && carry_end_r;
  assign pend_free = need_hold ? '0 : pend_free_r;
  assign stream_total = TOTAL_W'(carry_len) + job_r.data_total;
  assign data_full = (INDEX_W + 1)'(stream_total[TOTAL_W-1:LANE_W]);
  assign data_moves = job_r.data_total != '0 || (flush && carry_len != '0);
  assign data_chunks = !data_moves ? '0 : flush ? chunks_for(stream_total) : data_full;
  assign data_save = data_moves && !flush && stream_total[LANE_W-1:0] != '0;
  assign data_last = data_save ? data_full : data_chunks - 1'b1;
  assign data_steps = data_moves ? 2'(data_last >> 1) + 1'b1 : '0;
  assign ctl_chunks = chunks_for(job_r.ctl_total);
  assign ctl_steps = 2'(ctl_chunks[INDEX_W:1]) + 2'(ctl_chunks[0]);
  assign extra = job_r.retire > FIELD_MAX;
  assign pendable = ctl_chunks == '0 && data_chunks == '0 && !flush && job_r.retire == '0 &&
      (PEND_W + 1)'(pend_free) + job_r.free < (PEND_W + 1)'(BEAT_BYTES);
  assign need_zero = ctl_chunks == '0 && data_chunks == '0 && !pendable;
  assign final_step = need_zero && data_steps == '0;

  // STEP SEQUENCE
  // Each step sends up to two chunks: the held bytes, the extra retire chunk, two control
  // chunks, two data chunks, or the lone credit chunk.
  step_e step_r;
  logic part_r;  // second window of the control or data steps
  step_e step;
  logic step_last_part;
  logic later_steps;
  logic [1:0] push_count;
  logic room;
  logic fire;

  always_comb begin
    step = STEP_NONE;
    if (step_r <= STEP_HOLD && need_hold) begin
      step = STEP_HOLD;
    end else if (step_r <= STEP_EXTRA && extra) begin
      step = STEP_EXTRA;
    end else if (step_r <= STEP_CTL && ctl_steps != '0) begin
      step = STEP_CTL;
    end else if (step_r <= STEP_DATA && data_steps != '0) begin
      step = STEP_DATA;
    end else if (step_r <= STEP_FINAL && final_step) begin
      step = STEP_FINAL;
    end
  end

  always_comb begin
    step_last_part = 1'b1;
    if (step == STEP_CTL) begin
      step_last_part = 2'(part_r) == ctl_steps - 1'b1;
    end else if (step == STEP_DATA) begin
      step_last_part = 2'(part_r) == data_steps - 1'b1;
    end
  end

  always_comb begin
    later_steps = 1'b0;
    case (step)
      STEP_HOLD:  later_steps = extra || ctl_steps != '0 || data_steps != '0 || final_step;
      STEP_EXTRA: later_steps = ctl_steps != '0 || data_steps != '0 || final_step;
      STEP_CTL:   later_steps = data_steps != '0 || final_step;
      default:    later_steps = 1'b0;
    endcase
    later_steps = later_steps || !step_last_part;
  end

  // Chunks of the current window
  list_e list;
  logic [RXP_POS_W-1:0] window_base;
  logic [INDEX_W:0] first_index;
  logic [INDEX_W:0] list_chunks;
  logic [TOTAL_W-1:0] list_bytes;
  logic [1:0] list_count;
  logic zero_here;

  assign list = step == STEP_CTL ? LIST_CTL : LIST_DATA;
  assign first_index = {1'b0, part_r, 1'b0};
  assign window_base = RXP_POS_W'({first_index, LANE_W'(0)});
  assign list_chunks = step == STEP_CTL ? ctl_chunks : data_chunks;
  assign list_bytes = step == STEP_CTL ? job_r.ctl_total : stream_total;
  assign zero_here = need_zero && (step == STEP_FINAL || (step == STEP_DATA && step_last_part));

  always_comb begin
    list_count = '0;
    if (step == STEP_CTL || step == STEP_DATA) begin
      if (list_chunks >= first_index + 2'd2) begin
        list_count = 2'd2;
      end else if (list_chunks > first_index) begin
        list_count = 2'd1;
      end
    end
    push_count = list_count + 2'(zero_here);
    if (step == STEP_HOLD || step == STEP_EXTRA) begin
      push_count = 2'd1;
    end
  end

  // WINDOW
  logic [2*BEAT_W-1:0] window_bytes;

  ero_rx_parse_window u_window (
      .i_list     (list),
      .i_base     (window_base),
      .i_carry_len(list == LIST_DATA ? carry_len : '0),
      .i_carry    (carry_r),
      .i_data     (job_r.data),
      .i_rec_a    (job_r.rec_a),
      .i_rec_b    (job_r.rec_b),
      .i_run      (job_r.run),
      .i_rec      (job_r.rec),
      .i_trailer  (job_r.trailer),
      .o_bytes    (window_bytes)
  );

  // Record ends by chunk of the window, and in the bytes carried on
  logic [1:0] window_end;
  logic save_end;
  logic [TOTAL_W-1:0] save_start;

  assign save_start = {data_full, LANE_W'(0)};

  always_comb begin
    logic [TOTAL_W-1:0] position;
    logic [  INDEX_W:0] index;
    window_end = '0;
    save_end   = data_full == '0 && carry_end;
    if (list == LIST_DATA && part_r == 1'b0 && carry_end) begin
      window_end[0] = 1'b1;
    end
    for (int unsigned p = 0; p < SLICE_PIECES; p++) begin
      position = TOTAL_W'(job_r.rec_end[p].position);
      if (job_r.rec_end[p].list == LIST_DATA) begin
        position = position + TOTAL_W'(carry_len);
      end
      index = (INDEX_W + 1)'(position >> LANE_W);
      if (job_r.rec_end[p].enable && job_r.rec_end[p].list == list) begin
        if (index == first_index) begin
          window_end[0] = 1'b1;
        end
        if (index == first_index + 1'b1) begin
          window_end[1] = 1'b1;
        end
      end
      if (job_r.rec_end[p].enable && job_r.rec_end[p].list == LIST_DATA &&
          position >= save_start) begin
        save_end = 1'b1;
      end
    end
  end

  // CHUNKS
  // The job's credit and flags go on its last chunk: the lone credit chunk, else the last data
  // chunk, else the last control chunk.
  rxb_chunk_t [1:0] chunk_out;
  logic [1:0] chunk_last;

  always_comb begin
    rxb_chunk_t chunk;
    logic [TOTAL_W-1:0] start;
    logic last;
    logic [NBYTES_W-1:0] free_total;

    free_total = NBYTES_W'(pend_free) + job_r.free;
    for (int unsigned k = 0; k < 2; k++) begin
      chunk = '0;
      chunk.conn = job_r.conn;
      chunk.list = list;
      last = 1'b0;
      start = {first_index + (INDEX_W + 1)'(k), LANE_W'(0)};
      if (step == STEP_HOLD) begin
        chunk.conn = hold_conn_r;
        chunk.list = LIST_DATA;
        chunk.data = carry_len_r != '0 ? carry_r : '0;
        chunk.nbytes = NBYTES_W'(carry_len_r);
        chunk.rec_end = carry_end_r;
        chunk.credit_free = NBYTES_W'(pend_free_r);
      end else if (step == STEP_EXTRA) begin
        chunk.list = LIST_DATA;
        chunk.credit_retire = NBYTES_W'(job_r.retire - FIELD_MAX);
      end else if (k < 32'(list_count)) begin
        chunk.data = window_bytes[k*BEAT_W+:BEAT_W];
        chunk.nbytes = list_bytes - start >= TOTAL_W'(BEAT_BYTES) ? NBYTES_W'(BEAT_BYTES) :
            NBYTES_W'(list_bytes - start);
        chunk.rec_end = window_end[k];
        last = !need_zero && first_index + (INDEX_W + 1)'(k) == list_chunks - 1'b1 &&
            (step == STEP_DATA || data_chunks == '0);
      end else begin
        chunk.list = LIST_DATA;
        last = 1'b1;
      end
      if (last) begin
        chunk.credit_free = free_total;
        chunk.credit_retire = extra ? NBYTES_W'(FIELD_MAX) : NBYTES_W'(job_r.retire);
        chunk.seg_end = job_r.seg_end;
        chunk.close = job_r.close;
        chunk.fence = job_r.fence;
      end
      chunk_out[k]  = chunk;
      chunk_last[k] = last;
    end
  end

  // STEP AND HOLD UPDATE
  logic push_bank_r;
  logic [1:0] bank_ready;

  always_comb begin
    case (push_count)
      2'd0:    room = 1'b1;
      2'd1:    room = bank_ready[push_bank_r];
      default: room = bank_ready[0] && bank_ready[1];
    endcase
  end

  assign fire = job_valid_r && step != STEP_NONE && room;
  assign job_done = job_valid_r && (step == STEP_NONE || (fire && !later_steps));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      step_r <= STEP_HOLD;
      part_r <= 1'b0;
    end else if (job_done) begin
      step_r <= STEP_HOLD;
      part_r <= 1'b0;
    end else if (fire) begin
      if (step_last_part) begin
        step_r <= step_e'(step + 1'b1);
        part_r <= 1'b0;
      end else begin
        step_r <= step;
        part_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      carry_len_r <= '0;
      carry_end_r <= 1'b0;
      pend_free_r <= '0;
      hold_conn_r <= '0;
    end else if (fire && step == STEP_HOLD) begin
      carry_len_r <= '0;
      carry_end_r <= 1'b0;
      pend_free_r <= '0;
    end else if (job_done) begin
      hold_conn_r <= job_r.conn;
      pend_free_r <= pendable ? pend_free + PEND_W'(job_r.free) : '0;
      if (flush || (data_moves && !data_save)) begin
        carry_len_r <= '0;
        carry_end_r <= 1'b0;
      end else if (data_save) begin
        carry_len_r <= stream_total[LANE_W-1:0];
        carry_end_r <= save_end;
      end
    end
  end

  // The bytes after the last full data chunk are in the window of the last data step.
  always_ff @(posedge i_clk) begin
    if (job_done && data_save) begin
      carry_r <= window_bytes[32'(data_full[0])*BEAT_W+:BEAT_W];
    end
  end

  // OUTPUT FIFO
  // Two banks take alternate chunks, so two chunks can enter in one cycle.
  logic [1:0] bank_push;
  rxb_chunk_t [1:0] bank_data;
  logic [1:0] bank_valid;
  rxb_chunk_t [1:0] bank_out;
  logic pop_bank_r;
  logic pop;

  always_comb begin
    bank_push = '0;
    bank_data[push_bank_r] = chunk_out[0];
    bank_data[!push_bank_r] = chunk_out[1];
    if (fire && push_count != '0) begin
      bank_push[push_bank_r]  = 1'b1;
      bank_push[!push_bank_r] = push_count == 2'd2;
    end
  end

  assign pop = o_chunk_valid && i_chunk_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      push_bank_r <= 1'b0;
      pop_bank_r  <= 1'b0;
    end else begin
      if (fire && push_count[0]) begin
        push_bank_r <= !push_bank_r;
      end
      if (pop) begin
        pop_bank_r <= !pop_bank_r;
      end
    end
  end

  for (genvar b = 0; b < 2; b++) begin : g_bank
    logic [$clog2(BANK_DEPTH+1)-1:0] count;
    logic empty;
    logic full;
    logic unused_status;

    assign unused_status = ^{count, empty, full};

    ero_fifo #(
        .WIDTH($bits(rxb_chunk_t)),
        .DEPTH(BANK_DEPTH)
    ) u_bank (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_valid(bank_push[b]),
        .o_ready(bank_ready[b]),
        .i_data (bank_data[b]),
        .o_valid(bank_valid[b]),
        .i_ready(pop && pop_bank_r == 1'(b)),
        .o_data (bank_out[b]),
        .o_count(count),
        .o_empty(empty),
        .o_full (full)
    );
  end

  assign o_idle = !job_valid_r && bank_valid == '0;
  assign o_chunk_valid = bank_valid[pop_bank_r];
  assign o_chunk = bank_out[pop_bank_r];

  // ASSERTIONS
`ifndef SYNTHESIS
  // A record end is carried only with the bytes it ends.
  a_carry_end_has_bytes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) carry_end_r |-> carry_len_r != '0);

  logic [1:0] pushed_last;

  assign pushed_last = chunk_last & {push_count == 2'd2, push_count != '0};

  initial begin
    assert (OUT_DEPTH >= 4 && OUT_DEPTH % 2 == 0)
    else $fatal(1, "ero_rx_parse_pack: OUT_DEPTH %0d not supported", OUT_DEPTH);
  end

  a_input_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid && !o_ready |=> $stable(
      i_conn
  ) && $stable(
      i_plan
  ) && $stable(
      i_retire
  ) && $stable(
      i_free
  ));

  a_data_list_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |->
      32'(list_total[LIST_DATA]) <= 2 * BEAT_BYTES);

  a_ctl_list_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |->
      32'(list_total[LIST_CTL]) < BEAT_BYTES + RXP_REC_A_BYTES);

  a_second_record_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |->
      !job.rec[1].enable || $countones(
      job.rec[1].lanes
  ) <= RXP_REC_B_BYTES);

  a_stream_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) job_valid_r |->
      32'(stream_total) < 3 * BEAT_BYTES);

  a_pushes_ordered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fire && push_count != '0 |->
      bank_ready[push_bank_r]);

  // The job's credit and flags go out exactly once, on its last pushed chunk.
  logic last_sent_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || job_done) begin
      last_sent_r <= 1'b0;
    end else if (fire && pushed_last != '0) begin
      last_sent_r <= 1'b1;
    end
  end

  a_one_last_chunk :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fire |-> !(&pushed_last) &&
      !(last_sent_r && push_count != '0) && (pushed_last == '0 || !pushed_last[0] ||
      push_count == 2'd1));

  a_credit_sent :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) job_done && !pendable |->
      last_sent_r || (fire && pushed_last != '0));

  a_flush_empties :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) job_done && flush |=>
      carry_len_r == '0 && pend_free_r == '0);

  a_banks_alternate :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) bank_valid[!pop_bank_r] |->
      bank_valid[pop_bank_r]);

  a_output_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_chunk_valid && !i_chunk_ready |=>
      o_chunk_valid && $stable(
      o_chunk
  ));

  a_chunk_bytes_fit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_chunk_valid |->
      32'(o_chunk.nbytes) <= BEAT_BYTES && (o_chunk.nbytes != '0 || !o_chunk.rec_end));

  a_empty_chunk_carries :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_chunk_valid && o_chunk.nbytes == '0
      |-> o_chunk.credit_free != '0 || o_chunk.credit_retire != '0 || o_chunk.seg_end ||
      o_chunk.close || o_chunk.fence);
`endif

endmodule
