// Record bytes and credit of every piece of a slice, in byte order.
module ero_rx_parse_acct
  import ero_pkg::*;
  import ero_rx_parse_pkg::*;
(
    input  logic                                       i_clk,
    input  logic                                       i_rst_n,
    input  logic                                       i_valid,
    input  piece_t       [SLICE_PIECES-1:0]            i_piece,
    input  logic         [SLICE_PIECES-1:0]            i_ddg_ok,
    input  rxp_hdr_res_t [  SLICE_HDRS-1:0]            i_hdr_res,
    input  logic                                       i_faulted,
    input  rxp_state_t                                 i_state,
    input  logic         [ RXP_COUNT_W-1:0]            i_records,
    input  logic                                       i_flush,
    input  logic                                       i_fence,
    output rxp_plan_t    [SLICE_PIECES-1:0]            o_plan,
    output logic         [    NBYTES_W-1:0]            o_free,
    output logic         [RXP_RETIRE_W-1:0]            o_retire,
    output logic                                       o_fatal,
    output err_code_e                                  o_fatal_code,
    output logic         [       TAG_W-1:0]            o_fatal_tag,
    output logic         [SLICE_PIECES-1:0]            o_ddg_err,
    output logic         [SLICE_PIECES-1:0][TAG_W-1:0] o_ddg_tag,
    output logic         [  SLICE_HDRS-1:0][      1:0] o_ends,
    output logic         [  SLICE_HDRS-1:0]            o_taken,
    output logic                                       o_faulted,
    output rxp_state_t                                 o_state,
    output logic         [ RXP_COUNT_W-1:0]            o_records
);

  localparam int unsigned COUNT_W = 10;

  // Raw records keep PDU bytes 0 to RAW_MAX-1.
  localparam logic [COUNT_W-1:0] RAW_LIMIT = COUNT_W'(RAW_MAX);

  // PIECE FIGURES
  // Everything that does not depend on the state of the walk is worked out for each piece in
  // parallel, so the walk itself only selects and the sums are trees.
  logic [SLICE_PIECES-1:0][COUNT_W-1:0] piece_len;
  logic [SLICE_PIECES-1:0][COUNT_W-1:0] header_bytes;
  logic [SLICE_PIECES-1:0][COUNT_W-1:0] rest;
  logic [SLICE_PIECES-1:0][RXP_HELD_W-1:0] held_here;
  logic [SLICE_PIECES-1:0][COUNT_W-1:0] header_free;
  logic [SLICE_PIECES-1:0][NBYTES_W-1:0] data_len;
  logic [SLICE_PIECES-1:0][COUNT_W-1:0] data_free;
  logic [SLICE_PIECES-1:0][NBYTES_W-1:0] raw_len;
  logic [SLICE_PIECES-1:0][COUNT_W-1:0] raw_free;
  logic [SLICE_PIECES-1:0] raw_end;

  always_comb begin
    logic [COUNT_W-1:0] position;
    logic [COUNT_W-1:0] run_start;
    logic [COUNT_W-1:0] piece_end;
    logic [COUNT_W-1:0] capture;
    logic position_small;
    for (int unsigned p = 0; p < SLICE_PIECES; p++) begin
      piece_len[p] = COUNT_W'(i_piece[p].hi) - COUNT_W'(i_piece[p].lo) + 1'b1;
      header_bytes[p] = COUNT_W'(i_piece[p].n_hdr) + COUNT_W'(i_piece[p].n_hdgst);
      rest[p] = piece_len[p] - header_bytes[p];
      held_here[p] = rxp_piece_held(i_piece[p].pdu_type, i_piece[p].pdu_pos, i_piece[p].n_hdr,
                                    i_piece[p].n_hdgst);
      header_free[p] = header_bytes[p] - COUNT_W'(held_here[p]);

      data_len[p] = '0;
      if (i_piece[p].data_valid) begin
        data_len[p] = NBYTES_W'(i_piece[p].data_hi - i_piece[p].data_lo) + 1'b1;
      end
      data_free[p] = rest[p] - COUNT_W'(data_len[p]) - COUNT_W'(i_piece[p].n_ddgst);

      // A raw record keeps PDU bytes up to RAW_MAX-1, whatever their region.
      position_small = i_piece[p].pdu_pos[LEN_W-1:8] == '0;
      position = COUNT_W'(i_piece[p].pdu_pos[7:0]);
      run_start = position + header_bytes[p];
      piece_end = position + piece_len[p] - 1'b1;
      capture = '0;
      if (position_small && run_start < RAW_LIMIT) begin
        capture = RAW_LIMIT - run_start;
        if (capture > rest[p]) begin
          capture = rest[p];
        end
      end
      raw_len[p]  = NBYTES_W'(capture);
      raw_free[p] = rest[p] - capture;
      raw_end[p]  = position_small && (i_piece[p].last || piece_end >= RAW_LIMIT - 1'b1);
    end
  end

  // PIECE WALK
  logic faulted;
  rxp_state_t state;
  logic slot;
  logic [SLICE_PIECES-1:0][COUNT_W-1:0] piece_free;
  logic [SLICE_PIECES-1:0][COUNT_W-1:0] piece_retire;
  logic [COUNT_W-1:0] flush_retire;
  logic [COUNT_W-1:0] free;
  logic [COUNT_W-1:0] retire;
  logic [1:0] data_ends;  // data records ended so far in the slice
  logic [SLICE_HDRS-1:0][1:0] ends_at_header;

  // Per-piece figures for the assertions
  logic [SLICE_PIECES-1:0][COUNT_W-1:0] piece_record;
  logic [SLICE_PIECES-1:0][RXP_HELD_W-1:0] held_before_header;
  logic [SLICE_PIECES-1:0][RXP_HELD_W-1:0] held_before_trailer;
  logic [SLICE_PIECES-1:0] header_taken;
  logic [SLICE_PIECES-1:0] trailer_taken;
  logic [SLICE_PIECES-1:0] open_at_last;
  logic [SLICE_PIECES-1:0] orphan;
  logic [SLICE_PIECES-1:0] stray;

  always_comb begin
    rxp_hdr_res_t res;
    logic [COUNT_W-1:0] stale;
    logic [COUNT_W-1:0] header_part;
    logic [COUNT_W-1:0] rest_part;

    faulted = i_faulted;
    state = i_state;
    slot = 1'b0;
    data_ends = '0;
    ends_at_header = '0;
    o_taken = '0;
    flush_retire = '0;
    o_fatal = 1'b0;
    o_fatal_code = ERR_NONE;
    o_fatal_tag = '0;
    o_ddg_err = '0;
    o_ddg_tag = '0;
    piece_free = '0;
    piece_retire = '0;
    piece_record = '0;
    held_before_header = '0;
    held_before_trailer = '0;
    header_taken = '0;
    trailer_taken = '0;
    open_at_last = '0;
    orphan = '0;
    stray = '0;

    for (int unsigned p = 0; p < SLICE_PIECES; p++) begin
      res = i_hdr_res[slot];
      o_plan[p] = '0;
      stale = '0;
      header_part = header_bytes[p];
      rest_part = '0;

      if (i_piece[p].valid) begin
        if (faulted) begin
          piece_retire[p] = piece_len[p];
        end else if (i_piece[p].discard) begin
          piece_retire[p] = piece_len[p] + COUNT_W'(state.held);
          state = '0;
        end else begin

          // New PDU, and bytes held for an abandoned one are retired
          if (i_piece[p].first) begin
            stale = COUNT_W'(state.held);
            state = '0;
            state.kind = RXP_HDR;
          end

          // Header part
          if (state.kind == RXP_HDR) begin
            header_part = header_free[p];
            if (i_piece[p].hdr_done && res.fault) begin
              piece_retire[p] = piece_len[p] + COUNT_W'(state.held);
              faulted = 1'b1;
              state = '0;
              o_fatal = 1'b1;
              o_fatal_code = res.code;
              o_fatal_tag = res.tag;
            end else if (i_piece[p].hdr_done) begin
              header_taken[p] = 1'b1;
              o_taken[slot]   = 1'b1;
              if (res.stamp || res.kind == RXP_DATA) begin
                ends_at_header[slot] = data_ends;
              end
              held_before_header[p] = state.held;
              o_plan[p].list = res.list;
              o_plan[p].rec_len = res.rec_len;
              o_plan[p].slot = slot;
              o_plan[p].rec_end = res.kind == RXP_DONE;
              state.kind = res.kind;
              state.held = '0;
              state.tag = res.tag;
            end else begin
              state.held = state.held + held_here[p];
            end
          end else begin
            stray[p] = header_bytes[p] != '0;
          end

          // Bytes after the header
          if (!faulted) begin
            case (state.kind)
              RXP_RAW: begin
                o_plan[p].list = LIST_CTL;
                o_plan[p].run_lo = i_piece[p].lo + LANE_W'(header_bytes[p]);
                o_plan[p].run_len = raw_len[p];
                o_plan[p].rec_end = raw_end[p];
                rest_part = raw_free[p];
              end
              RXP_DATA, RXP_SQE: begin
                o_plan[p].list = state.kind == RXP_DATA ? LIST_DATA : LIST_CTL;
                o_plan[p].run_lo = i_piece[p].data_lo;
                o_plan[p].run_len = data_len[p];
                if (i_piece[p].ddg_done) begin
                  trailer_taken[p] = 1'b1;
                  held_before_trailer[p] = state.held;
                  o_plan[p].trailer = 1'b1;
                  o_plan[p].trailer_bad = !i_ddg_ok[p];
                  o_ddg_err[p] = !i_ddg_ok[p];
                  o_ddg_tag[p] = state.tag;
                  state.held = '0;
                end else begin
                  state.held = state.held + RXP_HELD_W'(i_piece[p].n_ddgst);
                end
                o_plan[p].rec_end = i_piece[p].last;
                rest_part = data_free[p];
              end
              RXP_DONE, RXP_HDR: begin
                rest_part = rest[p];
                stray[p]  = stray[p] || rest[p] != '0;
              end
              default: begin
                stale = stale + rest[p];
                orphan[p] = 1'b1;
              end
            endcase

            if (i_piece[p].last) begin
              if (state.kind == RXP_DATA) begin
                data_ends = data_ends + 1'b1;
              end
              open_at_last[p] = state.held != '0;
              stale = stale + COUNT_W'(state.held);
              state = '0;
            end
            piece_free[p]   = header_part + rest_part;
            piece_retire[p] = stale;
          end else begin
            piece_retire[p] = piece_retire[p] + stale;
          end
          piece_record[p] = COUNT_W'(o_plan[p].rec_len) + COUNT_W'(o_plan[p].run_len) +
              (o_plan[p].trailer ? COUNT_W'(TRAILER_BYTES) : '0);
        end

        if (i_piece[p].hdr_done) begin
          slot = 1'b1;
        end
      end
    end

    // A close or fence abandons the open PDU
    if (faulted || i_flush) begin
      if (!faulted) begin
        flush_retire = COUNT_W'(state.held);
      end
      state = '0;
    end
  end

  // Data records of the slice that ended before each taken header
  assign o_ends = ends_at_header;

  assign o_records = i_records + RXP_COUNT_W'(data_ends);
  assign free = (piece_free[0] + piece_free[1]) + (piece_free[2] + piece_free[3]);
  assign retire = (piece_retire[0] + piece_retire[1]) + (piece_retire[2] + piece_retire[3]) +
      flush_retire;
  assign o_free = NBYTES_W'(free);
  assign o_retire = RXP_RETIRE_W'(retire);
  // From the fence marker on, the connection is dropped like a faulted one.
  assign o_faulted = faulted || i_fence;
  assign o_state = state;

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [COUNT_W-1:0] wire_total;
  logic [COUNT_W-1:0] record_total;
  logic [SLICE_PIECES-1:0] hdr_done_valid;

  always_comb begin
    wire_total   = '0;
    record_total = '0;
    for (int unsigned p = 0; p < SLICE_PIECES; p++) begin
      wire_total = wire_total + (i_piece[p].valid ? piece_len[p] : '0);
      record_total = record_total + piece_record[p];
      hdr_done_valid[p] = i_piece[p].valid && i_piece[p].hdr_done;
    end
  end

  initial begin
    assert (SLICE_PIECES == 4)
    else $fatal(1, "ero_rx_parse_acct: the sums are written for four pieces");
  end

  a_bytes_add_up :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |->
      COUNT_W'(i_state.held) + wire_total ==
      record_total + free + retire + COUNT_W'(o_state.held));

  a_free_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> 32'(free) <= BEAT_BYTES);

  a_retire_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |->
      retire < (1 << RXP_RETIRE_W));

  a_faulted_holds_nothing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid && i_faulted |->
      i_state.held == '0);

  a_two_headers_at_most :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> $countones(
      hdr_done_valid
  ) <= SLICE_HDRS);

  // The held count must agree with the positions ingress reports.
  for (genvar p = 0; p < SLICE_PIECES; p++) begin : g_piece_checks
    a_header_held_matches_position :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid && header_taken[p] |->
        held_before_header[p] + held_here[p] == i_hdr_res[o_plan[p].slot].rec_len);

    a_digest_held_matches :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid && trailer_taken[p] |->
        32'(held_before_trailer[p]) + 32'(i_piece[p].n_ddgst) == DIGEST_BYTES);

    a_nothing_held_at_pdu_end :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> !open_at_last[p]);

    a_continuation_has_pdu :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> !orphan[p]);

    a_no_stray_bytes :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> !stray[p]);

    a_piece_in_order :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid && i_piece[p].valid |->
        i_piece[p].lo <= i_piece[p].hi);

    a_regions_fit :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid && i_piece[p].valid |->
        32'(i_piece[p].n_hdr) + 32'(i_piece[p].n_hdgst) + 32'(i_piece[p].n_pad) +
        32'(i_piece[p].n_ddgst) <= 32'(piece_len[p]));

    if (p > 0) begin : g_later
      a_pieces_packed :
      assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid && i_piece[p].valid |->
          i_piece[p-1].valid && i_piece[p-1].hi < i_piece[p].lo);

      a_later_pieces_start_pdus :
      assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid && i_piece[p].valid |->
          i_piece[p].first || i_piece[p].discard);
    end
  end
`endif

endmodule
