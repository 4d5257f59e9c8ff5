// Reference model classes for the placement unit testbench.
package tb_ero_place_pkg;

  import ero_pkg::*;

  typedef byte unsigned bytes_t[$];

  // RECORD AND CAPSULE CODES
  // Values follow the record formats of the receive buffer and the capsule stream.
  localparam byte unsigned TB_REC_DATA = 8'h01;
  localparam byte unsigned TB_REC_CQE = 8'h02;
  localparam byte unsigned TB_REC_R2T = 8'h03;
  localparam byte unsigned TB_REC_SQE = 8'h04;
  localparam byte unsigned TB_REC_RAW = 8'h05;

  localparam byte unsigned TB_RF_LAST_PDU = 8'h01;
  localparam byte unsigned TB_RF_SUCCESS = 8'h02;
  localparam byte unsigned TB_RF_TRAILER = 8'h04;
  localparam byte unsigned TB_RF_C2H = 8'h08;
  localparam byte unsigned TB_RF_HOLD = 8'h10;

  localparam int TB_CAP_SQE = 1;
  localparam int TB_CAP_CQE = 2;
  localparam int TB_CAP_R2T = 3;
  localparam int TB_CAP_C2H_DONE = 4;
  localparam int TB_CAP_H2C_DONE = 5;

  localparam int TB_PLAIN_GEN = 15;  // generation reserved for response capsules without context

  typedef enum int {
    ITEM_SETUP,
    ITEM_DATA,
    ITEM_CQE,
    ITEM_R2T,
    ITEM_SQE,
    ITEM_RAW
  } item_kind_e;

  typedef enum int {
    TAG_GOOD,
    TAG_STALE,    // generation of a closed or replaced context
    TAG_FOREIGN,  // live context of another connection
    TAG_NONE,     // index never set up in this phase
    TAG_SWEPT     // context of the connection that a fence sweep invalidated
  } tag_case_e;

  function automatic void put16(ref bytes_t b, input int unsigned v);
    b.push_back(v[7:0]);
    b.push_back(v[15:8]);
  endfunction

  function automatic void put32(ref bytes_t b, input int unsigned v);
    put16(b, 32'(v[15:0]));
    put16(b, 32'(v[31:16]));
  endfunction

  function automatic void put64(ref bytes_t b, input longint unsigned v);
    put32(b, v[31:0]);
    put32(b, v[63:32]);
  endfunction

  // CONTEXT
  class tb_ctx;
    int index = -1;
    int gen;
    int slot;
    int conn;
    bit target;
    int unsigned base_off;
    int unsigned length;
    int unsigned cccid;
    longint unsigned ext_addr[$];
    int unsigned ext_len[$];
    int inline_cnt;
    longint unsigned list_addr;
    bit read_error;  // the fetch of its extent list fails
    bit single_pdu;  // the command's data comes in one PDU
    longint last_b_cycle;
    longint data_read_cycle;  // its last data record was read
    int cqe_end;  // control list offset after its response capsule
    longint cqe_read_cycle;
    longint cqe_ready_cycle;  // its response capsule became readable
    longint fetch_done_cycle;

    // Model state, updated in arrival order
    int unsigned expect_off;
    bit failed;
    bit ended;  // a target transfer ended by data outside it
    bit closed;
    bit cmpl_seen;
    int outstanding;
    int data_end;  // data list offset after the last record of the command
    int rec_count;  // data records of the connection up to the command's last one, 0 for none

    function int unsigned tag();
      return (gen << 12) | index;
    endfunction

    function longint unsigned host_addr(int unsigned offset);
      int unsigned rel = offset - base_off;
      foreach (ext_len[i]) begin
        if (rel < ext_len[i]) return ext_addr[i] + longint'(rel);
        rel -= ext_len[i];
      end
      return 64'hFFFF_FFFF_FFFF_FFFF;
    endfunction

    function bit owns(longint unsigned addr);
      foreach (ext_len[i]) begin
        if (addr >= ext_addr[i] && addr < ext_addr[i] + longint'(ext_len[i])) return 1'b1;
      end
      return 1'b0;
    endfunction
  endclass

  // SCRIPT ITEM
  class tb_item;
    item_kind_e kind;
    tb_ctx ctx;  // context of the command, null for items without one
    bytes_t payload;  // data bytes, CQE, R2T, SQE plus in-capsule data, raw PDU bytes
    int unsigned datao;
    bit last_pdu;
    bit success;
    bit digest_err;
    bit no_trailer;  // an SQE of a connection without data digest
    bit placed;  // the model places this PDU
    bit range_error;
    tag_case_e tag_case;
    int unsigned bad_tag;
    int unsigned plain_cid;
    bit completion;  // a CQE that completes its context
    int rec_end;  // list offset after the record, known once appended

    // Record bytes as the receive buffer holds them
    function bytes_t record(int unsigned stamp, bit hold);
      bytes_t r;
      byte unsigned flags;
      int unsigned tag_value;
      case (kind)
        ITEM_DATA: begin
          flags = 0;
          if (last_pdu) flags |= TB_RF_LAST_PDU;
          if (success) flags |= TB_RF_SUCCESS;
          flags |= TB_RF_TRAILER;
          if (!ctx.target) flags |= TB_RF_C2H;
          tag_value = (tag_case == TAG_GOOD) ? ctx.tag() : bad_tag;
          r.push_back(TB_REC_DATA);
          r.push_back(flags);
          if (!ctx.target) begin
            put16(r, tag_value);
            put16(r, 32'hFFFF);
          end else begin
            put16(r, ctx.cccid);
            put16(r, tag_value);
          end
          put16(r, 0);
          put32(r, datao);
          put32(r, payload.size());
          foreach (payload[i]) r.push_back(payload[i]);
          r.push_back(digest_err ? 8'h01 : 8'h00);
          r.push_back(8'h00);
          r.push_back(8'h00);
          r.push_back(8'h00);
        end
        ITEM_CQE: begin
          r.push_back(TB_REC_CQE);
          r.push_back(hold ? TB_RF_HOLD : 8'h00);
          put16(r, stamp);
          foreach (payload[i]) r.push_back(payload[i]);
        end
        ITEM_R2T: begin
          r.push_back(TB_REC_R2T);
          r.push_back(8'h00);
          put16(r, 0);
          foreach (payload[i]) r.push_back(payload[i]);
        end
        ITEM_SQE: begin
          bit with_data = payload.size() > 64 && !no_trailer;
          r.push_back(TB_REC_SQE);
          r.push_back(with_data ? TB_RF_TRAILER : 8'h00);
          put16(r, payload.size() - 64);
          foreach (payload[i]) r.push_back(payload[i]);
          if (with_data) begin
            r.push_back(digest_err ? 8'h01 : 8'h00);
            r.push_back(8'h00);
            r.push_back(8'h00);
            r.push_back(8'h00);
          end
        end
        ITEM_RAW: begin
          foreach (payload[i]) r.push_back(payload[i]);
        end
        default: ;
      endcase
      return r;
    endfunction
  endclass

  // EXPECTED CAPSULE RECORD
  class tb_cap;
    int rtype;
    int slot;
    bytes_t data;
    bit digest_err;
    tb_ctx ctx;  // completions only
    longint unsigned ready_cycle;  // cycle its bytes became readable, plain records only
  endclass

  // EXPECTED ERROR
  class tb_err;
    int conn;
    int code;
    int alt_code;  // a second acceptable code, or -1
    bit fatal;
    int unsigned tag;
  endclass

  // AXI WRITE BURST AS SEEN BY THE MEMORY MODEL
  class tb_write;
    int id;
    longint unsigned addr;
    int beats;
    int seen;
    tb_ctx ctx;
    int slot;
    longint unsigned first_byte;
    longint unsigned end_byte;
    longint ready;
    bit error;
  endclass

endpackage
