// Types passed between the submodules of the placement unit.
package ero_place_pkg;

  import ero_pkg::*;

  // SIZES
  localparam int unsigned SEQ_W = 16;  // per-connection write sequence numbers
  localparam int unsigned COUNT_W = 16;  // data records drained per connection
  localparam int unsigned WRITE_IDS = 32;  // AXI write IDs, also the writes in flight
  localparam int unsigned WRITE_ID_W = 5;
  localparam int unsigned CARRY_BYTES = 64;  // a part beat of a raw record
  localparam int unsigned READ_LEN_W = 13;  // 0..4096 bytes
  localparam int unsigned LONG_W = 17;  // bytes left of an SQE or raw record
  localparam int unsigned BEATS_W = 7;  // 0..64 beats of a read
  localparam int unsigned RESERVE_W = 7;  // exception queue beats reserved by one read
  localparam int unsigned SHORT_DATA_BYTES = 16;
  localparam int unsigned OFFSET_W = LEN_W + 1;  // context offsets, whose end can reach 2^32

  // DATA LIST DRAIN STATE
  typedef enum logic [1:0] {
    PHASE_DESC    = 2'd0,
    PHASE_DATA    = 2'd1,
    PHASE_TRAILER = 2'd2
  } phase_e;

  typedef enum logic [1:0] {
    CMPL_NONE = 2'd0,
    CMPL_C2H  = 2'd1,
    CMPL_H2C  = 2'd2,
    CMPL_CQE  = 2'd3
  } cmpl_e;

  typedef struct packed {
    phase_e             phase;
    logic               checked;    // the context was checked for this record
    logic               drop;       // data of this record is read and dropped
    logic               tag_ok;     // the context belongs to this record
    logic [TAG_W-1:0]   tag;        // context index and generation
    logic [TAG_W-1:0]   cccid;
    logic [TAG_W-1:0]   ttag;
    logic [LEN_W-1:0]   datao;
    logic [LEN_W-1:0]   remain;     // data bytes not yet read
    logic               trailer;
    logic               last_pdu;
    logic               success;
    logic               c2h;
    cmpl_e              cmpl;       // completion made when the record ends
    logic               done;       // the command's data is complete with this record
    logic [LEN_W-1:0]   length;     // bytes placed, for the H2C completion
    logic [COUNT_W-1:0] drained;    // data records drained before this one
    logic [SEQ_W-1:0]   write_seq;  // sequence number of the next write
  } dstate_t;

  // CONTROL LIST DRAIN STATE
  // Bytes of a record cut off at the end of a read wait here, right-aligned.
  typedef struct packed {
    logic [8*CARRY_BYTES-1:0] carry;
    logic [6:0]               carry_len;
    logic                     in_long;      // inside an SQE or raw record whose header is parsed
    logic                     long_raw;
    logic [LONG_W-1:0]        long_remain;  // record bytes left from the carry on, trailer included
    logic                     trailer;
    logic                     first_sent;   // a fragment of the record has left
  } cstate_t;

  // CONTEXT FIELDS
  typedef struct packed {
    logic                 valid;
    logic [CONN_ID_W-1:0] owner;
    logic [GEN_W-1:0]     gen;
  } ctx_id_t;

  typedef struct packed {
    logic             written;  // the command has issued a write
    logic [SEQ_W-1:0] seq;      // sequence number of its last write
  } ctx_seq_t;

  typedef struct packed {
    logic                ended;        // a target transfer ended by data outside it
    logic [OFFSET_W-1:0] expect_off;
    logic [OFFSET_W-1:0] end_off;
    logic [LEN_W-1:0]    length;
    logic [TAG_W-1:0]    cccid;
    logic [ADDR_W-1:0]   addr;         // host address of the next byte
    logic [LEN_W-1:0]    room;         // bytes left in the current extent, zero to load the next
    logic [2:0]          next_slot;    // extent slot loaded next
    logic [2:0]          slots;        // valid extent slots
    logic [ADDR_W-1:0]   list_addr;    // next extent entry in host memory
    logic [15:0]         list_remain;  // entries left in host memory
  } cursor_t;

  // PICKS AND PLANS
  typedef struct packed {
    logic [CONN_ID_W-1:0] conn;
    dstate_t              state;
    logic [CREDIT_W-1:0]  readable;
    logic                 all_arrived;
  } dpick_t;

  typedef struct packed {
    logic [CONN_ID_W-1:0]  conn;
    logic [READ_LEN_W-1:0] len;
    logic [RESERVE_W-1:0]  reserve;  // exception queue beats held for this read
    logic                  follow;   // continues the read just before it, whose end state it takes
    cstate_t               state;
  } cplan_t;

  typedef struct packed {
    rxb_rd_req_t req;
    logic        clear_busy;  // the list may be picked again once the request is issued
  } read_t;

  typedef enum logic [1:0] {
    WP_DESC    = 2'd0,
    WP_TRAILER = 2'd1,
    WP_WRITE   = 2'd2,
    WP_DROP    = 2'd3
  } wplan_e;

  typedef struct packed {
    wplan_e                kind;
    logic [CONN_ID_W-1:0]  conn;
    logic [LANE_W-1:0]     lane;        // host address of the first byte, low bits
    logic [READ_LEN_W-1:0] bytes;       // data bytes written or dropped
    logic                  trailer_in;  // the read also holds the record's trailer
    logic                  record_end;  // the record ends with this read
    logic                  tag_ok;
    logic [TAG_W-1:0]      tag;
    logic                  done;
    cmpl_e                 cmpl;
    logic [TAG_W-1:0]      cccid;
    logic [TAG_W-1:0]      ttag;
    logic [LEN_W-1:0]      length;
    logic [COUNT_W-1:0]    drained;     // records drained once this read is consumed
    logic [SEQ_W-1:0]      write_seq;
  } wplan_t;

  typedef struct packed {
    logic [ADDR_W-1:0]     addr;
    logic [7:0]            len;
    logic [WRITE_ID_W-1:0] id;
  } aw_t;

  typedef struct packed {
    logic [CONN_ID_W-1:0] conn;
    logic [TAG_W-1:0]     tag;
    logic [ADDR_W-1:0]    addr;
    logic [2:0]           count;
  } fetch_t;

  // COMPLETIONS AND CAPSULES
  typedef struct packed {
    logic [CONN_ID_W-1:0]          conn;
    cmpl_e                         kind;
    logic [TAG_W-1:0]              tag;
    logic                          use_stamp;  // wait until the data list has drained stamp records
    logic [COUNT_W-1:0]            stamp;
    logic [8*SHORT_DATA_BYTES-1:0] data;
  } cmpl_t;

  typedef struct packed {
    logic                          valid;
    logic                          cqe;    // else an R2T
    logic                          hold;   // a CQE that waits for the data records up to its stamp
    logic [COUNT_W-1:0]            stamp;
    logic [8*SHORT_DATA_BYTES-1:0] data;
  } short_rec_t;

  typedef struct packed {
    logic [CONN_ID_W-1:0] conn;
    logic                 long_beat;   // a beat of an SQE fragment, else short records
    short_rec_t [1:0]     rec;
    logic [BEAT_W-1:0]    data;
    logic [NBYTES_W-1:0]  nbytes;
    logic                 frag_end;    // last beat of the fragment
    logic                 first;
    logic                 last;
    logic                 digest_err;
  } unpack_out_t;

  typedef struct packed {
    logic [CONN_ID_W-1:0]          conn;
    cap_type_e                     rtype;
    logic [3:0]                    status;
    logic [8*SHORT_DATA_BYTES-1:0] data;
  } release_t;

  // HELPERS
  function automatic logic [BEAT_BYTES-1:0] low_mask(input logic [NBYTES_W-1:0] count);
    logic [BEAT_BYTES:0] wide;
    wide = (BEAT_BYTES + 1)'(1) << count;
    return BEAT_BYTES'(wide - 1'b1);
  endfunction

  function automatic logic [BEATS_W-1:0] beats_of(input logic [READ_LEN_W-1:0] bytes);
    logic [READ_LEN_W:0] sum;
    sum = {1'b0, bytes} + (READ_LEN_W + 1)'(BEAT_BYTES - 1);
    return BEATS_W'(sum >> LANE_W);
  endfunction

  function automatic logic [7:0] short_keep_bytes(input cap_type_e rtype);
    case (rtype)
      CAP_C2H_DONE: return 8'd2;
      CAP_H2C_DONE: return 8'd8;
      default: return 8'(SHORT_DATA_BYTES);
    endcase
  endfunction

endpackage
