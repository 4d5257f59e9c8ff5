// Transmit piece: the next piece of the planner's PDU from its position and the job's budget.
module ero_tx_build_piece
  import ero_pkg::*;
#(
    parameter int JOB_PIECES = 8,
    parameter int JOB_CELLS = 64,
    parameter int JOB_READS = 4,
    localparam int PIECE_W = $clog2(JOB_PIECES),
    localparam int CELL_COUNT_W = $clog2(JOB_CELLS + 1),
    localparam int READ_COUNT_W = $clog2(JOB_READS + 1)
) (
    // Position in the connection's current PDU
    input logic              i_active,
    input logic       [31:0] i_pos,
    input logic       [31:0] i_data_done,
    input tx_layout_t        i_layout,
    input tx_layout_t        i_cont,       // a later PDU of an H2CData request

    input tx_request_t i_head,

    // Budget of the job
    input logic [            15:0] i_rem,
    input logic [       PIECE_W:0] i_pieces,
    input logic [CELL_COUNT_W-1:0] i_cells,
    input logic [READ_COUNT_W-1:0] i_reads,

    output tx_layout_t                    o_layout,
    output txp_kind_e                     o_kind,
    output logic       [            31:0] o_bytes,
    output logic       [            12:0] o_data_bytes,
    output logic       [            63:0] o_host_addr,
    output logic       [            12:0] o_cell_room,
    output logic       [CELL_COUNT_W-1:0] o_piece_cells,
    output logic                          o_piece_ok,     // a piece of at least one byte fits
    output logic       [            31:0] o_pos_next,
    output logic                          o_pdu_end,
    output logic                          o_req_end,
    output tx_piece_t                     o_piece
);

  tx_desc_t desc;
  tx_layout_t layout;
  logic [31:0] pos;
  logic [31:0] data_end;
  logic [31:0] pos_next;
  logic [31:0] bytes;
  logic [12:0] data_bytes;
  logic [31:0] data_wide;
  logic [63:0] host_addr;
  logic [12:0] page_left;
  logic [12:0] cell_room;
  logic [12:0] cells_wide;
  txp_kind_e kind;
  logic piece_ok;
  logic pdu_end;
  logic req_end;
  logic [9:0] hdr_end;

  assign desc = i_head.desc;

  always_comb begin
    if (i_active) begin
      layout = i_layout;
    end else if (i_data_done != '0) begin
      layout = i_cont;
    end else begin
      layout = i_head.layout;
    end
    pos = i_active ? i_pos : '0;
    data_end = 32'(layout.area) + layout.datal;
    host_addr = desc.pay_addr + 64'(i_data_done) + 64'(pos - 32'(layout.area));
    page_left = 13'd4096 - 13'(host_addr[11:0]);
    cell_room = '0;
    if (int'(i_cells) < JOB_CELLS) begin
      cell_room = 13'(JOB_CELLS - int'(i_cells)) * 13'd64 - 13'(host_addr[5:0]);
    end

    if (pos < 32'(layout.area)) begin
      kind = TXP_HDR;
    end else if (pos < data_end) begin
      kind = TXP_DATA;
    end else begin
      kind = TXP_DDGST;
    end

    // Header area
    hdr_end = 10'(layout.area);
    if (32'(layout.area) > pos + 32'(i_rem)) begin
      hdr_end = 10'(pos + 32'(i_rem));
    end

    // Payload: one read within one host page and the job's cells
    data_wide = data_end - pos;
    if (data_wide > 32'(i_rem)) begin
      data_wide = 32'(i_rem);
    end
    if (data_wide > 32'd4096) begin
      data_wide = 32'd4096;
    end
    data_bytes = 13'(data_wide);
    if (data_bytes > page_left) begin
      data_bytes = page_left;
    end
    if (data_bytes > cell_room) begin
      data_bytes = cell_room;
    end
    cells_wide = (13'(host_addr[5:0]) + data_bytes + 13'd63) >> 6;

    case (kind)
      TXP_HDR: begin
        bytes = 32'(hdr_end) - pos;
        piece_ok = hdr_end > 10'(pos);
      end
      TXP_DATA: begin
        bytes = 32'(data_bytes);
        piece_ok = data_bytes != '0 && int'(i_reads) < JOB_READS;
      end
      default: begin
        bytes = layout.plen - pos;
        if (bytes > 32'(i_rem)) begin
          bytes = 32'(i_rem);
        end
        piece_ok = i_rem != '0;
      end
    endcase

    pos_next = pos + bytes;
    pdu_end  = pos_next == layout.plen;
    req_end  = !(layout.pdu_type == PDU_H2C_DATA && i_data_done + layout.datal != desc.data_len);
  end

  always_comb begin
    o_piece = '0;
    o_piece.kind = kind;
    o_piece.req_last = pdu_end && req_end;
    o_piece.notify = pdu_end && req_end && desc.flags[WRF_NOTIFY];
    o_piece.entry = i_head.entry;
    o_piece.op = desc.op;
    o_piece.cookie = desc.cookie;
    o_piece.pdu_type = layout.pdu_type;
    o_piece.pdu_flags = layout.pdu_flags;
    o_piece.hlen = layout.hlen;
    o_piece.pdo = layout.pdo;
    o_piece.plen = layout.plen;
    o_piece.cccid = desc.cccid;
    o_piece.ttag = (layout.pdu_type == PDU_C2H_DATA) ? 16'd0 : desc.ttag;
    o_piece.datao = (desc.op == WR_R2T) ? desc.data_off : desc.data_off + i_data_done;
    o_piece.datal = (desc.op == WR_R2T) ? desc.data_len : layout.datal;
    o_piece.word = desc.word;
    o_piece.hd = layout.hd;
    o_piece.from = TXB_HDR_AREA_W'(pos);
    o_piece.to = TXB_HDR_AREA_W'(hdr_end);
    // A digest whose region closed in an earlier segment takes its value from the emitter's store.
    o_piece.dg_prior = kind == TXP_HDR && layout.hd && pos >= 32'(layout.hlen) &&
        pos < 32'(layout.hlen) + DIGEST_BYTES || kind == TXP_DDGST && i_pieces == '0;
    if (kind == TXP_DDGST) begin
      o_piece.from = TXB_HDR_AREA_W'(pos - data_end);
      o_piece.to   = TXB_HDR_AREA_W'(pos_next - data_end);
    end
    o_piece.lane = host_addr[5:0];
    o_piece.bytes = data_bytes;
    o_piece.cell_base = 6'(i_cells);
    o_piece.crc_on = layout.dd;
    o_piece.seed = pos == 32'(layout.area);
    o_piece.close = pos_next == data_end;
  end

  assign o_layout = layout;
  assign o_kind = kind;
  assign o_bytes = bytes;
  assign o_data_bytes = data_bytes;
  assign o_host_addr = host_addr;
  assign o_cell_room = cell_room;
  assign o_piece_cells = cells_wide[CELL_COUNT_W-1:0];
  assign o_piece_ok = piece_ok;
  assign o_pos_next = pos_next;
  assign o_pdu_end = pdu_end;
  assign o_req_end = req_end;

  logic unused_piece;
  assign unused_piece = ^{cells_wide, desc.raw_len};

endmodule
