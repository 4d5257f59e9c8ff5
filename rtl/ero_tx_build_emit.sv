// Transmit emitter: reads the pieces of ready jobs and cuts them into chunks for the CRC.
module ero_tx_build_emit
  import ero_pkg::*;
#(
    parameter int JOBS = 64,
    parameter int JOB_PIECES = 8,
    parameter int JOB_CELLS = 64,
    parameter int CELLS = 1024,
    localparam int JOB_W = $clog2(JOBS),
    localparam int PIECE_W = $clog2(JOB_PIECES),
    localparam int PIECE_ADDR_W = JOB_W + PIECE_W,
    localparam int CELL_W = $clog2(JOB_CELLS),
    localparam int CELL_ID_W = $clog2(CELLS),
    localparam int LIST_W = JOB_W + CELL_W
) (
    input logic i_clk,
    input logic i_rst_n,

    // Piece writes of the planner
    input logic                         i_piece_we,
    input logic      [PIECE_ADDR_W-1:0] i_piece_addr,
    input tx_piece_t                    i_piece,

    // Ready jobs
    input  logic                 i_pick_valid,
    input  logic [    JOB_W-1:0] i_pick_slot,
    input  logic [    PIECE_W:0] i_pick_pieces,
    input  logic [CONN_ID_W-1:0] i_pick_conn,
    input  logic                 i_pick_drop,
    output logic                 o_pick_take,
    output logic                 o_free,
    output logic [    JOB_W-1:0] o_free_slot,

    // Landing buffer
    output logic                 o_list_re,
    output logic [   LIST_W-1:0] o_list_addr,
    input  logic [CELL_ID_W-1:0] i_list_cell,
    output logic                 o_land_re,
    output logic [CELL_ID_W-1:0] o_land_cell,
    input  logic [   BEAT_W-1:0] i_land_data,
    output logic                 o_cell_free,
    output logic [CELL_ID_W-1:0] o_cell_free_id,

    // Pool reads and retires through intake
    output logic                      o_pool_hold,
    output logic                      o_pool_re,
    output logic    [TXB_ENTRY_W-1:0] o_pool_entry,
    output logic    [            1:0] o_pool_beat,
    input  logic    [     BEAT_W-1:0] i_pool_rdata,
    output logic                      o_retire_valid,
    input  logic                      i_retire_ready,
    output logic    [  CONN_ID_W-1:0] o_retire_conn,
    output logic    [TXB_ENTRY_W-1:0] o_retire_entry,
    output logic                      o_flush_valid,   // the retire of a dropped job's request
    input  logic                      i_flush_room,
    output notice_t                   o_flush,

    // Chunks to the CRC
    input  logic                        i_room,
    output logic                        o_issue,
    input  logic                        i_drained,       // no chunk between the cut and the packer
    output logic                        o_held_re,
    output logic        [CONN_ID_W-1:0] o_held_conn,
    input  logic        [         31:0] i_held_value,
    output logic                        o_chunk_valid,
    output logic        [CONN_ID_W-1:0] o_chunk_conn,
    output logic        [   BEAT_W-1:0] o_chunk_data,
    output crc_region_t                 o_chunk_region,
    output tx_chunk_t                   o_chunk
);

  localparam int PIECE_DEPTH = 4;

  typedef struct packed {
    tx_piece_t            piece;
    logic [CONN_ID_W-1:0] conn;
    logic [JOB_W-1:0]     slot;
    logic                 job_first;
    logic                 job_last;
    logic                 drop;
  } piece_rec_t;

  // PIECE STORE
  logic piece_re;
  logic [PIECE_ADDR_W-1:0] piece_raddr;
  tx_piece_t piece_rdata;

  ero_ram_1r1w #(
      .DEPTH(JOBS * JOB_PIECES),
      .WIDTH($bits(tx_piece_t))
  ) u_pieces (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_re   (piece_re),
      .i_raddr(piece_raddr),
      .o_rdata(piece_rdata),
      .i_we   (i_piece_we),
      .i_waddr(i_piece_addr),
      .i_wdata(i_piece)
  );

  // PIECE READER
  // One job at a time, one piece a cycle while the piece FIFO has room for the reads in flight.
  logic reader_active_r;
  logic [JOB_W-1:0] reader_slot_r;
  logic [CONN_ID_W-1:0] reader_conn_r;
  logic reader_drop_r;
  logic [PIECE_W:0] reader_count_r;
  logic [PIECE_W:0] reader_index_r;
  logic read_valid_r;
  logic [CONN_ID_W-1:0] read_conn_r;
  logic [JOB_W-1:0] read_slot_r;
  logic read_drop_r;
  logic read_first_r;
  logic read_last_r;
  logic [$clog2(PIECE_DEPTH+1)-1:0] piece_count;
  logic piece_valid;
  logic piece_pop;
  piece_rec_t rec;

  assign o_pick_take = !reader_active_r && i_pick_valid;
  assign piece_re = reader_active_r && int'(piece_count) + int'(read_valid_r) < PIECE_DEPTH - 1;
  assign piece_raddr = {reader_slot_r, PIECE_W'(reader_index_r)};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reader_active_r <= 1'b0;
      read_valid_r <= 1'b0;
    end else begin
      if (o_pick_take) begin
        reader_active_r <= 1'b1;
      end else if (piece_re && reader_index_r + 1'b1 == reader_count_r) begin
        reader_active_r <= 1'b0;
      end
      read_valid_r <= piece_re;
    end
    if (o_pick_take) begin
      reader_slot_r  <= i_pick_slot;
      reader_conn_r  <= i_pick_conn;
      reader_drop_r  <= i_pick_drop;
      reader_count_r <= i_pick_pieces;
      reader_index_r <= '0;
    end else if (piece_re) begin
      reader_index_r <= reader_index_r + 1'b1;
    end
    if (piece_re) begin
      read_conn_r  <= reader_conn_r;
      read_slot_r  <= reader_slot_r;
      read_drop_r  <= reader_drop_r;
      read_first_r <= reader_index_r == '0;
      read_last_r  <= reader_index_r + 1'b1 == reader_count_r;
    end
  end

  piece_rec_t push_rec;

  always_comb begin
    push_rec.piece = piece_rdata;
    push_rec.conn = read_conn_r;
    push_rec.slot = read_slot_r;
    push_rec.job_first = read_first_r;
    push_rec.job_last = read_last_r;
    push_rec.drop = read_drop_r;
  end

  ero_fifo #(
      .WIDTH($bits(piece_rec_t)),
      .DEPTH(PIECE_DEPTH)
  ) u_piece_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(read_valid_r),
      .o_ready(),
      .i_data (push_rec),
      .o_valid(piece_valid),
      .i_ready(piece_pop),
      .o_data (rec),
      .o_count(piece_count),
      .o_empty(),
      .o_full ()
  );

  // CHUNK CUTTING
  // The head piece is cut at 64-byte blocks of its source. A chunk that would end the segment
  // across a beat boundary is cut at the boundary, so every chunk completes at most one beat.
  // A dropped job is cut the same way, so its cells are freed in order, but no chunk of it
  // reaches the CRC.
  logic [8:0] hdr_pos_r;  // next header area byte
  logic [CELL_W-1:0] cell_index_r;
  logic [12:0] data_left_r;
  logic [LANE_W-1:0] data_lane_r;
  logic [2:0] digest_pos_r;
  logic started_r;  // the head piece has issued a chunk
  logic [LANE_W-1:0] seg_lane_r;  // lane of the next byte in the segment

  tx_piece_t piece;
  logic [8:0] hdr_pos;
  logic [12:0] data_left;
  logic [LANE_W-1:0] data_lane;
  logic [2:0] digest_pos;
  logic [LANE_W-1:0] seg_lane;
  logic [1:0] block;
  logic [LANE_W-1:0] lo;
  logic [NBYTES_W-1:0] n;
  logic [9:0] block_end;
  logic piece_done;
  logic [6:0] lane_sum;
  logic needs_pool;
  logic [1:0] pool_beat;
  logic is_data;
  logic is_hdr;
  logic issue;
  crc_region_t region;
  tx_chunk_t chunk;
  logic [8:0] hdr_stop;
  logic chunk_prior;

  always_comb begin
    piece = rec.piece;
    hdr_pos = started_r ? hdr_pos_r : piece.from;
    data_left = started_r ? data_left_r : piece.bytes;
    data_lane = started_r ? data_lane_r : piece.lane;
    digest_pos = started_r ? digest_pos_r : piece.from[2:0];
    seg_lane = rec.job_first && !started_r ? '0 : seg_lane_r;
    is_data = piece.kind == TXP_DATA;
    is_hdr = piece.kind == TXP_HDR;

    block = hdr_pos[7:6];
    block_end = {1'b0, hdr_pos[8:6] + 3'd1, 6'd0};
    hdr_stop = (10'(piece.to) < block_end) ? piece.to : block_end[8:0];

    case (piece.kind)
      TXP_HDR: begin
        lo = hdr_pos[5:0];
        n  = NBYTES_W'(hdr_stop - hdr_pos);
      end
      TXP_DATA: begin
        lo = data_lane;
        n  = (data_left > 13'(7'd64 - 7'(data_lane))) ? 7'd64 - 7'(data_lane) : 7'(data_left);
      end
      default: begin
        lo = LANE_W'(digest_pos);
        n  = NBYTES_W'(piece.to[2:0] - digest_pos);
      end
    endcase

    lane_sum = 7'(seg_lane) + n;
    case (piece.kind)
      TXP_HDR:  piece_done = hdr_stop == piece.to;
      TXP_DATA: piece_done = 13'(n) == data_left;
      default:  piece_done = 1'b1;
    endcase
    chunk_prior = piece.dg_prior && !started_r;
    if (rec.job_last && piece_done && lane_sum > 7'd64) begin
      n = 7'd64 - 7'(seg_lane);
      lane_sum = 7'd64;
      piece_done = 1'b0;
    end

    needs_pool = !rec.drop && is_hdr && (piece.op == WR_CAPSULE_CMD || piece.op == WR_RAW) &&
        block < 2'd2;
    pool_beat = (piece.op == WR_RAW && block == 2'd1) ? 2'd2 : 2'd1;

    region = '0;
    chunk = '0;
    chunk.lo = lo;
    chunk.n = n;
    chunk.lane = seg_lane;
    chunk.seg_end = rec.job_last && piece_done;
    chunk.notify = piece.notify && piece_done;
    chunk.cookie = piece.cookie;
    chunk.op = piece.op;
    case (piece.kind)
      TXP_HDR: begin
        if (piece.hd && hdr_pos < 9'(piece.hlen)) begin
          region.valid = 1'b1;
          region.lo = lo;
          region.hi = (hdr_pos + 9'(n) > 9'(piece.hlen)) ?
              LANE_W'(piece.hlen - 8'd1) : LANE_W'(hdr_pos + 9'(n) - 9'd1);
          region.seed = hdr_pos == '0;
          region.close = hdr_pos + 9'(n) >= 9'(piece.hlen);
        end
        chunk.dg_valid = piece.hd;
        chunk.dg_start = $signed({1'b0, piece.hlen}) - $signed({1'b0, block, 6'd0});
        chunk.dg_prior = chunk_prior;
      end
      TXP_DATA: begin
        if (piece.crc_on) begin
          region.valid = 1'b1;
          region.lo = lo;
          region.hi = LANE_W'(7'(lo) + n - 7'd1);
          region.seed = piece.seed && !started_r;
          region.close = piece.close && piece_done;
        end
      end
      default: begin
        chunk.dg_valid = 1'b1;
        chunk.dg_start = '0;
        chunk.dg_prior = chunk_prior;
      end
    endcase
    chunk.closes = region.valid && region.close;
  end

  // POOL RESERVATION
  // Intake takes no wr beat while the hold is up, so a read in the cycle after a cycle of hold
  // never meets one of its pool writes.
  logic pool_hold_r;
  logic pool_safe_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pool_hold_r <= 1'b0;
      pool_safe_r <= 1'b0;
    end else begin
      pool_hold_r <= piece_valid && needs_pool && !(issue && piece_done);
      pool_safe_r <= pool_hold_r;
    end
  end

  assign o_pool_hold = pool_hold_r;

  // ISSUE
  logic retire_now;

  assign retire_now = piece.req_last && piece_done;
  // A digest whose region closed in an earlier segment is read from the output's store once every
  // chunk ahead has passed it, so the value written by the closing chunk is there.
  assign issue = piece_valid && (rec.drop || i_room) &&
      (!needs_pool || pool_safe_r && pool_hold_r) &&
      (!retire_now || i_retire_ready && (!rec.drop || i_flush_room)) &&
      (!chunk_prior || rec.drop || i_drained);
  assign o_held_re = issue && chunk_prior && !rec.drop;
  assign o_held_conn = rec.conn;
  assign piece_pop = issue && piece_done;
  assign o_issue = issue && !rec.drop;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      started_r  <= 1'b0;
      seg_lane_r <= '0;
    end else if (issue) begin
      started_r  <= !piece_done;
      seg_lane_r <= LANE_W'(lane_sum);
    end
    if (issue) begin
      hdr_pos_r <= hdr_pos + 9'(n);
      data_left_r <= data_left - 13'(n);
      data_lane_r <= LANE_W'(7'(lo) + n);
      digest_pos_r <= digest_pos + 3'(n);
      if (!started_r) begin
        cell_index_r <= piece.cell_base[CELL_W-1:0];
      end
      if (is_data && 7'(lo) + n == 7'd64) begin
        cell_index_r <= (started_r ? cell_index_r : piece.cell_base[CELL_W-1:0]) + 1'b1;
      end
    end
  end

  assign o_list_re = issue && is_data;
  assign o_list_addr = {rec.slot, started_r ? cell_index_r : piece.cell_base[CELL_W-1:0]};

  assign o_pool_re = issue && needs_pool;
  assign o_pool_entry = piece.entry;
  assign o_pool_beat = pool_beat;

  assign o_retire_valid = issue && retire_now;
  assign o_retire_conn = rec.conn;
  assign o_retire_entry = piece.entry;

  always_comb begin
    o_flush_valid = issue && retire_now && rec.drop;
    o_flush = '0;
    o_flush.conn = rec.conn;
    o_flush.rtype = CAP_FLUSHED;
    o_flush.data[63:0] = piece.cookie;
    o_flush.data[79:64] = 16'(rec.conn);
    o_flush.data[87:80] = piece.op;
  end

  assign o_free = issue && piece_done && rec.job_last;
  assign o_free_slot = rec.slot;

  // STAGE 1: CELL LOOKUP, HEADER IMAGE
  logic s1_valid_r;
  logic s1_drop_r;
  logic s1_data_r;
  logic s1_last_in_cell_r;
  logic [CONN_ID_W-1:0] s1_conn_r;
  crc_region_t s1_region_r;
  tx_chunk_t s1_chunk_r;
  tx_piece_t s1_piece_r;
  logic [1:0] s1_block_r;
  logic s1_pool_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
    end else begin
      s1_valid_r <= issue;
    end
    if (issue) begin
      s1_drop_r <= rec.drop;
      s1_data_r <= is_data;
      s1_last_in_cell_r <= 7'(lo) + n == 7'd64 || 13'(n) == data_left;
      s1_conn_r <= rec.conn;
      s1_region_r <= region;
      s1_chunk_r <= chunk;
      s1_piece_r <= piece;
      s1_block_r <= block;
      s1_pool_r <= needs_pool;
    end
  end

  // A cell is read once for each chunk in it and freed after its last chunk.
  assign o_land_re = s1_valid_r && s1_data_r && !s1_drop_r;
  assign o_land_cell = i_list_cell;
  assign o_cell_free = s1_valid_r && s1_data_r && s1_last_in_cell_r;
  assign o_cell_free_id = i_list_cell;

  logic [BEAT_W-1:0] image;
  tx_piece_t hp;

  always_comb begin
    hp = s1_piece_r;
    image = '0;
    if (s1_block_r == 2'd0) begin
      image[0+:8]   = hp.pdu_type;
      image[8+:8]   = hp.pdu_flags;
      image[16+:8]  = hp.hlen;
      image[24+:8]  = hp.pdo;
      image[32+:32] = hp.plen;
      case (hp.op)
        WR_CAPSULE_RESP: image[64+:128] = hp.word;
        WR_CAPSULE_CMD: image[64+:448] = i_pool_rdata[447:0];
        WR_RAW: image = i_pool_rdata;
        default: begin
          image[64+:16]  = hp.cccid;
          image[80+:16]  = hp.ttag;
          image[96+:32]  = hp.datao;
          image[128+:32] = hp.datal;
        end
      endcase
    end else if (s1_block_r == 2'd1 && s1_pool_r) begin
      if (hp.op == WR_RAW) begin
        image = i_pool_rdata;
      end else begin
        image[0+:64] = i_pool_rdata[448+:64];
      end
    end
  end

  // STAGE 2: LANDING DATA
  logic s2_valid_r;
  logic s2_data_r;
  logic [CONN_ID_W-1:0] s2_conn_r;
  crc_region_t s2_region_r;
  tx_chunk_t s2_chunk_r;
  logic [BEAT_W-1:0] s2_image_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_valid_r <= 1'b0;
    end else begin
      s2_valid_r <= s1_valid_r && !s1_drop_r;
    end
    s2_data_r   <= s1_data_r;
    s2_conn_r   <= s1_conn_r;
    s2_region_r <= s1_region_r;
    s2_chunk_r  <= s1_chunk_r;
    if (s1_chunk_r.dg_prior) begin
      s2_chunk_r.dg_value <= i_held_value;
    end
    s2_image_r <= image;
  end

  // STAGE 3: CRC INPUT
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_chunk_valid <= 1'b0;
    end else begin
      o_chunk_valid <= s2_valid_r;
    end
    o_chunk_conn   <= s2_conn_r;
    o_chunk_data   <= s2_data_r ? i_land_data : s2_image_r;
    o_chunk_region <= s2_region_r;
    o_chunk        <= s2_chunk_r;
  end

  // The digest, data and notice fields of a header piece travel in the chunk.
  logic unused_emit;
  assign unused_emit = ^{hp.dg_prior, hp.kind, hp.req_last, hp.notify, hp.entry, hp.cookie, hp.hd, hp.from, hp.to,
                         hp.lane, hp.bytes, hp.cell_base, hp.crc_on, hp.seed, hp.close};

  // ASSERTIONS
`ifndef SYNTHESIS
  a_piece_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      read_valid_r |-> int'(piece_count) < PIECE_DEPTH);

  a_chunk_not_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) issue |-> n != '0);

  a_chunk_in_block :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) issue |-> 7'(lo) + n <= 7'd64);

  a_segment_end_in_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      issue && chunk.seg_end |-> lane_sum <= 7'd64);

  a_pool_safe :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pool_re |-> $past(o_pool_hold));

  a_retire_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_retire_valid |-> i_retire_ready);

  a_drop_no_chunk :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      issue && rec.drop |-> !o_issue && !o_pool_re && !o_held_re);

  a_jobs_whole :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pick_take |-> i_pick_pieces != '0);
`endif

endmodule
