// Stimulus, layout model and slice checker of the receive ingress testbench.

// The testbench widens narrow fields into int and longint arithmetic on purpose.
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
package tb_ero_rx_ingress_pkg;

  import ero_pkg::*;
  import ero_model_pkg::*;

  // LAYOUT RULES
  // Written from the slice rules of the microarchitecture note: byte regions of a PDU and the
  // framing faults that ingress must catch once the common header is in.
  typedef enum int {
    CLS_HDR,
    CLS_HDGST,
    CLS_PAD,
    CLS_DATA,
    CLS_DDGST
  } ing_class_e;

  class ing_layout;
    byte unsigned pdu_type;
    byte unsigned flags;
    int unsigned  hlen;
    int unsigned  pdo;
    longint       plen;
    int unsigned  hd;
    int unsigned  dd;

    function new(const ref byte unsigned head[8]);
      pdu_type = head[0];
      flags = head[1];
      hlen = head[2];
      pdo = head[3];
      plen = {head[7], head[6], head[5], head[4]};
      hd = flags[0] ? 4 : 0;
      dd = flags[1] ? 4 : 0;
    endfunction

    function bit impossible();
      if (hlen < 8 || hlen > 128) return 1;
      if (plen < hlen + hd) return 1;
      if (pdo != 0 && (pdo < hlen + hd || pdo > plen - dd)) return 1;
      if (dd != 0 && (pdo == 0 || pdo >= plen - dd)) return 1;
      return 0;
    endfunction

    function longint data_start();
      return (pdo != 0) ? pdo : hlen + hd;
    endfunction

    function ing_class_e classify(longint pos);
      if (pos < hlen) return CLS_HDR;
      if (pos < hlen + hd) return CLS_HDGST;
      if (pos < data_start()) return CLS_PAD;
      if (pos < plen - dd) return CLS_DATA;
      return CLS_DDGST;
    endfunction

    // Position whose arrival completes the header, with its digest when present
    function longint header_done_pos();
      return hlen + hd - 1;
    endfunction
  endclass

  // STIMULUS
  typedef enum int {
    PROFILE_MIX,       // every layout, small to large
    PROFILE_SMALL,     // PDUs of 8 to 32 bytes, many ends per beat
    PROFILE_DATA4K,    // C2HData of 4 KiB with both digests
    PROFILE_DATA128K,  // C2HData of 128 KiB with both digests
    PROFILE_RESP28,    // CapsuleResp with header digest, 28 bytes
    PROFILE_SPLIT      // CapsuleCmd with both digests, for headers split over segments
  } ing_profile_e;

  class ing_source;
    ero_random rng;
    byte unsigned bytes[$];
    ing_profile_e profile;
    int unsigned fault_permille;
    bit broken;
    int unsigned pdus;
    int unsigned faults;
    int unsigned foreign;  // pending bytes made under an earlier profile

    function new(ero_random rng_in);
      rng = rng_in;
      restart(PROFILE_MIX, 0);
    endfunction

    function void restart(ing_profile_e profile_in, int unsigned fault_permille_in);
      bytes.delete();
      profile = profile_in;
      fault_permille = fault_permille_in;
      broken = 1'b0;
      foreign = 0;
    endfunction

    function void change(ing_profile_e profile_in, int unsigned fault_permille_in);
      if (profile_in != profile) foreign = bytes.size();
      profile = profile_in;
      fault_permille = fault_permille_in;
    endfunction

    function void fill(int unsigned need);
      while (bytes.size() < need) add_pdu();
    endfunction

    function void take(int unsigned count, ref byte unsigned out[$]);
      fill(count);
      out.delete();
      for (int unsigned i = 0; i < count; i++) out.push_back(bytes.pop_front());
      foreign = (foreign > count) ? foreign - count : 0;
    endfunction

    function void put_random(int unsigned count);
      for (int unsigned i = 0; i < count; i++) bytes.push_back(rng.next_byte());
    endfunction

    // A PDU of any layout that ingress accepts
    function void add_raw(byte unsigned pdu_type, int unsigned hlen, bit hd, bit dd,
                          int unsigned pdo, int unsigned datalen, bit trailing);
      byte unsigned pdu[$];
      byte unsigned data[$];
      byte unsigned flags;
      longint plen;
      bit [31:0] crc;
      int unsigned header_end;

      header_end = hlen + (hd ? 4 : 0);
      if (pdo != 0) plen = pdo + datalen + (dd ? 4 : 0);
      else if (trailing) plen = header_end + datalen;
      else plen = header_end;
      flags = {4'(rng.next32()), 2'(rng.next32()), dd, hd};
      pdu.push_back(pdu_type);
      pdu.push_back(flags);
      pdu.push_back(8'(hlen));
      pdu.push_back(8'(pdo));
      put_le32(pdu, 32'(plen));
      while (pdu.size() < hlen) pdu.push_back(rng.next_byte());
      crc = ero_crc32c::compute(pdu, 0, hlen);
      if (rng.chance(5)) crc ^= 32'h0000_0100;
      if (hd) ero_crc32c::append_digest(pdu, crc);
      if (pdo != 0) while (pdu.size() < pdo) pdu.push_back(8'h00);
      rng.fill(data, datalen);
      foreach (data[i]) pdu.push_back(data[i]);
      if (pdo != 0 && dd) begin
        crc = ero_crc32c::compute(data, 0, data.size());
        if (rng.chance(5)) crc ^= 32'h8000_0000;
        ero_crc32c::append_digest(pdu, crc);
      end
      foreach (pdu[i]) bytes.push_back(pdu[i]);
      pdus++;
    endfunction

    function void add_mix_raw();
      int unsigned hlen;
      bit hd;
      bit dd;
      int unsigned header_end;
      int unsigned pdo;
      int unsigned datalen;
      int unsigned shape;

      hlen = rng.chance(30) ? 32'(rng.range(8, 128)) : (rng.chance(50) ? 24 : 72);
      if (rng.chance(5)) hlen = 128;
      hd = rng.chance(60);
      header_end = hlen + (hd ? 4 : 0);
      shape = 32'(rng.range(0, 3));
      datalen = rng.chance(10) ? 32'(rng.range(1, 4200)) : 32'(rng.range(1, 300));
      case (shape)
        0: add_raw(8'(rng.range(0, 255)), hlen, hd, 1'b0, 0, 0, 1'b0);
        1: add_raw(8'(rng.range(0, 255)), hlen, hd, 1'b0, 0, datalen, 1'b1);
        default: begin
          dd  = rng.chance(60);
          pdo = (header_end <= 255) ? 32'(rng.range(header_end, 255)) : 0;
          if (rng.chance(50)) pdo = header_end;
          if (pdo == 0) begin
            add_raw(8'(rng.range(0, 255)), hlen, hd, 1'b0, 0, datalen, 1'b1);
          end else begin
            if (!dd && rng.chance(10)) datalen = 0;
            add_raw(8'(rng.range(0, 255)), hlen, hd, dd, pdo, datalen, 1'b0);
          end
        end
      endcase
    endfunction

    // PDUs of the transport, built by the project's PDU model
    function void add_model_pdu(byte unsigned pdu_type, bit hd, bit dd, int unsigned datalen);
      ero_pdu pdu;
      byte unsigned out[$];
      pdu = new(pdu_type);
      pdu.header_digest = hd;
      pdu.data_digest = dd;
      pdu.alignment = rng.chance(50) ? 4 : 32'(rng.range(1, 8)) * 4;
      pdu.cccid = 16'(rng.next32());
      pdu.ttag = 16'(rng.next32());
      pdu.offset = rng.next32();
      pdu.last_pdu = rng.chance(50);
      foreach (pdu.sqe[i]) pdu.sqe[i] = rng.next_byte();
      foreach (pdu.cqe[i]) pdu.cqe[i] = rng.next_byte();
      rng.fill(pdu.data, datalen);
      pdu.corrupt_header_digest = rng.chance(3);
      pdu.corrupt_data_digest   = rng.chance(3);
      pdu.encode(out);
      foreach (out[i]) bytes.push_back(out[i]);
      pdus++;
    endfunction

    // A common header that no layout fits, then bytes that ingress must discard
    function void add_fault();
      byte unsigned head[$];
      int unsigned kind;
      int unsigned hlen;
      longint plen;
      int unsigned pdo;
      byte unsigned flags;

      kind  = 32'(rng.range(0, 8));
      hlen  = 24;
      plen  = 200;
      pdo   = 0;
      flags = 8'h00;
      case (kind)
        0: plen = 0;
        1: plen = rng.range(1, 7);
        2: hlen = 32'(rng.range(0, 7));
        3: hlen = 32'(rng.range(129, 255));
        4: begin
          flags = 8'h01;
          plen  = rng.range(8, 27);
        end
        5: pdo = 32'(rng.range(1, 23));
        6: begin
          flags = 8'h02;
          pdo   = 32'(rng.range(197, 255));
        end
        7: begin
          flags = 8'h02;
          pdo   = 0;
        end
        default: begin
          flags = 8'h02;
          pdo   = 196;
        end
      endcase
      head.push_back(8'(rng.range(0, 9)));
      head.push_back(flags);
      head.push_back(8'(hlen));
      head.push_back(8'(pdo));
      put_le32(head, 32'(plen));
      foreach (head[i]) bytes.push_back(head[i]);
      put_random(32'(rng.range(0, 300)));
      broken = 1'b1;
      faults++;
    endfunction

    function void add_pdu();
      if (broken) begin
        put_random(32'(rng.range(1, 200)));
        return;
      end
      if (fault_permille != 0 && rng.range(0, 999) < fault_permille) begin
        add_fault();
        return;
      end
      case (profile)
        PROFILE_MIX: begin
          case (rng.range(
              0, 9
          ))
            0, 1, 2: add_mix_raw();
            3: add_model_pdu(PDU_CAPSULE_RESP, rng.chance(60), 1'b0, 0);
            4:
            add_model_pdu(PDU_CAPSULE_CMD, rng.chance(60), rng.chance(60), rng.chance(50
                          ) ? 0 : 32'(rng.range(1, 1000)));
            5: add_model_pdu(PDU_R2T, rng.chance(60), 1'b0, 0);
            6:
            add_model_pdu(rng.chance(50) ? PDU_H2C_DATA : PDU_C2H_DATA, rng.chance(60), rng.chance(
                          60), rng.chance(20) ? 4096 : 32'(rng.range(1, 2000)));
            7: add_model_pdu(rng.chance(50) ? PDU_IC_REQ : PDU_IC_RESP, 1'b0, 1'b0, 0);
            8:
            add_model_pdu(rng.chance(50) ? PDU_H2C_TERM_REQ : PDU_C2H_TERM_REQ, 1'b0, 1'b0,
                          32'(rng.range(0, 120)));
            default: add_raw(8'(rng.range(0, 255)), 8, 1'b0, 1'b0, 0, 0, 1'b0);
          endcase
        end
        PROFILE_SMALL: begin
          case (rng.range(
              0, 4
          ))
            0: add_raw(8'(rng.range(0, 255)), 8, 1'b0, 1'b0, 0, 0, 1'b0);
            1: add_raw(8'(rng.range(0, 255)), 8, 1'b1, 1'b0, 0, 0, 1'b0);
            2: add_raw(8'(rng.range(0, 255)), 8, 1'b1, 1'b1, 12, 32'(rng.range(1, 6)), 1'b0);
            3: add_model_pdu(PDU_CAPSULE_RESP, rng.chance(50), 1'b0, 0);
            default:
            add_raw(8'(rng.range(0, 255)), 32'(rng.range(8, 20)), rng.chance(50), 1'b0, 0,
                    32'(rng.range(0, 6)), 1'b1);
          endcase
        end
        PROFILE_DATA4K: add_model_pdu(PDU_C2H_DATA, 1'b1, 1'b1, 4096);
        PROFILE_DATA128K: add_model_pdu(PDU_C2H_DATA, 1'b1, 1'b1, 128 * 1024);
        PROFILE_RESP28: add_model_pdu(PDU_CAPSULE_RESP, 1'b1, 1'b0, 0);
        default: add_model_pdu(PDU_CAPSULE_CMD, 1'b1, 1'b1, 32'(rng.range(0, 100)));
      endcase
    endfunction
  endclass

  // CHECKER
  typedef struct {
    bit         valid;
    bit         discard;
    longint     pdu;
    ing_class_e cls;
    longint     pos;
    bit         cls_first;     // first byte of its class in the PDU
    bit         cls_last;      // last byte of its class in the PDU
    bit         needs_region;  // a digest covers the byte
  } lane_t;

  typedef struct {
    int         check;
    bit [31:0]  digest;
    bit [31:0]  crc;
    longint     pdu;
    ing_class_e cls;
  } expect_check_t;

  typedef enum int {
    TABLE_NONE,
    TABLE_RUNNING,
    TABLE_FINAL
  } table_kind_e;

  typedef struct {
    int unsigned conn;
    int unsigned nbytes;
    bit          last;
    bit          close;
  } beat_t;

  // Per connection: bytes taken by ingress but not yet seen in a slice, the decoder of the
  // connection's PDU stream, and the CRC state that the CRC unit would hold.
  class ing_conn_check;
    byte unsigned        q                                                                      [$];
    longint              q_cycle                                                                [$];

    longint              pdu;
    longint              pos;
    byte unsigned        head                                                                   [$];
    ing_layout           layout;
    bit           [31:0] header_state;
    bit           [31:0] data_state;
    bit           [31:0] header_crc;
    bit           [31:0] data_crc;
    byte unsigned        hdgst                                                                  [$];
    byte unsigned        ddgst                                                                  [$];

    bit                  framing;
    bit                  shut;
    bit                  shut_allowed;
    longint              shut_cycle;
    int                  markers_due;
    bit                  marker_seen;
    bit                  strict_shut;  // fenced with no slice in flight: every queued byte goes
    bit                  close_seen;

    table_kind_e         table_kind;
    bit           [31:0] table_value;
    longint              table_pdu;
    ing_class_e          table_cls;
    longint              table_next;

    function new();
      restart();
    endfunction

    function void restart();
      q.delete();
      q_cycle.delete();
      pdu = 0;
      start_pdu();
      framing = 0;
      shut = 0;
      shut_allowed = 0;
      shut_cycle = 0;
      markers_due = 0;
      marker_seen = 0;
      strict_shut = 0;
      close_seen = 0;
      table_kind = TABLE_NONE;
    endfunction

    function void start_pdu();
      pos = 0;
      head.delete();
      layout = null;
      header_state = '1;
      data_state = '1;
      hdgst.delete();
      ddgst.delete();
    endfunction

    // Common header of the current PDU from the bytes seen and the bytes still queued
    function bit header_ahead(output byte unsigned ch[8]);
      int unsigned have;
      have = head.size();
      if (have + q.size() < 8) return 0;
      for (int unsigned i = 0; i < 8; i++) ch[i] = (i < have) ? head[i] : q[i-have];
      return 1;
    endfunction
  endclass

  class ing_checker;
    int unsigned conns;
    ing_conn_check conn[];
    beat_t beats[$];
    int unsigned covered;
    int unsigned errors;
    longint cycle;

    // Statistics
    longint slices;
    longint markers;
    longint pieces;
    longint discard_bytes;
    longint kept_bytes;
    longint pdus_ended;
    longint headers;
    longint checks_region;
    longint checks_held;
    longint regions;
    longint continued_regions;
    longint framing_faults;
    longint multi_slice_beats;
    longint closes;
    int unsigned ends_hist[4];

    function new(int unsigned conns_in);
      conns = conns_in;
      conn  = new[conns];
      foreach (conn[i]) conn[i] = new();
    endfunction

    string context_text;
    bit context_shown;

    function void error(string text);
      errors++;
      if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, text);
      if (!context_shown && context_text.len() != 0) begin
        $display("%s", context_text);
        context_shown = 1;
      end
    endfunction

    function string describe(slice_t s);
      string text;
      text = $sformatf(
          "  slice conn %0d seg_end %0d close %0d fence %0d",
          s.conn,
          s.side.seg_end,
          s.side.close,
          s.side.fence
      );
      for (int k = 0; k < SLICE_PIECES; k++) begin
        piece_t p;
        p = s.side.piece[k];
        if (p.valid)
          text = {
            text,
            $sformatf(
                "\n  piece %0d lanes %0d..%0d discard %0d first %0d last %0d type %02h pos %0d hdr %0d hdgst %0d pad %0d data %0d:%0d..%0d ddgst %0d hdr_done %0d/%0d ddg_done %0d/%0d",
                k,
                p.lo,
                p.hi,
                p.discard,
                p.first,
                p.last,
                p.pdu_type,
                p.pdu_pos,
                p.n_hdr,
                p.n_hdgst,
                p.n_pad,
                p.data_valid,
                p.data_lo,
                p.data_hi,
                p.n_ddgst,
                p.hdr_done,
                p.hdr_idx,
                p.ddg_done,
                p.ddg_chk
            )
          };
      end
      for (int r = 0; r < SLICE_REGIONS; r++)
      if (s.region[r].valid)
        text = {
          text,
          $sformatf(
              "\n  region %0d lanes %0d..%0d seed %0d close %0d",
              r,
              s.region[r].lo,
              s.region[r].hi,
              s.region[r].seed,
              s.region[r].close
          )
        };
      for (int c = 0; c < SLICE_CHECKS; c++)
      if (s.check[c].valid)
        text = {
          text, $sformatf("\n  check %0d src %0d digest %h", c, s.check[c].src, s.check[c].digest)
        };
      text = {text, "\n  data"};
      for (int l = 0; l < BEAT_BYTES; l++) text = {text, $sformatf(" %02h", s.data[8*l+:8])};
      return text;
    endfunction

    function void reset_all();
      beats.delete();
      covered = 0;
      foreach (conn[i]) conn[i].restart();
    endfunction

    // A beat taken by ingress
    function void accept(int unsigned c, const ref byte unsigned data[$], input bit last, bit close,
                         longint at);
      beat_t beat;
      beat.conn   = c;
      beat.nbytes = data.size();
      beat.last   = last;
      beat.close  = close;
      beats.push_back(beat);
      foreach (data[i]) begin
        conn[c].q.push_back(data[i]);
        conn[c].q_cycle.push_back(at);
      end
    endfunction

    // A fence or disable sampled by ingress at cycle at
    function void shut(int unsigned c, bit marker, longint at);
      if (!conn[c].shut_allowed) begin
        conn[c].shut_allowed = 1;
        conn[c].shut_cycle   = at;
      end
      if (marker) conn[c].markers_due++;
    endfunction

    function bit idle();
      return beats.size() == 0;
    endfunction

    // Walks one kept byte through the decoder and describes its lane.
    function void walk(ing_conn_check cc, byte unsigned value, output lane_t lane,
                       output bit header_done, output bit data_done, output bit pdu_end);
      ing_class_e cls;
      lane.valid = 1;
      lane.discard = 0;
      lane.pdu = cc.pdu;
      lane.pos = cc.pos;
      header_done = 0;
      data_done = 0;
      pdu_end = 0;
      cls = (cc.layout == null) ? CLS_HDR : cc.layout.classify(cc.pos);
      lane.cls = cls;
      case (cls)
        CLS_HDR: begin
          cc.head.push_back(value);
          cc.header_state = ero_crc32c::update(cc.header_state, value);
        end
        CLS_HDGST: cc.hdgst.push_back(value);
        CLS_DATA:  cc.data_state = ero_crc32c::update(cc.data_state, value);
        CLS_DDGST: cc.ddgst.push_back(value);
        default:   ;
      endcase
      if (cc.pos == 7) begin
        byte unsigned ch[8];
        for (int i = 0; i < 8; i++) ch[i] = cc.head[i];
        cc.layout = new(ch);
        if (cc.layout.impossible()) error("framing fault passed on as PDU bytes");
      end

      lane.cls_first = (cls == CLS_HDR && cc.pos == 0) ||
          (cls == CLS_DATA && cc.pos == cc.layout.data_start());
      lane.cls_last = 0;
      lane.needs_region = 0;
      if (cls == CLS_HDR) lane.needs_region = cc.head.size() >= 2 && cc.head[1][0];
      if (cls == CLS_DATA) lane.needs_region = cc.layout.dd != 0;
      if (cc.layout != null) begin
        if (cls == CLS_HDR && cc.pos == cc.layout.hlen - 1) lane.cls_last = 1;
        if (cls == CLS_DATA && cc.pos == cc.layout.plen - cc.layout.dd - 1) lane.cls_last = 1;
        if (cc.pos == cc.layout.hlen - 1) cc.header_crc = ~cc.header_state;
        if (cc.pos == cc.layout.header_done_pos()) header_done = 1;
        if (cc.pos == cc.layout.plen - cc.layout.dd - 1) cc.data_crc = ~cc.data_state;
        if (cc.layout.dd != 0 && cc.pos == cc.layout.plen - 1) data_done = 1;
        if (cc.pos == cc.layout.plen - 1) pdu_end = 1;
      end
      cc.pos++;
    endfunction

    // One slice at the ingress output, with the error output of the same cycle
    function void slice(slice_t s, bit err_valid, err_t err, longint at);
      int unsigned c;
      ing_conn_check cc;
      lane_t lanes[BEAT_BYTES];
      expect_check_t expect_checks[$];
      bit hdr_claimed[SLICE_HDRS];
      bit framing_here;
      int unsigned lane_next;
      int unsigned ends;
      bit open_piece;
      beat_t beat;

      cycle = at;
      context_text = describe(s);
      c = s.conn;
      if (c >= conns) begin
        error($sformatf("slice of connection %0d", c));
        return;
      end
      cc = conn[c];
      slices++;
      context_text = {
        context_text, $sformatf("\n  expected pos %0d head %p next", cc.pos, cc.head)
      };
      for (int i = 0; i < 16 && i < cc.q.size(); i++)
      context_text = {context_text, $sformatf(" %02h", cc.q[i])};

      // Markers
      if (s.side.fence) begin
        markers++;
        if (s.side.piece[0].valid || s.side.seg_end || s.side.close)
          error("fence marker carries bytes or flags");
        if (cc.markers_due == 0) error($sformatf("fence marker of connection %0d not due", c));
        else cc.markers_due--;
        cc.marker_seen = 1;
        if (err_valid) error("framing error on a marker");
        return;
      end

      if (beats.size() == 0) begin
        error("slice without a beat");
        return;
      end
      beat = beats[0];
      if (beat.conn != c) begin
        error($sformatf("slice of connection %0d, beat of %0d", c, beat.conn));
        return;
      end

      foreach (lanes[i]) lanes[i].valid = 0;
      foreach (hdr_claimed[i]) hdr_claimed[i] = 0;
      framing_here = 0;
      lane_next = covered;
      ends = 0;
      open_piece = 0;

      // PIECES
      for (int k = 0; k < SLICE_PIECES; k++) begin
        piece_t p;
        int unsigned len;
        p = s.side.piece[k];
        if (!p.valid) begin
          for (int later = k + 1; later < SLICE_PIECES; later++)
          if (s.side.piece[later].valid) error("valid piece after an empty one");
          break;
        end
        pieces++;
        if (open_piece) error("piece after a piece that does not end its PDU");
        if (p.lo != lane_next)
          error($sformatf("piece %0d starts at lane %0d, expected %0d", k, p.lo, lane_next));
        if (p.hi < p.lo || p.hi >= beat.nbytes) begin
          error($sformatf("piece %0d lanes %0d..%0d in a beat of %0d", k, p.lo, p.hi, beat.nbytes));
          return;
        end
        len = p.hi - p.lo + 1;
        lane_next = p.hi + 1;
        if (cc.q.size() < len) begin
          error("piece holds more bytes than were taken");
          return;
        end

        if (p.discard) begin
          // Discard starts with a framing fault or after a fence or disable, and lasts.
          if (!cc.framing && !cc.shut) begin
            byte unsigned ch[8];
            ing_layout candidate;
            bit faulty;
            faulty = 0;
            if (cc.layout == null && cc.header_ahead(ch)) begin
              candidate = new(ch);
              faulty = candidate.impossible() && (7 - cc.pos) < len;
            end
            if (faulty && err_valid) begin
              cc.framing   = 1;
              framing_here = 1;
              framing_faults++;
            end else if (cc.shut_allowed) begin
              cc.shut = 1;
            end else begin
              error($sformatf("discard of connection %0d with no fault, fence or disable", c));
            end
          end
          for (int unsigned i = 0; i < len; i++) begin
            byte unsigned value;
            value = cc.q.pop_front();
            void'(cc.q_cycle.pop_front());
            if (s.data[8*(p.lo+i)+:8] != value) error("discarded byte differs from the stream");
            lanes[p.lo+i].valid   = 1;
            lanes[p.lo+i].discard = 1;
          end
          discard_bytes += len;
          if (p.n_hdr != 0 || p.n_hdgst != 0 || p.n_pad != 0 || p.data_valid || p.n_ddgst != 0 ||
              p.hdr_done || p.ddg_done)
            error("discard piece with byte regions");
          continue;
        end

        // Kept bytes
        begin
          int unsigned count[5];
          longint first_pos;
          bit saw_header_done;
          bit saw_data_done;
          bit saw_end;
          int data_lo;
          int data_hi;
          byte unsigned pdu_type;

          if (cc.framing || cc.shut)
            error($sformatf("kept bytes of connection %0d after discard", c));
          if (cc.marker_seen) error("kept bytes after the fence marker");
          if (cc.strict_shut)
            error($sformatf("byte of connection %0d queued at its fence was kept", c));
          foreach (count[i]) count[i] = 0;
          first_pos = cc.pos;
          saw_header_done = 0;
          saw_data_done = 0;
          saw_end = 0;
          data_lo = -1;
          data_hi = -1;
          pdu_type = 0;
          for (int unsigned i = 0; i < len; i++) begin
            byte unsigned value;
            longint accepted;
            bit header_done;
            bit data_done;
            bit pdu_end;
            lane_t lane;
            if (saw_end) begin
              error("piece runs past its PDU end");
              break;
            end
            value = cc.q.pop_front();
            accepted = cc.q_cycle.pop_front();
            kept_bytes++;
            if (cc.shut_allowed && accepted > cc.shut_cycle)
              error($sformatf("byte of connection %0d taken after its fence was kept", c));
            if (s.data[8*(p.lo+i)+:8] != value) error("slice byte differs from the stream");
            walk(cc, value, lane, header_done, data_done, pdu_end);
            lanes[p.lo+i] = lane;
            count[int'(lane.cls)]++;
            if (lane.cls == CLS_DATA) begin
              if (data_lo < 0) data_lo = p.lo + i;
              data_hi = p.lo + i;
            end
            if (i == 0) pdu_type = cc.head[0];

            if (header_done) begin
              saw_header_done = 1;
              headers++;
              if (!p.hdr_done) error("header completes without hdr_done");
              else begin
                hdr_t h;
                h = s.side.hdr[p.hdr_idx];
                if (hdr_claimed[p.hdr_idx]) error("header slot used twice");
                hdr_claimed[p.hdr_idx] = 1;
                for (int b = 0; b < int'(cc.layout.hlen); b++)
                if (h.bytes[8*b+:8] != cc.head[b])
                  error($sformatf(
                        "header byte %0d is %02h, expected %02h", b, h.bytes[8*b+:8], cc.head[b]));
                if (h.has_hdgst != (cc.layout.hd != 0)) error("has_hdgst wrong");
                if (cc.layout.hd != 0) begin
                  expect_check_t e;
                  e.check = h.hdg_chk;
                  for (int b = 0; b < 4; b++) e.digest[8*b+:8] = cc.hdgst[b];
                  e.crc = cc.header_crc;
                  e.pdu = cc.pdu;
                  e.cls = CLS_HDR;
                  expect_checks.push_back(e);
                end
              end
            end
            if (data_done) begin
              saw_data_done = 1;
              if (!p.ddg_done) error("data digest completes without ddg_done");
              else begin
                expect_check_t e;
                e.check = p.ddg_chk;
                for (int b = 0; b < 4; b++) e.digest[8*b+:8] = cc.ddgst[b];
                e.crc = cc.data_crc;
                e.pdu = cc.pdu;
                e.cls = CLS_DATA;
                expect_checks.push_back(e);
              end
            end
            if (pdu_end) begin
              saw_end = 1;
              cc.pdu++;
              cc.start_pdu();
              pdus_ended++;
            end
          end
          if (p.hdr_done != saw_header_done) error("hdr_done without a header completion");
          if (p.ddg_done != saw_data_done) error("ddg_done without a data digest completion");
          if (p.first != (first_pos == 0)) error("first flag wrong");
          if (p.last != saw_end) error("last flag wrong");
          if (p.pdu_pos != first_pos)
            error($sformatf("pdu_pos %0d, expected %0d", p.pdu_pos, first_pos));
          if (p.pdu_type != pdu_type) error("pdu_type wrong");
          if (p.n_hdr != count[CLS_HDR] || p.n_hdgst != count[CLS_HDGST] ||
              p.n_pad != count[CLS_PAD] || p.n_ddgst != count[CLS_DDGST])
            error($sformatf(
                  "piece counts %0d/%0d/%0d/%0d, expected %0d/%0d/%0d/%0d",
                  p.n_hdr,
                  p.n_hdgst,
                  p.n_pad,
                  p.n_ddgst,
                  count[CLS_HDR],
                  count[CLS_HDGST],
                  count[CLS_PAD],
                  count[CLS_DDGST]
                  ));
          if (p.data_valid != (count[CLS_DATA] != 0)) error("data_valid wrong");
          else if (p.data_valid && (p.data_lo != data_lo || p.data_hi != data_hi))
            error($sformatf(
                  "data lanes %0d..%0d, expected %0d..%0d", p.data_lo, p.data_hi, data_lo, data_hi
                  ));
          if (saw_end) ends++;
          else open_piece = 1;
        end
      end

      if (framing_here != err_valid)
        error($sformatf("framing error output %0d, expected %0d", err_valid, framing_here));
      if (err_valid && (err.conn != c || err.code != ERR_FRAMING || !err.fatal))
        error("framing error fields wrong");
      if (ends > 3) error($sformatf("%0d PDU ends in one slice", ends));
      else ends_hist[ends]++;

      // BEAT COVERAGE
      if (lane_next == covered && beat.nbytes != 0) error("slice with no bytes");
      if (lane_next >= beat.nbytes) begin
        if (s.side.seg_end != beat.last) error("seg_end wrong on the beat's last slice");
        if (s.side.close != (beat.last && beat.close)) error("close flag wrong");
        if (beat.last && beat.close) begin
          cc.close_seen = 1;
          closes++;
        end
        if (covered != 0) multi_slice_beats++;
        void'(beats.pop_front());
        covered = 0;
      end else begin
        if (s.side.seg_end || s.side.close) error("seg_end or close before the beat's end");
        covered = lane_next;
      end

      check_crc(cc, s, lanes, expect_checks);
    endfunction

    // Regions in byte order over header or data bytes of one PDU, the CRC through them as the
    // CRC unit computes it, and every check against the digest and CRC of its PDU.
    function void check_crc(ing_conn_check cc, slice_t s, const ref lane_t lanes[BEAT_BYTES],
                            const ref expect_check_t expect_checks[$]);
      bit [31:0] final_crc[SLICE_REGIONS];
      bit region_closed[SLICE_REGIONS];
      longint region_pdu[SLICE_REGIONS];
      ing_class_e region_cls[SLICE_REGIONS];
      bit covered_lane[BEAT_BYTES];
      bit check_claimed[SLICE_CHECKS];
      table_kind_e start_kind;
      bit [31:0] start_value;
      longint start_pdu;
      ing_class_e start_cls;
      int last_hi;

      start_kind  = cc.table_kind;
      start_value = cc.table_value;
      start_pdu   = cc.table_pdu;
      start_cls   = cc.table_cls;
      foreach (covered_lane[i]) covered_lane[i] = 0;
      foreach (check_claimed[i]) check_claimed[i] = 0;
      last_hi = -1;

      for (int r = 0; r < SLICE_REGIONS; r++) begin
        crc_region_t region;
        bit [31:0] state;
        bit checked;
        region = s.region[r];
        region_closed[r] = 0;
        region_pdu[r] = -1;
        region_cls[r] = CLS_PAD;
        if (!region.valid) continue;
        regions++;
        if (int'(region.lo) <= last_hi || region.hi < region.lo) error("regions out of order");
        last_hi = region.hi;
        if (r != 0 && !region.seed) error("a region other than region 0 continues a CRC");
        if (!lanes[region.lo].valid || lanes[region.lo].discard) begin
          error("region over discarded or absent bytes");
          continue;
        end
        region_pdu[r] = lanes[region.lo].pdu;
        region_cls[r] = lanes[region.lo].cls;
        if (region_cls[r] != CLS_HDR && region_cls[r] != CLS_DATA)
          error("region over digest or pad bytes");
        for (int l = region.lo; l <= region.hi; l++) begin
          if (!lanes[l].valid || lanes[l].discard || lanes[l].pdu != region_pdu[r] ||
              lanes[l].cls != region_cls[r])
            error($sformatf("region %0d lane %0d is not one class of one PDU", r, l));
          covered_lane[l] = 1;
        end
        if (region.seed != lanes[region.lo].cls_first)
          error($sformatf(
                "region %0d seed %0d at PDU position %0d", r, region.seed, lanes[region.lo].pos));
        if (region.close != lanes[region.hi].cls_last)
          error($sformatf(
                "region %0d close %0d at PDU position %0d", r, region.close, lanes[region.hi].pos));
        if (region.seed) begin
          state = '1;
        end else begin
          continued_regions++;
          if (start_kind != TABLE_RUNNING || start_pdu != region_pdu[r] ||
              start_cls != region_cls[r] || cc.table_next != lanes[region.lo].pos)
            error($sformatf("region %0d continues no running CRC of its bytes", r));
          state = start_value;
        end
        for (int l = region.lo; l <= region.hi; l++)
        state = ero_crc32c::update(state, s.data[8*l+:8]);
        region_closed[r] = region.close;
        final_crc[r] = ~state;

        // Table after the slice: the last open region, else the last closed one without a check
        checked = 0;
        for (int c = 0; c < SLICE_CHECKS; c++)
        if (s.check[c].valid && s.check[c].src == crc_src_e'(r)) checked = 1;
        if (!region.close) begin
          cc.table_kind  = TABLE_RUNNING;
          cc.table_value = state;
          cc.table_pdu   = region_pdu[r];
          cc.table_cls   = region_cls[r];
          cc.table_next  = lanes[region.hi].pos + 1;
        end else if (!checked) begin
          cc.table_kind  = TABLE_FINAL;
          cc.table_value = ~state;
          cc.table_pdu   = region_pdu[r];
          cc.table_cls   = region_cls[r];
        end
      end

      // Every byte under a digest lies in a region.
      for (int l = 0; l < BEAT_BYTES; l++)
      if (lanes[l].valid && !lanes[l].discard && lanes[l].needs_region && !covered_lane[l])
        error($sformatf("lane %0d under a digest is outside every region", l));

      // Checks
      foreach (expect_checks[i]) begin
        expect_check_t e;
        crc_check_t check;
        e = expect_checks[i];
        if (e.check >= SLICE_CHECKS) begin
          error("check index out of range");
          continue;
        end
        check = s.check[e.check];
        if (check_claimed[e.check]) error("check used twice");
        check_claimed[e.check] = 1;
        if (!check.valid) begin
          error("digest check missing");
          continue;
        end
        if (check.digest != e.digest)
          error($sformatf("check %0d digest %h, expected %h", e.check, check.digest, e.digest));
        if (check.src == CRC_SRC_HELD) begin
          checks_held++;
          if (start_kind != TABLE_FINAL || start_pdu != e.pdu || start_cls != e.cls)
            error("held check without a held CRC of its PDU");
          else if (start_value != e.crc)
            error($sformatf("held CRC %h, expected %h", start_value, e.crc));
        end else begin
          int r;
          checks_region++;
          r = int'(check.src);
          if (!s.region[r].valid || !region_closed[r] || region_pdu[r] != e.pdu ||
              region_cls[r] != e.cls)
            error($sformatf("check %0d names region %0d, which does not close its CRC", e.check, r
                  ));
          else if (final_crc[r] != e.crc)
            error($sformatf("region CRC %h, expected %h", final_crc[r], e.crc));
        end
      end
      for (int c = 0; c < SLICE_CHECKS; c++)
      if (s.check[c].valid && !check_claimed[c])
        error($sformatf("check %0d belongs to nothing", c));
    endfunction
  endclass

endpackage
