// Transmit output: CRC, digest insertion, lane packing into tx beats, and CAP_WR_DONE notices.
module ero_tx_build_out
  import ero_pkg::*;
#(
    parameter int CONNS = 1024
) (
    input logic i_clk,
    input logic i_rst_n,

    // Chunks from the emitter
    input  logic                        i_issue,         // a chunk leaves the emitter's cut
    output logic                        o_room,
    output logic                        o_drained,
    input  logic                        i_held_re,
    input  logic        [CONN_ID_W-1:0] i_held_conn,
    output logic        [         31:0] o_held_value,
    input  logic                        i_chunk_valid,
    input  logic        [CONN_ID_W-1:0] i_chunk_conn,
    input  logic        [   BEAT_W-1:0] i_chunk_data,
    input  crc_region_t                 i_chunk_region,
    input  tx_chunk_t                   i_chunk,

    // Segments
    output logic                      o_tx_tvalid,
    input  logic                      i_tx_tready,
    output logic     [    BEAT_W-1:0] o_tx_tdata,
    output logic     [BEAT_BYTES-1:0] o_tx_tkeep,
    output logic                      o_tx_tlast,
    output rx_user_t                  o_tx_tuser,

    // CAP_FLUSHED of dropped requests
    input  logic    i_flush_valid,
    output logic    o_flush_room,
    input  notice_t i_flush,

    // Notices
    output logic    o_ntc_valid,
    input  logic    i_ntc_ready,
    output notice_t o_ntc,

    // Fence: everything cut before the request has left tx and the notice port
    input  logic i_fence_drain,
    output logic o_fence_clear
);

  localparam int OUT_DEPTH = 32;
  localparam int NOTICE_DEPTH = 16;
  localparam int FLUSH_DEPTH = 4;
  localparam int INFLIGHT_W = 6;
  localparam int SEQ_W = 16;
  localparam int SIDE_W = $bits(tx_chunk_t);

  typedef struct packed {
    logic [BEAT_W-1:0]     data;
    logic [BEAT_BYTES-1:0] keep;
    logic                  last;
    logic [CONN_ID_W-1:0]  conn;
  } out_beat_t;

  typedef struct packed {
    notice_t          notice;
    logic [SEQ_W-1:0] seq;     // the beat that holds the request's last byte
  } pending_t;

  // ROOM
  // The CRC cannot stall, so a chunk is cut only while the output and notice FIFOs have room for
  // every chunk between the cut and the packer. Each chunk completes at most one beat.
  logic [INFLIGHT_W-1:0] inflight_r;
  logic [$clog2(OUT_DEPTH+1)-1:0] out_count;
  logic [$clog2(NOTICE_DEPTH+1)-1:0] notice_count;
  logic packed_valid;

  logic [SEQ_W-1:0] packed_r;  // chunks packed since reset

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      inflight_r <= '0;
      packed_r   <= '0;
    end else begin
      inflight_r <= inflight_r + INFLIGHT_W'(i_issue) - INFLIGHT_W'(packed_valid);
      packed_r   <= packed_r + SEQ_W'(packed_valid);
    end
  end

  assign o_room = int'(out_count) + int'(inflight_r) < OUT_DEPTH - 1 &&
      int'(notice_count) + int'(inflight_r) < NOTICE_DEPTH - 1;

  // CRC
  crc_region_t crc_region_in[SLICE_REGIONS];
  crc_check_t crc_check_in[SLICE_CHECKS];
  crc_region_t crc_region_out[SLICE_REGIONS];
  crc_check_t crc_check_out[SLICE_CHECKS];
  logic [31:0] crc_value[SLICE_REGIONS];
  logic crc_valid;
  logic [CONN_ID_W-1:0] crc_conn;
  logic [BEAT_W-1:0] crc_data;
  logic [SIDE_W-1:0] crc_side;
  tx_chunk_t crc_chunk;

  always_comb begin
    for (int region = 0; region < SLICE_REGIONS; region++) begin
      crc_region_in[region] = (region == 0) ? i_chunk_region : '0;
    end
    for (int check = 0; check < SLICE_CHECKS; check++) begin
      crc_check_in[check] = '0;
    end
  end

  ero_crc #(
      .CONNS (CONNS),
      .SIDE_W(SIDE_W)
  ) u_crc (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_valid   (i_chunk_valid),
      .i_conn    (i_chunk_conn),
      .i_data    (i_chunk_data),
      .i_region  (crc_region_in),
      .i_check   (crc_check_in),
      .i_side    (i_chunk),
      .o_valid   (crc_valid),
      .o_conn    (crc_conn),
      .o_data    (crc_data),
      .o_region  (crc_region_out),
      .o_check   (crc_check_out),
      .o_side    (crc_side),
      .o_check_ok(),
      .o_crc     (crc_value)
  );

  assign crc_chunk = tx_chunk_t'(crc_side);

  // DIGEST INSERTION
  // A digest takes the CRC of the region its chunk closes, or the last closed one when its region
  // closed in an earlier chunk of the same job.
  logic [31:0] held_r;
  logic [31:0] digest;
  logic [BEAT_W-1:0] inserted;

  always_comb begin
    if (crc_chunk.dg_prior) begin
      digest = crc_chunk.dg_value;
    end else if (crc_chunk.closes) begin
      digest = crc_value[0];
    end else begin
      digest = held_r;
    end
  end

  always_comb begin
    inserted = crc_data;
    for (int lane = 0; lane < BEAT_BYTES; lane++) begin
      logic signed [9:0] index;
      index = 10'(lane) - 10'(crc_chunk.dg_start);
      if (crc_chunk.dg_valid && index >= 0 && index < 4) begin
        inserted[8*lane+:8] = digest[8*index[1:0]+:8];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (crc_valid && (crc_chunk.closes || crc_chunk.dg_prior)) begin
      held_r <= digest;
    end
  end

  // Closed CRCs of each connection, for a digest cut off into a later segment. No sweep is needed,
  // because a region always closes before its digest is read.
  ero_ram_1r1w #(
      .DEPTH(CONNS),
      .WIDTH(32)
  ) u_held (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_re   (i_held_re),
      .i_raddr(i_held_conn[$clog2(CONNS)-1:0]),
      .o_rdata(o_held_value),
      .i_we   (crc_valid && crc_chunk.closes),
      .i_waddr(crc_conn[$clog2(CONNS)-1:0]),
      .i_wdata(crc_value[0])
  );

  assign o_drained = inflight_r == '0;

  logic x_valid_r;
  logic [CONN_ID_W-1:0] x_conn_r;
  logic [BEAT_W-1:0] x_data_r;
  tx_chunk_t x_chunk_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      x_valid_r <= 1'b0;
    end else begin
      x_valid_r <= crc_valid;
    end
    x_conn_r  <= crc_conn;
    x_data_r  <= inserted;
    x_chunk_r <= crc_chunk;
  end

  // PACKING
  // The chunk is rotated from its block lanes to its segment lanes. Bytes up to lane 63 complete
  // the current beat, and the rest start the next one.
  logic [BEAT_W-1:0] cur_data_r;
  logic [LANE_W-1:0] rotate;
  logic [BEAT_W-1:0] rotated;
  logic [BEAT_W-1:0] doubled;
  logic [6:0] lane_end;
  logic [BEAT_BYTES-1:0] here_mask;  // lanes of this chunk in the current beat
  logic [BEAT_BYTES-1:0] next_mask;  // lanes that wrap into the next beat
  logic [BEAT_W-1:0] merged;
  logic emit;
  out_beat_t beat;
  logic [SEQ_W-1:0] out_seq_r;

  always_comb begin
    rotate  = x_chunk_r.lane - x_chunk_r.lo;
    doubled = x_data_r;
    rotated = (doubled << (8 * rotate)) | (doubled >> (8 * (7'd64 - 7'(rotate))));
    if (rotate == '0) begin
      rotated = x_data_r;
    end
    lane_end = 7'(x_chunk_r.lane) + x_chunk_r.n;
    for (int lane = 0; lane < BEAT_BYTES; lane++) begin
      here_mask[lane] = lane >= int'(x_chunk_r.lane) && lane < int'(lane_end);
      next_mask[lane] = lane + BEAT_BYTES < int'(lane_end);
    end
    merged = cur_data_r;
    for (int lane = 0; lane < BEAT_BYTES; lane++) begin
      if (here_mask[lane]) begin
        merged[8*lane+:8] = rotated[8*lane+:8];
      end
    end
    emit = x_valid_r && (lane_end >= 7'd64 || x_chunk_r.seg_end);

    beat.data = merged;
    for (int lane = 0; lane < BEAT_BYTES; lane++) begin
      beat.keep[lane] = lane < int'(lane_end);
    end
    beat.last = x_chunk_r.seg_end;
    beat.conn = x_conn_r;
  end

  assign packed_valid = x_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cur_data_r <= '0;
      out_seq_r  <= '0;
    end else if (x_valid_r) begin
      if (emit) begin
        out_seq_r <= out_seq_r + 1'b1;
        for (int lane = 0; lane < BEAT_BYTES; lane++) begin
          cur_data_r[8*lane+:8] <= next_mask[lane] ? rotated[8*lane+:8] : 8'd0;
        end
      end else begin
        cur_data_r <= merged;
      end
    end
  end

  // OUTPUT FIFO
  out_beat_t head;

  ero_fifo_ram #(
      .WIDTH($bits(out_beat_t)),
      .DEPTH(OUT_DEPTH)
  ) u_out (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(emit),
      .o_ready(),
      .i_data (beat),
      .o_valid(o_tx_tvalid),
      .i_ready(i_tx_tready),
      .o_data (head),
      .o_count(out_count),
      .o_empty(),
      .o_full ()
  );

  assign o_tx_tdata = head.data;
  assign o_tx_tkeep = head.keep;
  assign o_tx_tlast = head.last;
  assign o_tx_tuser = '{close: 1'b0, conn: head.conn};

  // NOTICES
  // A notice waits until tx has taken the beat that holds its request's last byte.
  logic [SEQ_W-1:0] sent_r;
  pending_t pending_in;
  pending_t pending_head;
  logic pending_valid;
  logic [SEQ_W-1:0] sent_ahead;
  logic done_valid;  // a CAP_WR_DONE whose beat tx has taken
  logic done_pop;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sent_r <= '0;
    end else if (o_tx_tvalid && i_tx_tready) begin
      sent_r <= sent_r + 1'b1;
    end
  end

  always_comb begin
    pending_in = '0;
    pending_in.notice.conn = x_conn_r;
    pending_in.notice.rtype = CAP_WR_DONE;
    pending_in.notice.data[63:0] = x_chunk_r.cookie;
    pending_in.notice.data[79:64] = 16'(x_conn_r);
    pending_in.notice.data[87:80] = x_chunk_r.op;
    pending_in.seq = (lane_end > 7'd64) ? out_seq_r + 1'b1 : out_seq_r;
  end

  ero_fifo #(
      .WIDTH($bits(pending_t)),
      .DEPTH(NOTICE_DEPTH)
  ) u_pending (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(x_valid_r && x_chunk_r.notify),
      .o_ready(),
      .i_data (pending_in),
      .o_valid(pending_valid),
      .i_ready(done_pop),
      .o_data (pending_head),
      .o_count(notice_count),
      .o_empty(),
      .o_full ()
  );

  assign sent_ahead = sent_r - pending_head.seq;
  assign done_valid = pending_valid && sent_ahead != '0 && !sent_ahead[SEQ_W-1];

  // CAP_FLUSHED notices need no tx beat. They take turns with the released CAP_WR_DONE notices,
  // and a notice offered stays offered until it is taken.
  logic flush_valid;
  logic flush_count_room;
  notice_t flush_head;
  logic flush_turn_r;
  logic offer_held_r;
  logic offer_flush_r;
  logic take_flush;

  ero_fifo #(
      .WIDTH($bits(notice_t)),
      .DEPTH(FLUSH_DEPTH)
  ) u_flush (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_flush_valid),
      .o_ready(flush_count_room),
      .i_data (i_flush),
      .o_valid(flush_valid),
      .i_ready(take_flush && i_ntc_ready),
      .o_data (flush_head),
      .o_count(),
      .o_empty(),
      .o_full ()
  );

  assign o_flush_room = flush_count_room;
  assign take_flush = offer_held_r ? offer_flush_r : flush_valid && (flush_turn_r || !done_valid);
  assign done_pop = done_valid && !take_flush && i_ntc_ready;
  assign o_ntc_valid = done_valid || flush_valid;
  assign o_ntc = take_flush ? flush_head : pending_head.notice;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      flush_turn_r  <= 1'b0;
      offer_held_r  <= 1'b0;
      offer_flush_r <= 1'b0;
    end else begin
      if (o_ntc_valid && i_ntc_ready) begin
        flush_turn_r <= !take_flush;
      end
      offer_held_r  <= o_ntc_valid && !i_ntc_ready;
      offer_flush_r <= take_flush;
    end
  end

  // FENCE DRAIN
  // The chunks issued before the request are counted out of the packer, then the beats packed by
  // then must be taken by tx and the notices queued by then must leave.
  typedef enum logic [1:0] {
    DRAIN_IDLE,
    DRAIN_PACK,
    DRAIN_SEND
  } drain_e;

  drain_e drain_r;
  logic [SEQ_W-1:0] drain_chunks_r;
  logic [SEQ_W-1:0] drain_beats_r;
  logic [SEQ_W-1:0] drain_notices_r;
  logic [SEQ_W-1:0] notices_in_r;
  logic [SEQ_W-1:0] notices_out_r;
  logic [SEQ_W-1:0] chunks_left;
  logic [SEQ_W-1:0] beats_left;
  logic [SEQ_W-1:0] notices_left;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      notices_in_r  <= '0;
      notices_out_r <= '0;
    end else begin
      notices_in_r  <= notices_in_r + SEQ_W'(x_valid_r && x_chunk_r.notify);
      notices_out_r <= notices_out_r + SEQ_W'(done_pop);
    end
  end

  assign chunks_left  = drain_chunks_r - packed_r;
  assign beats_left   = drain_beats_r - sent_r;
  assign notices_left = drain_notices_r - notices_out_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      drain_r <= DRAIN_IDLE;
      o_fence_clear <= 1'b0;
    end else begin
      o_fence_clear <= 1'b0;
      case (drain_r)
        DRAIN_IDLE: begin
          if (i_fence_drain) begin
            drain_r <= DRAIN_PACK;
          end
        end
        DRAIN_PACK: begin
          if (chunks_left == '0 || chunks_left[SEQ_W-1]) begin
            drain_r <= DRAIN_SEND;
          end
        end
        default: begin
          if ((beats_left == '0 || beats_left[SEQ_W-1]) &&
              (notices_left == '0 || notices_left[SEQ_W-1]) && !flush_valid) begin
            drain_r <= DRAIN_IDLE;
            o_fence_clear <= 1'b1;
          end
        end
      endcase
    end
    if (drain_r == DRAIN_IDLE) begin
      drain_chunks_r <= packed_r + SEQ_W'(inflight_r) + SEQ_W'(i_issue);
    end
    if (drain_r == DRAIN_PACK) begin
      drain_beats_r   <= out_seq_r;
      drain_notices_r <= notices_in_r;
    end
  end

  logic unused_out;
  assign unused_out = ^{i_held_conn, x_chunk_r.closes, x_chunk_r.dg_valid, x_chunk_r.dg_start, x_chunk_r.dg_prior,
                        x_chunk_r.dg_value, crc_region_out[0], crc_region_out[1], crc_region_out[2], crc_check_out[0],
                        crc_check_out[1], crc_check_out[2], crc_value[1], crc_value[2]};

  // ASSERTIONS
`ifndef SYNTHESIS
  a_out_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) emit |-> u_out.o_ready);

  a_notice_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      x_valid_r && x_chunk_r.notify |-> int'(notice_count) < NOTICE_DEPTH);

  a_inflight_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(inflight_r) < 2 ** INFLIGHT_W - 1);

  a_segment_end_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      x_valid_r && x_chunk_r.seg_end |-> lane_end <= 7'd64);

  a_flush_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_flush_valid |-> flush_count_room);

  a_ntc_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_ntc_valid && !i_ntc_ready |=> o_ntc_valid && $stable(
      o_ntc
  ));

  a_tx_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_tx_tvalid && !i_tx_tready |=> o_tx_tvalid && $stable(
      o_tx_tdata
  ) && $stable(
      o_tx_tkeep
  ) && $stable(
      o_tx_tlast
  ) && $stable(
      o_tx_tuser
  ));

  a_chunk_in_block :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_chunk_valid |-> 7'(i_chunk.lo) + i_chunk.n <= 7'd64 && i_chunk.n != '0);
`endif

endmodule
