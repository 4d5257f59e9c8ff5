// Shared types, record formats and constants of the engine.
package ero_pkg;

  // SIZES
  localparam int unsigned CONN_ID_W = 10;  // connection ID, up to 1,024 connections
  localparam int unsigned CTX_ID_W = 12;  // context index, up to 4,096 contexts
  localparam int unsigned TAG_W = 16;  // CID and TTAG
  localparam int unsigned GEN_W = TAG_W - CTX_ID_W;  // generation in the tag's upper bits
  localparam int unsigned BEAT_BYTES = 64;
  localparam int unsigned BEAT_W = 8 * BEAT_BYTES;
  localparam int unsigned LANE_W = 6;  // byte lane index in a beat
  localparam int unsigned NBYTES_W = 7;  // 0..64 bytes in a beat
  localparam int unsigned ADDR_W = 64;
  localparam int unsigned AXI_ID_W = 6;
  localparam int unsigned CREDIT_W = 20;  // byte counts of credit, G and K
  localparam int unsigned CELL_BYTES = 64;
  localparam int unsigned HDR_MAX = 128;  // header buffer of ingress
  localparam int unsigned RAW_MAX = 256;  // raw record capture limit
  localparam int unsigned BURST_MAX = 4096;
  localparam int unsigned LEN_W = 32;  // DATAO, DATAL, PLEN

  // NVMe/TCP PDU TYPES
  typedef enum logic [7:0] {
    PDU_IC_REQ       = 8'h00,
    PDU_IC_RESP      = 8'h01,
    PDU_H2C_TERM_REQ = 8'h02,
    PDU_C2H_TERM_REQ = 8'h03,
    PDU_CAPSULE_CMD  = 8'h04,
    PDU_CAPSULE_RESP = 8'h05,
    PDU_H2C_DATA     = 8'h06,
    PDU_C2H_DATA     = 8'h07,
    PDU_R2T          = 8'h09
  } pdu_type_e;

  // Common header flag bits
  localparam int unsigned FLAG_HDGSTF = 0;
  localparam int unsigned FLAG_DDGSTF = 1;
  localparam int unsigned FLAG_LAST_PDU = 2;
  localparam int unsigned FLAG_SUCCESS = 3;

  // Header lengths
  localparam int unsigned HLEN_CH = 8;
  localparam int unsigned HLEN_IC = 128;
  localparam int unsigned HLEN_TERM = 24;
  localparam int unsigned HLEN_CMD = 72;
  localparam int unsigned HLEN_RESP = 24;
  localparam int unsigned HLEN_DATA = 24;
  localparam int unsigned HLEN_R2T = 24;
  localparam int unsigned DIGEST_BYTES = 4;

  // Common header byte offsets
  localparam int unsigned CH_TYPE = 0;
  localparam int unsigned CH_FLAGS = 1;
  localparam int unsigned CH_HLEN = 2;
  localparam int unsigned CH_PDO = 3;
  localparam int unsigned CH_PLEN = 4;

  // PDU-specific header byte offsets of data PDUs and R2T
  localparam int unsigned PSH_CCCID = 8;
  localparam int unsigned PSH_TTAG = 10;
  localparam int unsigned PSH_DATAO = 12;  // R2TO in R2T
  localparam int unsigned PSH_DATAL = 16;  // R2TL in R2T

  // ROLES
  typedef enum logic {
    ROLE_INITIATOR = 1'b0,
    ROLE_TARGET    = 1'b1
  } role_e;

  // PORT SIDEBANDS
  typedef struct packed {
    logic                 close;  // nothing more will arrive for this connection
    logic [CONN_ID_W-1:0] conn;
  } rx_user_t;

  typedef struct packed {
    logic [CONN_ID_W-1:0] conn;
    logic [CREDIT_W-1:0]  bytes;
  } credit_t;

  // MODE TABLE ENTRY
  // Alignment codes follow CPDA and HPDA: the data offset is a multiple of (code + 1) * 4 bytes.
  typedef struct packed {
    logic                enable;
    role_e               role;
    logic                hdgst;
    logic                ddgst;
    logic [4:0]          rx_pda;    // alignment of data in received PDUs
    logic [4:0]          tx_pda;    // alignment of data in transmitted PDUs
    logic [23:0]         maxh2c;    // maximum H2C data size, bytes
    logic [15:0]         icd_size;  // in-capsule data size, bytes
    logic [15:0]         mss;       // maximum segment size, bytes
    logic [3:0]          weight;    // DRR weight, 1..15
    logic [CREDIT_W-1:0] guar;      // guaranteed share G, bytes, multiple of 64
    logic [CREDIT_W-1:0] cap;       // cap K over G from the shared pool, bytes, multiple of 64
  } mode_t;

  typedef struct packed {
    logic [CONN_ID_W-1:0] conn;
    mode_t                mode;
  } cfg_wr_t;

  // Global settings written by registers
  typedef struct packed {
    logic [5:0]  wr_cap;     // planned and outstanding writes per connection, 1..32
    logic [12:0] burst_min;  // minimum write burst, bytes
    logic [15:0] quantum;    // DRR base quantum, bytes
    logic [9:0]  pool_cap;   // work requests per connection in the pool
    logic [6:0]  hold_cap;   // held completions per connection
  } glb_cfg_t;

  // RECEIVE SLICES (ingress -> crc -> parse)
  typedef struct packed {
    logic              valid;
    logic [LANE_W-1:0] lo;     // first byte of the region
    logic [LANE_W-1:0] hi;     // last byte of the region
    logic              seed;   // start from the initial value, else continue the stored state
    logic              close;  // the CRC is final after byte hi
  } crc_region_t;

  typedef enum logic [1:0] {
    CRC_SRC_R0   = 2'd0,
    CRC_SRC_R1   = 2'd1,
    CRC_SRC_R2   = 2'd2,
    CRC_SRC_HELD = 2'd3
  } crc_src_e;

  typedef struct packed {
    logic        valid;
    crc_src_e    src;     // region closed in this slice, or the CRC held from an earlier slice
    logic [31:0] digest;  // received digest, wire byte order packed little-endian
  } crc_check_t;

  localparam int unsigned SLICE_REGIONS = 3;
  localparam int unsigned SLICE_CHECKS = 3;
  localparam int unsigned SLICE_PIECES = 4;
  localparam int unsigned SLICE_HDRS = 2;

  // A piece is the part of one PDU that lies in a slice.
  typedef struct packed {
    logic                valid;
    logic                discard;     // bytes lo..hi are discarded (connection disabled or fenced)
    logic                first;       // byte lo is the PDU's byte 0
    logic                last;        // byte hi is the PDU's last byte
    logic [LANE_W-1:0]   lo;
    logic [LANE_W-1:0]   hi;
    logic [7:0]          pdu_type;    // byte 0 of the PDU
    logic [LEN_W-1:0]    pdu_pos;     // position of byte lo in the PDU
    logic [NBYTES_W-1:0] n_hdr;       // header bytes in the piece
    logic [2:0]          n_hdgst;     // header digest bytes in the piece
    logic [NBYTES_W-1:0] n_pad;       // pad bytes in the piece
    logic                data_valid;
    logic [LANE_W-1:0]   data_lo;
    logic [LANE_W-1:0]   data_hi;
    logic [2:0]          n_ddgst;     // data digest bytes in the piece (always at its end)
    logic                hdr_done;    // header and header digest complete here, see hdr[hdr_idx]
    logic                hdr_idx;
    logic                ddg_done;    // data digest complete here, see check[ddg_chk]
    logic [1:0]          ddg_chk;
  } piece_t;

  typedef struct packed {
    logic [8*HDR_MAX-1:0] bytes;      // byte i at bits 8*i+7:8*i
    logic                 has_hdgst;
    logic [1:0]           hdg_chk;    // check entry of the header digest, when has_hdgst
  } hdr_t;

  typedef struct packed {
    piece_t [SLICE_PIECES-1:0] piece;
    hdr_t [SLICE_HDRS-1:0]     hdr;
    logic                      seg_end;  // last slice of its segment
    logic                      close;    // the TCP engine closed the connection after this segment
    logic                      fence;    // fence marker, carries no bytes
  } slice_side_t;

  typedef struct packed {
    logic [CONN_ID_W-1:0]            conn;
    logic [BEAT_W-1:0]               data;
    crc_region_t [SLICE_REGIONS-1:0] region;
    crc_check_t [SLICE_CHECKS-1:0]   check;
    slice_side_t                     side;
  } slice_t;

  // RECORDS IN THE RECEIVE BUFFER
  typedef enum logic {
    LIST_DATA = 1'b0,
    LIST_CTL  = 1'b1
  } list_e;

  typedef enum logic [7:0] {
    REC_DATA = 8'h01,  // data list: descriptor, data, optional trailer
    REC_CQE  = 8'h02,  // control list: response capsule
    REC_R2T  = 8'h03,  // control list: R2T
    REC_SQE  = 8'h04,  // control list: command capsule, in-capsule data, optional trailer
    REC_RAW  = 8'h05   // control list: raw PDU for the exception queue
  } rec_type_e;

  localparam int unsigned REC_HDR_BYTES = 4;
  localparam int unsigned REC_DATA_BYTES = 16;
  localparam int unsigned REC_CQE_BYTES = 20;
  localparam int unsigned REC_R2T_BYTES = 20;
  localparam int unsigned REC_SQE_BYTES = 68;
  localparam int unsigned TRAILER_BYTES = 4;

  // Record header flag bits (byte 1 of REC_DATA and REC_SQE)
  localparam int unsigned RF_LAST_PDU = 0;
  localparam int unsigned RF_SUCCESS = 1;
  localparam int unsigned RF_TRAILER = 2;
  localparam int unsigned RF_C2H = 3;
  localparam int unsigned RF_HOLD = 4;  // REC_CQE: its command has data records up to the stamp

  // Trailer status bits (byte 0 of the trailer)
  localparam int unsigned TS_DIGEST_ERR = 0;

  typedef struct packed {
    logic [CONN_ID_W-1:0] conn;
    list_e list;
    logic [BEAT_W-1:0] data;  // record bytes from lane 0
    logic [NBYTES_W-1:0] nbytes;  // 0..64
    logic [NBYTES_W-1:0]   credit_free;    // wire bytes freed at once (header beyond the descriptor, digests, pad)
    logic [NBYTES_W-1:0] credit_retire;  // wire bytes discarded, retired without a new grant
    logic seg_end;
    logic rec_end;  // a record ends with the last byte of this chunk
    logic close;
    logic fence;
  } rxb_chunk_t;

  // Drain side of the receive buffer
  typedef struct packed {
    logic [CREDIT_W-1:0] data_bytes;   // readable and not yet requested, data list
    logic [CREDIT_W-1:0] ctl_bytes;    // same, control list
    logic                all_arrived;  // every byte of granted credit has arrived and is readable
  } rxb_stat_t;

  typedef struct packed {
    logic [CONN_ID_W-1:0] conn;
    list_e                list;
    logic [12:0]          len;   // 1..4096 bytes, never more than the status showed
  } rxb_rd_req_t;

  typedef struct packed {
    logic [BEAT_W-1:0]   data;    // stream bytes from lane 0
    logic [NBYTES_W-1:0] nbytes;  // 1..64
    logic                last;    // last beat of the request
    list_e               list;    // list of the request
  } rxb_rd_beat_t;

  typedef struct packed {
    logic [CONN_ID_W-1:0] conn;
    list_e                list;
    logic [CREDIT_W-1:0]  bytes;  // the list is ready once this many bytes are readable
  } rxb_need_t;

  // CAPSULE STREAM
  typedef enum logic [3:0] {
    CAP_NONE     = 4'h0,
    CAP_SQE      = 4'h1,  // long: SQE then in-capsule data
    CAP_CQE      = 4'h2,
    CAP_R2T      = 4'h3,
    CAP_C2H_DONE = 4'h4,  // C2HData with SUCCESS, all data placed
    CAP_H2C_DONE = 4'h5,  // all data of an R2T placed
    CAP_WR_DONE  = 4'h6,
    CAP_RETRY    = 4'h7,
    CAP_FLUSHED  = 4'h8
  } cap_type_e;

  localparam int unsigned CAP_SHORT_BYTES = 32;

  // Capsule record status bits
  localparam int unsigned CS_FAILED = 0;  // the command failed (digest, offset or write error)
  localparam int unsigned CS_DIGEST_ERR = 1;  // this record's own data digest was bad

  typedef struct packed {
    logic                 valid;
    logic [CONN_ID_W-1:0] conn;
    cap_type_e            rtype;
    logic [3:0]           status;
    logic                 first;   // first fragment of the record
    logic                 last;    // last fragment of the record
  } cap_rec_t;

  typedef struct packed {
    cap_rec_t rec1;  // bytes 32..63, short records only
    cap_rec_t rec0;  // bytes 0..31, or the whole beat of a long record
  } cap_user_t;

  // WORK REQUESTS
  typedef enum logic [7:0] {
    WR_CAPSULE_CMD  = 8'h01,
    WR_CAPSULE_RESP = 8'h02,
    WR_H2C_DATA     = 8'h03,
    WR_C2H_DATA     = 8'h04,
    WR_R2T          = 8'h05,
    WR_RAW          = 8'h06
  } wr_op_e;

  localparam int unsigned WRF_NOTIFY = 0;  // a WR_DONE notice after the last byte is sent
  localparam int unsigned WRF_RESTART = 1;  // first request after a retry notice
  localparam int unsigned WRF_SUCCESS = 2;  // C2HData: set SUCCESS on the last PDU
  localparam int unsigned WRF_CTX = 3;  // CapsuleCmd: set up a receive context
  localparam int unsigned WRF_LAST = 4;  // H2CData and C2HData: LAST_PDU on the last PDU

  typedef struct packed {
    logic [63:0] addr;
    logic [31:0] len;
  } extent_t;

  // First beat of every work request, little-endian fields from byte 0
  typedef struct packed {
    logic [127:0] rsvd;        // bytes 48..63
    logic [63:0]  list_addr;   // bytes 40..47: extent list in host memory
    logic [15:0]  list_cnt;    // bytes 38..39: extents in the list
    logic [7:0]   inline_cnt;  // byte 37: inline extents, 0..4
    logic [7:0]   rsvd1;       // byte 36
    logic [31:0]  data_len;    // bytes 32..35: DATAL, R2TL, payload or context length
    logic [31:0]  data_off;    // bytes 28..31: DATAO or R2TO
    logic [15:0]  ttag;        // bytes 26..27
    logic [15:0]  cccid;       // bytes 24..25
    logic [63:0]  pay_addr;    // bytes 16..23: payload in host memory
    logic [63:0]  cookie;      // bytes 8..15: returned in notices
    logic [15:0]  rsvd2;       // bytes 6..7
    logic [15:0]  conn;        // bytes 4..5
    logic [7:0]   rsvd3;       // byte 3
    logic [7:0]   raw_len;     // byte 2: WR_RAW header bytes in beats 1..2
    logic [7:0]   flags;       // byte 1
    wr_op_e       op;          // byte 0
  } wr_hdr_t;

  // CONTEXTS
  typedef struct packed {
    logic [CTX_ID_W-1:0]  index;
    logic [GEN_W-1:0]     gen;
    logic [CONN_ID_W-1:0] conn;
    logic [TAG_W-1:0]     cccid;
    logic [LEN_W-1:0]     base_off;    // first expected data offset (R2TO, or 0)
    logic [LEN_W-1:0]     length;      // bytes to place
    extent_t [3:0]        ext;
    logic [2:0]           inline_cnt;
    logic [63:0]          list_addr;
    logic [15:0]          list_cnt;
  } ctx_setup_t;

  // Short notice from transmit intake to the capsule stream
  typedef struct packed {
    logic [CONN_ID_W-1:0]         conn;
    cap_type_e                    rtype;
    logic [3:0]                   status;
    logic [8*CAP_SHORT_BYTES-1:0] data;
  } notice_t;

  // ERRORS AND FENCING
  typedef enum logic [4:0] {
    ERR_NONE        = 5'd0,
    ERR_HDR_TYPE    = 5'd1,   // PDU type not allowed for the role
    ERR_HDR_HLEN    = 5'd2,
    ERR_HDR_PDO     = 5'd3,
    ERR_HDR_PLEN    = 5'd4,
    ERR_HDR_FLAGS   = 5'd5,   // digest flags against modes, or type flag rules
    ERR_HDR_DATAL   = 5'd6,   // DATAL against PLEN or the maximum H2C data size
    ERR_HDR_ICD     = 5'd7,   // in-capsule data over the connection's size
    ERR_HDGST       = 5'd8,   // header digest mismatch
    ERR_DDGST       = 5'd9,   // data digest mismatch (command fails)
    ERR_DATA_RANGE  = 5'd10,  // offset or length outside the context (command fails)
    ERR_TAG_FOREIGN = 5'd11,  // context of another connection or stale generation
    ERR_TAG_INVALID = 5'd12,  // context not valid
    ERR_AXI_WRITE   = 5'd13,
    ERR_AXI_READ    = 5'd14,
    ERR_FENCE_CMD   = 5'd15,  // fence written by firmware
    ERR_FRAMING     = 5'd16   // PLEN, HLEN or PDO make no layout (ingress)
  } err_code_e;

  typedef struct packed {
    logic [CONN_ID_W-1:0] conn;
    err_code_e            code;
    logic                 fatal;  // the connection faults
    logic [TAG_W-1:0]     tag;    // CID or TTAG where it applies
  } err_t;

  // Fence steps on the fence bus from ero_ctl. A mark is sent for every fence as it opens. The
  // other steps run for one connection at a time, each answered by an acknowledge of every unit
  // that takes part in it.
  typedef enum logic [2:0] {
    FS_MARK    = 3'd0,  // stop taking bytes, picks and requests of the connection
    FS_QUIESCE = 3'd1,  // place and intake finish what they started (both acknowledge)
    FS_FLUSH   = 3'd2,  // the receive buffer frees both lists (rx_buf acknowledges)
    FS_SWEEP   = 3'd3,  // place sweeps the context table (place acknowledges)
    FS_TXDROP  = 3'd4   // transmit drops requests, jobs and window (sched and build acknowledge)
  } fence_step_e;

  typedef struct packed {
    logic                 valid;
    fence_step_e          step;
    logic [CONN_ID_W-1:0] conn;
  } fence_cmd_t;

  // Acknowledge lines of the fence bus
  localparam int unsigned FACK_RXBUF = 0;
  localparam int unsigned FACK_PLACE = 1;
  localparam int unsigned FACK_INTAKE = 2;
  localparam int unsigned FACK_SCHED = 3;
  localparam int unsigned FACK_BUILD = 4;
  localparam int unsigned FENCE_ACKS = 5;

  // TRANSMIT SCHEDULER (ero_tx_sched)
  localparam int unsigned TXS_MIN_JOB = 64;  // a smaller deficit waits for the next quantum

  // What a decision does with the connection at the head of the active list
  typedef enum logic [2:0] {
    TXS_NONE,
    TXS_HOLD,         // decide again, nothing changes
    TXS_REMOVE,       // leave the list
    TXS_REMOVE_IDLE,  // leave the list, deficit reset on return
    TXS_REMOVE_DRY,   // leave the list until the window grows
    TXS_ROTATE,       // to the tail with a new quantum
    TXS_JOB
  } txs_action_e;

  // TRANSMIT BUILDER (ero_tx_build)
  localparam int unsigned TXB_TAG_BASE = 4;  // read IDs below belong to place's extent fetches
  localparam int unsigned TXB_TAGS = 60;
  localparam int unsigned TXB_ENTRY_W = 9;  // pool entry
  localparam int unsigned TXB_HDR_AREA_W = 9;  // header, header digest and pad, up to 256 bytes

  // Request fields kept beside the pool, read by the builder
  typedef struct packed {
    wr_op_e       op;
    logic [7:0]   flags;
    logic [7:0]   raw_len;
    logic [63:0]  cookie;
    logic [63:0]  pay_addr;
    logic [15:0]  cccid;
    logic [15:0]  ttag;
    logic [31:0]  data_off;
    logic [31:0]  data_len;
    logic [127:0] word;      // bytes 0..15 of beat 1 (the CQE)
  } tx_desc_t;


  // Transmit modes kept by the builder
  typedef struct packed {
    logic        hdgst;
    logic        ddgst;
    logic [4:0]  tx_pda;
    logic [23:0] maxh2c;
  } tx_mode_t;

  // Layout of one transmitted PDU
  typedef struct packed {
    logic [7:0]  pdu_type;
    logic [7:0]  pdu_flags;
    logic [7:0]  hlen;
    logic        hd;
    logic        dd;
    logic        has_data;
    logic [7:0]  pdo;
    logic [8:0]  area;       // header, header digest and pad
    logic [31:0] datal;
    logic [31:0] plen;
  } tx_layout_t;

  // A ready request read ahead by the planner
  typedef struct packed {
    logic [TXB_ENTRY_W-1:0] entry;
    tx_desc_t               desc;
    tx_layout_t             layout;  // of the request's first PDU
  } tx_request_t;

  // Layout of a PDU that starts with done bytes of the request's data already sent
  function automatic tx_layout_t tx_layout_of(wr_op_e op, logic [7:0] flags, logic [7:0] raw_len,
                                              logic [31:0] data_len, tx_mode_t mode,
                                              logic [31:0] done);
    tx_layout_t result;
    logic is_raw;
    logic is_h2c;
    logic is_c2h;
    logic last_pdu;
    logic [31:0] data_left;
    logic [8:0] hlen_digest;
    logic [7:0] align_mask;
    logic [7:0] pdo_wide;

    is_raw = op == WR_RAW;
    is_h2c = op == WR_H2C_DATA;
    is_c2h = op == WR_C2H_DATA;
    data_left = data_len - done;

    result = '0;
    result.hlen = 8'(HLEN_RESP);
    result.pdu_type = PDU_CAPSULE_RESP;
    case (op)
      WR_CAPSULE_CMD: begin
        result.pdu_type = PDU_CAPSULE_CMD;
        result.hlen = 8'(HLEN_CMD);
        result.has_data = !flags[WRF_CTX] && data_len != '0;
        result.datal = data_len;
      end
      WR_R2T:  result.pdu_type = PDU_R2T;
      WR_H2C_DATA: begin
        result.pdu_type = PDU_H2C_DATA;
        result.has_data = 1'b1;
        result.datal = data_left;
        if (mode.maxh2c != '0 && data_left > 32'(mode.maxh2c)) begin
          result.datal = 32'(mode.maxh2c);
        end
      end
      WR_C2H_DATA: begin
        result.pdu_type = PDU_C2H_DATA;
        result.has_data = 1'b1;
        result.datal = data_left;
      end
      WR_RAW: begin
        result.pdu_type = '0;
        result.hlen = (raw_len < 8'(HLEN_CH)) ? 8'(HLEN_CH) :
            (raw_len > 8'(HLEN_IC)) ? 8'(HLEN_IC) : raw_len;
      end
      default: ;
    endcase
    if (!result.has_data) begin
      result.datal = '0;
    end

    result.hd = !is_raw && mode.hdgst;
    result.dd = result.has_data && mode.ddgst;
    hlen_digest = 9'(result.hlen) + (result.hd ? 9'(DIGEST_BYTES) : 9'd0);
    align_mask = {1'b0, mode.tx_pda, 2'b11};
    pdo_wide = (hlen_digest[7:0] + align_mask) & ~align_mask;
    result.pdo = result.has_data ? pdo_wide : 8'd0;
    result.area = result.has_data ? {1'b0, result.pdo} : hlen_digest;
    result.plen = 32'(result.area) + result.datal + (result.dd ? DIGEST_BYTES : 32'd0);

    last_pdu = done + result.datal == data_len;
    result.pdu_flags[FLAG_HDGSTF] = result.hd;
    result.pdu_flags[FLAG_DDGSTF] = result.dd;
    result.pdu_flags[FLAG_LAST_PDU] = (is_h2c || is_c2h) && last_pdu && flags[WRF_LAST];
    result.pdu_flags[FLAG_SUCCESS] = is_c2h && last_pdu && flags[WRF_SUCCESS];
    return result;
  endfunction

  typedef enum logic [1:0] {
    TXP_HDR   = 2'd0,  // header, header digest and pad of one PDU
    TXP_DATA  = 2'd1,  // payload within one 4 KiB host page, one read
    TXP_DDGST = 2'd2   // data digest
  } txp_kind_e;

  // One planned piece of a segment
  typedef struct packed {
    txp_kind_e                       kind;
    logic                            req_last;   // the request's last piece: retire its pool entry
    logic                            notify;     // and send CAP_WR_DONE once it has left
    logic [TXB_ENTRY_W-1:0]          entry;
    wr_op_e                          op;
    logic [63:0]                     cookie;
    // header area
    logic [7:0]                      pdu_type;
    logic [7:0]                      pdu_flags;
    logic [7:0]                      hlen;
    logic [7:0]                      pdo;
    logic [31:0]                     plen;
    logic [15:0]                     cccid;
    logic [15:0]                     ttag;
    logic [31:0]                     datao;
    logic [31:0]                     datal;
    logic [127:0]                    word;
    logic                            hd;         // header digest follows the header
    logic                            dg_prior;   // its digest's region closed in an earlier segment
    logic [TXB_HDR_AREA_W-1:0] from;
    logic [TXB_HDR_AREA_W-1:0]       to;
    // payload
    logic [5:0]                      lane;       // host lane of the first byte
    logic [12:0]                     bytes;      // 1..4096
    logic [5:0]                      cell_base;  // first cell in the job's cell list
    logic                            crc_on;     // the data has a digest
    logic                            seed;       // first data byte of the PDU
    logic                            close;      // last data byte of the PDU
  } tx_piece_t;

  // A chunk of a segment on its way through the transmit CRC: at most 64 bytes in one 64-byte
  // block of their source, lanes lo .. lo+n-1
  typedef struct packed {
    logic [LANE_W-1:0]   lo;
    logic [NBYTES_W-1:0] n;
    logic [LANE_W-1:0]   lane;      // lane of the first byte in the segment's beat
    logic                seg_end;   // the segment ends with this chunk
    logic                closes;    // the chunk closes its CRC region
    logic                dg_valid;  // digest bytes may lie in the chunk
    logic signed [8:0]   dg_start;  // lane of digest byte 0, relative to the chunk's block
    logic                dg_prior;  // the digest comes with the chunk, from an earlier segment
    logic [31:0]         dg_value;
    logic                notify;    // the request's last byte: CAP_WR_DONE after it leaves
    logic [63:0]         cookie;
    wr_op_e              op;
  } tx_chunk_t;

endpackage
